module nsy_eq
  import nsy_pkg::*;
  import nsy_eq_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  mode_e                csr_eq_mode,
    input  eq_cfg_t              csr_eq_cfg,
    input  eq_ctl_t              sup_eq_ctl,
    input  fade_t                sup_eq_fade,
    input  logic                 tr_eq_valid,
    input  t2_beat_t             tr_eq_beat,
    input  eq_map_t              fsy_eq_map,
    // verilator lint_off UNUSEDSIGNAL
    // the cfe pulse uses phase, step and valid only, and the cpe pulse phase and valid
    input  cfe_eq_phase_t        cfe_eq_phase,
    input  cpe_eq_phase_t        cpe_eq_phase,
    // verilator lint_on UNUSEDSIGNAL
    input  logic          [15:0] llr_eq_snr,
    input  eq_tap_req_t          csr_eq_tap,
    output logic                 eq_cfe_valid,
    output sym_beat_t            eq_cfe_beat,
    output logic                 eq_cfe_exchange,
    output logic                 eq_cfe_reload,
    output eq_tap_rsp_t          eq_csr_tap,
    output logic                 eq_csr_flush,
    output eq_sts_t              eq_sup_sts
);

  // per-window control, follows the window down the pipeline
  typedef struct packed {
    logic valid;
    logic dp;
    logic qpsk;
    logic dd;
    logic cma;
    logic dual_bpsk;
    logic fresh;
    logic chosen;
    logic track;
    logic update;
    logic sample;
    logic refresh;
    logic reload;
    logic swap;
    logic [SYM_POS_W-1:0] pos_x;
    logic [SYM_POS_W-1:0] pos_y;
    logic [LANE_W-1:0] lane;
    logic [STEP_W-1:0] step;
  } win_ctl_t;

  logic win_all_advance;
  logic beat_dp;
  logic beat_fade;
  sym_side_t beat_side;

  cplx_t [T2_PER_BEAT-1:0] x_b1;
  cplx_t [T2_PER_BEAT-1:0] x_b2;
  cplx_t [TAIL-1:0] x_b3;
  cplx_t [T2_PER_BEAT-1:0] y_b1;
  cplx_t [T2_PER_BEAT-1:0] y_b2;
  cplx_t [TAIL-1:0] y_b3;
  sym_side_t side_b1;
  sym_side_t side_b2;
  logic valid_b1;

  logic [WIN_COUNT_W-1:0] win_count_q;
  logic win_track;
  logic win_dd;
  logic [DECIM_W-1:0] win_decim;
  logic [STEP_W-1:0] win_step;
  logic win_selected;
  logic win_update_selected;
  logic win_held;
  logic win_enabled;
  logic [STEP_W-1:0] win_dd_step;
  logic hold_trigger;
  logic dd_held;
  logic [DD_HOLD_W-1:0] dd_hold_q;
  logic [DD_SETTLE_W-1:0] dd_settle_q;
  logic dd_settle;
  logic dd_refresh;
  logic reload_beat;
  logic reload_start;
  logic reload_last_q;
  logic reload_sts_q;
  logic reload_mark_q;
  map_t map_now;
  logic map_change;
  logic [1:0] map_delay_x;
  logic [1:0] map_delay_y;
  logic phase_cfe_ok;
  rot_t rot_x_r;
  rot_t rot_y_r;
  logic tap_load;
  taps_t tap_staging;
  logic dd_active_q;
  logic [STEP_W-1:0] dd_step_q;
  win_ctl_t ctl_next;

  win_ctl_t ctl_a;
  win_ctl_t ctl_m;
  win_ctl_t ctl_t1;
  win_ctl_t ctl_t2;
  win_ctl_t ctl_r;
  win_ctl_t ctl_e1;
  // verilator lint_off UNUSEDSIGNAL
  // only a few fields are used after the error stage
  win_ctl_t ctl_e2;
  win_ctl_t ctl_e3;
  // verilator lint_on UNUSEDSIGNAL

  sym_side_t side_m;
  sym_side_t side_t1;
  sym_side_t side_t2;
  sym_side_t side_r;

  cplx_t [WIN_LEN-1:0] win_x_a;
  cplx_t [WIN_LEN-1:0] win_y_a;
  term_t [WIN_LEN-1:0] term_x_a;
  term_t [WIN_LEN-1:0] term_y_a;

  cplx_t [TAPS-1:0] pick_x_m;
  cplx_t [TAPS-1:0] pick_y_m;
  cplx_t [TAPS-1:0] pick_x_t1;
  cplx_t [TAPS-1:0] pick_y_t1;
  cplx_t [TAPS-1:0] pick_x_t2;
  cplx_t [TAPS-1:0] pick_y_t2;
  cplx_t [TAPS-1:0] pick_x_r;
  cplx_t [TAPS-1:0] pick_y_r;
  cplx_t [TAPS-1:0] pick_x_e1;
  cplx_t [TAPS-1:0] pick_y_e1;
  cplx_t [TAPS-1:0] pick_x_e2;
  cplx_t [TAPS-1:0] pick_y_e2;
  cplx_t [TAPS-1:0] pick_x_e3;
  cplx_t [TAPS-1:0] pick_y_e3;

  cplx_t [SYM_PER_BEAT-1:0] sym_x_r;
  cplx_t [SYM_PER_BEAT-1:0] sym_y_r;

  logic signed [MOD_W-1:0] mod_x_e1;
  logic signed [MOD_W-1:0] mod_y_e1;
  err_t err_x_e2;
  err_t err_y_e2;
  err_t err_x_e3;
  err_t err_y_e3;
  cplx_t sym_prev_x_q;
  cplx_t sym_prev_y_q;
  cplx_t sym_lane_x_r;
  cplx_t sym_lane_y_r;
  cplx_t sym_before_x_r;
  cplx_t sym_before_y_r;
  logic sep_use_r;
  logic sep_use_e1;
  logic degen_reload;
  logic tap_long;
  logic tap_update;
  logic tap_dp;
  logic [STEP_W-1:0] tap_step;
  cplx_t [TAPS-1:0] tap_pick_x;
  cplx_t [TAPS-1:0] tap_pick_y;
  err_t tap_err_x;
  err_t tap_err_y;
  logic signed [TRACK_W-1:0] track_x_e1;
  logic signed [TRACK_W-1:0] track_y_e1;

  taps_t tap_all_taps;
  coefs_t tap_sym_coefs;

  // flush registered at the unit input, shared with the tap window of nsy_csr
  logic sup_eq_flush_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sup_eq_flush_q <= 1'b0;
    end else begin
      sup_eq_flush_q <= sup_eq_ctl.flush;
    end
  end

  assign eq_csr_flush = sup_eq_flush_q;

  // accepted beat
  assign win_all_advance = tr_eq_valid && !sup_eq_flush_q;
  assign beat_dp = (csr_eq_mode == MODE_DP_BPSK) || (csr_eq_mode == MODE_DP_QPSK);
  assign beat_fade = tr_eq_beat.side.fade || tag_in_fade(sup_eq_fade, tr_eq_beat.side.tag);

  always_comb begin
    beat_side = tr_eq_beat.side;
    beat_side.fade = beat_fade;
  end

  // sample history, cleared so that a window reaching before the first beat sees zeros
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      x_b1 <= '0;
      x_b2 <= '0;
      x_b3 <= '0;
      side_b1 <= '0;
      side_b2 <= '0;
      valid_b1 <= 1'b0;
    end else if (sup_eq_flush_q) begin
      x_b1 <= '0;
      x_b2 <= '0;
      x_b3 <= '0;
      side_b1 <= '0;
      side_b2 <= '0;
      valid_b1 <= 1'b0;
    end else if (win_all_advance) begin
      x_b1 <= tr_eq_beat.x;
      x_b2 <= x_b1;
      x_b3 <= x_b2[T2_PER_BEAT-1-:TAIL];
      side_b1 <= beat_side;
      side_b2 <= side_b1;
      valid_b1 <= 1'b1;
    end
  end

  // the Y history holds on SP beats
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      y_b1 <= '0;
      y_b2 <= '0;
      y_b3 <= '0;
    end else if (sup_eq_flush_q) begin
      y_b1 <= '0;
      y_b2 <= '0;
      y_b3 <= '0;
    end else if (win_all_advance && beat_dp) begin
      y_b1 <= tr_eq_beat.y;
      y_b2 <= y_b1;
      y_b3 <= y_b2[T2_PER_BEAT-1-:TAIL];
    end
  end

  // window selection and controls, sampled with the beat that completes the window
  assign win_track = sup_eq_ctl.dd_en && !sup_eq_ctl.cma_en;
  assign win_dd = win_track && csr_eq_cfg.dd_lms && !sup_eq_ctl.dd_wait;
  assign win_dd_step = (csr_eq_cfg.dd_lms && !sup_eq_ctl.dd_wait) ? snr_step(
      csr_eq_cfg.dd_step, llr_eq_snr
  ) : csr_eq_cfg.dd_step;
  assign win_decim = win_track ? csr_eq_cfg.dd_decim : csr_eq_cfg.cma_decim;
  assign win_step = win_track ? win_dd_step : csr_eq_cfg.cma_step;
  assign win_selected = (win_count_q & ((WIN_COUNT_W'(1) << csr_eq_cfg.cma_decim) - 1'b1)) == '0;
  assign win_update_selected = (win_count_q & ((WIN_COUNT_W'(1) << win_decim) - 1'b1)) == '0;
  assign win_held = beat_fade || side_b1.fade || tr_eq_beat.side.slip || side_b1.slip;
  assign win_enabled = sup_eq_ctl.cma_en || sup_eq_ctl.dd_en;

  // Y row reload by ortho or the detector, one report per run of reloading beats
  assign reload_beat = (sup_eq_ctl.ortho || degen_reload) && !tap_load;
  assign reload_start = win_all_advance && reload_beat && !reload_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reload_last_q <= 1'b0;
      reload_sts_q  <= 1'b0;
    end else if (sup_eq_flush_q) begin
      reload_last_q <= 1'b0;
      reload_sts_q  <= 1'b0;
    end else begin
      reload_sts_q <= reload_start;
      if (win_all_advance) reload_last_q <= reload_beat;
    end
  end

  assign eq_sup_sts.reload = reload_sts_q;

  // DD hold after markers, slips, fades, reloads and map changes, not after a request that
  // repeats the map
  assign hold_trigger = tr_eq_beat.side.marker || tr_eq_beat.side.slip || beat_fade || map_change ||
      reload_beat;
  assign dd_held = hold_trigger || (dd_hold_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dd_hold_q <= '0;
    end else if (sup_eq_flush_q) begin
      dd_hold_q <= '0;
    end else if (win_all_advance) begin
      if (hold_trigger) dd_hold_q <= DD_HOLD_W'(DD_HOLD_LOAD);
      else if (dd_hold_q != '0) dd_hold_q <= dd_hold_q - 1'b1;
    end
  end

  // The tracker settles alone over the first windows of the DD setting and again after a fade
  // or a reload. The settle waits out the hold, and held windows take psi from nsy_cpe meanwhile.
  assign dd_settle  = dd_settle_q != '0;
  assign dd_refresh = win_dd && dd_held && dd_settle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dd_settle_q <= DD_SETTLE_W'(DD_SETTLE_LOAD);
    end else if (sup_eq_flush_q) begin
      dd_settle_q <= DD_SETTLE_W'(DD_SETTLE_LOAD);
    end else if (win_all_advance) begin
      if (!win_dd || beat_fade || reload_beat) dd_settle_q <= DD_SETTLE_W'(DD_SETTLE_LOAD);
      else if (dd_settle && !hold_trigger && dd_hold_q == '0) dd_settle_q <= dd_settle_q - 1'b1;
    end
  end

  // output stream and position of each row's lane symbol
  assign map_delay_x = map_now.delay_x;
  assign map_delay_y = map_now.delay_y;

  always_comb begin
    ctl_next.valid = valid_b1;
    ctl_next.dp = beat_dp;
    ctl_next.qpsk = (csr_eq_mode == MODE_SP_QPSK) || (csr_eq_mode == MODE_DP_QPSK);
    ctl_next.dd = win_dd;
    ctl_next.cma = sup_eq_ctl.cma_en;
    ctl_next.dual_bpsk = csr_eq_mode == MODE_DP_BPSK;
    ctl_next.fresh = 1'b1;
    ctl_next.chosen = valid_b1 && win_update_selected && win_enabled;
    ctl_next.track = valid_b1 && win_update_selected && !win_held && win_enabled && win_dd &&
        !dd_held;
    ctl_next.update = valid_b1 && win_update_selected && !win_held && win_enabled &&
        !(win_dd && (dd_held || dd_settle));
    ctl_next.sample = valid_b1 && win_selected && !win_held;
    ctl_next.refresh = valid_b1 && dd_refresh;
    ctl_next.reload = valid_b1 && reload_start;
    ctl_next.swap = beat_dp && map_now.swap;
    ctl_next.pos_x = SYM_POS_W'(csr_eq_cfg.cma_lane);
    ctl_next.pos_y = SYM_POS_W'(csr_eq_cfg.cma_lane);
    if (beat_dp) begin
      ctl_next.pos_x = SYM_POS_W'(csr_eq_cfg.cma_lane) + SYM_POS_W'(map_now.swap ? map_delay_y : map_delay_x);
      ctl_next.pos_y = SYM_POS_W'(csr_eq_cfg.cma_lane) + SYM_POS_W'(map_now.swap ? map_delay_x : map_delay_y);
    end
    ctl_next.lane = csr_eq_cfg.cma_lane;
    ctl_next.step = win_step;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_count_q <= '0;
    end else if (sup_eq_flush_q) begin
      win_count_q <= '0;
    end else if (win_all_advance && valid_b1) begin
      win_count_q <= win_count_q + 1'b1;
    end
  end

  // control pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_a  <= '0;
      ctl_m  <= '0;
      ctl_t1 <= '0;
      ctl_t2 <= '0;
      ctl_r  <= '0;
      ctl_e1 <= '0;
      ctl_e2 <= '0;
      ctl_e3 <= '0;
    end else if (sup_eq_flush_q) begin
      ctl_a  <= '0;
      ctl_m  <= '0;
      ctl_t1 <= '0;
      ctl_t2 <= '0;
      ctl_r  <= '0;
      ctl_e1 <= '0;
      ctl_e2 <= '0;
      ctl_e3 <= '0;
    end else if (win_all_advance) begin
      ctl_a <= ctl_next;
      ctl_m <= ctl_a;
      ctl_t1 <= ctl_m;
      ctl_t2 <= ctl_t1;
      ctl_r <= ctl_t2;
      ctl_e1 <= ctl_r;
      ctl_e2 <= ctl_e1;
      ctl_e3 <= ctl_e2;
      ctl_m.update <= ctl_a.update && !tap_load;
      ctl_t1.update <= ctl_m.update && !tap_load && !(ctl_m.dd && !phase_cfe_ok);
      ctl_t2.update <= ctl_t1.update && !tap_load;
      ctl_r.update <= ctl_t2.update && !tap_load;
      ctl_e1.update <= ctl_r.update && !tap_load;
      ctl_e2.update <= ctl_e1.update && !tap_load;
      ctl_e3.update <= ctl_e2.update && ctl_e2.dual_bpsk && !tap_load;
      ctl_m.fresh <= ctl_a.fresh && !tap_load;
      ctl_t1.fresh <= ctl_m.fresh && !tap_load;
      ctl_t2.fresh <= ctl_t1.fresh && !tap_load;
      ctl_r.fresh <= ctl_t2.fresh && !tap_load;
      ctl_e1.fresh <= ctl_r.fresh && !tap_load;
      ctl_e2.fresh <= ctl_e1.fresh && !tap_load;
      ctl_m.track <= ctl_a.track && !tap_load;
      ctl_t1.track <= ctl_m.track && !tap_load && phase_cfe_ok;
      ctl_t2.track <= ctl_t1.track && !tap_load;
      ctl_r.track <= ctl_t2.track && !tap_load;
      ctl_e1.track <= ctl_r.track && !tap_load;
      ctl_e2.track <= ctl_e1.track && !tap_load;
    end
  end

  // DD status from the windows selected for update
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dd_active_q <= 1'b0;
      dd_step_q   <= '0;
    end else if (sup_eq_flush_q) begin
      dd_active_q <= 1'b0;
      dd_step_q   <= '0;
    end else if (win_all_advance && ctl_e1.chosen) begin
      dd_active_q <= ctl_e1.update && ctl_e1.dd;
      if (ctl_e1.dd) dd_step_q <= ctl_e1.step;
    end
  end

  assign eq_sup_sts.dd_active = dd_active_q;
  assign eq_sup_sts.dd_step   = dd_step_q;

  // sideband pipeline
  always_ff @(posedge clk) begin
    if (win_all_advance) begin
      side_m  <= side_b2;
      side_t1 <= side_m;
      side_t2 <= side_t1;
      side_r  <= side_t2;
    end
  end

  // window of beat n-1 with its neighbouring samples
  assign win_x_a = {x_b1[HEAD-1:0], x_b2, x_b3};
  assign win_y_a = {y_b1[HEAD-1:0], y_b2, y_b3};

  // rail sums and differences, shared by every tap and branch
  always_comb begin
    for (int i = 0; i < WIN_LEN; i++) begin
      term_x_a[i] = term_of(win_x_a[i]);
      term_y_a[i] = term_of(win_y_a[i]);
    end
  end

  // butterfly, one slice per symbol
  for (genvar k = 0; k < SYM_PER_BEAT; k++) begin : g_sym
    nsy_eq_sym u_sym (
        .clk            (clk),
        .win_sym_advance(win_all_advance),
        .win_sym_dp_a   (ctl_a.dp),
        .win_sym_dp_m   (ctl_m.dp),
        .win_sym_dp_t1  (ctl_t1.dp),
        .win_sym_dp_t2  (ctl_t2.dp),
        .win_sym_wx_a   (term_x_a[2*k+:TAPS]),
        .win_sym_wy_a   (term_y_a[2*k+:TAPS]),
        .tap_sym_coefs  (tap_sym_coefs),
        .sym_map_x_r    (sym_x_r[k]),
        .sym_map_y_r    (sym_y_r[k])
    );
  end

  // tap vector of the adapting lane, delayed to the gradient stage
  always_ff @(posedge clk) begin
    if (win_all_advance && ctl_a.update) begin
      for (int i = 0; i < TAPS; i++) begin
        pick_x_m[i] <= win_x_a[2*int'(ctl_a.lane)+i];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (win_all_advance && ctl_a.update && ctl_a.dp) begin
      for (int i = 0; i < TAPS; i++) begin
        pick_y_m[i] <= win_y_a[2*int'(ctl_a.lane)+i];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (win_all_advance) begin
      if (ctl_m.update) pick_x_t1 <= pick_x_m;
      if (ctl_t1.update) pick_x_t2 <= pick_x_t1;
      if (ctl_t2.update) pick_x_r <= pick_x_t2;
      if (ctl_r.update) pick_x_e1 <= pick_x_r;
      if (ctl_e1.update) pick_x_e2 <= pick_x_e1;
      if (ctl_e2.update && ctl_e2.dual_bpsk) pick_x_e3 <= pick_x_e2;
    end
  end

  always_ff @(posedge clk) begin
    if (win_all_advance) begin
      if (ctl_m.update && ctl_m.dp) pick_y_t1 <= pick_y_m;
      if (ctl_t1.update && ctl_t1.dp) pick_y_t2 <= pick_y_t1;
      if (ctl_t2.update && ctl_t2.dp) pick_y_r <= pick_y_t2;
      if (ctl_r.update && ctl_r.dp) pick_y_e1 <= pick_y_r;
      if (ctl_e1.update && ctl_e1.dp) pick_y_e2 <= pick_y_e1;
      if (ctl_e2.update && ctl_e2.dual_bpsk) pick_y_e3 <= pick_y_e2;
    end
  end

  // modulus error per row
  nsy_eq_err u_err_x (
      .clk               (clk),
      .win_err_advance   (win_all_advance),
      .win_err_use_r     (ctl_r.update || ctl_r.sample || ctl_r.track),
      .win_err_use_e1    (ctl_e1.update),
      .win_err_lane_r    (ctl_r.lane),
      .win_err_dd_r      (ctl_r.track),
      .win_err_dd_e1     (ctl_e1.dd),
      .win_err_qpsk_e1   (ctl_e1.qpsk),
      .phase_err_rot_r   (rot_x_r),
      .sym_err_row_r     (sym_x_r),
      .err_disp_mod_e1   (mod_x_e1),
      .err_phase_track_e1(track_x_e1),
      .err_tap_err_e2    (err_x_e2)
  );

  nsy_eq_err u_err_y (
      .clk               (clk),
      .win_err_advance   (win_all_advance),
      .win_err_use_r     ((ctl_r.update || ctl_r.sample || ctl_r.track) && ctl_r.dp),
      .win_err_use_e1    (ctl_e1.update && ctl_e1.dp),
      .win_err_lane_r    (ctl_r.lane),
      .win_err_dd_r      (ctl_r.track && ctl_r.dp),
      .win_err_dd_e1     (ctl_e1.dd),
      .win_err_qpsk_e1   (ctl_e1.qpsk),
      .phase_err_rot_r   (rot_y_r),
      .sym_err_row_r     (sym_y_r),
      .err_disp_mod_e1   (mod_y_e1),
      .err_phase_track_e1(track_y_e1),
      .err_tap_err_e2    (err_y_e2)
  );

  // lane symbol and the one before it, which for lane 0 is symbol 7 of the previous window
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sym_prev_x_q <= '0;
      sym_prev_y_q <= '0;
    end else if (sup_eq_flush_q) begin
      sym_prev_x_q <= '0;
      sym_prev_y_q <= '0;
    end else if (win_all_advance && ctl_r.valid) begin
      sym_prev_x_q <= sym_x_r[SYM_PER_BEAT-1];
      sym_prev_y_q <= sym_y_r[SYM_PER_BEAT-1];
    end
  end

  assign sym_lane_x_r = sym_x_r[ctl_r.lane];
  assign sym_lane_y_r = sym_y_r[ctl_r.lane];
  assign sym_before_x_r = (ctl_r.lane == '0) ? sym_prev_x_q : sym_x_r[ctl_r.lane-1'b1];
  assign sym_before_y_r = (ctl_r.lane == '0) ? sym_prev_y_q : sym_y_r[ctl_r.lane-1'b1];

  // DP-BPSK separation, one more error stage
  assign sep_use_r = ctl_r.dual_bpsk && (ctl_r.update || ctl_r.sample);
  assign sep_use_e1 = ctl_e1.dual_bpsk && (ctl_e1.update || ctl_e1.sample);

  nsy_eq_sep u_sep_x (
      .clk              (clk),
      .rst_n            (rst_n),
      .sup_sep_flush    (sup_eq_flush_q),
      .win_sep_advance  (win_all_advance),
      .win_sep_load     (tap_load),
      .win_sep_use_r    (sep_use_r),
      .win_sep_use_e1   (sep_use_e1),
      .win_sep_sample_e2(ctl_e2.dual_bpsk && ctl_e2.sample && ctl_e2.fresh),
      .win_sep_use_e2   (ctl_e2.dual_bpsk && ctl_e2.update),
      .win_sep_add_e2   (ctl_e2.cma),
      .sym_sep_lane_r   (sym_lane_x_r),
      .sym_sep_before_r (sym_before_x_r),
      .err_sep_base_e2  (err_x_e2),
      .sep_tap_err_e3   (err_x_e3)
  );

  nsy_eq_sep u_sep_y (
      .clk              (clk),
      .rst_n            (rst_n),
      .sup_sep_flush    (sup_eq_flush_q),
      .win_sep_advance  (win_all_advance),
      .win_sep_load     (tap_load),
      .win_sep_use_r    (sep_use_r),
      .win_sep_use_e1   (sep_use_e1),
      .win_sep_sample_e2(ctl_e2.dual_bpsk && ctl_e2.sample && ctl_e2.fresh),
      .win_sep_use_e2   (ctl_e2.dual_bpsk && ctl_e2.update),
      .win_sep_add_e2   (ctl_e2.cma),
      .sym_sep_lane_r   (sym_lane_y_r),
      .sym_sep_before_r (sym_before_y_r),
      .err_sep_base_e2  (err_y_e2),
      .sep_tap_err_e3   (err_y_e3)
  );

  // degenerate detection under CMA in DP modes
  nsy_eq_degen u_degen (
      .clk                 (clk),
      .rst_n               (rst_n),
      .sup_degen_flush     (sup_eq_flush_q),
      .win_degen_advance   (win_all_advance),
      .win_degen_load      (tap_load),
      .sup_degen_cma       (sup_eq_ctl.cma_en),
      .win_degen_use_r     (ctl_r.dp && ctl_r.cma && ctl_r.sample),
      .win_degen_sample_e1 (ctl_e1.dp && ctl_e1.cma && ctl_e1.sample && ctl_e1.fresh),
      .sym_degen_x_r       (sym_lane_x_r),
      .sym_degen_x_before_r(sym_before_x_r),
      .sym_degen_y_r       (sym_lane_y_r),
      .sym_degen_y_before_r(sym_before_y_r),
      .degen_tap_reload    (degen_reload)
  );

  // a DP-BPSK update comes from the error stage one beat later
  assign tap_long = ctl_e3.update;
  assign tap_update = tap_long || (ctl_e2.update && !ctl_e2.dual_bpsk);
  assign tap_dp = tap_long ? ctl_e3.dp : ctl_e2.dp;
  assign tap_step = tap_long ? ctl_e3.step : ctl_e2.step;
  assign tap_pick_x = tap_long ? pick_x_e3 : pick_x_e2;
  assign tap_pick_y = tap_long ? pick_y_e3 : pick_y_e2;
  assign tap_err_x = tap_long ? err_x_e3 : err_x_e2;
  assign tap_err_y = tap_long ? err_y_e3 : err_y_e2;

  // taps
  nsy_eq_taps u_taps (
      .clk             (clk),
      .rst_n           (rst_n),
      .sup_tap_flush   (sup_eq_flush_q),
      .sup_tap_freeze  (sup_eq_ctl.freeze),
      .sup_tap_ortho   ((sup_eq_ctl.ortho || degen_reload) && win_all_advance),
      .win_tap_load    (tap_load),
      .win_tap_staging (tap_staging),
      .win_tap_advance (win_all_advance),
      .win_tap_update_e(tap_update),
      .win_tap_dp_e    (tap_dp),
      .win_tap_step_e  (tap_step),
      .win_tap_wx_e    (tap_pick_x),
      .win_tap_wy_e    (tap_pick_y),
      .err_tap_x_e     (tap_err_x),
      .err_tap_y_e     (tap_err_y),
      .tap_all_taps    (tap_all_taps),
      .tap_sym_coefs   (tap_sym_coefs)
  );

  // carrier phase for decisions
  nsy_eq_phase u_phase (
      .clk                 (clk),
      .rst_n               (rst_n),
      .sup_phase_flush     (sup_eq_flush_q),
      .win_phase_advance   (win_all_advance),
      .cfe_phase_pulse     (cfe_eq_phase),
      .cpe_phase_pulse     (cpe_eq_phase),
      .win_phase_count     (win_count_q),
      .win_phase_valid_m   (ctl_m.valid),
      .win_phase_swap_m    (ctl_m.swap),
      .win_phase_pos_x_m   (ctl_m.pos_x),
      .win_phase_pos_y_m   (ctl_m.pos_y),
      .win_phase_valid_t1  (ctl_t1.valid),
      .win_phase_dd_t1     (ctl_t1.dd && !ctl_t1.refresh),
      .win_phase_qpsk_t2   (ctl_t2.qpsk),
      .win_phase_track_x_e1(ctl_e1.track),
      .win_phase_track_y_e1(ctl_e1.track && ctl_e1.dp),
      .err_phase_track_x_e1(track_x_e1),
      .err_phase_track_y_e1(track_y_e1),
      .phase_win_cfe_ok    (phase_cfe_ok),
      .phase_err_x_r       (rot_x_r),
      .phase_err_y_r       (rot_y_r)
  );

  // tap window
  nsy_eq_win u_win (
      .clk             (clk),
      .rst_n           (rst_n),
      .sup_win_flush   (sup_eq_flush_q),
      .win_tap_advance (win_all_advance),
      .csr_win_request (csr_eq_tap),
      .tap_win_taps    (tap_all_taps),
      .win_tap_load    (tap_load),
      .win_tap_staging (tap_staging),
      .win_csr_response(eq_csr_tap)
  );

  // dispersion
  nsy_eq_disp u_disp (
      .clk                (clk),
      .rst_n              (rst_n),
      .sup_disp_flush     (sup_eq_flush_q),
      .win_disp_advance   (win_all_advance),
      .win_disp_sample_e1 (ctl_e1.sample),
      .win_disp_dp_e1     (ctl_e1.dp),
      .err_disp_x_e1      (mod_x_e1),
      .err_disp_y_e1      (mod_y_e1),
      .disp_sup_dispersion(eq_sup_sts.dispersion),
      .disp_sup_valid     (eq_sup_sts.dispersion_valid)
  );

  // reload mark on the first output beat computed with the reloaded Y row
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reload_mark_q <= 1'b0;
    end else if (sup_eq_flush_q) begin
      reload_mark_q <= 1'b0;
    end else if (win_all_advance && ctl_r.valid) begin
      reload_mark_q <= ctl_r.reload && ctl_r.dp;
    end
  end

  assign eq_cfe_reload = reload_mark_q;

  // stream map and output beat
  nsy_eq_map u_map (
      .clk             (clk),
      .rst_n           (rst_n),
      .sup_map_flush   (sup_eq_flush_q),
      .fsy_map_request (fsy_eq_map),
      .win_map_advance (win_all_advance),
      .win_map_valid_r (ctl_r.valid),
      .win_map_dp_r    (ctl_r.dp),
      .win_map_side_r  (side_r),
      .map_win_map     (map_now),
      .map_win_change  (map_change),
      .sym_map_x_r     (sym_x_r),
      .sym_map_y_r     (sym_y_r),
      .map_cfe_valid   (eq_cfe_valid),
      .map_cfe_beat    (eq_cfe_beat),
      .map_cfe_exchange(eq_cfe_exchange)
  );

endmodule
