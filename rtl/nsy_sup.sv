module nsy_sup
  import nsy_pkg::*;
  import nsy_sup_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic     [      TIME_W-1:0] time_in,
    input  nsy_cfg_t                    csr_sup_cfg,
    // status fields that no detector reads are left unread
    // verilator lint_off UNUSEDSIGNAL
    input  ain_sts_t                    ain_sup_sts,
    input  ddc_sts_t                    ddc_sup_sts,
    input  pol_sts_t                    pol_sup_sts,
    input  tr_sts_t                     tr_sup_sts,
    input  eq_sts_t                     eq_sup_sts,
    input  cfe_sts_t                    cfe_sup_sts,
    input  cpe_sts_t                    cpe_sup_sts,
    input  fsy_sts_t                    fsy_sup_sts,
    input  llr_sts_t                    llr_sup_sts,
    // verilator lint_on UNUSEDSIGNAL
    output fade_t                       sup_dp_fade,
    output ain_ctl_t                    sup_ain_ctl,
    output ddc_ctl_t                    sup_ddc_ctl,
    output pol_ctl_t                    sup_pol_ctl,
    output tr_ctl_t                     sup_tr_ctl,
    output eq_ctl_t                     sup_eq_ctl,
    output cfe_ctl_t                    sup_cfe_ctl,
    output cpe_ctl_t                    sup_cpe_ctl,
    output fsy_ctl_t                    sup_fsy_ctl,
    output llr_ctl_t                    sup_llr_ctl,
    output sup_sts_t                    sup_csr_sts,
    output logic                        freq_report_valid,
    output logic     [       NCO_W-1:0] freq_report,
    output logic                        stamp_valid,
    output logic     [      FNUM_W-1:0] stamp_frame,
    output logic     [      TIME_W-1:0] stamp_time,
    output logic     [STAMP_FRAC_W-1:0] stamp_frac
);

  logic [LOCK_FLAGS-1:0] lock_seq_flags;
  logic lock_seq_tick;
  logic lock_seq_frozen;
  logic sweep_seq_done;
  logic [NCO_W-1:0] sweep_seq_offset;
  logic [NCO_W-1:0] sweep_seq_front_step;
  logic sweep_seq_load;
  logic check_seq_fail;
  logic seq_check_state;
  logic seq_check_active;
  logic seq_hand_track;
  logic seq_hand_done;
  logic hand_sweep_step;
  logic [NCO_W-1:0] hand_sweep_value;
  logic freq_report_held;
  logic seq_freq_hold;
  logic seq_sweep_drop;
  logic hand_sts_busy;
  logic fade_seq_open;
  logic fade_seq_onset;
  logic fade_seq_end;
  logic seq_idle;
  logic seq_settle_clear;
  logic settle_seq_equalizer;
  logic settle_seq_carrier;
  logic fsy_seq_numbered;
  logic seq_sweep_active;
  logic seq_fade_enable;
  sup_state_e seq_sts_state;
  logic [LOCK_FLAGS-1:0] seq_sts_locks;
  logic seq_sts_fade;
  logic [31:0] seq_sts_fade_count;
  logic [31:0] seq_sts_relock_count;
  logic [31:0] seq_sts_loss_count;
  logic [31:0] seq_sts_timeout_count;
  logic seq_sts_ev_lock;
  logic seq_sts_ev_loss;
  logic seq_sts_ev_fade_on;
  logic seq_sts_ev_fade_off;
  logic seq_sts_ev_expire;
  logic seq_sts_ev_timeout;
  logic seq_sts_ev_reacq;
  logic [STATS-1:0][STAT_W-1:0] stats_sts_snapshot;
  logic fsy_frame_start_q;
  logic fsy_frame_rise;
  logic fsy_search_q;
  logic ev_reload_q;

  // the supervisor fields are registered at the unit input, because their paths into
  // the detectors and counters do not fit the port budget; acq_en stays direct so that
  // the flush after reset and after an enable keeps its length
  sup_cfg_t csr_sup_cfg_q;
  nsy_cfg_t csr_seq_cfg;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_sup_cfg_q <= '0;
    end else begin
      csr_sup_cfg_q <= csr_sup_cfg.sup;
    end
  end

  always_comb begin
    csr_seq_cfg            = csr_sup_cfg;
    csr_seq_cfg.sup        = csr_sup_cfg_q;
    csr_seq_cfg.sup.acq_en = csr_sup_cfg.sup.acq_en;
  end

  // frame_start is held for a whole beat, so a frame is taken at its rise
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsy_frame_start_q <= 1'b0;
    end else begin
      fsy_frame_start_q <= fsy_sup_sts.frame_start;
    end
  end

  assign fsy_frame_rise = fsy_sup_sts.frame_start && !fsy_frame_start_q;

  // flywheel state before the step that raises a frame start, since a detection leaves search
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsy_search_q <= 1'b1;
    end else begin
      fsy_search_q <= fsy_sup_sts.state == FSY_SEARCH;
    end
  end

  // equalizer reload event for the interrupt status
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_reload_q <= 1'b0;
    end else begin
      ev_reload_q <= eq_sup_sts.reload;
    end
  end

  // the sequencer drives the flush of nsy_llr and the lock detectors its unlock window
  // verilator lint_off UNUSEDSIGNAL
  llr_ctl_t seq_llr_ctl;
  // verilator lint_on UNUSEDSIGNAL
  fade_t lock_llr_unlock;

  logic [SIDX_W-1:0] stamp_sidx;
  nsy_sup_lock u_lock (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .seq_lock_clear          (seq_idle),
      .fade_lock_hold          (fade_seq_open),
      .ddc_lock_tick           (ddc_sup_sts.beat_valid),
      .ddc_lock_tag            (ddc_sup_sts.beat_tag),
      .csr_lock_dec_log2       (csr_sup_cfg.ddc.dec_log2),
      .csr_lock_step_recip     (csr_sup_cfg.tr.step_recip),
      .csr_lock_cfg            (csr_sup_cfg_q),
      .ain_lock_agc            (ain_sup_sts.agc_locked),
      .tr_lock_ted_power       (tr_sup_sts.ted_power),
      .eq_lock_dispersion      (eq_sup_sts.dispersion),
      .eq_lock_dispersion_valid(eq_sup_sts.dispersion_valid),
      .cfe_lock_variance       (cfe_sup_sts.variance),
      .cfe_lock_variance_valid (cfe_sup_sts.freq_valid),
      .cpe_lock_vv_mag         (cpe_sup_sts.vv_mag),
      .fsy_lock_locked         (fsy_sup_sts.locked),
      .lock_seq_flags          (lock_seq_flags),
      .lock_seq_tick           (lock_seq_tick),
      .lock_seq_frozen         (lock_seq_frozen),
      .lock_llr_unlock         (lock_llr_unlock)
  );

  nsy_sup_sweep u_sweep (
      .clk                 (clk),
      .rst_n               (rst_n),
      .seq_sweep_clear     (seq_idle),
      .seq_sweep_drop      (seq_sweep_drop),
      .seq_sweep_active    (seq_sweep_active),
      .fade_sweep_open     (fade_seq_open),
      .csr_sweep_cfg       (csr_sup_cfg_q),
      .pol_sweep_valid     (pol_sup_sts.lag_valid),
      .pol_sweep_lag_re    (pol_sup_sts.lag_re),
      .pol_sweep_lag_im    (pol_sup_sts.lag_im),
      .hand_sweep_step     (hand_sweep_step),
      .hand_sweep_value    (hand_sweep_value),
      .sweep_seq_done      (sweep_seq_done),
      .sweep_seq_offset    (sweep_seq_offset),
      .sweep_seq_front_step(sweep_seq_front_step),
      .sweep_seq_load      (sweep_seq_load)
  );

  nsy_sup_hand u_hand (
      .clk               (clk),
      .rst_n             (rst_n),
      .seq_hand_clear    (seq_idle),
      .seq_hand_track    (seq_hand_track),
      .seq_hand_cfe_track(sup_cfe_ctl.track),
      .seq_hand_done     (seq_hand_done),
      .lock_hand_frozen  (lock_seq_frozen),
      .lock_hand_tick    (lock_seq_tick),
      .csr_hand_thresh   (csr_sup_cfg_q.hand_thresh),
      .csr_hand_step     (csr_sup_cfg_q.hand_step),
      .csr_hand_dec_log2 (csr_sup_cfg.ddc.dec_log2),
      .cfe_hand_valid    (cfe_sup_sts.freq_valid),
      .cfe_hand_freq     (cfe_sup_sts.freq),
      .hand_sweep_step   (hand_sweep_step),
      .hand_sweep_value  (hand_sweep_value),
      .hand_sts_busy     (hand_sts_busy)
  );

  nsy_sup_fade u_fade (
      .clk              (clk),
      .rst_n            (rst_n),
      .seq_fade_enable  (seq_fade_enable),
      .csr_fade_cfg     (csr_sup_cfg_q),
      .csr_fade_dec_log2(csr_sup_cfg.ddc.dec_log2),
      .ddc_fade_valid   (ddc_sup_sts.beat_valid),
      .ddc_fade_power   (ddc_sup_sts.beat_power),
      .ddc_fade_tag     (ddc_sup_sts.beat_tag),
      .fade_dp_window   (sup_dp_fade),
      .fade_seq_open    (fade_seq_open),
      .fade_seq_onset   (fade_seq_onset),
      .fade_seq_end     (fade_seq_end)
  );

  // nsy_fsy has numbered a frame since a flush that did not keep its count
  assign fsy_seq_numbered = fsy_sup_sts.fnum != '1;

  nsy_sup_settle u_settle (
      .clk                       (clk),
      .rst_n                     (rst_n),
      .seq_settle_clear          (seq_settle_clear),
      .lock_settle_tick          (lock_seq_tick),
      .lock_settle_frozen        (lock_seq_frozen),
      .lock_settle_cma           (lock_seq_flags[LOCK_CMA]),
      .lock_settle_carrier       (lock_seq_flags[LOCK_FREQ] && lock_seq_flags[LOCK_VV]),
      .eq_settle_dispersion      (eq_sup_sts.dispersion),
      .eq_settle_dispersion_valid(eq_sup_sts.dispersion_valid),
      .settle_seq_equalizer      (settle_seq_equalizer),
      .settle_seq_carrier        (settle_seq_carrier)
  );

  // the sweep result is measured again over blocks of lag estimates after the sweep
  assign seq_check_active = seq_check_state && csr_sup_cfg_q.sweep_en && !fade_seq_open;

  nsy_sup_check u_check (
      .clk               (clk),
      .rst_n             (rst_n),
      .seq_check_active  (seq_check_active),
      .csr_check_qpsk    (csr_sup_cfg.mode inside {MODE_SP_QPSK, MODE_DP_QPSK}),
      .csr_check_recip   (csr_sup_cfg.tr.step_recip[18:3]),
      .lock_check_carrier(lock_seq_flags[LOCK_FREQ] && lock_seq_flags[LOCK_VV]),
      .cfe_check_freq    (cfe_sup_sts.freq),
      .pol_check_valid   (pol_sup_sts.lag_valid),
      .pol_check_lag_re  (pol_sup_sts.lag_re),
      .pol_check_lag_im  (pol_sup_sts.lag_im),
      .check_seq_fail    (check_seq_fail)
  );

  nsy_sup_seq u_seq (
      .clk                  (clk),
      .rst_n                (rst_n),
      .csr_seq_cfg          (csr_seq_cfg),
      .lock_seq_flags       (lock_seq_flags),
      .lock_seq_tick        (lock_seq_tick),
      .lock_seq_frozen      (lock_seq_frozen),
      .sweep_seq_done       (sweep_seq_done),
      .sweep_seq_offset     (sweep_seq_offset),
      .sweep_seq_front_step (sweep_seq_front_step),
      .sweep_seq_load       (sweep_seq_load),
      .check_seq_fail       (check_seq_fail),
      .fade_seq_open        (fade_seq_open),
      .fade_seq_onset       (fade_seq_onset),
      .fade_seq_end         (fade_seq_end),
      .fsy_seq_degenerate   (fsy_sup_sts.degenerate),
      .fsy_seq_numbered     (fsy_seq_numbered),
      .settle_seq_equalizer (settle_seq_equalizer),
      .settle_seq_carrier   (settle_seq_carrier),
      .ddc_seq_freq         (ddc_sup_sts.freq),
      .seq_idle             (seq_idle),
      .seq_settle_clear     (seq_settle_clear),
      .seq_sweep_active     (seq_sweep_active),
      .seq_check_state      (seq_check_state),
      .seq_fade_enable      (seq_fade_enable),
      .seq_hand_track       (seq_hand_track),
      .seq_hand_done        (seq_hand_done),
      .seq_sweep_drop       (seq_sweep_drop),
      .sup_ain_ctl          (sup_ain_ctl),
      .sup_ddc_ctl          (sup_ddc_ctl),
      .sup_pol_ctl          (sup_pol_ctl),
      .sup_tr_ctl           (sup_tr_ctl),
      .sup_eq_ctl           (sup_eq_ctl),
      .sup_cfe_ctl          (sup_cfe_ctl),
      .sup_cpe_ctl          (sup_cpe_ctl),
      .sup_fsy_ctl          (sup_fsy_ctl),
      .sup_llr_ctl          (seq_llr_ctl),
      .seq_sts_state        (seq_sts_state),
      .seq_sts_locks        (seq_sts_locks),
      .seq_sts_fade         (seq_sts_fade),
      .seq_sts_fade_count   (seq_sts_fade_count),
      .seq_sts_relock_count (seq_sts_relock_count),
      .seq_sts_loss_count   (seq_sts_loss_count),
      .seq_sts_timeout_count(seq_sts_timeout_count),
      .seq_sts_ev_lock      (seq_sts_ev_lock),
      .seq_sts_ev_loss      (seq_sts_ev_loss),
      .seq_sts_ev_fade_on   (seq_sts_ev_fade_on),
      .seq_sts_ev_fade_off  (seq_sts_ev_fade_off),
      .seq_sts_ev_expire    (seq_sts_ev_expire),
      .seq_sts_ev_timeout   (seq_sts_ev_timeout),
      .seq_sts_ev_reacq     (seq_sts_ev_reacq)
  );

  // F is not a measurement while the lock flags are frozen, a fade and the guard after it
  assign seq_freq_hold = seq_idle || lock_seq_frozen;

  nsy_sup_freq u_freq (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfe_freq_valid   (cfe_sup_sts.freq_valid),
      .cfe_freq_residual(cfe_sup_sts.freq),
      .tr_freq_step     (tr_sup_sts.step),
      .csr_freq_dec_log2(csr_sup_cfg.ddc.dec_log2),
      .seq_freq_hold    (seq_freq_hold),
      .freq_report_valid(freq_report_valid),
      .freq_report      (freq_report),
      .freq_report_held (freq_report_held)
  );

  nsy_sup_stamp u_stamp (
      .clk               (clk),
      .rst_n             (rst_n),
      .time_in           (time_in),
      .ddc_stamp_valid   (ddc_sup_sts.beat_valid),
      .ddc_stamp_didx    (ddc_sup_sts.beat_didx),
      .fsy_stamp_start   (fsy_frame_rise),
      .fsy_stamp_detected(fsy_search_q),
      .fsy_stamp_didx    (fsy_sup_sts.start_didx),
      .fsy_stamp_sidx    (fsy_sup_sts.start_sidx),
      .fsy_stamp_mu      (fsy_sup_sts.start_mu),
      .fsy_stamp_fnum    (fsy_sup_sts.fnum),
      .fsy_stamp_lane    (fsy_sup_sts.start_lane),
      .csr_stamp_recip   (csr_sup_cfg.tr.step_recip),
      .stamp_valid       (stamp_valid),
      .stamp_frame       (stamp_frame),
      .stamp_time        (stamp_time),
      .stamp_frac        (stamp_frac),
      .stamp_sidx        (stamp_sidx)
  );

  nsy_sup_stats u_stats (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .csr_stats_snapshot      (csr_sup_cfg.stats_snapshot),
      .fsy_stats_frame         (fsy_frame_rise),
      .llr_stats_erased_frames (llr_sup_sts.erased_frame_count),
      .llr_stats_erased_symbols(llr_sup_sts.erased_symbol_count),
      .llr_stats_drops         (llr_sup_sts.drop_count),
      .cpe_stats_slips         (cpe_sup_sts.slip_count),
      .seq_stats_flush         (sup_cpe_ctl.flush),
      .seq_stats_fade          (seq_sts_ev_fade_on),
      .seq_stats_reacq         (seq_sts_ev_reacq),
      .seq_stats_timeout       (seq_sts_ev_timeout),
      .tr_stats_slip           (tr_sup_sts.slip),
      .eq_stats_reload         (eq_sup_sts.reload),
      .stats_sts_snapshot      (stats_sts_snapshot)
  );

  always_comb begin
    sup_llr_ctl = seq_llr_ctl;
    sup_llr_ctl.unlock = lock_llr_unlock;
  end

  // status to the registers
  always_comb begin
    sup_csr_sts = '0;
    sup_csr_sts.state = seq_sts_state;
    sup_csr_sts.locks = seq_sts_locks;
    sup_csr_sts.fade = seq_sts_fade;
    sup_csr_sts.sweep_offset = sweep_seq_offset;
    sup_csr_sts.freq_report = freq_report;
    sup_csr_sts.freq_held = freq_report_held;
    sup_csr_sts.hand_busy = hand_sts_busy;
    sup_csr_sts.fade_count = seq_sts_fade_count;
    sup_csr_sts.relock_count = seq_sts_relock_count;
    sup_csr_sts.loss_count = seq_sts_loss_count;
    sup_csr_sts.timeout_count = seq_sts_timeout_count;
    sup_csr_sts.stamp_frame = stamp_frame;
    sup_csr_sts.stamp_time = stamp_time;
    sup_csr_sts.stamp_sidx = stamp_sidx;
    sup_csr_sts.stamp_frac = stamp_frac;
    sup_csr_sts.ev_lock = seq_sts_ev_lock;
    sup_csr_sts.ev_loss = seq_sts_ev_loss;
    sup_csr_sts.ev_fade_on = seq_sts_ev_fade_on;
    sup_csr_sts.ev_fade_off = seq_sts_ev_fade_off;
    sup_csr_sts.ev_expire = seq_sts_ev_expire;
    sup_csr_sts.ev_timeout = seq_sts_ev_timeout;
    sup_csr_sts.ev_stamp = stamp_valid;
    sup_csr_sts.ev_reacq = seq_sts_ev_reacq;
    sup_csr_sts.ev_reload = ev_reload_q;
    sup_csr_sts.stat_frames = stats_sts_snapshot[STAT_FRAMES];
    sup_csr_sts.stat_erased_frames = stats_sts_snapshot[STAT_ERASED_FRAMES];
    sup_csr_sts.stat_erased_symbols = stats_sts_snapshot[STAT_ERASED_SYMBOLS];
    sup_csr_sts.stat_cw_drops = stats_sts_snapshot[STAT_CW_DROPS];
    sup_csr_sts.stat_cycle_slips = stats_sts_snapshot[STAT_CYCLE_SLIPS];
    sup_csr_sts.stat_fades = stats_sts_snapshot[STAT_FADES];
    sup_csr_sts.stat_reacqs = stats_sts_snapshot[STAT_REACQS];
    sup_csr_sts.stat_timeouts = stats_sts_snapshot[STAT_TIMEOUTS];
    sup_csr_sts.stat_gate_drops = stats_sts_snapshot[STAT_GATE_DROPS];
    sup_csr_sts.stat_reloads = stats_sts_snapshot[STAT_RELOADS];
  end

endmodule
