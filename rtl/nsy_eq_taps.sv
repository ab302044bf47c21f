module nsy_eq_taps
  import nsy_pkg::*;
  import nsy_eq_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  logic                sup_tap_flush,
    input  logic                sup_tap_freeze,
    input  logic                sup_tap_ortho,
    input  logic                win_tap_load,
    input  taps_t               win_tap_staging,
    input  logic                win_tap_advance,
    input  logic                win_tap_update_e,
    input  logic                win_tap_dp_e,
    input  logic   [STEP_W-1:0] win_tap_step_e,
    input  cplx_t  [  TAPS-1:0] win_tap_wx_e,
    input  cplx_t  [  TAPS-1:0] win_tap_wy_e,
    input  err_t                err_tap_x_e,
    input  err_t                err_tap_y_e,
    output taps_t               tap_all_taps,
    output coefs_t              tap_sym_coefs
);

  logic update_u1;
  logic dp_u1;
  logic [STEP_W-1:0] step_u1;
  logic update_u2;
  logic dp_u2;

  logic signed [ERR_W:0] err_x_sum_e;
  logic signed [ERR_W:0] err_y_sum_e;
  term_t [TAPS-1:0] term_x_e;
  term_t [TAPS-1:0] term_y_e;

  grad_t [TAPS-1:0] grad_xx_u1;
  grad_t [TAPS-1:0] grad_xy_u1;
  grad_t [TAPS-1:0] grad_yx_u1;
  grad_t [TAPS-1:0] grad_yy_u1;

  grad_t [TAPS-1:0] delta_xx_u2;
  grad_t [TAPS-1:0] delta_xy_u2;
  grad_t [TAPS-1:0] delta_yx_u2;
  grad_t [TAPS-1:0] delta_yy_u2;

  taps_t taps_q;
  taps_t taps_next;

  logic apply_x;
  logic apply_y;

  // rnd(g, s) as floor shift plus the last bit shifted out
  function automatic logic signed [GRAD_W-1:0] step_round(input logic signed [GRAD_W-1:0] grad,
                                                          input logic [STEP_W-1:0] step);
    logic signed [GRAD_W-1:0] shifted;
    if (step == '0) return grad;
    if (32'(step) >= GRAD_W) return '0;
    shifted = grad >>> step;
    return shifted + GRAD_W'(grad[step-1]);
  endfunction

  function automatic grad_t step_grad(input grad_t grad, input logic [STEP_W-1:0] step);
    grad_t delta;
    delta.re = step_round(grad.re, step);
    delta.im = step_round(grad.im, step);
    return delta;
  endfunction

  function automatic acc_t acc_step(input acc_t acc, input grad_t delta);
    acc_t result;
    result.re = acc_add(acc.re, delta.re);
    result.im = acc_add(acc.im, delta.im);
    return result;
  endfunction

  // loop control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_u1 <= 1'b0;
      dp_u1 <= 1'b0;
      step_u1 <= '0;
      update_u2 <= 1'b0;
      dp_u2 <= 1'b0;
    end else if (sup_tap_flush) begin
      update_u1 <= 1'b0;
      dp_u1 <= 1'b0;
      step_u1 <= '0;
      update_u2 <= 1'b0;
      dp_u2 <= 1'b0;
    end else if (win_tap_advance) begin
      update_u1 <= win_tap_update_e && !win_tap_load;
      dp_u1 <= win_tap_dp_e;
      step_u1 <= win_tap_step_e;
      update_u2 <= update_u1 && !win_tap_load;
      dp_u2 <= dp_u1;
    end
  end

  // rail sums shared by the three-multiply gradient
  assign err_x_sum_e = (ERR_W + 1)'(err_tap_x_e.re) + (ERR_W + 1)'(err_tap_x_e.im);
  assign err_y_sum_e = (ERR_W + 1)'(err_tap_y_e.re) + (ERR_W + 1)'(err_tap_y_e.im);

  always_comb begin
    for (int i = 0; i < TAPS; i++) begin
      term_x_e[i] = term_of(win_tap_wx_e[i]);
      term_y_e[i] = term_of(win_tap_wy_e[i]);
    end
  end

  // gradient
  always_ff @(posedge clk) begin
    if (win_tap_advance && win_tap_update_e) begin
      for (int i = 0; i < TAPS; i++) begin
        grad_xx_u1[i] <= grad_mul(err_tap_x_e, err_x_sum_e, term_x_e[i]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (win_tap_advance && win_tap_update_e && win_tap_dp_e) begin
      for (int i = 0; i < TAPS; i++) begin
        grad_xy_u1[i] <= grad_mul(err_tap_x_e, err_x_sum_e, term_y_e[i]);
        grad_yx_u1[i] <= grad_mul(err_tap_y_e, err_y_sum_e, term_x_e[i]);
        grad_yy_u1[i] <= grad_mul(err_tap_y_e, err_y_sum_e, term_y_e[i]);
      end
    end
  end

  // step
  always_ff @(posedge clk) begin
    if (win_tap_advance && update_u1) begin
      for (int i = 0; i < TAPS; i++) begin
        delta_xx_u2[i] <= step_grad(grad_xx_u1[i], step_u1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (win_tap_advance && update_u1 && dp_u1) begin
      for (int i = 0; i < TAPS; i++) begin
        delta_xy_u2[i] <= step_grad(grad_xy_u1[i], step_u1);
        delta_yx_u2[i] <= step_grad(grad_yx_u1[i], step_u1);
        delta_yy_u2[i] <= step_grad(grad_yy_u1[i], step_u1);
      end
    end
  end

  // accumulate, the ortho reload reads the X row before this beat
  assign apply_x = update_u2 && !sup_tap_freeze;
  assign apply_y = update_u2 && dp_u2 && !sup_tap_freeze;

  always_comb begin
    taps_next = taps_q;
    for (int i = 0; i < TAPS; i++) begin
      if (apply_x) taps_next.xx[i] = acc_step(taps_q.xx[i], delta_xx_u2[i]);
      if (apply_y) begin
        taps_next.xy[i] = acc_step(taps_q.xy[i], delta_xy_u2[i]);
        taps_next.yx[i] = acc_step(taps_q.yx[i], delta_yx_u2[i]);
        taps_next.yy[i] = acc_step(taps_q.yy[i], delta_yy_u2[i]);
      end
      if (sup_tap_ortho) begin
        taps_next.yy[i] = acc_conj(taps_q.xx[TAPS-1-i]);
        taps_next.yx[i] = acc_neg_conj(taps_q.xy[TAPS-1-i]);
      end
    end
    if (win_tap_load) taps_next = win_tap_staging;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taps_q <= taps_start();
    end else if (sup_tap_flush) begin
      taps_q <= taps_start();
    end else if (win_tap_advance) begin
      taps_q <= taps_next;
    end
  end

  assign tap_all_taps = taps_q;

  always_comb begin
    for (int i = 0; i < TAPS; i++) begin
      tap_sym_coefs.xx[i] = coef_of(taps_q.xx[i]);
      tap_sym_coefs.xy[i] = coef_of(taps_q.xy[i]);
      tap_sym_coefs.yx[i] = coef_of(taps_q.yx[i]);
      tap_sym_coefs.yy[i] = coef_of(taps_q.yy[i]);
    end
  end

endmodule
