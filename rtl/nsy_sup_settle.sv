module nsy_sup_settle
  import nsy_pkg::*;
  import nsy_sup_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    input  logic        seq_settle_clear,
    input  logic        lock_settle_tick,
    input  logic        lock_settle_frozen,
    input  logic        lock_settle_cma,
    input  logic        lock_settle_carrier,
    input  logic [15:0] eq_settle_dispersion,
    input  logic        eq_settle_dispersion_valid,
    output logic        settle_seq_equalizer,
    output logic        settle_seq_carrier
);

  logic [EQ_BLOCK_W-1:0] block_cnt_q;
  logic [EQ_BLOCK_W+15:0] block_sum_q;
  logic [EQ_BLOCK_W+15:0] block_prev_q;
  logic block_prev_valid_q;
  logic equalizer_settled_q;
  logic [CARRIER_RUN_W:0] carrier_run_q;

  logic block_count;
  logic [EQ_BLOCK_W+15:0] block_sum_next;
  logic [EQ_BLOCK_W+16:0] block_raised;
  logic carrier_count;
  logic carrier_broken;

  // dispersion block sums; a verdict stands only while the CMA flag is set, because a DP
  // plateau above cma_thresh passes the block test before the rows separate
  assign block_count = lock_settle_tick && !lock_settle_frozen && eq_settle_dispersion_valid;
  assign block_sum_next = block_sum_q + (EQ_BLOCK_W + 16)'(eq_settle_dispersion);
  assign block_raised = {1'b0, block_sum_next} + (EQ_BLOCK_W + 17)'(block_sum_next >> EQ_SETTLE_SHIFT);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_cnt_q <= '0;
      block_sum_q <= '0;
      block_prev_q <= '0;
      block_prev_valid_q <= 1'b0;
      equalizer_settled_q <= 1'b0;
    end else if (seq_settle_clear) begin
      block_cnt_q <= '0;
      block_sum_q <= '0;
      block_prev_q <= '0;
      block_prev_valid_q <= 1'b0;
      equalizer_settled_q <= 1'b0;
    end else if (block_count) begin
      block_cnt_q <= block_cnt_q + 1'b1;
      if (&block_cnt_q) begin
        block_sum_q <= '0;
        block_prev_q <= block_sum_next;
        block_prev_valid_q <= 1'b1;
        equalizer_settled_q <= lock_settle_cma && block_prev_valid_q && (block_raised >= {1'b0, block_prev_q});
      end else begin
        block_sum_q <= block_sum_next;
        equalizer_settled_q <= equalizer_settled_q && lock_settle_cma;
      end
    end else if (!lock_settle_cma) begin
      equalizer_settled_q <= 1'b0;
    end
  end

  // run of ticks with the carrier flags set
  assign carrier_count  = lock_settle_tick && !lock_settle_frozen;
  assign carrier_broken = carrier_count && !lock_settle_carrier;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carrier_run_q <= '0;
    end else if (seq_settle_clear || carrier_broken) begin
      carrier_run_q <= '0;
    end else if (carrier_count && !carrier_run_q[CARRIER_RUN_W]) begin
      carrier_run_q <= carrier_run_q + 1'b1;
    end
  end

  assign settle_seq_equalizer = equalizer_settled_q;
  assign settle_seq_carrier   = carrier_run_q[CARRIER_RUN_W];

endmodule
