module nsy_sup_seq
  import nsy_pkg::*;
  import nsy_sup_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    // verilator lint_off UNUSEDSIGNAL
    // each block reads its own fields of the configuration
    input  nsy_cfg_t                    csr_seq_cfg,
    // verilator lint_on UNUSEDSIGNAL
    input  logic       [LOCK_FLAGS-1:0] lock_seq_flags,
    input  logic                        lock_seq_tick,
    input  logic                        lock_seq_frozen,
    input  logic                        sweep_seq_done,
    input  logic       [     NCO_W-1:0] sweep_seq_offset,
    input  logic       [     NCO_W-1:0] sweep_seq_front_step,
    input  logic                        sweep_seq_load,
    input  logic                        check_seq_fail,
    input  logic                        fade_seq_open,
    input  logic                        fade_seq_onset,
    input  logic                        fade_seq_end,
    input  logic                        fsy_seq_degenerate,
    input  logic                        fsy_seq_numbered,
    input  logic                        settle_seq_equalizer,
    input  logic                        settle_seq_carrier,
    input  logic       [     NCO_W-1:0] ddc_seq_freq,
    output logic                        seq_idle,
    output logic                        seq_settle_clear,
    output logic                        seq_sweep_active,
    output logic                        seq_check_state,
    output logic                        seq_fade_enable,
    output logic                        seq_hand_track,
    output logic                        seq_hand_done,
    output logic                        seq_sweep_drop,
    output ain_ctl_t                    sup_ain_ctl,
    output ddc_ctl_t                    sup_ddc_ctl,
    output pol_ctl_t                    sup_pol_ctl,
    output tr_ctl_t                     sup_tr_ctl,
    output eq_ctl_t                     sup_eq_ctl,
    output cfe_ctl_t                    sup_cfe_ctl,
    output cpe_ctl_t                    sup_cpe_ctl,
    output fsy_ctl_t                    sup_fsy_ctl,
    output llr_ctl_t                    sup_llr_ctl,
    output sup_state_e                  seq_sts_state,
    output logic       [LOCK_FLAGS-1:0] seq_sts_locks,
    output logic                        seq_sts_fade,
    output logic       [          31:0] seq_sts_fade_count,
    output logic       [          31:0] seq_sts_relock_count,
    output logic       [          31:0] seq_sts_loss_count,
    output logic       [          31:0] seq_sts_timeout_count,
    output logic                        seq_sts_ev_lock,
    output logic                        seq_sts_ev_loss,
    output logic                        seq_sts_ev_fade_on,
    output logic                        seq_sts_ev_fade_off,
    output logic                        seq_sts_ev_expire,
    output logic                        seq_sts_ev_timeout,
    output logic                        seq_sts_ev_reacq
);

  // below D = 16 the walk of the held rate exceeds the largest Doppler ramp over a fade
  localparam logic [DEC_LOG2_W-1:0] HELD_RATE_DEC_LOG2 = DEC_LOG2_W'(4);

  localparam int unsigned FLUSH_W = $clog2(FLUSH_CLOCKS);

  // verilator lint_off UNUSEDSIGNAL
  // each block reads its own fields of the configuration
  sup_cfg_t cfg;
  // verilator lint_on UNUSEDSIGNAL

  sup_state_e state_q;
  sup_state_e state_d;
  sup_state_e state_prev_q;
  logic [FLUSH_W-1:0] flush_cnt_q;
  logic [TIMEOUT_W-1:0] step_timer_q;
  logic [HOLDOVER_W-1:0] hold_timer_q;
  logic first_track_q;

  logic acquiring;
  logic [TIMEOUT_W-1:0] timeout;
  logic [TIMEOUT_W:0] step_next;
  logic [HOLDOVER_W:0] hold_next;
  logic step_count;
  logic advance;
  sup_state_e next_step;
  logic expire;
  logic loss;
  logic step_timeout;
  logic check_fail;
  logic restart;
  logic enter_track;
  logic fade_rearm;

  logic [31:0] fade_count_q;
  logic [31:0] relock_count_q;
  logic [31:0] loss_count_q;
  logic [31:0] timeout_count_q;
  logic ev_lock_q;
  logic ev_loss_q;
  logic ev_fade_on_q;
  logic ev_fade_off_q;
  logic ev_expire_q;
  logic ev_timeout_q;
  logic ev_reacq_q;
  logic own_restart;

  logic keep_q;
  logic ctl_keep_q;
  logic [31:0] ctl_coast_rate_q;
  logic [2:0] ctl_coast_shift_q;
  logic ctl_flush_q;
  logic ctl_ain_flush_q;
  logic ctl_llr_flush_q;
  logic ctl_freq_load_q;
  logic initial_load_q;
  logic initial_load;
  logic load_pending_q;
  logic load_retry;
  logic load_done;
  logic [NCO_W-1:0] ctl_freq_q;
  logic [NCO_W-1:0] ctl_front_step_q;
  logic ctl_track_q;
  logic ctl_cfe_track_q;
  logic [CFE_SETTLE_W-1:0] cfe_settle_q;
  logic cfe_settled;
  logic cfe_track_next;
  logic ctl_cma_q;
  logic ctl_dd_q;
  logic ctl_dd_wait_q;
  logic dd_go_next;
  logic frame_state;
  logic [CFE_SETTLE_W-1:0] dd_settle_q;
  logic dd_settled;
  logic ctl_loop_q;
  logic loop_state;
  logic ctl_hold_q;
  logic degenerate_q;
  logic [FLUSH_W-1:0] ortho_cnt_q;
  logic ctl_ortho_q;
  sup_state_e sts_state_q;
  logic [LOCK_FLAGS-1:0] sts_locks_q;
  logic dual;

  assign cfg  = csr_seq_cfg.sup;

  // dual-polarization modes
  assign dual = csr_seq_cfg.mode inside {MODE_DP_BPSK, MODE_DP_QPSK};

  logic [DEC_LOG2_W-1:0] coast_shift;

  assign coast_shift = (csr_seq_cfg.ddc.dec_log2 > DEC_LOG2_W'(DEC_LOG2_MAX)) ? DEC_LOG2_W'(DEC_LOG2_MAX) :
      csr_seq_cfg.ddc.dec_log2;

  // step conditions
  assign acquiring = state_q inside {SUP_AGC, SUP_SWEEP, SUP_TIMING, SUP_CMA, SUP_CARRIER, SUP_FRAME};

  always_comb begin
    timeout   = '0;
    advance   = 1'b0;
    next_step = state_q;
    case (state_q)
      SUP_AGC: begin
        timeout   = cfg.agc_timeout;
        advance   = lock_seq_flags[LOCK_AGC];
        next_step = cfg.sweep_en ? SUP_SWEEP : SUP_TIMING;
      end
      SUP_SWEEP: begin
        timeout   = cfg.sweep_timeout;
        advance   = sweep_seq_done;
        next_step = SUP_TIMING;
      end
      SUP_TIMING: begin
        timeout   = cfg.timing_timeout;
        advance   = lock_seq_flags[LOCK_TIMING];
        next_step = SUP_CMA;
      end
      SUP_CMA: begin
        timeout   = cfg.cma_timeout;
        // a DP row that mixes the polarizations meets cma_thresh, so the DP modes keep the
        // acquisition step until the dispersion has levelled off
        advance   = lock_seq_flags[LOCK_CMA] && (!dual || settle_seq_equalizer);
        next_step = SUP_CARRIER;
      end
      SUP_CARRIER: begin
        timeout   = cfg.carrier_timeout;
        advance   = lock_seq_flags[LOCK_FREQ] && lock_seq_flags[LOCK_VV];
        next_step = SUP_FRAME;
      end
      SUP_FRAME: begin
        timeout = cfg.frame_timeout;
        advance   = lock_seq_flags[LOCK_FRAME] && settle_seq_equalizer && settle_seq_carrier
            && lock_seq_flags[LOCK_FREQ] && lock_seq_flags[LOCK_VV];
        next_step = SUP_TRACK;
      end
      SUP_IDLE, SUP_TRACK, SUP_HOLDOVER: begin
        timeout   = '0;
        advance   = 1'b0;
        next_step = state_q;
      end
      default: begin
        timeout   = '0;
        advance   = 1'b0;
        next_step = state_q;
      end
    endcase
  end

  assign step_count = acquiring && lock_seq_tick && !lock_seq_frozen;
  assign step_next = {1'b0, step_timer_q} + 1'b1;
  assign step_timeout = step_count && (timeout != '0) && (step_next >= {1'b0, timeout});

  // a failed sweep check restarts like a step timeout
  assign check_fail = check_seq_fail && (state_q inside {SUP_TIMING, SUP_CMA, SUP_CARRIER, SUP_FRAME});

  assign hold_next = {1'b0, hold_timer_q} + 1'b1;
  assign expire = (state_q != SUP_IDLE) && fade_seq_open && lock_seq_tick
      && (cfg.holdover_max != '0) && (hold_next >= {1'b0, cfg.holdover_max});

  assign loss = (state_q == SUP_TRACK) && !fade_seq_open && |(cfg.loss_mask & ~lock_seq_flags);

  // next state
  always_comb begin
    state_d = state_q;
    restart = 1'b0;
    if (csr_seq_cfg.retune || !cfg.acq_en) begin
      state_d = SUP_IDLE;
      restart = state_q != SUP_IDLE;
    end else if (state_q == SUP_IDLE) begin
      if (flush_cnt_q == '0) begin
        state_d = SUP_AGC;
      end
    end else if (expire) begin
      state_d = SUP_IDLE;
      restart = 1'b1;
    end else if (acquiring && advance) begin
      state_d = next_step;
    end else if (state_q == SUP_TRACK && fade_seq_open) begin
      state_d = SUP_HOLDOVER;
    end else if (loss || step_timeout || check_fail) begin
      state_d = SUP_IDLE;
      restart = 1'b1;
    end else if (state_q == SUP_HOLDOVER && !fade_seq_open) begin
      state_d = SUP_TRACK;
    end
  end

  assign enter_track = (state_d == SUP_TRACK) && (state_q != SUP_TRACK);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= SUP_IDLE;
      state_prev_q <= SUP_IDLE;
      flush_cnt_q <= FLUSH_W'(FLUSH_CLOCKS - 1);
      first_track_q <= 1'b1;
    end else begin
      state_q <= state_d;
      state_prev_q <= state_q;
      if (state_d == SUP_IDLE && (state_q != SUP_IDLE || csr_seq_cfg.retune || !cfg.acq_en)) begin
        flush_cnt_q <= FLUSH_W'(FLUSH_CLOCKS - 1);
      end else if (state_q == SUP_IDLE && flush_cnt_q != '0) begin
        flush_cnt_q <= flush_cnt_q - 1'b1;
      end
      if (csr_seq_cfg.retune) begin
        first_track_q <= 1'b1;
      end else if (enter_track) begin
        first_track_q <= 1'b0;
      end
    end
  end

  // step and holdover timers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_timer_q <= '0;
      hold_timer_q <= '0;
    end else begin
      if (state_d != state_q) begin
        step_timer_q <= '0;
      end else if (step_count && step_next[TIMEOUT_W] == 1'b0) begin
        step_timer_q <= step_next[TIMEOUT_W-1:0];
      end
      if (state_q == SUP_IDLE || !fade_seq_open) begin
        hold_timer_q <= '0;
      end else if (lock_seq_tick && hold_next[HOLDOVER_W] == 1'b0) begin
        hold_timer_q <= hold_next[HOLDOVER_W-1:0];
      end
    end
  end

  // statistics and events
  assign own_restart = restart && !csr_seq_cfg.retune && cfg.acq_en;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fade_count_q <= '0;
      relock_count_q <= '0;
      loss_count_q <= '0;
      timeout_count_q <= '0;
      ev_lock_q <= 1'b0;
      ev_loss_q <= 1'b0;
      ev_fade_on_q <= 1'b0;
      ev_fade_off_q <= 1'b0;
      ev_expire_q <= 1'b0;
      ev_timeout_q <= 1'b0;
      ev_reacq_q <= 1'b0;
    end else begin
      ev_lock_q <= enter_track && (state_q == SUP_FRAME);
      ev_loss_q <= restart && !csr_seq_cfg.retune && cfg.acq_en && (expire || loss);
      ev_expire_q <= restart && !csr_seq_cfg.retune && cfg.acq_en && expire;
      ev_timeout_q <= restart && !csr_seq_cfg.retune && cfg.acq_en && !expire && !loss;
      ev_reacq_q <= own_restart;
      ev_fade_on_q <= fade_seq_onset;
      ev_fade_off_q <= fade_seq_end;
      if (fade_seq_onset) begin
        fade_count_q <= fade_count_q + 1'b1;
      end
      if (enter_track && !first_track_q) begin
        relock_count_q <= relock_count_q + 1'b1;
      end
      if (restart && !csr_seq_cfg.retune && cfg.acq_en && (expire || loss)) begin
        loss_count_q <= loss_count_q + 1'b1;
      end
      if (restart && !csr_seq_cfg.retune && cfg.acq_en && !expire && !loss) begin
        timeout_count_q <= timeout_count_q + 1'b1;
      end
    end
  end

  // frame count kept through the restarts that the sequencer makes on its own
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      keep_q <= 1'b0;
    end else if (csr_seq_cfg.retune || !cfg.acq_en) begin
      keep_q <= 1'b0;
    end else if (own_restart && fsy_seq_numbered) begin
      keep_q <= 1'b1;
    end
  end

  // carrier loop settle time
  // The tracking gains wait until the loop has run this long at its acquisition gains,
  // because a rate term still carrying the pull-in transient would decay 8 times slower.
  // Ticks of a fade and its guard are not counted, since no window of theirs is clean.
  assign cfe_settled = &cfe_settle_q;
  assign loop_state = state_q inside {SUP_CMA, SUP_CARRIER, SUP_FRAME, SUP_TRACK, SUP_HOLDOVER};
  assign cfe_track_next = (state_q != SUP_IDLE) && (ctl_cfe_track_q || (cfe_settled && frame_state));

  // The equalizer tracks from carrier lock in every format, by CMA until the DD start. DD-LMS
  // waits for the carrier tracking gear and a settle time of its own, because a start at
  // carrier lock lost tracking, and stops while the VV flag is clear, which the reset
  // loss mask would not act on.
  assign frame_state = state_q inside {SUP_FRAME, SUP_TRACK, SUP_HOLDOVER};
  assign dd_settled = &dd_settle_q;
  assign dd_go_next = frame_state && cfe_track_next && dd_settled && lock_seq_flags[LOCK_VV];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dd_settle_q <= '0;
    end else if (!frame_state) begin
      dd_settle_q <= '0;
    end else if (lock_seq_tick && ctl_loop_q && !lock_seq_frozen && !dd_settled) begin
      dd_settle_q <= dd_settle_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfe_settle_q <= '0;
    end else if (state_q == SUP_IDLE) begin
      cfe_settle_q <= '0;
    end else if (lock_seq_tick && ctl_loop_q && !lock_seq_frozen && !cfe_settled) begin
      cfe_settle_q <= cfe_settle_q + 1'b1;
    end
  end

  // coast fields, taken while the sequencer is idle because the mode registers only change there
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_coast_rate_q  <= '0;
      ctl_coast_shift_q <= '0;
    end else if (state_q == SUP_IDLE) begin
      ctl_coast_rate_q  <= csr_seq_cfg.tr.step_nominal >> coast_shift;
      ctl_coast_shift_q <= 3'(coast_shift);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_keep_q <= 1'b0;
    end else if (ctl_keep_q != keep_q) begin
      ctl_keep_q <= keep_q;
    end
  end

  // registered controls
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_flush_q <= 1'b1;
      ctl_ain_flush_q <= 1'b1;
      ctl_llr_flush_q <= 1'b1;
      ctl_freq_load_q <= 1'b0;
      initial_load_q <= 1'b0;
      ctl_freq_q <= '0;
      ctl_front_step_q <= '0;
      ctl_track_q <= 1'b0;
      ctl_cfe_track_q <= 1'b0;
      ctl_cma_q <= 1'b0;
      ctl_dd_q <= 1'b0;
      ctl_dd_wait_q <= 1'b1;
      ctl_loop_q <= 1'b0;
      ctl_hold_q <= 1'b0;
      sts_state_q <= SUP_IDLE;
      sts_locks_q <= '0;
    end else begin
      ctl_flush_q <= state_q == SUP_IDLE;
      // with the frame count kept, nsy_ain counts its tags through the flush and nsy_llr
      // places the erased coast beats of nsy_fsy
      ctl_ain_flush_q <= (state_q == SUP_IDLE) && !keep_q;
      ctl_llr_flush_q <= !keep_q &&
          (state_q inside {SUP_IDLE, SUP_AGC, SUP_SWEEP, SUP_TIMING, SUP_CMA, SUP_CARRIER});
      // a step decided as the sequencer restarts is not loaded into a flushed NCO
      ctl_freq_load_q <= (state_q != SUP_IDLE) && (initial_load || sweep_seq_load || load_retry);
      initial_load_q <= initial_load;
      ctl_freq_q <= csr_seq_cfg.nco_freq + sweep_seq_offset;
      ctl_front_step_q <= sweep_seq_front_step;
      ctl_track_q <= loop_state;
      ctl_cfe_track_q <= cfe_track_next;
      ctl_cma_q <= state_q inside {SUP_TIMING, SUP_CMA, SUP_CARRIER};
      ctl_dd_q <= frame_state;
      ctl_dd_wait_q <= !dd_go_next;
      ctl_loop_q <= loop_state && (!fade_seq_open || csr_seq_cfg.ddc.dec_log2 >= HELD_RATE_DEC_LOG2);
      ctl_hold_q <= state_q == SUP_HOLDOVER;
      sts_state_q <= state_q;
      sts_locks_q <= lock_seq_flags;
    end
  end

  // equalizer reload after a degenerate detection
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      degenerate_q <= 1'b0;
      ortho_cnt_q  <= '0;
      ctl_ortho_q  <= 1'b0;
    end else if (state_q == SUP_IDLE) begin
      degenerate_q <= 1'b0;
      ortho_cnt_q  <= '0;
      ctl_ortho_q  <= 1'b0;
    end else begin
      degenerate_q <= fsy_seq_degenerate;
      if (fsy_seq_degenerate && !degenerate_q) begin
        ortho_cnt_q <= FLUSH_W'(FLUSH_CLOCKS - 1);
        ctl_ortho_q <= 1'b1;
      end else if (ortho_cnt_q != '0) begin
        ortho_cnt_q <= ortho_cnt_q - 1'b1;
      end else begin
        ctl_ortho_q <= 1'b0;
      end
    end
  end

  // A sweep or handover step must reach the front NCO exactly once, so its load is repeated
  // only after the NCO has had a clock to report it and still shows the old frequency.
  assign load_retry = load_pending_q && !ctl_freq_load_q && (ddc_seq_freq != ctl_freq_q);
  assign load_done  = load_pending_q && !ctl_freq_load_q && (ddc_seq_freq == ctl_freq_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_pending_q <= 1'b0;
    end else if (state_q == SUP_IDLE) begin
      load_pending_q <= 1'b0;
    end else if (sweep_seq_load) begin
      load_pending_q <= 1'b1;
    end else if (load_done) begin
      load_pending_q <= 1'b0;
    end
  end

  // the first load after a flush repeats until the front NCO reports it
  assign initial_load = (state_q != SUP_IDLE)
      && ((state_prev_q == SUP_IDLE) || (initial_load_q && ddc_seq_freq != ctl_freq_q));

  always_comb begin
    sup_ain_ctl = '0;
    sup_ain_ctl.flush = ctl_ain_flush_q;
    sup_ain_ctl.hold = ctl_hold_q;

    sup_ddc_ctl = '0;
    sup_ddc_ctl.flush = ctl_flush_q;
    sup_ddc_ctl.freq_load = ctl_freq_load_q;
    sup_ddc_ctl.freq = ctl_freq_q;

    sup_pol_ctl = '0;
    sup_pol_ctl.flush = ctl_flush_q;
    sup_pol_ctl.freeze = ctl_hold_q;

    sup_tr_ctl = '0;
    sup_tr_ctl.flush = ctl_flush_q;
    sup_tr_ctl.track = ctl_track_q;
    sup_tr_ctl.holdover = ctl_hold_q;

    sup_eq_ctl = '0;
    sup_eq_ctl.flush = ctl_flush_q;
    sup_eq_ctl.cma_en = ctl_cma_q;
    sup_eq_ctl.dd_en = ctl_dd_q;
    sup_eq_ctl.freeze = ctl_hold_q;
    sup_eq_ctl.ortho = ctl_ortho_q;
    sup_eq_ctl.dd_wait = ctl_dd_wait_q;

    sup_cfe_ctl = '0;
    sup_cfe_ctl.flush = ctl_flush_q;
    sup_cfe_ctl.loop_en = ctl_loop_q;
    sup_cfe_ctl.track = ctl_cfe_track_q;
    sup_cfe_ctl.holdover = ctl_hold_q;
    sup_cfe_ctl.front_step = ctl_front_step_q;

    sup_cpe_ctl = '0;
    sup_cpe_ctl.flush = ctl_flush_q;

    sup_fsy_ctl = '0;
    sup_fsy_ctl.flush = ctl_flush_q;
    sup_fsy_ctl.hold = ctl_hold_q;
    sup_fsy_ctl.keep = ctl_keep_q;
    sup_fsy_ctl.coast_rate = ctl_coast_rate_q;
    sup_fsy_ctl.coast_shift = ctl_coast_shift_q;

    sup_llr_ctl = '0;
    sup_llr_ctl.flush = ctl_llr_flush_q;
  end

  assign seq_idle = state_q == SUP_IDLE;
  assign seq_settle_clear = state_q inside {SUP_IDLE, SUP_AGC, SUP_SWEEP};
  assign seq_sweep_active = state_q == SUP_SWEEP;
  assign seq_check_state = state_q inside {SUP_TIMING, SUP_CMA, SUP_CARRIER, SUP_FRAME};
  assign seq_hand_track = state_q == SUP_TRACK;
  assign seq_hand_done = load_done;
  assign seq_sweep_drop = csr_seq_cfg.retune || !cfg.acq_en;
  // A fade that lasts the step timeout in acquisition clears the detector for a new
  // reference, because an AGC ripple trough held by nsy_ain would never end it.
  assign fade_rearm = acquiring && (state_q != SUP_AGC) && fade_seq_open && (timeout != '0) &&
      (hold_timer_q >= HOLDOVER_W'(timeout));
  assign seq_fade_enable = state_q inside {SUP_SWEEP, SUP_TIMING, SUP_CMA, SUP_CARRIER, SUP_FRAME, SUP_TRACK,
                                           SUP_HOLDOVER} && !fade_rearm;

  assign seq_sts_state = sts_state_q;
  assign seq_sts_locks = sts_locks_q;
  assign seq_sts_fade = fade_seq_open;
  assign seq_sts_fade_count = fade_count_q;
  assign seq_sts_relock_count = relock_count_q;
  assign seq_sts_loss_count = loss_count_q;
  assign seq_sts_timeout_count = timeout_count_q;
  assign seq_sts_ev_lock = ev_lock_q;
  assign seq_sts_ev_loss = ev_loss_q;
  assign seq_sts_ev_fade_on = ev_fade_on_q;
  assign seq_sts_ev_fade_off = ev_fade_off_q;
  assign seq_sts_ev_expire = ev_expire_q;
  assign seq_sts_ev_timeout = ev_timeout_q;
  assign seq_sts_ev_reacq = ev_reacq_q;

endmodule
