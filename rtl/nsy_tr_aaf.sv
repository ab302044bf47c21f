module nsy_tr_aaf
  import nsy_pkg::*;
  import nsy_tr_aaf_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         beat_en,
    input  logic                         flush,
    input  logic      [       NCO_W-1:0] cfg_step_nominal,
    input  cplx_t     [SMP_PER_BEAT-1:0] in_x,
    input  cplx_t     [SMP_PER_BEAT-1:0] in_y,
    input  smp_side_t                    in_side,
    output logic                         aaf_live,
    output cplx_t     [SMP_PER_BEAT-1:0] aaf_x,
    output cplx_t     [SMP_PER_BEAT-1:0] aaf_y,
    output smp_side_t                    aaf_side
);

  localparam int unsigned RAILS = 2 * STREAMS;
  localparam int unsigned SPAN = SMP_PER_BEAT + 2 * AAF_HALF;
  localparam int unsigned PAIR_W = SMP_W + 1;
  localparam int unsigned PROD_W = PAIR_W + AAF_COEF_W;
  localparam int unsigned SUM_W = PROD_W + 3;
  localparam int unsigned SCALED_W = SUM_W - AAF_SHIFT;
  localparam logic signed [SCALED_W-1:0] SMP_MAX = SCALED_W'((1 << (SMP_W - 1)) - 1);

  typedef logic signed [SMP_W-1:0] rail_t;
  typedef logic signed [PROD_W-1:0] prod_t;

  logic [1:0] band;
  logic signed [AAF_COEF_W-1:0] coef_q[AAF_HALF+1];
  logic [1:0] raw_live;
  rail_t [RAILS-1:0][SMP_PER_BEAT-1:0] raw_now, raw_prev, raw_old;
  smp_side_t side_prev;
  rail_t [RAILS-1:0][SPAN-1:0] span;
  prod_t [RAILS-1:0][SMP_PER_BEAT-1:0][AAF_HALF:0] prod_q;
  smp_side_t side_q;
  rail_t [RAILS-1:0][SMP_PER_BEAT-1:0] filtered;

  // band from the nominal step, which is static while the unit runs
  always_comb begin
    band = 2'(cfg_step_nominal <= AAF_STEP_EDGE[0]) + 2'(cfg_step_nominal <= AAF_STEP_EDGE[1]) +
        2'(cfg_step_nominal <= AAF_STEP_EDGE[2]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k <= AAF_HALF; k++) coef_q[k] <= '0;
    end else begin
      for (int k = 0; k <= AAF_HALF; k++) coef_q[k] <= AAF_COEF[band][k];
    end
  end

  // rails in the order x re, x im, y re, y im
  always_comb begin
    for (int i = 0; i < SMP_PER_BEAT; i++) begin
      raw_now[0][i] = in_x[i].re;
      raw_now[1][i] = in_x[i].im;
      raw_now[2][i] = in_y[i].re;
      raw_now[3][i] = in_y[i].im;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      raw_live <= '0;
      aaf_live <= 1'b0;
    end else if (flush) begin
      raw_live <= '0;
      aaf_live <= 1'b0;
    end else if (beat_en) begin
      raw_live <= {raw_live[0], 1'b1};
      aaf_live <= raw_live[0];
    end
  end

  always_ff @(posedge clk) begin
    if (beat_en) begin
      raw_prev  <= raw_now;
      raw_old   <= raw_prev;
      side_prev <= in_side;
    end
  end

  // samples of the beat before the first one after a flush count as zero
  always_comb begin
    for (int r = 0; r < RAILS; r++) begin
      for (int i = 0; i < AAF_HALF; i++) begin
        span[r][i] = raw_live[1] ? raw_old[r][SMP_PER_BEAT-AAF_HALF+i] : '0;
        span[r][SMP_PER_BEAT+AAF_HALF+i] = raw_now[r][i];
      end
      for (int i = 0; i < SMP_PER_BEAT; i++) begin
        span[r][AAF_HALF+i] = raw_prev[r][i];
      end
    end
  end

  // pair sums and products of the beat before the accepted one
  always_ff @(posedge clk) begin
    if (beat_en) begin
      for (int r = 0; r < RAILS; r++) begin
        for (int i = 0; i < SMP_PER_BEAT; i++) begin
          prod_q[r][i][0] <= PROD_W'(span[r][AAF_HALF+i]) * PROD_W'(coef_q[0]);
          for (int k = 1; k <= AAF_HALF; k++) begin
            prod_q[r][i][k] <= (PROD_W'(span[r][AAF_HALF+i-k]) + PROD_W'(span[r][AAF_HALF+i+k])) *
                PROD_W'(coef_q[k]);
          end
        end
      end
      side_q <= side_prev;
    end
  end

  // sum, rounding and saturation, registered by the window history
  always_comb begin
    for (int r = 0; r < RAILS; r++) begin
      for (int i = 0; i < SMP_PER_BEAT; i++) begin
        logic signed [SUM_W-1:0] sum;
        logic signed [SCALED_W-1:0] scaled;
        sum = SUM_W'(prod_q[r][i][0]) + SUM_W'(prod_q[r][i][1]) + (SUM_W'(prod_q[r][i][2]) +
            SUM_W'(prod_q[r][i][3])) + SUM_W'(prod_q[r][i][4]) + SUM_W'(1 << (AAF_SHIFT - 1));
        scaled = SCALED_W'(sum >>> AAF_SHIFT);
        if (scaled > SMP_MAX) filtered[r][i] = SMP_MAX[SMP_W-1:0];
        else if (scaled < -SMP_MAX) filtered[r][i] = -SMP_MAX[SMP_W-1:0];
        else filtered[r][i] = scaled[SMP_W-1:0];
      end
    end
  end

  always_comb begin
    for (int i = 0; i < SMP_PER_BEAT; i++) begin
      aaf_x[i].re = filtered[0][i];
      aaf_x[i].im = filtered[1][i];
      aaf_y[i].re = filtered[2][i];
      aaf_y[i].im = filtered[3][i];
    end
    aaf_side = side_q;
  end

endmodule
