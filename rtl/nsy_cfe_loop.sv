module nsy_cfe_loop (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               beat_en,
    input  logic               flush,
    input  logic               mode_qpsk,
    input  logic        [ 3:0] lpf_shift,
    input  logic        [ 4:0] kf,
    input  logic        [ 4:0] kr,
    input  logic               track,
    input  logic               tick_valid,
    input  logic               tick_clean,
    input  logic               tick_loop_en,
    input  logic        [ 3:0] tick_win_log2,
    input  logic signed [20:0] tick_estimate,
    output logic               update_valid,
    output logic               update_locked,
    output logic signed [39:0] update_value,
    output logic        [15:0] update_variance
);

  localparam int unsigned LOOP_W = 40;
  localparam int unsigned DIFF_W = LOOP_W + 1;
  localparam int unsigned VAR_W = 16;
  localparam logic [4:0] RATE_OFF = 5'd31;
  localparam int unsigned COUNT_W = 12;
  localparam int unsigned SHIFT_W = 4;
  // the held rate averages 2^16 symbols, 2^(13 - log2 W) windows
  localparam int unsigned BASE_LOG2 = 13;
  // register shifts are those of a window of 2^5 beats
  localparam logic [3:0] GAIN_LOG2 = 4'd5;
  localparam logic [4:0] KF_MAX = 5'd31;
  localparam logic [4:0] KR_MAX = 5'd30;

  logic signed [LOOP_W-1:0] estimate;
  logic signed [LOOP_W-1:0] smooth_q;
  logic signed [LOOP_W-1:0] rate_q;
  logic [VAR_W-1:0] variance_q;

  logic valid_a22;
  logic clean_a22;
  logic loop_en_a22;
  logic [3:0] lpf_a22;
  logic [4:0] kf_a22;
  logic [4:0] kr_a22;
  logic track_a22;
  logic signed [DIFF_W-1:0] diff_a22;
  logic valid_a23;
  logic clean_a23;
  logic loop_en_a23;
  logic [4:0] kf_a23;
  logic [4:0] kr_a23;
  logic track_a23;
  logic update_tracking;
  logic [VAR_W-1:0] dev_a23;
  logic [2:0] gain_offset;
  logic [5:0] kf_offset;
  logic [5:0] kr_offset;

  // the rounded step fits the smoother once wrapped to its width
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [DIFF_W-1:0] smooth_step;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [DIFF_W-1:0] diff_abs;
  logic [DIFF_W-1:0] diff_scaled;
  logic rate_on;
  logic signed [LOOP_W-1:0] rate_step;
  logic signed [LOOP_W-1:0] freq_step;
  logic signed [LOOP_W-1:0] rate_next;
  logic signed [VAR_W:0] var_diff;
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [VAR_W:0] var_step;
  /* verilator lint_on UNUSEDSIGNAL */

  logic [3:0] win_a22;
  logic [3:0] win_a23;
  logic [3:0] win_prev_q;
  logic win_prev_valid_q;
  logic win_longer;
  logic win_shorter;
  logic [3:0] win_up;
  logic [3:0] win_down;
  logic signed [LOOP_W-1:0] rate_base;
  logic signed [LOOP_W-1:0] held_base;
  logic [COUNT_W-1:0] count_base;
  logic [COUNT_W-1:0] quiet_base;
  logic [COUNT_W-1:0] count_full_a23;
  logic [COUNT_W-1:0] count_full_a24;
  logic [SHIFT_W-1:0] shift_cap;
  logic [COUNT_W-1:0] count_q;
  logic [COUNT_W-1:0] count_next;
  logic [COUNT_W-1:0] quiet_q;
  logic held_mature;
  logic update_hold;
  logic [SHIFT_W-1:0] held_shift;
  logic signed [LOOP_W-1:0] held_q;
  logic held_valid_a25;
  logic [SHIFT_W-1:0] held_shift_a25;
  logic signed [LOOP_W-1:0] held_diff_a25;
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [DIFF_W-1:0] held_step;
  /* verilator lint_on UNUSEDSIGNAL */

  // Rounding as a shift plus the last bit shifted out, which lets every
  // rounded term join the add that consumes it as a carry-in.
  function automatic logic signed [DIFF_W-1:0] round_shift(input logic signed [DIFF_W-1:0] value,
                                                           input logic [4:0] shift);
    if (shift == 5'd0) return value;
    return (value >>> shift) + $signed(DIFF_W'(value[6'(shift)-6'd1]));
  endfunction

  // raw estimate in 2^-40 cycles per symbol
  assign estimate = mode_qpsk ? (LOOP_W'(tick_estimate) <<< 17) : (LOOP_W'(tick_estimate) <<< 18);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_a22 <= 1'b0;
      valid_a23 <= 1'b0;
      update_valid <= 1'b0;
    end else if (flush) begin
      valid_a22 <= 1'b0;
      valid_a23 <= 1'b0;
      update_valid <= 1'b0;
    end else if (beat_en) begin
      valid_a22 <= tick_valid;
      valid_a23 <= valid_a22;
      update_valid <= valid_a23;
    end
  end

  // error against the smoother
  always_ff @(posedge clk) begin
    if (beat_en) begin
      clean_a22 <= tick_clean;
      loop_en_a22 <= tick_loop_en;
      lpf_a22 <= lpf_shift;
      win_a22 <= tick_win_log2;
      kf_a22 <= kf;
      kr_a22 <= kr;
      track_a22 <= track;
      diff_a22 <= DIFF_W'(estimate) - DIFF_W'(smooth_q);
    end
  end

  // smoother and deviation
  assign smooth_step = round_shift(diff_a22, {1'b0, lpf_a22});
  assign diff_abs = diff_a22[DIFF_W-1] ? $unsigned(-diff_a22) : $unsigned(diff_a22);
  assign diff_scaled = diff_abs >> 14;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      smooth_q <= '0;
    end else if (flush) begin
      smooth_q <= '0;
    end else if (beat_en && valid_a22 && clean_a22) begin
      smooth_q <= smooth_q + LOOP_W'(smooth_step);
    end
  end

  // shorter windows act more often, so their shifts grow with the window's own length
  assign gain_offset = (win_a22 < GAIN_LOG2) ? 3'(GAIN_LOG2 - win_a22) : 3'd0;
  assign kf_offset   = {1'b0, kf_a22} + 6'(gain_offset);
  assign kr_offset   = {1'b0, kr_a22} + 6'({gain_offset, 1'b0});

  always_ff @(posedge clk) begin
    if (beat_en) begin
      clean_a23 <= clean_a22;
      loop_en_a23 <= loop_en_a22;
      kf_a23 <= (kf_offset > 6'(KF_MAX)) ? KF_MAX : kf_offset[4:0];
      if (kr_a22 == RATE_OFF) begin
        kr_a23 <= RATE_OFF;
      end else begin
        kr_a23 <= (kr_offset > 6'(KR_MAX)) ? KR_MAX : kr_offset[4:0];
      end
      win_a23   <= win_a22;
      track_a23 <= track_a22;
      dev_a23   <= (diff_scaled > DIFF_W'(16'hffff)) ? 16'hffff : diff_scaled[VAR_W-1:0];
    end
  end

  // per-window terms rescaled to a new window length, so F keeps its rate per symbol
  assign win_longer  = win_prev_valid_q && (win_a23 > win_prev_q);
  assign win_shorter = win_prev_valid_q && (win_a23 < win_prev_q);
  assign win_up      = win_a23 - win_prev_q;
  assign win_down    = win_prev_q - win_a23;

  always_comb begin
    rate_base  = rate_q;
    held_base  = held_q;
    count_base = count_q;
    quiet_base = quiet_q;
    if (win_longer) begin
      rate_base  = rate_q <<< win_up;
      held_base  = held_q <<< win_up;
      count_base = count_q >> win_up;
      quiet_base = quiet_q >> win_up;
    end else if (win_shorter) begin
      rate_base  = LOOP_W'(round_shift(DIFF_W'(rate_q), {1'b0, win_down}));
      held_base  = LOOP_W'(round_shift(DIFF_W'(held_q), {1'b0, win_down}));
      count_base = count_q << win_down;
      quiet_base = quiet_q << win_down;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_prev_q <= '0;
      win_prev_valid_q <= 1'b0;
    end else if (flush) begin
      win_prev_q <= '0;
      win_prev_valid_q <= 1'b0;
    end else if (beat_en && valid_a23) begin
      win_prev_q <= win_a23;
      win_prev_valid_q <= 1'b1;
    end
  end

  // rate, update and variance
  assign rate_on   = (kr_a23 != RATE_OFF);
  assign rate_step = rate_on ? LOOP_W'(round_shift(DIFF_W'(smooth_q), kr_a23)) : '0;
  assign freq_step = LOOP_W'(round_shift(DIFF_W'(smooth_q), kf_a23));
  assign rate_next = rate_base + rate_step;
  assign var_diff  = $signed({1'b0, dev_a23}) - $signed({1'b0, variance_q});
  assign var_step  = (var_diff >>> 4) + $signed((VAR_W + 1)'(var_diff[3]));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rate_q <= '0;
      variance_q <= '0;
    end else if (flush) begin
      rate_q <= '0;
      variance_q <= '0;
    end else if (beat_en && valid_a23) begin
      rate_q <= rate_base;
      if (clean_a23) begin
        variance_q <= variance_q + $unsigned(var_step[VAR_W-1:0]);
        if (loop_en_a23) begin
          rate_q <= rate_next;
        end
      end
    end
  end

  // frequency update, one carry-save sum of the rate and the two shifted smoothers
  always_ff @(posedge clk) begin
    if (beat_en) begin
      update_locked   <= valid_a23 && clean_a23 && loop_en_a23;
      update_hold     <= valid_a23 && !clean_a23 && loop_en_a23;
      update_tracking <= track_a23;
      count_full_a24  <= count_full_a23;
      if (!loop_en_a23) begin
        update_value <= '0;
      end else if (clean_a23) begin
        update_value <= rate_base + rate_step + freq_step;
      end else if (held_mature) begin
        update_value <= held_base;
      end else begin
        update_value <= '0;
      end
    end
  end

  // held rate, a mean of r over the tracking gear whose shift grows as the window count
  // doubles; the acquisition gear restarts it, so the pull-in transient never enters it
  assign shift_cap = SHIFT_W'(BASE_LOG2) - win_a23;
  assign count_full_a23 = COUNT_W'(1) << shift_cap;
  assign held_mature = (count_base >= count_full_a23);
  assign count_next = (count_q >= count_full_a24) ? count_full_a24 : count_q + 1'b1;

  always_comb begin
    held_shift = '0;
    for (int unsigned bit_index = 1; bit_index < COUNT_W; bit_index++) begin
      if (count_next[bit_index]) held_shift = SHIFT_W'(bit_index);
    end
  end

  // The re-pull after a fade would enter the mean and be held again in the next fade, so
  // h and n wait for the baseline length of clean windows after every window that is not.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
      quiet_q <= '0;
      held_valid_a25 <= 1'b0;
    end else if (flush) begin
      count_q <= '0;
      quiet_q <= '0;
      held_valid_a25 <= 1'b0;
    end else if (beat_en) begin
      held_valid_a25 <= 1'b0;
      if (valid_a23) begin
        count_q <= count_base;
        quiet_q <= quiet_base;
      end
      if (update_valid && update_hold) begin
        quiet_q <= count_full_a24;
      end else if (update_valid && update_locked) begin
        if (!update_tracking) begin
          count_q <= '0;
        end else if (quiet_q != '0) begin
          quiet_q <= quiet_q - 1'b1;
        end else begin
          count_q <= count_next;
          held_valid_a25 <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat_en) begin
      held_shift_a25 <= held_shift;
      held_diff_a25  <= rate_q - held_q;
    end
  end

  assign held_step = round_shift(DIFF_W'(held_diff_a25), {1'b0, held_shift_a25});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else if (flush) begin
      held_q <= '0;
    end else if (beat_en && held_valid_a25) begin
      held_q <= held_q + LOOP_W'(held_step);
    end else if (beat_en && valid_a23) begin
      held_q <= held_base;
    end
  end

  assign update_variance = variance_q;

endmodule
