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
    // carrier phases and SNR are for decision-directed adaptation
    input  cfe_eq_phase_t        cfe_eq_phase,
    input  cpe_eq_phase_t        cpe_eq_phase,
    input  logic          [15:0] llr_eq_snr,
    input  eq_tap_req_t          csr_eq_tap,
    // verilator lint_on UNUSEDSIGNAL
    output logic                 eq_cfe_valid,
    output sym_beat_t            eq_cfe_beat,
    output eq_tap_rsp_t          eq_csr_tap,
    output eq_sts_t              eq_sup_sts
);

  // per-window control, follows the window down the pipeline
  typedef struct packed {
    logic valid;
    logic dp;
    logic update;
    logic sample;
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
  logic [DECIM_W-1:0] win_decim;
  logic [STEP_W-1:0] win_step;
  logic win_selected;
  logic win_update_selected;
  logic win_held;
  win_ctl_t ctl_next;

  win_ctl_t ctl_a;
  win_ctl_t ctl_m;
  win_ctl_t ctl_t1;
  win_ctl_t ctl_t2;
  win_ctl_t ctl_r;
  win_ctl_t ctl_e1;
  // verilator lint_off UNUSEDSIGNAL
  // sample and lane are no longer needed after the error stage
  win_ctl_t ctl_e2;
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

  cplx_t [SYM_PER_BEAT-1:0] sym_x_r;
  cplx_t [SYM_PER_BEAT-1:0] sym_y_r;

  logic signed [MOD_W-1:0] mod_x_e1;
  logic signed [MOD_W-1:0] mod_y_e1;
  err_t err_x_e2;
  err_t err_y_e2;

  // verilator lint_off UNUSEDSIGNAL
  // the tap state is read by the bound checker only
  taps_t tap_all_taps;
  // verilator lint_on UNUSEDSIGNAL
  coefs_t tap_sym_coefs;

  // accepted beat
  assign win_all_advance = tr_eq_valid && !sup_eq_ctl.flush;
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
    end else if (sup_eq_ctl.flush) begin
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
    end else if (sup_eq_ctl.flush) begin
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
  assign win_decim = win_track ? csr_eq_cfg.dd_decim : csr_eq_cfg.cma_decim;
  assign win_step = win_track ? csr_eq_cfg.dd_step : csr_eq_cfg.cma_step;
  assign win_selected = (win_count_q & ((WIN_COUNT_W'(1) << csr_eq_cfg.cma_decim) - 1'b1)) == '0;
  assign win_update_selected = (win_count_q & ((WIN_COUNT_W'(1) << win_decim) - 1'b1)) == '0;
  assign win_held = beat_fade || side_b1.fade || tr_eq_beat.side.slip || side_b1.slip;

  always_comb begin
    ctl_next.valid = valid_b1;
    ctl_next.dp = beat_dp;
    ctl_next.update = valid_b1 && win_update_selected && !win_held &&
        (sup_eq_ctl.cma_en || sup_eq_ctl.dd_en);
    ctl_next.sample = valid_b1 && win_selected && !win_held;
    ctl_next.lane = csr_eq_cfg.cma_lane;
    ctl_next.step = win_step;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_count_q <= '0;
    end else if (sup_eq_ctl.flush) begin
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
    end else if (sup_eq_ctl.flush) begin
      ctl_a  <= '0;
      ctl_m  <= '0;
      ctl_t1 <= '0;
      ctl_t2 <= '0;
      ctl_r  <= '0;
      ctl_e1 <= '0;
      ctl_e2 <= '0;
    end else if (win_all_advance) begin
      ctl_a  <= ctl_next;
      ctl_m  <= ctl_a;
      ctl_t1 <= ctl_m;
      ctl_t2 <= ctl_t1;
      ctl_r  <= ctl_t2;
      ctl_e1 <= ctl_r;
      ctl_e2 <= ctl_e1;
    end
  end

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
    end
  end

  always_ff @(posedge clk) begin
    if (win_all_advance) begin
      if (ctl_m.update && ctl_m.dp) pick_y_t1 <= pick_y_m;
      if (ctl_t1.update && ctl_t1.dp) pick_y_t2 <= pick_y_t1;
      if (ctl_t2.update && ctl_t2.dp) pick_y_r <= pick_y_t2;
      if (ctl_r.update && ctl_r.dp) pick_y_e1 <= pick_y_r;
      if (ctl_e1.update && ctl_e1.dp) pick_y_e2 <= pick_y_e1;
    end
  end

  // modulus error per row
  nsy_eq_err u_err_x (
      .clk            (clk),
      .win_err_advance(win_all_advance),
      .win_err_use_r  (ctl_r.update || ctl_r.sample),
      .win_err_use_e1 (ctl_e1.update),
      .win_err_lane_r (ctl_r.lane),
      .sym_err_row_r  (sym_x_r),
      .err_disp_mod_e1(mod_x_e1),
      .err_tap_err_e2 (err_x_e2)
  );

  nsy_eq_err u_err_y (
      .clk            (clk),
      .win_err_advance(win_all_advance),
      .win_err_use_r  ((ctl_r.update || ctl_r.sample) && ctl_r.dp),
      .win_err_use_e1 (ctl_e1.update && ctl_e1.dp),
      .win_err_lane_r (ctl_r.lane),
      .sym_err_row_r  (sym_y_r),
      .err_disp_mod_e1(mod_y_e1),
      .err_tap_err_e2 (err_y_e2)
  );

  // taps
  nsy_eq_taps u_taps (
      .clk              (clk),
      .rst_n            (rst_n),
      .sup_tap_flush    (sup_eq_ctl.flush),
      .sup_tap_freeze   (sup_eq_ctl.freeze),
      .sup_tap_ortho    (sup_eq_ctl.ortho && win_all_advance),
      .win_tap_advance  (win_all_advance),
      .win_tap_update_e2(ctl_e2.update),
      .win_tap_dp_e2    (ctl_e2.dp),
      .win_tap_step_e2  (ctl_e2.step),
      .win_tap_wx_e2    (pick_x_e2),
      .win_tap_wy_e2    (pick_y_e2),
      .err_tap_x_e2     (err_x_e2),
      .err_tap_y_e2     (err_y_e2),
      .tap_all_taps     (tap_all_taps),
      .tap_sym_coefs    (tap_sym_coefs)
  );

  assign eq_csr_tap = '0;
  assign eq_sup_sts.dd_active = 1'b0;
  assign eq_sup_sts.dd_step = '0;

  // dispersion
  nsy_eq_disp u_disp (
      .clk                (clk),
      .rst_n              (rst_n),
      .sup_disp_flush     (sup_eq_ctl.flush),
      .win_disp_advance   (win_all_advance),
      .win_disp_sample_e1 (ctl_e1.sample),
      .win_disp_dp_e1     (ctl_e1.dp),
      .err_disp_x_e1      (mod_x_e1),
      .err_disp_y_e1      (mod_y_e1),
      .disp_sup_dispersion(eq_sup_sts.dispersion),
      .disp_sup_valid     (eq_sup_sts.dispersion_valid)
  );

  // stream map and output beat
  nsy_eq_map u_map (
      .clk            (clk),
      .rst_n          (rst_n),
      .sup_map_flush  (sup_eq_ctl.flush),
      .fsy_map_request(fsy_eq_map),
      .win_map_advance(win_all_advance),
      .win_map_valid_r(ctl_r.valid),
      .win_map_dp_r   (ctl_r.dp),
      .win_map_side_r (side_r),
      .sym_map_x_r    (sym_x_r),
      .sym_map_y_r    (sym_y_r),
      .map_cfe_valid  (eq_cfe_valid),
      .map_cfe_beat   (eq_cfe_beat)
  );

endmodule
