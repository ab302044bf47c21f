module nsy_fsy_det
  import nsy_pkg::*;
  import nsy_fsy_pkg::*;
#(
    localparam int unsigned A_ENDS = 14,
    localparam int unsigned B_ENDS = 14,
    localparam int unsigned METRIC_W = 8,
    localparam int unsigned ACC_W = 15,
    localparam int unsigned THR_W = 23
) (
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic                                  flush,
    input  logic                                  beat_en,
    input  logic                                  qpsk,
    input  logic                                  dual,
    input  logic [             7:0]               thresh_mult,
    input  logic                                  clean_s3,
    input  logic                                  warm_s3,
    input  logic [      A_ENDS-1:0][METRIC_W-1:0] corr_det_ax_s3,
    input  logic [      A_ENDS-1:0][METRIC_W-1:0] corr_det_ay_s3,
    input  logic [      A_ENDS-1:0][         1:0] corr_det_qax_s3,
    input  logic [      A_ENDS-1:0][         1:0] corr_det_qay_s3,
    input  logic [      B_ENDS-1:0][METRIC_W-1:0] corr_det_bx_s3,
    input  logic [      B_ENDS-1:0][METRIC_W-1:0] corr_det_by_s3,
    input  logic [      B_ENDS-1:0][         1:0] corr_det_qbx_s3,
    input  logic [      B_ENDS-1:0][         1:0] corr_det_qby_s3,
    output logic                                  det_fly_clean_s5,
    output logic [SYM_PER_BEAT-1:0]               det_fly_cand_s5,
    output logic [SYM_PER_BEAT-1:0][METRIC_W-1:0] det_fly_metric_s5,
    output logic [SYM_PER_BEAT-1:0][         1:0] det_fly_qa_s5,
    output logic [SYM_PER_BEAT-1:0]               det_fly_sel_y_s5,
    output logic [SYM_PER_BEAT-1:0]               det_fly_b_found_s5,
    output logic [SYM_PER_BEAT-1:0][         2:0] det_fly_b_offset_s5,
    output logic [SYM_PER_BEAT-1:0][         1:0] det_fly_qb_s5,
    output logic [SYM_PER_BEAT-1:0]               det_fly_degen_s5,
    output logic                                  det_fly_best_valid_s5,
    output logic [             2:0]               det_fly_best_lane_s5,
    output logic [       ACC_W-1:0]               det_noise_acc
);

  localparam int unsigned OFFSETS = 7;
  localparam int unsigned CENTRE = 3;

  logic [METRIC_W-1:0] metric_min;
  assign metric_min = qpsk ? METRIC_W'(64) : METRIC_W'(32);

  // noise estimate and threshold
  logic [ACC_W-1:0] acc_q;
  logic [THR_W-1:0] thr_q;
  logic [10:0] noise_sum_s5_q;

  function automatic logic detects(input logic [METRIC_W-1:0] metric,
                                   input logic [METRIC_W-1:0] floor_metric,
                                   input logic [THR_W-1:0] threshold);
    return (metric >= floor_metric) && (24'({metric, 11'd0}) > 24'(threshold));
  endfunction

  // s3 detection at every end, e_j is end j + CENTRE
  logic live;
  logic [A_ENDS-1:0] det_ax;
  logic [A_ENDS-1:0] det_ay;
  logic [B_ENDS-1:0] det_bx;
  logic [B_ENDS-1:0] det_by;

  assign live = clean_s3 && warm_s3;

  always_comb begin
    for (int r = 0; r < A_ENDS; r++) begin
      det_ax[r] = live && detects(corr_det_ax_s3[r], metric_min, thr_q);
      det_ay[r] = dual && live && detects(corr_det_ay_s3[r], metric_min, thr_q);
    end
    for (int r = 0; r < B_ENDS; r++) begin
      det_bx[r] = dual && live && detects(corr_det_bx_s3[r], metric_min, thr_q);
      det_by[r] = dual && live && detects(corr_det_by_s3[r], metric_min, thr_q);
    end
  end

  // offsets in the order 0, -1, +1, -2, +2, -3, +3, the first largest wins
  typedef struct packed {
    logic [METRIC_W-1:0] metric;
    logic [2:0] offset;
    logic [1:0] quadrant;
  } b_end_t;

  // The earlier offsets sit on the left of every compare and keep a tie, so the tree of
  // three levels picks the same end as a scan in that order.
  function automatic b_end_t b_pick(input b_end_t left, input b_end_t right);
    return (right.metric > left.metric) ? right : left;
  endfunction

  function automatic b_end_t b_best_of(input logic [B_ENDS-1:0][METRIC_W-1:0] metric,
                                       input logic [B_ENDS-1:0][1:0] quadrant, input int centre);
    b_end_t [OFFSETS-1:0] leaf;
    b_end_t early;
    b_end_t late;
    for (int k = 0; k < OFFSETS; k++) begin
      int offset;
      offset = (k % 2 == 0) ? k / 2 : -((k + 1) / 2);
      leaf[k].metric = metric[centre+offset];
      leaf[k].offset = 3'(offset);
      leaf[k].quadrant = quadrant[centre+offset];
    end
    early = b_pick(b_pick(leaf[0], leaf[1]), b_pick(leaf[2], leaf[3]));
    late  = b_pick(b_pick(leaf[4], leaf[5]), leaf[6]);
    return b_pick(early, late);
  endfunction

  logic [SYM_PER_BEAT-1:0][METRIC_W-1:0] bx_best;
  logic [SYM_PER_BEAT-1:0][METRIC_W-1:0] by_best;
  logic [SYM_PER_BEAT-1:0][2:0] bx_offset;
  logic [SYM_PER_BEAT-1:0][2:0] by_offset;
  logic [SYM_PER_BEAT-1:0][1:0] qbx;
  logic [SYM_PER_BEAT-1:0][1:0] qby;

  always_comb begin
    for (int j = 0; j < SYM_PER_BEAT; j++) begin
      b_end_t best_x;
      b_end_t best_y;
      best_x = b_best_of(corr_det_bx_s3, corr_det_qbx_s3, j + CENTRE);
      best_y = b_best_of(corr_det_by_s3, corr_det_qby_s3, j + CENTRE);
      bx_best[j] = best_x.metric;
      by_best[j] = best_y.metric;
      bx_offset[j] = best_x.offset;
      by_offset[j] = best_y.offset;
      qbx[j] = best_x.quadrant;
      qby[j] = best_y.quadrant;
    end
  end

  // s3 candidate per lane, pattern a first, then a pair on pattern b
  logic [SYM_PER_BEAT-1:0] cand;
  logic [SYM_PER_BEAT-1:0] sel_y;
  logic [SYM_PER_BEAT-1:0][METRIC_W-1:0] cand_metric;
  logic [SYM_PER_BEAT-1:0][1:0] cand_quadrant;
  logic [SYM_PER_BEAT-1:0] cand_degen;

  always_comb begin
    for (int j = 0; j < SYM_PER_BEAT; j++) begin
      logic a_sel_y;
      logic a_det;
      logic a_pair;
      logic b_sel_y;
      logic b_det;
      a_sel_y = dual && (corr_det_ay_s3[j+CENTRE] > corr_det_ax_s3[j+CENTRE]);
      a_det = a_sel_y ? det_ay[j+CENTRE] : det_ax[j+CENTRE];
      a_pair = a_sel_y ? |det_ax[j+:OFFSETS] : |det_ay[j+:OFFSETS];
      b_sel_y = corr_det_by_s3[j+CENTRE] > corr_det_bx_s3[j+CENTRE];
      b_det = b_sel_y ? (det_by[j+CENTRE] && |det_bx[j+:OFFSETS]) :
          (det_bx[j+CENTRE] && |det_by[j+:OFFSETS]);
      cand[j] = a_det || b_det;
      if (a_det || !b_det) begin
        sel_y[j] = a_sel_y;
        cand_metric[j] = a_sel_y ? corr_det_ay_s3[j+CENTRE] : corr_det_ax_s3[j+CENTRE];
        cand_quadrant[j] = a_sel_y ? corr_det_qay_s3[j+CENTRE] : corr_det_qax_s3[j+CENTRE];
        cand_degen[j] = a_pair;
      end else begin
        sel_y[j] = b_sel_y;
        cand_metric[j] = b_sel_y ? corr_det_by_s3[j+CENTRE] : corr_det_bx_s3[j+CENTRE];
        cand_quadrant[j] = b_sel_y ? corr_det_qby_s3[j+CENTRE] : corr_det_qbx_s3[j+CENTRE];
        cand_degen[j] = 1'b1;
      end
    end
  end

  // s4 candidates and the pattern b check
  logic clean_s4_q;
  logic [SYM_PER_BEAT-1:0] cand_s4_q;
  logic [SYM_PER_BEAT-1:0] sel_y_s4_q;
  logic [SYM_PER_BEAT-1:0][METRIC_W-1:0] metric_s4_q;
  logic [SYM_PER_BEAT-1:0][1:0] qa_s4_q;
  logic [SYM_PER_BEAT-1:0] degen_s4_q;
  logic [SYM_PER_BEAT-1:0][METRIC_W-1:0] bx_best_s4_q;
  logic [SYM_PER_BEAT-1:0][METRIC_W-1:0] by_best_s4_q;
  logic [SYM_PER_BEAT-1:0][2:0] bx_offset_s4_q;
  logic [SYM_PER_BEAT-1:0][2:0] by_offset_s4_q;
  logic [SYM_PER_BEAT-1:0][1:0] qbx_s4_q;
  logic [SYM_PER_BEAT-1:0][1:0] qby_s4_q;
  logic [3:0][8:0] pair_sum_s4_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clean_s4_q <= 1'b0;
    end else if (flush) begin
      clean_s4_q <= 1'b0;
    end else if (beat_en) begin
      clean_s4_q <= clean_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_en) begin
      cand_s4_q <= cand;
      sel_y_s4_q <= sel_y;
      metric_s4_q <= cand_metric;
      qa_s4_q <= cand_quadrant;
      degen_s4_q <= cand_degen;
      bx_best_s4_q <= bx_best;
      by_best_s4_q <= by_best;
      bx_offset_s4_q <= bx_offset;
      by_offset_s4_q <= by_offset;
      qbx_s4_q <= qbx;
      qby_s4_q <= qby;
      for (int k = 0; k < 4; k++) begin
        pair_sum_s4_q[k] <= 9'(corr_det_ax_s3[2*k+CENTRE]) + 9'(corr_det_ax_s3[2*k+CENTRE+1]);
      end
    end
  end

  // s5 best lane of the step
  // verilator lint_off UNUSEDSIGNAL
  // the search needs only the lane of the best candidate
  best_t best;
  // verilator lint_on UNUSEDSIGNAL
  logic best_valid;
  logic [2:0] best_lane;

  always_comb begin
    best = best_of8(cand_s4_q, metric_s4_q);
    best_valid = best.valid;
    best_lane = best.lane;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      det_fly_clean_s5 <= 1'b0;
      det_fly_cand_s5 <= '0;
      det_fly_best_valid_s5 <= 1'b0;
    end else if (flush) begin
      det_fly_clean_s5 <= 1'b0;
      det_fly_cand_s5 <= '0;
      det_fly_best_valid_s5 <= 1'b0;
    end else if (beat_en) begin
      det_fly_clean_s5 <= clean_s4_q;
      det_fly_cand_s5 <= cand_s4_q;
      det_fly_best_valid_s5 <= best_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_en) begin
      det_fly_metric_s5 <= metric_s4_q;
      det_fly_best_lane_s5 <= best_lane;
      noise_sum_s5_q <= 11'(pair_sum_s4_q[0]) + 11'(pair_sum_s4_q[1]) +
          11'(pair_sum_s4_q[2]) + 11'(pair_sum_s4_q[3]);
      det_fly_sel_y_s5 <= sel_y_s4_q;
      det_fly_qa_s5 <= qa_s4_q;
      det_fly_degen_s5 <= degen_s4_q;
      for (int j = 0; j < SYM_PER_BEAT; j++) begin
        det_fly_b_found_s5[j] <= dual &&
            ((sel_y_s4_q[j] ? bx_best_s4_q[j] : by_best_s4_q[j]) >= metric_min);
        det_fly_b_offset_s5[j] <= sel_y_s4_q[j] ? bx_offset_s4_q[j] : by_offset_s4_q[j];
        det_fly_qb_s5[j] <= sel_y_s4_q[j] ? qbx_s4_q[j] : qby_s4_q[j];
      end
    end
  end

  // noise loop, one beat
  logic signed [ACC_W+1:0] noise_diff;
  logic signed [ACC_W+1:0] noise_step;
  assign noise_diff = $signed({2'b00, noise_sum_s5_q, 4'd8}) - $signed({2'b00, acc_q});
  assign noise_step = noise_diff >>> 4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_q <= '0;
      thr_q <= '0;
    end else if (flush) begin
      acc_q <= '0;
      thr_q <= '0;
    end else if (beat_en) begin
      if (det_fly_clean_s5) begin
        acc_q <= ACC_W'($signed({2'b00, acc_q}) + noise_step);
      end
      thr_q <= THR_W'(acc_q) * THR_W'(thresh_mult);
    end
  end

  assign det_noise_acc = acc_q;

endmodule
