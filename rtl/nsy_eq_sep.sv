module nsy_eq_sep
  import nsy_pkg::*;
  import nsy_eq_pkg::*;
(
    input  logic  clk,
    input  logic  rst_n,
    input  logic  sup_sep_flush,
    input  logic  win_sep_advance,
    input  logic  win_sep_load,
    input  logic  win_sep_use_r,
    input  logic  win_sep_use_e1,
    input  logic  win_sep_sample_e2,
    input  logic  win_sep_use_e2,
    input  logic  win_sep_add_e2,
    input  cplx_t sym_sep_lane_r,
    input  cplx_t sym_sep_before_r,
    input  err_t  err_sep_base_e2,
    output err_t  sep_tap_err_e3
);

  localparam int unsigned SQ_PROD_W = 2 * SYM_W + 1;
  localparam int unsigned LAG_PROD_W = 2 * SEP_SQ_W + 1;
  localparam int unsigned TERM_PROD_W = SYM_W + SEP_V_W;
  localparam int unsigned SUM_W_ERR = TERM_PROD_W + 1;
  localparam logic signed [SUM_W_ERR-1:0] ERR_MAX = SUM_W_ERR'((1 << (SEP_ERR_W - 1)) - 1);

  typedef struct packed {
    logic signed [SEP_SQ_W-1:0] im;
    logic signed [SEP_SQ_W-1:0] re;
  } square_t;

  typedef struct packed {
    logic signed [SEP_L_W-1:0] im;
    logic signed [SEP_L_W-1:0] re;
  } lag_t;

  typedef struct packed {
    logic signed [SEP_STATE_W-1:0] im;
    logic signed [SEP_STATE_W-1:0] re;
  } stat_t;

  cplx_t sym_e1;
  cplx_t sym_e2;
  square_t square_e1;
  square_t square_before_e1;
  square_t turned_e1;
  lag_t lag_e2;
  logic signed [SEP_V_W-1:0] proj_e2;
  logic signed [LAG_PROD_W-1:0] proj_raw;
  logic [SEP_STATE_W-1:0] mag_re;
  logic [SEP_STATE_W-1:0] mag_im;
  stat_t stat_q;
  stat_t stat_mean;
  logic signed [SEP_L_W-1:0] mean_proj;
  logic signed [SEP_L_W-1:0] mean_proj_e1;
  logic [SEP_STATE_W-1:0] mean_mag_re;
  logic [SEP_STATE_W-1:0] mean_mag_im;
  logic [SEP_STATE_W-1:0] mean_mag;
  logic mixed_e1;
  logic mixed_e2;
  logic axis_real;
  logic axis_negative;
  square_t square_now;
  logic signed [TERM_PROD_W-1:0] term_re;
  logic signed [TERM_PROD_W-1:0] term_im;
  err_t sum_err;

  // sq(u) = (rnd(ur^2 - ui^2, 8), rnd(2 ur ui, 8))
  function automatic square_t square_of(input cplx_t sym);
    logic signed [SQ_PROD_W-1:0] re_prod;
    logic signed [SQ_PROD_W-1:0] im_prod;
    square_t result;
    re_prod   = SQ_PROD_W'(sym.re) * SQ_PROD_W'(sym.re) - SQ_PROD_W'(sym.im) * SQ_PROD_W'(sym.im);
    im_prod   = (SQ_PROD_W'(sym.re) * SQ_PROD_W'(sym.im)) <<< 1;
    re_prod   = (re_prod + SQ_PROD_W'(1 << (SEP_SQ_SHIFT - 1))) >>> SEP_SQ_SHIFT;
    im_prod   = (im_prod + SQ_PROD_W'(1 << (SEP_SQ_SHIFT - 1))) >>> SEP_SQ_SHIFT;
    result.re = re_prod[SEP_SQ_W-1:0];
    result.im = im_prod[SEP_SQ_W-1:0];
    return result;
  endfunction

  function automatic logic signed [ERR_W-1:0] sat_err(input logic signed [SUM_W_ERR-1:0] value);
    if (value > ERR_MAX) return ERR_W'(ERR_MAX);
    if (value < -ERR_MAX) return -ERR_W'(ERR_MAX);
    return value[ERR_W-1:0];
  endfunction

  // axis of the smoothed statistic, 1 first, then -1, j and -j
  assign mag_re = stat_q.re[SEP_STATE_W-1] ? SEP_STATE_W'(-stat_q.re) : SEP_STATE_W'(stat_q.re);
  assign mag_im = stat_q.im[SEP_STATE_W-1] ? SEP_STATE_W'(-stat_q.im) : SEP_STATE_W'(stat_q.im);

  always_comb begin
    if (!stat_q.re[SEP_STATE_W-1] && (mag_re >= mag_im)) begin
      axis_real = 1'b1;
      axis_negative = 1'b0;
    end else if (stat_q.re[SEP_STATE_W-1] && (mag_re > mag_im)) begin
      axis_real = 1'b1;
      axis_negative = 1'b1;
    end else if (!stat_q.im[SEP_STATE_W-1] && (mag_im > mag_re)) begin
      axis_real = 1'b0;
      axis_negative = 1'b0;
    end else begin
      axis_real = 1'b0;
      axis_negative = 1'b1;
    end
  end

  // rnd(Qs, 6), the mean of l, and its projection on the axis
  assign stat_mean.re = (stat_q.re + SEP_STATE_W'(1 << (SEP_LEAK_SHIFT - 1))) >>> SEP_LEAK_SHIFT;
  assign stat_mean.im = (stat_q.im + SEP_STATE_W'(1 << (SEP_LEAK_SHIFT - 1))) >>> SEP_LEAK_SHIFT;

  always_comb begin
    case ({
      axis_real, axis_negative
    })
      2'b10:   mean_proj = SEP_L_W'(stat_mean.im);
      2'b11:   mean_proj = -SEP_L_W'(stat_mean.im);
      2'b00:   mean_proj = -SEP_L_W'(stat_mean.re);
      default: mean_proj = SEP_L_W'(stat_mean.re);
    endcase
  end

  // the term only acts on a row whose statistic is below half the separated value
  assign mean_mag_re = stat_mean.re[SEP_STATE_W-1] ? SEP_STATE_W'(-stat_mean.re) : SEP_STATE_W'(stat_mean.re);
  assign mean_mag_im = stat_mean.im[SEP_STATE_W-1] ? SEP_STATE_W'(-stat_mean.im) : SEP_STATE_W'(stat_mean.im);
  assign mean_mag = (mean_mag_re > mean_mag_im) ? mean_mag_re + (mean_mag_im >> 1) :
      mean_mag_im + (mean_mag_re >> 1);

  // squares, and s turned by conj(q) so that v is one product sum
  assign square_now = square_of(sym_sep_lane_r);

  always_ff @(posedge clk) begin
    if (win_sep_advance && win_sep_use_r) begin
      sym_e1 <= sym_sep_lane_r;
      square_e1 <= square_now;
      square_before_e1 <= square_of(sym_sep_before_r);
      mean_proj_e1 <= mean_proj;
      mixed_e1 <= mean_mag < SEP_STATE_W'(SEP_GATE);
      case ({
        axis_real, axis_negative
      })
        2'b10: turned_e1 <= square_now;
        2'b11: begin
          turned_e1.re <= -square_now.re;
          turned_e1.im <= -square_now.im;
        end
        2'b00: begin
          turned_e1.re <= square_now.im;
          turned_e1.im <= -square_now.re;
        end
        default: begin
          turned_e1.re <= -square_now.im;
          turned_e1.im <= square_now.re;
        end
      endcase
    end
  end

  // l = s conj(s'), v = rnd(Im(conj(q) (l - rnd(Qs, 6))), 8)
  assign proj_raw = LAG_PROD_W'(turned_e1.im) * LAG_PROD_W'(square_before_e1.re) -
      LAG_PROD_W'(turned_e1.re) * LAG_PROD_W'(square_before_e1.im) - LAG_PROD_W'(mean_proj_e1) +
      LAG_PROD_W'(1 << (SEP_V_SHIFT - 1));

  always_ff @(posedge clk) begin
    if (win_sep_advance && win_sep_use_e1) begin
      sym_e2 <= sym_e1;
      mixed_e2 <= mixed_e1;
      lag_e2.re <= SEP_L_W'(LAG_PROD_W'(square_e1.re) * LAG_PROD_W'(square_before_e1.re) +
                            LAG_PROD_W'(square_e1.im) * LAG_PROD_W'(square_before_e1.im));
      lag_e2.im <= SEP_L_W'(LAG_PROD_W'(square_e1.im) * LAG_PROD_W'(square_before_e1.re) -
                            LAG_PROD_W'(square_e1.re) * LAG_PROD_W'(square_before_e1.im));
      proj_e2 <= SEP_V_W'(proj_raw >>> SEP_V_SHIFT);
    end
  end

  // smoothed lag-one statistic
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_q <= '0;
    end else if (sup_sep_flush) begin
      stat_q <= '0;
    end else if (win_sep_advance && win_sep_load) begin
      stat_q <= '0;
    end else if (win_sep_advance && win_sep_sample_e2) begin
      stat_q.re <= stat_q.re - stat_mean.re + SEP_STATE_W'(lag_e2.re);
      stat_q.im <= stat_q.im - stat_mean.im + SEP_STATE_W'(lag_e2.im);
    end
  end

  // z = rnd(-j y v, 4) added to the CMA error
  assign term_re = (TERM_PROD_W'(sym_e2.im) * TERM_PROD_W'(proj_e2) +
                    TERM_PROD_W'(1 << (SEP_Z_SHIFT - 1))) >>> SEP_Z_SHIFT;
  assign term_im = (-(TERM_PROD_W'(sym_e2.re) * TERM_PROD_W'(proj_e2)) +
                    TERM_PROD_W'(1 << (SEP_Z_SHIFT - 1))) >>> SEP_Z_SHIFT;

  always_comb begin
    sum_err = err_sep_base_e2;
    if (win_sep_add_e2 && mixed_e2) begin
      sum_err.re = sat_err(SUM_W_ERR'(err_sep_base_e2.re) + SUM_W_ERR'(term_re));
      sum_err.im = sat_err(SUM_W_ERR'(err_sep_base_e2.im) + SUM_W_ERR'(term_im));
    end
  end

  always_ff @(posedge clk) begin
    if (win_sep_advance && win_sep_use_e2) begin
      sep_tap_err_e3 <= sum_err;
    end
  end

endmodule
