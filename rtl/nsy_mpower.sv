module nsy_mpower
  import nsy_pkg::*;
(
    input  logic               clk,
    input  logic               beat_en,
    input  logic               mode_qpsk,
    input  cplx_t              power_sym,
    output logic signed [15:0] power_re,
    output logic signed [15:0] power_im
);

  localparam int unsigned SQ_W = 2 * SYM_W + 1;
  localparam int unsigned U_W = SQ_W - 7;
  localparam int unsigned P_W = 2 * U_W + 1;
  localparam logic signed [P_W-1:0] POWER_MAX = P_W'(2 ** 15 - 1);

  logic signed [SYM_W:0] sum_ab;
  logic signed [SYM_W:0] diff_ab;
  logic signed [SQ_W-1:0] square_re_s1;
  logic signed [SQ_W-1:0] square_im_s1;
  // the rounded values fit the narrower registers, so the top bits are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [SQ_W-1:0] bpsk_re;
  logic signed [SQ_W-1:0] bpsk_im;
  logic signed [SQ_W-1:0] half_re;
  logic signed [SQ_W-1:0] half_im;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [15:0] bpsk_re_s2;
  logic signed [15:0] bpsk_im_s2;
  logic signed [U_W-1:0] half_re_s2;
  logic signed [U_W-1:0] half_im_s2;
  logic signed [U_W-1:0] half_re_short;
  logic signed [U_W-1:0] half_im_short;
  logic signed [U_W:0] sum_u_s2;
  logic signed [U_W:0] diff_u_s2;
  logic signed [P_W-1:0] fourth_re_s3;
  logic signed [P_W-1:0] fourth_im_s3;
  logic signed [15:0] bpsk_re_s3;
  logic signed [15:0] bpsk_im_s3;
  logic signed [P_W-1:0] quad_re;
  logic signed [P_W-1:0] quad_im;

  function automatic logic signed [15:0] sat_power(input logic signed [P_W-1:0] value);
    if (value > POWER_MAX) return 16'(POWER_MAX);
    if (value < -POWER_MAX) return 16'(-POWER_MAX);
    return $signed(value[15:0]);
  endfunction

  // exact square
  assign sum_ab  = (SYM_W + 1)'(power_sym.re) + (SYM_W + 1)'(power_sym.im);
  assign diff_ab = (SYM_W + 1)'(power_sym.re) - (SYM_W + 1)'(power_sym.im);

  always_ff @(posedge clk) begin
    if (beat_en) begin
      square_re_s1 <= SQ_W'(sum_ab * diff_ab);
      square_im_s1 <= SQ_W'(power_sym.re * power_sym.im) <<< 1;
    end
  end

  // second power for bpsk, halved square for qpsk
  assign bpsk_re = (square_re_s1 + SQ_W'(8)) >>> 4;
  assign bpsk_im = (square_im_s1 + SQ_W'(8)) >>> 4;
  assign half_re = (square_re_s1 + SQ_W'(64)) >>> 7;
  assign half_im = (square_im_s1 + SQ_W'(64)) >>> 7;

  assign half_re_short = $signed(half_re[U_W-1:0]);
  assign half_im_short = $signed(half_im[U_W-1:0]);

  // the sum and difference for the fourth power are formed here, so the next
  // stage holds the multiply alone
  always_ff @(posedge clk) begin
    if (beat_en) begin
      bpsk_re_s2 <= $signed(bpsk_re[15:0]);
      bpsk_im_s2 <= $signed(bpsk_im[15:0]);
      half_re_s2 <= half_re_short;
      half_im_s2 <= half_im_short;
      sum_u_s2   <= (U_W + 1)'(half_re_short) + (U_W + 1)'(half_im_short);
      diff_u_s2  <= (U_W + 1)'(half_re_short) - (U_W + 1)'(half_im_short);
    end
  end

  // fourth power
  always_ff @(posedge clk) begin
    if (beat_en) begin
      fourth_re_s3 <= P_W'(sum_u_s2 * diff_u_s2);
      fourth_im_s3 <= P_W'(half_re_s2 * half_im_s2) <<< 1;
      bpsk_re_s3   <= bpsk_re_s2;
      bpsk_im_s3   <= bpsk_im_s2;
    end
  end

  assign quad_re = (fourth_re_s3 + P_W'(32)) >>> 6;
  assign quad_im = (fourth_im_s3 + P_W'(32)) >>> 6;

  always_ff @(posedge clk) begin
    if (beat_en) begin
      power_re <= mode_qpsk ? sat_power(quad_re) : bpsk_re_s3;
      power_im <= mode_qpsk ? sat_power(quad_im) : bpsk_im_s3;
    end
  end

endmodule
