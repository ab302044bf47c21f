module nsy_sup_chk
  import nsy_pkg::*;
(
    // verilator lint_off UNUSEDSIGNAL
    // the checker watches only some fields of each struct
    input logic             clk,
    input logic             rst_n,
    input nsy_cfg_t         csr_sup_cfg,
    input ddc_sts_t         ddc_sup_sts,
    input fade_t            sup_dp_fade,
    input ain_ctl_t         sup_ain_ctl,
    input ddc_ctl_t         sup_ddc_ctl,
    input pol_ctl_t         sup_pol_ctl,
    input tr_ctl_t          sup_tr_ctl,
    input eq_ctl_t          sup_eq_ctl,
    input cfe_ctl_t         sup_cfe_ctl,
    input cpe_ctl_t         sup_cpe_ctl,
    input fsy_ctl_t         sup_fsy_ctl,
    input llr_ctl_t         sup_llr_ctl,
    input sup_sts_t         sup_csr_sts,
    input logic             stamp_valid,
    input logic             freq_report_valid,
    // sweep check and sequencer state inside nsy_sup
    input logic             seq_check_active,
    input logic             seq_check_state,
    input logic             check_seq_fail,
    input logic             check_block_complete,
    input logic       [3:0] check_block_count,
    input sup_state_e       seq_state,
    input sup_state_e       seq_state_next
    // verilator lint_on UNUSEDSIGNAL
);

  logic [7:0] flushes;
  logic tracking;
  logic [NCO_W-1:0] step_magnitude;
  logic [NCO_W-1:0] step_limit;

  // nsy_ain keeps counting its tags through a restart that keeps the frame count
  assign flushes = {
    sup_ain_ctl.flush || (sup_fsy_ctl.keep && sup_ddc_ctl.flush),
    sup_ddc_ctl.flush,
    sup_pol_ctl.flush,
    sup_tr_ctl.flush,
    sup_eq_ctl.flush,
    sup_cfe_ctl.flush,
    sup_cpe_ctl.flush,
    sup_fsy_ctl.flush
  };

  // one flush for every unit
  a_flush_together :
  assert property (@(posedge clk) disable iff (!rst_n) flushes == '0 || flushes == '1);

  // reset values from the second reset clock, the first may follow a reset without an edge
  // nsy_llr stays flushed until carrier lock
  a_llr_flush :
  assert property (@(posedge clk) disable iff (!rst_n)
      sup_ddc_ctl.flush && !sup_fsy_ctl.keep |-> sup_llr_ctl.flush);

  // with the frame count kept, nsy_ain and nsy_llr run through the flush
  a_keep_no_flush :
  assert property (@(posedge clk) disable iff (!rst_n)
      sup_fsy_ctl.keep |-> !sup_ain_ctl.flush && !sup_llr_ctl.flush);

  a_keep_cleared_by_retune :
  assert property (@(posedge clk) disable iff (!rst_n) csr_sup_cfg.retune |=> ##1 !sup_fsy_ctl.keep);

  a_llr_flush_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> sup_llr_ctl.flush);

  a_flush_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> flushes == '1);

  a_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n) sup_csr_sts.state <= SUP_HOLDOVER);

  a_flush_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    sup_ddc_ctl.flush |-> !sup_eq_ctl.cma_en && !sup_eq_ctl.dd_en && !sup_cfe_ctl.loop_en);

  a_cma_dd_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(sup_eq_ctl.cma_en && sup_eq_ctl.dd_en));

  // a repeated load asks for the same frequency
  a_load_repeat :
  assert property (@(posedge clk) disable iff (!rst_n) sup_ddc_ctl.freq_load && $past(
      sup_ddc_ctl.freq_load
  ) |-> $stable(
      sup_ddc_ctl.freq
  ));

  a_load_outside_flush :
  assert property (@(posedge clk) disable iff (!rst_n) sup_ddc_ctl.freq_load |-> !sup_ddc_ctl.flush);

  a_fade_ended_active :
  assert property (@(posedge clk) disable iff (!rst_n) sup_dp_fade.ended |-> sup_dp_fade.active);

  a_fade_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
    sup_csr_sts.fade == (sup_dp_fade.active && !sup_dp_fade.ended));

  // unlock window to nsy_llr, open exactly while a flag of bits 1 to 4 is clear
  a_unlock_ended_active :
  assert property (@(posedge clk) disable iff (!rst_n)
    sup_llr_ctl.unlock.ended |-> sup_llr_ctl.unlock.active);

  a_unlock_open :
  assert property (@(posedge clk) disable iff (!rst_n)
    (sup_llr_ctl.unlock.active && !sup_llr_ctl.unlock.ended) == !(&sup_csr_sts.locks[4:1]));

  a_unlock_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |->
    sup_llr_ctl.unlock.active && !sup_llr_ctl.unlock.ended);

  a_holds_in_holdover :
  assert property (@(posedge clk) disable iff (!rst_n)
    sup_tr_ctl.holdover |-> sup_cfe_ctl.holdover && sup_eq_ctl.freeze && sup_ain_ctl.hold
        && sup_pol_ctl.freeze && sup_fsy_ctl.hold);

  a_events_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
    sup_csr_sts.ev_loss || sup_csr_sts.ev_timeout |=> !sup_csr_sts.ev_loss && !sup_csr_sts.ev_timeout);

  a_expire_is_loss :
  assert property (@(posedge clk) disable iff (!rst_n) sup_csr_sts.ev_expire |-> sup_csr_sts.ev_loss);

  a_reacq_event :
  assert property (@(posedge clk) disable iff (!rst_n)
    sup_csr_sts.ev_reacq == (sup_csr_sts.ev_loss || sup_csr_sts.ev_timeout));

  // a gear returns to acquisition only through a flush
  a_timing_gear_kept :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      sup_tr_ctl.track
  ) && !sup_tr_ctl.track |-> sup_tr_ctl.flush);

  a_eq_gear_kept :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      sup_eq_ctl.dd_en
  ) && !sup_eq_ctl.dd_en |-> sup_tr_ctl.flush);

  // the DD start needs the equalizer gear, the carrier gear and the VV flag
  a_dd_after_cfe_gear :
  assert property (@(posedge clk) disable iff (!rst_n)
    !sup_eq_ctl.dd_wait |-> sup_eq_ctl.dd_en && sup_cfe_ctl.track && sup_csr_sts.locks[4]);

  // SUP_TRACK comes from SUP_FRAME only with the frame, frequency and VV flags set
  a_track_locked :
  assert property (@(posedge clk) disable iff (!rst_n) sup_csr_sts.state == SUP_TRACK && $past(
      sup_csr_sts.state
  ) == SUP_FRAME |-> &$past(
      sup_csr_sts.locks[5:3]
  ));

  a_cfe_gear_kept :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      sup_cfe_ctl.track
  ) && !sup_cfe_ctl.track |-> sup_cfe_ctl.flush);

  // handover steps under lock
  assign tracking = sup_csr_sts.state inside {SUP_TRACK, SUP_HOLDOVER};
  assign step_magnitude = sup_cfe_ctl.front_step[NCO_W-1] ? -sup_cfe_ctl.front_step
      : sup_cfe_ctl.front_step;
  assign step_limit = NCO_W'(1) << (22 - 32'(csr_sup_cfg.ddc.dec_log2));

  a_hand_step_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
    sup_ddc_ctl.freq_load && tracking |-> step_magnitude <= step_limit && step_magnitude != '0);

  a_hand_step_marked :
  assert property (@(posedge clk) disable iff (!rst_n)
    sup_ddc_ctl.freq_load && tracking |-> sup_ddc_ctl.freq - ddc_sup_sts.freq == sup_cfe_ctl.front_step);

  a_hand_load_single :
  assert property (@(posedge clk) disable iff (!rst_n)
    sup_ddc_ctl.freq_load && tracking |=> !sup_ddc_ctl.freq_load);

  // a repeated load two clocks after the first completes a step decided before the fade
  a_hand_not_in_fade :
  assert property (@(posedge clk) disable iff (!rst_n) sup_ddc_ctl.freq_load && tracking && !$past(
      sup_ddc_ctl.freq_load, 2
  ) |-> !$past(
      sup_csr_sts.fade, 2
  ));

  a_held_in_fade :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      sup_csr_sts.fade
  ) |-> sup_csr_sts.freq_held);

  // sweep check
  a_check_idle_block :
  assert property (@(posedge clk) disable iff (!rst_n) !seq_check_active |=> check_block_count == '0);

  a_check_active_states :
  assert property (@(posedge clk) disable iff (!rst_n) seq_check_active |-> seq_check_state);

  a_check_fail_after_block :
  assert property (@(posedge clk) disable iff (!rst_n) check_seq_fail |-> $past(
      check_block_complete, 12
  ));

  // a failed check leaves the state, by the restart or by a step that took precedence
  a_check_fail_leaves :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_seq_fail && seq_check_state |-> seq_state_next != seq_state);

  a_check_restart_is_timeout :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_seq_fail && seq_check_state && seq_state_next == SUP_IDLE && !csr_sup_cfg.retune
      && csr_sup_cfg.sup.acq_en |=> (sup_csr_sts.ev_timeout && !sup_csr_sts.ev_loss) ||
      sup_csr_sts.ev_expire);

  a_outputs_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !stamp_valid && !freq_report_valid);

