module nsy_cfe_est
  import nsy_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           beat_en,
    input  logic                           flush,
    input  logic                           mode_qpsk,
    input  logic                           mode_dp,
    input  logic        [             3:0] win_log2,
    input  cplx_t       [SYM_PER_BEAT-1:0] est_x,
    input  cplx_t       [SYM_PER_BEAT-1:0] est_y,
    input  logic                           power_valid,
    input  logic                           power_slip,
    input  logic                           power_excluded,
    input  logic                           sum_valid,
    input  logic                           sum_excluded,
    input  logic                           sum_loop_en,
    output logic                           close_valid,
    output logic                           close_clean,
    output logic                           close_loop_en,
    output logic        [             3:0] close_win,
    output logic signed [            39:0] close_re,
    output logic signed [            39:0] close_im,
    output logic signed [            39:0] close_fine_re,
    output logic signed [            39:0] close_fine_im
);

  localparam int unsigned LANES = STREAMS * SYM_PER_BEAT;
  localparam int unsigned PROD_W = 32;
  localparam int unsigned DIFF_W = 24;
  localparam int unsigned BEAT_W = DIFF_W + 4;
  localparam int unsigned ACC_W = 40;
  localparam int unsigned WIN_W = 10;

  logic signed [15:0] power_re_a9[LANES];
  logic signed [15:0] power_im_a9[LANES];
  logic signed [15:0] last_re_q[STREAMS];
  logic signed [15:0] last_im_q[STREAMS];
  logic signed [15:0] held_re_q[LANES];
  logic signed [15:0] held_im_q[LANES];
  logic signed [DIFF_W-1:0] diff_re_a10[LANES];
  logic signed [DIFF_W-1:0] diff_im_a10[LANES];
  logic signed [DIFF_W-1:0] lag_re_a10[LANES];
  logic signed [DIFF_W-1:0] lag_im_a10[LANES];
  logic signed [BEAT_W-1:0] beat_re_sum;
  logic signed [BEAT_W-1:0] beat_im_sum;
  logic signed [BEAT_W-1:0] beat_re_a11;
  logic signed [BEAT_W-1:0] beat_im_a11;
  logic signed [BEAT_W-1:0] fine_re_sum;
  logic signed [BEAT_W-1:0] fine_im_sum;
  logic signed [BEAT_W-1:0] fine_re_a11;
  logic signed [BEAT_W-1:0] fine_im_a11;
  logic signed [ACC_W-1:0] acc_re_q;
  logic signed [ACC_W-1:0] acc_im_q;
  logic signed [ACC_W-1:0] acc_re_next;
  logic signed [ACC_W-1:0] acc_im_next;
  logic signed [ACC_W-1:0] fine_acc_re_q;
  logic signed [ACC_W-1:0] fine_acc_im_q;
  logic signed [ACC_W-1:0] fine_acc_re_next;
  logic signed [ACC_W-1:0] fine_acc_im_next;
  logic dirty_q;
  logic [WIN_W-1:0] count_q;
  logic [WIN_W-1:0] count_last;
  logic [3:0] win_eff;
  logic [3:0] win_q;
  logic [3:0] win_open;
  logic window_last;

  // m-th power per symbol
  for (genvar lane = 0; lane < LANES; lane++) begin : g_power
    nsy_mpower u_power (
        .clk      (clk),
        .beat_en  (beat_en),
        .mode_qpsk(mode_qpsk),
        .power_sym(lane < SYM_PER_BEAT ? est_x[lane%SYM_PER_BEAT] : est_y[lane%SYM_PER_BEAT]),
        .power_re (power_re_a9[lane]),
        .power_im (power_im_a9[lane])
    );
  end

  // previous symbol across beats
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned stream = 0; stream < STREAMS; stream++) begin
        last_re_q[stream] <= '0;
        last_im_q[stream] <= '0;
      end
    end else if (flush) begin
      for (int unsigned stream = 0; stream < STREAMS; stream++) begin
        last_re_q[stream] <= '0;
        last_im_q[stream] <= '0;
      end
    end else if (beat_en && power_valid) begin
      for (int unsigned stream = 0; stream < STREAMS; stream++) begin
        last_re_q[stream] <= power_excluded ? '0 : power_re_a9[stream*SYM_PER_BEAT+SYM_PER_BEAT-1];
        last_im_q[stream] <= power_excluded ? '0 : power_im_a9[stream*SYM_PER_BEAT+SYM_PER_BEAT-1];
      end
    end
  end

  // powers of the previous beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        held_re_q[lane] <= '0;
        held_im_q[lane] <= '0;
      end
    end else if (flush) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        held_re_q[lane] <= '0;
        held_im_q[lane] <= '0;
      end
    end else if (beat_en && power_valid) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        held_re_q[lane] <= power_excluded ? '0 : power_re_a9[lane];
        held_im_q[lane] <= power_excluded ? '0 : power_im_a9[lane];
      end
    end
  end

  typedef struct packed {
    logic signed [DIFF_W-1:0] re;
    logic signed [DIFF_W-1:0] im;
  } diff_t;

  // each differential is one sum of two products with its rounding constant, and the
  // rounded result fits 24 bits
  function automatic diff_t conj_round(
      input logic signed [15:0] w_re, input logic signed [15:0] w_im,
      input logic signed [15:0] v_re, input logic signed [15:0] v_im);
    logic signed [PROD_W:0] sum_re;
    logic signed [PROD_W:0] sum_im;
    /* verilator lint_off UNUSEDSIGNAL */
    logic signed [PROD_W:0] round_re;
    logic signed [PROD_W:0] round_im;
    /* verilator lint_on UNUSEDSIGNAL */
    sum_re = (PROD_W + 1)'(w_re) * (PROD_W + 1)'(v_re) + (PROD_W + 1)'(w_im) * (PROD_W + 1)'(v_im);
    sum_im = (PROD_W + 1)'(w_im) * (PROD_W + 1)'(v_re) - (PROD_W + 1)'(w_re) * (PROD_W + 1)'(v_im);
    round_re = (sum_re + (PROD_W + 1)'(128)) >>> 8;
    round_im = (sum_im + (PROD_W + 1)'(128)) >>> 8;
    return '{re: round_re[DIFF_W-1:0], im: round_im[DIFF_W-1:0]};
  endfunction

  // differential products
  for (genvar lane = 0; lane < LANES; lane++) begin : g_diff
    localparam int unsigned STREAM = lane / SYM_PER_BEAT;
    logic signed [15:0] prev_re;
    logic signed [15:0] prev_im;
    logic signed [15:0] back_re;
    logic signed [15:0] back_im;
    diff_t diff;
    diff_t lag;

    // symbol 0 of a slipped beat has no neighbour, so its differential is zero
    if (lane % SYM_PER_BEAT == 0) begin : g_first
      assign prev_re = power_slip ? '0 : last_re_q[STREAM];
      assign prev_im = power_slip ? '0 : last_im_q[STREAM];
    end else begin : g_inner
      assign prev_re = power_re_a9[lane-1];
      assign prev_im = power_im_a9[lane-1];
    end

    assign diff = conj_round(power_re_a9[lane], power_im_a9[lane], prev_re, prev_im);

    // same symbol one beat back, none across a slip
    assign back_re = power_slip ? '0 : held_re_q[lane];
    assign back_im = power_slip ? '0 : held_im_q[lane];
    assign lag = conj_round(power_re_a9[lane], power_im_a9[lane], back_re, back_im);

    always_ff @(posedge clk) begin
      if (beat_en) begin
        if (STREAM == 0 || mode_dp) begin
          diff_re_a10[lane] <= diff.re;
          diff_im_a10[lane] <= diff.im;
          lag_re_a10[lane]  <= lag.re;
          lag_im_a10[lane]  <= lag.im;
        end else begin
          diff_re_a10[lane] <= '0;
          diff_im_a10[lane] <= '0;
          lag_re_a10[lane]  <= '0;
          lag_im_a10[lane]  <= '0;
        end
      end
    end
  end

  // beat sums, each one carry-save sum of 16 differentials
  always_comb begin
    beat_re_sum = '0;
    beat_im_sum = '0;
    fine_re_sum = '0;
    fine_im_sum = '0;
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      beat_re_sum = beat_re_sum + BEAT_W'(diff_re_a10[lane]);
      beat_im_sum = beat_im_sum + BEAT_W'(diff_im_a10[lane]);
      fine_re_sum = fine_re_sum + BEAT_W'(lag_re_a10[lane]);
      fine_im_sum = fine_im_sum + BEAT_W'(lag_im_a10[lane]);
    end
  end

  always_ff @(posedge clk) begin
    if (beat_en) begin
      beat_re_a11 <= beat_re_sum;
      beat_im_a11 <= beat_im_sum;
      fine_re_a11 <= fine_re_sum;
      fine_im_a11 <= fine_im_sum;
    end
  end

  // window, kept at the length it opened with
  assign win_eff = (win_log2 < 4'd2) ? 4'd2 : (win_log2 > 4'd10) ? 4'd10 : win_log2;
  assign win_open = (count_q == '0) ? win_eff : win_q;
  assign count_last = (WIN_W'(1'b1) << win_open) - WIN_W'(1'b1);
  assign window_last = (count_q == count_last);
  assign acc_re_next = acc_re_q + ACC_W'(beat_re_a11);
  assign acc_im_next = acc_im_q + ACC_W'(beat_im_a11);
  assign fine_acc_re_next = fine_acc_re_q + ACC_W'(fine_re_a11);
  assign fine_acc_im_next = fine_acc_im_q + ACC_W'(fine_im_a11);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
      win_q <= '0;
      dirty_q <= 1'b0;
      acc_re_q <= '0;
      acc_im_q <= '0;
      fine_acc_re_q <= '0;
      fine_acc_im_q <= '0;
      close_valid <= 1'b0;
      close_clean <= 1'b0;
      close_loop_en <= 1'b0;
      close_win <= '0;
    end else if (flush) begin
      count_q <= '0;
      win_q <= '0;
      dirty_q <= 1'b0;
      acc_re_q <= '0;
      acc_im_q <= '0;
      fine_acc_re_q <= '0;
      fine_acc_im_q <= '0;
      close_valid <= 1'b0;
      close_clean <= 1'b0;
      close_loop_en <= 1'b0;
      close_win <= '0;
    end else if (beat_en) begin
      close_valid   <= sum_valid && window_last;
      close_clean   <= !(dirty_q || sum_excluded);
      close_loop_en <= sum_loop_en;
      close_win     <= win_open;
      if (sum_valid) begin
        win_q <= win_open;
        if (window_last) begin
          count_q <= '0;
          dirty_q <= 1'b0;
          acc_re_q <= '0;
          acc_im_q <= '0;
          fine_acc_re_q <= '0;
          fine_acc_im_q <= '0;
        end else begin
          count_q <= count_q + 1'b1;
          dirty_q <= dirty_q || sum_excluded;
          acc_re_q <= acc_re_next;
          acc_im_q <= acc_im_next;
          fine_acc_re_q <= fine_acc_re_next;
          fine_acc_im_q <= fine_acc_im_next;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat_en) begin
      close_re <= acc_re_next;
      close_im <= acc_im_next;
      close_fine_re <= fine_acc_re_next;
      close_fine_im <= fine_acc_im_next;
    end
  end

endmodule
