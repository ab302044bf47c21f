module nsy_fsy_win
  import nsy_pkg::*;
  import nsy_fsy_pkg::*;
#(
    localparam int unsigned METRIC_W = 8
) (
    input  logic                                          clk,
    input  logic                                          rst_n,
    input  logic                                          flush,
    input  logic                                          step_en,
    input  logic         [SYM_PER_BEAT-1:0]               fly_win_mask,
    input  logic         [SYM_PER_BEAT-1:0]               fly_win_cand,
    input  logic         [SYM_PER_BEAT-1:0][METRIC_W-1:0] fly_win_metric,
    input  cand_info_t   [SYM_PER_BEAT-1:0]               fly_win_info,
    input  logic         [             6:0]               fly_win_pos,
    input  logic                                          fly_win_clean,
    input  logic                                          fly_win_close,
    output logic                                          win_fly_valid,
    output win_outcome_e                                  win_fly_outcome,
    output logic signed  [             5:0]               win_fly_delta,
    output cand_info_t                                    win_fly_info
);

  // s7 inputs
  logic [SYM_PER_BEAT-1:0] win7_valid_q;
  logic [SYM_PER_BEAT-1:0][METRIC_W-1:0] win7_metric_q;
  cand_info_t [SYM_PER_BEAT-1:0] win7_info_q;
  logic [6:0] win7_pos_q;
  logic win7_any_q;
  logic win7_clean_q;
  logic win7_close_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win7_valid_q <= '0;
      win7_any_q   <= 1'b0;
      win7_clean_q <= 1'b0;
      win7_close_q <= 1'b0;
    end else if (flush) begin
      win7_valid_q <= '0;
      win7_any_q   <= 1'b0;
      win7_clean_q <= 1'b0;
      win7_close_q <= 1'b0;
    end else if (step_en) begin
      win7_valid_q <= fly_win_mask & fly_win_cand;
      win7_any_q   <= |fly_win_mask;
      win7_clean_q <= fly_win_clean;
      win7_close_q <= fly_win_close;
    end
  end

  always_ff @(posedge clk) begin
    if (step_en) begin
      win7_metric_q <= fly_win_metric;
      win7_info_q <= fly_win_info;
      win7_pos_q <= fly_win_pos;
    end
  end

  // s7 best lane of the step
  logic step_best_valid;
  logic [2:0] step_best_lane;
  logic [METRIC_W-1:0] step_best_metric;

  best_t step_best;

  always_comb begin
    step_best = best_of8(win7_valid_q, win7_metric_q);
    step_best_valid = step_best.valid;
    step_best_lane = step_best.lane;
    step_best_metric = step_best.metric;
  end

  logic win8_valid_q;
  logic [METRIC_W-1:0] win8_metric_q;
  logic [6:0] win8_pos_q;
  cand_info_t win8_info_q;
  logic win8_any_q;
  logic win8_clean_q;
  logic win8_close_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win8_valid_q <= 1'b0;
      win8_any_q   <= 1'b0;
      win8_clean_q <= 1'b0;
      win8_close_q <= 1'b0;
    end else if (flush) begin
      win8_valid_q <= 1'b0;
      win8_any_q   <= 1'b0;
      win8_clean_q <= 1'b0;
      win8_close_q <= 1'b0;
    end else if (step_en) begin
      win8_valid_q <= step_best_valid;
      win8_any_q   <= win7_any_q;
      win8_clean_q <= win7_clean_q;
      win8_close_q <= win7_close_q;
    end
  end

  always_ff @(posedge clk) begin
    if (step_en) begin
      win8_metric_q <= step_best_metric;
      win8_pos_q <= win7_pos_q + 7'(step_best_lane);
      win8_info_q <= win7_info_q[step_best_lane];
    end
  end

  // s8 running best over the window and the close decision
  logic run_valid_q;
  logic [METRIC_W-1:0] run_metric_q;
  logic [6:0] run_pos_q;
  cand_info_t run_info_q;
  logic run_blind_q;
  logic run_take;
  logic run_valid;
  logic [6:0] run_pos;
  cand_info_t run_info;
  logic run_blind;

  assign run_take  = win8_valid_q && (!run_valid_q || win8_metric_q > run_metric_q);
  assign run_valid = run_valid_q || win8_valid_q;
  assign run_pos   = run_take ? win8_pos_q : run_pos_q;
  assign run_info  = run_take ? win8_info_q : run_info_q;
  assign run_blind = run_blind_q || (win8_any_q && !win8_clean_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_valid_q <= 1'b0;
      run_blind_q <= 1'b0;
      win_fly_valid <= 1'b0;
      win_fly_outcome <= WIN_NONE;
      win_fly_delta <= '0;
    end else if (flush) begin
      run_valid_q <= 1'b0;
      run_blind_q <= 1'b0;
      win_fly_valid <= 1'b0;
      win_fly_outcome <= WIN_NONE;
      win_fly_delta <= '0;
    end else if (step_en) begin
      if (win8_close_q) begin
        run_valid_q   <= 1'b0;
        run_blind_q   <= 1'b0;
        win_fly_valid <= 1'b1;
        if (run_blind) begin
          win_fly_outcome <= WIN_BLIND;
        end else if (run_valid) begin
          win_fly_outcome <= WIN_HIT;
        end else begin
          win_fly_outcome <= WIN_MISS;
        end
        win_fly_delta <= 6'(8'sd63 - $signed({1'b0, run_pos}));
      end else begin
        run_valid_q   <= run_valid;
        run_blind_q   <= run_blind;
        win_fly_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (step_en) begin
      if (run_take) begin
        run_metric_q <= win8_metric_q;
        run_pos_q <= win8_pos_q;
        run_info_q <= win8_info_q;
      end
      if (win8_close_q) begin
        win_fly_info <= run_info;
      end
    end
  end

endmodule
