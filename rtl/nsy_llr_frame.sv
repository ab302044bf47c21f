module nsy_llr_frame
  import nsy_pkg::*;
(
    input  logic                                               clk,
    input  logic                                               rst_n,
    input  logic                                               flush,
    input  logic                                               beat_en,
    input  logic      [             1:0]                       bits_log2,
    input  logic                                               pilots_on,
    input  logic      [      PSPC_W-1:0]                       spacing,
    input  logic      [      FLEN_W-1:0]                       frame_len,
    input  logic                                               calc_frame_valid_l2,
    // verilator lint_off UNUSEDSIGNAL
    // tentative frames are placed like verified ones
    input  frm_side_t                                          calc_frame_side_l2,
    // verilator lint_on UNUSEDSIGNAL
    input  logic      [SYM_PER_BEAT-1:0][      3:0][LLR_W-1:0] calc_frame_llr_l2,
    input  logic      [SYM_PER_BEAT-1:0]                       calc_frame_forced_l2,
    output logic                                               frame_place_valid_l3,
    output logic                                               frame_place_close_before_l3,
    output logic                                               frame_place_discard_before_l3,
    output logic                                               frame_place_start_l3,
    output logic                                               frame_place_close_after_l3,
    output logic      [             6:0]                       frame_place_zeros_l3,
    output logic      [             5:0]                       frame_place_count_l3,
    output logic      [      FNUM_W-1:0]                       frame_place_fnum_l3,
    output logic      [LLR_PER_BEAT-1:0][LLR_W-1:0]            frame_place_llr_l3,
    output logic      [LLR_PER_BEAT-1:0]                       frame_place_forced_l3,
    output logic      [             5:0]                       frame_place_discard_l3
);

  localparam int unsigned PEXP_W = POS_W + 1;
  localparam int unsigned MAX_SKIP = 16;

  typedef enum logic [1:0] {
    TRACK_IDLE    = 2'd0,
    TRACK_RUN     = 2'd1,
    TRACK_DISCARD = 2'd2
  } track_e;

  track_e mode_q;
  logic [FNUM_W-1:0] fc_q;
  logic [PEXP_W-1:0] pexp_q;
  logic [PEXP_W-1:0] pilot_next_q;
  logic pre_q;

  // lane classes
  logic [SYM_PER_BEAT-1:0] framed;
  logic [SYM_PER_BEAT-1:0] payload;
  logic [SYM_PER_BEAT-1:0] idle;
  logic [SYM_PER_BEAT-1:0] preamble;
  logic any_framed;
  logic [2:0] last_framed;
  logic idle_before;
  logic idle_after;

  always_comb begin
    for (int i = 0; i < SYM_PER_BEAT; i++) begin
      framed[i] = (calc_frame_side_l2.cls[i] == CLS_PILOT) ||
          (calc_frame_side_l2.cls[i] == CLS_PAYLOAD);
      payload[i] = (calc_frame_side_l2.cls[i] == CLS_PAYLOAD);
      idle[i] = (calc_frame_side_l2.cls[i] == CLS_IDLE);
      preamble[i] = (calc_frame_side_l2.cls[i] == CLS_PREAMBLE);
    end
    any_framed  = |framed;
    last_framed = '0;
    idle_before = 1'b0;
    idle_after  = 1'b0;
    for (int i = 0; i < SYM_PER_BEAT; i++) begin
      if (framed[i]) begin
        last_framed = 3'(i);
      end
    end
    for (int i = 0; i < SYM_PER_BEAT; i++) begin
      if (idle[i] && any_framed && i < int'(last_framed)) begin
        idle_before = 1'b1;
      end
      if (idle[i] && (!any_framed || i > int'(last_framed))) begin
        idle_after = 1'b1;
      end
    end
  end

  // frame change
  logic same_frame;
  logic start;
  logic end_normal;
  logic end_early;
  logic [PEXP_W-1:0] pexp_use;
  logic [PEXP_W-1:0] pilot_use;

  assign same_frame = (mode_q != TRACK_IDLE) && (calc_frame_side_l2.fnum == fc_q);
  assign start = calc_frame_valid_l2 && any_framed && !same_frame;
  assign end_normal = start && (mode_q == TRACK_RUN) && !idle_before && pre_q &&
      (calc_frame_side_l2.fnum == fc_q + 1'b1);
  assign end_early = start && (mode_q == TRACK_RUN) && !end_normal;
  assign pexp_use = start ? PEXP_W'(64) : pexp_q;
  assign pilot_use = start ? PEXP_W'(64) : pilot_next_q;

  // accepted lanes and skip
  logic [SYM_PER_BEAT-1:0] accepted;
  logic any_accepted;
  logic [PEXP_W-1:0] first_pos;
  logic [PEXP_W-1:0] next_pos;
  logic [PEXP_W-1:0] skip;
  logic large_skip;
  logic skip_pilot;
  logic [3:0] payload_count;
  logic run_after;

  assign run_after = start || (mode_q == TRACK_RUN);

  always_comb begin
    logic found;
    found = 1'b0;
    first_pos = '0;
    payload_count = '0;
    for (int i = 0; i < SYM_PER_BEAT; i++) begin
      accepted[i] = calc_frame_valid_l2 && framed[i] &&
          (PEXP_W'(calc_frame_side_l2.pos) + PEXP_W'(i) >= pexp_use);
      if (accepted[i] && !found) begin
        found = 1'b1;
        first_pos = PEXP_W'(calc_frame_side_l2.pos) + PEXP_W'(i);
      end
      if (accepted[i] && payload[i]) begin
        payload_count = payload_count + 4'd1;
      end
    end
    any_accepted = found;
    next_pos = PEXP_W'(calc_frame_side_l2.pos) + PEXP_W'(last_framed) + PEXP_W'(1);
    skip = first_pos - pexp_use;
    large_skip = run_after && any_accepted && (skip > PEXP_W'(MAX_SKIP));
    skip_pilot = pilots_on && (pilot_use < first_pos);
  end

  // pilot tracker
  logic [PEXP_W-1:0] pilot_after;

  always_comb begin
    pilot_after = pilot_use;
    if (pilots_on && pilot_after < next_pos) begin
      pilot_after = pilot_after + PEXP_W'(spacing);
    end
    if (pilots_on && pilot_after < next_pos) begin
      pilot_after = pilot_after + PEXP_W'(spacing);
    end
  end

  // compaction of accepted payload lanes
  logic [LLR_PER_BEAT-1:0][LLR_W-1:0] packed_llr;
  logic [LLR_PER_BEAT-1:0] packed_forced;

  always_comb begin
    logic [SYM_PER_BEAT-1:0][2:0] slot;
    logic [3:0] count;
    count = '0;
    for (int i = 0; i < SYM_PER_BEAT; i++) begin
      slot[i] = count[2:0];
      if (accepted[i] && payload[i]) begin
        count = count + 4'd1;
      end
    end
    packed_llr = '0;
    packed_forced = '0;
    for (int s = 0; s < LLR_PER_BEAT; s++) begin
      int group;
      int rail;
      group = s >> bits_log2;
      rail  = s & ((1 << bits_log2) - 1);
      for (int i = 0; i < SYM_PER_BEAT; i++) begin
        if (accepted[i] && payload[i] && int'(slot[i]) == group) begin
          packed_llr[s] = calc_frame_llr_l2[i][rail];
          packed_forced[s] = calc_frame_forced_l2[i];
        end
      end
    end
  end

  // a skip of up to 16 positions over the end of frame fc, by a slip or a coast catch-up,
  // leaves p_exp to F - 1 unplaced, and the fill completes a codeword cut there
  localparam int unsigned TAIL_W = PEXP_W + 1;

  logic tail;
  logic [4:0] tail_len;
  logic [PEXP_W-1:0] tail_end;
  logic tail_pilot;
  logic [4:0] tail_payload;

  assign tail = calc_frame_valid_l2 && (mode_q == TRACK_RUN) &&
      (calc_frame_side_l2.cls[0] == CLS_PREAMBLE) && (calc_frame_side_l2.fnum == fc_q + 1'b1) &&
      (TAIL_W'(pexp_q) + TAIL_W'(MAX_SKIP) >= TAIL_W'(frame_len) + TAIL_W'(calc_frame_side_l2.pos));
  assign tail_len = 5'(frame_len - FLEN_W'(pexp_q));
  assign tail_end = PEXP_W'(frame_len);
  assign tail_pilot = pilots_on && (pilot_next_q < tail_end);
  assign tail_payload = tail_len - 5'(tail_pilot);

  // placement request
  logic place_run;
  logic place_discard_lanes;

  assign place_run = run_after && any_accepted && !large_skip;
  assign place_discard_lanes = calc_frame_valid_l2 && any_accepted &&
      (large_skip || (!start && mode_q == TRACK_DISCARD));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_place_valid_l3 <= 1'b0;
      frame_place_close_before_l3 <= 1'b0;
      frame_place_discard_before_l3 <= 1'b0;
      frame_place_start_l3 <= 1'b0;
      frame_place_close_after_l3 <= 1'b0;
      frame_place_zeros_l3 <= '0;
      frame_place_count_l3 <= '0;
      frame_place_discard_l3 <= '0;
    end else if (flush) begin
      frame_place_valid_l3 <= 1'b0;
      frame_place_close_before_l3 <= 1'b0;
      frame_place_discard_before_l3 <= 1'b0;
      frame_place_start_l3 <= 1'b0;
      frame_place_close_after_l3 <= 1'b0;
      frame_place_zeros_l3 <= '0;
      frame_place_count_l3 <= '0;
      frame_place_discard_l3 <= '0;
    end else if (beat_en) begin
      frame_place_valid_l3 <= calc_frame_valid_l2;
      frame_place_close_before_l3 <= end_early || (large_skip && !start && mode_q == TRACK_RUN);
      frame_place_discard_before_l3 <= end_normal;
      frame_place_start_l3 <= start;
      frame_place_close_after_l3 <= calc_frame_valid_l2 && idle_after;
      if (place_run) begin
        frame_place_zeros_l3 <= 7'((skip - PEXP_W'(skip_pilot)) << bits_log2);
      end else if (tail) begin
        frame_place_zeros_l3 <= 7'(tail_payload) << bits_log2;
      end else begin
        frame_place_zeros_l3 <= '0;
      end
      frame_place_count_l3   <= place_run ? 6'(payload_count << bits_log2) : '0;
      frame_place_discard_l3 <= place_discard_lanes ? 6'(payload_count << bits_log2) : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_en) begin
      frame_place_fnum_l3 <= calc_frame_side_l2.fnum;
      frame_place_llr_l3 <= packed_llr;
      frame_place_forced_l3 <= packed_forced;
    end
  end

  // tracking state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_q <= TRACK_IDLE;
      fc_q <= '0;
      pexp_q <= PEXP_W'(64);
      pilot_next_q <= PEXP_W'(64);
      pre_q <= 1'b0;
    end else if (flush) begin
      mode_q <= TRACK_IDLE;
      fc_q <= '0;
      pexp_q <= PEXP_W'(64);
      pilot_next_q <= PEXP_W'(64);
      pre_q <= 1'b0;
    end else if (beat_en && calc_frame_valid_l2) begin
      if (start) begin
        fc_q <= calc_frame_side_l2.fnum;
      end
      if (large_skip) begin
        mode_q <= TRACK_DISCARD;
      end else if (start) begin
        mode_q <= TRACK_RUN;
      end
      if (idle_after) begin
        mode_q <= TRACK_IDLE;
      end
      if (run_after && any_accepted && !large_skip) begin
        pexp_q <= next_pos;
        pilot_next_q <= pilot_after;
      end else if (tail) begin
        pexp_q <= tail_end;
        if (tail_pilot) begin
          pilot_next_q <= pilot_next_q + PEXP_W'(spacing);
        end
      end else if (start) begin
        pexp_q <= pexp_use;
        pilot_next_q <= pilot_use;
      end
      pre_q <= start ? 1'b0 : (pre_q || (|preamble));
    end
  end

endmodule
