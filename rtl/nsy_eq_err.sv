module nsy_eq_err
  import nsy_pkg::*;
  import nsy_eq_pkg::*;
(
    input  logic                           clk,
    input  logic                           win_err_advance,
    input  logic                           win_err_use_r,
    input  logic                           win_err_use_e1,
    input  logic        [      LANE_W-1:0] win_err_lane_r,
    input  cplx_t       [SYM_PER_BEAT-1:0] sym_err_row_r,
    output logic signed [       MOD_W-1:0] err_disp_mod_e1,
    output err_t                           err_tap_err_e2
);

  localparam int unsigned POWER_W = 2 * SYM_W + 2;
  localparam int unsigned ERR_PROD_W = SYM_W + MOD_W;

  cplx_t sym_e1;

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

  always_ff @(posedge clk) begin
    if (win_err_advance && win_err_use_e1) begin
      err_tap_err_e2.re <= scale_error(sym_e1.re, err_disp_mod_e1);
      err_tap_err_e2.im <= scale_error(sym_e1.im, err_disp_mod_e1);
    end
  end

endmodule
