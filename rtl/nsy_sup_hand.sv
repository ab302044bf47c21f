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
    output logic        [      NCO_W-1:0] hand_sweep_value
);

  localparam int unsigned HOLD_W = $clog2(HAND_HOLD_TICKS + 1);

  logic eligible;
  logic busy;
  logic [NCO_W-1:0] magnitude;
  logic [HAND_STEP_W-1:0] limit;
  logic [HAND_STEP_W-1:0] step;
  logic candidate;

  logic candidate_s1_q;
  logic up_s1_q;
  logic [HAND_STEP_W-1:0] step_s1_q;
  logic wait_q;
  logic [HOLD_W-1:0] hold_q;

  // sample conditions
  assign busy = candidate_s1_q || wait_q || (hold_q != '0);
  assign eligible = seq_hand_track && seq_hand_cfe_track && !lock_hand_frozen && !busy;

  // step limited to Rs/256 at 4 samples per symbol
  assign limit = HAND_STEP_W'(1) << (HAND_STEP_W - 2 - 32'(csr_hand_dec_log2));
  assign step = (csr_hand_step < limit) ? csr_hand_step : limit;

  assign magnitude = cfe_hand_freq[NCO_W-1] ? unsigned'(-cfe_hand_freq) : unsigned'(cfe_hand_freq);
  assign candidate = eligible && cfe_hand_valid && (csr_hand_thresh != '0) && (step != '0)
      && (magnitude > csr_hand_thresh);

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
    end else if (seq_hand_clear) begin
      wait_q <= 1'b0;
      hold_q <= '0;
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
    end
  end

endmodule
