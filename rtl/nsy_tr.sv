module nsy_tr
  import nsy_pkg::*;
(
    input  logic      clk,
    input  logic      rst_n,
    input  mode_e     csr_tr_mode,
    input  tr_cfg_t   csr_tr_cfg,
    input  tr_ctl_t   sup_tr_ctl,
    input  fade_t     sup_tr_fade,
    input  logic      fsy_tr_defer,
    input  logic      pol_tr_valid,
    input  smp_beat_t pol_tr_beat,
    output logic      tr_eq_valid,
    output t2_beat_t  tr_eq_beat,
    output tr_sts_t   tr_sup_sts
);

  localparam int unsigned OUTS = T2_PER_BEAT + 1;
  localparam int unsigned HISTORY = 5;
  localparam int unsigned FARROW_STAGES = 8;
  localparam int unsigned SIDE_STAGES = 4 + FARROW_STAGES;
  localparam int unsigned ERR_W = 27;
  localparam int unsigned CNT_W = $clog2(T2_PER_BEAT + 2);

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [DIDX_W-1:0] didx;
    logic marker;
    logic fade;
  } beat_side_t;

  typedef struct packed {
    beat_side_t side;
    cplx_t [SMP_PER_BEAT-1:0] y;
    cplx_t [SMP_PER_BEAT-1:0] x;
  } beat_t;

  typedef struct packed {
    beat_side_t next;
    beat_side_t first;
  } win_side_t;

  typedef struct packed {
    logic centre;
    logic next;
    logic marker;
    logic [SIDX_W-1:0] sidx;
    logic [MU_W-1:0] mu;
  } out_meta_t;

  typedef struct packed {
    logic centre;
    logic fade;
    logic [TAG_W-1:0] tag;
    logic [DIDX_W-1:0] didx;
    logic [SIDX_W-1:0] sidx;
    logic [MU_W-1:0] mu;
    cplx_t y;
    cplx_t x;
  } body_t;

  typedef struct packed {
    logic  slip;
    logic  marker;
    body_t body;
  } slot_t;

  logic [NCO_W-1:0] step_nominal_q;
  logic [18:0] step_recip_q;
  logic [4:0] lw_shift_q;
  logic flush;
  logic beat_en;
  logic core_en;

  cplx_t [SMP_PER_BEAT-1:0] pol_y;
  logic aaf_live;
  cplx_t [SMP_PER_BEAT-1:0] aaf_x, aaf_y;
  smp_side_t aaf_side;
  beat_t beat_in;
  beat_t [HISTORY-1:0] history;
  logic [1:0] history_live;
  logic win_live;

  logic [NCO_W-1:0] loop_pos_neg_phase;
  logic [NCO_W+3:0] loop_pos_advance;
  logic loop_long_qualify;
  logic [TAG_W-1:0] loop_long_tag;
  logic [NCO_W-1:0] loop_sts_step;
  logic [15:0] loop_sts_ted_power;
  logic long_loop_usable;
  logic [NCO_W-1:0] long_loop_step;
  logic long_sts_valid;
  logic [NCO_W-1:0] long_sts_step;

  logic pos_live_p3;
  logic [4:0] pos_count_p3;
  logic pos_centre_p3;
  logic [OUTS-1:0][3:0] pos_base_p3;
  logic [OUTS-1:0][MU_W-1:0] pos_mu_p3;

  win_side_t [SIDE_STAGES-1:0] side_pipe;
  logic last_has_next;
  logic [OUTS-1:0] mark_p4;
  out_meta_t [FARROW_STAGES:0][OUTS-1:0] meta_pipe;
  logic [FARROW_STAGES:0][4:0] count_pipe;
  logic [FARROW_STAGES:0] centre_pipe;
  logic [FARROW_STAGES:0] live_pipe;

  logic [2*SMP_PER_BEAT-1:0][SMP_W*2-1:0] window_x, window_y;
  cplx_t [OUTS-1:0][3:0] tap_x_p4, tap_y_p4;
  cplx_t [OUTS-1:0] farrow_x, farrow_y;

  logic signed [ERR_W-1:0] ted_loop_error;
  logic ted_loop_fade;
  logic [TAG_W-1:0] ted_loop_tag;

  win_side_t side_f8;
  out_meta_t [OUTS-1:0] meta_f8;
  logic [OUTS-1:0][$bits(body_t)-1:0] gate_in_word;
  logic [OUTS-1:0] gate_in_marker;

  logic [CNT_W-1:0] gate_repack_count;
  logic [OUTS-1:0][$bits(body_t)-1:0] gate_repack_word;
  logic [OUTS-1:0] gate_repack_marker;
  logic [OUTS-1:0] gate_repack_slip;
  // observed by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic gate_sts_slip_start;
  logic [$clog2(3*T2_PER_BEAT+1)-1:0] repack_fill;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [31:0] gate_sts_slip_count;
  logic [OUTS-1:0][$bits(slot_t)-1:0] repack_in_word;

  logic repack_out_valid;
  logic [T2_PER_BEAT-1:0][$bits(slot_t)-1:0] repack_out_word;
  logic repack_full;
  fade_t fade_out_q;
  slot_t [T2_PER_BEAT-1:0] out_slot;
  logic [T2_PER_BEAT-1:0] out_marker, out_fade;

  // fade window and flush registered at the unit input
  fade_t sup_tr_fade_q;
  logic  sup_tr_flush_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sup_tr_fade_q  <= '0;
      sup_tr_flush_q <= 1'b0;
    end else begin
      sup_tr_fade_q  <= sup_tr_fade;
      sup_tr_flush_q <= sup_tr_ctl.flush;
    end
  end

  assign flush   = sup_tr_flush_q;
  assign beat_en = pol_tr_valid && !flush;
  assign core_en = beat_en && aaf_live;

  // the static fields are copied every clock to start their paths at a local
  // flop. The gain shifts are tunables and go to the loop from the port.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_nominal_q <= '0;
      step_recip_q <= '0;
      lw_shift_q <= '0;
    end else begin
      step_nominal_q <= csr_tr_cfg.step_nominal;
      step_recip_q <= csr_tr_cfg.step_recip;
      lw_shift_q <= csr_tr_cfg.lw_shift;
    end
  end

  // anti-alias filter, y cleared in single polarization modes
  assign pol_y = (csr_tr_mode == MODE_DP_BPSK || csr_tr_mode == MODE_DP_QPSK) ? pol_tr_beat.y : '0;

  nsy_tr_aaf u_aaf (
      .clk             (clk),
      .rst_n           (rst_n),
      .beat_en         (beat_en),
      .flush           (flush),
      .cfg_step_nominal(step_nominal_q),
      .in_x            (pol_tr_beat.x),
      .in_y            (pol_y),
      .in_side         (pol_tr_beat.side),
      .aaf_live        (aaf_live),
      .aaf_x           (aaf_x),
      .aaf_y           (aaf_y),
      .aaf_side        (aaf_side)
  );

  // filtered beat entering the loop
  always_comb begin
    beat_in.x = aaf_x;
    beat_in.y = aaf_y;
    beat_in.side.tag = aaf_side.tag;
    beat_in.side.didx = aaf_side.didx;
    beat_in.side.marker = aaf_side.marker;
    beat_in.side.fade = aaf_side.fade || tag_in_fade(sup_tr_fade_q, aaf_side.tag);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_live <= '0;
    end else if (flush) begin
      history_live <= '0;
    end else if (core_en) begin
      history_live <= {history_live[0], 1'b1};
    end
  end

  always_ff @(posedge clk) begin
    if (core_en) begin
      history[0] <= beat_in;
      for (int i = 1; i < HISTORY; i++) begin
        history[i] <= history[i-1];
      end
    end
  end

  assign win_live = history_live[1];

  // loop filter and nco
  nsy_tr_loop #(
      .ERR_W(ERR_W)
  ) u_loop (
      .clk               (clk),
      .rst_n             (rst_n),
      .beat_en           (core_en),
      .flush             (flush),
      .cfg_step_nominal  (step_nominal_q),
      .cfg_kp_acq        (csr_tr_cfg.kp_acq),
      .cfg_ki_acq        (csr_tr_cfg.ki_acq),
      .cfg_kp_trk        (csr_tr_cfg.kp_trk),
      .cfg_ki_trk        (csr_tr_cfg.ki_trk),
      .ctl_track         (sup_tr_ctl.track),
      .ctl_holdover      (sup_tr_ctl.holdover),
      .win_live          (win_live),
      .ted_loop_error    (ted_loop_error),
      .ted_loop_fade     (ted_loop_fade),
      .ted_loop_tag      (ted_loop_tag),
      .long_loop_usable  (long_loop_usable),
      .long_loop_step    (long_loop_step),
      .loop_pos_neg_phase(loop_pos_neg_phase),
      .loop_pos_advance  (loop_pos_advance),
      .loop_long_qualify (loop_long_qualify),
      .loop_long_tag     (loop_long_tag),
      .loop_sts_step     (loop_sts_step),
      .loop_sts_ted_power(loop_sts_ted_power)
  );

  nsy_tr_long u_long (
      .clk              (clk),
      .rst_n            (rst_n),
      .beat_en          (core_en),
      .flush            (flush),
      .cfg_lw_shift     (lw_shift_q),
      .fade_active      (sup_tr_fade_q.active),
      .fade_onset       (sup_tr_fade_q.onset),
      .loop_long_advance(loop_pos_advance),
      .loop_long_qualify(loop_long_qualify),
      .loop_long_tag    (loop_long_tag),
      .long_loop_usable (long_loop_usable),
      .long_loop_step   (long_loop_step),
      .long_sts_valid   (long_sts_valid),
      .long_sts_step    (long_sts_step)
  );

  // output positions
  nsy_tr_pos #(
      .OUTS(OUTS)
  ) u_pos (
      .clk              (clk),
      .rst_n            (rst_n),
      .beat_en          (core_en),
      .flush            (flush),
      .cfg_step_recip   (step_recip_q),
      .win_live         (win_live),
      .nco_pos_neg_phase(loop_pos_neg_phase),
      .nco_pos_advance  (loop_pos_advance),
      .pos_live_p3      (pos_live_p3),
      .pos_count_p3     (pos_count_p3),
      .pos_centre_p3    (pos_centre_p3),
      .pos_base_p3      (pos_base_p3),
      .pos_mu_p3        (pos_mu_p3)
  );

  // window sideband, captured with the window and delayed to the gate
  always_ff @(posedge clk) begin
    if (core_en) begin
      side_pipe[0].first <= history[1].side;
      side_pipe[0].next  <= history[0].side;
      for (int i = 1; i < SIDE_STAGES; i++) begin
        side_pipe[i] <= side_pipe[i-1];
      end
    end
  end

  // input beat markers go to the first output based in that beat
  always_comb begin
    for (int k = 0; k < OUTS; k++) begin
      mark_p4[k] = 1'b0;
      if (5'(k) < pos_count_p3) begin
        if (k == 0 && pos_base_p3[0] != 4'hf && side_pipe[2].first.marker && !last_has_next) begin
          mark_p4[k] = 1'b1;
        end
        if (pos_base_p3[k] == 4'hf && (k == 0 || pos_base_p3[(k==0)?0:k-1] != 4'hf) &&
            side_pipe[2].next.marker) begin
          mark_p4[k] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_has_next <= 1'b0;
    end else if (flush) begin
      last_has_next <= 1'b0;
    end else if (core_en && pos_live_p3) begin
      last_has_next <= pos_count_p3 != '0 && pos_base_p3[pos_count_p3-5'd1] == 4'hf;
    end
  end

  // per-output fields, delayed alongside the interpolators
  always_ff @(posedge clk) begin
    if (core_en) begin
      for (int k = 0; k < OUTS; k++) begin
        meta_pipe[0][k].centre <= pos_centre_p3 ^ k[0];
        meta_pipe[0][k].next <= pos_base_p3[k] == 4'hf;
        meta_pipe[0][k].marker <= mark_p4[k];
        meta_pipe[0][k].sidx <= SIDX_W'(pos_base_p3[k] + 4'd1);
        meta_pipe[0][k].mu <= pos_mu_p3[k];
      end
      count_pipe[0]  <= pos_count_p3;
      centre_pipe[0] <= pos_centre_p3;
      for (int i = 1; i <= FARROW_STAGES; i++) begin
        meta_pipe[i]   <= meta_pipe[i-1];
        count_pipe[i]  <= count_pipe[i-1];
        centre_pipe[i] <= centre_pipe[i-1];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i <= FARROW_STAGES; i++) live_pipe[i] <= 1'b0;
    end else if (flush) begin
      for (int i = 0; i <= FARROW_STAGES; i++) live_pipe[i] <= 1'b0;
    end else if (core_en) begin
      live_pipe[0] <= pos_live_p3;
      for (int i = 1; i <= FARROW_STAGES; i++) live_pipe[i] <= live_pipe[i-1];
    end
  end

  // tap select from the 32-sample window
  assign window_x = {history[3].x, history[4].x};
  assign window_y = {history[3].y, history[4].y};

  always_ff @(posedge clk) begin
    if (core_en) begin
      for (int k = 0; k < OUTS; k++) begin
        for (int t = 0; t < 4; t++) begin
          tap_x_p4[k][t] <= window_x[5'(pos_base_p3[k])+5'(t)];
          tap_y_p4[k][t] <= window_y[5'(pos_base_p3[k])+5'(t)];
        end
      end
    end
  end

  // interpolators
  for (genvar k = 0; k < OUTS; k++) begin : g_out
    nsy_tr_farrow u_farrow_x_re (
        .clk    (clk),
        .beat_en(core_en),
        .tap_m  (tap_x_p4[k][0].re),
        .tap_0  (tap_x_p4[k][1].re),
        .tap_1  (tap_x_p4[k][2].re),
        .tap_2  (tap_x_p4[k][3].re),
        .mu     (meta_pipe[0][k].mu),
        .sample (farrow_x[k].re)
    );
    nsy_tr_farrow u_farrow_x_im (
        .clk    (clk),
        .beat_en(core_en),
        .tap_m  (tap_x_p4[k][0].im),
        .tap_0  (tap_x_p4[k][1].im),
        .tap_1  (tap_x_p4[k][2].im),
        .tap_2  (tap_x_p4[k][3].im),
        .mu     (meta_pipe[0][k].mu),
        .sample (farrow_x[k].im)
    );
    nsy_tr_farrow u_farrow_y_re (
        .clk    (clk),
        .beat_en(core_en),
        .tap_m  (tap_y_p4[k][0].re),
        .tap_0  (tap_y_p4[k][1].re),
        .tap_1  (tap_y_p4[k][2].re),
        .tap_2  (tap_y_p4[k][3].re),
        .mu     (meta_pipe[0][k].mu),
        .sample (farrow_y[k].re)
    );
    nsy_tr_farrow u_farrow_y_im (
        .clk    (clk),
        .beat_en(core_en),
        .tap_m  (tap_y_p4[k][0].im),
        .tap_0  (tap_y_p4[k][1].im),
        .tap_1  (tap_y_p4[k][2].im),
        .tap_2  (tap_y_p4[k][3].im),
        .mu     (meta_pipe[0][k].mu),
        .sample (farrow_y[k].im)
    );
  end

  assign side_f8 = side_pipe[SIDE_STAGES-1];
  assign meta_f8 = meta_pipe[FARROW_STAGES];

  // timing error detector
  nsy_tr_ted #(
      .OUTS (OUTS),
      .ERR_W(ERR_W)
  ) u_ted (
      .clk              (clk),
      .rst_n            (rst_n),
      .beat_en          (core_en),
      .flush            (flush),
      .farrow_ted_live  (live_pipe[FARROW_STAGES]),
      .farrow_ted_count (count_pipe[FARROW_STAGES]),
      .farrow_ted_centre(centre_pipe[FARROW_STAGES]),
      .farrow_ted_fade  (side_f8.first.fade || side_f8.next.fade),
      .farrow_ted_tag   (side_f8.next.tag),
      .farrow_ted_x     (farrow_x),
      .farrow_ted_y     (farrow_y),
      .ted_loop_error   (ted_loop_error),
      .ted_loop_fade    (ted_loop_fade),
      .ted_loop_tag     (ted_loop_tag)
  );

  // output slots
  always_comb begin
    for (int k = 0; k < OUTS; k++) begin
      body_t body;
      body.centre = meta_f8[k].centre;
      body.fade = meta_f8[k].next ? side_f8.next.fade : side_f8.first.fade;
      body.tag = meta_f8[k].next ? side_f8.next.tag : side_f8.first.tag;
      body.didx = meta_f8[k].next ? side_f8.next.didx : side_f8.first.didx;
      body.sidx = meta_f8[k].sidx;
      body.mu = meta_f8[k].mu;
      body.x = farrow_x[k];
      body.y = farrow_y[k];
      gate_in_word[k] = body;
      gate_in_marker[k] = meta_f8[k].marker;
    end
  end

  nsy_tr_gate #(
      .LANES (T2_PER_BEAT),
      .WORD_W($bits(body_t))
  ) u_gate (
      .clk        (clk),
      .rst_n      (rst_n),
      .beat_en    (core_en),
      .flush      (flush),
      .in_live    (live_pipe[FARROW_STAGES]),
      .in_count   (count_pipe[FARROW_STAGES]),
      .in_word    (gate_in_word),
      .in_marker  (gate_in_marker),
      .repack_full(repack_full),
      .defer      (fsy_tr_defer),
      .out_count  (gate_repack_count),
      .out_word   (gate_repack_word),
      .out_marker (gate_repack_marker),
      .out_slip   (gate_repack_slip),
      .slip_start (gate_sts_slip_start),
      .slip_count (gate_sts_slip_count)
  );

  always_comb begin
    for (int k = 0; k < OUTS; k++) begin
      slot_t slot;
      slot.slip = gate_repack_slip[k];
      slot.marker = gate_repack_marker[k];
      slot.body = gate_repack_word[k];
      repack_in_word[k] = slot;
    end
  end

  nsy_tr_repack #(
      .LANES (T2_PER_BEAT),
      .WORD_W($bits(slot_t))
  ) u_repack (
      .clk      (clk),
      .rst_n    (rst_n),
      .beat_en  (core_en),
      .flush    (flush),
      .in_count (gate_repack_count),
      .in_word  (repack_in_word),
      .out_valid(repack_out_valid),
      .out_word (repack_out_word),
      .fill     (repack_fill),
      .full     (repack_full)
  );

  // fade as seen on the emitting beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fade_out_q <= '0;
    end else if (core_en) begin
      fade_out_q <= sup_tr_fade_q;
    end
  end

  // output beat
  always_comb begin
    for (int i = 0; i < T2_PER_BEAT; i++) begin
      out_slot[i]   = repack_out_word[i];
      out_marker[i] = out_slot[i].marker;
      out_fade[i]   = out_slot[i].body.fade;
    end
  end

  always_comb begin
    for (int i = 0; i < T2_PER_BEAT; i++) begin
      tr_eq_beat.x[i] = out_slot[i].body.x;
      tr_eq_beat.y[i] = out_slot[i].body.y;
    end
    tr_eq_beat.side.fade = (|out_fade) || tag_in_fade(fade_out_q, out_slot[0].body.tag);
    tr_eq_beat.side.marker = |out_marker;
    tr_eq_beat.side.slip = out_slot[0].slip;
    tr_eq_beat.side.erase = '0;
    tr_eq_beat.side.tag = out_slot[0].body.tag;
    tr_eq_beat.side.didx = out_slot[0].body.didx;
    tr_eq_beat.side.sidx = out_slot[0].body.sidx;
    tr_eq_beat.side.mu = out_slot[0].body.mu;
  end

  assign tr_eq_valid = repack_out_valid;

  // status
  always_comb begin
    tr_sup_sts.step = loop_sts_step;
    tr_sup_sts.step_long = long_sts_step;
    tr_sup_sts.step_long_valid = long_sts_valid;
    tr_sup_sts.ted_power = loop_sts_ted_power;
    tr_sup_sts.slip = repack_out_valid && out_slot[0].slip;
    tr_sup_sts.slip_count = gate_sts_slip_count;
    tr_sup_sts.full = repack_full;
  end

endmodule
