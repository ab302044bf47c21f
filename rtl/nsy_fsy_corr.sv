module nsy_fsy_corr
  import nsy_pkg::*;
#(
    localparam int unsigned HIST_W   = 88,
    localparam int unsigned A_ENDS   = 14,
    localparam int unsigned B_ENDS   = 14,
    localparam int unsigned GROUPS   = 8,
    localparam int unsigned METRIC_W = 8
) (
    input  logic                                   clk,
    input  logic                                   beat_en,
    input  logic                                   qpsk,
    input  logic  [PREAMBLE_LEN-1:0]               pattern_a,
    input  logic  [PREAMBLE_LEN-1:0]               pattern_b,
    input  cplx_t [SYM_PER_BEAT-1:0]               in_x,
    input  cplx_t [SYM_PER_BEAT-1:0]               in_y,
    output logic  [      A_ENDS-1:0][METRIC_W-1:0] corr_det_ax_s3,
    output logic  [      A_ENDS-1:0][METRIC_W-1:0] corr_det_ay_s3,
    output logic  [      A_ENDS-1:0][         1:0] corr_det_qax_s3,
    output logic  [      A_ENDS-1:0][         1:0] corr_det_qay_s3,
    output logic  [      B_ENDS-1:0][METRIC_W-1:0] corr_det_bx_s3,
    output logic  [      B_ENDS-1:0][METRIC_W-1:0] corr_det_by_s3,
    output logic  [      B_ENDS-1:0][         1:0] corr_det_qbx_s3,
    output logic  [      B_ENDS-1:0][         1:0] corr_det_qby_s3
);

  localparam int unsigned CORRS = 2 * A_ENDS + 2 * B_ENDS;
  localparam int unsigned RAILS = 2;
  localparam int unsigned GROUP_W = 4;
  localparam int unsigned SUM_W = 8;

  // sign history, bit 80 + i is lane i of the newest beat
  logic [HIST_W-1:0] hist_xr_q;
  logic [HIST_W-1:0] hist_xi_q;
  logic [HIST_W-1:0] hist_yr_q;
  logic [HIST_W-1:0] hist_yi_q;

  logic [SYM_PER_BEAT-1:0] sign_xr;
  logic [SYM_PER_BEAT-1:0] sign_xi;
  logic [SYM_PER_BEAT-1:0] sign_yr;
  logic [SYM_PER_BEAT-1:0] sign_yi;

  always_comb begin
    for (int i = 0; i < SYM_PER_BEAT; i++) begin
      sign_xr[i] = in_x[i].re[SYM_W-1];
      sign_xi[i] = in_x[i].im[SYM_W-1];
      sign_yr[i] = in_y[i].re[SYM_W-1];
      sign_yi[i] = in_y[i].im[SYM_W-1];
    end
  end

  always_ff @(posedge clk) begin
    if (beat_en) begin
      hist_xr_q <= {sign_xr, hist_xr_q[HIST_W-1:SYM_PER_BEAT]};
      hist_xi_q <= {sign_xi, hist_xi_q[HIST_W-1:SYM_PER_BEAT]};
      hist_yr_q <= {sign_yr, hist_yr_q[HIST_W-1:SYM_PER_BEAT]};
      hist_yi_q <= {sign_yi, hist_yi_q[HIST_W-1:SYM_PER_BEAT]};
    end
  end

  // window selection, correlation c is (stream, pattern, end)
  logic [CORRS-1:0][RAILS-1:0][PREAMBLE_LEN-1:0] window;

  always_comb begin
    for (int r = 0; r < A_ENDS; r++) begin
      window[r][0]        = hist_xr_q[6+r+:PREAMBLE_LEN] ^ pattern_a;
      window[r][1]        = hist_xi_q[6+r+:PREAMBLE_LEN] ^ pattern_a;
      window[A_ENDS+r][0] = hist_yr_q[6+r+:PREAMBLE_LEN] ^ pattern_a;
      window[A_ENDS+r][1] = hist_yi_q[6+r+:PREAMBLE_LEN] ^ pattern_a;
    end
    for (int r = 0; r < B_ENDS; r++) begin
      window[2*A_ENDS+r][0]        = hist_xr_q[6+r+:PREAMBLE_LEN] ^ pattern_b;
      window[2*A_ENDS+r][1]        = hist_xi_q[6+r+:PREAMBLE_LEN] ^ pattern_b;
      window[2*A_ENDS+B_ENDS+r][0] = hist_yr_q[6+r+:PREAMBLE_LEN] ^ pattern_b;
      window[2*A_ENDS+B_ENDS+r][1] = hist_yi_q[6+r+:PREAMBLE_LEN] ^ pattern_b;
    end
  end

  // s1 group popcounts
  logic [CORRS-1:0][RAILS-1:0][GROUPS-1:0][GROUP_W-1:0] group_s1_q;

  always_ff @(posedge clk) begin
    if (beat_en) begin
      for (int c = 0; c < CORRS; c++) begin
        for (int rail = 0; rail < RAILS; rail++) begin
          for (int g = 0; g < GROUPS; g++) begin
            group_s1_q[c][rail][g] <= GROUP_W'($countones(window[c][rail][8*g+:8]));
          end
        end
      end
    end
  end

  // s2 correlation values, 64 - 2 * mismatches
  logic signed [CORRS-1:0][RAILS-1:0][SUM_W-1:0] value_s2_q;

  always_ff @(posedge clk) begin
    if (beat_en) begin
      for (int c = 0; c < CORRS; c++) begin
        for (int rail = 0; rail < RAILS; rail++) begin
          logic [SUM_W-1:0] mismatches;
          mismatches = '0;
          for (int g = 0; g < GROUPS; g++) begin
            mismatches = mismatches + SUM_W'(group_s1_q[c][rail][g]);
          end
          value_s2_q[c][rail] <= SUM_W'(PREAMBLE_LEN) - (mismatches << 1);
        end
      end
    end
  end

  // s3 metric and quadrant
  logic [CORRS-1:0][METRIC_W-1:0] metric;
  logic [CORRS-1:0][1:0] quadrant;

  always_comb begin
    for (int c = 0; c < CORRS; c++) begin
      logic signed [SUM_W-1:0] value_re;
      logic signed [SUM_W-1:0] value_im;
      logic [METRIC_W-1:0] mag_re;
      logic [METRIC_W-1:0] mag_im;
      value_re = value_s2_q[c][0];
      value_im = value_s2_q[c][1];
      mag_re   = value_re[SUM_W-1] ? METRIC_W'(-value_re) : METRIC_W'(value_re);
      mag_im   = value_im[SUM_W-1] ? METRIC_W'(-value_im) : METRIC_W'(value_im);
      if (qpsk) begin
        metric[c] = mag_re + mag_im;
        unique case ({
          value_re[SUM_W-1], value_im[SUM_W-1]
        })
          2'b00:   quadrant[c] = 2'd0;
          2'b10:   quadrant[c] = 2'd1;
          2'b11:   quadrant[c] = 2'd2;
          default: quadrant[c] = 2'd3;
        endcase
      end else begin
        metric[c]   = mag_re;
        quadrant[c] = value_re[SUM_W-1] ? 2'd2 : 2'd0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat_en) begin
      for (int r = 0; r < A_ENDS; r++) begin
        corr_det_ax_s3[r]  <= metric[r];
        corr_det_ay_s3[r]  <= metric[A_ENDS+r];
        corr_det_qax_s3[r] <= quadrant[r];
        corr_det_qay_s3[r] <= quadrant[A_ENDS+r];
      end
      for (int r = 0; r < B_ENDS; r++) begin
        corr_det_bx_s3[r]  <= metric[2*A_ENDS+r];
        corr_det_by_s3[r]  <= metric[2*A_ENDS+B_ENDS+r];
        corr_det_qbx_s3[r] <= quadrant[2*A_ENDS+r];
        corr_det_qby_s3[r] <= quadrant[2*A_ENDS+B_ENDS+r];
      end
    end
  end

endmodule
