module nsy_cfe_chk
  import nsy_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 eq_cfe_valid,
    input logic                 flush,
    input cfe_ctl_t             sup_cfe_ctl,
    input logic                 cfe_cpe_valid,
    input sym_beat_t            cfe_cpe_beat,
    input cfe_eq_phase_t        cfe_eq_phase,
    input logic          [ 5:0] count_q,
    input logic signed   [39:0] freq_q,
    input logic                 mode_qpsk
);

  localparam int signed SYM_MAX = 2 ** (SYM_W - 1) - 1;

  logic beat_en;
  logic symbols_in_range;
  logic tracked_q;

  assign beat_en = eq_cfe_valid && !flush;

  always_comb begin
    symbols_in_range = 1'b1;
    for (int lane = 0; lane < SYM_PER_BEAT; lane++) begin
      if (cfe_cpe_beat.x[lane].re < -SYM_MAX || cfe_cpe_beat.x[lane].im < -SYM_MAX
          || cfe_cpe_beat.y[lane].re < -SYM_MAX || cfe_cpe_beat.y[lane].im < -SYM_MAX) begin
        symbols_in_range = 1'b0;
      end
    end
  end

  // output only after an accepted beat
  assert property (@(posedge clk) disable iff (!rst_n) cfe_cpe_valid |-> $past(beat_en));

  assert property (@(posedge clk) disable iff (!rst_n) cfe_eq_phase.valid == cfe_cpe_valid);

  assert property (@(posedge clk) disable iff (!rst_n) cfe_cpe_valid |-> symbols_in_range);

  // pipeline fill after flush
  assert property (@(posedge clk) disable iff (!rst_n) cfe_cpe_valid |-> $past(count_q) >= 6'd9);

  // frequency register within the estimator range until the tracking gear is first seen
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracked_q <= 1'b0;
    end else if (flush) begin
      tracked_q <= 1'b0;
    end else if (sup_cfe_ctl.track) begin
      tracked_q <= 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) !tracked_q && mode_qpsk |-> (
      freq_q[39:37] == '0 || freq_q[39:37] == '1));

  assert property (@(posedge clk) disable iff (!rst_n) !tracked_q && !mode_qpsk |-> (
      freq_q[39:38] == '0 || freq_q[39:38] == '1));

  // frequency register moves only with a beat
  assert property (@(posedge clk) disable iff (!rst_n) (!beat_en && !flush) |=> $stable(
      freq_q
  ));

endmodule

bind nsy_cfe nsy_cfe_chk u_nsy_cfe_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .eq_cfe_valid (eq_cfe_valid),
    .flush        (flush),
    .sup_cfe_ctl  (sup_cfe_ctl),
    .cfe_cpe_valid(cfe_cpe_valid),
    .cfe_cpe_beat (cfe_cpe_beat),
    .cfe_eq_phase (cfe_eq_phase),
    .count_q      (count_q),
    .freq_q       (freq_q),
    .mode_qpsk    (mode_qpsk)
);
