module nsy_fsy_chk
  import nsy_pkg::*;
  import nsy_fsy_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic                      flush,
    input logic                      beat_en,
    input logic                      step_en,
    input fsy_state_e                state_q,
    input logic                      detect,
    input logic                      hit,
    input logic                      dual,
    input cand_info_t   [SYM_PER_BEAT-1:0] lane_info,
    input cand_info_t                dec_info_q,
    input logic                      fire,
    input logic         [       2:0] fire_lane,
    input logic signed  [       5:0] delta,
    input logic                      dly_fly_slip,
    input logic                      dly_fly_slip_next,
    input logic         [FLEN_W-1:0] frame_len,
    input frm_side_t                 tag,
    input fsy_cpe_amb_t              fsy_cpe_amb,
    input eq_map_t                   fsy_eq_map,
    input fsy_sts_t                  fsy_sup_sts,
    input logic         [ POS_W-1:0] pos_q,
    input logic         [FNUM_W-1:0] fnum_q,
    input logic         [       2:0] det_lane,
    input logic                      coast,
    input logic                      behind,
    input logic                      resume_q,
    input logic                      numbered_q,
    input logic         [      19:0] lag_q,
    input logic                      free_step
);

  // symbol index of every frame start outside search
  longint step_count_q;
  longint last_start_q;
  logic   last_valid_q;
  logic   disturbed_q;
  longint start_index;
  logic   spacing_ok;

  assign start_index = 64'(8) * (step_count_q - 64'(1)) + 64'(fire_lane);
  assign spacing_ok = !last_valid_q || disturbed_q ||
      (start_index - last_start_q == 64'(frame_len));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_count_q <= '0;
      last_start_q <= '0;
      last_valid_q <= 1'b0;
      disturbed_q  <= 1'b0;
    end else if (flush) begin
      step_count_q <= '0;
      last_start_q <= '0;
      last_valid_q <= 1'b0;
      disturbed_q  <= 1'b0;
    end else if (step_en) begin
      step_count_q <= step_count_q + 64'(1);
      if (detect || state_q == FSY_SEARCH) begin
        last_valid_q <= 1'b0;
        disturbed_q  <= 1'b0;
      end else if (fire) begin
        last_start_q <= start_index;
        last_valid_q <= 1'b1;
        disturbed_q  <= (delta != 0) || dly_fly_slip_next;
      end else if ((delta != 0) || dly_fly_slip_next) begin
        disturbed_q <= 1'b1;
      end
    end
  end

  // verilator lint_off SYNCASYNCNET
  // the assertions sample the asynchronous reset synchronously in disable iff

  // the flywheel wraps once per frame length
  a_wrap_spacing :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      step_en && fire && !detect && state_q != FSY_SEARCH |-> spacing_ok);

  // positions stay inside the frame
  a_pos_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      step_en && state_q != FSY_SEARCH |-> 19'(tag.pos) < frame_len);

  // search tags nothing but coast beats, which are tentative
  a_search_idle :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      step_en && state_q == FSY_SEARCH && !detect && !coast |-> tag.cls == '0);

  a_coast_tentative :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      step_en && coast && !detect |-> tag.tentative);

  // hand-over pulses last one beat
  a_amb_one_beat :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      beat_en && fsy_cpe_amb.valid |=> !fsy_cpe_amb.valid);

  a_map_one_beat :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      beat_en && fsy_eq_map.valid |=> !fsy_eq_map.valid);

  // rows on one polarization are reloaded, not ordered
  a_map_not_degenerate :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      fsy_eq_map.valid |-> !fsy_sup_sts.degenerate);

  // a dp preamble without pattern b hands nothing over, and the next paired hit does
  cand_info_t chosen;
  int det_shift;
  logic chosen_unpaired;
  logic unpaired_seen_q;

  assign chosen = detect ? lane_info[det_lane] : dec_info_q;
  assign chosen_unpaired = dual && !chosen.degen && !chosen.b_found;

  // a map that delays the stream of pattern a moves the frame with it
  assign det_shift = (lane_info[det_lane].b_found && !lane_info[det_lane].degen &&
      $signed(lane_info[det_lane].b_offset) > 0) ? int'(lane_info[det_lane].b_offset) : 0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unpaired_seen_q <= 1'b0;
    end else if (flush) begin
      unpaired_seen_q <= 1'b0;
    end else if (step_en && (detect || hit)) begin
      unpaired_seen_q <= chosen_unpaired;
    end
  end

  a_unpaired_no_handover :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      step_en && (detect || hit) && chosen_unpaired |=> !fsy_cpe_amb.valid && !fsy_eq_map.valid);

  a_paired_after_unpaired :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      step_en && hit && !detect && !chosen_unpaired && unpaired_seen_q |=> fsy_cpe_amb.valid);

  // state moves only on steps
  a_state_on_step :
  assert property (@(posedge clk) disable iff (!rst_n || flush) !step_en |=> $stable(state_q));

  // verilator lint_on SYNCASYNCNET

  // reference count of symbols, wrapped once at the frame length
  logic framed;
  logic [FLEN_W+1:0] ref_sum;
  logic [FLEN_W-1:0] ref_pos_q;
  logic [FNUM_W-1:0] ref_fnum_q;
  logic [FNUM_W-1:0] fired_q;
  logic [FNUM_W-1:0] reported;
  logic [FNUM_W-1:0] detect_expected;
  logic boundary_in_beat;

  assign framed = (state_q != FSY_SEARCH);
  assign ref_sum = (FLEN_W + 2)'(ref_pos_q) + (FLEN_W + 2)'(8) + (FLEN_W + 2)'(delta) +
      (dly_fly_slip_next ? (FLEN_W + 2)'(8) : '0);
  assign boundary_in_beat = 32'(ref_pos_q) + 32'd7 >= 32'(frame_len);
  assign reported = boundary_in_beat ? fnum_q + 1'b1 : fnum_q;

  // a detection continues a numbered count and starts the next frame otherwise
  assign detect_expected = numbered_q ? fnum_q : fnum_q + 1'b1;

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
      if (detect) begin
        ref_pos_q <= FLEN_W'(71 - int'(det_lane) - det_shift);
        ref_fnum_q <= detect_expected;
        fired_q <= detect_expected;
      end else if (framed) begin
        if ($signed(ref_sum) >= $signed((FLEN_W + 2)'(frame_len))) begin
          ref_pos_q <= FLEN_W'(ref_sum - (FLEN_W + 2)'(frame_len));
          ref_fnum_q <= ref_fnum_q + 1'b1;
        end else begin
          ref_pos_q <= FLEN_W'(ref_sum);
        end
        if (fire) fired_q <= reported;
      end
    end
  end

  // verilator lint_off SYNCASYNCNET

  // one frame number per frame length of counted symbols, with or without signal
  a_frame_count :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      framed |-> (pos_q == POS_W'(ref_pos_q)) && (fnum_q == ref_fnum_q));

  a_detect_number :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      step_en && detect |-> tag.fnum == detect_expected);

  // one frame start per frame, on the beat that holds symbol 0
  a_start_once :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      step_en && framed && !detect && fire |-> reported == fired_q + 1'b1);

  a_start_at_boundary :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      step_en && framed && !detect && boundary_in_beat |->
      fire && (32'(fire_lane) == 32'(frame_len) - 32'(ref_pos_q)));

  a_start_not_missed :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      step_en && framed && !detect && fnum_q != fired_q |-> fire);

  // verilator lint_on SYNCASYNCNET

  // the numbered count, coast position plus lag, advances by the symbols of each beat in search
  longint count_now;
  longint count_before_q;
  longint count_step_q;
  logic   count_check_q;

  assign count_now = longint'(fnum_q) * longint'(frame_len) + longint'(pos_q) + longint'(lag_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_check_q <= 1'b0;
      count_before_q <= '0;
      count_step_q <= '0;
    end else if (flush) begin
      count_check_q <= 1'b0;
    end else if (step_en) begin
      // a preamble found with the count behind moves the count to the signal
      count_check_q <= coast && !detect && !behind && !resume_q && (count_now < 64'h0000_0000_ffff_0000);
      count_before_q <= count_now;
      count_step_q <= 64'(8) + (dly_fly_slip_next ? 64'(8) : 64'(0));
    end
  end

  // verilator lint_off SYNCASYNCNET
  a_coast_count :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      count_check_q |-> count_now == count_before_q + count_step_q);
  // verilator lint_on SYNCASYNCNET

  // a free step tags a coast beat in search and moves the count by exactly 8
  logic   free_check_q;
  longint free_before_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_check_q  <= 1'b0;
      free_before_q <= '0;
    end else begin
      free_check_q  <= free_step;
      free_before_q <= count_now;
    end
  end

  a_free_coast :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_step |-> state_q == FSY_SEARCH && coast && !detect && !step_en && tag.tentative);

  a_free_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_check_q && numbered_q |-> count_now == free_before_q + 64'(8));

  logic unused_ok;
  assign unused_ok = dly_fly_slip;

endmodule

bind nsy_fsy_fly nsy_fsy_chk u_nsy_fsy_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .flush            (flush),
    .beat_en          (beat_en),
    .step_en          (step_en),
    .state_q          (state_q),
    .detect           (detect),
    .hit              (hit),
    .dual             (dual),
    .lane_info        (lane_info),
    .dec_info_q       (dec_info_q),
    .fire             (fire),
    .fire_lane        (fire_lane),
    .delta            (delta),
    .dly_fly_slip     (dly_fly_slip),
    .dly_fly_slip_next(dly_fly_slip_next),
    .frame_len        (frame_len),
    .tag              (tag),
    .fsy_cpe_amb      (fsy_cpe_amb),
    .fsy_eq_map       (fsy_eq_map),
    .fsy_sup_sts      (fsy_sup_sts),
    .pos_q            (pos_q),
    .fnum_q           (fnum_q),
    .det_lane         (det_lane),
    .coast            (coast),
    .behind           (behind),
    .resume_q         (resume_q),
    .numbered_q       (numbered_q),
    .lag_q            (lag_q),
    .free_step        (free_step)
);
