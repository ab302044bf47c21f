module nsy_cfe
  import nsy_pkg::*;
(
    input  logic          clk,
    input  logic          rst_n,
    input  mode_e         csr_cfe_mode,
    input  cfe_cfg_t      csr_cfe_cfg,
    input  cfe_ctl_t      sup_cfe_ctl,
    input  fade_t         sup_cfe_fade,
    input  logic          eq_cfe_valid,
    input  sym_beat_t     eq_cfe_beat,
    input  logic          eq_cfe_exchange,
    input  logic          eq_cfe_reload,
    output logic          cfe_cpe_valid,
    output sym_beat_t     cfe_cpe_beat,
    output logic          cfe_cpe_exchange,
    output logic          cfe_cpe_reload,
    output cfe_eq_phase_t cfe_eq_phase,
    output cfe_sts_t      cfe_sup_sts
);

  localparam int unsigned FREQ_W = 40;
  localparam int unsigned FRAC_W = FREQ_W - NCO_W;
  localparam int unsigned SCALE_W = 20;
  localparam int unsigned LUT_PHASE_W = 10;
  localparam int unsigned COUNT_W = 6;
  localparam int unsigned PHASE_AGE = 3;
  localparam int unsigned ROT_AGE = 5;
  localparam int unsigned OUT_AGE = 9;
  localparam int unsigned POWER_AGE = 9;
  localparam int unsigned SUM_AGE = 11;
  localparam int unsigned CORDIC_STAGES = 9;
  // both angles are ready at stage 20, the sum magnitudes are compared at stage 13
  localparam int unsigned ANGLE_ITER = 14;
  localparam int unsigned SELECT_STAGES = 8;
  localparam int unsigned ANGLE_W = 18;
  localparam int unsigned ESTIMATE_W = ANGLE_W + 3;
  localparam logic [NCO_W:0] PHASE_ROUND = 33'd32768;
  localparam logic [NCO_W-1:0] LUT_ROUND = 32'd2097152;

  logic beat_en;
  logic sup_cfe_flush_q;
  logic flush;
  logic mode_qpsk;
  logic mode_dp;
  logic [COUNT_W-1:0] count_q;

  logic fade_in;
  sym_beat_t beat_a0;
  logic marker_a0;
  logic excluded_a0;
  logic loop_en_a0;
  logic track_a0;
  logic [NCO_W-1:0] front_step_a0;
  logic [SCALE_W-1:0] front_scale_a0;

  sym_beat_t beat_a1;
  logic marker_a1;
  logic track_a1;
  logic signed [16:0] step_low_operand;
  logic signed [15:0] step_high_operand;
  logic signed [SCALE_W:0] scale_operand;
  logic [37:0] step_low_a1;
  logic signed [36:0] step_high_a1;

  logic signed [FREQ_W-1:0] update_term;
  logic signed [FREQ_W-1:0] marker_high;
  logic signed [FREQ_W-1:0] marker_low;
  logic signed [FREQ_W-1:0] marker_round;
  logic signed [FREQ_W-1:0] marker_term;
  logic signed [FREQ_W-1:0] freq_q;
  logic signed [FREQ_W-1:0] freq_sum;
  logic signed [FREQ_W-1:0] freq_next;
  logic locked_q;
  logic [15:0] variance_q;
  sym_beat_t beat_a2;
  logic [NCO_W-1:0] freq_a2;

  logic [NCO_W-1:0] theta_q;
  logic [NCO_W-1:0] slip_advance;
  logic [NCO_W-1:0] multiple[SYM_PER_BEAT];
  logic [NCO_W-1:0] phase_sum[SYM_PER_BEAT];
  logic [LUT_PHASE_W-1:0] phase_a3[SYM_PER_BEAT];
  cplx_t [SYM_PER_BEAT-1:0] x_a3;
  cplx_t [SYM_PER_BEAT-1:0] y_a3;
  // rounded to the upper 16 bits, modulo 2^16
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NCO_W:0] eq_phase_round;
  logic [NCO_W:0] eq_step_round;
  /* verilator lint_on UNUSEDSIGNAL */

  sym_side_t side_q[PHASE_AGE:OUT_AGE];
  logic [NCO_W-1:0] freq_q_age[PHASE_AGE:OUT_AGE];
  logic [PHASE_W-1:0] eq_phase_q[PHASE_AGE:OUT_AGE];
  logic [PHASE_W-1:0] eq_step_q[PHASE_AGE:OUT_AGE];
  logic locked_q_age[PHASE_AGE:OUT_AGE];
  logic [15:0] variance_q_age[PHASE_AGE:OUT_AGE];

  cplx_t [SYM_PER_BEAT-1:0] rot_x;
  cplx_t [SYM_PER_BEAT-1:0] rot_y;
  cplx_t [SYM_PER_BEAT-1:0] out_x_q[ROT_AGE+1:OUT_AGE];
  cplx_t [SYM_PER_BEAT-1:0] out_y_q[ROT_AGE+1:OUT_AGE];
  sym_beat_t beat_a9;
  logic [OUT_AGE:0] exchange_q;
  logic [OUT_AGE:0] reload_q;

  logic excluded_q[1:SUM_AGE];
  logic slip_q[1:POWER_AGE];
  logic loop_en_q[1:SUM_AGE];

  logic close_valid;
  logic close_clean;
  logic close_loop_en;
  logic [3:0] close_win;
  logic signed [39:0] close_re;
  logic signed [39:0] close_im;
  logic signed [39:0] close_fine_re;
  logic signed [39:0] close_fine_im;
  logic [ANGLE_W-1:0] coarse_angle;
  logic [ANGLE_W-1:0] fine_angle;
  logic [39:0] coarse_magnitude;
  logic [39:0] fine_magnitude;
  logic fine_kept_q[SELECT_STAGES];
  logic signed [ANGLE_W-1:0] period_offset;
  logic signed [ESTIMATE_W-1:0] coarse_scaled;
  logic signed [ESTIMATE_W-1:0] tick_estimate;
  logic tick_valid_q[CORDIC_STAGES];
  logic tick_clean_q[CORDIC_STAGES];
  logic tick_loop_en_q[CORDIC_STAGES];
  logic [3:0] tick_win_q[CORDIC_STAGES];

  logic [4:0] gain_kf;
  logic [4:0] gain_kr;
  logic update_valid;
  logic update_locked;
  logic signed [FREQ_W-1:0] update_value;
  logic [15:0] update_variance;

  function automatic logic age_valid(input logic [COUNT_W-1:0] count,
                                     input logic [COUNT_W-1:0] age);
    return count > age;
  endfunction

  // flush registered at the unit input
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sup_cfe_flush_q <= 1'b0;
    end else begin
      sup_cfe_flush_q <= sup_cfe_ctl.flush;
    end
  end

  assign flush = sup_cfe_flush_q;
  assign beat_en = eq_cfe_valid && !flush;
  assign mode_qpsk = (csr_cfe_mode == MODE_SP_QPSK) || (csr_cfe_mode == MODE_DP_QPSK);
  assign mode_dp = (csr_cfe_mode == MODE_DP_BPSK) || (csr_cfe_mode == MODE_DP_QPSK);

  // accepted beats since flush
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (flush) begin
      count_q <= '0;
    end else if (beat_en && (count_q != '1)) begin
      count_q <= count_q + 1'b1;
    end
  end

  // input
  assign fade_in = eq_cfe_beat.side.fade || tag_in_fade(sup_cfe_fade, eq_cfe_beat.side.tag);

  always_ff @(posedge clk) begin
    if (beat_en) begin
      beat_a0 <= eq_cfe_beat;
      beat_a0.side.fade <= fade_in;
      marker_a0 <= eq_cfe_beat.side.marker;
      excluded_a0 <= fade_in || sup_cfe_ctl.holdover;
      loop_en_a0 <= sup_cfe_ctl.loop_en;
      track_a0 <= sup_cfe_ctl.track;
      front_step_a0 <= sup_cfe_ctl.front_step;
      front_scale_a0 <= csr_cfe_cfg.front_scale;
    end
  end

  // front step at the symbol rate
  assign step_low_operand = $signed({1'b0, front_step_a0[15:0]});
  assign step_high_operand = $signed(front_step_a0[31:16]);
  assign scale_operand = $signed({1'b0, front_scale_a0});

  always_ff @(posedge clk) begin
    if (beat_en) begin
      beat_a1 <= beat_a0;
      marker_a1 <= marker_a0 && age_valid(count_q, COUNT_W'(0));
      track_a1 <= track_a0;
      step_low_a1 <= $unsigned(38'(step_low_operand) * 38'(scale_operand));
      step_high_a1 <= 37'(step_high_operand) * 37'(scale_operand);
    end
  end

  // The rounded step g = rnd(high * 2^16 + low, 11) is high * 2^5 + (low >> 11)
  // plus bit 10 of low, so F takes its three terms and U in one carry-save sum.
  assign update_term = update_valid ? update_value : 40'sd0;
  assign marker_high = FREQ_W'(step_high_a1) <<< 13;
  assign marker_low = $signed(FREQ_W'(step_low_a1 >> 11) << FRAC_W);
  assign marker_round = $signed(FREQ_W'(step_low_a1[10]) << FRAC_W);
  assign marker_term = marker_a1 ? marker_high + marker_low + marker_round : 40'sd0;

  // frequency register, kept within the estimator range during pull-in so that no alias
  // can lock; in tracking it follows the carrier past the range edge
  assign freq_sum = freq_q + update_term - marker_term;

  always_comb begin
    freq_next = freq_sum;
    if (!track_a1 && mode_qpsk) begin
      freq_next = {{2{freq_sum[FREQ_W-3]}}, freq_sum[FREQ_W-3:0]};
    end else if (!track_a1) begin
      freq_next = {freq_sum[FREQ_W-2], freq_sum[FREQ_W-2:0]};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freq_q <= '0;
      locked_q <= 1'b0;
      variance_q <= '0;
    end else if (flush) begin
      freq_q <= '0;
      locked_q <= 1'b0;
      variance_q <= '0;
    end else if (beat_en && age_valid(count_q, COUNT_W'(1))) begin
      freq_q <= freq_next;
      if (update_valid) begin
        locked_q   <= locked_q || update_locked;
        variance_q <= update_variance;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat_en) begin
      beat_a2 <= beat_a1;
      freq_a2 <= freq_next[FREQ_W-1:FRAC_W];
    end
  end

  // symbol-0 phase recurrence, with the 8 symbols dropped ahead of a slip
  assign slip_advance   = beat_a2.side.slip ? (freq_a2 << 3) : '0;
  assign eq_phase_round = {1'b0, theta_q} + {1'b0, slip_advance} + PHASE_ROUND;
  assign eq_step_round  = {1'b0, freq_a2} + PHASE_ROUND;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      theta_q <= '0;
    end else if (flush) begin
      theta_q <= '0;
    end else if (beat_en && age_valid(count_q, COUNT_W'(2))) begin
      theta_q <= theta_q + slip_advance + (freq_a2 << 3);
    end
  end

  // lane phases, theta plus at most two shifted copies of f
  assign multiple[0] = '0;
  assign multiple[1] = freq_a2;
  assign multiple[2] = freq_a2 << 1;
  assign multiple[3] = (freq_a2 << 1) + freq_a2;
  assign multiple[4] = freq_a2 << 2;
  assign multiple[5] = (freq_a2 << 2) + freq_a2;
  assign multiple[6] = (freq_a2 << 2) + (freq_a2 << 1);
  assign multiple[7] = (freq_a2 << 3) - freq_a2;

  for (genvar lane = 0; lane < SYM_PER_BEAT; lane++) begin : g_phase
    assign phase_sum[lane] = theta_q + slip_advance + LUT_ROUND + multiple[lane];

    always_ff @(posedge clk) begin
      if (beat_en) begin
        phase_a3[lane] <= phase_sum[lane][NCO_W-1:NCO_W-LUT_PHASE_W];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat_en) begin
      x_a3 <= beat_a2.x;
      y_a3 <= beat_a2.y;
      side_q[PHASE_AGE] <= beat_a2.side;
      freq_q_age[PHASE_AGE] <= freq_a2;
      eq_phase_q[PHASE_AGE] <= eq_phase_round[NCO_W-1:PHASE_W];
      eq_step_q[PHASE_AGE] <= eq_step_round[NCO_W-1:PHASE_W];
      locked_q_age[PHASE_AGE] <= locked_q;
      variance_q_age[PHASE_AGE] <= variance_q;
      for (int unsigned age = PHASE_AGE + 1; age <= OUT_AGE; age++) begin
        side_q[age] <= side_q[age-1];
        freq_q_age[age] <= freq_q_age[age-1];
        eq_phase_q[age] <= eq_phase_q[age-1];
        eq_step_q[age] <= eq_step_q[age-1];
        locked_q_age[age] <= locked_q_age[age-1];
        variance_q_age[age] <= variance_q_age[age-1];
      end
    end
  end

  // derotation
  for (genvar lane = 0; lane < SYM_PER_BEAT; lane++) begin : g_rot
    nsy_rot #(
        .COMPACT(1'b1)
    ) u_rot_x (
        .clk      (clk),
        .beat_en  (beat_en),
        .rot_phase(phase_a3[lane]),
        .rot_sym  (x_a3[lane]),
        .rot_out  (rot_x[lane])
    );

    nsy_rot #(
        .COMPACT(1'b1)
    ) u_rot_y (
        .clk      (clk),
        .beat_en  (beat_en),
        .rot_phase(phase_a3[lane]),
        .rot_sym  (y_a3[lane]),
        .rot_out  (rot_y[lane])
    );
  end

  // The estimator takes the symbols at stage 5, and the output waits four more
  // beats so that the unit latency stays at the 9 beats nsy_eq and nsy_fsy count.
  always_ff @(posedge clk) begin
    if (beat_en) begin
      out_x_q[ROT_AGE+1] <= rot_x;
      out_y_q[ROT_AGE+1] <= rot_y;
      for (int unsigned age = ROT_AGE + 2; age <= OUT_AGE; age++) begin
        out_x_q[age] <= out_x_q[age-1];
        out_y_q[age] <= out_y_q[age-1];
      end
    end
  end

  always_comb begin
    beat_a9.x = out_x_q[OUT_AGE];
    beat_a9.y = out_y_q[OUT_AGE];
    beat_a9.side = side_q[OUT_AGE];
  end

  // output
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfe_cpe_valid <= 1'b0;
    end else begin
      cfe_cpe_valid <= beat_en && age_valid(count_q, COUNT_W'(OUT_AGE - 1));
    end
  end

  assign cfe_cpe_beat = beat_a9;

  // stream exchange and reload marks with their beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exchange_q <= '0;
      reload_q   <= '0;
    end else if (flush) begin
      exchange_q <= '0;
      reload_q   <= '0;
    end else if (beat_en) begin
      exchange_q <= {exchange_q[OUT_AGE-1:0], eq_cfe_exchange};
      reload_q   <= {reload_q[OUT_AGE-1:0], eq_cfe_reload};
    end
  end

  assign cfe_cpe_reload = reload_q[OUT_AGE];

  assign cfe_cpe_exchange = exchange_q[OUT_AGE];

  assign cfe_eq_phase.valid = cfe_cpe_valid;
  assign cfe_eq_phase.phase = eq_phase_q[OUT_AGE];
  assign cfe_eq_phase.step = eq_step_q[OUT_AGE];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfe_sup_sts <= '0;
    end else if (flush) begin
      cfe_sup_sts <= '0;
    end else if (beat_en && age_valid(count_q, COUNT_W'(OUT_AGE - 1))) begin
      cfe_sup_sts.freq <= $signed(freq_q_age[OUT_AGE-1]);
      cfe_sup_sts.freq_valid <= locked_q_age[OUT_AGE-1];
      cfe_sup_sts.variance <= variance_q_age[OUT_AGE-1];
    end
  end

  // estimator flags by age
  always_ff @(posedge clk) begin
    if (beat_en) begin
      excluded_q[1] <= excluded_a0;
      loop_en_q[1]  <= loop_en_a0;
      for (int unsigned age = 2; age <= SUM_AGE; age++) begin
        excluded_q[age] <= excluded_q[age-1];
        loop_en_q[age]  <= loop_en_q[age-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat_en) begin
      slip_q[1] <= beat_a0.side.slip;
      for (int unsigned age = 2; age <= POWER_AGE; age++) begin
        slip_q[age] <= slip_q[age-1];
      end
    end
  end

  nsy_cfe_est u_est (
      .clk           (clk),
      .rst_n         (rst_n),
      .beat_en       (beat_en),
      .flush         (flush),
      .mode_qpsk     (mode_qpsk),
      .mode_dp       (mode_dp),
      .win_log2      (csr_cfe_cfg.win_log2),
      .est_x         (rot_x),
      .est_y         (rot_y),
      .power_valid   (age_valid(count_q, COUNT_W'(POWER_AGE))),
      .power_slip    (slip_q[POWER_AGE] || exchange_q[POWER_AGE]),
      .power_excluded(excluded_q[POWER_AGE]),
      .sum_valid     (age_valid(count_q, COUNT_W'(SUM_AGE))),
      .sum_excluded  (excluded_q[SUM_AGE]),
      .sum_loop_en   (loop_en_q[SUM_AGE]),
      .close_valid   (close_valid),
      .close_clean   (close_clean),
      .close_loop_en (close_loop_en),
      .close_win     (close_win),
      .close_re      (close_re),
      .close_im      (close_im),
      .close_fine_re (close_fine_re),
      .close_fine_im (close_fine_im)
  );

  // window angles
  nsy_cordic #(
      .IN_W   (40),
      .ANG_W  (ANGLE_W),
      .ITER   (ANGLE_ITER),
      .COMPACT(1'b1)
  ) u_cordic_coarse (
      .clk      (clk),
      .beat_en  (beat_en),
      .vec_re   (close_re),
      .vec_im   (close_im),
      .vec_angle(coarse_angle)
  );

  nsy_cordic #(
      .IN_W   (40),
      .ANG_W  (ANGLE_W),
      .ITER   (ANGLE_ITER),
      .COMPACT(1'b1)
  ) u_cordic_fine (
      .clk      (clk),
      .beat_en  (beat_en),
      .vec_re   (close_fine_re),
      .vec_im   (close_fine_im),
      .vec_angle(fine_angle)
  );

  // The one-beat products lose coherence under fast phase noise (low symbol rates),
  // so the fine angle is used only while its sum keeps half the coarse magnitude.
  assign coarse_magnitude = $unsigned(
      close_re[39] ? ~close_re : close_re
  ) | $unsigned(
      close_im[39] ? ~close_im : close_im
  );
  assign fine_magnitude = $unsigned(
      close_fine_re[39] ? ~close_fine_re : close_fine_re
  ) | $unsigned(
      close_fine_im[39] ? ~close_fine_im : close_fine_im
  );

  always_ff @(posedge clk) begin
    if (beat_en) begin
      fine_kept_q[0] <= fine_magnitude >= (coarse_magnitude >> 1);
      for (int unsigned stage = 1; stage < SELECT_STAGES; stage++) begin
        fine_kept_q[stage] <= fine_kept_q[stage-1];
      end
    end
  end

  // The fine angle repeats every 1/(8M) cycles per symbol, so the coarse angle
  // picks the period nearest to it.
  assign coarse_scaled = ESTIMATE_W'($signed(coarse_angle)) <<< 3;
  assign period_offset = $signed(fine_angle - coarse_scaled[ANGLE_W-1:0]);

  always_ff @(posedge clk) begin
    if (beat_en) begin
      tick_estimate <= fine_kept_q[SELECT_STAGES-1] ? coarse_scaled + ESTIMATE_W'(period_offset)
          : coarse_scaled;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned stage = 0; stage < CORDIC_STAGES; stage++) begin
        tick_valid_q[stage] <= 1'b0;
      end
    end else if (flush) begin
      for (int unsigned stage = 0; stage < CORDIC_STAGES; stage++) begin
        tick_valid_q[stage] <= 1'b0;
      end
    end else if (beat_en) begin
      tick_valid_q[0] <= close_valid;
      for (int unsigned stage = 1; stage < CORDIC_STAGES; stage++) begin
        tick_valid_q[stage] <= tick_valid_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat_en) begin
      tick_clean_q[0]   <= close_clean;
      tick_loop_en_q[0] <= close_loop_en;
      tick_win_q[0]     <= close_win;
      for (int unsigned stage = 1; stage < CORDIC_STAGES; stage++) begin
        tick_clean_q[stage]   <= tick_clean_q[stage-1];
        tick_loop_en_q[stage] <= tick_loop_en_q[stage-1];
        tick_win_q[stage]     <= tick_win_q[stage-1];
      end
    end
  end

  // loop filter
  assign gain_kf = sup_cfe_ctl.track ? csr_cfe_cfg.kf_trk : csr_cfe_cfg.kf_acq;
  assign gain_kr = sup_cfe_ctl.track ? csr_cfe_cfg.kr_trk : csr_cfe_cfg.kr_acq;

  nsy_cfe_loop u_loop (
      .clk            (clk),
      .rst_n          (rst_n),
      .beat_en        (beat_en),
      .flush          (flush),
      .mode_qpsk      (mode_qpsk),
      .lpf_shift      (csr_cfe_cfg.lpf_shift),
      .kf             (gain_kf),
      .kr             (gain_kr),
      .track          (sup_cfe_ctl.track),
      .tick_valid     (tick_valid_q[CORDIC_STAGES-1]),
      .tick_clean     (tick_clean_q[CORDIC_STAGES-1]),
      .tick_loop_en   (tick_loop_en_q[CORDIC_STAGES-1]),
      .tick_win_log2  (tick_win_q[CORDIC_STAGES-1]),
      .tick_estimate  (tick_estimate),
      .update_valid   (update_valid),
      .update_locked  (update_locked),
      .update_value   (update_value),
      .update_variance(update_variance)
  );

endmodule
