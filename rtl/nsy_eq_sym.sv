module nsy_eq_sym
  import nsy_pkg::*;
  import nsy_eq_pkg::*;
(
    input  logic              clk,
    input  logic              win_sym_advance,
    input  logic              win_sym_dp_a,
    input  logic              win_sym_dp_m,
    input  logic              win_sym_dp_t1,
    input  logic              win_sym_dp_t2,
    input  term_t  [TAPS-1:0] win_sym_wx_a,
    input  term_t  [TAPS-1:0] win_sym_wy_a,
    input  coefs_t            tap_sym_coefs,
    output cplx_t             sym_map_x_r,
    output cplx_t             sym_map_y_r
);

  typedef logic signed [PAIR_W-1:0] pair_t;
  typedef pair_t [1:0] part_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  gauss_t [TAPS-1:0] prod_xx_m;
  gauss_t [TAPS-1:0] prod_xy_m;
  gauss_t [TAPS-1:0] prod_yx_m;
  gauss_t [TAPS-1:0] prod_yy_m;

  part_t part_xx_re_t1;
  part_t part_xx_im_t1;
  part_t part_xy_re_t1;
  part_t part_xy_im_t1;
  part_t part_yx_re_t1;
  part_t part_yx_im_t1;
  part_t part_yy_re_t1;
  part_t part_yy_im_t1;

  sum_t sum_x_re_t2;
  sum_t sum_x_im_t2;
  sum_t sum_y_re_t2;
  sum_t sum_y_im_t2;

  // tap products
  always_ff @(posedge clk) begin
    if (win_sym_advance) begin
      for (int i = 0; i < TAPS; i++) begin
        prod_xx_m[i] <= coef_mul(tap_sym_coefs.xx[i], win_sym_wx_a[i]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (win_sym_advance && win_sym_dp_a) begin
      for (int i = 0; i < TAPS; i++) begin
        prod_xy_m[i] <= coef_mul(tap_sym_coefs.xy[i], win_sym_wy_a[i]);
        prod_yx_m[i] <= coef_mul(tap_sym_coefs.yx[i], win_sym_wx_a[i]);
        prod_yy_m[i] <= coef_mul(tap_sym_coefs.yy[i], win_sym_wy_a[i]);
      end
    end
  end

  // partial sums over taps 0-3 and 4-6, real rail k1 - k3, imaginary rail k1 + k2
  function automatic part_t part_re(input gauss_t [TAPS-1:0] prod);
    part_t part;
    part[0] = PAIR_W'(prod[0].k1) - PAIR_W'(prod[0].k3) + PAIR_W'(prod[1].k1) - PAIR_W'(prod[1].k3) +
        PAIR_W'(prod[2].k1) - PAIR_W'(prod[2].k3) + PAIR_W'(prod[3].k1) - PAIR_W'(prod[3].k3);
    part[1] = PAIR_W'(prod[4].k1) - PAIR_W'(prod[4].k3) + PAIR_W'(prod[5].k1) - PAIR_W'(prod[5].k3) +
        PAIR_W'(prod[6].k1) - PAIR_W'(prod[6].k3);
    return part;
  endfunction

  function automatic part_t part_im(input gauss_t [TAPS-1:0] prod);
    part_t part;
    part[0] = PAIR_W'(prod[0].k1) + PAIR_W'(prod[0].k2) + PAIR_W'(prod[1].k1) + PAIR_W'(prod[1].k2) +
        PAIR_W'(prod[2].k1) + PAIR_W'(prod[2].k2) + PAIR_W'(prod[3].k1) + PAIR_W'(prod[3].k2);
    part[1] = PAIR_W'(prod[4].k1) + PAIR_W'(prod[4].k2) + PAIR_W'(prod[5].k1) + PAIR_W'(prod[5].k2) +
        PAIR_W'(prod[6].k1) + PAIR_W'(prod[6].k2);
    return part;
  endfunction

  always_ff @(posedge clk) begin
    if (win_sym_advance) begin
      part_xx_re_t1 <= part_re(prod_xx_m);
      part_xx_im_t1 <= part_im(prod_xx_m);
    end
  end

  always_ff @(posedge clk) begin
    if (win_sym_advance && win_sym_dp_m) begin
      part_xy_re_t1 <= part_re(prod_xy_m);
      part_xy_im_t1 <= part_im(prod_xy_m);
      part_yx_re_t1 <= part_re(prod_yx_m);
      part_yx_im_t1 <= part_im(prod_yx_m);
      part_yy_re_t1 <= part_re(prod_yy_m);
      part_yy_im_t1 <= part_im(prod_yy_m);
    end
  end

  // row sums, hxy left out of SP windows
  function automatic sum_t row_sum(input part_t own_part, input part_t other_part,
                                   input logic use_other);
    sum_t total;
    total = SUM_W'(own_part[0]) + SUM_W'(own_part[1]);
    if (use_other) total = total + SUM_W'(other_part[0]) + SUM_W'(other_part[1]);
    return total;
  endfunction

  always_ff @(posedge clk) begin
    if (win_sym_advance) begin
      sum_x_re_t2 <= row_sum(part_xx_re_t1, part_xy_re_t1, win_sym_dp_t1);
      sum_x_im_t2 <= row_sum(part_xx_im_t1, part_xy_im_t1, win_sym_dp_t1);
    end
  end

  always_ff @(posedge clk) begin
    if (win_sym_advance && win_sym_dp_t1) begin
      sum_y_re_t2 <= row_sum(part_yx_re_t1, part_yy_re_t1, 1'b1);
      sum_y_im_t2 <= row_sum(part_yx_im_t1, part_yy_im_t1, 1'b1);
    end
  end

  // round and saturate
  always_ff @(posedge clk) begin
    if (win_sym_advance) begin
      sym_map_x_r.re <= round_sat_sym(sum_x_re_t2);
      sym_map_x_r.im <= round_sat_sym(sum_x_im_t2);
    end
  end

  always_ff @(posedge clk) begin
    if (win_sym_advance && win_sym_dp_t2) begin
      sym_map_y_r.re <= round_sat_sym(sum_y_re_t2);
      sym_map_y_r.im <= round_sat_sym(sum_y_im_t2);
    end
  end

endmodule
