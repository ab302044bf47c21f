module nsy_fsy
  import nsy_pkg::*;
(
    input  logic            clk,
    input  logic            rst_n,
    input  mode_e           csr_fsy_mode,
    input  fsy_cfg_t        csr_fsy_cfg,
    input  fsy_ctl_t        sup_fsy_ctl,
    input  fade_t           sup_fsy_fade,
    input  logic            ain_fsy_valid,
    input  logic            cpe_fsy_valid,
    input  sym_beat_t       cpe_fsy_beat,
    input  logic            cpe_fsy_exchange,
    input  logic            cpe_fsy_reload,
    output logic            fsy_llr_valid,
    output frm_beat_t       fsy_llr_beat,
    output fsy_cpe_amb_t    fsy_cpe_amb,
    output fsy_cpe_timing_t fsy_cpe_timing,
    output fsy_cpe_ref_t    fsy_cpe_ref,
    output logic            fsy_tr_defer,
    output eq_map_t         fsy_eq_map,
    output fsy_sts_t        fsy_sup_sts
);

  localparam int unsigned DELAY = 7;
  localparam int unsigned SIDE_BACK = 8;
  localparam int unsigned METRIC_W = 8;
  localparam int unsigned A_ENDS = 14;
  localparam int unsigned B_ENDS = 14;
  localparam int unsigned CLEAN_RUN = 11;
  localparam int unsigned WARM_STEPS = 64;

  logic flush;
  logic beat_en;
  logic qpsk;
  logic dual;

  // configuration, flush, keep and coast fields registered at the unit input
  fsy_cfg_t csr_fsy_cfg_q;
  logic sup_fsy_flush_q;
  logic sup_fsy_keep_q;
  logic [31:0] sup_fsy_coast_rate_q;
  logic [2:0] sup_fsy_coast_shift_q;
  logic ain_fsy_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_fsy_cfg_q <= '0;
      sup_fsy_flush_q <= 1'b0;
      sup_fsy_keep_q <= 1'b0;
      sup_fsy_coast_rate_q <= '0;
      sup_fsy_coast_shift_q <= '0;
      ain_fsy_valid_q <= 1'b0;
    end else begin
      csr_fsy_cfg_q <= csr_fsy_cfg;
      sup_fsy_flush_q <= sup_fsy_ctl.flush;
      sup_fsy_keep_q <= sup_fsy_ctl.keep;
      sup_fsy_coast_rate_q <= sup_fsy_ctl.coast_rate;
      sup_fsy_coast_shift_q <= sup_fsy_ctl.coast_shift;
      ain_fsy_valid_q <= ain_fsy_valid;
    end
  end

  assign flush = sup_fsy_flush_q;
  assign beat_en = cpe_fsy_valid && !flush;
  assign qpsk = (csr_fsy_mode == MODE_SP_QPSK) || (csr_fsy_mode == MODE_DP_QPSK);
  assign dual = (csr_fsy_mode == MODE_DP_BPSK) || (csr_fsy_mode == MODE_DP_QPSK);

  // beat flags on acceptance
  logic in_fade;
  logic in_quiet;
  sym_beat_t in_beat;

  always_comb begin
    in_fade = cpe_fsy_beat.side.fade || tag_in_fade(sup_fsy_fade, cpe_fsy_beat.side.tag);
    in_quiet = in_fade || cpe_fsy_beat.side.slip || sup_fsy_ctl.hold;
    in_beat = cpe_fsy_beat;
    in_beat.side.fade = in_fade;
  end

  // beat count, clean run and warm-up
  logic [3:0] count_q;
  logic [3:0] run_q;
  logic [6:0] warm_count_q;
  logic [3:0] run_next;
  logic [6:0] warm_next;
  logic [3:0] clean_pipe_q;
  logic [3:0] warm_pipe_q;
  logic step_en;
  logic step_first;
  logic gap_take;
  logic free_open;
  logic out_en;

  assign run_next = in_quiet ? 4'd0 : ((run_q == 4'd15) ? run_q : run_q + 4'd1);
  assign warm_next = (run_next >= 4'(CLEAN_RUN) && warm_count_q != 7'(WARM_STEPS)) ?
      warm_count_q + 7'd1 : warm_count_q;
  assign step_en = beat_en && (count_q >= 4'd6);
  assign step_first = (count_q == 4'd6);
  // the beat of step 1 waits in stage 4 while five beats are in, whatever the input does
  assign gap_take = (count_q == 4'd5);
  // free coast steps only before any step can run, so the input valid never selects between them
  assign free_open = (count_q < 4'd6);
  assign out_en = (count_q >= 4'd8);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
      run_q <= '0;
      warm_count_q <= '0;
      clean_pipe_q <= '0;
      warm_pipe_q <= '0;
    end else if (flush) begin
      count_q <= '0;
      run_q <= '0;
      warm_count_q <= '0;
      clean_pipe_q <= '0;
      warm_pipe_q <= '0;
    end else if (beat_en) begin
      if (count_q != 4'd15) begin
        count_q <= count_q + 4'd1;
      end
      run_q <= run_next;
      warm_count_q <= warm_next;
      clean_pipe_q <= {clean_pipe_q[2:0], run_next >= 4'(CLEAN_RUN)};
      warm_pipe_q <= {warm_pipe_q[2:0], warm_next == 7'(WARM_STEPS)};
    end
  end

  // delay line, stage k holds beat n - k after beat n
  sym_beat_t [DELAY-1:0] delay_q;
  sym_side_t [SIDE_BACK-1:0] side_back_q;

  always_ff @(posedge clk) begin
    if (beat_en) begin
      delay_q[0] <= in_beat;
      for (int k = 1; k < DELAY; k++) begin
        delay_q[k] <= delay_q[k-1];
      end
      side_back_q[0] <= delay_q[DELAY-1].side;
      for (int k = 1; k < SIDE_BACK; k++) begin
        side_back_q[k] <= side_back_q[k-1];
      end
    end
  end

  // exchange and reload marks beside the delay line
  logic [DELAY-1:0] exchange_q;
  logic [DELAY-1:0] reload_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exchange_q <= '0;
      reload_q   <= '0;
    end else if (flush) begin
      exchange_q <= '0;
      reload_q   <= '0;
    end else if (beat_en) begin
      exchange_q <= {exchange_q[DELAY-2:0], dual && cpe_fsy_exchange};
      reload_q   <= {reload_q[DELAY-2:0], dual && cpe_fsy_reload};
    end
  end

  // correlators
  logic [A_ENDS-1:0][METRIC_W-1:0] corr_det_ax_s3;
  logic [A_ENDS-1:0][METRIC_W-1:0] corr_det_ay_s3;
  logic [A_ENDS-1:0][1:0] corr_det_qax_s3;
  logic [A_ENDS-1:0][1:0] corr_det_qay_s3;
  logic [B_ENDS-1:0][METRIC_W-1:0] corr_det_bx_s3;
  logic [B_ENDS-1:0][METRIC_W-1:0] corr_det_by_s3;
  logic [B_ENDS-1:0][1:0] corr_det_qbx_s3;
  logic [B_ENDS-1:0][1:0] corr_det_qby_s3;

  nsy_fsy_corr u_corr (
      .clk            (clk),
      .beat_en        (beat_en),
      .qpsk           (qpsk),
      .pattern_a      (csr_fsy_cfg_q.pattern_a),
      .pattern_b      (csr_fsy_cfg_q.pattern_b),
      .in_x           (in_beat.x),
      .in_y           (in_beat.y),
      .corr_det_ax_s3 (corr_det_ax_s3),
      .corr_det_ay_s3 (corr_det_ay_s3),
      .corr_det_qax_s3(corr_det_qax_s3),
      .corr_det_qay_s3(corr_det_qay_s3),
      .corr_det_bx_s3 (corr_det_bx_s3),
      .corr_det_by_s3 (corr_det_by_s3),
      .corr_det_qbx_s3(corr_det_qbx_s3),
      .corr_det_qby_s3(corr_det_qby_s3)
  );

  // detection
  logic det_fly_clean_s5;
  logic [SYM_PER_BEAT-1:0] det_fly_cand_s5;
  logic [SYM_PER_BEAT-1:0][METRIC_W-1:0] det_fly_metric_s5;
  logic [SYM_PER_BEAT-1:0][1:0] det_fly_qa_s5;
  logic [SYM_PER_BEAT-1:0] det_fly_sel_y_s5;
  logic [SYM_PER_BEAT-1:0] det_fly_b_found_s5;
  logic [SYM_PER_BEAT-1:0][2:0] det_fly_b_offset_s5;
  logic [SYM_PER_BEAT-1:0][1:0] det_fly_qb_s5;
  logic [SYM_PER_BEAT-1:0] det_fly_degen_s5;
  logic det_fly_best_valid_s5;
  logic [2:0] det_fly_best_lane_s5;
  logic [14:0] det_noise_acc;

  nsy_fsy_det u_det (
      .clk                  (clk),
      .rst_n                (rst_n),
      .flush                (flush),
      .beat_en              (beat_en),
      .qpsk                 (qpsk),
      .dual                 (dual),
      .thresh_mult          (csr_fsy_cfg_q.thresh_mult),
      .clean_s3             (clean_pipe_q[3]),
      .warm_s3              (warm_pipe_q[3]),
      .corr_det_ax_s3       (corr_det_ax_s3),
      .corr_det_ay_s3       (corr_det_ay_s3),
      .corr_det_qax_s3      (corr_det_qax_s3),
      .corr_det_qay_s3      (corr_det_qay_s3),
      .corr_det_bx_s3       (corr_det_bx_s3),
      .corr_det_by_s3       (corr_det_by_s3),
      .corr_det_qbx_s3      (corr_det_qbx_s3),
      .corr_det_qby_s3      (corr_det_qby_s3),
      .det_fly_clean_s5     (det_fly_clean_s5),
      .det_fly_cand_s5      (det_fly_cand_s5),
      .det_fly_metric_s5    (det_fly_metric_s5),
      .det_fly_qa_s5        (det_fly_qa_s5),
      .det_fly_sel_y_s5     (det_fly_sel_y_s5),
      .det_fly_b_found_s5   (det_fly_b_found_s5),
      .det_fly_b_offset_s5  (det_fly_b_offset_s5),
      .det_fly_qb_s5        (det_fly_qb_s5),
      .det_fly_degen_s5     (det_fly_degen_s5),
      .det_fly_best_valid_s5(det_fly_best_valid_s5),
      .det_fly_best_lane_s5 (det_fly_best_lane_s5),
      .det_noise_acc        (det_noise_acc)
  );

  // flywheel
  frm_side_t fly_out_frm;
  logic fly_out_coast;
  logic out_coast_q;
  logic out_llr_valid;
  frm_beat_t out_llr_beat;
  logic fly_out_free_valid;
  frm_side_t fly_out_free_frm;
  logic [STREAMS-1:0] fly_rep_bit;
  logic fly_rep_doubt;
  logic fly_rep_hold;
  logic fly_rep_degen;
  logic fly_rep_unpaired;
  logic fly_rep_reload;
  logic fly_rep_realign;
  logic out_rep_map_on;
  sym_beat_t out_rep_beat;
  logic fly_out_rot_on;
  logic fly_out_keep_erased;
  logic [STREAMS-1:0][1:0] fly_out_rot_quadrant;
  logic fly_out_map_on;
  logic fly_out_map_swap;
  logic signed [2:0] fly_out_map_offset;
  logic out_join_fade;
  cplx_t [SYM_PER_BEAT-1:0] out_join_x;
  cplx_t out_join_prev_x;

  nsy_fsy_fly u_fly (
      .clk                  (clk),
      .rst_n                (rst_n),
      .flush                (flush),
      .sup_fly_keep         (sup_fsy_keep_q),
      .sup_fly_coast_rate   (sup_fsy_coast_rate_q),
      .sup_fly_coast_shift  (sup_fsy_coast_shift_q),
      .ain_fly_valid        (ain_fsy_valid_q),
      .beat_en              (beat_en),
      .step_en              (step_en),
      .fsy_fly_step_first   (step_first),
      .fsy_fly_gap_take     (gap_take),
      .fsy_fly_free_open    (free_open),
      .qpsk                 (qpsk),
      .dual                 (dual),
      .frame_len            (csr_fsy_cfg_q.frame_len),
      .verify_win           (csr_fsy_cfg_q.verify_win),
      .pilots_on            (csr_fsy_cfg_q.pilots_on),
      .spacing              (csr_fsy_cfg_q.pilot_spacing),
      .miss_limit_cfg       (csr_fsy_cfg_q.miss_limit),
      .map_lead             (csr_fsy_cfg_q.map_lead),
      .det_fly_clean_s5     (det_fly_clean_s5),
      .det_fly_cand_s5      (det_fly_cand_s5),
      .det_fly_metric_s5    (det_fly_metric_s5),
      .det_fly_qa_s5        (det_fly_qa_s5),
      .det_fly_sel_y_s5     (det_fly_sel_y_s5),
      .det_fly_b_found_s5   (det_fly_b_found_s5),
      .det_fly_b_offset_s5  (det_fly_b_offset_s5),
      .det_fly_qb_s5        (det_fly_qb_s5),
      .det_fly_degen_s5     (det_fly_degen_s5),
      .det_fly_best_valid_s5(det_fly_best_valid_s5),
      .det_fly_best_lane_s5 (det_fly_best_lane_s5),
      .dly_fly_fade_prev    (out_join_fade),
      .dly_fly_fade         (delay_q[DELAY-1].side.fade),
      .dly_fly_reload       (reload_q[DELAY-1]),
      .dly_fly_slip         (delay_q[DELAY-1].side.slip),
      .dly_fly_slip_next    (delay_q[DELAY-2].side.slip),
      .dly_fly_side         (delay_q[DELAY-1].side),
      .dly_fly_tag_ahead    (delay_q[DELAY-3].side.tag),
      .dly_fly_sidx_ahead   (delay_q[DELAY-3].side.sidx),
      .dly_fly_mu_ahead     (delay_q[DELAY-3].side.mu[MU_W-1-:4]),
      .dly_fly_side_back7   (side_back_q[6]),
      .dly_fly_side_back8   (side_back_q[7]),
      .dly_fly_x_prev       (out_join_prev_x),
      .dly_fly_x_cur        (out_join_x),
      .dly_fly_x_next       (delay_q[DELAY-1].x[0]),
      .fly_out_frm          (fly_out_frm),
      .fly_out_coast        (fly_out_coast),
      .fly_out_free_valid   (fly_out_free_valid),
      .fly_out_free_frm     (fly_out_free_frm),
      .fly_rep_bit          (fly_rep_bit),
      .fly_rep_doubt        (fly_rep_doubt),
      .fly_rep_hold         (fly_rep_hold),
      .fly_rep_degen        (fly_rep_degen),
      .fly_rep_unpaired     (fly_rep_unpaired),
      .fly_rep_reload       (fly_rep_reload),
      .fly_rep_realign      (fly_rep_realign),
      .fsy_tr_defer         (fsy_tr_defer),
      .fly_out_rot_on       (fly_out_rot_on),
      .fly_out_keep_erased  (fly_out_keep_erased),
      .fly_out_rot_quadrant (fly_out_rot_quadrant),
      .fly_out_map_on       (fly_out_map_on),
      .fly_out_map_swap     (fly_out_map_swap),
      .fly_out_map_offset   (fly_out_map_offset),
      .fsy_cpe_amb          (fsy_cpe_amb),
      .fsy_cpe_timing       (fsy_cpe_timing),
      .fsy_eq_map           (fsy_eq_map),
      .fsy_sup_sts          (fsy_sup_sts)
  );

  // join, correction and output
  nsy_fsy_out u_out (
      .clk                 (clk),
      .rst_n               (rst_n),
      .flush               (flush),
      .beat_en             (beat_en),
      .out_en              (out_en),
      .dly_out_beat        (delay_q[DELAY-1]),
      .dly_out_exchange    (exchange_q[DELAY-1]),
      .dly_out_reload      (reload_q[DELAY-1]),
      .fly_out_frm         (fly_out_frm),
      .fly_out_realign     (fly_rep_realign),
      .fly_out_rot_on      (fly_out_rot_on),
      .fly_out_keep_erased (fly_out_keep_erased),
      .fly_out_rot_quadrant(fly_out_rot_quadrant),
      .fly_out_map_on      (fly_out_map_on),
      .fly_out_map_start   (fsy_eq_map.valid),
      .fly_out_map_swap    (fly_out_map_swap),
      .fly_out_map_offset  (fly_out_map_offset),
      .out_join_fade       (out_join_fade),
      .out_join_x          (out_join_x),
      .out_join_prev_x     (out_join_prev_x),
      .out_rep_beat        (out_rep_beat),
      .out_rep_map_on      (out_rep_map_on),
      .fsy_llr_valid       (out_llr_valid),
      .fsy_llr_beat        (out_llr_beat)
  );

  // coast beats leave with every symbol erased
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_coast_q <= 1'b0;
    end else if (flush) begin
      out_coast_q <= 1'b0;
    end else if (beat_en) begin
      out_coast_q <= fly_out_coast;
    end
  end

  // beats of free steps never meet an output beat of a step
  always_comb begin
    fsy_llr_valid = out_llr_valid || fly_out_free_valid;
    fsy_llr_beat  = out_llr_beat;
    if (out_coast_q) begin
      fsy_llr_beat.sym.side.erase = '1;
    end
    if (fly_out_free_valid) begin
      fsy_llr_beat = '0;
      fsy_llr_beat.frm = fly_out_free_frm;
      fsy_llr_beat.sym.side.erase = '1;
    end
  end

  // pilot reports and map boundary to nsy_cpe
  nsy_fsy_rep u_rep (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (flush),
      .beat_en         (beat_en),
      .qpsk            (qpsk),
      .dual            (dual),
      .frame_len       (csr_fsy_cfg_q.frame_len),
      .verify_win      (csr_fsy_cfg_q.verify_win),
      .fly_rep_frm     (fly_out_frm),
      .fly_rep_bit     (fly_rep_bit),
      .fly_rep_doubt   (fly_rep_doubt),
      .fly_rep_hold    (fly_rep_hold),
      .fly_rep_degen   (fly_rep_degen),
      .fly_rep_unpaired(fly_rep_unpaired),
      .fly_rep_reload  (fly_rep_reload),
      .fly_rep_realign (fly_rep_realign),
      .out_rep_map_on  (out_rep_map_on),
      .dly_rep_exchange(exchange_q[DELAY-1]),
      .out_rep_beat    (out_rep_beat),
      .fsy_cpe_ref     (fsy_cpe_ref)
  );

  logic unused_ok;
  assign unused_ok = ^det_noise_acc;

endmodule