endmodule

bind nsy_sup nsy_sup_chk u_nsy_sup_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .csr_sup_cfg         (csr_sup_cfg),
    .ddc_sup_sts         (ddc_sup_sts),
    .sup_dp_fade         (sup_dp_fade),
    .sup_ain_ctl         (sup_ain_ctl),
    .sup_ddc_ctl         (sup_ddc_ctl),
    .sup_pol_ctl         (sup_pol_ctl),
    .sup_tr_ctl          (sup_tr_ctl),
    .sup_eq_ctl          (sup_eq_ctl),
    .sup_cfe_ctl         (sup_cfe_ctl),
    .sup_cpe_ctl         (sup_cpe_ctl),
    .sup_fsy_ctl         (sup_fsy_ctl),
    .sup_llr_ctl         (sup_llr_ctl),
    .sup_csr_sts         (sup_csr_sts),
    .stamp_valid         (stamp_valid),
    .freq_report_valid   (freq_report_valid),
    .seq_check_active    (seq_check_active),
    .seq_check_state     (seq_check_state),
    .check_seq_fail      (check_seq_fail),
    .check_block_complete(u_check.complete),
    .check_block_count   (u_check.count_q),
    .seq_state           (u_seq.state_q),
    .seq_state_next      (u_seq.state_d)
);
