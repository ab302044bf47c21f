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
  localparam int unsigned SCALED_W = AAF_SUM_W - AAF_SHIFT;
  localparam logic signed [SCALED_W-1:0] SMP_MAX = SCALED_W'((1 << (SMP_W - 1)) - 1);

  typedef logic signed [SMP_W-1:0] rail_t;
  typedef logic signed [PAIR_W-1:0] pair_t;
  typedef logic signed [AAF_SUM_W-1:0] sum_t;

  logic [1:0] band, band_q;
  logic [2:0] raw_live;
  rail_t [RAILS-1:0][SMP_PER_BEAT-1:0] raw_now, raw_next, raw_centre;
  rail_t [RAILS-1:0][AAF_HALF-1:0] raw_tail;
  smp_side_t side_next, side_centre;
  rail_t [RAILS-1:0][SPAN-1:0] span;
  rail_t [RAILS-1:0][SMP_PER_BEAT-1:0] filtered;

  // band from the nominal step, which is static while the unit runs
  always_comb begin
    band = 2'(cfg_step_nominal <= AAF_STEP_EDGE[0]) + 2'(cfg_step_nominal <= AAF_STEP_EDGE[1]) +
        2'(cfg_step_nominal <= AAF_STEP_EDGE[2]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      band_q <= '0;
    end else if (band_q != band) begin
      band_q <= band;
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

  // beats accepted since reset or flush, saturating at three
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      raw_live <= '0;
    end else if (flush) begin
      raw_live <= '0;
    end else if (beat_en) begin
      raw_live <= {raw_live[1:0], 1'b1};
    end
  end

  assign aaf_live = raw_live[1];

  // input beats b + 1 and b, and the last samples of b - 1
  always_ff @(posedge clk) begin
    if (beat_en) begin
      raw_next   <= raw_now;
      raw_centre <= raw_next;
      for (int r = 0; r < RAILS; r++) begin
        raw_tail[r] <= raw_centre[r][SMP_PER_BEAT-1-:AAF_HALF];
      end
      side_next   <= in_side;
      side_centre <= side_next;
    end
  end

  // samples of the beat before the first one after a flush count as zero
  always_comb begin
    for (int r = 0; r < RAILS; r++) begin
      for (int i = 0; i < AAF_HALF; i++) begin
        span[r][i] = raw_live[2] ? raw_tail[r][i] : '0;
        span[r][SMP_PER_BEAT+AAF_HALF+i] = raw_next[r][i];
      end
      for (int i = 0; i < SMP_PER_BEAT; i++) begin
        span[r][AAF_HALF+i] = raw_centre[r][i];
      end
    end
  end

  // pair sums, shifted terms of the band, sum, rounding and saturation
  for (genvar r = 0; r < RAILS; r++) begin : g_rail
    for (genvar i = 0; i < SMP_PER_BEAT; i++) begin : g_sample
      pair_t [AAF_HALF:0] pair;
      sum_t [AAF_TERMS:0] level;
      logic signed [SCALED_W-1:0] scaled;

      always_comb begin
        pair[0] = PAIR_W'(span[r][AAF_HALF+i]);
        for (int k = 1; k <= AAF_HALF; k++) begin
          pair[k] = PAIR_W'(span[r][AAF_HALF+i-k]) + PAIR_W'(span[r][AAF_HALF+i+k]);
        end

        // a negative term enters as its ones complement, the bias adds the ones back
        for (int t = 0; t < AAF_TERMS; t++) begin
          level[t] = '0;
          for (int b = 0; b < AAF_BANDS; b++) begin
            if (band_q == 2'(b) && AAF_TERM[b][t].on) begin
              level[t] = (AAF_SUM_W'(pair[AAF_TERM_TAP[t]]) <<< AAF_TERM[b][t].shift) ^
                  {AAF_SUM_W{AAF_TERM[b][t].negative}};
            end
          end
        end
        level[AAF_TERMS] = AAF_SUM_W'(AAF_BIAS[band_q]);

        // balanced adder tree, the total ends in level 0
        for (int step = 1; step <= AAF_TERMS; step = 2 * step) begin
          for (int t = 0; t + step <= AAF_TERMS; t = t + 2 * step) begin
            level[t] = level[t] + level[t+step];
          end
        end

        scaled = SCALED_W'(level[0] >>> AAF_SHIFT);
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
    aaf_side = side_centre;
  end

endmodule
