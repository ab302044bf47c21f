module nsy_pol_comb
  import nsy_pkg::*;
  import nsy_pol_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    pol_comb_flush,
    input  logic                    pol_comb_accept,
    input  logic                    csr_comb_sp,
    input  fade_t                   sup_comb_fade,
    input  logic      [PHASE_W-1:0] est_comb_theta,
    input  logic      [PHASE_W-1:0] est_comb_phi,
    input  logic                    in_comb_valid,
    input  smp_beat_t               in_comb_beat,
    output logic                    comb_tr_valid,
    output smp_beat_t               comb_tr_beat,
    output logic                    comb_lag_load,
    output logic      [       15:0] comb_sts_alpha
);

  localparam int unsigned PROD_W = WGT_W + SMP_W;
  localparam int unsigned SUM_W = PROD_W + 2;
  localparam int unsigned SQ_W = 2 * WGT_W;
  localparam wgt_t WGT_ONE = wgt_t'(32767);
  localparam logic [15:0] ALPHA_ONE = 16'd32766;

  typedef logic signed [SMP_W-1:0] smp_t;

  // weight pipeline
  wgt_t half_cos_w1_q;
  wgt_t half_sin_w1_q;
  wgt_t phi_cos_w1_q;
  wgt_t phi_sin_w1_q;
  wgt_t wgt_x_w2_q;
  wgt_t wgt_yr_w2_q;
  wgt_t wgt_yi_w2_q;
  logic [15:0] alpha_w2_q;

  // datapath
  logic prod_valid_c1_q;
  logic sum_valid_c2_q;
  logic out_pulse_q;
  smp_beat_t beat_c1_q;
  logic signed [PROD_W-1:0] prod_c1_q[SMP_PER_BEAT][6];
  smp_beat_t beat_c2_q;

  function automatic smp_t sat_smp(input logic signed [SUM_W-WGT_SHIFT-1:0] value);
    if (value > $signed((SUM_W - WGT_SHIFT)'(2 ** (SMP_W - 1) - 1))) begin
      return smp_t'(2 ** (SMP_W - 1) - 1);
    end else if (value < -$signed((SUM_W - WGT_SHIFT)'(2 ** (SMP_W - 1) - 1))) begin
      return -smp_t'(2 ** (SMP_W - 1) - 1);
    end
    return value[SMP_W-1:0];
  endfunction

  function automatic wgt_t rnd_wgt(input logic signed [SQ_W-1:0] value);
    return WGT_W'((value + SQ_W'(1 << (WGT_SHIFT - 1))) >>> WGT_SHIFT);
  endfunction

  // w1, table lookups
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_cos_w1_q <= WGT_ONE;
      half_sin_w1_q <= '0;
      phi_cos_w1_q  <= WGT_ONE;
      phi_sin_w1_q  <= '0;
    end else if (pol_comb_flush) begin
      half_cos_w1_q <= WGT_ONE;
      half_sin_w1_q <= '0;
      phi_cos_w1_q  <= WGT_ONE;
      phi_sin_w1_q  <= '0;
    end else if (pol_comb_accept) begin
      logic [PHASE_W-1:0] half_angle;
      half_angle = PHASE_W'(({1'b0, est_comb_theta} + 1'b1) >> 1);
      half_cos_w1_q <= pol_cos(half_angle);
      half_sin_w1_q <= pol_sin(half_angle);
      phi_cos_w1_q  <= pol_cos(est_comb_phi);
      phi_sin_w1_q  <= pol_sin(est_comb_phi);
    end
  end

  // w2, combiner weights
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wgt_x_w2_q  <= WGT_ONE;
      wgt_yr_w2_q <= '0;
      wgt_yi_w2_q <= '0;
      alpha_w2_q  <= ALPHA_ONE;
    end else if (pol_comb_flush) begin
      wgt_x_w2_q  <= WGT_ONE;
      wgt_yr_w2_q <= '0;
      wgt_yi_w2_q <= '0;
      alpha_w2_q  <= ALPHA_ONE;
    end else if (pol_comb_accept) begin
      wgt_x_w2_q  <= half_cos_w1_q;
      wgt_yr_w2_q <= rnd_wgt(SQ_W'(half_sin_w1_q) * SQ_W'(phi_cos_w1_q));
      wgt_yi_w2_q <= rnd_wgt(-(SQ_W'(half_sin_w1_q) * SQ_W'(phi_sin_w1_q)));
      alpha_w2_q  <= 16'(rnd_wgt(SQ_W'(half_cos_w1_q) * SQ_W'(half_cos_w1_q)));
    end
  end

  // c1, products
  always_ff @(posedge clk) begin
    if (pol_comb_accept) begin
      beat_c1_q <= in_comb_beat;
      for (int smp = 0; smp < SMP_PER_BEAT; smp++) begin
        prod_c1_q[smp][0] <= PROD_W'(wgt_x_w2_q) * PROD_W'($signed(in_comb_beat.x[smp].re));
        prod_c1_q[smp][1] <= PROD_W'(wgt_x_w2_q) * PROD_W'($signed(in_comb_beat.x[smp].im));
        prod_c1_q[smp][2] <= PROD_W'(wgt_yr_w2_q) * PROD_W'($signed(in_comb_beat.y[smp].re));
        prod_c1_q[smp][3] <= PROD_W'(wgt_yi_w2_q) * PROD_W'($signed(in_comb_beat.y[smp].im));
        prod_c1_q[smp][4] <= PROD_W'(wgt_yr_w2_q) * PROD_W'($signed(in_comb_beat.y[smp].im));
        prod_c1_q[smp][5] <= PROD_W'(wgt_yi_w2_q) * PROD_W'($signed(in_comb_beat.y[smp].re));
      end
    end
  end

  // c2, sums, or the input unchanged in dp
  always_ff @(posedge clk) begin
    if (pol_comb_accept) begin
      beat_c2_q <= beat_c1_q;
      beat_c2_q.side.fade <= tag_in_fade(sup_comb_fade, beat_c1_q.side.tag);
      if (csr_comb_sp) begin
        for (int smp = 0; smp < SMP_PER_BEAT; smp++) begin
          logic signed [SUM_W-1:0] sum_re;
          logic signed [SUM_W-1:0] sum_im;
          sum_re = SUM_W'(prod_c1_q[smp][0]) + SUM_W'(prod_c1_q[smp][2]) - SUM_W'(prod_c1_q[smp][3])
                 + SUM_W'(1 << (WGT_SHIFT - 1));
          sum_im = SUM_W'(prod_c1_q[smp][1]) + SUM_W'(prod_c1_q[smp][4]) + SUM_W'(prod_c1_q[smp][5])
                 + SUM_W'(1 << (WGT_SHIFT - 1));
          beat_c2_q.x[smp].re <= sat_smp((SUM_W - WGT_SHIFT)'(sum_re >>> WGT_SHIFT));
          beat_c2_q.x[smp].im <= sat_smp((SUM_W - WGT_SHIFT)'(sum_im >>> WGT_SHIFT));
          beat_c2_q.y[smp] <= '0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prod_valid_c1_q <= 1'b0;
      sum_valid_c2_q <= 1'b0;
      out_pulse_q <= 1'b0;
    end else if (pol_comb_flush) begin
      prod_valid_c1_q <= 1'b0;
      sum_valid_c2_q <= 1'b0;
      out_pulse_q <= 1'b0;
    end else begin
      if (pol_comb_accept) begin
        prod_valid_c1_q <= in_comb_valid;
        sum_valid_c2_q  <= prod_valid_c1_q;
      end
      out_pulse_q <= pol_comb_accept && prod_valid_c1_q;
    end
  end

  assign comb_tr_valid  = out_pulse_q;
  assign comb_tr_beat   = beat_c2_q;
  assign comb_lag_load  = sum_valid_c2_q;
  assign comb_sts_alpha = alpha_w2_q;

endmodule
