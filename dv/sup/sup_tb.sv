module sup_tb;
  import nsy_pkg::*;

  localparam int unsigned FLUSH_CLOCKS = 256;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic [TIME_W-1:0] time_in = '0;
  nsy_cfg_t cfg;
  ain_sts_t ain_sts = '0;
  ddc_sts_t ddc_sts = '0;
  pol_sts_t pol_sts = '0;
  tr_sts_t tr_sts = '0;
  eq_sts_t eq_sts = '0;
  cfe_sts_t cfe_sts = '0;
  cpe_sts_t cpe_sts = '0;
  fsy_sts_t fsy_sts = '0;
  llr_sts_t llr_sts = '0;
  fade_t fade;
  ain_ctl_t ain_ctl;
  ddc_ctl_t ddc_ctl;
  pol_ctl_t pol_ctl;
  tr_ctl_t tr_ctl;
  eq_ctl_t eq_ctl;
  cfe_ctl_t cfe_ctl;
  cpe_ctl_t cpe_ctl;
  fsy_ctl_t fsy_ctl;
  llr_ctl_t llr_ctl;
  sup_sts_t sts;
  logic freq_report_valid;
  logic [NCO_W-1:0] freq_report;
  logic stamp_valid;
  logic [FNUM_W-1:0] stamp_frame;
  logic [TIME_W-1:0] stamp_time;
  logic [STAMP_FRAC_W-1:0] stamp_frac;

  int passed = 0;
  int failed = 0;

  // clock count, ticks and the log the testbench keeps
  longint cyc = 0;
  int tick_period = 2;
  int tick_phase = 0;
  logic [TAG_W-1:0] tag_step = 16'd4;
  logic [23:0] power_level = 24'd1_000_000;
  longint tick_clock[$];
  logic [TIME_W-1:0] time_log[256];
  longint log_clock[256];
  longint change_clock = 0;
  sup_state_e last_state = SUP_IDLE;
  longint lag_clock = 0;
  longint load_clock = 0;
  bit ddc_gaps = 1'b0;
  // front NCO loads taken by the testbench NCO, and loads in consecutive clocks
  int loads_taken = 0;
  longint taken_clock = 0;
  int double_loads = 0;
  bit load_prev = 1'b0;
  int load_run = 0;

  // gear changes seen on the controls
  longint track_rise_clock = -1;
  longint dd_rise_clock = -1;
  longint dd_start_clock = -1;
  int reload_events_missed = 0;
  logic eq_reload_prev = 1'b0;
  longint cfe_rise_clock = -1;
  longint track_fall_clock = -1;
  logic track_prev = 1'b0;
  logic dd_wait_prev = 1'b1;
  logic dd_prev = 1'b0;
  logic cfe_prev = 1'b0;

  // carrier gear, ticks seen with the carrier loop enabled and no fade; the slack covers
  // the pipeline and the lock guard after a fade, which the testbench does not count
  localparam int CFE_SETTLE_TICKS = 8191;
  localparam int CFE_SETTLE_SLACK = 300;
  int loop_ticks = 0;
  localparam int DD_SETTLE_TICKS = 8191;
  // equalizer settle blocks, and a dispersion that falls by eight every tick when set
  localparam int EQ_BLOCK_TICKS = 1024;
  // clean carrier ticks before SUP_TRACK
  localparam int CARRIER_RUN_TICKS = 1024;
  bit disp_fall = 1'b0;
  logic [15:0] disp_fall_step = 16'd8;
  int frame_ticks = 0;
  int guard_ticks = 0;
  bit fade_prev = 0;

  // statistics model: counts since the last snapshot and the expected snapshot
  localparam int STAT_N = 10;
  longint unsigned stat_acc[STAT_N];
  longint unsigned stat_expect[STAT_N];
  logic [31:0] llr_prev_frames = '0;
  logic [31:0] llr_prev_symbols = '0;
  logic [31:0] llr_prev_drops = '0;
  logic frame_prev = 1'b0;
  logic [15:0] cpe_prev_slips = '0;
  int snapshots_taken = 0;
  bit keep_ok;

  always #1 clk = ~clk;

  nsy_sup dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .time_in          (time_in),
      .csr_sup_cfg      (cfg),
      .ain_sup_sts      (ain_sts),
      .ddc_sup_sts      (ddc_sts),
      .pol_sup_sts      (pol_sts),
      .tr_sup_sts       (tr_sts),
      .eq_sup_sts       (eq_sts),
      .cfe_sup_sts      (cfe_sts),
      .cpe_sup_sts      (cpe_sts),
      .fsy_sup_sts      (fsy_sts),
      .llr_sup_sts      (llr_sts),
      .sup_dp_fade      (fade),
      .sup_ain_ctl      (ain_ctl),
      .sup_ddc_ctl      (ddc_ctl),
      .sup_pol_ctl      (pol_ctl),
      .sup_tr_ctl       (tr_ctl),
      .sup_eq_ctl       (eq_ctl),
      .sup_cfe_ctl      (cfe_ctl),
      .sup_cpe_ctl      (cpe_ctl),
      .sup_fsy_ctl      (fsy_ctl),
      .sup_llr_ctl      (llr_ctl),
      .sup_csr_sts      (sts),
      .freq_report_valid(freq_report_valid),
      .freq_report      (freq_report),
      .stamp_valid      (stamp_valid),
      .stamp_frame      (stamp_frame),
      .stamp_time       (stamp_time),
      .stamp_frac       (stamp_frac)
  );

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL at clock %0d: %s", cyc, what);
    end
  endfunction

  // clock numbering: clock n ends at the n-th rising edge after reset
  always @(posedge clk) begin
    if (rst_n) begin
      cyc <= cyc + 1;
      if (sts.state != last_state) begin
        change_clock = cyc;
        last_state   = sts.state;
      end
      if (ddc_ctl.freq_load) begin
        load_clock = cyc;
        load_run++;
        if (!ddc_gaps || $urandom_range(3) == 0) begin
          ddc_sts.freq <= ddc_ctl.freq;
          loads_taken++;
          taken_clock = cyc;
        end
        if (load_prev) double_loads++;
      end
      load_prev = ddc_ctl.freq_load;
      if (tr_ctl.track && !track_prev) track_rise_clock = cyc;
      if (!tr_ctl.track && track_prev) track_fall_clock = cyc;
      if (!eq_ctl.dd_wait && dd_wait_prev) dd_start_clock = cyc;
      if (eq_ctl.dd_en && !dd_prev) dd_rise_clock = cyc;
      dd_prev = eq_ctl.dd_en;
      // the reload event follows the equalizer status by one clock
      if (sts.ev_reload != eq_reload_prev) reload_events_missed++;
      if (cfe_ctl.track && !cfe_prev) cfe_rise_clock = cyc;
      track_prev = tr_ctl.track;
      dd_wait_prev = eq_ctl.dd_wait;
      cfe_prev = cfe_ctl.track;
      if (sts.state == SUP_IDLE) loop_ticks = 0;
      else if (ddc_sts.beat_valid && cfe_ctl.loop_en && !sts.fade) loop_ticks++;
      if (!(sts.state inside {SUP_FRAME, SUP_TRACK, SUP_HOLDOVER})) frame_ticks = 0;
      else if (ddc_sts.beat_valid && cfe_ctl.loop_en && !sts.fade) frame_ticks++;
      stat_step();
      if (ddc_sts.beat_valid && disp_fall) eq_sts.dispersion = eq_sts.dispersion - disp_fall_step;
      if (ddc_sts.beat_valid) begin
        tick_clock.push_back(cyc);
        time_log[ddc_sts.beat_didx]  = time_in;
        log_clock[ddc_sts.beat_didx] = cyc;
      end
    end
  end

  // DDC-output beats and system time
  always @(posedge clk) eq_reload_prev <= eq_sts.reload;

  always @(negedge clk) begin
    time_in <= time_in + 64'd3 + 64'($urandom_range(2));
    if (rst_n) begin
      if (ddc_sts.beat_valid) begin
        ddc_sts.beat_didx <= ddc_sts.beat_didx + 1'b1;
        ddc_sts.beat_tag  <= ddc_sts.beat_tag + tag_step;
      end
      tick_phase <= (tick_phase + 1) % tick_period;
      ddc_sts.beat_valid <= (tick_phase == 0);
      ddc_sts.beat_power <= power_level;
    end
  end

  function automatic longint unsigned saturate(input longint unsigned value);
    return (value > 64'hFFFF_FFFF) ? 64'hFFFF_FFFF : value;
  endfunction

  // events of this clock go to the next interval when a snapshot is taken in it
  function automatic void stat_step();
    longint unsigned events[STAT_N];
    events[0]        = 64'(fsy_sts.frame_start && !frame_prev);
    events[1]        = 64'(32'(llr_sts.erased_frame_count - llr_prev_frames));
    events[2]        = 64'(32'(llr_sts.erased_symbol_count - llr_prev_symbols));
    events[3]        = 64'(32'(llr_sts.drop_count - llr_prev_drops));
    events[4]        = 64'(16'(cpe_sts.slip_count - cpe_prev_slips));
    events[5]        = 64'(sts.ev_fade_on);
    events[6]        = 64'(sts.ev_loss || sts.ev_timeout);
    events[7]        = 64'(sts.ev_timeout);
    events[8]        = 64'(tr_sts.slip);
    events[9]        = 64'(eq_sts.reload);
    llr_prev_frames  = llr_sts.erased_frame_count;
    llr_prev_symbols = llr_sts.erased_symbol_count;
    llr_prev_drops   = llr_sts.drop_count;
    frame_prev       = fsy_sts.frame_start;
    cpe_prev_slips   = cpe_ctl.flush ? 16'd0 : cpe_sts.slip_count;
    for (int i = 0; i < STAT_N; i++) begin
      if (cfg.stats_snapshot) begin
        stat_expect[i] = stat_acc[i];
        stat_acc[i] = events[i];
      end else begin
        stat_acc[i] = saturate(stat_acc[i] + events[i]);
      end
    end
    if (cfg.stats_snapshot) snapshots_taken++;
  endfunction

  task automatic check_stats(input string what);
    logic [31:0] seen[STAT_N];
    seen = '{
        sts.stat_frames,
        sts.stat_erased_frames,
        sts.stat_erased_symbols,
        sts.stat_cw_drops,
        sts.stat_cycle_slips,
        sts.stat_fades,
        sts.stat_reacqs,
        sts.stat_timeouts,
        sts.stat_gate_drops,
        sts.stat_reloads
    };
    for (int i = 0; i < STAT_N; i++) begin
      check(64'(seen[i]) == stat_expect[i], $sformatf(
            "%s: statistic %0d is %0d, expected %0d", what, i, seen[i], stat_expect[i]));
    end
  endtask

  task automatic snapshot();
    @(negedge clk);
    cfg.stats_snapshot = 1'b1;
    @(negedge clk);
    cfg.stats_snapshot = 1'b0;
  endtask

  // SUP_FRAME to SUP_TRACK waits for up to four blocks of the equalizer settle detector
  task automatic wait_track(input string what);
    wait_state(SUP_TRACK, (4 * EQ_BLOCK_TICKS + 100) * tick_period, what);
  endtask

  task automatic clocks(input int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic wait_state(input sup_state_e state, input int limit, input string what);
    int n;
    n = 0;
    while (sts.state != state && n < limit) begin
      @(negedge clk);
      n++;
    end
    check(sts.state == state, $sformatf("%s: reached %s", what, state.name()));
  endtask

  task automatic wait_flag_vv(input bit value, input int limit, input string what);
    int n;
    n = 0;
    while (sts.locks[4] != value && n < limit) begin
      @(negedge clk);
      n++;
    end
    check(sts.locks[4] == value, what);
  endtask

  // first clock in which the reported state differs from now
  task automatic next_change(output longint when);
    longint now;
    now = cyc;
    while (change_clock <= now) @(negedge clk);
    when = change_clock;
  endtask

  // tag of the first tick from the coming edge on, and an age in tags for b symbol beats
  task automatic next_tick_tag(output logic [TAG_W-1:0] tag);
    do @(posedge clk); while (!ddc_sts.beat_valid);
    tag = ddc_sts.beat_tag;
    @(negedge clk);
  endtask

  function automatic logic [TAG_W-1:0] age_tags(input int unsigned beats);
    longint unsigned ticks;
    int unsigned n;
    ticks = 22 + ((longint'(beats) * longint'(cfg.tr.step_recip) + 65536) >> 17);
    n = (cfg.ddc.dec_log2 > 6) ? 6 : int'(cfg.ddc.dec_log2);
    return TAG_W'(ticks << n);
  endfunction

  task automatic all_unlocked();
    ain_sts.agc_locked = 1'b0;
    tr_sts.ted_power = 16'hFFFF;
    eq_sts.dispersion = 16'hFFFF;
    eq_sts.dispersion_valid = 1'b1;
    cfe_sts.variance = 16'hFFFF;
    cfe_sts.freq_valid = 1'b1;
    cpe_sts.vv_mag = 16'h0000;
    fsy_sts.locked = 1'b0;
  endtask

  task automatic lag(input logic signed [31:0] re, input logic signed [31:0] im);
    @(negedge clk);
    pol_sts.lag_valid = 1'b1;
    lag_clock = cyc;
    pol_sts.lag_re = re;
    pol_sts.lag_im = im;
    @(negedge clk);
    pol_sts.lag_valid = 1'b0;
  endtask

  task automatic retune();
    @(negedge clk);
    cfg.retune = 1'b1;
    @(negedge clk);
    cfg.retune = 1'b0;
  endtask

  // the carrier gear is low before the settle time and high after it from SUP_FRAME on,
  // with the slack either side left open
  function automatic bit cfe_gear_ok();
    if (loop_ticks + CFE_SETTLE_SLACK < CFE_SETTLE_TICKS) return !cfe_ctl.track;
    if (loop_ticks > CFE_SETTLE_TICKS + CFE_SETTLE_SLACK)
      return cfe_ctl.track == (sts.state inside {SUP_FRAME, SUP_TRACK, SUP_HOLDOVER});
    return 1'b1;
  endfunction

  // the equalizer tracks from carrier lock, and the DD start needs the carrier gear, its
  // own settle time from carrier lock and the VV flag, with the slack left open
  function automatic bit dd_wait_ok();
    if (!(sts.state inside {SUP_FRAME, SUP_TRACK, SUP_HOLDOVER})) return eq_ctl.dd_wait;
    if (eq_ctl.cma_en || !eq_ctl.dd_en) return 1'b0;
    if (!cfe_ctl.track || !sts.locks[4] || frame_ticks + CFE_SETTLE_SLACK < DD_SETTLE_TICKS)
      return eq_ctl.dd_wait;
    if (frame_ticks > DD_SETTLE_TICKS + CFE_SETTLE_SLACK) return !eq_ctl.dd_wait;
    return 1'b1;
  endfunction

  task automatic check_controls(input string what, input bit track, input bit cma, input bit dd,
                                input bit loop, input bit hold);
    check(
        !ddc_ctl.flush && llr_ctl.flush == !dd && tr_ctl.track == track && eq_ctl.cma_en == cma && eq_ctl.dd_en == dd && cfe_gear_ok()
          && cfe_ctl.loop_en == loop && tr_ctl.holdover == hold && cfe_ctl.holdover == hold
          && ain_ctl.hold == hold && pol_ctl.freeze == hold && eq_ctl.freeze == hold
          && fsy_ctl.hold == hold,
        {"controls in ", what});
  endtask

  // the DP modes leave SUP_CMA once the settle detector has compared two blocks
  task automatic wait_carrier_step(input string what);
    wait_state(SUP_CARRIER, (cfg.mode inside {MODE_DP_BPSK, MODE_DP_QPSK}) ?
               (3 * EQ_BLOCK_TICKS + 100) * tick_period : 200, what);
  endtask

  // a retune that brings a new mode, applied from its pulse
  task automatic retune_mode(input mode_e mode);
    @(negedge clk);
    cfg.retune = 1'b1;
    cfg.mode   = mode;
    @(negedge clk);
    cfg.retune = 1'b0;
  endtask

  // AGC, sweep and timing steps up to SUP_CMA
  task automatic reach_cma(input string what);
    wait_state(SUP_AGC, 2000, what);
    ain_sts.agc_locked = 1'b1;
    if (cfg.sup.sweep_en) begin
      wait_state(SUP_SWEEP, 200, what);
      repeat (4) lag(32'sd1000, 32'sd0);
    end
    wait_state(SUP_TIMING, 200, what);
    tr_sts.ted_power = 16'd10;
    wait_state(SUP_CMA, 200, what);
  endtask

  // clock in which SUP_TRACK must show after a run of clean carrier ticks from tick clock first
  function automatic longint carrier_run_end(input longint first);
    int taken;
    taken = 0;
    foreach (tick_clock[i]) begin
      if (tick_clock[i] >= first) begin
        taken++;
        if (taken == CARRIER_RUN_TICKS) return tick_clock[i] + 6;
      end
    end
    return -1;
  endfunction

  // drive every step to lock and reach tracking
  task automatic acquire(input string what);
    wait_state(SUP_AGC, 2000, what);
    ain_sts.agc_locked = 1'b1;
    if (cfg.sup.sweep_en) begin
      wait_state(SUP_SWEEP, 200, what);
      repeat (4) lag(32'sd1000, 32'sd0);
    end
    wait_state(SUP_TIMING, 200, what);
    tr_sts.ted_power = 16'd10;
    wait_state(SUP_CMA, 200, what);
    eq_sts.dispersion = 16'd10;
    wait_carrier_step(what);
    cfe_sts.variance = 16'd10;
    cpe_sts.vv_mag   = 16'hF000;
    wait_state(SUP_FRAME, 200, what);
    fsy_sts.locked = 1'b1;
    wait_track(what);
  endtask


  // lag estimates at an angle, 1e6 in magnitude, five clocks apart
  task automatic lag_block(input int count, input real angle);
    repeat (count) begin
      lag(32'($rtoi($floor(1.0e6 * $cos(angle) + 0.5))), 32'($rtoi($floor(1.0e6 * $sin(angle) + 0.5))));
      clocks(3);
    end
  endtask

  // lag angle of the carrier loop range, Rs/8 for QPSK and Rs/4 for BPSK, at the programmed S
  function automatic real range_angle(input bit qpsk);
    real samples;
    samples = real'(cfg.tr.step_recip) / 65536.0;
    return 2.0 * 3.14159265358979 / ((qpsk ? 8.0 : 4.0) * samples);
  endfunction

  // carrier loop locked with its frequency and VV flags, reporting the residual of a lag angle
  // plus an alias offset in cycles per symbol x 2^32
  task automatic carrier_locked(input real angle, input longint alias_offset, input string what);
    real samples;
    longint residual;
    samples = real'(cfg.tr.step_recip) / 65536.0;
    residual = longint'($rtoi($floor(angle / (2.0 * 3.14159265358979) * samples * 4294967296.0 + 0.5)));
    cfe_sts.freq = 32'(residual + alias_offset);
    cfe_sts.variance = 16'd10;
    cpe_sts.vv_mag = 16'hF000;
    for (int n = 0; n < 4000 && !(sts.locks[3] && sts.locks[4]); n++) @(negedge clk);
    check(sts.locks[3] && sts.locks[4], {what, ": frequency and VV flags set"});
  endtask

  // the sweep check restarts exactly 15 clocks after the last estimate of a failing block,
  // when the reported state shows the flush, and counts a timeout
  task automatic check_block_restart(input int leading, input real angle, input string what);
    logic [31:0] timeouts;
    logic [31:0] losses;
    timeouts = sts.timeout_count;
    losses = sts.loss_count;
    lag_block(leading, angle);
    lag(32'($rtoi($floor(1.0e6 * $cos(angle) + 0.5))), 32'($rtoi($floor(1.0e6 * $sin(angle) + 0.5))));
    while (change_clock <= lag_clock && cyc < lag_clock + 40) @(negedge clk);
    check(sts.state == SUP_IDLE && change_clock - lag_clock == 15, $sformatf(
          "%s: restart %0d clocks after the last estimate, expected 15", what, change_clock - lag_clock));
    check(sts.timeout_count == timeouts + 1 && sts.loss_count == losses, {what, ": counted as a timeout"});
  endtask

  task automatic check_block_pass(input int count, input real angle, input string what);
    logic [31:0] timeouts;
    sup_state_e state;
    timeouts = sts.timeout_count;
    state = sts.state;
    lag_block(count, angle);
    clocks(30);
    check(sts.state == state && sts.timeout_count == timeouts, {what, ": no restart"});
  endtask

  // reference of the frequency report
  function automatic logic [31:0] expect_report(input logic [31:0] f, input logic [31:0] s,
                                                input int n);
    logic signed [127:0] product;
    product = 128'($signed(f)) * $signed({96'd0, s});
    product = product + (128'sd1 <<< (31 + n));
    product = product >>> (32 + n);
    return product[31:0];
  endfunction

  initial begin
    longint start;
    longint when;
    longint expect_clock;
    int flush_count;
    int ticks_seen;
    logic [31:0] offset;
    logic [31:0] f_in;
    logic [31:0] s_in;
    int n_in;
    logic [TAG_W-1:0] first_tag;
    int unsigned didx;
    int unsigned lane;
    bit detected;
    logic [21:0] pos;
    logic [31:0] relock_before;
    logic [31:0] sweep_fades;
    int limit;
    logic [31:0] hand_expect;
    int taken_before;
    int hand_loads;
    longint hand_taken;
    logic [TAG_W-1:0] edge_a;
    logic [TAG_W-1:0] edge_b;
    logic [TAG_W-1:0] edge_c;
    logic sweep_saved;
    mode_e mode_saved;

    rst_n = 1'b0;
    void'($urandom(32'h5eed_50b1));
    cfg = '0;
    cfg.nco_freq = 32'h1234_5678;
    cfg.tr.step_recip = 19'd131072;
    cfg.sup.acq_en = 1'b1;
    cfg.sup.sweep_en = 1'b1;
    cfg.sup.loss_mask = 6'b100000;
    cfg.sup.lock_dwell = 8'd4;
    cfg.sup.unlock_dwell = 8'd3;
    cfg.sup.timing_thresh = 16'd100;
    cfg.sup.cma_thresh = 16'd100;
    cfg.sup.freq_thresh = 16'd100;
    cfg.sup.vv_thresh = 16'h8000;
    cfg.sup.sweep_step = 32'd1000;
    cfg.sup.sweep_span = 32'd2500;
    cfg.sup.sweep_tol = 16'h1000;
    cfg.sup.sweep_settle = 4'd1;
    cfg.sup.fade_thresh = 16'h3333;
    cfg.sup.fade_hyst = 16'h2000;
    cfg.sup.fade_win = 4'd6;
    cfg.sup.fade_ref_shift = 5'd6;
    all_unlocked();

    // reset and the first flush
    clocks(5);
    check(ddc_ctl.flush && !stamp_valid && !freq_report_valid, "outputs in reset");
    rst_n = 1'b1;
    flush_count = 0;
    @(posedge clk);
    while (ddc_ctl.flush) begin
      flush_count++;
      @(posedge clk);
    end
    check(flush_count == FLUSH_CLOCKS + 1, $sformatf(
          "flush after reset lasted %0d clocks", flush_count));
    check(ddc_ctl.freq_load && ddc_ctl.freq == cfg.nco_freq, "front NCO load after the flush");
    check(sts.state == SUP_AGC, "AGC after the flush");
    load_run = 0;
    clocks(6);
    check(load_run == 2, $sformatf("initial load lasted %0d clocks, expected 2", load_run));
    check(ddc_sts.freq == cfg.nco_freq, "front NCO reports the load");
    check_controls("AGC", 0, 0, 0, 0, 0);

    // lock dwell: the flag sets on the fourth tick that sees the lock
    @(negedge clk);
    ain_sts.agc_locked = 1'b1;
    start = cyc;
    next_change(when);
    ticks_seen   = 0;
    expect_clock = -1;
    foreach (tick_clock[i]) begin
      if (tick_clock[i] >= start) begin
        ticks_seen++;
        if (ticks_seen == 4) expect_clock = tick_clock[i] + 5;
      end
    end
    check(when == expect_clock, $sformatf(
          "AGC lock seen in clock %0d, expected %0d", when, expect_clock));
    check(sts.state == SUP_SWEEP, "sweep after AGC lock");
    check(sts.locks[0], "AGC lock flag");

    // sweep steps, clamp and exit
    lag(32'sd1000, 32'sd5000);
    clocks(10);
    check(sts.sweep_offset == 0, "settle estimate discarded");
    lag(32'sd1000, 32'sd5000);
    clocks(10);
    check(load_clock - lag_clock == 8, $sformatf(
          "sweep load %0d clocks after the estimate", load_clock - lag_clock));
    check(ddc_ctl.freq == cfg.nco_freq + 32'd1000 && cfe_ctl.front_step == 32'd1000,
          "first sweep step");
    clocks(2);
    lag(32'sd1000, 32'sd5000);
    clocks(12);
    check(sts.sweep_offset == 32'd1000, "estimate after a step is a settle");
    lag(32'sd1000, 32'sd5000);
    clocks(12);
    check(sts.sweep_offset == 32'd2000 && cfe_ctl.front_step == 32'd1000, "second sweep step");
    lag(32'sd1000, 32'sd5000);
    clocks(12);
    lag(32'sd1000, 32'sd5000);
    clocks(12);
    check(sts.sweep_offset == 32'd2500 && cfe_ctl.front_step == 32'd500, "clamp at the span");
    lag(-32'sd1000, -32'sd10);
    clocks(12);
    lag(32'sd1000, -32'sd300);
    clocks(12);
    check(sts.sweep_offset == 32'd1500 && cfe_ctl.front_step == -32'sd1000,
          "step down on a negative lag");
    check(ddc_ctl.freq == cfg.nco_freq + 32'd1500, "NCO follows the sweep");
    check(sts.state == SUP_SWEEP, "still sweeping");

    // a settle count of 0 still discards one estimate after a step
    cfg.sup.sweep_settle = 4'd0;
    lag(32'sd1000, 32'sd0);
    clocks(12);
    check(sts.sweep_offset == 32'd1500 && sts.state == SUP_SWEEP,
          "settle estimate at a count of 0");
    lag(32'sd1000, 32'sd5000);
    clocks(12);
    check(sts.sweep_offset == 32'd2500 && cfe_ctl.front_step == 32'd1000,
          "step at a settle count of 0");
    lag(32'sd100000, -32'sd6000);
    clocks(12);
    check(sts.state == SUP_SWEEP, "in-range estimate right after a step discarded at a count of 0");

    // a fade in the sweep takes no estimate, and one is discarded after it at a count of 0
    power_level = 24'd1000;
    limit = 0;
    while (!sts.fade && limit < 400) begin
      @(negedge clk);
      limit++;
    end
    clocks(2);
    check(sts.fade && fade.active && sts.state == SUP_SWEEP && sts.fade_count == 1, $sformatf(
          "fade detected in the sweep (fade %0d, state %0d, count %0d, after %0d clocks)", sts.fade, sts.state,
          sts.fade_count, limit));
    lag(32'sd1000, 32'sd5000);
    clocks(12);
    check(sts.sweep_offset == 32'd2500 && cfe_ctl.front_step == 32'd1000 && !ddc_ctl.freq_load,
          "no step in a fade");
    lag(32'sd100000, -32'sd6000);
    clocks(12);
    check(sts.state == SUP_SWEEP, "no sweep exit in a fade");
    power_level = 24'd1_000_000;
    limit = 0;
    while (sts.fade && limit < 400) begin
      @(negedge clk);
      limit++;
    end
    check(!sts.fade && fade.ended, "fade in the sweep ended");
    lag(32'sd100000, -32'sd6000);
    clocks(12);
    check(sts.state == SUP_SWEEP, "in-range estimate after a fade discarded at a count of 0");
    sweep_fades = sts.fade_count;
    // the lock guard after the fade, so that the later steps lock as before
    clocks(2 * 256 + 20);
    cfg.sup.sweep_settle = 4'd1;
    lag(32'sd100000, -32'sd6000);
    clocks(12);
    check(sts.state == SUP_TIMING, "in-range estimate ends the sweep");
    check(sts.sweep_offset == 32'd2500, "offset kept after the sweep");
    check_controls("TIMING", 0, 1, 0, 0, 0);

    // remaining steps in order
    tr_sts.ted_power = 16'd10;
    wait_state(SUP_CMA, 100, "timing lock");
    check_controls("CMA", 1, 1, 0, 1, 0);
    @(negedge clk);
    check(track_rise_clock == change_clock, $sformatf(
          "timing gear in clock %0d, state in clock %0d", track_rise_clock, change_clock));
    eq_sts.dispersion = 16'd10;
    wait_state(SUP_CARRIER, 100, "CMA lock");
    check_controls("CARRIER", 1, 1, 0, 1, 0);
    cfe_sts.variance = 16'd10;
    clocks(60);
    check(sts.state == SUP_CARRIER, "carrier waits for the VV lock");
    cpe_sts.vv_mag = 16'hF000;
    wait_state(SUP_FRAME, 100, "carrier lock");
    check_controls("FRAME", 1, 0, 1, 1, 0);
    @(negedge clk);
    check(dd_rise_clock == change_clock, $sformatf(
          "equalizer handover in clock %0d, state in clock %0d", dd_rise_clock, change_clock));

    fsy_sts.locked = 1'b1;
    while (!sts.ev_lock && sts.state != SUP_TRACK) @(negedge clk);
    check(sts.ev_lock || sts.state == SUP_TRACK, "lock event");
    wait_state(SUP_TRACK, 20, "frame lock");
    check_controls("TRACK", 1, 0, 1, 1, 0);
    check(sts.relock_count == 0 && sts.loss_count == 0, "counters after first lock");
    check(sts.locks == 6'b111111, "all lock flags");
    check(!cfe_ctl.track, "carrier loop still in its acquisition gear");
    while (loop_ticks < CFE_SETTLE_TICKS + CFE_SETTLE_SLACK) @(negedge clk);
    check(cfe_ctl.track && cfe_ctl.loop_en, $sformatf(
          "carrier tracking gear after %0d ticks with the loop enabled", loop_ticks));
    check_controls("TRACK", 1, 0, 1, 1, 0);

    // loss of frame lock restarts after the unlock dwell
    @(negedge clk);
    fsy_sts.locked = 1'b0;
    eq_sts.dispersion_valid = 1'b0;
    start = cyc;
    next_change(when);
    ticks_seen = 0;
    foreach (tick_clock[i]) begin
      if (tick_clock[i] >= start) begin
        ticks_seen++;
        if (ticks_seen == 3) expect_clock = tick_clock[i] + 5;
      end
    end
    check(when == expect_clock, $sformatf("loss seen in clock %0d, expected %0d", when, expect_clock
          ));
    check(sts.state == SUP_IDLE && sts.loss_count == 1, "restart on loss of lock");
    check(!tr_ctl.track && !eq_ctl.dd_en && !cfe_ctl.track && ddc_ctl.flush,
          "gears back to acquisition with the flush");
    flush_count = 0;
    while (!ddc_ctl.flush) @(posedge clk);
    while (ddc_ctl.flush) begin
      flush_count++;
      @(posedge clk);
    end
    check(flush_count == FLUSH_CLOCKS, $sformatf("flush after loss lasted %0d clocks", flush_count
          ));
    check(track_fall_clock == when, $sformatf(
          "timing gear back in clock %0d, restart in clock %0d", track_fall_clock, when));
    check(sts.sweep_offset == 0, "sweep offset cleared by the flush");
    // the CMA condition waits for its qualifier after a flush
    wait_state(SUP_SWEEP, 2000, "reacquisition after loss");
    repeat (4) lag(32'sd1000, 32'sd0);
    wait_state(SUP_CMA, 200, "timing lock kept");
    clocks(100);
    check(sts.state == SUP_CMA, "CMA flag waits for dispersion_valid");
    eq_sts.dispersion_valid = 1'b1;
    @(negedge clk);
    eq_sts.dispersion_valid = 1'b0;
    wait_state(SUP_CARRIER, 200, "held dispersion");
    eq_sts.dispersion_valid = 1'b1;
    wait_state(SUP_FRAME, 200, "carrier lock kept");
    fsy_sts.locked = 1'b1;
    wait_track("frame lock after loss");
    check(sts.relock_count == 1, "relock counted");

    // retune flushes two clocks after the pulse and reacquires
    @(negedge clk);
    cfg.retune = 1'b1;
    cfg.mode = MODE_DP_QPSK;
    start = cyc;
    @(negedge clk);
    cfg.retune = 1'b0;
    while (!ddc_ctl.flush) @(negedge clk);
    check(cyc - start == 2, $sformatf("retune flush after %0d clocks", cyc - start));
    // a retune does not keep the frame count, so every unit is flushed
    check(!fsy_ctl.keep && ain_ctl.flush && llr_ctl.flush, "retune flush without the frame count kept");
    all_unlocked();
    cfg.nco_freq = 32'h0ABC_DEF0;
    ddc_gaps = 1'b1;
    while (ddc_ctl.flush) @(negedge clk);
    load_run = 0;
    while (ddc_ctl.freq_load) @(negedge clk);
    check(ddc_sts.freq == cfg.nco_freq && load_run >= 1, $sformatf(
          "initial load held for %0d clocks until the NCO took it", load_run));
    ddc_gaps = 1'b0;
    acquire("reacquisition after retune");
    check(sts.relock_count == 1 && sts.loss_count == 1, "retune counts no relock");

    // the equalizer tracks by CMA from carrier lock and starts DD-LMS after the carrier gear
    // and its own settle time, whatever EQ.DD_LMS, which nsy_eq applies itself
    retune();
    all_unlocked();
    acquire("acquisition up to the DD start");
    check(eq_ctl.dd_en && !eq_ctl.cma_en && eq_ctl.dd_wait && !cfe_ctl.track,
          "CMA tracking from carrier lock until the DD start");
    @(negedge clk);
    cfg.eq.dd_lms = 1'b0;
    clocks(3);
    check(eq_ctl.dd_en && !eq_ctl.cma_en, "the gear does not follow EQ.DD_LMS");
    cfg.eq.dd_lms = 1'b1;
    dd_start_clock = -1;
    while (eq_ctl.dd_wait && frame_ticks < DD_SETTLE_TICKS + CFE_SETTLE_SLACK
           && loop_ticks < CFE_SETTLE_TICKS + CFE_SETTLE_SLACK) begin
      @(negedge clk);
      check(dd_wait_ok(), $sformatf("DD wait at %0d ticks from carrier lock, %0d with the loop",
                                    frame_ticks, loop_ticks));
    end
    while (eq_ctl.dd_wait && !sts.fade && sts.state != SUP_IDLE
           && (frame_ticks < DD_SETTLE_TICKS + CFE_SETTLE_SLACK
           || loop_ticks < CFE_SETTLE_TICKS + CFE_SETTLE_SLACK)) @(negedge clk);
    @(negedge clk);
    check(cfe_ctl.track && eq_ctl.dd_en && !eq_ctl.cma_en && !eq_ctl.dd_wait,
          "DD-LMS after both settle times");
    check(dd_start_clock >= cfe_rise_clock && cfe_rise_clock > 0, $sformatf(
          "DD-LMS in clock %0d, carrier gear in clock %0d", dd_start_clock, cfe_rise_clock));

    // a VV flag that clears in SUP_TRACK stops DD-LMS with the reset loss mask, and the
    // unlock window takes the first failing and first passing ticks less the VV age
    check(!llr_ctl.unlock.active, "no unlock window in SUP_TRACK");
    cpe_sts.vv_mag = 16'd0;
    next_tick_tag(edge_a);
    wait_flag_vv(1'b0, 4000, "VV flag cleared in SUP_TRACK");
    @(negedge clk);
    check(sts.state == SUP_TRACK && eq_ctl.dd_en && eq_ctl.dd_wait,
          "CMA tracking while the VV flag is clear, no restart");
    check(llr_ctl.unlock.active && !llr_ctl.unlock.ended &&
          llr_ctl.unlock.onset == edge_a - age_tags(49), $sformatf(
          "unlock window onset 0x%04x, expected 0x%04x", llr_ctl.unlock.onset, edge_a - age_tags(49)));
    cpe_sts.vv_mag = 16'hF000;
    next_tick_tag(edge_b);
    wait_flag_vv(1'b1, 4000, "VV flag set again");
    @(negedge clk);
    check(sts.state == SUP_TRACK && eq_ctl.dd_en && !eq_ctl.dd_wait, "DD-LMS again with the VV flag");
    check(llr_ctl.unlock.active && llr_ctl.unlock.ended && llr_ctl.unlock.onset == edge_a - age_tags(49) &&
          llr_ctl.unlock.finish == edge_b - age_tags(49), $sformatf(
          "unlock window finish 0x%04x, expected 0x%04x", llr_ctl.unlock.finish, edge_b - age_tags(49)));
    clocks(300);
    check(!llr_ctl.unlock.active, "ended unlock window closed after the hold");

    // a timing window that ends, then a VV window within the hold whose edge, older by the
    // larger age, comes before the held onset and moves it back
    tr_sts.ted_power = 16'hFFFF;
    next_tick_tag(edge_a);
    while (sts.locks[1]) @(negedge clk);
    tr_sts.ted_power = 16'd0;
    next_tick_tag(edge_b);
    while (!sts.locks[1]) @(negedge clk);
    @(negedge clk);
    check(llr_ctl.unlock.active && llr_ctl.unlock.ended && llr_ctl.unlock.onset == edge_a - age_tags(0) &&
          llr_ctl.unlock.finish == edge_b - age_tags(0), $sformatf(
          "timing window 0x%04x to 0x%04x, expected 0x%04x to 0x%04x", llr_ctl.unlock.onset,
          llr_ctl.unlock.finish, edge_a - age_tags(0), edge_b - age_tags(0)));
    cpe_sts.vv_mag = 16'd0;
    next_tick_tag(edge_c);
    wait_flag_vv(1'b0, 4000, "VV flag cleared within the hold");
    @(negedge clk);
    check(llr_ctl.unlock.active && !llr_ctl.unlock.ended && llr_ctl.unlock.onset == edge_c - age_tags(49) &&
          llr_ctl.unlock.finish == edge_c - age_tags(49), $sformatf(
          "reopened window onset 0x%04x, expected the earlier VV edge 0x%04x", llr_ctl.unlock.onset,
          edge_c - age_tags(49)));
    cpe_sts.vv_mag = 16'hF000;
    wait_flag_vv(1'b1, 4000, "VV flag set after the reopened window");
    @(negedge clk);

    // the carrier settle time already spent at carrier lock
    retune();
    all_unlocked();
    wait_state(SUP_AGC, 2000, "AGC with a long carrier step");
    clocks(10);
    check(llr_ctl.unlock.active && !llr_ctl.unlock.ended &&
          16'(ddc_sts.beat_tag - llr_ctl.unlock.onset) >= 16'd16384 &&
          16'(ddc_sts.beat_tag - llr_ctl.unlock.onset) <= 16'd16384 + 16'(tag_step * 3), $sformatf(
          "unlock onset %0d tags behind the newest tick after a flush, expected 16,384 and up to 3 ticks",
          16'(ddc_sts.beat_tag - llr_ctl.unlock.onset)));
    ain_sts.agc_locked = 1'b1;
    if (cfg.sup.sweep_en) begin
      wait_state(SUP_SWEEP, 200, "sweep with a long carrier step");
      repeat (4) lag(32'sd1000, 32'sd0);
    end
    wait_state(SUP_TIMING, 200, "timing with a long carrier step");
    tr_sts.ted_power = 16'd10;
    wait_state(SUP_CMA, 200, "CMA with a long carrier step");
    eq_sts.dispersion = 16'd10;
    wait_carrier_step("carrier with a long carrier step");
    while (loop_ticks < CFE_SETTLE_TICKS + CFE_SETTLE_SLACK) @(negedge clk);
    check(eq_ctl.cma_en && !eq_ctl.dd_en && eq_ctl.dd_wait && !cfe_ctl.track,
          "CMA and no carrier gear in SUP_CARRIER");
    cfe_sts.variance = 16'd10;
    cpe_sts.vv_mag   = 16'hF000;
    wait_state(SUP_FRAME, 200, "carrier lock after the settle time");
    @(negedge clk);
    check(cfe_rise_clock == change_clock && !eq_ctl.cma_en && eq_ctl.dd_en && eq_ctl.dd_wait,
          $sformatf("carrier gear in clock %0d with the state in clock %0d, CMA tracking",
                    cfe_rise_clock, change_clock));
    fsy_sts.locked = 1'b1;
    while (eq_ctl.dd_wait && frame_ticks < DD_SETTLE_TICKS + CFE_SETTLE_SLACK) begin
      @(negedge clk);
      check(dd_wait_ok(), $sformatf("DD wait at %0d ticks from carrier lock", frame_ticks));
    end
    @(negedge clk);
    check(eq_ctl.dd_en && !eq_ctl.cma_en && !eq_ctl.dd_wait
          && frame_ticks + CFE_SETTLE_SLACK >= DD_SETTLE_TICKS,
          $sformatf("DD-LMS at %0d ticks from carrier lock", frame_ticks));

    // equalizer settle: SUP_FRAME holds while the dispersion falls by more than a sixteenth
    // per block and leaves one to three blocks after it stops; a sweep of three blocks with
    // a constant dispersion before it counts no block
    retune_mode(MODE_SP_BPSK);
    all_unlocked();
    relock_before = sts.relock_count;
    wait_state(SUP_AGC, 2000, "AGC before the settle case");
    ain_sts.agc_locked = 1'b1;
    wait_state(SUP_SWEEP, 200, "sweep before the settle case");
    clocks(3 * EQ_BLOCK_TICKS * tick_period + 100);
    repeat (4) lag(32'sd1000, 32'sd0);
    wait_state(SUP_TIMING, 200, "timing before the settle case");
    tr_sts.ted_power = 16'd10;
    wait_state(SUP_CMA, 200, "CMA before the settle case");
    eq_sts.dispersion = 16'd65000;
    cfg.sup.cma_thresh = 16'hFFFF;
    disp_fall = 1'b1;
    wait_state(SUP_CARRIER, 200, "CMA lock on a falling dispersion");
    cfe_sts.variance = 16'd10;
    cpe_sts.vv_mag   = 16'hF000;
    wait_state(SUP_FRAME, 200, "carrier lock on a falling dispersion");
    fsy_sts.locked = 1'b1;
    start = cyc;
    while (cyc - start < 3 * EQ_BLOCK_TICKS * tick_period && sts.state == SUP_FRAME) @(negedge clk);
    check(sts.state == SUP_FRAME && sts.locks[5], $sformatf(
          "SUP_FRAME held with the frame flag for three blocks of a falling dispersion (%s)",
          sts.state.name()));
    @(negedge clk);
    disp_fall = 1'b0;
    start = cyc;
    ticks_seen = 0;
    while (sts.state == SUP_FRAME && ticks_seen < 3 * EQ_BLOCK_TICKS + 64) begin
      @(negedge clk);
      if (ddc_sts.beat_valid) ticks_seen++;
    end
    check(sts.state == SUP_TRACK && ticks_seen >= EQ_BLOCK_TICKS, $sformatf(
          "SUP_TRACK %0d ticks after the dispersion stopped falling, one to three blocks wanted",
          ticks_seen));
    check(sts.locks == 6'b111111 && sts.relock_count == relock_before, "settle wait counts no relock");

    // DP settle in SUP_CMA: a DP mode keeps the acquisition step while the dispersion falls,
    // an SP mode leaves SUP_CMA with the CMA flag
    retune_mode(MODE_DP_QPSK);
    all_unlocked();
    reach_cma("CMA before the DP settle case");
    eq_sts.dispersion = 16'd65000;
    disp_fall = 1'b1;
    start = cyc;
    while (cyc - start < 3 * EQ_BLOCK_TICKS * tick_period && sts.state == SUP_CMA) @(negedge clk);
    check(sts.state == SUP_CMA && sts.locks[2] && eq_ctl.cma_en, $sformatf(
          "DP-QPSK held in SUP_CMA with the CMA flag for three blocks of a falling dispersion (%s)",
          sts.state.name()));
    @(negedge clk);
    disp_fall = 1'b0;
    ticks_seen = 0;
    while (sts.state == SUP_CMA && ticks_seen < 3 * EQ_BLOCK_TICKS + 64) begin
      @(negedge clk);
      if (ddc_sts.beat_valid) ticks_seen++;
    end
    check(sts.state == SUP_CARRIER && ticks_seen >= EQ_BLOCK_TICKS, $sformatf(
          "DP-QPSK SUP_CARRIER %0d ticks after the dispersion stopped falling, one to three blocks wanted",
          ticks_seen));
    retune_mode(MODE_SP_BPSK);
    all_unlocked();
    reach_cma("CMA before the SP case of the DP settle");
    eq_sts.dispersion = 16'd65000;
    disp_fall = 1'b1;
    while (!sts.locks[2]) @(negedge clk);
    ticks_seen = 0;
    while (sts.state == SUP_CMA && ticks_seen < 100) begin
      @(negedge clk);
      if (ddc_sts.beat_valid) ticks_seen++;
    end
    check(sts.state == SUP_CARRIER && ticks_seen <= 8, $sformatf(
          "SP-BPSK SUP_CARRIER %0d ticks after the CMA flag on a falling dispersion", ticks_seen));
    disp_fall = 1'b0;
    cfg.sup.cma_thresh = 16'h0800;

    // a DP plateau above cma_thresh passes the block test, but SUP_CMA waits for a comparison
    // made with the CMA flag set, which the fall after the plateau fails
    retune_mode(MODE_DP_QPSK);
    all_unlocked();
    reach_cma("CMA before the plateau above the CMA threshold");
    eq_sts.dispersion = 16'h0900;
    clocks(3 * EQ_BLOCK_TICKS * tick_period);
    check(sts.state == SUP_CMA && !sts.locks[2], "SUP_CMA on a plateau above the CMA threshold");
    @(negedge clk);
    eq_sts.dispersion = 16'h07F8;
    disp_fall_step = 16'd1;
    disp_fall = 1'b1;
    ticks_seen = 0;
    while (ticks_seen < EQ_BLOCK_TICKS) begin
      @(negedge clk);
      if (ddc_sts.beat_valid) ticks_seen++;
      if (sts.state != SUP_CMA) break;
    end
    check(sts.state == SUP_CMA && sts.locks[2], $sformatf(
          "SUP_CMA held with the CMA flag through a block of the fall after the plateau (%s)",
          sts.state.name()));
    disp_fall = 1'b0;
    disp_fall_step = 16'd8;
    ticks_seen = 0;
    while (sts.state == SUP_CMA && ticks_seen < 3 * EQ_BLOCK_TICKS + 64) begin
      @(negedge clk);
      if (ddc_sts.beat_valid) ticks_seen++;
    end
    check(sts.state == SUP_CARRIER && ticks_seen >= EQ_BLOCK_TICKS, $sformatf(
          "SUP_CARRIER %0d ticks after the fall after the plateau ended, one to three blocks wanted",
          ticks_seen));

    // carrier settle: on a DP-QPSK dispersion plateau below cma_thresh, SUP_TRACK follows a run
    // of 1,024 ticks from the tick that set the carrier flags, and slips of nsy_cpe do not count
    retune_mode(MODE_DP_QPSK);
    all_unlocked();
    relock_before = sts.relock_count;
    reach_cma("CMA before the carrier settle case");
    eq_sts.dispersion = 16'h0550;
    wait_carrier_step("CMA lock on a dispersion plateau");
    cfe_sts.variance = 16'd10;
    cpe_sts.vv_mag   = 16'hF000;
    while (!(sts.locks[3] && sts.locks[4])) @(negedge clk);
    start = cyc;
    wait_state(SUP_FRAME, 200, "carrier lock on a dispersion plateau");
    fsy_sts.locked = 1'b1;
    while (sts.state == SUP_FRAME && cyc - start < (CARRIER_RUN_TICKS + 100) * tick_period) begin
      ticks_seen = 0;
      while (sts.state == SUP_FRAME && ticks_seen < 100) begin
        @(negedge clk);
        if (ddc_sts.beat_valid) ticks_seen++;
      end
      cpe_sts.slip_count = cpe_sts.slip_count + 16'd1;
    end
    @(negedge clk);
    // the status shows the flags one clock after the flags, which the tick of four clocks before set
    expect_clock = carrier_run_end(start - 4);
    check(sts.state == SUP_TRACK && change_clock == expect_clock, $sformatf(
          "SUP_TRACK in clock %0d through slips of nsy_cpe, expected %0d", change_clock, expect_clock));

    // the same with VV dropouts of 100 ticks every 600 ticks
    retune_mode(MODE_DP_QPSK);
    all_unlocked();
    reach_cma("CMA before the VV dropouts");
    eq_sts.dispersion = 16'h0550;
    wait_carrier_step("CMA lock before the VV dropouts");
    cfe_sts.variance = 16'd10;
    cpe_sts.vv_mag   = 16'hF000;
    wait_state(SUP_FRAME, 200, "carrier lock before the VV dropouts");
    fsy_sts.locked = 1'b1;
    for (int n = 0; n < 4; n++) begin
      ticks_seen = 0;
      while (sts.state == SUP_FRAME && ticks_seen < 500) begin
        @(negedge clk);
        if (ddc_sts.beat_valid) ticks_seen++;
      end
      cpe_sts.vv_mag = 16'h0000;
      ticks_seen = 0;
      while (sts.state == SUP_FRAME && ticks_seen < 100) begin
        @(negedge clk);
        if (ddc_sts.beat_valid) ticks_seen++;
      end
      check(sts.state == SUP_FRAME && !sts.locks[4], $sformatf("SUP_FRAME held in VV dropout %0d", n));
      cpe_sts.vv_mag = 16'hF000;
    end
    while (!sts.locks[4]) @(negedge clk);
    start = cyc;
    while (sts.state == SUP_FRAME && cyc - start < (CARRIER_RUN_TICKS + 100) * tick_period) @(negedge clk);
    @(negedge clk);
    // the status shows the flag one clock after the flag, which the tick of four clocks before set
    expect_clock = carrier_run_end(start - 4);
    check(sts.state == SUP_TRACK && change_clock == expect_clock, $sformatf(
          "SUP_TRACK in clock %0d after the last VV relock, expected %0d", change_clock, expect_clock));
    check(sts.relock_count == relock_before, "carrier settle waits count no relock");
    retune_mode(MODE_SP_BPSK);
    cfg.sup.cma_thresh = 16'd100;

    // step timeout
    cfg.sup.agc_timeout = 20'd20;
    all_unlocked();
    retune();
    wait_state(SUP_AGC, 400, "AGC before timeout");
    start = cyc;
    next_change(when);
    ticks_seen = 0;
    foreach (tick_clock[i]) begin
      if (tick_clock[i] + 1 >= start) begin
        ticks_seen++;
        if (ticks_seen == 20) expect_clock = tick_clock[i] + 5;
      end
    end
    check(when == expect_clock, $sformatf("timeout in clock %0d, expected %0d", when, expect_clock
          ));
    check(sts.state == SUP_IDLE && sts.timeout_count == 1, "restart on timeout");
    cfg.sup.agc_timeout = 20'd0;
    cfg.sup.sweep_en = 1'b0;
    acquire("acquisition without sweep");

    // fade onset and end by tag, holdover and return, 4 tags per beat as at D = 4
    cfg.ddc.dec_log2 = 3'd2;
    clocks(200);
    relock_before = sts.relock_count;
    @(negedge clk);
    while (!ddc_sts.beat_valid) @(negedge clk);
    power_level = 24'd1000;
    @(negedge clk);
    first_tag = ddc_sts.beat_tag;
    while (!fade.active) @(negedge clk);
    check(fade.onset == first_tag && !fade.ended, $sformatf(
          "onset tag 0x%04x, expected 0x%04x", fade.onset, first_tag));
    check(
        fade.onset == ddc_sts.beat_tag - 16'(tag_step * (6 + 4 - 1)) ||
          fade.onset == ddc_sts.beat_tag - 16'(tag_step * (6 + 4)),
        "onset decided 4 beats late");
    wait_state(SUP_HOLDOVER, 20, "fade onset");
    check_controls("HOLDOVER", 1, 0, 1, 0, 1);
    check(sts.fade && sts.fade_count == sweep_fades + 1, "fade counted");
    fsy_sts.locked   = 1'b0;
    cpe_sts.vv_mag   = 16'd0;
    tr_sts.ted_power = 16'hFFFF;
    clocks(100);
    check(sts.locks == 6'b111111 && sts.state == SUP_HOLDOVER, "lock flags held in the fade");
    cpe_sts.vv_mag   = 16'hF000;
    tr_sts.ted_power = 16'd10;
    while (!ddc_sts.beat_valid) @(negedge clk);
    power_level = 24'd400_000;
    @(negedge clk);
    first_tag = ddc_sts.beat_tag;
    while (!fade.ended) @(negedge clk);
    check(fade.finish == first_tag, $sformatf(
          "finish tag 0x%04x, expected 0x%04x", fade.finish, first_tag));
    wait_state(SUP_TRACK, 20, "fade end");
    check(sts.relock_count == relock_before + 1, "return from holdover counted");
    clocks(150);
    check(sts.state == SUP_TRACK && sts.locks[5], "frame flag held in the guard after the fade");
    fsy_sts.locked = 1'b1;
    check(nsy_pkg::tag_in_fade(fade, first_tag - 16'd1) && !nsy_pkg::tag_in_fade(fade, first_tag),
          "window edges");

    // a second fade before the window closes reopens it
    first_tag = fade.onset;
    clocks(20);
    power_level = 24'd1000;
    while (fade.ended) @(negedge clk);
    check(fade.active && fade.onset == first_tag, "window reopened with its onset");
    clocks(2);
    check(sts.fade_count == sweep_fades + 2, "reopening counted as a fade");
    power_level = 24'd400_000;
    while (!fade.ended) @(negedge clk);
    wait_state(SUP_TRACK, 20, "second fade end");

    // the ended window closes 2^(8 + dec_log2) tags after its finish, with the
    // decided sample four beats behind the newest
    first_tag = fade.finish;
    while (fade.active) @(negedge clk);
    check(
        16'(ddc_sts.beat_tag - first_tag) >= 16'd1024 + 16'(tag_step * 4) &&
            16'(ddc_sts.beat_tag - first_tag) <= 16'd1024 + 16'(tag_step * 6),
        $sformatf(
        "window closed %0d tags after its finish, expected 1024 behind 4 beats",
        16'(ddc_sts.beat_tag - first_tag)
        ));

    // a VV dwell run that spans a fade and its guard takes its edge from the last frozen
    // tick, so the onset is at most one dwell and the age behind the deciding tick
    wait_state(SUP_TRACK, 20, "tracking before the fade inside a VV run");
    clocks(600);
    cfg.sup.unlock_dwell = 8'd100;
    cpe_sts.vv_mag = 16'd0;
    clocks(40);
    check(sts.locks[4], "VV flag still set 20 ticks into its run");
    while (!ddc_sts.beat_valid) @(negedge clk);
    power_level = 24'd1000;
    while (!fade.active || fade.ended) @(negedge clk);
    clocks(200);
    power_level = 24'd400_000;
    while (!fade.ended) @(negedge clk);
    wait_flag_vv(1'b0, 4000, "VV flag cleared after the fade and its guard");
    check(llr_ctl.unlock.active && !llr_ctl.unlock.ended &&
          16'(ddc_sts.beat_tag - llr_ctl.unlock.onset) <= age_tags(49) + 16'(tag_step * 104), $sformatf(
          "unlock onset %0d tags behind the newest tick after a run across a fade, at most %0d",
          16'(ddc_sts.beat_tag - llr_ctl.unlock.onset), age_tags(49) + 16'(tag_step * 104)));
    cpe_sts.vv_mag = 16'hF000;
    cfg.sup.unlock_dwell = 8'd3;
    wait_flag_vv(1'b1, 4000, "VV flag set after the run across a fade");
    while (fade.active) @(negedge clk);
    clocks(600);

    // a fade after the close opens its own window
    while (!ddc_sts.beat_valid) @(negedge clk);
    power_level = 24'd1000;
    @(negedge clk);
    first_tag = ddc_sts.beat_tag;
    while (!fade.active) @(negedge clk);
    check(fade.onset == first_tag && !fade.ended, $sformatf(
          "new window onset 0x%04x, expected 0x%04x", fade.onset, first_tag));
    power_level = 24'd400_000;
    while (!fade.ended) @(negedge clk);
    wait_state(SUP_TRACK, 20, "third fade end");

    // a fade longer than the tag range keeps the beats in flight faded
    power_level = 24'd1_000_000;
    tag_step = 16'd64;
    cfg.ddc.dec_log2 = 3'd6;
    clocks(600);
    check(!fade.active, "window closed after the end");
    while (!ddc_sts.beat_valid) @(negedge clk);
    power_level = 24'd1000;
    while (!fade.active) @(negedge clk);
    clocks(500);
    check_controls("HOLDOVER at D = 64", 1, 0, 1, 1, 1);
    for (int n = 0; n < 1400; n++) begin
      @(negedge clk);
      if (!nsy_pkg::tag_in_fade(
              fade, ddc_sts.beat_tag
          ) || !nsy_pkg::tag_in_fade(
              fade, ddc_sts.beat_tag - 16'd16000
          )) begin
        check(1'b0, "beat in flight left the long fade");
        break;
      end
    end
    check(sts.state == SUP_HOLDOVER, "long fade held");

    // a fade reopened after a long fade marks the newest beats
    power_level = 24'd1_000_000;
    while (!fade.ended) @(negedge clk);
    first_tag = fade.finish;
    while (16'(ddc_sts.beat_tag - first_tag) < 16'd15000) @(negedge clk);
    power_level = 24'd1000;
    while (fade.ended) @(negedge clk);
    check(fade.active, "long fade reopened");
    for (int n = 0; n < 600; n++) begin
      @(negedge clk);
      if (!nsy_pkg::tag_in_fade(fade, ddc_sts.beat_tag)) begin
        check(1'b0, $sformatf(
              "newest beat 0x%04x outside the reopened window from 0x%04x",
              ddc_sts.beat_tag,
              fade.onset
              ));
        break;
      end
    end

    // holdover expiry, with a frame numbered, keeps the frame count through the restart
    fsy_sts.fnum = 32'd17;
    cfg.sup.holdover_max = 24'd10;
    wait_state(SUP_IDLE, 100, "holdover expiry");
    check(sts.loss_count == 2, "expiry counted as a loss");
    check(!fade.active, "window cleared by the restart");
    while (!ddc_ctl.flush) @(negedge clk);
    start = cyc;
    keep_ok = 1'b1;
    while (ddc_ctl.flush) begin
      keep_ok &= fsy_ctl.flush && fsy_ctl.keep && !ain_ctl.flush && !llr_ctl.flush &&
          fsy_ctl.coast_rate == (cfg.tr.step_nominal >> cfg.ddc.dec_log2) &&
          fsy_ctl.coast_shift == cfg.ddc.dec_log2;
      @(negedge clk);
    end
    check(keep_ok && cyc - start >= 255 && cyc - start <= 257, $sformatf(
          "flush of %0d clocks with the frame count kept, nsy_ain and nsy_llr unflushed", cyc - start));
    wait_state(SUP_AGC, 100, "AGC after the kept restart");
    check(fsy_ctl.keep && !llr_ctl.flush, "nsy_llr unflushed in acquisition after the kept restart");
    cfg.sup.holdover_max = 24'd0;
    tag_step = 16'd4;
    cfg.ddc.dec_log2 = 3'd2;
    power_level = 24'd1_000_000;

    // no fade is detected in SUP_AGC
    all_unlocked();
    wait_state(SUP_AGC, 2000, "AGC for the fade cases");
    relock_before = sts.fade_count;
    power_level   = 24'd0;
    clocks(200);
    check(!fade.active && sts.state == SUP_AGC && sts.fade_count == relock_before,
          "no fade in SUP_AGC");
    power_level = 24'd1_000_000;
    ain_sts.agc_locked = 1'b1;

    // a fade in SUP_CMA holds the step, its timer and the lock flags; the fade stays below
    // the timeout, which re-arms the detector, and the ticks of the fade and its guard exceed it
    wait_state(SUP_TIMING, 200, "timing for the fade case");
    clocks(100);
    tr_sts.ted_power = 16'd10;
    wait_state(SUP_CMA, 200, "CMA for the fade case");
    relock_before = sts.timeout_count;
    cfg.sup.cma_timeout = 20'd300;
    power_level = 24'd1000;
    while (!fade.active) @(negedge clk);
    eq_sts.dispersion = 16'd10;
    clocks(400);
    check(sts.state == SUP_CMA && !sts.locks[2] && sts.timeout_count == relock_before,
          "step, timer and CMA flag held in a fade");
    check(!tr_ctl.holdover && !eq_ctl.freeze && tr_ctl.track && eq_ctl.cma_en && !cfe_ctl.loop_en,
          "acquisition controls in a fade, carrier loop held at D = 4");
    power_level = 24'd1_000_000;
    wait_state(SUP_CARRIER, 1500, "CMA lock after the fade and its guard");
    check(sts.timeout_count == relock_before, "no timeout across the fade");
    cfg.sup.cma_timeout = 20'd0;

    // a fade that lasts the step timeout in acquisition re-arms the detector, whose new
    // reference then holds the low power unfaded
    relock_before = sts.timeout_count;
    sweep_fades = sts.fade_count;
    cfg.sup.carrier_timeout = 20'd60;
    power_level = 24'd1000;
    while (!fade.active) @(negedge clk);
    start = cyc;
    while (fade.active && cyc - start < 400) @(negedge clk);
    check(!fade.active && !fade.ended && cyc - start >= 2 * 60 && cyc - start <= 2 * 60 + 10, $sformatf(
          "window cleared %0d clocks after it opened, 60 ticks of 2 clocks", cyc - start));
    clocks(300);
    check(!fade.active && sts.state == SUP_CARRIER && sts.timeout_count == relock_before &&
          sts.fade_count == sweep_fades + 1, "no restart and no new fade on the low power");
    cfg.sup.carrier_timeout = 20'd0;
    power_level = 24'd1_000_000;
    clocks(600);

    // a fade in acquisition longer than the holdover maximum restarts
    relock_before = sts.loss_count;
    cfg.sup.holdover_max = 24'd30;
    power_level = 24'd1000;
    wait_state(SUP_IDLE, 400, "expiry in acquisition");
    check(sts.loss_count == relock_before + 1, "expiry in acquisition counted as a loss");
    power_level = 24'd1_000_000;

    // a complete loss of signal in tracking is a fade and expires
    acquire("tracking for the loss of signal");
    clocks(100);
    relock_before = sts.loss_count;
    power_level   = 24'd0;
    wait_state(SUP_HOLDOVER, 200, "loss of signal seen as a fade");
    while (sts.state == SUP_HOLDOVER) @(negedge clk);
    check(sts.state == SUP_IDLE && sts.loss_count == relock_before + 1,
          "loss of signal restarts after the holdover maximum");
    cfg.sup.holdover_max = 24'd0;
    power_level = 24'd1_000_000;

    // frequency report
    for (int n = 0; n < 300; n++) begin
      f_in = $urandom;
      s_in = (n % 3 == 0) ? $urandom : 32'h4000_0000 + ($urandom & 32'h7FFF_FFFF);
      n_in = $urandom_range(6);
      if (n < 4) begin
        f_in = (n % 2 == 0) ? 32'h8000_0000 : 32'h7FFF_FFFF;
        s_in = 32'hFFFF_FFFF;
      end
      if (f_in == cfe_sts.freq) f_in = ~f_in;
      @(negedge clk);
      cfe_sts.freq_valid = 1'b1;
      cfe_sts.freq = f_in;
      tr_sts.step = s_in;
      cfg.ddc.dec_log2 = 3'(n_in);
      start = cyc;
      @(negedge clk);
      cfg.ddc.dec_log2 = 3'($urandom);
      tr_sts.step = $urandom;
      while (!freq_report_valid && cyc - start < 20) @(negedge clk);
      check(cyc - start == 6, "report 6 clocks after the residual");
      check(freq_report == expect_report(f_in, s_in, n_in), $sformatf(
            "report of F=0x%08x S=0x%08x n=%0d is 0x%08x, expected 0x%08x",
            f_in,
            s_in,
            n_in,
            freq_report,
            expect_report(
                f_in, s_in, n_in
            )
            ));
      check(sts.freq_report == freq_report, "report in the status");
    end

    // time log stamps at one beat per clock and at one per three
    for (int rate = 0; rate < 2; rate++) begin
      @(negedge clk);
      tick_period = (rate == 0) ? 1 : 3;
      clocks(600);
      for (int n = 0; n < 150; n++) begin
        // a detection is a frame start raised from search, and its step leaves search
        detected = $urandom_range(3) == 0;
        fsy_sts.state = detected ? FSY_SEARCH : fsy_state_e'(1 + $urandom_range(2));
        clocks($urandom_range(5));
        @(negedge clk);
        didx = (ddc_sts.beat_didx - 4 - $urandom_range(100)) & 8'hFF;
        lane = $urandom_range(7);
        fsy_sts.state = detected ? FSY_VERIFY : fsy_state_e'($urandom_range(3));
        fsy_sts.frame_start = 1'b1;
        fsy_sts.start_didx = 8'(didx);
        fsy_sts.start_sidx = 4'($urandom);
        fsy_sts.start_mu = 16'($urandom);
        fsy_sts.start_lane = 3'(lane);
        fsy_sts.fnum = $urandom;
        cfg.tr.step_recip = 19'd131072 + 19'($urandom_range(131072));
        pos = 22'({fsy_sts.start_sidx, fsy_sts.start_mu}) + 22'(lane) * 22'(cfg.tr.step_recip);
        start = cyc;
        @(negedge clk);
        fsy_sts.frame_start = 1'b0;
        while (!stamp_valid && cyc - start < 20) @(negedge clk);
        check(cyc - start == 4, "stamp 4 clocks after the frame start");
        didx = (didx + 32'(pos[21:20])) & 8'hFF;
        check(
            stamp_time == time_log[didx] && stamp_frac == pos[15:0] &&
            stamp_frame == fsy_sts.fnum + ((lane != 0 && !detected) ? 32'd1 : 32'd0),
            $sformatf("stamp of beat %0d, lane %0d, detected %0d", didx, lane, detected));
        check(sts.stamp_time == stamp_time && sts.stamp_sidx == pos[19:16] && sts.ev_stamp,
              "stamp in the status");
      end
    end
    fsy_sts.state = FSY_SEARCH;

    // statistics snapshots against the model
    snapshot();
    @(negedge clk);
    check(snapshots_taken == 1, "one snapshot");
    check_stats("snapshot since reset");
    check(
        stat_expect[5] == 64'(sts.fade_count) && stat_expect[7] == 64'(sts.timeout_count)
            && stat_expect[6] == 64'(sts.loss_count + sts.timeout_count),
        "snapshot agrees with the running counters");
    check(stat_expect[5] >= 2 && stat_expect[6] >= 3 && stat_expect[0] >= 300,
          "events reached the statistics");
    for (int n = 0; n < 40; n++) begin
      for (int k = 0; k < 30; k++) begin
        @(negedge clk);
        fsy_sts.frame_start = ($urandom_range(3) == 0);
        if ($urandom_range(4) == 0) cpe_sts.slip_count += 16'($urandom_range(2));
        tr_sts.slip = ($urandom_range(5) == 0);
        eq_sts.reload = ($urandom_range(7) == 0);
        if ($urandom_range(2) == 0) llr_sts.erased_frame_count += 32'($urandom_range(1));
        if ($urandom_range(1) == 0) llr_sts.erased_symbol_count += 32'($urandom_range(16));
        if ($urandom_range(6) == 0) llr_sts.drop_count += 32'($urandom_range(3));
        cfg.stats_snapshot = (k == 29) || ($urandom_range(20) == 0);
      end
      @(negedge clk);
      fsy_sts.frame_start = 1'b0;
      tr_sts.slip = 1'b0;
      eq_sts.reload = 1'b0;
      cfg.stats_snapshot = 1'b0;
      check_stats("random events");
    end
    snapshot();
    @(negedge clk);
    check_stats("interval after the random events");
    snapshot();
    @(negedge clk);
    check_stats("quiet interval");
    check(
        sts.stat_frames == 0 && sts.stat_cw_drops == 0 && sts.stat_cycle_slips == 0
            && sts.stat_gate_drops == 0 && sts.stat_reloads == 0,
        "counters restart after a snapshot");
    check(reload_events_missed == 0, $sformatf("ev_reload one clock after the equalizer event, %0d clocks differ",
                                               reload_events_missed));

    // a frame start held for several clocks is one frame and one stamp
    snapshot();
    ticks_seen = 0;
    @(negedge clk);
    fsy_sts.frame_start = 1'b1;
    for (int n = 0; n < 12; n++) begin
      @(negedge clk);
      if (stamp_valid) ticks_seen++;
    end
    fsy_sts.frame_start = 1'b0;
    clocks(6);
    snapshot();
    @(negedge clk);
    check(sts.stat_frames == 1 && ticks_seen == 1, $sformatf(
          "held frame start counted %0d times, stamped %0d times", sts.stat_frames, ticks_seen));
    check_stats("held frame start");
    for (int n = 0; n < 3; n++) begin
      @(negedge clk);
      llr_sts.drop_count += 32'h9000_0000;
      llr_sts.erased_symbol_count += 32'h7FFF_FFFF;
    end
    clocks(3);
    snapshot();
    @(negedge clk);
    check_stats("saturation");
    check(sts.stat_cw_drops == 32'hFFFF_FFFF, "drop counter saturates");
    snapshot();
    @(negedge clk);
    check(sts.stat_cw_drops == 0, "saturated counter restarts after a snapshot");

    // front-NCO handover under lock, 2 ticks per clock pair and random NCO input gaps
    tick_period = 2;
    all_unlocked();
    retune();
    acquire("acquisition before the handover");
    cfg.ddc.dec_log2 = 3'd2;
    cfg.sup.hand_thresh = 32'h0100_0000;
    cfg.sup.hand_step = 24'hFF_FFFF;
    cfe_sts.freq = 32'sd0;
    start = cyc;
    while (!cfe_ctl.track && cyc - start < 40000) @(negedge clk);
    check(cfe_ctl.track && sts.state == SUP_TRACK, "carrier gear before the handover");
    check(!ddc_ctl.freq_load && sts.sweep_offset == 0, "no handover inside the threshold");
    ddc_gaps = 1'b1;
    double_loads = 0;
    hand_expect = 32'd1 << 20;
    for (int step = 0; step < 3; step++) begin
      offset = sts.sweep_offset;
      f_in = ddc_sts.freq;
      taken_before = loads_taken;
      @(negedge clk);
      if (step == 0) cfe_sts.freq = 32'sh0200_0000;
      if (step == 1) begin
        cfe_sts.freq = -32'sh0200_0000;
        hand_expect  = -(32'd1 << 20);
      end
      if (step == 2) begin
        cfg.sup.hand_step = 24'd300;
        hand_expect = -32'd300;
      end
      start = cyc;
      while (!ddc_ctl.freq_load && cyc - start < 1200) @(negedge clk);
      @(negedge clk);
      if (step == 0) begin
        check(load_clock - start == 3, $sformatf(
              "handover load %0d clocks after the residual", load_clock - start));
      end else begin
        ticks_seen = 0;
        foreach (tick_clock[i]) begin
          if (tick_clock[i] > hand_taken && tick_clock[i] < load_clock) ticks_seen++;
        end
        check(ticks_seen >= 256 && ticks_seen <= 260, $sformatf(
              "handover step %0d came %0d ticks after the last one was taken", step, ticks_seen));
      end
      check(
          ddc_ctl.freq == f_in + hand_expect && cfe_ctl.front_step == hand_expect
              && sts.sweep_offset == offset + hand_expect,
          $sformatf(
          "handover step %0d: freq moved by %0d, front_step %0d, offset moved by %0d, expected %0d",
          step,
          ddc_ctl.freq - f_in,
          cfe_ctl.front_step,
          sts.sweep_offset - offset,
          hand_expect
          ));
      while (ddc_sts.freq != ddc_ctl.freq) @(negedge clk);
      hand_taken = taken_clock;
      clocks(20);
      check(loads_taken - taken_before == 1, $sformatf(
            "handover step %0d taken by the NCO %0d times", step, loads_taken - taken_before));
      check(cfe_ctl.front_step == hand_expect && sts.hand_busy,
            "front_step held for the step in flight");
    end
    check(double_loads == 0, $sformatf("%0d handover loads in consecutive clocks", double_loads));

    // inside the threshold, below the Rs/256 floor, and with a threshold of 0, no step
    cfe_sts.freq = 32'sh0100_0000;
    hand_loads   = loads_taken;
    clocks(2000);
    check(loads_taken == hand_loads && !sts.hand_busy,
          "no handover with the residual inside the threshold");
    cfg.sup.hand_thresh = 32'd1000;
    cfe_sts.freq = -32'sh0100_0000;
    clocks(2000);
    check(loads_taken == hand_loads, "threshold raised to the Rs/256 floor");
    cfe_sts.freq = -32'sh0100_0001;
    // the NCO takes one load in four, so the step may need several loads
    start = cyc;
    while (loads_taken == hand_loads && cyc - start < 200) @(negedge clk);
    clocks(20);
    check(loads_taken == hand_loads + 1 && cfe_ctl.front_step == -32'd300,
          "step just beyond the floor");
    hand_loads = loads_taken;
    cfg.sup.hand_thresh = 32'd0;
    cfe_sts.freq = 32'sd50000;
    clocks(2000);
    check(loads_taken == hand_loads, "no handover with a threshold of 0");
    cfe_sts.freq = 32'sd700;
    cfg.sup.hand_thresh = 32'h0100_0000;
    clocks(20);
    check(!sts.freq_held, "measured report outside a fade");
    taken_before = load_run;

    // no step and a held report in a fade and its guard
    power_level  = 24'd1000;
    wait_state(SUP_HOLDOVER, 400, "fade for the handover");
    check(sts.freq_held, "report held in the fade");
    cfe_sts.freq = 32'sh0200_0000;
    clocks(600);
    check(load_run == taken_before, "no handover step in a fade");
    check(sts.freq_held, "report taken in the fade stays held");
    power_level = 24'd1_000_000;
    while (sts.fade) @(negedge clk);
    hand_taken   = cyc;
    cfe_sts.freq = 32'sh0200_0001;
    while (!ddc_ctl.freq_load && cyc - hand_taken < 3000) @(negedge clk);
    @(negedge clk);
    ticks_seen = 0;
    foreach (tick_clock[i]) begin
      if (tick_clock[i] >= hand_taken && tick_clock[i] < load_clock) ticks_seen++;
    end
    check(load_run == taken_before + 1 && ticks_seen >= 256 && ticks_seen <= 262, $sformatf(
          "handover resumed %0d ticks after the fade", ticks_seen));
    check(sts.freq_held, "report taken in the guard after the fade stays held");
    @(negedge clk);
    cfe_sts.freq = 32'sd600;
    while (!freq_report_valid) @(negedge clk);
    check(!sts.freq_held, "first report after the fade and its guard is measured");
    ddc_gaps = 1'b0;

    // the handover part of the offset is kept by a restart and cleared by a retune
    offset   = sts.sweep_offset;
    check(offset != 0, "handover offset before the restart");
    fsy_sts.locked = 1'b0;
    wait_state(SUP_IDLE, 2000, "loss of frame lock with a handover offset");
    fsy_sts.locked = 1'b1;
    wait_state(SUP_AGC, 400, "reacquisition with a handover offset");
    check(
        sts.sweep_offset == offset && ddc_ctl.freq == cfg.nco_freq + offset && cfe_ctl.front_step == 0,
        $sformatf("offset 0x%08x after the restart, 0x%08x before", sts.sweep_offset, offset));
    retune();
    wait_state(SUP_IDLE, 20, "retune with a handover offset");
    wait_state(SUP_AGC, 400, "retune with a handover offset");
    check(sts.sweep_offset == 0 && ddc_ctl.freq == cfg.nco_freq,
          "retune clears the handover offset");
    cfg.sup.hand_thresh = 32'd0;

    // sweep check: blocks of 16 estimates against the carrier loop range at 2.88 samples per
    // symbol, 5 % inside and outside it
    sweep_saved = cfg.sup.sweep_en;
    mode_saved = cfg.mode;
    cfg.sup.sweep_en = 1'b1;
    cfg.tr.step_recip = 19'd188744;
    all_unlocked();
    retune_mode(MODE_SP_QPSK);
    wait_state(SUP_IDLE, 20, "retune for the sweep check");
    reach_cma("sweep check in SP-QPSK");
    check_block_pass(16, 1.05 * range_angle(1'b1), "SP-QPSK block outside with the carrier flags clear");
    carrier_locked(0.0, 0, "sweep check in SP-QPSK");
    check_block_pass(16, 0.95 * range_angle(1'b1), "SP-QPSK block inside the range");
    check_block_pass(16, -0.95 * range_angle(1'b1), "SP-QPSK block inside the range, negative");
    check_block_restart(15, -1.05 * range_angle(1'b1), "SP-QPSK block outside the range");
    reach_cma("sweep check after its restart");
    carrier_locked(1.5 * range_angle(1'b1), 0, "sweep check, loop on the residual");
    check_block_pass(16, 1.5 * range_angle(1'b1), "SP-QPSK loop locked beyond Rs/8 on the residual");
    carrier_locked(0.5 * range_angle(1'b1), 64'sd1 << 30, "sweep check, loop on an alias");
    check_block_restart(15, 0.5 * range_angle(1'b1), "SP-QPSK loop locked a quarter of Rs off");
    reach_cma("sweep check after the alias");
    carrier_locked(0.0, 0, "sweep check after the alias");
    check_block_pass(15, 1.05 * range_angle(1'b1), "SP-QPSK 15 estimates outside");
    power_level = 24'd1000;
    while (!fade.active) @(negedge clk);
    clocks(20);
    power_level = 24'd1_000_000;
    while (sts.fade) @(negedge clk);
    check_block_pass(15, 1.05 * range_angle(1'b1), "SP-QPSK block cleared by a fade");
    check_block_restart(0, 1.05 * range_angle(1'b1), "SP-QPSK 16th estimate after the fade");
    retune_mode(MODE_SP_BPSK);
    wait_state(SUP_IDLE, 20, "retune for the sweep check");
    reach_cma("sweep check in SP-BPSK");
    carrier_locked(0.0, 0, "sweep check in SP-BPSK");
    check_block_pass(16, 0.95 * range_angle(1'b0), "SP-BPSK block inside the range");
    check_block_restart(15, 1.05 * range_angle(1'b0), "SP-BPSK block outside the range");
    reach_cma("sweep check in SP-BPSK, alias");
    carrier_locked(-0.5 * range_angle(1'b0), 64'sd1 << 31, "sweep check, BPSK loop on an alias");
    check_block_restart(15, -0.5 * range_angle(1'b0), "SP-BPSK loop locked half of Rs off");
    reach_cma("sweep check without sweep_en");
    carrier_locked(0.0, 0, "sweep check without sweep_en");
    cfg.sup.sweep_en = 1'b0;
    check_block_pass(32, 1.05 * range_angle(1'b0), "block with sweep_en clear");
    cfg.sup.sweep_en = sweep_saved;
    cfg.tr.step_recip = 19'd131072;
    all_unlocked();
    retune_mode(mode_saved);

    // acquisition disabled holds the flush
    cfg.sup.acq_en = 1'b0;
    clocks(400);
    check(ddc_ctl.flush && sts.state == SUP_IDLE, "held in flush while disabled");
    cfg.sup.acq_en = 1'b1;
    flush_count = 0;
    @(posedge clk);
    while (ddc_ctl.flush) begin
      flush_count++;
      @(posedge clk);
    end
    check(flush_count == FLUSH_CLOCKS + 1, $sformatf(
          "flush after enable lasted %0d clocks", flush_count));

    // reset in mid-acquisition
    clocks(30);
    rst_n = 1'b0;
    clocks(3);
    check(ddc_ctl.flush && sts.state == SUP_IDLE && !fade.active && sts.fade_count == 0,
          "reset clears the sequencer");
    rst_n = 1'b1;
    clocks(10);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "sup test failed");
    end
    $finish;
  end

  // cycle watchdog
  initial begin
    repeat (300000) @(posedge clk);
    $display("watchdog: no end after 300000 clocks");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "sup test hung");
  end

endmodule
