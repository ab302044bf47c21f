module nsy_eq_err
  import nsy_pkg::*;
  import nsy_eq_pkg::*;
(
    input  logic                           clk,
    input  logic                           win_err_advance,
    input  logic                           win_err_use_r,
    input  logic                           win_err_use_e1,
    input  logic        [      LANE_W-1:0] win_err_lane_r,
    input  logic                           win_err_dd_r,
    input  logic                           win_err_dd_e1,
    input  logic                           win_err_qpsk_e1,
    input  rot_t                           phase_err_rot_r,
    input  cplx_t       [SYM_PER_BEAT-1:0] sym_err_row_r,
    output logic signed [       MOD_W-1:0] err_disp_mod_e1,
    output logic signed [     TRACK_W-1:0] err_phase_track_e1,
    output err_t                           err_tap_err_e2
);

  localparam int unsigned POWER_W = 2 * SYM_W + 2;
  localparam int unsigned ERR_PROD_W = SYM_W + MOD_W;

  cplx_t sym_e1;
  logic signed [ROT_W-1:0] re_cos_e1;
  logic signed [ROT_W-1:0] im_sin_e1;
  logic signed [ROT_W-1:0] im_cos_e1;
  logic signed [ROT_W-1:0] re_sin_e1;
  logic signed [SYM_W-1:0] point_re_e1;
  logic signed [SYM_W-1:0] point_im_e1;
  logic signed [ROT_W:0] derot_re;
  logic signed [ROT_W:0] derot_im;
  logic signed [SYM_W-1:0] decide_re;
  logic signed [SYM_W-1:0] decide_im;
  err_t dd_err;
  err_t cma_err;
  logic signed [TRACK_W:0] detect;
  logic signed [TRACK_W-1:0] detect_rounded;

  // modulus error
  function automatic logic signed [MOD_W-1:0] modulus_error(input cplx_t sym);
    logic signed [POWER_W-1:0] sym_re;
    logic signed [POWER_W-1:0] sym_im;
    logic signed [POWER_W-1:0] diff;
    sym_re = POWER_W'(sym.re);
    sym_im = POWER_W'(sym.im);
    diff   = POWER_W'(R2 + (1 << (MOD_SHIFT - 1))) - sym_re * sym_re - sym_im * sym_im;
    return MOD_W'(diff >>> MOD_SHIFT);
  endfunction

  // e = y * d, rounded
  function automatic logic signed [ERR_W-1:0] scale_error(input logic signed [SYM_W-1:0] rail,
                                                          input logic signed [MOD_W-1:0] modulus);
    logic signed [ERR_PROD_W-1:0] prod;
    prod = ERR_PROD_W'(rail) * ERR_PROD_W'(modulus) + ERR_PROD_W'(1 << (ERR_SHIFT - 1));
    return ERR_W'(prod >>> ERR_SHIFT);
  endfunction

  always_ff @(posedge clk) begin
    if (win_err_advance && win_err_use_r) begin
      sym_e1 <= sym_err_row_r[win_err_lane_r];
      err_disp_mod_e1 <= modulus_error(sym_err_row_r[win_err_lane_r]);
    end
  end

  // derotation products of the lane symbol
  always_ff @(posedge clk) begin
    if (win_err_advance && win_err_use_r && win_err_dd_r) begin
      re_cos_e1   <= ROT_W'(sym_err_row_r[win_err_lane_r].re) * ROT_W'(phase_err_rot_r.cos);
      im_sin_e1   <= ROT_W'(sym_err_row_r[win_err_lane_r].im) * ROT_W'(phase_err_rot_r.sin);
      im_cos_e1   <= ROT_W'(sym_err_row_r[win_err_lane_r].im) * ROT_W'(phase_err_rot_r.cos);
      re_sin_e1   <= ROT_W'(sym_err_row_r[win_err_lane_r].re) * ROT_W'(phase_err_rot_r.sin);
      point_re_e1 <= phase_err_rot_r.point_re;
      point_im_e1 <= phase_err_rot_r.point_im;
    end
  end

  // decision, taken in the derotated frame and applied in the frame of the symbol
  assign derot_re = (ROT_W + 1)'(re_cos_e1) + (ROT_W + 1)'(im_sin_e1);
  assign derot_im = (ROT_W + 1)'(im_cos_e1) - (ROT_W + 1)'(re_sin_e1);

  always_comb begin
    decide_re = point_re_e1;
    decide_im = point_im_e1;
    if (!win_err_qpsk_e1) begin
      if (derot_re < 0) begin
        decide_re = -point_re_e1;
        decide_im = -point_im_e1;
      end
    end else if (derot_re < 0 && derot_im >= 0) begin
      decide_re = -point_im_e1;
      decide_im = point_re_e1;
    end else if (derot_re < 0) begin
      decide_re = -point_re_e1;
      decide_im = -point_im_e1;
    end else if (derot_im < 0) begin
      decide_re = point_im_e1;
      decide_im = -point_re_e1;
    end
  end

  // phase detector Im(z conj(sign(z))), rounded into the tracker step
  always_comb begin
    detect = derot_re < 0 ? -(TRACK_W + 1)'(derot_im) : (TRACK_W + 1)'(derot_im);
    if (win_err_qpsk_e1) begin
      detect = detect - (derot_im < 0 ? -(TRACK_W + 1)'(derot_re) : (TRACK_W + 1)'(derot_re));
    end
    detect_rounded = TRACK_W'((detect + (TRACK_W + 1)'(1 << (TRACK_SHIFT - 1))) >>> TRACK_SHIFT);
  end

  assign err_phase_track_e1 = detect_rounded;

  assign dd_err.re = (ERR_W'(decide_re) - ERR_W'(sym_e1.re)) <<< DD_ERR_SHIFT;
  assign dd_err.im = (ERR_W'(decide_im) - ERR_W'(sym_e1.im)) <<< DD_ERR_SHIFT;
  assign cma_err.re = scale_error(sym_e1.re, err_disp_mod_e1);
  assign cma_err.im = scale_error(sym_e1.im, err_disp_mod_e1);

  always_ff @(posedge clk) begin
    if (win_err_advance && win_err_use_e1) begin
      err_tap_err_e2 <= win_err_dd_e1 ? dd_err : cma_err;
    end
  end

endmodule
