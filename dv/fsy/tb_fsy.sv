module tb_fsy;
  import nsy_pkg::*;

  localparam int AMP_BPSK = 100;
  localparam int AMP_QPSK = 71;
  localparam int NOISE = 24;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  // power-on reset falls at time 0, so that the asynchronous resets see an edge
  initial rst_n = 1'b0;

  always #1 clk = ~clk;

  mode_e mode;
  fsy_cfg_t cfg;
  fsy_ctl_t ctl;
  fade_t fade;
  logic in_valid;
  sym_beat_t in_beat;
  logic in_exchange;
  logic in_reload;
  logic out_valid;
  frm_beat_t out_beat;
  fsy_cpe_amb_t amb;
  fsy_cpe_timing_t timing;
  eq_map_t eq_map;
  fsy_sts_t sts;
  fsy_cpe_ref_t ref_out;
  logic defer;

  nsy_fsy u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .csr_fsy_mode  (mode),
      .csr_fsy_cfg   (cfg),
      .sup_fsy_ctl   (ctl),
      .sup_fsy_fade  (fade),
      .ain_fsy_valid (1'b1),
      .cpe_fsy_valid (in_valid),
      .cpe_fsy_beat  (in_beat),
      .cpe_fsy_exchange(in_exchange),
      .cpe_fsy_reload(in_reload),
      .fsy_llr_valid (out_valid),
      .fsy_llr_beat  (out_beat),
      .fsy_cpe_amb   (amb),
      .fsy_cpe_timing(timing),
      .fsy_cpe_ref   (ref_out),
      .fsy_tr_defer  (defer),
      .fsy_eq_map    (eq_map),
      .fsy_sup_sts   (sts)
  );

  int passed = 0;
  int failed = 0;

  // cycle watchdog, so that a hung run fails here and not at the wall-clock limit of a runner
  localparam longint WATCHDOG_DEFAULT = 400_000;
  longint watchdog_limit = WATCHDOG_DEFAULT;
  longint watchdog_cycles = 0;

  initial begin
    void'($value$plusargs("watchdog=%d", watchdog_limit));
  end

  always @(posedge clk) begin
    watchdog_cycles <= watchdog_cycles + 1;
    if (watchdog_cycles == watchdog_limit) begin
      $display("watchdog: no finish after %0d cycles", watchdog_limit);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $finish;
    end
  end

  final $display("%0d cycles", watchdog_cycles);

  // scenario settings
  int frame_len;
  int pilot_spacing_int;
  int first_start;
  int chan_quadrant;
  int nosig_from;
  int lost_at;
  // a Y row reload mark on this beat, as the detector of nsy_eq raises one on its own, open
  // until the first hand-over after it
  longint reload_mark_at;
  bit reload_open;
  longint reload_amb_at;
  int reload_withheld;
  int reload_pulses;
  int dup_at;
  longint turn_from;
  int turn_by;
  // the signal steps back by jump_len symbols at beats jump_first and jump_second
  int jump_len;
  longint jump_first;
  longint jump_second;
  longint jump_check_from;
  int fade_from;
  int fade_len;
  int sparse;
  int qpsk;
  bit pilot_bits[];
  bit pilot_bits_y[];
  int dual;
  int chan_cross;
  longint map_from;
  int map_swap;
  int map_swap_before;
  // map delays of the output streams, as nsy_eq applies them
  int map_delay[2];
  int map_delay_before[2];
  int map_pulses;
  // beats from a map request to the first beat with the new map, as in the block
  localparam longint EQ_LEAD = 48;
  // Both rows of nsy_eq on the transmitted stream pair_stream from beat pair_from, the Y row
  // pair_delay symbols late. The testbench reloads the Y row RELOAD_LEAD beats after the
  // degenerate report rises, and the rows then carry pair_stream on X and the other on Y.
  localparam longint RELOAD_LEAD = 50;
  int pair_stream;
  int pair_delay;
  // symbols by which the reloaded row is late, negative when early
  int reload_shift;
  longint pair_from;
  longint pair_until;
  int degenerate_rises;
  bit degenerate_prev;
  bit left_lock;
  longint symbols_from;
  int pair_symbols;
  int pair_reports;
  int err_pair_reports;

  // transmitted stream early_stream leaves the channel early_by symbols early
  int early_stream;
  int early_by;
  // pattern B replaced by data on stream Y in the frames that start from b_absent_from up to
  // b_absent_until (symbol indices)
  longint b_absent_from;
  longint b_absent_until;
  // input beats erased until the first hand-over applies, as nsy_cpe leaves them unresolved
  bit cpe_unresolved;
  longint resolved_from;
  // output beats before this one are not checked
  longint check_from_beat;
  int erased_payload;
  int unerased_early;
  longint first_amb_t;
  longint last_amb_t;
  int reports_before_amb;
  longint gap_from;
  longint gap_until;
  int reports_gap;
  longint sign_check_from;
  int late_reports;
  int err_late_reports;

  // emulated nsy_cpe ambiguity correction
  int fix_quadrant;
  longint fix_from;
  int fix_quadrant_next;

  // scenario results
  longint beats_in;
  longint beats_out;
  int err_tags;
  int err_symbols;
  int err_starts;
  int err_tentative;
  int framed_beats;
  int coast_beats;
  int first_frame;
  int fnum_offset;
  bit fnum_known;
  int start_events;
  int amb_pulses;
  int amb_quadrant;
  int search_after_loss;
  longint last_state_beat;
  fsy_state_e prev_state;
  longint first_event;
  longint last_event;

  // pilot reports, map boundary and preamble zone
  sym_beat_t sent_beat[longint];
  bit check_ref;
  int reports_seen;
  int reports_checked;
  int err_reports;
  int boundaries_seen;
  int err_boundary;
  longint map_at;
  int defer_beats;
  int err_defer;
  int err_trust;
  int reports_resumed;
  int reports_early;

  // own copy of the pilot alignment check after a fade, for the report gate
  bit gate_on;
  bit gate_active;
  int gate_count;
  int gate_sum_re[2][3];
  int gate_sum_im[2][3];
  longint gate_first;
  longint gate_end;
  int gate_delta;
  int gate_pilots;
  int gate_sent;
  int gate_withheld;
  int gate_first_sent;
  int err_gate;
  int realigns_seen;
  int realign_left;
  int gate_erased;

  function automatic int unsigned hash(input longint g, input int salt);
    int unsigned h;
    h = 32'(g) * 32'h9e37_79b1 ^ 32'(salt) * 32'h85eb_ca6b;
    h = h ^ (h >> 15);
    h = h * 32'h2c1b_3c6d;
    h = h ^ (h >> 12);
    return h;
  endfunction

  function automatic int class_of(input int pos);
    if (pos < PREAMBLE_LEN) return int'(CLS_PREAMBLE);
    if (cfg.pilots_on && ((pos - 64) % pilot_spacing_int) == 0) return int'(CLS_PILOT);
    return int'(CLS_PAYLOAD);
  endfunction

  // transmitted signs of rails re and im, +1 for bit 0
  task automatic tx_signs(input longint g, input int stream, output int sign_re,
                          output int sign_im);
    int pos;
    int bit_re;
    int bit_im;
    bit_re = int'(hash(g, 1 + 10 * stream) & 1);
    bit_im = int'(hash(g, 2 + 10 * stream) & 1);
    if (g >= first_start) begin
      pos = int'((g - first_start) % frame_len);
      if (pos < PREAMBLE_LEN) begin
        longint start;
        start = g - pos;
        if (stream == 0 || start < b_absent_from || start >= b_absent_until) begin
          bit_re = (stream == 0) ? int'(cfg.pattern_a[pos]) : int'(cfg.pattern_b[pos]);
          bit_im = bit_re;
        end
      end else if (class_of(pos) == int'(CLS_PILOT)) begin
        bit_re = (stream == 0) ? int'(pilot_bits[(pos-64)/pilot_spacing_int]) :
            int'(pilot_bits_y[(pos-64)/pilot_spacing_int]);
        bit_im = bit_re;
      end
    end
    sign_re = bit_re ? -1 : 1;
    sign_im = bit_im ? -1 : 1;
  endtask

  function automatic longint jump_shift(input longint n);
    longint shift;
    shift = 0;
    if (jump_first >= 0 && n >= jump_first) shift += jump_len;
    if (jump_second >= 0 && n >= jump_second) shift += jump_len;
    return shift;
  endfunction

  function automatic int noise(input longint g, input int salt);
    return int'(hash(g, salt) % (2 * NOISE + 1)) - NOISE;
  endfunction

  task automatic make_beat(input longint n, output sym_beat_t beat);
    int quadrant;
    beat = '0;
    quadrant = (n >= fix_from) ? (chan_quadrant - fix_quadrant_next) & 3 :
        (chan_quadrant - fix_quadrant) & 3;
    if (turn_from >= 0 && n >= turn_from) quadrant = (quadrant + turn_by) & 3;
    for (int k = 0; k < 2 * SYM_PER_BEAT; k++) begin
      longint g;
      int i;
      int stream;
      int out_y;
      int sign_re;
      int sign_im;
      int re;
      int im;
      int rot_re;
      int rot_im;
      i = k % SYM_PER_BEAT;
      out_y = k / SYM_PER_BEAT;
      if (out_y == 1 && dual == 0) continue;
      stream = out_y ^ (chan_cross ^ ((n >= map_from) ? map_swap : map_swap_before));
      g = 8 * n + i - ((n >= map_from) ? map_delay[out_y] : map_delay_before[out_y]);
      if (pair_stream >= 0 && n >= pair_from && n < pair_until) begin
        stream = pair_stream;
        if (out_y != 0) g = g - pair_delay;
      end
      // the reloaded row is the Y row of nsy_eq, on the output the map gives it
      if (pair_stream >= 0 && n >= pair_until &&
          (out_y ^ ((n >= map_from) ? map_swap : map_swap_before)) == 1) begin
        g = g - reload_shift;
      end
      if (early_stream >= 0 && stream == early_stream) g = g + early_by;
      if (lost_at >= 0 && n >= lost_at) g = g + 1;
      if (dup_at >= 0 && n >= dup_at) g = g - 1;
      g = g - jump_shift(n);
      tx_signs(g, stream, sign_re, sign_im);
      if (nosig_from >= 0 && n >= nosig_from) begin
        re = noise(g, 3);
        im = noise(g, 4);
      end else if (qpsk != 0) begin
        re = AMP_QPSK * sign_re + noise(g, 3);
        im = AMP_QPSK * sign_im + noise(g, 4);
      end else begin
        re = AMP_BPSK * sign_re + noise(g, 3);
        im = noise(g, 4);
      end
      unique case (quadrant)
        1: begin
          rot_re = -im;
          rot_im = re;
        end
        2: begin
          rot_re = -re;
          rot_im = -im;
        end
        3: begin
          rot_re = im;
          rot_im = -re;
        end
        default: begin
          rot_re = re;
          rot_im = im;
        end
      endcase
      if (out_y != 0) begin
        beat.y[i].re = SYM_W'(rot_re);
        beat.y[i].im = SYM_W'(rot_im);
      end else begin
        beat.x[i].re = SYM_W'(rot_re);
        beat.x[i].im = SYM_W'(rot_im);
      end
    end
    if (cpe_unresolved && n < resolved_from) beat.side.erase = '1;
    beat.side.tag  = TAG_W'(n);
    beat.side.fade = (fade_len > 0 && n >= fade_from && n < fade_from + fade_len);
    beat.side.didx = DIDX_W'(n);
  endtask

  function automatic int gate_metric(input int o);
    int metric;
    metric = 0;
    for (int part = 0; part < 2; part++) begin
      metric += (gate_sum_re[part][o] < 0) ? -gate_sum_re[part][o] : gate_sum_re[part][o];
      if (qpsk != 0) metric += (gate_sum_im[part][o] < 0) ? -gate_sum_im[part][o] : gate_sum_im[part][o];
    end
    return metric;
  endfunction

  // report gate and realign mark of output beat b, from the unit's own tags
  task automatic check_gate(input longint b);
    int lane;
    bit withheld;
    bit want_realign;
    bit want_erase;
    lane = -1;
    for (int i = 0; i < SYM_PER_BEAT; i++) begin
      if (out_beat.frm.cls[i] == CLS_PILOT) lane = i;
    end
    if (!gate_active && b == longint'(fade_from + fade_len) && sts.locked) begin
      gate_active = 1'b1;
      gate_count  = 0;
      gate_end    = -1;
      gate_delta  = 0;
      for (int part = 0; part < 2; part++) begin
        for (int o = 0; o < 3; o++) begin
          gate_sum_re[part][o] = 0;
          gate_sum_im[part][o] = 0;
        end
      end
    end
    want_realign = 1'b0;
    withheld = 1'b0;
    if (gate_active) begin
      if (lane >= 0 && gate_count < 8) begin
        int pos;
        int sign;
        pos  = (int'(out_beat.frm.pos) + lane) % frame_len;
        sign = pilot_bits[(pos-64)/pilot_spacing_int] ? -1 : 1;
        // nsy_cpe resolves from the first report and turns from 12 beats after it
        if (gate_count == 0) gate_first = b;
        for (int o = 0; o < 3; o++) begin
          longint g;
          int part;
          cplx_t point;
          g = 8 * b + lane + o - 1;
          part = (g / 8 >= gate_first + 12) ? 1 : 0;
          point = sent_beat[g/8].x[int'(g%8)];
          gate_sum_re[part][o] += (point.re >= 0) ? sign : -sign;
          gate_sum_im[part][o] += (point.im >= 0) ? sign : -sign;
        end
        gate_count++;
        if (gate_count == 8) begin
          int best;
          best = (gate_metric(0) >= gate_metric(2)) ? 0 : 2;
          gate_end = b + 4;
          if (gate_metric(best) > gate_metric(1) && gate_metric(best) >= ((qpsk != 0) ? 14 : 8)) begin
            gate_delta = 1 - best;
          end
        end
      end
      withheld = (gate_metric(0) > gate_metric(1)) || (gate_metric(2) > gate_metric(1));
      want_realign = (b == gate_end) && (gate_delta != 0);
      if (lane >= 0 && !want_realign) begin
        gate_pilots++;
        if (ref_out.pilot) gate_sent++;
        if (withheld) gate_withheld++;
        if (gate_pilots == 1) gate_first_sent = ref_out.pilot;
        if (ref_out.pilot == withheld) begin
          if (err_gate < 5) begin
            $display("gate beat %0d: pilot %0d, own sums withhold %0d", b, ref_out.pilot, withheld);
          end
          err_gate++;
        end
      end
      if (b == gate_end) gate_active = 1'b0;
    end
    // the 9 beats after a realign leave erased
    want_erase = realign_left > 0;
    if (want_erase) gate_erased++;
    if (out_beat.sym.side.erase != (want_erase ? 8'hff : 8'h00)) begin
      if (err_gate < 5) begin
        $display("erase beat %0d: 0x%02x, want %0d", b, out_beat.sym.side.erase, want_erase);
      end
      err_gate++;
    end
    if (want_realign) realign_left = 9;
    else if (realign_left > 0) realign_left--;
    if (ref_out.realign) realigns_seen++;
    if (ref_out.realign != want_realign || (want_realign && ref_out.pilot)) begin
      if (err_gate < 5) $display("realign beat %0d: %0d, want %0d", b, ref_out.realign, want_realign);
      err_gate++;
    end
  endtask

  // output checks against the transmitted frame structure
  task automatic check_output();
    longint b;
    b = beats_out;
    beats_out++;
    if (gate_on) check_gate(b);
    for (int i = 0; i < SYM_PER_BEAT; i++) begin
      longint g;
      int cls;
      int pos;
      int frame;
      int true_pos;
      int true_frame;
      int sign_re;
      int sign_im;
      g = 8 * b + i;
      if (dup_at >= 0 && b >= dup_at) begin
        g = g - 1;
        if (gate_end < 0 || b <= gate_end) continue;
      end
      if (lost_at >= 0 && b >= lost_at) begin
        g = g + 1;
        // tags are checked again from the step of the pilot check on
        if (b < lost_at + 40 || (gate_on && (gate_end < 0 || b <= gate_end))) continue;
      end
      if (jump_first >= 0) begin
        g = g - jump_shift(b);
        // the count is off the signal from the first step back until the last lock
        if (b >= jump_first && b < jump_check_from) continue;
      end
      if (b < check_from_beat) continue;
      cls = int'(out_beat.frm.cls[i]);
      if (cls == int'(CLS_IDLE)) continue;
      pos   = int'(out_beat.frm.pos) + i;
      frame = int'(out_beat.frm.fnum);
      if (pos >= frame_len) begin
        pos -= frame_len;
        frame++;
      end
      if (g < first_start) begin
        err_tags++;
        continue;
      end
      true_pos   = int'((g - first_start) % frame_len);
      true_frame = int'((g - first_start) / frame_len);
      if (!fnum_known) begin
        fnum_known  = 1'b1;
        fnum_offset = frame - true_frame;
        first_frame = true_frame;
      end
      if (pos != true_pos || frame - true_frame != fnum_offset || cls != class_of(true_pos)) begin
        if (err_tags < 5) begin
          $display("tag error beat %0d lane %0d: pos %0d/%0d frame %0d/%0d cls %0d/%0d", b, i, pos,
                   true_pos, frame, true_frame, cls, class_of(true_pos));
        end
        err_tags++;
      end
      if (true_frame == first_frame && !out_beat.frm.tentative) err_tentative++;
      // after the first frames only coast beats are tentative, and they are wholly erased
      if (true_frame >= first_frame + 2 && out_beat.frm.tentative && out_beat.sym.side.erase != '1) begin
        err_tentative++;
      end
      // the streams are wrong from the pair to the hit that orders the reloaded rows
      // an unresolved beat must leave erased, and then its symbols are not checked
      if (cpe_unresolved && cls == int'(CLS_PAYLOAD)) begin
        if (out_beat.sym.side.erase == '1) begin
          erased_payload++;
          continue;
        end
        if (amb_pulses == 0) unerased_early++;
      end
      if (cls == int'(CLS_PAYLOAD) && (nosig_from < 0 || b < nosig_from) &&
          !(pair_stream >= 0 && b >= pair_from && b < symbols_from)) begin
        if (pair_stream >= 0 && b >= symbols_from) pair_symbols++;
        tx_signs(g, 0, sign_re, sign_im);
        if ((out_beat.sym.x[i].re < 0) != (sign_re < 0)) err_symbols++;
        if (qpsk != 0 && ((out_beat.sym.x[i].im < 0) != (sign_im < 0))) err_symbols++;
        if (dual != 0) begin
          tx_signs(g, 1, sign_re, sign_im);
          if ((out_beat.sym.y[i].re < 0) != (sign_re < 0)) err_symbols++;
          if (qpsk != 0 && ((out_beat.sym.y[i].im < 0) != (sign_im < 0))) err_symbols++;
        end
      end
    end
    if (out_beat.frm.cls != '0) framed_beats++;
    if (out_beat.frm.cls != '0 && out_beat.sym.side.erase == '1 && out_beat.frm.tentative) coast_beats++;
  endtask

  function automatic int saturate_pilot(input int value);
    if (value > 1023) return 1023;
    if (value < -1023) return -1023;
    return value;
  endfunction

  // report of input beat b, expected from the transmitted frame and the symbols sent
  task automatic check_report(input longint b);
    int lane;
    int frame;
    int index;
    bit faded;
    lane  = -1;
    frame = -1;
    index = 0;
    for (int i = 0; i < SYM_PER_BEAT; i++) begin
      longint g;
      int pos;
      g = 8 * b + i;
      if (g >= first_start) begin
        pos = int'((g - first_start) % frame_len);
        if (class_of(pos) == int'(CLS_PILOT)) begin
          lane  = i;
          frame = int'((g - first_start) / frame_len);
          index = (pos - 64) / pilot_spacing_int;
        end
      end
    end
    faded = (fade_len > 0 && b >= fade_from && b < fade_from + fade_len);
    // no report from the 72 symbols before a preamble to position 56 + W
    if (8 * b >= first_start) begin
      int start;
      start = int'((8 * b - first_start) % frame_len);
      if (start >= frame_len - 72 || start < 56 + int'(cfg.verify_win)) faded = 1'b1;
    end
    // no report from the reload mark to the hand-over of the next hit
    if (reload_open && b >= reload_mark_at) begin
      if (!faded && lane >= 0 && frame > first_frame) reload_withheld++;
      faded = 1'b1;
    end
    if (ref_out.pilot) reports_seen++;
    if (!fnum_known || frame < 0 || frame <= first_frame || faded) begin
      if (ref_out.pilot && (!fnum_known || frame <= first_frame || faded)) begin
        if (err_reports < 5) $display("report for beat %0d not expected", b);
        err_reports++;
      end
    end else if (frame >= first_frame + 2) begin
      reports_checked++;
      for (int stream = 0; stream < STREAMS; stream++) begin
        cplx_t point;
        int sign;
        int want_re;
        int want_im;
        bit want_present;
        want_present = (stream == 0) || (dual != 0);
        point = (stream == 0) ? sent_beat[b].x[lane] : sent_beat[b].y[lane];
        sign = ((stream == 0) ? pilot_bits[index] : pilot_bits_y[index]) ? -1 : 1;
        if (qpsk != 0) begin
          want_re = saturate_pilot(sign * (int'(point.re) + int'(point.im)));
          want_im = saturate_pilot(sign * (int'(point.im) - int'(point.re)));
        end else begin
          want_re = sign * int'(point.re);
          want_im = sign * int'(point.im);
        end
        if (!want_present) begin
          want_re = 0;
          want_im = 0;
        end
        if (!ref_out.pilot || ref_out.prod[stream].present != want_present ||
            int'(ref_out.prod[stream].re) != want_re || int'(ref_out.prod[stream].im) != want_im) begin
          if (err_reports < 5) begin
            $display("report of beat %0d stream %0d: pilot %0d present %0d (%0d, %0d), want (%0d, %0d)",
                     b, stream, ref_out.pilot, ref_out.prod[stream].present,
                     ref_out.prod[stream].re, ref_out.prod[stream].im, want_re, want_im);
          end
          err_reports++;
        end
      end
    end
  endtask

  // preamble zone expected from the true position of the beat tagged next
  task automatic check_defer(input longint t);
    bit want;
    longint z;
    want = 1'b0;
    if ((sts.state == FSY_LOCK || sts.state == FSY_HOLD) && 8 * (t - 6) >= first_start) begin
      z = (8 * (t - 6) - first_start + 456) % frame_len;
      want = (z >= frame_len - 128) || (z < 128);
    end
    if (defer) defer_beats++;
    if (defer != want) begin
      if (err_defer < 5) $display("defer after beat %0d: %0d, want %0d", t, defer, want);
      err_defer++;
    end
  endtask

  task automatic check_events();
    longint t;
    longint b;
    longint index;
    t = beats_in - 1;
    b = t - 7;
    if (sts.frame_start) begin
      start_events++;
      if (sts.state == FSY_VERIFY && prev_state == FSY_SEARCH) begin
        // beat b - 8, or b - 7 when the frame starts after the detection beat's own lanes
        index = ((sts.start_tag == TAG_W'(b - 7)) ? 8 * (b - 7) : 8 * (b - 8)) +
            longint'(sts.start_lane);
      end else begin
        index = 8 * b + longint'(sts.start_lane);
      end
      if (lost_at >= 0 && index >= 8 * longint'(lost_at)) index = index + 1;
      if (lost_at >= 0 && index >= 8 * longint'(lost_at) && index < 8 * longint'(lost_at + 40)) begin
        // the flywheel realigns only after the pilot check
      end else if (index < first_start || ((index - first_start) % frame_len) != 0) begin
        if (err_starts < 5) $display("frame start at symbol %0d is not a frame boundary", index);
        err_starts++;
      end
      if (first_event < 0) first_event = index;
      last_event = index;
    end
    prev_state = sts.state;
    // after the realigning step the reports carry the transmitted sign, also before the wrap
    if ((lost_at >= 0 || dup_at >= 0) && t >= 8) begin
      longint wrap_beat;
      longint shift_at;
      shift_at  = (lost_at >= 0) ? lost_at : dup_at;
      wrap_beat = (first_start + ((8 * longint'(shift_at + 40) - first_start) / frame_len + 1) *
                   frame_len) / 8;
      if (ref_out.pilot && t - 8 >= shift_at + 40 && (!gate_on || (gate_end >= 0 && t - 8 > gate_end)))
      begin
        reports_resumed++;
        if (t - 8 < wrap_beat) reports_early++;
        if (ref_out.prod[0].re <= 0) err_trust++;
      end
    end
    if (check_ref) begin
      if (t >= 8) check_report(t - 8);
      check_defer(t);
      if (ref_out.map) boundaries_seen++;
      if (ref_out.map != (map_at >= 0 && t == map_at + EQ_LEAD + 7)) begin
        if (err_boundary < 3) $display("map boundary after beat %0d: %0d, request after beat %0d", t, ref_out.map, map_at);
        err_boundary++;
      end
    end
    if (reload_mark_at >= 0 && t - 7 >= reload_mark_at) begin
      if (amb.valid) reload_pulses++;
      if (amb.valid && reload_open) begin
        reload_open = 1'b0;
        reload_amb_at = t;
      end
    end
    if (ref_out.pilot && t >= 8) begin
      if (amb_pulses == 0) reports_before_amb++;
      if (t - 8 >= gap_from && t - 8 < gap_until) reports_gap++;
      if (t - 8 >= sign_check_from) begin
        late_reports++;
        if (ref_out.prod[0].re <= 0 || (dual != 0 && ref_out.prod[1].re <= 0)) err_late_reports++;
      end
    end
    if (amb.valid) begin
      amb_pulses++;
      if (amb_pulses == 1) begin
        amb_quadrant = int'(amb.quadrant[0]);
        first_amb_t = t;
        resolved_from = t + 2;
      end
      last_amb_t = t;
      fix_quadrant = fix_quadrant_next;
      fix_quadrant_next = (fix_quadrant_next + int'(amb.quadrant[0])) & 3;
      fix_from = t + 2;
    end
    if (eq_map.valid) begin
      map_pulses++;
      if (t >= map_from) begin
        map_swap_before = map_swap;
        map_delay_before = map_delay;
      end
      map_swap = int'(eq_map.swap);
      map_delay[0] = int'(eq_map.delay_x);
      map_delay[1] = int'(eq_map.delay_y);
      map_from = t + EQ_LEAD;
      map_at = eq_map.swap ? t : -1;
    end
    if (sts.state == FSY_SEARCH && fnum_known) search_after_loss = 1;
    if (fnum_known && sts.state != FSY_LOCK && sts.state != FSY_VERIFY && sts.state != FSY_SEARCH)
      left_lock = 1'b1;
    if (sts.degenerate && !degenerate_prev) begin
      degenerate_rises++;
      if (pair_stream >= 0 && t < pair_until) begin
        pair_until = t + RELOAD_LEAD;
        chan_cross = pair_stream;
      end
    end
    if (!sts.degenerate && degenerate_prev && pair_stream >= 0) symbols_from = t;
    degenerate_prev = sts.degenerate;
    // from the reload on nsy_cpe resolves from any report, which must match the pilot sent
    if (pair_stream >= 0 && ref_out.pilot && t >= 8 && t - 8 >= pair_until) begin
      pair_reports++;
      if (ref_out.prod[0].re <= 0 || (dual != 0 && ref_out.prod[1].re <= 0)) begin
        if (err_pair_reports < 3) begin
          $display("report of beat %0d after the reload: x %0d y %0d", t - 8, ref_out.prod[0].re,
                   ref_out.prod[1].re);
        end
        err_pair_reports++;
      end
    end
  endtask

  task automatic run_beats(input longint count);
    longint sent;
    longint cycle;
    sent  = 0;
    cycle = 0;
    while (sent < count) begin
      @(negedge clk);
      if (in_valid) begin
        beats_in++;
        check_events();
      end
      if (out_valid) check_output();
      cycle++;
      if (sparse != 0 && (hash(cycle, 9) % 3) == 0) begin
        in_valid = 1'b0;
      end else begin
        in_valid = 1'b1;
        make_beat(beats_in, in_beat);
        in_exchange = (dual != 0) && (map_swap != map_swap_before) && (beats_in == map_from);
        in_reload = (beats_in == reload_mark_at);
        sent_beat[beats_in] = in_beat;
        sent++;
      end
    end
    @(negedge clk);
    if (in_valid) begin
      beats_in++;
      check_events();
    end
    if (out_valid) check_output();
    in_valid = 1'b0;
  endtask

  task automatic expect_check(input string name, input bit ok);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s", name);
    end
  endtask

  task automatic start_scenario(input int length, input int offset, input mode_e scenario_mode,
                                input int quadrant, input bit pilots, input int spacing);
    int unsigned r;
    mode = scenario_mode;
    qpsk = (scenario_mode == MODE_SP_QPSK || scenario_mode == MODE_DP_QPSK) ? 1 : 0;
    dual = (scenario_mode == MODE_DP_BPSK || scenario_mode == MODE_DP_QPSK) ? 1 : 0;
    chan_cross = 0;
    early_stream = -1;
    early_by = 0;
    b_absent_from = -1;
    b_absent_until = -1;
    cpe_unresolved = 1'b0;
    resolved_from = 64'h7fff_ffff_ffff;
    check_from_beat = 0;
    erased_payload = 0;
    unerased_early = 0;
    first_amb_t = -1;
    last_amb_t = -1;
    reports_before_amb = 0;
    gap_from = -1;
    gap_until = -1;
    reports_gap = 0;
    sign_check_from = 64'h7fff_ffff_ffff;
    late_reports = 0;
    err_late_reports = 0;
    map_from = 64'h7fff_ffff_ffff;
    map_swap = 0;
    map_swap_before = 0;
    map_delay = '{0, 0};
    map_delay_before = '{0, 0};
    map_pulses = 0;
    pair_stream = -1;
    pair_delay = 0;
    reload_shift = 0;
    pair_from = 0;
    pair_until = 64'h7fff_ffff_ffff;
    degenerate_rises = 0;
    degenerate_prev = 1'b0;
    left_lock = 1'b0;
    symbols_from = 64'h7fff_ffff_ffff;
    pair_symbols = 0;
    pair_reports = 0;
    err_pair_reports = 0;
    turn_from = -1;
    turn_by = 2;
    frame_len = length;
    first_start = offset;
    chan_quadrant = quadrant;
    nosig_from = -1;
    lost_at = -1;
    reload_mark_at = -1;
    reload_open = 1'b0;
    reload_amb_at = -1;
    reload_withheld = 0;
    reload_pulses = 0;
    dup_at = -1;
    jump_len = 0;
    jump_first = -1;
    jump_second = -1;
    jump_check_from = 0;
    fade_from = 0;
    fade_len = 0;
    sparse = 0;
    cfg.frame_len = FLEN_W'(length);
    cfg.pilots_on = pilots;
    cfg.pilot_spacing = PSPC_W'(spacing);
    pilot_spacing_int = spacing;
    pilot_bits = new[length / 16 + 2];
    pilot_bits_y = new[length / 16 + 2];
    r = 32'(PRBS_SEED_X);
    foreach (pilot_bits[k]) begin
      pilot_bits[k] = r[14];
      r = {17'd0, r[13:0], r[14] ^ r[13]};
    end
    r = 32'(PRBS_SEED_Y);
    foreach (pilot_bits_y[k]) begin
      pilot_bits_y[k] = r[14];
      r = {17'd0, r[13:0], r[14] ^ r[13]};
    end
    fix_quadrant = 0;
    fix_quadrant_next = 0;
    fix_from = 0;
    beats_in = 0;
    beats_out = 0;
    err_tags = 0;
    err_symbols = 0;
    err_starts = 0;
    err_tentative = 0;
    framed_beats = 0;
    coast_beats = 0;
    first_frame = 0;
    fnum_offset = 0;
    fnum_known = 1'b0;
    start_events = 0;
    amb_pulses = 0;
    amb_quadrant = 0;
    search_after_loss = 0;
    last_state_beat = 0;
    prev_state = FSY_SEARCH;
    first_event = -1;
    last_event = -1;
    sent_beat.delete();
    check_ref = 1'b0;
    reports_seen = 0;
    reports_checked = 0;
    err_reports = 0;
    boundaries_seen = 0;
    err_boundary = 0;
    map_at = -1;
    defer_beats = 0;
    err_defer = 0;
    err_trust = 0;
    reports_resumed = 0;
    reports_early = 0;
    gate_on = 1'b0;
    gate_active = 1'b0;
    gate_end = -1;
    gate_pilots = 0;
    gate_sent = 0;
    gate_withheld = 0;
    gate_first_sent = 0;
    err_gate = 0;
    realigns_seen = 0;
    realign_left = 0;
    gate_erased = 0;
    @(negedge clk);
    ctl.flush = 1'b1;
    @(negedge clk);
    @(negedge clk);
    ctl.flush = 1'b0;
    // the unit registers the flush, so it lasts a clock after the port
    @(negedge clk);
  endtask

  task automatic check_pilots(input string name, input bit pilots);
    expect_check({name, " pilot reports"}, err_reports == 0 &&
                 (pilots ? reports_checked > 0 : reports_seen == 0));
    expect_check({name, " preamble zone"}, err_defer == 0 && defer_beats > 0);
    $display("%s: reports %0d, checked %0d, zone beats %0d", name, reports_seen, reports_checked,
             defer_beats);
  endtask

  task automatic finish_scenario(input string name, input int frames_min, input bit want_amb,
                                 input int want_quadrant);
    expect_check({name, " detected"}, fnum_known && first_frame <= 2);
    expect_check({name, " tags"}, err_tags == 0 && framed_beats > 0);
    expect_check({name, " symbols"}, err_symbols == 0);
    expect_check({name, " frame starts"}, err_starts == 0 && start_events >= frames_min);
    // one flywheel wrap per frame length, none missing and none extra
    if (lost_at < 0) begin
      expect_check({name, " wrap count"},
                   first_event >= 0 && (last_event - first_event) / frame_len + 1 == start_events);
    end
    expect_check({name, " tentative"}, err_tentative == 0);
    expect_check(
        {name, " hand-over quadrant"},
        amb_pulses >= 1 && amb_quadrant == want_quadrant && (want_amb || want_quadrant == 0));
    $display("%s: framed beats %0d, starts %0d, tag errors %0d, symbol errors %0d, amb %0d", name,
             framed_beats, start_events, err_tags, err_symbols, amb_pulses);
  endtask

  mode_e gate_modes[2] = '{MODE_SP_BPSK, MODE_SP_QPSK};

  typedef struct {
    mode_e  mode;
    int     stream;
    int     delay;
    longint from;
    bit     pilots;
    int     crossed;
    int     shift;
  } pair_case_t;
  pair_case_t pair_cases[8] = '{
      '{MODE_DP_BPSK, 1, 0, 0, 1'b0, 0, 0},
      '{MODE_DP_QPSK, 1, 1, 0, 1'b0, 0, 0},
      '{MODE_DP_BPSK, 1, 0, 128 * 3 + 40, 1'b0, 0, 0},
      '{MODE_DP_QPSK, 0, 1, 128 * 3 + 40, 1'b0, 0, 0},
      '{MODE_DP_BPSK, 0, 2, 128 * 3 + 40, 1'b0, 0, 0},
      '{MODE_DP_QPSK, 1, 0, 128 * 3 + 40, 1'b1, 0, 0},
      '{MODE_DP_BPSK, 0, 0, 128 * 3 + 40, 1'b1, 1, 0},
      '{MODE_DP_QPSK, 0, 0, 128 * 3 + 40, 1'b1, 0, -1}
  };
  int drift_jumps[2] = '{461, 300};

  // steps of the pilot check over a pilot position, seen inside the flywheel
  int step_overs;
  int step_backs;
  always @(posedge clk) begin
    if (u_dut.u_fly.step_en && u_dut.u_fly.pil_step_over) step_overs++;
    if (u_dut.u_fly.step_en && u_dut.u_fly.pil_step_back) step_backs++;
  end

  initial begin
    mode = MODE_SP_BPSK;
    cfg = '0;
    cfg.thresh_mult = 8'h60;
    cfg.verify_win = 4'd2;
    cfg.pattern_a = PATTERN_A_RESET;
    cfg.pattern_b = PATTERN_B_RESET;
    cfg.miss_limit = 4'd3;
    cfg.map_lead = 6'd16;
    ctl = '0;
    fade = '0;
    in_valid = 1'b0;
    in_beat = '0;
    in_exchange = 1'b0;
    in_reload = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // A symbol lost in a fade at pilot spacing 64, and then a half turn of the input between
    // the second and the third pilot of the alignment check, as nsy_cpe makes when the first
    // report after the fade, taken from a data symbol, resolves it the other way.
    if ($test$plusargs("half_turn")) begin
      for (int turned = 0; turned < 2; turned++) begin
        start_scenario(1024, 299, MODE_SP_BPSK, 0, 1'b1, 64);
        // right after the preamble of frame 4, so that no preamble hit drops the check
        fade_from = 128 * 4 + 48;
        fade_len = 6;
        lost_at = fade_from + 2;
        if (turned != 0) turn_from = fade_from + fade_len + 16;
        gate_on = 1'b1;
        run_beats(128 * 6);
        expect_check(turned != 0 ? "half turn in the check, the lost symbol is found" :
                                   "no turn, the lost symbol is found",
                     err_gate == 0 && gate_pilots >= 8 && realigns_seen == 1 && err_tags == 0);
        $display("%s: %0d pilots in the check, metrics %0d %0d %0d, %0d realign, %0d tag errors",
                 turned != 0 ? "half turn" : "no turn", gate_pilots, gate_metric(0), gate_metric(1),
                 gate_metric(2), realigns_seen, err_tags);
      end

      // the same in QPSK with a quarter and a half turn, and in both modes a turn after a fade
      // that kept the timing, which must not step
      foreach (gate_modes[index]) begin
        for (int turn = 1; turn <= 2; turn++) begin
          for (int lost = 0; lost < 2; lost++) begin
            string name;
            // the half turn of a lost symbol in BPSK is the case above
            if (gate_modes[index] == MODE_SP_BPSK && (turn == 1 || lost != 0)) continue;
            name = $sformatf("%s turn %0d%s", gate_modes[index].name(), turn,
                             (lost != 0) ? " lost symbol" : " timing kept");
            start_scenario(1024, 299, gate_modes[index], 0, 1'b1, 64);
            fade_from = 128 * 4 + 48;
            fade_len = 6;
            if (lost != 0) lost_at = fade_from + 2;
            turn_from = fade_from + fade_len + 16;
            turn_by = turn;
            gate_on = 1'b1;
            run_beats(128 * 6);
            expect_check({name, (lost != 0) ? ", the lost symbol is found" : ", no step"},
                         err_gate == 0 && gate_pilots >= 8 && realigns_seen == lost && err_tags == 0);
            $display("%s: %0d pilots in the check, metrics %0d %0d %0d, %0d realign, %0d tag errors",
                     name, gate_pilots, gate_metric(0), gate_metric(1), gate_metric(2), realigns_seen,
                     err_tags);
          end
        end
      end

      // noise alone from before the fade, so the check sums noise at every offset
      foreach (gate_modes[index]) begin
        start_scenario(1024, 299, gate_modes[index], 0, 1'b1, 64);
        fade_from = 128 * 4 + 48;
        fade_len = 6;
        nosig_from = fade_from - 1;
        gate_on = 1'b1;
        run_beats(128 * 6);
        expect_check($sformatf("%s noise alone, no step", gate_modes[index].name()),
                     err_gate == 0 && gate_pilots >= 8 && realigns_seen == 0);
        $display("%s noise alone: %0d pilots in the check, metrics %0d %0d %0d, %0d realign",
                 gate_modes[index].name(), gate_pilots, gate_metric(0), gate_metric(1),
                 gate_metric(2), realigns_seen);
      end
      $display("%0d passed, %0d failed", passed, failed);
      $finish;
    end

    // frame length 1024
    start_scenario(1024, 299, MODE_SP_BPSK, 0, 1'b0, 64);
    check_ref = 1'b1;
    run_beats(128 * 8);
    finish_scenario("f1024", 4, 1'b0, 0);
    check_pilots("f1024 pilots off", 1'b0);

    // frame length 1027 with pilots and sparse beats
    start_scenario(1027, 517, MODE_SP_BPSK, 0, 1'b1, 16);
    sparse = 1;
    check_ref = 1'b1;
    run_beats(1027);
    finish_scenario("f1027 pilots sparse", 4, 1'b0, 0);
    check_pilots("f1027 pilots sparse", 1'b1);

    // longest frame, three frames
    start_scenario(262144, 1203, MODE_SP_BPSK, 0, 1'b1, 4096);
    check_ref = 1'b1;
    run_beats(32768 * 3 + 400);
    finish_scenario("f262144", 2, 1'b0, 0);
    check_pilots("f262144", 1'b1);

    // inverted preamble
    start_scenario(1024, 333, MODE_SP_BPSK, 2, 1'b1, 64);
    run_beats(128 * 6);
    finish_scenario("inverted", 3, 1'b1, 2);

    // qpsk rotated by 90 degrees
    start_scenario(1027, 100, MODE_SP_QPSK, 1, 1'b1, 32);
    check_ref = 1'b1;
    run_beats(1027);
    finish_scenario("qpsk rotated", 4, 1'b1, 1);
    check_pilots("qpsk rotated", 1'b1);

    // signal lost after lock, holdover then search
    start_scenario(1024, 299, MODE_SP_BPSK, 0, 1'b0, 64);
    nosig_from = 128 * 5;
    run_beats(128 * 12);
    finish_scenario("holdover", 4, 1'b0, 0);
    expect_check("holdover search", search_after_loss == 1);
    // the count goes on in search, so the tag check above also covers the coast beats
    expect_check("holdover coast beats tagged and erased", coast_beats > 100);
    $display("holdover: coast beats %0d", coast_beats);

    // dp streams crossed, the map request swaps them back
    start_scenario(1024, 299, MODE_DP_QPSK, 0, 1'b1, 32);
    chan_cross = 1;
    check_ref = 1'b1;
    run_beats(128 * 6);
    finish_scenario("dp crossed", 4, 1'b0, 0);
    check_pilots("dp crossed", 1'b1);
    expect_check("dp crossed map boundary", boundaries_seen == 1 && err_boundary == 0);
    expect_check("dp crossed no hand-over after the exchange", amb_pulses == 1);
    expect_check("dp crossed map",
                 map_pulses == 1 && map_swap == 1 && eq_map.delay_x == 0 &&
                 eq_map.delay_y == 0 && sts.degenerate == 1'b0);

    // a register lead above the pipeline, the exchange mark still ends the correction
    cfg.map_lead = 6'd60;
    start_scenario(1024, 299, MODE_DP_QPSK, 0, 1'b1, 32);
    chan_cross = 1;
    check_ref = 1'b1;
    run_beats(128 * 6);
    finish_scenario("dp crossed lead 60", 4, 1'b0, 0);
    check_pilots("dp crossed lead 60", 1'b1);
    expect_check("dp crossed lead 60 map boundary", boundaries_seen == 1 && err_boundary == 0);
    cfg.map_lead = 6'd16;

    // Both rows on one polarization, from cold or after lock, at the same symbol or the Y row
    // one or two symbols late, with pilots at spacing 16 in the last three cases, the channel
    // crossed in the second last and the reloaded row one symbol early in the last, as a
    // reload from an X row off centre leaves it. The unit must report the pair at its
    // detection or at the next preamble check, order and align the rows that the reload leaves
    // with the map of the next hit without leaving the lock, and send no pilot report from
    // streams out of order or shifted after the reload. The map lead is that of the testbench,
    // so that a request of delays alone ends its correction where the new delays apply.
    foreach (pair_cases[index]) begin
      string name;
      string when;
      int want_maps;
      when = "from cold";
      if (pair_cases[index].from != 0) when = "in lock";
      if (pair_cases[index].pilots) when = {when, ", pilots"};
      if (pair_cases[index].crossed != 0) when = {when, ", crossed"};
      if (pair_cases[index].shift != 0) when = {when, $sformatf(", reload %0d late", pair_cases[index].shift)};
      name = $sformatf("%s pair on %s, %0d late, %s", pair_cases[index].mode.name(),
                       (pair_cases[index].stream != 0) ? "y" : "x", pair_cases[index].delay, when);
      cfg.map_lead = 6'(EQ_LEAD);
      start_scenario(1024, 299, pair_cases[index].mode, 0, pair_cases[index].pilots, 16);
      chan_cross = pair_cases[index].crossed;
      reload_shift = pair_cases[index].shift;
      pair_stream = pair_cases[index].stream;
      pair_delay = pair_cases[index].delay;
      pair_from = pair_cases[index].from;
      run_beats(128 * 8);
      finish_scenario(name, 4, 1'b0, 0);
      want_maps = pair_cases[index].crossed + ((pair_stream != pair_cases[index].crossed) ? 1 : 0) +
          ((reload_shift != 0) ? 1 : 0);
      expect_check({name, ", one degenerate report and the streams ordered after the reload"},
                   degenerate_rises == 1 && sts.degenerate == 1'b0 && pair_symbols > 1000);
      expect_check({name, ", map requests"}, map_pulses == want_maps && map_swap == pair_stream);
      expect_check({name, ", lock kept"},
                   sts.state == FSY_LOCK && !left_lock && search_after_loss == 0);
      if (pair_cases[index].pilots) begin
        expect_check({name, ", pilot reports after the reload"},
                     pair_reports > 0 && err_pair_reports == 0);
      end
      $display("%s: degenerate reports %0d, map requests %0d, symbols checked after the pair %0d, reports after the reload %0d, %0d wrong",
               name, degenerate_rises, map_pulses, pair_symbols, pair_reports, err_pair_reports);
    end
    cfg.map_lead = 6'd16;

    // Rows three symbols apart, the widest offset of the equalizer taps. With stream Y early the
    // map delays Y. With stream X early it delays X, and the frame count moves with it from the
    // detection beat on.
    for (int index = 0; index < 3; index++) begin
      string name;
      mode_e row_mode;
      int want_delay[2];
      row_mode = (index == 1) ? MODE_DP_QPSK : MODE_DP_BPSK;
      name = (index == 0) ? "dp-bpsk stream y 3 early" :
          ((index == 1) ? "dp-qpsk stream x 3 early, pilots" : "dp-bpsk crossed, stream x 3 early");
      cfg.map_lead = 6'(EQ_LEAD);
      start_scenario(1024, 299, row_mode, 0, index == 1, 16);
      chan_cross = (index == 2) ? 1 : 0;
      early_stream = (index == 0) ? 1 : 0;
      early_by = 3;
      sign_check_from = 0;
      run_beats(128 * 8);
      want_delay = (index == 0) ? '{0, 3} : '{3, 0};
      finish_scenario(name, 4, 1'b0, 0);
      if (index == 1) expect_check({name, ", pilot reports"}, late_reports > 0 && err_late_reports == 0);
      expect_check({name, ", one map request with a delay of 3"},
                   map_pulses == 1 && map_swap == chan_cross && map_delay[0] == want_delay[0] &&
                   map_delay[1] == want_delay[1] && sts.degenerate == 1'b0);
      expect_check({name, ", lock kept"}, sts.state == FSY_LOCK && !left_lock && search_after_loss == 0);
      $display("%s: map swap %0d delays %0d %0d, %0d requests, tag errors %0d, symbol errors %0d, reports %0d, %0d wrong",
               name, map_swap, map_delay[0], map_delay[1], map_pulses, err_tags, err_symbols,
               late_reports, err_late_reports);
    end

    // Pattern B absent from stream Y in the first three frames, so the detection and the next
    // hits are unpaired and the streams stay unresolved until the hit of frame 3 hands over.
    for (int index = 0; index < 2; index++) begin
      string name;
      longint next_hit;
      name = (index == 0) ? "dp-qpsk b absent" : "dp-qpsk b absent, crossed";
      cfg.map_lead = 6'(EQ_LEAD);
      start_scenario(1024, 299, MODE_DP_QPSK, 0, 1'b1, 16);
      chan_cross = index;
      b_absent_from = 0;
      b_absent_until = first_start + 3 * frame_len;
      cpe_unresolved = 1'b1;
      next_hit = (first_start + 3 * frame_len + 64) / 8;
      sign_check_from = next_hit;
      run_beats(128 * 7);
      finish_scenario(name, 4, 1'b0, 0);
      expect_check({name, ", one hand-over, at the first hit with pattern b"},
                   amb_pulses == 1 && first_amb_t - 6 >= next_hit && first_amb_t - 6 <= next_hit + 16);
      expect_check({name, ", map request"},
                   map_pulses == index && map_swap == index && map_delay[0] == 0 && map_delay[1] == 0);
      expect_check({name, ", unresolved beats erased"}, unerased_early == 0 && erased_payload > 1000);
      expect_check({name, ", no pilot report before the hand-over"}, reports_before_amb == 0);
      expect_check({name, ", pilot reports after it"}, late_reports > 0 && err_late_reports == 0);
      $display("%s: hand-overs %0d after beat %0d, next hit ends in beat %0d, maps %0d, erased payload lanes %0d, reports %0d, %0d wrong",
               name, amb_pulses, first_amb_t, next_hit, map_pulses, erased_payload, late_reports,
               err_late_reports);
    end

    // Pattern B missed in one preamble in lock: the resolved streams stay as they are, the
    // reports stop until the next hit and that hit hands over.
    begin
      string name;
      longint frame3;
      name = "dp-bpsk b absent in lock";
      cfg.map_lead = 6'(EQ_LEAD);
      start_scenario(1024, 299, MODE_DP_BPSK, 0, 1'b1, 16);
      frame3 = first_start + 3 * frame_len;
      b_absent_from = frame3;
      b_absent_until = frame3 + 1;
      gap_from = (frame3 + 128) / 8;
      gap_until = (frame3 + frame_len - 72) / 8;
      sign_check_from = (frame3 + frame_len + 128) / 8;
      run_beats(128 * 7);
      finish_scenario(name, 4, 1'b0, 0);
      expect_check({name, ", one more hand-over, at the next hit"},
                   amb_pulses == 2 && last_amb_t - 6 >= (frame3 + frame_len + 64) / 8 &&
                   last_amb_t - 6 <= (frame3 + frame_len + 64) / 8 + 16);
      expect_check({name, ", no map request"}, map_pulses == 0);
      expect_check({name, ", no pilot report between the hits"}, reports_gap == 0);
      expect_check({name, ", pilot reports after the next hit"}, late_reports > 0 && err_late_reports == 0);
      $display("%s: hand-overs %0d, last after beat %0d, reports between the hits %0d, after %0d, %0d wrong",
               name, amb_pulses, last_amb_t, reports_gap, late_reports, err_late_reports);
    end
    cfg.map_lead = 6'd16;

    // A Y row reload mark in lock with no degenerate report and the streams left in order, as
    // the detector of nsy_eq raises one in the CMA setting, with pilots off and at spacing 16.
    // The next hit must hand over although its quadrants are zero, and no pilot may be reported
    // from the mark to that hand-over.
    for (int index = 0; index < 2; index++) begin
      string name;
      longint next_hit;
      name = (index == 0) ? "dp-bpsk reload mark, pilots off" : "dp-qpsk reload mark, pilots 16";
      start_scenario(1024, 299, (index == 0) ? MODE_DP_BPSK : MODE_DP_QPSK, 0, index != 0, 16);
      check_ref = 1'b1;
      reload_mark_at = 128 * 4 + 100;
      reload_open = 1'b1;
      run_beats(128 * 8);
      finish_scenario(name, 4, 1'b0, 0);
      check_pilots(name, index != 0);
      // the preamble after the mark ends in this beat, and its step is decided within 16 beats
      next_hit = (first_start + ((8 * reload_mark_at - first_start) / frame_len + 1) * frame_len + 64) / 8;
      expect_check({name, ", hand-over at the next hit"},
                   !reload_open && reload_amb_at - 6 >= next_hit && reload_amb_at - 6 <= next_hit + 16);
      expect_check({name, ", no other hand-over after the mark"}, reload_pulses == 1);
      if (index != 0) expect_check({name, ", pilots withheld after the mark"}, reload_withheld > 0);
      expect_check({name, ", no degenerate report"}, degenerate_rises == 0 && sts.degenerate == 1'b0);
      $display("%s: mark at beat %0d, next preamble ends in beat %0d, hand-over pulse after beat %0d, %0d pilots withheld",
               name, reload_mark_at, next_hit, reload_amb_at, reload_withheld);
    end

    // a fade without a shift, every report of the check goes through
    foreach (gate_modes[index]) begin
      start_scenario(1024, 299, gate_modes[index], 0, 1'b1, 16);
      fade_from = 128 * 4 + 80;
      fade_len = 6;
      check_ref = 1'b1;
      gate_on = 1'b1;
      run_beats(128 * 6);
      finish_scenario($sformatf("fade gate %s", gate_modes[index].name()), 4, 1'b0, 0);
      check_pilots($sformatf("fade gate %s", gate_modes[index].name()), 1'b1);
      expect_check($sformatf("fade gate %s first pilot sent, none withheld",
                             gate_modes[index].name()),
                   err_gate == 0 && gate_pilots >= 8 && gate_first_sent == 1 &&
                   gate_withheld == 0 && realigns_seen == 0 && gate_erased == 0);
      $display("fade gate %s: %0d pilots in the check, %0d sent, %0d withheld",
               gate_modes[index].name(), gate_pilots, gate_sent, gate_withheld);
    end

    // a symbol lost in the fade, the reports follow the sums and the step is marked
    foreach (gate_modes[index]) begin
      start_scenario(1024, 299, gate_modes[index], 0, 1'b1, 16);
      fade_from = 128 * 4 + 80;
      fade_len = 6;
      lost_at = fade_from + 2;
      gate_on = 1'b1;
      run_beats(128 * 6);
      finish_scenario($sformatf("shift gate %s", gate_modes[index].name()), 4, 1'b0, 0);
      expect_check($sformatf("shift gate %s reports follow the sums, one realign",
                             gate_modes[index].name()),
                   err_gate == 0 && gate_pilots >= 8 && gate_withheld > 0 && realigns_seen == 1 &&
                   gate_erased == 9);
      expect_check($sformatf("shift gate %s reports resume before the wrap with the transmitted sign",
                             gate_modes[index].name()),
                   err_trust == 0 && reports_early > 0);
      $display("shift gate %s: %0d pilots in the check, %0d sent, %0d withheld, %0d realign, %0d erased",
               gate_modes[index].name(), gate_pilots, gate_sent, gate_withheld, realigns_seen,
               gate_erased);
    end

    // frames on a beat boundary, so that the step passes a pilot position and the
    // registers must shift once more, at a spacing that is not a divisor of the 32 symbols
    // from the last pilot of the check to its step
    step_overs = 0;
    // The fade is placed so that the pilots after the step include indices 14 and 15,
    // where the bits from PRBS_SEED_X change, as a missing shift shows only there.
    start_scenario(1024, 296, MODE_SP_BPSK, 0, 1'b1, 40);
    fade_from = 128 * 4 + 57;
    fade_len = 6;
    lost_at = fade_from + 2;
    gate_on = 1'b1;
    run_beats(128 * 6);
    finish_scenario("shift over a pilot", 4, 1'b0, 0);
    expect_check("shift over a pilot, reports resume with the transmitted sign",
                 err_gate == 0 && realigns_seen == 1 && step_overs == 1 && err_trust == 0 &&
                 reports_early > 0);
    $display("shift over a pilot: %0d steps over a pilot position, %0d reports before the wrap",
             step_overs, reports_early);

    // a symbol repeated in the fade, pilots in lane 7, so that the step back tags the pilot of
    // lane 7 again; the pilots after it reach indices 28 to 30, where the bits change
    step_backs = 0;
    start_scenario(1024, 295, MODE_SP_BPSK, 0, 1'b1, 16);
    fade_from = 128 * 4 + 74;
    fade_len = 6;
    dup_at = fade_from + 2;
    gate_on = 1'b1;
    run_beats(128 * 6);
    expect_check("shift back over a pilot, reports resume with the transmitted sign",
                 err_gate == 0 && realigns_seen == 1 && step_backs == 1 && err_trust == 0 &&
                 reports_early > 0 && err_tags == 0);
    $display("shift back over a pilot: %0d steps back over a pilot, %0d reports before the wrap, %0d tag errors",
             step_backs, reports_early, err_tags);

    // The signal steps back twice, in lock and in verification, so that two detections with a
    // numbered count each add a drift of minus the step. A step of 461 takes the sum below
    // minus half a frame and its wrap back inside a quarter frame, and a step of 300 leaves it
    // outside.
    foreach (drift_jumps[index]) begin
      int drift;
      int drift_sum;
      bit want_renumbered;
      string name;
      name = $sformatf("drift sum %0d", drift_jumps[index]);
      start_scenario(1024, 299, MODE_SP_BPSK, 0, 1'b0, 64);
      jump_len = drift_jumps[index];
      jump_first = 700;
      jump_second = 1200;
      jump_check_from = (first_start + 10 * frame_len + 2 * jump_len + 200) / 8;
      run_beats(1720);

      // numbering check of the flywheel chapter, from the steps the testbench made
      drift = -jump_len;
      if (2 * drift <= -frame_len) drift += frame_len;
      drift_sum = 0;
      repeat (2) begin
        drift_sum += drift;
        if (2 * drift_sum <= -frame_len) drift_sum += frame_len;
        else if (2 * drift_sum > frame_len) drift_sum -= frame_len;
      end
      want_renumbered = 4 * ((drift_sum < 0) ? -drift_sum : drift_sum) > frame_len;

      expect_check({name, " two detections after the first"}, amb_pulses == 3);
      expect_check({name, " locked with the transmitted tags"},
                   sts.state == FSY_LOCK && err_tags == 0 && err_symbols == 0 && err_tentative == 0 &&
                   framed_beats > 0);
      // the coasted count stays far below F x 2^11, so only the drift sum decides
      expect_check({name, " coasted count negligible"}, 8 * beats_in < (longint'(frame_len) << 11));
      expect_check({name, " renumbered"}, sts.renumbered == want_renumbered);
      $display("%s: drift sum %0d, renumbered %0d, want %0d, hand-overs %0d, tag errors %0d", name,
               drift_sum, sts.renumbered, want_renumbered, amb_pulses, err_tags);
    end

    // a symbol lost in a fade, realigned by the pilots
    start_scenario(1024, 299, MODE_SP_BPSK, 0, 1'b1, 16);
    fade_from = 128 * 4 + 20;
    fade_len  = 6;
    lost_at   = fade_from + 2;
    run_beats(128 * 6);
    finish_scenario("pilot realign bpsk", 4, 1'b0, 0);
    expect_check("pilot realign bpsk reports with the transmitted sign",
                 err_trust == 0 && reports_resumed > 0);

    start_scenario(1024, 299, MODE_SP_QPSK, 0, 1'b1, 16);
    fade_from = 128 * 4 + 20;
    fade_len  = 6;
    lost_at   = fade_from + 2;
    run_beats(128 * 6);
    finish_scenario("pilot realign qpsk", 4, 1'b0, 0);
    expect_check("pilot realign qpsk reports with the transmitted sign",
                 err_trust == 0 && reports_resumed > 0);

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
