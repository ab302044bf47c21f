module nsy_cpe_chk
  import nsy_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       cfe_cpe_valid,
    input logic                       flush,
    input logic                       cpe_fsy_valid,
    input sym_beat_t                  cpe_fsy_beat,
    input cpe_sts_t                   cpe_sup_sts,
    input logic         [        5:0] count_q,
    input logic                       mode_qpsk,
    input logic                       mode_dp,
    input logic         [PHASE_W-1:0] unwrap_last   [STREAMS],
    input logic         [STREAMS-1:0] unwrap_slip,
    input logic                       out_step,
    input logic                       resolved_next,
    input logic         [        1:0] quadrant_next [STREAMS],
    input logic         [PHASE_W-1:0] phase_last    [STREAMS],
    input logic                       slip_next,
    input logic                       exchange_in,
    input logic                       cross_first,
    input logic                       cross_reported,
    input logic                       cross_reported_before,
    input fsy_cpe_ref_t               ref_now
);

  localparam int signed SYM_MAX = 2 ** (SYM_W - 1) - 1;
  localparam logic [5:0] LAST_AGE = 6'd31;

  logic beat_en;
  logic symbols_in_range;
  logic have_previous_q;
  logic [PHASE_W-1:0] previous_q[STREAMS];
  logic [STREAMS-1:0] move_ok;

  assign beat_en = cfe_cpe_valid && !flush;

  always_comb begin
    symbols_in_range = 1'b1;
    for (int lane = 0; lane < SYM_PER_BEAT; lane++) begin
      if (cpe_fsy_beat.x[lane].re < -SYM_MAX || cpe_fsy_beat.x[lane].im < -SYM_MAX
          || cpe_fsy_beat.y[lane].re < -SYM_MAX || cpe_fsy_beat.y[lane].im < -SYM_MAX) begin
        symbols_in_range = 1'b0;
      end
    end
  end

  // unwrapped phase of symbol 7, beat to beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      have_previous_q <= 1'b0;
      for (int stream = 0; stream < STREAMS; stream++) previous_q[stream] <= '0;
    end else if (flush) begin
      have_previous_q <= 1'b0;
    end else if (beat_en && count_q > LAST_AGE) begin
      have_previous_q <= 1'b1;
      for (int stream = 0; stream < STREAMS; stream++) previous_q[stream] <= unwrap_last[stream];
    end
  end

  always_comb begin
    for (int stream = 0; stream < STREAMS; stream++) begin
      logic signed [PHASE_W-1:0] move;
      move = $signed(unwrap_last[stream] - previous_q[stream]);
      if (mode_qpsk) move_ok[stream] = (move < 16'sd8192) && (move > -16'sd8192);
      else move_ok[stream] = (move < 16'sd16384) && (move > -16'sd16384);
    end
  end

  a_unwrap_move_0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      (beat_en && count_q > LAST_AGE && have_previous_q) |-> (move_ok[0] || unwrap_slip[0]));

  a_unwrap_move_1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      (beat_en && count_q > LAST_AGE && have_previous_q) |-> (move_ok[1] || unwrap_slip[1]));

  // output phase with the quadrant, resolved beat to resolved beat
  logic out_previous_q;
  logic [PHASE_W-1:0] out_phase_q[STREAMS];
  logic [PHASE_W-1:0] out_phase[STREAMS];
  logic [STREAMS-1:0] out_move_ok;

  always_comb begin
    for (int stream = 0; stream < STREAMS; stream++) begin
      logic signed [PHASE_W-1:0] move;
      out_phase[stream] = phase_last[stream] + {quadrant_next[stream], 14'd0};
      move = $signed(out_phase[stream] - out_phase_q[stream]);
      if (mode_qpsk) out_move_ok[stream] = (move < 16'sd8192) && (move > -16'sd8192);
      else out_move_ok[stream] = (move < 16'sd16384) && (move > -16'sd16384);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_previous_q <= 1'b0;
      for (int stream = 0; stream < STREAMS; stream++) out_phase_q[stream] <= '0;
    end else if (flush) begin
      out_previous_q <= 1'b0;
    end else if (out_step) begin
      out_previous_q <= resolved_next;
      for (int stream = 0; stream < STREAMS; stream++) out_phase_q[stream] <= out_phase[stream];
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      (out_step && out_previous_q && resolved_next) |->
      ((out_move_ok[0] && (out_move_ok[1] || !mode_dp)) || slip_next));

  // output only after an accepted beat
  assert property (@(posedge clk) disable iff (!rst_n) cpe_fsy_valid |-> $past(beat_en));

  assert property (@(posedge clk) disable iff (!rst_n) cpe_fsy_valid |-> symbols_in_range);

  // the crossing bit turns only with the exchange mark of an accepted beat
  assert property (@(posedge clk) disable iff (!rst_n)
      (!flush && !beat_en) |=> $stable(cross_first));

  assert property (@(posedge clk) disable iff (!rst_n)
      (beat_en && !exchange_in) |=> $stable(cross_first));

  // a boundary taken with beat n was marked on beat n - 9, where the lanes change places
  assert property (@(posedge clk) disable iff (!rst_n)
      (out_step && mode_dp && ref_now.map) |-> (cross_reported != cross_reported_before));

  // unresolved beats are erased
  assert property (@(posedge clk) disable iff (!rst_n)
      (cpe_fsy_valid && !cpe_sup_sts.resolved) |-> (&cpe_fsy_beat.side.erase));

endmodule

bind nsy_cpe nsy_cpe_chk u_nsy_cpe_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .cfe_cpe_valid (cfe_cpe_valid),
    .flush         (flush),
    .cpe_fsy_valid (cpe_fsy_valid),
    .cpe_fsy_beat  (cpe_fsy_beat),
    .cpe_sup_sts   (cpe_sup_sts),
    .count_q       (count_q),
    .mode_qpsk     (mode_qpsk),
    .mode_dp       (mode_dp),
    .unwrap_last   (unwrap_last),
    .unwrap_slip   (unwrap_slip),
    .out_step      (out_step),
    .resolved_next (resolved_next),
    .quadrant_next (quadrant_next),
    .phase_last    (phase_last_q[33]),
    .slip_next     (slip_next),
    .exchange_in   (exchange_in),
    .cross_first   (cross_q[0]),
    .cross_reported(cross_history_q[8]),
    .cross_reported_before(cross_history_q[9]),
    .ref_now       (ref_now)
);
