module nsy_sup_stats
  import nsy_pkg::*;
  import nsy_sup_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              csr_stats_snapshot,
    input  logic                              fsy_stats_frame,
    input  logic [    STAT_W-1:0]             llr_stats_erased_frames,
    input  logic [    STAT_W-1:0]             llr_stats_erased_symbols,
    input  logic [    STAT_W-1:0]             llr_stats_drops,
    input  logic [CPE_SLIP_W-1:0]             cpe_stats_slips,
    input  logic                              seq_stats_flush,
    input  logic                              seq_stats_fade,
    input  logic                              seq_stats_reacq,
    input  logic                              seq_stats_timeout,
    input  logic                              tr_stats_slip,
    input  logic                              eq_stats_reload,
    output logic [     STATS-1:0][STAT_W-1:0] stats_sts_snapshot
);

  logic [STAT_W-1:0] erased_frames_prev_q;
  logic [STAT_W-1:0] erased_symbols_prev_q;
  logic [STAT_W-1:0] drops_prev_q;
  logic [CPE_SLIP_W-1:0] slips_prev_q;
  logic [STATS-1:0][STAT_W-1:0] increment;
  logic [STATS-1:0][STAT_W-1:0] increment_q;
  logic [STATS-1:0][STAT_W-1:0] live_q;
  logic [STATS-1:0][STAT_W-1:0] snapshot_q;

  // increments, running counts enter as differences
  always_comb begin
    increment = '0;
    increment[STAT_FRAMES] = STAT_W'(fsy_stats_frame);
    increment[STAT_ERASED_FRAMES] = llr_stats_erased_frames - erased_frames_prev_q;
    increment[STAT_ERASED_SYMBOLS] = llr_stats_erased_symbols - erased_symbols_prev_q;
    increment[STAT_CW_DROPS] = llr_stats_drops - drops_prev_q;
    increment[STAT_CYCLE_SLIPS] = STAT_W'(CPE_SLIP_W'(cpe_stats_slips - slips_prev_q));
    increment[STAT_FADES] = STAT_W'(seq_stats_fade);
    increment[STAT_REACQS] = STAT_W'(seq_stats_reacq);
    increment[STAT_TIMEOUTS] = STAT_W'(seq_stats_timeout);
    increment[STAT_GATE_DROPS] = STAT_W'(tr_stats_slip);
    increment[STAT_RELOADS] = STAT_W'(eq_stats_reload);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      erased_frames_prev_q <= '0;
      erased_symbols_prev_q <= '0;
      drops_prev_q <= '0;
      slips_prev_q <= '0;
      increment_q <= '0;
    end else begin
      erased_frames_prev_q <= llr_stats_erased_frames;
      erased_symbols_prev_q <= llr_stats_erased_symbols;
      drops_prev_q <= llr_stats_drops;
      // nsy_cpe clears its count with the flush
      slips_prev_q <= seq_stats_flush ? '0 : cpe_stats_slips;
      increment_q <= increment;
    end
  end

  // saturating counters, a snapshot takes the sum and restarts from zero
  for (genvar i = 0; i < STATS; i++) begin : g_counter
    logic [  STAT_W:0] sum;
    logic [STAT_W-1:0] saturated;

    assign sum = {1'b0, live_q[i]} + {1'b0, increment_q[i]};
    assign saturated = sum[STAT_W] ? '1 : sum[STAT_W-1:0];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        live_q[i] <= '0;
        snapshot_q[i] <= '0;
      end else if (csr_stats_snapshot) begin
        live_q[i] <= '0;
        snapshot_q[i] <= saturated;
      end else begin
        live_q[i] <= saturated;
      end
    end
  end

  assign stats_sts_snapshot = snapshot_q;

endmodule
