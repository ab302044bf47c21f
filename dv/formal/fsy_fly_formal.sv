module nsy_fsy_fly_formal
  import nsy_pkg::*;
  import nsy_fsy_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              flush,
    input logic              keep,
    input logic [      31:0] coast_rate,
    input logic [       2:0] coast_shift,
    input logic              ain_valid,
    input logic              beat_en,
    input logic              step_en,
    input logic              step_first,
    input logic              gap_take,
    input logic              free_open,
    input logic              qpsk,
    input logic              dual,
    input logic [FLEN_W-1:0] frame_len,
    input logic [       3:0] verify_win,
    input logic              pilots_on,
    input logic [PSPC_W-1:0] spacing,
    input logic [       3:0] miss_limit_cfg,
    input logic [       5:0] map_lead,

    input logic                             det_fly_clean_s5,
    input logic [SYM_PER_BEAT-1:0]          det_fly_cand_s5,
    input logic [SYM_PER_BEAT-1:0][    7:0] det_fly_metric_s5,
    input logic [SYM_PER_BEAT-1:0][    1:0] det_fly_qa_s5,
    input logic [SYM_PER_BEAT-1:0]          det_fly_sel_y_s5,
    input logic [SYM_PER_BEAT-1:0]          det_fly_b_found_s5,
    input logic [SYM_PER_BEAT-1:0][    2:0] det_fly_b_offset_s5,
    input logic [SYM_PER_BEAT-1:0][    1:0] det_fly_qb_s5,
    input logic [SYM_PER_BEAT-1:0]          det_fly_degen_s5,
    input logic                             det_fly_best_valid_s5,
    input logic [             2:0]          det_fly_best_lane_s5,

    input logic                         dly_fly_fade_prev,
    input logic                         dly_fly_fade,
    input logic                         dly_fly_reload,
    input logic                         dly_fly_slip,
    input logic                         dly_fly_slip_next,
    input sym_side_t                    dly_fly_side,
    input logic      [       TAG_W-1:0] dly_fly_tag_ahead,
    input logic      [      SIDX_W-1:0] dly_fly_sidx_ahead,
    input logic      [           3:0] dly_fly_mu_ahead,
    input sym_side_t                    dly_fly_side_back7,
    input sym_side_t                    dly_fly_side_back8,
    input cplx_t                        dly_fly_x_prev,
    input cplx_t     [SYM_PER_BEAT-1:0] dly_fly_x_cur,
    input cplx_t                        dly_fly_x_next
);

  localparam int unsigned REF_W = FLEN_W + 2;

  frm_side_t fly_out_frm;
  logic fly_out_coast;
  logic fly_out_free_valid;
  frm_side_t fly_out_free_frm;
  logic [STREAMS-1:0] fly_rep_bit;
  logic fly_rep_doubt;
  logic fly_rep_hold;
  logic fly_rep_degen;
  logic fly_rep_unpaired;
  logic fly_rep_reload;
  logic fly_rep_realign;
  logic fsy_tr_defer;
  logic fly_out_rot_on;
  logic fly_out_keep_erased;
  logic [STREAMS-1:0][1:0] fly_out_rot_quadrant;
  logic fly_out_map_on;
  logic fly_out_map_swap;
  logic signed [2:0] fly_out_map_offset;
  fsy_cpe_amb_t fsy_cpe_amb;
  fsy_cpe_timing_t fsy_cpe_timing;
  eq_map_t fsy_eq_map;
  fsy_sts_t fsy_sup_sts;

  nsy_fsy_fly dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .flush                (flush),
      .sup_fly_keep         (keep),
      .sup_fly_coast_rate   (coast_rate),
      .sup_fly_coast_shift  (coast_shift),
      .ain_fly_valid        (ain_valid),
      .beat_en              (beat_en),
      .step_en              (step_en),
      .fsy_fly_step_first   (step_first),
      .fsy_fly_gap_take     (gap_take),
      .fsy_fly_free_open    (free_open),
      .qpsk                 (qpsk),
      .dual                 (dual),
      .frame_len            (frame_len),
      .verify_win           (verify_win),
      .pilots_on            (pilots_on),
      .spacing              (spacing),
      .miss_limit_cfg       (miss_limit_cfg),
      .map_lead             (map_lead),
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
      .dly_fly_fade_prev    (dly_fly_fade_prev),
      .dly_fly_fade         (dly_fly_fade),
      .dly_fly_reload       (dly_fly_reload),
      .dly_fly_slip         (dly_fly_slip),
      .dly_fly_slip_next    (dly_fly_slip_next),
      .dly_fly_side         (dly_fly_side),
      .dly_fly_tag_ahead    (dly_fly_tag_ahead),
      .dly_fly_sidx_ahead   (dly_fly_sidx_ahead),
      .dly_fly_mu_ahead     (dly_fly_mu_ahead),
      .dly_fly_side_back7   (dly_fly_side_back7),
      .dly_fly_side_back8   (dly_fly_side_back8),
      .dly_fly_x_prev       (dly_fly_x_prev),
      .dly_fly_x_cur        (dly_fly_x_cur),
      .dly_fly_x_next       (dly_fly_x_next),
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

  // environment: reset first, steps only on beats, the frame length changed only under flush;
  // the window half-width is a tunable and stays free
  logic started = 1'b0;
  logic [FLEN_W-1:0] frame_len_q;

  always_ff @(posedge clk) begin
    started <= 1'b1;
    frame_len_q <= frame_len;
  end

  always_comb begin
    if (!started) assume (!rst_n);
    assume (frame_len >= FLEN_W'(FRAME_LEN_MIN) && frame_len <= FLEN_W'(FRAME_LEN_MAX));
    if (step_en) assume (beat_en);
    if (step_en) assume (!free_open);
    if (flush) assume (!beat_en);
    if (started && rst_n && (!flush || keep)) begin
      assume (frame_len == frame_len_q);
    end
  end

  // reference count of symbols, wrapped at the frame length
  logic framed;
  logic signed [REF_W-1:0] advance;
  logic [REF_W-1:0] ref_sum;
  logic [FLEN_W-1:0] ref_pos_q;
  logic [FNUM_W-1:0] ref_fnum_q;
  logic [FNUM_W-1:0] fired_q;
  logic [FNUM_W-1:0] reported;

  assign framed = (dut.state_q != FSY_SEARCH);
  assign advance = REF_W'(8) + REF_W'(dut.delta) + (dly_fly_slip_next ? REF_W'(8) : REF_W'(0));
  assign ref_sum = REF_W'(ref_pos_q) + advance;
  assign reported = dut.fire_wrap ? dut.fnum_q + 1'b1 : dut.fnum_q;

  // a map that delays the stream of pattern a moves the frame with it
  logic [1:0] det_shift;

  assign det_shift = (det_fly_b_found_s5[dut.det_lane] && !det_fly_degen_s5[dut.det_lane] &&
      $signed(det_fly_b_offset_s5[dut.det_lane]) > 0) ? det_fly_b_offset_s5[dut.det_lane][1:0] : 2'd0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_pos_q <= '0;
      ref_fnum_q <= '1;
      fired_q <= '1;
    end else if (flush) begin
      ref_pos_q <= '0;
      ref_fnum_q <= '1;
      fired_q <= '1;
    end else if (step_en) begin
      if (dut.detect) begin
        ref_pos_q <= FLEN_W'(71 - int'(dut.det_lane) - int'(det_shift));
        ref_fnum_q <= dut.detect_fnum;
        fired_q <= dut.detect_fnum;
      end else if (framed) begin
        if ($signed(ref_sum) >= $signed(REF_W'(frame_len))) begin
          ref_pos_q <= FLEN_W'(ref_sum - REF_W'(frame_len));
          ref_fnum_q <= ref_fnum_q + 1'b1;
        end else begin
          ref_pos_q <= FLEN_W'(ref_sum);
        end
        if (dut.fire) fired_q <= reported;
      end
    end
  end

  // the free coast runs in search only, flush or not
  always_comb begin
    if (rst_n && started) assert (!dut.free_q || dut.state_q == FSY_SEARCH);
  end

  always_comb begin
    if (rst_n && started && !flush) begin
      // one frame number per frame length of counted symbols
      if (framed) begin
        assert (dut.pos_q == POS_W'(ref_pos_q));
        assert (dut.fnum_q == ref_fnum_q);
        assert (ref_pos_q < frame_len);
        assert (REF_W'(dut.pos_q) + REF_W'(dut.rem_q) == REF_W'(frame_len));
      end

      // one frame start per frame, none skipped and none repeated
      if (step_en && framed && !dut.detect) begin
        if (dut.fire) assert (reported == fired_q + 1'b1);
        if (dut.fnum_q != fired_q) assert (dut.fire);
        if (REF_W'(ref_pos_q) + REF_W'(7) >= REF_W'(frame_len)) begin
          assert (dut.fire && REF_W'(dut.fire_lane) == REF_W'(frame_len) - REF_W'(ref_pos_q));
        end
      end
      if (framed) begin
        assert ((dut.fnum_q == fired_q &&
                 (dut.prev_fnum_q == dut.fnum_q || dut.prev_wrap_fire_q)) ||
                (dut.fnum_q == fired_q + 1'b1 && dut.prev_fnum_q == fired_q &&
                 !dut.prev_wrap_fire_q && dut.pos_q < POS_W'(64)));
      end
    end
  end

  // window pipeline bounds that make the count inductive, for any half-width up to 15
  localparam logic [6:0] WIN_LO = 7'd48;
  localparam logic [6:0] WIN_HI = 7'd78;

  always_comb begin
    if (rst_n && started && !flush) begin
      if (framed && !dut.closed_q) assert (dut.pos_q < POS_W'(128));
      if (framed && dut.u_win.win7_close_q) begin
        assert (dut.pos_q >= POS_W'(40) && dut.pos_q < POS_W'(200));
      end
      if (framed && dut.u_win.win8_close_q) begin
        assert (dut.pos_q >= POS_W'(30) && dut.pos_q < POS_W'(250));
      end
      if (framed && dut.dec_valid_q) begin
        assert (dut.pos_q >= POS_W'(20) && dut.pos_q < POS_W'(300));
      end
      for (int i = 0; i < SYM_PER_BEAT; i++) begin
        if (dut.u_win.win7_valid_q[i]) begin
          assert (dut.u_win.win7_pos_q + 7'(i) >= WIN_LO &&
                  dut.u_win.win7_pos_q + 7'(i) <= WIN_HI);
        end
      end
      if (dut.u_win.win8_valid_q) begin
        assert (dut.u_win.win8_pos_q >= WIN_LO && dut.u_win.win8_pos_q <= WIN_HI);
      end
      if (dut.u_win.run_valid_q) begin
        assert (dut.u_win.run_pos_q >= WIN_LO && dut.u_win.run_pos_q <= WIN_HI);
      end
      if (dut.dec_valid_q && dut.dec_outcome_q == WIN_HIT) begin
        assert (dut.dec_delta_q >= -6'sd15 && dut.dec_delta_q <= 6'sd15);
      end
      assert (dut.pil_dec_delta_q != -2'sd2);
    end
  end

endmodule
