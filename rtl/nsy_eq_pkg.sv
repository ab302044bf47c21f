package nsy_eq_pkg;

  import nsy_pkg::*;

  // butterfly geometry
  localparam int unsigned TAPS = 7;
  localparam int unsigned HEAD = 2;
  localparam int unsigned TAIL = 3;
  localparam int unsigned WIN_LEN = TAIL + T2_PER_BEAT + HEAD;
  localparam int unsigned LANE_W = $clog2(SYM_PER_BEAT);

  // arithmetic widths
  localparam int unsigned ACC_W = 24;
  localparam int unsigned COEF_W = 12;
  localparam int unsigned ACC_DROP = ACC_W - COEF_W;
  localparam int unsigned PROD_W = SMP_W + COEF_W + 1;
  localparam int unsigned PAIR_W = PROD_W + 2;
  localparam int unsigned SUM_W = 26;
  localparam int unsigned OUT_SHIFT = 9;
  localparam int unsigned MOD_W = 14;
  localparam int unsigned MOD_SHIFT = 6;
  localparam int unsigned ERR_W = 16;
  localparam int unsigned ERR_SHIFT = 8;
  localparam int unsigned GRAD_W = 25;
  localparam int unsigned STEP_W = 5;
  localparam int unsigned DECIM_W = 4;
  localparam int unsigned DISP_W = 16;
  localparam int unsigned DISP_STATE_W = 22;
  localparam int unsigned DISP_SHIFT = 6;
  localparam int unsigned DISP_SQ_SHIFT = 8;
  localparam int unsigned DISP_COUNT_W = 9;
  localparam int unsigned WIN_COUNT_W = 15;

  // decision-directed error
  localparam int unsigned LUT_W = 12;
  localparam int unsigned LUT_PHASE_W = 10;
  localparam int unsigned ROT_W = SYM_W + LUT_W;
  localparam int unsigned POINT_SHIFT = 3;
  localparam int unsigned DD_ERR_SHIFT = 3;
  localparam int unsigned PHASE_ROUND = 32;
  localparam int unsigned DIAGONAL = 128;
  localparam int unsigned SYM_POS_W = 4;
  localparam int unsigned CFE_AGE = 15;
  localparam int unsigned CPE_AGE = 33;
  localparam int unsigned CFE_KEEP = 8;
  localparam int unsigned CPE_KEEP = 8;
  localparam int unsigned PHASE_START_W = 6;
  localparam int unsigned DD_HOLD_W = 6;
  localparam int unsigned DD_HOLD_LOAD = 49;
  localparam int unsigned DD_SETTLE_W = 7;
  localparam int unsigned DD_SETTLE_LOAD = 64;
  localparam int unsigned STEP_MAX = 31;
  localparam int unsigned TRACK_W = 24;
  localparam int unsigned TRACK_SHIFT = 1;
  localparam int unsigned TRACK_FREQ_SHIFT = 6;

  // DP-BPSK separation and degenerate detection
  localparam int unsigned SEP_SQ_W = 12;
  localparam int unsigned SEP_SQ_SHIFT = 8;
  localparam int unsigned SEP_L_W = 24;
  localparam int unsigned SEP_V_W = 16;
  localparam int unsigned SEP_V_SHIFT = 8;
  localparam int unsigned SEP_Z_SHIFT = 4;
  localparam int unsigned SEP_ERR_W = 15;
  localparam int unsigned SEP_GATE = 1 << 15;
  localparam int unsigned SEP_STATE_W = 30;
  localparam int unsigned SEP_LEAK_SHIFT = 6;
  localparam int unsigned DEGEN_PROD_W = 2 * SYM_W + 1;
  localparam int unsigned DEGEN_STATE_W = 28;
  localparam int unsigned DEGEN_LEAK_SHIFT = 6;
  localparam int unsigned DEGEN_LIMIT = 1 << 21;

  // tap window
  localparam int unsigned TAP_COUNT = 4 * TAPS;

  localparam int signed R2 = 65536;

  // rrc transmit pulse at T/2, unit gain on a symbol centre
  localparam int START_COEF[TAPS] = '{-47, -18, 172, 295, 172, -18, -47};

  localparam logic signed [ACC_W-1:0] ACC_MAX = ACC_W'((1 << (ACC_W - 1)) - 1);
  localparam logic signed [SYM_W-1:0] SYM_MAX = SYM_W'((1 << (SYM_W - 1)) - 1);

  typedef struct packed {
    logic signed [ACC_W-1:0] im;
    logic signed [ACC_W-1:0] re;
  } acc_t;

  // coefficient with the sum of its rails for the three-multiply product
  typedef struct packed {
    logic signed [COEF_W:0]   sum;
    logic signed [COEF_W-1:0] im;
    logic signed [COEF_W-1:0] re;
  } coef_t;

  // sample with its rail sum and difference
  typedef struct packed {
    logic signed [SMP_W:0]   diff;
    logic signed [SMP_W:0]   sum;
    logic signed [SMP_W-1:0] re;
  } term_t;

  // the three products of one complex tap product
  typedef struct packed {
    logic signed [PROD_W-1:0] k3;
    logic signed [PROD_W-1:0] k2;
    logic signed [PROD_W-1:0] k1;
  } gauss_t;


  typedef struct packed {
    logic signed [ERR_W-1:0] im;
    logic signed [ERR_W-1:0] re;
  } err_t;

  typedef struct packed {
    logic signed [GRAD_W-1:0] im;
    logic signed [GRAD_W-1:0] re;
  } grad_t;

  // four branches of one tap set
  typedef struct packed {
    acc_t [TAPS-1:0] yy;
    acc_t [TAPS-1:0] yx;
    acc_t [TAPS-1:0] xy;
    acc_t [TAPS-1:0] xx;
  } taps_t;

  typedef struct packed {
    coef_t [TAPS-1:0] yy;
    coef_t [TAPS-1:0] yx;
    coef_t [TAPS-1:0] xy;
    coef_t [TAPS-1:0] xx;
  } coefs_t;

  typedef struct packed {
    logic swap;
    logic [1:0] delay_x;
    logic [1:0] delay_y;
  } map_t;

  // derotation values and decision point of one row
  typedef struct packed {
    logic signed [SYM_W-1:0] point_im;
    logic signed [SYM_W-1:0] point_re;
    logic signed [LUT_W-1:0] sin;
    logic signed [LUT_W-1:0] cos;
  } rot_t;

  // SNR table, t = 0 from 12 dB up to t = 4 below 3 dB
  function automatic logic [STEP_W-1:0] snr_step(input logic [STEP_W-1:0] base,
                                                 input logic [15:0] snr);
    logic [STEP_W:0] offset;
    logic [STEP_W:0] total;
    if (snr >= 16'd4096) offset = '0;
    else if (snr >= 16'd2048) offset = (STEP_W + 1)'(1);
    else if (snr >= 16'd1024) offset = (STEP_W + 1)'(2);
    else if (snr >= 16'd512) offset = (STEP_W + 1)'(3);
    else offset = (STEP_W + 1)'(4);
    total = (STEP_W + 1)'(base) + offset;
    if (total > (STEP_W + 1)'(STEP_MAX)) return STEP_W'(STEP_MAX);
    return total[STEP_W-1:0];
  endfunction

  function automatic logic signed [SYM_W-1:0] round_sat_sym(input logic signed [SUM_W-1:0] sum);
    logic signed [SUM_W-1:0] rounded;
    rounded = (sum + SUM_W'(1 << (OUT_SHIFT - 1))) >>> OUT_SHIFT;
    if (rounded > SUM_W'(SYM_MAX)) return SYM_MAX;
    if (rounded < -SUM_W'(SYM_MAX)) return -SYM_MAX;
    return rounded[SYM_W-1:0];
  endfunction

  function automatic logic signed [ACC_W-1:0] acc_add(input logic signed [ACC_W-1:0] acc,
                                                      input logic signed [GRAD_W-1:0] delta);
    logic signed [ACC_W+1:0] value;
    value = (ACC_W + 2)'(acc) + (ACC_W + 2)'(delta);
    if (value > (ACC_W + 2)'(ACC_MAX)) return ACC_MAX;
    if (value < -(ACC_W + 2)'(ACC_MAX)) return -ACC_MAX;
    return value[ACC_W-1:0];
  endfunction

  function automatic coef_t coef_of(input acc_t acc);
    coef_t coef;
    coef.re  = acc.re[ACC_W-1:ACC_DROP];
    coef.im  = acc.im[ACC_W-1:ACC_DROP];
    coef.sum = (COEF_W + 1)'(coef.re) + (COEF_W + 1)'(coef.im);
    return coef;
  endfunction

  function automatic term_t term_of(input cplx_t sample);
    term_t term;
    term.re   = sample.re;
    term.sum  = (SMP_W + 1)'(sample.re) + (SMP_W + 1)'(sample.im);
    term.diff = (SMP_W + 1)'(sample.im) - (SMP_W + 1)'(sample.re);
    return term;
  endfunction

  function automatic acc_t acc_conj(input acc_t acc);
    acc_t result;
    result.re = acc.re;
    result.im = -acc.im;
    return result;
  endfunction

  function automatic acc_t acc_neg_conj(input acc_t acc);
    acc_t result;
    result.re = -acc.re;
    result.im = acc.im;
    return result;
  endfunction

  function automatic taps_t taps_start();
    taps_t taps;
    taps = '0;
    for (int i = 0; i < TAPS; i++) begin
      taps.xx[i].re = ACC_W'(START_COEF[i] * (1 << ACC_DROP));
      taps.yy[i].re = ACC_W'(START_COEF[i] * (1 << ACC_DROP));
    end
    return taps;
  endfunction

  // c * s as k1 - k3 (real) and k1 + k2 (imaginary)
  function automatic gauss_t coef_mul(input coef_t coef, input term_t term);
    gauss_t prod;
    prod.k1 = PROD_W'(term.re) * PROD_W'(coef.sum);
    prod.k2 = PROD_W'(coef.re) * PROD_W'(term.diff);
    prod.k3 = PROD_W'(coef.im) * PROD_W'(term.sum);
    return prod;
  endfunction

  // gradient e * conj(w) as k1 + k2 (real) and k1 - k3 (imaginary)
  function automatic grad_t grad_mul(input err_t err, input logic signed [ERR_W:0] err_sum,
                                     input term_t term);
    logic signed [GRAD_W-1:0] k1;
    logic signed [GRAD_W-1:0] k2;
    logic signed [GRAD_W-1:0] k3;
    grad_t grad;
    k1 = GRAD_W'(term.re) * GRAD_W'(err_sum);
    k2 = GRAD_W'(err.im) * GRAD_W'(term.diff);
    k3 = GRAD_W'(err.re) * GRAD_W'(term.sum);
    grad.re = k1 + k2;
    grad.im = k1 - k3;
    return grad;
  endfunction

endpackage
