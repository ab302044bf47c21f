module nsy_eq_chk
  import nsy_pkg::*;
  import nsy_eq_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic                      sup_flush,
    input logic                      sup_freeze,
    input logic                      sup_ortho,
    input logic                      tr_eq_valid,
    input logic                      eq_cfe_valid,
    input cplx_t  [SYM_PER_BEAT-1:0] eq_cfe_x,
    input cplx_t  [SYM_PER_BEAT-1:0] eq_cfe_y,
    input logic                      win_all_advance,
    input logic                      beat_dp,
    input logic                      win_valid_r,
    input logic                      win_dp_r,
    input logic                      win_dp_u2,
    input cplx_t  [ T2_PER_BEAT-1:0] y_b1,
    input cplx_t  [ T2_PER_BEAT-1:0] y_b2,
    input taps_t                     tap_all_taps,
    input logic                      win_dp_a,
    input gauss_t [        TAPS-1:0] prod_yy_m,
    input logic                      map_apply_now,
    input map_t                      map_q,
    input logic                      tap_load,
    input logic                      tap_snap,
    input logic                      load_pending,
    input acc_t   [   TAP_COUNT-1:0] snapshot_q,
    input logic   [  DD_HOLD_W-1:0] dd_hold_q,
    input logic                      degen_reload,
    input logic                      degen_hit,
    input logic                      degen_noted,
    input logic                      degen_clear,
    input logic                      degen_empty
);

  function automatic logic symbols_in_range(input cplx_t [SYM_PER_BEAT-1:0] symbols);
    for (int k = 0; k < SYM_PER_BEAT; k++) begin
      if (symbols[k].re < -SYM_MAX || symbols[k].im < -SYM_MAX) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic logic acc_in_range(input acc_t [TAPS-1:0] row);
    for (int i = 0; i < TAPS; i++) begin
      if (row[i].re < -ACC_MAX || row[i].im < -ACC_MAX) return 1'b0;
    end
    return 1'b1;
  endfunction

  // verilator lint_off SYNCASYNCNET
  // the assertions sample the asynchronous reset synchronously in disable iff

  // output handshake
  a_valid_after_beat :
  assert property (@(posedge clk) disable iff (!rst_n) eq_cfe_valid |-> $past(
      tr_eq_valid && !sup_flush
  ));

  a_flush_empties :
  assert property (@(posedge clk) disable iff (!rst_n) sup_flush |=> !eq_cfe_valid);

  // symmetric saturation
  a_output_range :
  assert property (@(posedge clk) disable iff (!rst_n) eq_cfe_valid |-> symbols_in_range(
      eq_cfe_x
  ) && symbols_in_range(
      eq_cfe_y
  ));

  a_sp_y_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    win_all_advance && win_valid_r && !win_dp_r |=> eq_cfe_y == '0);

  // tap state
  a_tap_range :
  assert property (@(posedge clk) disable iff (!rst_n) acc_in_range(
      tap_all_taps.xx
  ) && acc_in_range(
      tap_all_taps.xy
  ) && acc_in_range(
      tap_all_taps.yx
  ) && acc_in_range(
      tap_all_taps.yy
  ));

  a_freeze_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
    !sup_flush && !tap_load && (!win_all_advance || (sup_freeze && !sup_ortho))
    |=> $stable(
      tap_all_taps
  ));

  a_flush_start :
  assert property (@(posedge clk) disable iff (!rst_n)
    sup_flush |=> tap_all_taps == taps_start());

  // SP beats leave the Y branches alone
  a_sp_y_history :
  assert property (@(posedge clk) disable iff (!rst_n)
    win_all_advance && !beat_dp && !sup_flush |=> $stable(
      y_b1
  ) && $stable(
      y_b2
  ));

  a_sp_y_taps :
  assert property (@(posedge clk) disable iff (!rst_n)
    !sup_flush && !sup_ortho && !tap_load && !win_dp_u2
    |=> $stable(
      tap_all_taps.xy
  ) && $stable(
      tap_all_taps.yx
  ) && $stable(
      tap_all_taps.yy
  ));

  a_sp_y_products :
  assert property (@(posedge clk) disable iff (!rst_n) win_all_advance && !win_dp_a |=> $stable(
      prod_yy_m
  ));

  // stream map register
  a_map_held :
  assert property (@(posedge clk) disable iff (!rst_n) !sup_flush && !(win_all_advance && map_apply_now) |=> $stable(
      map_q
  ));

  a_map_flush :
  assert property (@(posedge clk) disable iff (!rst_n) sup_flush |=> map_q == '0);

  // tap window
  a_load_on_beat :
  assert property (@(posedge clk) disable iff (!rst_n) tap_load |-> win_all_advance && load_pending);

  a_load_exact :
  assert property (@(posedge clk) disable iff (!rst_n) tap_load && !sup_flush |=> !load_pending);

  a_snapshot_held :
  assert property (@(posedge clk) disable iff (!rst_n) !tap_snap |=> $stable(snapshot_q));

  // detector reload is one beat wide and follows a hit
  a_reload_single :
  assert property (@(posedge clk) disable iff (!rst_n)
    degen_reload && win_all_advance && !sup_flush |=> !degen_reload);

  a_reload_after_hit :
  assert property (@(posedge clk) disable iff (!rst_n) degen_noted |-> $past(
      degen_hit || degen_noted
  ));

  a_reload_noted :
  assert property (@(posedge clk) disable iff (!rst_n) degen_reload |-> degen_noted);

  // a load, or a beat outside CMA, empties the detector
  a_detector_cleared :
  assert property (@(posedge clk) disable iff (!rst_n)
    win_all_advance && degen_clear |=> degen_empty && !degen_reload);

  // DD hold counter
  a_hold_bound :
  assert property (@(posedge clk) disable iff (!rst_n) dd_hold_q <= DD_HOLD_W'(DD_HOLD_LOAD));

  // verilator lint_on SYNCASYNCNET

endmodule

bind nsy_eq nsy_eq_chk u_nsy_eq_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .sup_flush      (sup_eq_flush_q),
    .sup_freeze     (sup_eq_ctl.freeze),
    .sup_ortho      (sup_eq_ctl.ortho || degen_reload),
    .tr_eq_valid    (tr_eq_valid),
    .eq_cfe_valid   (eq_cfe_valid),
    .eq_cfe_x       (eq_cfe_beat.x),
    .eq_cfe_y       (eq_cfe_beat.y),
    .win_all_advance(win_all_advance),
    .beat_dp        (beat_dp),
    .win_valid_r    (ctl_r.valid),
    .win_dp_r       (ctl_r.dp),
    .win_dp_u2      (u_taps.dp_u2),
    .y_b1           (y_b1),
    .y_b2           (y_b2),
    .tap_all_taps   (tap_all_taps),
    .win_dp_a       (ctl_a.dp),
    .prod_yy_m      (g_sym[0].u_sym.prod_yy_m),
    .map_apply_now  (u_map.apply_now),
    .map_q          (u_map.map_q),
    .tap_load       (tap_load),
    .tap_snap       (csr_eq_tap.snap),
    .load_pending   (u_win.pending_q),
    .snapshot_q     (u_win.snapshot_q),
    .dd_hold_q      (dd_hold_q),
    .degen_reload   (degen_reload),
    .degen_hit      (u_degen.degen_hit),
    .degen_noted    (u_degen.reload_q),
    .degen_clear    (tap_load || !sup_eq_ctl.cma_en),
    .degen_empty    (u_degen.state_q == '0)
);
