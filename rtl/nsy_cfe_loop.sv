module nsy_cfe_loop (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               beat_en,
    input  logic               flush,
    input  logic               mode_qpsk,
    input  logic        [ 3:0] lpf_shift,
    input  logic        [ 4:0] kf,
    input  logic        [ 4:0] kr,
    input  logic               tick_valid,
    input  logic               tick_clean,
    input  logic               tick_loop_en,
    input  logic        [17:0] tick_angle,
    output logic               update_valid,
    output logic               update_locked,
    output logic signed [39:0] update_value,
    output logic        [15:0] update_variance
);

  localparam int unsigned LOOP_W = 40;
  localparam int unsigned DIFF_W = LOOP_W + 1;
  localparam int unsigned WIDE_W = LOOP_W + 2;
  localparam int unsigned VAR_W = 16;
  localparam logic [4:0] RATE_OFF = 5'd31;

  logic signed [LOOP_W-1:0] estimate;
  logic signed [LOOP_W-1:0] smooth_q;
  logic signed [LOOP_W-1:0] rate_q;
  logic [VAR_W-1:0] variance_q;

  logic valid_a30;
  logic clean_a30;
  logic loop_en_a30;
  logic [3:0] lpf_a30;
  logic [4:0] kf_a30;
  logic [4:0] kr_a30;
  logic signed [DIFF_W-1:0] diff_a30;
  logic valid_a31;
  logic clean_a31;
  logic loop_en_a31;
  logic [4:0] kf_a31;
  logic [4:0] kr_a31;
  // the rounded step and variance change fit one bit less than their sources
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [DIFF_W-1:0] step_a31;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [VAR_W-1:0] dev_a31;
  logic valid_a32;
  logic clean_a32;
  logic loop_en_a32;
  logic [4:0] kf_a32;
  logic [4:0] kr_a32;
  logic signed [VAR_W:0] var_diff_a32;
  logic valid_a33;
  logic clean_a33;
  logic loop_en_a33;
  logic rate_on_a33;
  logic signed [LOOP_W-1:0] rate_step_a33;
  logic signed [LOOP_W-1:0] freq_step_a33;
  logic valid_a34;
  logic clean_a34;
  logic loop_en_a34;
  logic signed [LOOP_W-1:0] freq_step_a34;

  logic [DIFF_W-1:0] diff_abs;
  logic [DIFF_W-1:0] diff_scaled;
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [VAR_W+1:0] var_round;
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic signed [WIDE_W-1:0] round_shift(input logic signed [WIDE_W-1:0] value,
                                                           input logic [4:0] shift);
    logic signed [WIDE_W-1:0] bias;
    if (shift == 5'd0) return value;
    bias = WIDE_W'(1) <<< (shift - 5'd1);
    return (value + bias) >>> shift;
  endfunction

  // raw estimate in 2^-40 cycles per symbol
  assign estimate = mode_qpsk ? (LOOP_W'($signed(
      tick_angle
  )) <<< 20) : (LOOP_W'($signed(
      tick_angle
  )) <<< 21);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_a30 <= 1'b0;
      valid_a31 <= 1'b0;
      valid_a32 <= 1'b0;
      valid_a33 <= 1'b0;
      valid_a34 <= 1'b0;
      update_valid <= 1'b0;
    end else if (flush) begin
      valid_a30 <= 1'b0;
      valid_a31 <= 1'b0;
      valid_a32 <= 1'b0;
      valid_a33 <= 1'b0;
      valid_a34 <= 1'b0;
      update_valid <= 1'b0;
    end else if (beat_en) begin
      valid_a30 <= tick_valid;
      valid_a31 <= valid_a30;
      valid_a32 <= valid_a31;
      valid_a33 <= valid_a32;
      valid_a34 <= valid_a33;
      update_valid <= valid_a34;
    end
  end

  // error against the smoother
  always_ff @(posedge clk) begin
    if (beat_en) begin
      clean_a30 <= tick_clean;
      loop_en_a30 <= tick_loop_en;
      lpf_a30 <= lpf_shift;
      kf_a30 <= kf;
      kr_a30 <= kr;
      diff_a30 <= DIFF_W'(estimate) - DIFF_W'(smooth_q);
    end
  end

  assign diff_abs = diff_a30[DIFF_W-1] ? $unsigned(-diff_a30) : $unsigned(diff_a30);
  assign diff_scaled = diff_abs >> 14;

  always_ff @(posedge clk) begin
    if (beat_en) begin
      clean_a31 <= clean_a30;
      loop_en_a31 <= loop_en_a30;
      kf_a31 <= kf_a30;
      kr_a31 <= kr_a30;
      step_a31 <= DIFF_W'(round_shift(WIDE_W'(diff_a30), {1'b0, lpf_a30}));
      dev_a31 <= (diff_scaled > DIFF_W'(16'hffff)) ? 16'hffff : diff_scaled[VAR_W-1:0];
    end
  end

  // smoother
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      smooth_q <= '0;
    end else if (flush) begin
      smooth_q <= '0;
    end else if (beat_en && valid_a31 && clean_a31) begin
      smooth_q <= smooth_q + LOOP_W'(step_a31);
    end
  end

  always_ff @(posedge clk) begin
    if (beat_en) begin
      clean_a32 <= clean_a31;
      loop_en_a32 <= loop_en_a31;
      kf_a32 <= kf_a31;
      kr_a32 <= kr_a31;
      var_diff_a32 <= $signed({1'b0, dev_a31}) - $signed({1'b0, variance_q});
    end
  end

  // variance
  assign var_round = ((VAR_W + 2)'(var_diff_a32) + (VAR_W + 2)'(8)) >>> 4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      variance_q <= '0;
    end else if (flush) begin
      variance_q <= '0;
    end else if (beat_en && valid_a32 && clean_a32) begin
      variance_q <= variance_q + $unsigned(var_round[VAR_W-1:0]);
    end
  end

  always_ff @(posedge clk) begin
    if (beat_en) begin
      clean_a33 <= clean_a32;
      loop_en_a33 <= loop_en_a32;
      rate_on_a33 <= (kr_a32 != RATE_OFF);
      rate_step_a33 <= LOOP_W'(round_shift(WIDE_W'(smooth_q), kr_a32));
      freq_step_a33 <= LOOP_W'(round_shift(WIDE_W'(smooth_q), kf_a32));
    end
  end

  // rate
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rate_q <= '0;
    end else if (flush) begin
      rate_q <= '0;
    end else if (beat_en && valid_a33 && clean_a33 && loop_en_a33 && rate_on_a33) begin
      rate_q <= rate_q + rate_step_a33;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_en) begin
      clean_a34 <= clean_a33;
      loop_en_a34 <= loop_en_a33;
      freq_step_a34 <= freq_step_a33;
    end
  end

  // frequency update
  always_ff @(posedge clk) begin
    if (beat_en) begin
      update_locked <= valid_a34 && clean_a34 && loop_en_a34;
      if (!loop_en_a34) begin
        update_value <= '0;
      end else if (clean_a34) begin
        update_value <= freq_step_a34 + rate_q;
      end else begin
        update_value <= rate_q;
      end
    end
  end

  assign update_variance = variance_q;

endmodule
