module nsy_sup_hand
  import nsy_pkg::*;
  import nsy_sup_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          seq_hand_clear,
    input  logic                          seq_hand_track,
    input  logic                          seq_hand_cfe_track,
    input  logic                          seq_hand_done,
    input  logic                          lock_hand_frozen,
    input  logic                          lock_hand_tick,
    input  logic        [      NCO_W-1:0] csr_hand_thresh,
    input  logic        [HAND_STEP_W-1:0] csr_hand_step,
    input  logic        [ DEC_LOG2_W-1:0] csr_hand_dec_log2,
    input  logic                          cfe_hand_valid,
    input  logic signed [      NCO_W-1:0] cfe_hand_freq,
    output logic                          hand_sweep_step,
    output logic        [      NCO_W-1:0] hand_sweep_value,
    output logic                          hand_sts_busy
);

  localparam int unsigned HOLD_W = $clog2(HAND_HOLD_TICKS + 1);

  logic eligible;
  logic [DEC_LOG2_W-1:0] dec_log2;
  logic [HAND_STEP_W-1:0] limit;
  logic [HAND_STEP_W-1:0] step;
  logic [NCO_W-1:0] threshold;
  logic [NCO_W-1:0] magnitude;
  logic candidate;

  logic candidate_s1_q;
  logic up_s1_q;
  logic [HAND_STEP_W-1:0] step_s1_q;
  logic wait_q;
  logic [HOLD_W-1:0] hold_q;
  logic busy_q;

  // sample conditions
  assign eligible = seq_hand_track && seq_hand_cfe_track && !lock_hand_frozen && !busy_q;

  // step limited to Rs/256 at 4 samples per symbol, at the decimation nsy_ddc applies
  assign dec_log2 = (csr_hand_dec_log2 > DEC_LOG2_W'(DEC_LOG2_MAX)) ? DEC_LOG2_W'(DEC_LOG2_MAX)
      : csr_hand_dec_log2;
  assign limit = HAND_STEP_W'(1) << (HAND_STEP_W - 2 - 32'(dec_log2));
  assign step = (csr_hand_step < limit) ? csr_hand_step : limit;

  // A step is at most Rs/256 at the symbol rate, so a threshold of at least that never
  // carries F across zero and the front NCO cannot dither between two steps.
  assign threshold = (csr_hand_thresh < NCO_W'(HAND_THRESH_MIN)) ? NCO_W'(HAND_THRESH_MIN)
      : csr_hand_thresh;

  assign magnitude = cfe_hand_freq[NCO_W-1] ? unsigned'(-cfe_hand_freq) : unsigned'(cfe_hand_freq);
  assign candidate = eligible && cfe_hand_valid && (csr_hand_thresh != '0) && (step != '0)
      && (magnitude > threshold);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      candidate_s1_q <= 1'b0;
    end else if (seq_hand_clear) begin
      candidate_s1_q <= 1'b0;
    end else begin
      candidate_s1_q <= candidate;
    end
  end

  always_ff @(posedge clk) begin
    if (candidate) begin
      up_s1_q   <= !cfe_hand_freq[NCO_W-1];
      step_s1_q <= step;
    end
  end

  // issue, then wait for the load and the hold
  assign hand_sweep_step  = candidate_s1_q && seq_hand_track && !lock_hand_frozen;
  assign hand_sweep_value = up_s1_q ? NCO_W'(step_s1_q) : -NCO_W'(step_s1_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= 1'b0;
      hold_q <= '0;
      busy_q <= 1'b0;
    end else if (seq_hand_clear) begin
      wait_q <= 1'b0;
      hold_q <= '0;
      busy_q <= 1'b0;
    end else begin
      if (hand_sweep_step) begin
        wait_q <= 1'b1;
      end else if (seq_hand_done) begin
        wait_q <= 1'b0;
      end
      if (wait_q && seq_hand_done) begin
        hold_q <= HOLD_W'(HAND_HOLD_TICKS);
      end else if (lock_hand_tick && hold_q != '0) begin
        hold_q <= hold_q - 1'b1;
      end
      busy_q <= candidate || hand_sweep_step || wait_q
          || ((hold_q != '0) && !(lock_hand_tick && hold_q == HOLD_W'(1)));
    end
  end

  assign hand_sts_busy = busy_q;

endmodule
