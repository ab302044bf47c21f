module nsy_fsy_fly
  import nsy_pkg::*;
  import nsy_fsy_pkg::*;
#(
    localparam int unsigned METRIC_W = 8
) (
    input logic              clk,
    input logic              rst_n,
    input logic              flush,
    input logic              sup_fly_keep,
    input logic [      31:0] sup_fly_coast_rate,
    input logic [       2:0] sup_fly_coast_shift,
    input logic              ain_fly_valid,
    input logic              beat_en,
    input logic              step_en,
    input logic              fsy_fly_step_first,
    input logic              fsy_fly_gap_take,
    input logic              fsy_fly_free_open,
    input logic              qpsk,
    input logic              dual,
    input logic [FLEN_W-1:0] frame_len,
    input logic [       3:0] verify_win,
    input logic              pilots_on,
    input logic [PSPC_W-1:0] spacing,
    input logic [       3:0] miss_limit_cfg,
    input logic [       5:0] map_lead,

    // step candidates
    input logic                                  det_fly_clean_s5,
    input logic [SYM_PER_BEAT-1:0]               det_fly_cand_s5,
    input logic [SYM_PER_BEAT-1:0][METRIC_W-1:0] det_fly_metric_s5,
    input logic [SYM_PER_BEAT-1:0][         1:0] det_fly_qa_s5,
    input logic [SYM_PER_BEAT-1:0]               det_fly_sel_y_s5,
    input logic [SYM_PER_BEAT-1:0]               det_fly_b_found_s5,
    input logic [SYM_PER_BEAT-1:0][         2:0] det_fly_b_offset_s5,
    input logic [SYM_PER_BEAT-1:0][         1:0] det_fly_qb_s5,
    input logic [SYM_PER_BEAT-1:0]               det_fly_degen_s5,
    input logic                                  det_fly_best_valid_s5,
    input logic [             2:0]               det_fly_best_lane_s5,

    // delay line around the tagged beat
    input logic                         dly_fly_fade_prev,
    input logic                         dly_fly_fade,
    input logic                         dly_fly_reload,
    input logic                         dly_fly_slip,
    input logic                         dly_fly_slip_next,
    input sym_side_t                    dly_fly_side,
    input logic      [       TAG_W-1:0] dly_fly_tag_ahead,
    input logic      [      SIDX_W-1:0] dly_fly_sidx_ahead,
    input logic      [             3:0] dly_fly_mu_ahead,
    input sym_side_t                    dly_fly_side_back7,
    input sym_side_t                    dly_fly_side_back8,
    input cplx_t                        dly_fly_x_prev,
    input cplx_t     [SYM_PER_BEAT-1:0] dly_fly_x_cur,
    input cplx_t                        dly_fly_x_next,

    // tags and output correction
    output frm_side_t                      fly_out_frm,
    output logic                           fly_out_coast,
    output logic                           fly_out_free_valid,
    output frm_side_t                      fly_out_free_frm,
    output logic        [STREAMS-1:0]      fly_rep_bit,
    output logic                           fly_rep_doubt,
    output logic                           fly_rep_hold,
    output logic                           fly_rep_degen,
    output logic                           fly_rep_unpaired,
    output logic                           fly_rep_reload,
    output logic                           fly_rep_realign,
    output logic                           fsy_tr_defer,
    output logic                           fly_out_rot_on,
    output logic                           fly_out_keep_erased,
    output logic        [STREAMS-1:0][1:0] fly_out_rot_quadrant,
    output logic                           fly_out_map_on,
    output logic                           fly_out_map_swap,
    output logic signed [        2:0]      fly_out_map_offset,

    output fsy_cpe_amb_t    fsy_cpe_amb,
    output fsy_cpe_timing_t fsy_cpe_timing,
    output eq_map_t         fsy_eq_map,
    output fsy_sts_t        fsy_sup_sts
);

  localparam int unsigned DIST_W = PSPC_W + 2;
  localparam int unsigned ADV_W = 7;
  localparam int unsigned REM_W = FLEN_W + 2;
  localparam int unsigned TR_LEAD = 456;
  localparam int unsigned ZONE = 128;
  localparam int unsigned ZONE_W = FLEN_W + 3;
  localparam int unsigned LAG_W = 20;
  localparam int unsigned SYMBOL_TIME_W = TAG_W + 8;
  localparam int unsigned GAP_W = SYMBOL_TIME_W + 32;
  localparam int unsigned DRIFT_W = FLEN_W + 3;
  localparam int unsigned CATCH_UP = 8;
  localparam int unsigned COASTED_W = 32;
  // the count may drift by 2^-13 of the symbols it coasts (122 ppm, above the pull-in range of
  // nsy_tr) and by 4 symbols per restart, both counted in coasted symbols
  localparam int unsigned RATE_LOG2 = 13;
  localparam int unsigned RESTART_ALLOWANCE = 4 << RATE_LOG2;
  // free coast accumulator in 2^-28 symbols, one converter beat adds coast_rate
  localparam int unsigned FREE_W = 34;
  localparam logic [FREE_W-1:0] FREE_STEP = FREE_W'(8) << 28;
  // The refilled pipeline runs a few beats shorter than before the restart, so the coast starts
  // four beats ahead to centre the catch-up that remains.
  localparam logic [FREE_W-1:0] FREE_LEAD = FREE_W'(32) << 28;


  logic [3:0] miss_limit;
  logic [6:0] win_lo;
  logic [6:0] win_hi;

  assign miss_limit = (miss_limit_cfg == 4'd0) ? 4'd1 : miss_limit_cfg;
  assign win_lo = 7'd63 - 7'(verify_win);
  assign win_hi = 7'd63 + 7'(verify_win);

  // flywheel state
  fsy_state_e state_q;
  logic [POS_W-1:0] pos_q;
  logic [FLEN_W-1:0] rem_q;
  logic [FNUM_W-1:0] fnum_q;
  logic [DIST_W-1:0] dist_q;
  logic [PRBS_W-1:0] prbs_q;
  logic [PRBS_W-1:0] prbs_y_q;
  logic closed_q;
  logic [3:0] misses_q;
  logic [FNUM_W-1:0] prev_fnum_q;
  logic prev_wrap_fire_q;

  // numbered count kept through a restart
  logic numbered_q;
  logic [LAG_W-1:0] lag_q;
  logic [SYMBOL_TIME_W-1:0] last_time_q;
  logic [COASTED_W-1:0] coasted_q;
  logic signed [ADV_W-1:0] last_advance_q;
  logic resume_q;
  logic [GAP_W-1:0] gap_product_q;

  // count state before the last step, which a kept flush resumes from
  typedef struct packed {
    logic numbered;
    logic [POS_W-1:0] pos;
    logic [FLEN_W-1:0] rem;
    logic [FNUM_W-1:0] fnum;
    logic [DIST_W-1:0] pilot_distance;
    logic [PRBS_W-1:0] prbs;
    logic [PRBS_W-1:0] prbs_y;
    logic [LAG_W-1:0] lag;
    logic [SYMBOL_TIME_W-1:0] last_time;
    logic signed [ADV_W-1:0] last_advance;
    logic [COASTED_W-1:0] coasted;
    logic [LAG_W-1:0] free_symbols;
    logic signed [DRIFT_W-1:0] drift_sum;
    logic drift_pending;
    logic [FNUM_W-1:0] sts_fnum;
    logic sts_renumbered;
  } kept_state_t;

  kept_state_t kept_q;
  logic resume_keep;
  logic resume_load;
  logic count_clear;

  // free coast through a kept flush, until the beats behind it are in
  logic free_q;
  logic [FREE_W-1:0] free_acc_q;
  logic [LAG_W-1:0] free_symbols_q;
  logic free_step;
  logic step_any;

  // a kept flush during the free coast leaves the count running
  assign resume_keep = flush && sup_fly_keep && kept_q.numbered;
  assign resume_load = resume_keep && !free_q;
  assign count_clear = flush && !resume_keep;
  assign free_step = free_q && (state_q == FSY_SEARCH) && !count_clear && fsy_fly_free_open &&
      (free_acc_q >= FREE_STEP);
  assign step_any = step_en || free_step;

  // window decision, applied in the step after it is registered
  logic dec_valid_q;
  win_outcome_e dec_outcome_q;
  logic signed [5:0] dec_delta_q;
  cand_info_t dec_info_q;

  // pilot check decision
  logic pil_dec_valid_q;
  logic signed [1:0] pil_dec_delta_q;

  cand_info_t [SYM_PER_BEAT-1:0] lane_info;

  always_comb begin
    for (int i = 0; i < SYM_PER_BEAT; i++) begin
      lane_info[i].qa = det_fly_qa_s5[i];
      lane_info[i].sel_y = det_fly_sel_y_s5[i];
      lane_info[i].b_found = det_fly_b_found_s5[i];
      lane_info[i].b_offset = det_fly_b_offset_s5[i];
      lane_info[i].qb = det_fly_qb_s5[i];
      lane_info[i].degen = det_fly_degen_s5[i];
    end
  end

  // A map that delays the A stream by d moves the aligned frame d symbols past its preamble,
  // and the output correction delays that stream from the tagged beat on, so the count follows.
  // The detector finds B only in DP modes, which keeps the mode port off the drift path.
  function automatic logic [1:0] map_step(input logic b_found, input logic degen,
                                          input logic signed [2:0] offset);
    return (b_found && !degen && offset > 0) ? offset[1:0] : 2'd0;
  endfunction

  logic [1:0] hit_shift;
  logic [3:0] det_end;

  assign hit_shift = map_step(dec_info_q.b_found, dec_info_q.degen, dec_info_q.b_offset);
  assign det_end = 4'(det_fly_best_lane_s5) + 4'(map_step(
      det_fly_b_found_s5[det_fly_best_lane_s5],
      det_fly_degen_s5[det_fly_best_lane_s5],
      det_fly_b_offset_s5[det_fly_best_lane_s5]
  ));

  // drift of the count at a preamble in search, the lag being zero
  logic behind;
  logic signed [DRIFT_W-1:0] drift_0;
  logic [LAG_W-1:0] lag_behind;
  logic signed [DRIFT_W-1:0] frame_signed;
  logic signed [DRIFT_W-1:0] drift_sum_minus;
  logic signed [DRIFT_W-1:0] drift_sum_plus;
  logic signed [DRIFT_W-1:0] drift_sum_plus2;
  logic signed [DRIFT_W-1:0] drift_total;
  logic signed [DRIFT_W-1:0] drift_total_minus;
  logic signed [DRIFT_W-1:0] drift_total_plus;
  logic signed [DRIFT_W-1:0] drift_total_plus2;
  logic signed [DRIFT_W-1:0] drift_next;
  logic signed [DRIFT_W-1:0] drift_sum_q;
  logic [DRIFT_W-1:0] drift_sum_abs;
  logic drift_pending_q;
  logic uncertain;
  logic ambiguous;
  logic [FNUM_W-1:0] detect_fnum;

  assign frame_signed = $signed({{(DRIFT_W - FLEN_W) {1'b0}}, frame_len});
  assign drift_0 = DRIFT_W'(63 - int'(det_end)) - DRIFT_W'(pos_q);
  assign lag_behind = LAG_W'(drift_0 + frame_signed);
  assign uncertain = (coasted_q >= (COASTED_W'(frame_len) << (RATE_LOG2 - 2)));

  // drift judged at the next verified preamble
  // Every sum with F added or taken off is formed from the drift sum beside the drift of the
  // preamble, which leaves one addition and a select between the position and the register.
  assign drift_sum_minus = drift_sum_q - frame_signed;
  assign drift_sum_plus = drift_sum_q + frame_signed;
  assign drift_sum_plus2 = drift_sum_plus + frame_signed;
  assign drift_total = drift_sum_q + drift_0;
  assign drift_total_minus = drift_sum_minus + drift_0;
  assign drift_total_plus = drift_sum_plus + drift_0;
  assign drift_total_plus2 = drift_sum_plus2 + drift_0;

  always_comb begin
    if (behind) begin
      drift_next = drift_total_plus;
      if (2 * drift_total_plus > frame_signed) begin
        drift_next = drift_total;
      end else if (2 * drift_total_plus <= -frame_signed) begin
        drift_next = drift_total_plus2;
      end
    end else begin
      drift_next = drift_total;
      if (2 * drift_total > frame_signed) begin
        drift_next = drift_total_minus;
      end else if (2 * drift_total <= -frame_signed) begin
        drift_next = drift_total_plus;
      end
    end
  end

  assign drift_sum_abs = (drift_sum_q < 0) ? DRIFT_W'(-drift_sum_q) : DRIFT_W'(drift_sum_q);
  assign ambiguous = drift_pending_q && (uncertain || (4 * drift_sum_abs > DRIFT_W'(frame_len)));
  assign detect_fnum = numbered_q ? fnum_q : fnum_q + 1'b1;

  // step decisions
  logic framed;
  logic detect;
  logic [2:0] det_lane;
  logic hit;
  logic kill;
  logic pil_apply;
  logic signed [5:0] delta;
  fsy_state_e state_step;
  fsy_state_e state_next;
  logic [3:0] misses_step;
  logic [3:0] misses_next;
  logic to_search;

  logic coast;
  logic candidate;

  // no detection while the coast positions lag, and a count found behind turns into lag
  assign framed = (state_q != FSY_SEARCH);
  assign coast = !framed && numbered_q && (free_step || !fsy_fly_step_first);
  assign candidate = !framed && !free_step && det_fly_best_valid_s5 && !(numbered_q && lag_q != '0);
  assign behind = candidate && numbered_q && (2 * drift_0 <= -frame_signed);
  assign detect = candidate && !behind;
  assign det_lane = det_fly_best_lane_s5;
  assign hit = framed && dec_valid_q && (dec_outcome_q == WIN_HIT);

  // A framed step makes no detection, so its state comes from the window decision alone. The
  // kill and the preamble zone take this state to keep the drift compare off their paths.
  always_comb begin
    state_step  = state_q;
    misses_step = misses_q;
    if (framed && dec_valid_q) begin
      unique case (dec_outcome_q)
        WIN_HIT: begin
          state_step  = FSY_LOCK;
          misses_step = '0;
        end
        WIN_MISS: begin
          if (state_q == FSY_VERIFY) begin
            state_step = FSY_SEARCH;
          end else begin
            misses_step = misses_q + 4'd1;
            state_step  = (misses_q + 4'd1 >= miss_limit) ? FSY_SEARCH : FSY_HOLD;
          end
        end
        default: begin
        end
      endcase
    end
  end

  assign state_next = detect ? FSY_VERIFY : state_step;
  assign misses_next = detect ? '0 : misses_step;
  assign to_search = framed && (state_step == FSY_SEARCH);
  assign kill = framed && (hit || to_search || dly_fly_fade || dly_fly_slip);
  assign pil_apply = framed && pil_dec_valid_q && !kill;
  assign delta = hit ? dec_delta_q - 6'(hit_shift) : (pil_apply ? 6'(pil_dec_delta_q) : 6'sd0);

  // tags of the beat
  frm_side_t tag;
  logic [SYM_PER_BEAT-1:0] lane_wrap;
  logic [SYM_PER_BEAT-1:0] lane_pilot;
  logic pilot_in_beat;
  logic [2:0] pilot_lane;

  always_comb begin
    tag.tentative = 1'b0;
    tag.fnum = fnum_q;
    tag.pos = '0;
    lane_wrap = '0;
    lane_pilot = '0;
    for (int i = 0; i < SYM_PER_BEAT; i++) begin
      tag.cls[i] = CLS_IDLE;
    end
    if (detect) begin
      tag.tentative = 1'b1;
      tag.fnum = detect_fnum;
      tag.pos = POS_W'(63 - int'(det_end));
      for (int i = 0; i < SYM_PER_BEAT; i++) begin
        if (i > int'(det_lane)) begin
          lane_pilot[i] = pilots_on && (i == int'(det_end) + 1);
          if (lane_pilot[i]) begin
            tag.cls[i] = CLS_PILOT;
          end else begin
            tag.cls[i] = (i > int'(det_end)) ? CLS_PAYLOAD : CLS_PREAMBLE;
          end
        end else if (numbered_q) begin
          tag.cls[i] = CLS_PREAMBLE;
        end
      end
    end else if (framed || coast) begin
      tag.tentative = (state_q == FSY_VERIFY) || coast;
      tag.pos = pos_q;
      for (int i = 0; i < SYM_PER_BEAT; i++) begin
        lane_wrap[i] = (FLEN_W'(i) >= rem_q);
        lane_pilot[i] = pilots_on && !lane_wrap[i] && (pos_q + POS_W'(i) >= POS_W'(64)) &&
            (dist_q == DIST_W'(i));
        if (lane_wrap[i] || (pos_q + POS_W'(i) < POS_W'(64))) begin
          tag.cls[i] = CLS_PREAMBLE;
        end else if (lane_pilot[i]) begin
          tag.cls[i] = CLS_PILOT;
        end else begin
          tag.cls[i] = CLS_PAYLOAD;
        end
      end
    end
    pilot_in_beat = |lane_pilot;
    pilot_lane = '0;
    for (int i = 0; i < SYM_PER_BEAT; i++) begin
      if (lane_pilot[i]) begin
        pilot_lane = 3'(i);
      end
    end
  end

  // position advance with one wrap
  logic signed [ADV_W-1:0] advance;
  logic signed [REM_W-1:0] rem_trial;
  logic wrap;
  logic [POS_W-1:0] pos_advanced;
  logic [POS_W-1:0] pos_step;
  logic [POS_W-1:0] pos_next;
  logic [FLEN_W-1:0] rem_next;
  logic [FNUM_W-1:0] fnum_next;
  logic [DIST_W-1:0] dist_next;
  logic [PRBS_W-1:0] prbs_next;
  logic [PRBS_W-1:0] prbs_y_next;
  logic closed_next;
  logic close_now;

  function automatic logic [PRBS_W-1:0] prbs_shift(input logic [PRBS_W-1:0] value);
    return {value[PRBS_W-2:0], value[PRBS_W-1] ^ value[PRBS_W-2]};
  endfunction

  // coast positions catch up with the count by at most 8 symbols a beat
  logic [3:0] catch_up;

  assign catch_up = (coast && !free_step && lag_q != '0) ?
      ((lag_q >= LAG_W'(CATCH_UP)) ? 4'(CATCH_UP) : 4'(lag_q)) : 4'd0;
  assign advance = ADV_W'(8) + ADV_W'(delta) + ((dly_fly_slip_next && !free_step) ? ADV_W'(8) : ADV_W'(0)) +
      ADV_W'(catch_up);

  logic pil_step;
  logic pil_step_over;
  logic pil_step_back;

  assign pil_step = pil_apply && (pil_dec_delta_q != 2'sd0);
  assign pil_step_over = pil_step && (pil_dec_delta_q == 2'sd1) && pilots_on &&
      (dist_q == DIST_W'(8)) && (pos_q + POS_W'(8) >= POS_W'(64));
  assign pil_step_back = pil_step && (pil_dec_delta_q == -2'sd1) && lane_pilot[7];

  assign rem_trial = $signed({2'b00, rem_q}) - REM_W'(advance);
  assign wrap = (rem_trial <= 0);
  assign pos_advanced = POS_W'($signed({1'b0, pos_q}) + (POS_W + 1)'(advance));
  assign pos_step = wrap ? POS_W'(-rem_trial) : pos_advanced;
  assign close_now = framed && !closed_q && (rem_q > FLEN_W'(7)) &&
      (pos_q + POS_W'(7) >= POS_W'(win_hi));

  // distance to the next pilot, the candidates are formed in parallel
  logic signed [DIST_W+1:0] dist_base;
  logic signed [DIST_W+1:0] dist_plus;
  logic signed [DIST_W+1:0] dist_plus2;
  logic signed [DIST_W+1:0] dist_minus;
  logic pilot_behind;
  logic [DIST_W-1:0] dist_step;

  assign dist_base = $signed({2'b00, dist_q}) - (DIST_W + 2)'(advance);
  assign dist_plus = dist_base + $signed((DIST_W + 2)'(spacing));
  assign dist_plus2 = dist_base + $signed((DIST_W + 2)'({spacing, 1'b0}));
  assign dist_minus = dist_base - $signed((DIST_W + 2)'(spacing));
  assign pilot_behind = ((POS_W + 1)'(pos_q) + (POS_W + 1)'(dist_q) >=
      (POS_W + 1)'(spacing) + (POS_W + 1)'(64));

  always_comb begin
    if (dist_base < 0) begin
      dist_step = DIST_W'((dist_plus < 0) ? dist_plus2 : dist_plus);
    end else if (dist_minus >= 0 && pilot_behind) begin
      dist_step = DIST_W'(dist_minus);
    end else begin
      dist_step = DIST_W'(dist_base);
    end
  end

  always_comb begin
    pos_next = pos_q;
    rem_next = rem_q;
    fnum_next = fnum_q;
    dist_next = dist_q;
    prbs_next = prbs_q;
    prbs_y_next = prbs_y_q;
    closed_next = closed_q;
    if (detect) begin
      pos_next = POS_W'(71 - int'(det_end));
      rem_next = frame_len - FLEN_W'(71 - int'(det_end));
      fnum_next = detect_fnum;
      dist_next = (det_end >= 4'd7) ? DIST_W'(det_end - 4'd7) :
          DIST_W'(spacing) + DIST_W'(det_end) - DIST_W'(7);
      prbs_next = (pilots_on && det_end < 4'd7) ? prbs_shift(PRBS_SEED_X) : PRBS_SEED_X;
      prbs_y_next = (pilots_on && det_end < 4'd7) ? prbs_shift(PRBS_SEED_Y) : PRBS_SEED_Y;
      closed_next = 1'b1;
    end else if (framed || coast) begin
      prbs_next   = pilot_in_beat ? prbs_shift(prbs_q) : prbs_q;
      prbs_y_next = pilot_in_beat ? prbs_shift(prbs_y_q) : prbs_y_q;
      // a pilot-check step keeps the bits: one shift more for a pilot stepped over,
      // none for lane 7 when the next beat tags that pilot again
      if (pil_step_over) begin
        prbs_next   = prbs_shift(prbs_q);
        prbs_y_next = prbs_shift(prbs_y_q);
      end else if (pil_step_back) begin
        prbs_next   = prbs_q;
        prbs_y_next = prbs_y_q;
      end
      closed_next = closed_q || close_now;
      pos_next = pos_step;
      if (wrap) begin
        rem_next = FLEN_W'(rem_trial + $signed({2'b00, frame_len}));
        fnum_next = fnum_q + 1'b1;
        dist_next = DIST_W'(64) - DIST_W'(POS_W'(-rem_trial));
        prbs_next = PRBS_SEED_X;
        prbs_y_next = PRBS_SEED_Y;
        closed_next = 1'b0;
      end else begin
        rem_next  = FLEN_W'(rem_trial);
        dist_next = dist_step;
      end
    end
  end

  // frame start event
  logic fire;
  logic fire_wrap;
  logic [2:0] fire_lane;
  // verilator lint_off UNUSEDSIGNAL
  // only the timing fields of the sideband are reported
  sym_side_t fire_side;
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    fire = 1'b0;
    fire_wrap = 1'b0;
    fire_lane = '0;
    fire_side = dly_fly_side;
    if (detect) begin
      fire = 1'b1;
      fire_lane = 3'(det_end + 4'd1);
      fire_side = (det_end >= 4'd7) ? dly_fly_side_back7 : dly_fly_side_back8;
    end else if (framed) begin
      fire_wrap = (rem_q <= FLEN_W'(7));
      if (fire_wrap) begin
        fire = 1'b1;
        fire_lane = rem_q[2:0];
      end else if ((fnum_q != prev_fnum_q) && !prev_wrap_fire_q) begin
        fire = 1'b1;
      end
    end
  end

  // hand-over contents
  logic handover;
  cand_info_t handover_info;
  logic [STREAMS-1:0][1:0] handover_quadrant;
  logic handover_rot;
  logic handover_map;

  // every detection and every hit with a rotation, after a fade, after a Y row reload or after a
  // degenerate report hands over, the last two because nsy_cpe erases its streams from the reload on
  logic faded_since_q;
  logic reload_since_q;

  assign handover_info = detect ? lane_info[det_lane] : dec_info_q;

  // A DP preamble without pattern B on the other stream says nothing of that stream, so it
  // resolves nothing. The late detect only gates the final terms.
  logic det_unpaired;
  logic hit_unpaired;
  logic unpaired_q;

  assign det_unpaired = dual && !lane_info[det_lane].degen && !lane_info[det_lane].b_found;
  assign hit_unpaired = dual && !dec_info_q.degen && !dec_info_q.b_found;
  assign handover = (detect && !det_unpaired) || (hit && !hit_unpaired &&
      (handover_quadrant != '0 || faded_since_q || reload_since_q || fsy_sup_sts.degenerate ||
      unpaired_q));

  always_comb begin
    logic [1:0] other_q;
    other_q = (dual && handover_info.b_found) ? handover_info.qb : 2'd0;
    if (handover_info.sel_y) begin
      handover_quadrant[1] = handover_info.qa;
      handover_quadrant[0] = other_q;
    end else begin
      handover_quadrant[0] = handover_info.qa;
      handover_quadrant[1] = other_q;
    end
  end

  assign handover_rot = handover;
  assign handover_map = (detect || hit) && dual && handover_info.b_found && !handover_info.degen &&
      (handover_info.sel_y || handover_info.b_offset != 3'd0);

  // absolute map composition
  logic map_swap_q;
  logic [1:0] map_delay_x_q;
  logic [1:0] map_delay_y_q;
  logic map_swap_new;
  logic [1:0] map_delay_x_new;
  logic [1:0] map_delay_y_new;

  always_comb begin
    logic [2:0] delay_a;
    logic [2:0] delay_b;
    logic [2:0] delay_min;
    logic signed [2:0] offset;
    offset  = handover_info.b_offset;
    delay_a = 3'(handover_info.sel_y ? map_delay_y_q : map_delay_x_q);
    delay_b = 3'(handover_info.sel_y ? map_delay_x_q : map_delay_y_q);
    if (offset > 0) begin
      delay_a = delay_a + 3'(offset);
    end else begin
      delay_b = delay_b + 3'(-offset);
    end
    delay_min = (delay_a < delay_b) ? delay_a : delay_b;
    delay_a = delay_a - delay_min;
    delay_b = delay_b - delay_min;
    map_swap_new = map_swap_q ^ handover_info.sel_y;
    map_delay_x_new = (delay_a > 3'd3) ? 2'd3 : delay_a[1:0];
    map_delay_y_new = (delay_b > 3'd3) ? 2'd3 : delay_b[1:0];
  end

  // flywheel registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= FSY_SEARCH;
      pos_q <= '0;
      rem_q <= FLEN_W'(FRAME_LEN_MIN);
      fnum_q <= '1;
      dist_q <= '0;
      prbs_q <= PRBS_SEED_X;
      prbs_y_q <= PRBS_SEED_Y;
      closed_q <= 1'b0;
      misses_q <= '0;
      prev_fnum_q <= '1;
      prev_wrap_fire_q <= 1'b0;
    end else if (resume_load) begin
      state_q <= FSY_SEARCH;
      pos_q <= kept_q.pos;
      rem_q <= kept_q.rem;
      fnum_q <= kept_q.fnum;
      dist_q <= kept_q.pilot_distance;
      prbs_q <= kept_q.prbs;
      prbs_y_q <= kept_q.prbs_y;
      closed_q <= 1'b0;
      misses_q <= '0;
      prev_fnum_q <= '1;
      prev_wrap_fire_q <= 1'b0;
    end else if (count_clear) begin
      state_q <= FSY_SEARCH;
      pos_q <= '0;
      rem_q <= FLEN_W'(FRAME_LEN_MIN);
      fnum_q <= '1;
      dist_q <= '0;
      prbs_q <= PRBS_SEED_X;
      prbs_y_q <= PRBS_SEED_Y;
      closed_q <= 1'b0;
      misses_q <= '0;
      prev_fnum_q <= '1;
      prev_wrap_fire_q <= 1'b0;
    end else if (step_any) begin
      state_q <= state_next;
      pos_q <= pos_next;
      rem_q <= rem_next;
      fnum_q <= fnum_next;
      dist_q <= dist_next;
      prbs_q <= prbs_next;
      prbs_y_q <= prbs_y_next;
      closed_q <= closed_next;
      misses_q <= misses_next;
      prev_fnum_q <= tag.fnum;
      prev_wrap_fire_q <= fire_wrap;
    end
  end

  // numbered count, gap across a kept flush and lag of the coast positions
  logic [SYMBOL_TIME_W-1:0] time_cur;
  logic [SYMBOL_TIME_W-1:0] time_ahead;
  logic [SYMBOL_TIME_W-1:0] dly_product_gap_q;
  logic [GAP_W-1:0] gap_rounded;
  logic [LAG_W+1:0] gap_symbols;
  logic signed [LAG_W+3:0] gap_excess;
  logic [LAG_W+2:0] gap_lag;
  logic [LAG_W+2:0] lag_sum;
  logic [LAG_W-1:0] lag_next;
  logic [COASTED_W:0] coasted_sum;

  // time of symbol 0 of a beat in converter samples x 16, modulo the tag range
  function automatic logic [SYMBOL_TIME_W-1:0] symbol_time(
      input logic [TAG_W-1:0] beat_tag, input logic [SIDX_W-1:0] sidx, input logic [3:0] mu_high,
      input logic [2:0] shift);
    logic [SYMBOL_TIME_W-1:0] offset;
    offset = SYMBOL_TIME_W'({sidx, mu_high}) << shift;
    return {beat_tag, 8'd0} + offset;
  endfunction

  assign time_cur = symbol_time(
      dly_fly_side.tag, dly_fly_side.sidx, dly_fly_side.mu[MU_W-1-:4], sup_fly_coast_shift
  );
  assign time_ahead = symbol_time(
      dly_fly_tag_ahead, dly_fly_sidx_ahead, dly_fly_mu_ahead, sup_fly_coast_shift
  );
  assign gap_rounded = gap_product_q + (GAP_W'(1) << 35);
  assign gap_symbols = (LAG_W + 2)'(gap_rounded >> 36);
  assign gap_excess = $signed(
      {2'b00, gap_symbols}
  ) - (LAG_W + 4)'(last_advance_q) - $signed(
      (LAG_W + 4)'(free_symbols_q)
  );
  assign gap_lag = (gap_excess > 0) ? (LAG_W + 3)'(gap_excess) : '0;

  always_comb begin
    lag_sum = (LAG_W + 3)'(lag_q) - (LAG_W + 3)'(catch_up);
    if (resume_q) begin
      lag_sum = lag_sum + (LAG_W + 3)'(gap_lag);
    end
    lag_next = (lag_sum > (LAG_W + 3)'({LAG_W{1'b1}})) ? '1 : LAG_W'(lag_sum);
  end

  // symbols coasted since the count was last confirmed, with an allowance per restart
  always_comb begin
    coasted_sum = (COASTED_W + 1)'(coasted_q) + (dly_fly_slip_next ? (COASTED_W + 1)'(16) : (COASTED_W + 1)'(8));
    if (resume_q) begin
      coasted_sum = coasted_sum + (COASTED_W + 1)'(gap_symbols) + (COASTED_W + 1)'(RESTART_ALLOWANCE);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drift_sum_q <= '0;
      drift_pending_q <= 1'b0;
    end else if (resume_load) begin
      drift_sum_q <= kept_q.drift_sum;
      drift_pending_q <= kept_q.drift_pending;
    end else if (count_clear) begin
      drift_sum_q <= '0;
      drift_pending_q <= 1'b0;
    end else if (step_en) begin
      if (state_q == FSY_VERIFY && hit) begin
        drift_sum_q <= '0;
        drift_pending_q <= 1'b0;
      end else if ((detect && numbered_q) || behind) begin
        drift_sum_q <= drift_next;
        drift_pending_q <= 1'b1;
      end
    end
  end

  // The gap of the first step is taken a beat early from the beat behind the next one, which is
  // the next beat of the first step. No step runs before it, so the last time is already final.
  // It is taken in every clock with five beats in rather than on the input valid, which keeps
  // the valid port off the subtraction.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dly_product_gap_q <= '0;
    end else if (flush) begin
      dly_product_gap_q <= '0;
    end else if (fsy_fly_gap_take) begin
      dly_product_gap_q <= time_ahead - last_time_q;
    end
  end

  // gap product in the first step after the flush, a clock ahead of its use
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      numbered_q <= 1'b0;
      lag_q <= '0;
      last_time_q <= '0;
      last_advance_q <= '0;
      resume_q <= 1'b0;
      gap_product_q <= '0;
      coasted_q <= '0;
    end else if (resume_load) begin
      numbered_q <= 1'b1;
      lag_q <= kept_q.lag;
      last_time_q <= kept_q.last_time;
      last_advance_q <= kept_q.last_advance;
      resume_q <= 1'b1;
      coasted_q <= kept_q.coasted;
    end else if (count_clear) begin
      numbered_q <= 1'b0;
      lag_q <= '0;
      last_time_q <= '0;
      last_advance_q <= '0;
      resume_q <= 1'b0;
      gap_product_q <= '0;
      coasted_q <= '0;
    end else if (step_en) begin
      if (fsy_fly_step_first) begin
        gap_product_q <= GAP_W'(dly_product_gap_q) * GAP_W'(sup_fly_coast_rate);
      end else begin
        resume_q <= 1'b0;
      end
      if (detect) begin
        numbered_q <= 1'b1;
        lag_q <= '0;
      end else if (behind) begin
        lag_q <= lag_behind;
      end else if (coast) begin
        lag_q <= lag_next;
      end
      if (state_q == FSY_LOCK) begin
        coasted_q <= '0;
      end else if (coast) begin
        coasted_q <= coasted_sum[COASTED_W] ? '1 : coasted_sum[COASTED_W-1:0];
      end
      if (detect || framed || coast) begin
        last_time_q <= time_cur;
        // the catch-up moves the tags, not the count, so it is left out of the advance
        last_advance_q <= detect ? ADV_W'(8) : advance - ADV_W'(catch_up);
      end
    end
  end

  // the beat of the last step never leaves the unit when a flush follows it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kept_q <= '0;
      kept_q.fnum <= '1;
      kept_q.sts_fnum <= '1;
    end else if (flush && !resume_keep) begin
      kept_q <= '0;
      kept_q.fnum <= '1;
      kept_q.sts_fnum <= '1;
    end else if (step_en && !flush) begin
      kept_q.numbered <= numbered_q;
      kept_q.pos <= pos_q;
      kept_q.rem <= rem_q;
      kept_q.fnum <= fnum_q;
      kept_q.pilot_distance <= dist_q;
      kept_q.prbs <= prbs_q;
      kept_q.prbs_y <= prbs_y_q;
      kept_q.lag <= lag_q;
      kept_q.last_time <= last_time_q;
      kept_q.last_advance <= last_advance_q;
      kept_q.coasted <= coasted_q;
      kept_q.free_symbols <= free_symbols_q;
      kept_q.drift_sum <= drift_sum_q;
      kept_q.drift_pending <= drift_pending_q;
      kept_q.sts_fnum <= fsy_sup_sts.fnum;
      kept_q.sts_renumbered <= fsy_sup_sts.renumbered;
    end
  end

  // free coast, one 8-symbol step for each 8 symbols of converter beats
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_q <= 1'b0;
      free_acc_q <= '0;
      free_symbols_q <= '0;
    end else if (count_clear) begin
      free_q <= 1'b0;
      free_acc_q <= '0;
      free_symbols_q <= '0;
    end else if (resume_load) begin
      free_q <= 1'b1;
      free_acc_q <= FREE_LEAD;
      free_symbols_q <= kept_q.free_symbols;
    end else begin
      if (step_en) begin
        free_q <= 1'b0;
      end
      if (step_en && (detect || framed || coast)) begin
        free_symbols_q <= '0;
      end else if (free_step && free_symbols_q != '1) begin
        free_symbols_q <= (free_symbols_q > '1 - LAG_W'(8)) ? '1 : free_symbols_q + LAG_W'(8);
      end
      if (free_q) begin
        free_acc_q <= free_acc_q - (free_step ? FREE_STEP : '0) + (ain_fly_valid ? FREE_W'(sup_fly_coast_rate) : '0);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fly_out_free_valid <= 1'b0;
      fly_out_free_frm   <= '0;
    end else begin
      fly_out_free_valid <= free_step;
      if (free_step) begin
        fly_out_free_frm <= tag;
      end
    end
  end

  // preamble window, s6 masks
  logic [SYM_PER_BEAT-1:0] win_mask;

  always_comb begin
    for (int i = 0; i < SYM_PER_BEAT; i++) begin
      win_mask[i] = framed && !closed_q && !lane_wrap[i] &&
          (pos_q + POS_W'(i) >= POS_W'(win_lo)) && (pos_q + POS_W'(i) <= POS_W'(win_hi));
    end
  end

  nsy_fsy_win u_win (
      .clk            (clk),
      .rst_n          (rst_n),
      .flush          (flush),
      .step_en        (step_en),
      .fly_win_mask   (win_mask),
      .fly_win_cand   (det_fly_cand_s5),
      .fly_win_metric (det_fly_metric_s5),
      .fly_win_info   (lane_info),
      .fly_win_pos    (pos_q[6:0]),
      .fly_win_clean  (det_fly_clean_s5),
      .fly_win_close  (close_now),
      .win_fly_valid  (dec_valid_q),
      .win_fly_outcome(dec_outcome_q),
      .win_fly_delta  (dec_delta_q),
      .win_fly_info   (dec_info_q)
  );

  // pilot alignment check
  nsy_fsy_pil u_pil (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .step_en(step_en),
      .qpsk(qpsk),
      .fly_pil_arm_ok (((state_q == FSY_LOCK) || (state_q == FSY_HOLD)) && pilots_on &&
                     !dly_fly_fade && dly_fly_fade_prev),
      .fly_pil_kill(kill),
      .fly_pil_present(framed && pilot_in_beat),
      .fly_pil_lane(pilot_lane),
      .fly_pil_bit(prbs_q[PRBS_W-1]),
      .dly_pil_x_prev(dly_fly_x_prev),
      .dly_pil_x_cur(dly_fly_x_cur),
      .dly_pil_x_next(dly_fly_x_next),
      .pil_fly_valid(pil_dec_valid_q),
      .pil_fly_delta(pil_dec_delta_q),
      .pil_rep_hold(fly_rep_hold)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      faded_since_q <= 1'b0;
    end else if (flush) begin
      faded_since_q <= 1'b0;
    end else if (step_en) begin
      if (handover) begin
        faded_since_q <= 1'b0;
      end else if (framed && dly_fly_fade) begin
        faded_since_q <= 1'b1;
      end
    end
  end

  // reload flag, a mark tagged by the step of a hand-over waits for the next one
  logic reload_next;

  assign reload_next = dly_fly_reload || (reload_since_q && !handover);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reload_since_q <= 1'b0;
    end else if (flush) begin
      reload_since_q <= 1'b0;
    end else if (step_en) begin
      reload_since_q <= reload_next;
    end
  end

  // tag register for the join stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fly_out_frm <= '0;
    end else if (flush) begin
      fly_out_frm <= '0;
    end else if (beat_en) begin
      fly_out_frm <= step_en ? tag : '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fly_out_coast <= 1'b0;
    end else if (flush) begin
      fly_out_coast <= 1'b0;
    end else if (beat_en) begin
      fly_out_coast <= step_en && coast && !detect;
    end
  end

  // a slip advance or a position step may pass a pilot untagged, so the pilot
  // bits are not trusted again before the register reloads at the frame wrap
  logic prbs_doubt_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prbs_doubt_q <= 1'b0;
    end else if (flush) begin
      prbs_doubt_q <= 1'b0;
    end else if (step_en) begin
      if (detect || (framed && wrap)) begin
        prbs_doubt_q <= 1'b0;
      end else if (framed && (dly_fly_slip_next || (delta != 6'sd0 && !pil_step))) begin
        prbs_doubt_q <= 1'b1;
      end
    end
  end

  // Pilots are not reported while the degenerate report or the reload flag is set, because a Y
  // row reload can leave the streams exchanged or the reloaded one shifted until the next hit.
  logic degen_next;

  assign degen_next = (detect || hit) ? handover_info.degen : fsy_sup_sts.degenerate;

  // unpaired flag, held from a detection or hit to the next one
  logic unpaired_next;

  assign unpaired_next = detect ? det_unpaired : (hit ? hit_unpaired : unpaired_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unpaired_q <= 1'b0;
    end else if (flush) begin
      unpaired_q <= 1'b0;
    end else if (step_en) begin
      unpaired_q <= unpaired_next;
    end
  end

  // pilot bits of the tagged beat, the seed's for the pilot of a detection beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fly_rep_bit      <= '0;
      fly_rep_doubt    <= 1'b0;
      fly_rep_degen    <= 1'b0;
      fly_rep_unpaired <= 1'b0;
      fly_rep_reload   <= 1'b0;
      fly_rep_realign  <= 1'b0;
    end else if (flush) begin
      fly_rep_bit      <= '0;
      fly_rep_doubt    <= 1'b0;
      fly_rep_degen    <= 1'b0;
      fly_rep_unpaired <= 1'b0;
      fly_rep_reload   <= 1'b0;
      fly_rep_realign  <= 1'b0;
    end else if (beat_en) begin
      fly_rep_doubt <= step_en && !detect && prbs_doubt_q;
      fly_rep_degen <= step_en && degen_next;
      fly_rep_unpaired <= step_en && unpaired_next;
      fly_rep_reload <= step_en && reload_next;
      fly_rep_realign <= step_en && pil_step;
      fly_rep_bit[0] <= detect ? PRBS_SEED_X[PRBS_W-1] : prbs_q[PRBS_W-1];
      fly_rep_bit[1] <= detect ? PRBS_SEED_Y[PRBS_W-1] : prbs_y_q[PRBS_W-1];
    end
  end

  // output correction windows, counted in output beats
  logic [3:0] rot_left_q;
  // beat s - 1 of a hit that steps by its map keeps the old tags, so it stays erased
  logic keep_first_q;
  logic [6:0] map_left_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rot_left_q <= '0;
      keep_first_q <= 1'b0;
      map_left_q <= '0;
      fly_out_rot_quadrant <= '0;
      fly_out_map_swap <= 1'b0;
      fly_out_map_offset <= '0;
      map_swap_q <= 1'b0;
      map_delay_x_q <= '0;
      map_delay_y_q <= '0;
      fsy_cpe_amb <= '0;
      fsy_eq_map <= '0;
    end else if (flush) begin
      rot_left_q <= '0;
      keep_first_q <= 1'b0;
      map_left_q <= '0;
      fly_out_rot_quadrant <= '0;
      fly_out_map_swap <= 1'b0;
      fly_out_map_offset <= '0;
      map_swap_q <= 1'b0;
      map_delay_x_q <= '0;
      map_delay_y_q <= '0;
      fsy_cpe_amb <= '0;
      fsy_eq_map <= '0;
    end else if (beat_en) begin
      fsy_cpe_amb.valid <= 1'b0;
      fsy_eq_map.valid  <= 1'b0;
      if (rot_left_q != '0) begin
        rot_left_q <= rot_left_q - 4'd1;
      end
      if (map_left_q != '0) begin
        map_left_q <= map_left_q - 7'd1;
      end
      if (step_en && handover_rot) begin
        rot_left_q <= 4'd9;
        keep_first_q <= !detect && (hit_shift != 2'd0);
        fly_out_rot_quadrant <= handover_quadrant;
        fsy_cpe_amb.valid <= 1'b1;
        fsy_cpe_amb.quadrant <= handover_quadrant;
      end
      if (step_en && handover_map) begin
        // an exchange ends on its mark in nsy_fsy_out, the count only bounds it
        map_left_q <= 7'd7 + (handover_info.sel_y ? 7'd63 : 7'(map_lead));
        fly_out_map_swap <= handover_info.sel_y;
        fly_out_map_offset <= handover_info.b_offset;
        map_swap_q <= map_swap_new;
        map_delay_x_q <= map_delay_x_new;
        map_delay_y_q <= map_delay_y_new;
        fsy_eq_map.valid <= 1'b1;
        fsy_eq_map.swap <= map_swap_new;
        fsy_eq_map.delay_x <= map_delay_x_new;
        fsy_eq_map.delay_y <= map_delay_y_new;
      end
    end
  end

  // preamble zone for the slip gate of nsy_tr, TR_LEAD symbols ahead of the next tagged beat
  // P + TR_LEAD, wrapped once at F, lies in the zone within ZONE of a frame start. P is compared
  // with bounds formed from F alone, and lock and hold are framed, so P is the framed position.
  logic signed [ZONE_W-1:0] frame_zone;
  logic signed [ZONE_W-1:0] pos_zone;
  logic signed [ZONE_W-1:0] zone_wrap_bound;
  logic signed [ZONE_W-1:0] zone_near_bound;
  logic signed [ZONE_W-1:0] zone_late_bound;
  logic signed [ZONE_W-1:0] zone_early_bound;
  logic ahead_wraps;
  logic in_zone;

  assign frame_zone = $signed(ZONE_W'(frame_len));
  assign pos_zone = $signed(ZONE_W'(pos_step));
  assign zone_wrap_bound = frame_zone - ZONE_W'(TR_LEAD);
  assign zone_near_bound = frame_zone - ZONE_W'(TR_LEAD + ZONE);
  assign zone_late_bound = 2 * frame_zone - ZONE_W'(TR_LEAD + ZONE);
  assign zone_early_bound = frame_zone - ZONE_W'(TR_LEAD - ZONE);

  assign ahead_wraps = (pos_zone >= zone_wrap_bound);
  assign in_zone = ahead_wraps ? ((pos_zone >= zone_late_bound) || (pos_zone < zone_early_bound)) :
      (pos_zone >= zone_near_bound);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsy_tr_defer <= 1'b0;
    end else if (flush) begin
      fsy_tr_defer <= 1'b0;
    end else if (step_en) begin
      fsy_tr_defer <= ((state_step == FSY_LOCK) || (state_step == FSY_HOLD)) && in_zone;
    end
  end

  assign fly_out_rot_on = (rot_left_q != '0);
  assign fly_out_keep_erased = (rot_left_q == 4'd9) && keep_first_q;
  assign fly_out_map_on = (map_left_q != '0);

  // status
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsy_sup_sts <= '0;
      fsy_sup_sts.state <= FSY_SEARCH;
      fsy_sup_sts.fnum <= '1;
    end else if (resume_load) begin
      fsy_sup_sts <= '0;
      fsy_sup_sts.state <= FSY_SEARCH;
      fsy_sup_sts.fnum <= kept_q.sts_fnum;
      fsy_sup_sts.renumbered <= kept_q.sts_renumbered;
    end else if (count_clear) begin
      fsy_sup_sts <= '0;
      fsy_sup_sts.state <= FSY_SEARCH;
      fsy_sup_sts.fnum <= '1;
    end else if (beat_en || free_step) begin
      fsy_sup_sts.frame_start <= step_en && fire;
      if (step_any) begin
        fsy_sup_sts.state  <= state_next;
        fsy_sup_sts.locked <= (state_next == FSY_LOCK) || (state_next == FSY_HOLD);
        fsy_sup_sts.fnum   <= tag.fnum;
        if (fire) begin
          fsy_sup_sts.start_tag  <= fire_side.tag;
          fsy_sup_sts.start_didx <= fire_side.didx;
          fsy_sup_sts.start_sidx <= fire_side.sidx;
          fsy_sup_sts.start_mu   <= fire_side.mu;
          fsy_sup_sts.start_lane <= fire_lane;
        end
        // every detection and hit, also a hit that makes no hand-over
        fsy_sup_sts.degenerate <= degen_next;
        if (state_q == FSY_VERIFY && hit && ambiguous) begin
          fsy_sup_sts.renumbered <= 1'b1;
        end
      end
    end
  end

  // timing for the final stage of nsy_cpe, 9 beats ahead of the flywheel
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fsy_cpe_timing <= '0;
    end else if (flush) begin
      fsy_cpe_timing <= '0;
    end else if (beat_en) begin
      if (!framed) begin
        fsy_cpe_timing <= '0;
      end else if (rem_q <= FLEN_W'(72)) begin
        fsy_cpe_timing.locked <= 1'b1;
        fsy_cpe_timing.pos <= POS_W'(FLEN_W'(72) - rem_q);
        fsy_cpe_timing.fnum <= fnum_q + 1'b1;
      end else begin
        fsy_cpe_timing.locked <= 1'b1;
        fsy_cpe_timing.pos <= pos_q + POS_W'(72);
        fsy_cpe_timing.fnum <= fnum_q;
      end
    end
  end

endmodule
