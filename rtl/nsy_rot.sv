module nsy_rot
  import nsy_pkg::*;
#(
    parameter bit COMPACT = 1'b0
) (
    input  logic        clk,
    input  logic        beat_en,
    input  logic  [9:0] rot_phase,
    input  cplx_t       rot_sym,
    output cplx_t       rot_out
);

  localparam int unsigned LUT_W = 12;
  localparam int unsigned PROD_W = SYM_W + LUT_W;
  localparam int unsigned ROT_SHIFT = LUT_W - 1;
  localparam logic signed [PROD_W:0] SYM_MAX = (PROD_W + 1)'(2 ** (SYM_W - 1) - 1);

  logic signed [LUT_W-1:0] lut_cos;
  logic signed [LUT_W-1:0] lut_sin;
  logic signed [LUT_W-1:0] cos_s1;
  logic signed [LUT_W-1:0] sin_s1;
  cplx_t sym_s1;
  logic signed [PROD_W:0] sum_re;
  logic signed [PROD_W:0] sum_im;
  logic signed [PROD_W:0] round_re;
  logic signed [PROD_W:0] round_im;

  function automatic logic signed [SYM_W-1:0] sat_sym(input logic signed [PROD_W:0] value);
    if (value > SYM_MAX) return SYM_W'(SYM_MAX);
    if (value < -SYM_MAX) return SYM_W'(-SYM_MAX);
    return $signed(value[SYM_W-1:0]);
  endfunction

  // table lookup
  nsy_sincos u_sincos (
      .rot_phase(rot_phase),
      .rot_cos  (lut_cos),
      .rot_sin  (lut_sin)
  );

  always_ff @(posedge clk) begin
    if (beat_en) begin
      cos_s1 <= lut_cos;
      sin_s1 <= lut_sin;
      sym_s1 <= rot_sym;
    end
  end

  // products
  if (!COMPACT) begin : g_products
    logic signed [PROD_W-1:0] re_cos_s2;
    logic signed [PROD_W-1:0] im_sin_s2;
    logic signed [PROD_W-1:0] im_cos_s2;
    logic signed [PROD_W-1:0] re_sin_s2;

    always_ff @(posedge clk) begin
      if (beat_en) begin
        re_cos_s2 <= PROD_W'(sym_s1.re) * PROD_W'(cos_s1);
        im_sin_s2 <= PROD_W'(sym_s1.im) * PROD_W'(sin_s1);
        im_cos_s2 <= PROD_W'(sym_s1.im) * PROD_W'(cos_s1);
        re_sin_s2 <= PROD_W'(sym_s1.re) * PROD_W'(sin_s1);
      end
    end

    assign sum_re = (PROD_W + 1)'(re_cos_s2) + (PROD_W + 1)'(im_sin_s2);
    assign sum_im = (PROD_W + 1)'(im_cos_s2) - (PROD_W + 1)'(re_sin_s2);
  end else begin : g_products
    // each output is one sum of two products, no deeper than a 16x16 multiply
    assign sum_re = (PROD_W + 1)'(sym_s1.re) * (PROD_W + 1)'(cos_s1)
        + (PROD_W + 1)'(sym_s1.im) * (PROD_W + 1)'(sin_s1);
    assign sum_im = (PROD_W + 1)'(sym_s1.im) * (PROD_W + 1)'(cos_s1)
        - (PROD_W + 1)'(sym_s1.re) * (PROD_W + 1)'(sin_s1);
  end

  // round and saturate
  assign round_re = (sum_re + (PROD_W + 1)'(2 ** (ROT_SHIFT - 1))) >>> ROT_SHIFT;
  assign round_im = (sum_im + (PROD_W + 1)'(2 ** (ROT_SHIFT - 1))) >>> ROT_SHIFT;

  always_ff @(posedge clk) begin
    if (beat_en) begin
      rot_out.re <= sat_sym(round_re);
      rot_out.im <= sat_sym(round_im);
    end
  end

endmodule
