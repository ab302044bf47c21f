module tb_llr;
  import nsy_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  // power-on reset falls at time 0, so that the asynchronous resets see an edge
  initial rst_n = 1'b0;

  always #1 clk = ~clk;

  mode_e mode;
  llr_cfg_t cfg;
  llr_ctl_t ctl;
  logic in_valid;
  frm_beat_t in_beat;
  logic tvalid;
  logic tready;
  logic [AXIS_DATA_W-1:0] tdata;
  logic [AXIS_USER_W-1:0] tuser;
  logic tlast;
  logic [15:0] snr;
  llr_sts_t sts;

  nsy_llr u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .csr_llr_mode (mode),
      .csr_llr_cfg  (cfg),
      .sup_llr_ctl  (ctl),
      .fsy_llr_valid(in_valid),
      .fsy_llr_beat (in_beat),
      .m_axis_tvalid(tvalid),
      .m_axis_tready(tready),
      .m_axis_tdata (tdata),
      .m_axis_tuser (tuser),
      .m_axis_tlast (tlast),
      .llr_eq_snr   (snr),
      .llr_sup_sts  (sts)
  );

  int passed = 0;
  int failed = 0;

  // cycle watchdog, so that a hung run fails here and not at the wall-clock limit of a runner
  localparam longint WATCHDOG_DEFAULT = 250_000;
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
  longint drop_base;
  longint discard_base;

  // reference codewords, one beat is {tlast, tuser, tdata}
  typedef logic [AXIS_DATA_W+AXIS_USER_W:0] out_word_t;
  typedef out_word_t codeword_t[$];
  codeword_t exp_cw[$];
  codeword_t got_cw[$];
  out_word_t got_cur[$];

  // scenario settings
  int frame_len;
  int spacing;
  int pilots;
  int bits;
  int ncw;
  int erase_rate;
  int ready_mode;
  int stall_from;
  int stall_len;
  longint cycle;

  // reference estimator
  longint ref_beat;
  int ref_qual;
  longint ref_s1;
  longint ref_s2;
  bit ref_est_valid;
  longint ref_gain;
  int ref_shift;
  bit pend_valid[$];
  longint pend_from[$];
  longint pend_gain[$];
  int pend_shift[$];

  // reference placement
  int ref_mode;
  longint ref_fc;
  longint ref_pexp;
  // llrs placed in the frame
  longint ref_k;
  bit ref_pre;
  int cw_llr[$];
  bit cw_forced[$];
  longint cw_fnum;
  longint ref_discard;
  // erased payload llrs and frames, with the state of the frame being placed
  longint ref_erased_llrs;
  longint ref_erased_frames;
  bit ref_frame_placed;
  bit ref_frame_live;
  longint erased_symbols_base;
  longint erased_frames_base;

  function automatic int unsigned hash(input longint g, input int salt);
    int unsigned h;
    h = 32'(g) * 32'h9e37_79b1 ^ 32'(salt) * 32'h85eb_ca6b;
    h = h ^ (h >> 15);
    h = h * 32'h2c1b_3c6d;
    h = h ^ (h >> 12);
    return h;
  endfunction

  function automatic bit is_payload_pos(input longint x);
    if (x < 64) return 0;
    if (pilots != 0 && ((x - 64) % spacing) == 0) return 0;
    return 1;
  endfunction

  function automatic int msb(input longint value);
    int index;
    index = 0;
    for (int b = 0; b < 40; b++) begin
      if (value[b]) index = b;
    end
    return index;
  endfunction

  // estimator and gain written from the specification
  task automatic ref_estimate(input frm_beat_t beat);
    int log_n;
    longint a4;
    longint p8;
    longint v8;
    longint m;
    longint recip;
    longint gm;
    int k;
    int kg;
    longint gn;
    int e;
    if (beat.sym.side.fade || beat.sym.side.erase != 0) return;
    for (int i = 0; i < 8; i++) begin
      int values[4];
      values[0] = beat.sym.x[i].re;
      values[1] = beat.sym.x[i].im;
      values[2] = beat.sym.y[i].re;
      values[3] = beat.sym.y[i].im;
      for (int r = 0; r < 4; r++) begin
        bit on;
        on = (r == 0) || (r == 1 && bits != 1 && mode != MODE_DP_BPSK) ||
            (r == 2 && (mode == MODE_DP_BPSK || mode == MODE_DP_QPSK)) ||
            (r == 3 && mode == MODE_DP_QPSK);
        if (on) begin
          ref_s1 += (values[r] < 0) ? -values[r] : values[r];
          ref_s2 += values[r] * values[r];
        end
      end
    end
    ref_qual++;
    if (ref_qual < 64) return;
    log_n = 9 + ((bits == 1) ? 0 : (bits == 2) ? 1 : 2);
    a4 = (ref_s1 + (64'd1 << (log_n - 5))) >> (log_n - 4);
    p8 = (ref_s2 + (64'd1 << (log_n - 9))) >> (log_n - 8);
    v8 = p8 - a4 * a4;
    if (v8 < 1) v8 = 1;
    k = msb(v8);
    m = (k < 7) ? (v8 << (7 - k)) : (v8 >> (k - 7));
    recip = ((64'd1 << 15) + m / 2) / m;
    gm = a4 * recip;
    kg = msb(gm);
    gn = (kg >= 11) ? (gm >> (kg - 11)) : (gm << (11 - kg));
    if (gm == 0) gn = 0;
    e = k + 18 - kg - int'(cfg.noise_shift);
    if (e < 0) e = 0;
    if (e > 23) e = 23;
    pend_valid.push_back(1);
    pend_from.push_back(ref_beat + 12);
    pend_gain.push_back(gn);
    pend_shift.push_back(e);
    ref_qual = 0;
    ref_s1   = 0;
    ref_s2   = 0;
  endtask

  function automatic int ref_llr(input int y);
    longint x;
    longint r;
    if (ref_shift == 0) return (y == 0) ? 0 : (y < 0 ? -31 : 31);
    x = longint'(y) * ref_gain;
    r = (x + (64'sd1 <<< (ref_shift - 1))) >>> ref_shift;
    if (r > 31) r = 31;
    if (r < -31) r = -31;
    return int'(r);
  endfunction

  task automatic emit_codeword();
    codeword_t cw;
    for (int b = 0; b < ncw / 32; b++) begin
      out_word_t word;
      bit erasure;
      word = '0;
      erasure = 0;
      for (int s = 0; s < 32; s++) begin
        word[6*s+:6] = 6'(cw_llr[32*b+s]);
        erasure |= cw_forced[32*b+s];
      end
      word[AXIS_DATA_W] = (b == 0);
      word[AXIS_DATA_W+1] = erasure;
      word[AXIS_DATA_W+2+:32] = 32'(cw_fnum);
      word[AXIS_DATA_W+AXIS_USER_W] = (b == ncw / 32 - 1);
      cw.push_back(word);
    end
    exp_cw.push_back(cw);
    cw_llr.delete();
    cw_forced.delete();
  endtask

  task automatic ref_frame_end();
    if (ref_frame_placed && !ref_frame_live) ref_erased_frames++;
    ref_frame_placed = 0;
    ref_frame_live = 0;
  endtask

  // llrs of the last frame that ended normally since reset or flush
  longint ref_kend = 0;
  bit ref_kend_valid = 0;

  task automatic discard_codeword();
    ref_discard += cw_llr.size();
    cw_llr.delete();
    cw_forced.delete();
  endtask

  // lane by lane placement written from the specification
  task automatic ref_beat_in(input frm_beat_t beat);
    while (pend_valid.size() > 0 && pend_from[0] <= ref_beat) begin
      ref_est_valid = 1;
      ref_gain = pend_gain[0];
      ref_shift = pend_shift[0];
      void'(pend_valid.pop_front());
      void'(pend_from.pop_front());
      void'(pend_gain.pop_front());
      void'(pend_shift.pop_front());
    end
    // a skip of up to 16 positions over the frame end, slip or not: zeros for its tail
    if (ref_mode == 1 && beat.frm.cls[0] == CLS_PREAMBLE &&
        longint'(beat.frm.fnum) == ((ref_fc + 1) & 64'hffff_ffff) &&
        longint'(frame_len) - ref_pexp + longint'(beat.frm.pos) <= 16) begin
      longint tail_end;
      tail_end = longint'(frame_len);
      for (longint x = ref_pexp; x < tail_end; x++) begin
        if (is_payload_pos(x)) begin
          ref_erased_llrs += bits;
          ref_frame_placed = 1;
          for (int t = 0; t < bits; t++) begin
            if (cw_llr.size() == 0) cw_fnum = ref_fc;
            cw_llr.push_back(0);
            cw_forced.push_back(1);
            ref_k++;
            if (cw_llr.size() == ncw) emit_codeword();
          end
        end
      end
      ref_pexp = tail_end;
    end
    for (int i = 0; i < 8; i++) begin
      sym_class_e cls;
      longint p;
      longint f;
      bit do_close;
      bit do_discard;
      int values[$];
      bit forced_flags[$];
      cls = beat.frm.cls[i];
      p = longint'(beat.frm.pos) + i;
      f = longint'(beat.frm.fnum);
      do_close = 0;
      do_discard = 0;
      if (cls == CLS_IDLE) begin
        do_close = (ref_mode == 1);
        if (ref_mode != 0) ref_frame_end();
        ref_mode = 0;
      end else if (cls == CLS_PREAMBLE) begin
        ref_pre = 1;
      end else begin
        if (ref_mode == 0 || f != ref_fc) begin
          if (ref_mode != 0) ref_frame_end();
          if (ref_mode == 1) begin
            if (ref_pre && f == ((ref_fc + 1) & 64'hffff_ffff)) begin
              do_discard = 1;
              ref_kend = ref_k;
              ref_kend_valid = 1;
            end else begin
              do_close = 1;
            end
          end
          ref_k    = 0;
          ref_fc   = f;
          ref_pexp = 64;
          ref_pre  = 0;
          ref_mode = 1;
        end
        if (ref_mode == 2) begin
          if (cls == CLS_PAYLOAD) ref_discard += bits;
        end else if (p >= ref_pexp && p - ref_pexp > 16) begin
          do_close = 1;
          ref_mode = 2;
          if (cls == CLS_PAYLOAD) ref_discard += bits;
        end else if (p >= ref_pexp) begin
          for (longint x = ref_pexp; x < p; x++) begin
            if (is_payload_pos(x)) begin
              ref_erased_llrs += bits;
              ref_frame_placed = 1;
              for (int t = 0; t < bits; t++) begin
                values.push_back(0);
                forced_flags.push_back(1);
              end
            end
          end
          if (cls == CLS_PAYLOAD) begin
            int rails  [4];
            bit forced;
            forced   = beat.sym.side.erase[i] || beat.sym.side.fade || !ref_est_valid;
            rails[0] = beat.sym.x[i].re;
            rails[1] = (mode == MODE_DP_BPSK) ? int'(beat.sym.y[i].re) : int'(beat.sym.x[i].im);
            rails[2] = beat.sym.y[i].re;
            rails[3] = beat.sym.y[i].im;
            ref_frame_placed = 1;
            if (forced) ref_erased_llrs += bits;
            else ref_frame_live = 1;
            for (int t = 0; t < bits; t++) begin
              values.push_back(forced ? 0 : ref_llr(rails[t]));
              forced_flags.push_back(forced);
            end
          end
          ref_pexp = p + 1;
        end
      end
      if (do_discard) discard_codeword();
      if (do_close) begin
        while (cw_llr.size() > 0 && cw_llr.size() < ncw) begin
          cw_llr.push_back(0);
          cw_forced.push_back(1);
        end
      end
      ref_k += values.size();
      foreach (values[v]) begin
        if (cw_llr.size() == 0) cw_fnum = ref_fc;
        cw_llr.push_back(values[v]);
        cw_forced.push_back(forced_flags[v]);
        if (cw_llr.size() == ncw) emit_codeword();
      end
      if (cw_llr.size() == ncw) emit_codeword();
    end
    ref_estimate(beat);
    ref_beat++;
  endtask

  // payload llrs of a whole frame from the frame length, 0 when the length gives none
  function automatic longint ref_frame_llrs();
    longint positions;
    longint pilot_count;
    if (frame_len <= 64) return 0;
    positions = longint'(frame_len) - 64;
    pilot_count = pilots ? (positions + spacing - 1) / spacing : 0;
    return longint'(bits) * (positions - pilot_count);
  endfunction

  task automatic ref_flush();
    longint whole;
    bit known;
    if (ref_mode != 0) ref_frame_end();
    // a leftover met by the flush is discarded as at a normal frame end
    whole = ref_frame_llrs();
    known = whole > 0;
    if (!known) begin
      whole = ref_kend;
      known = ref_kend_valid;
    end
    if (known && cw_llr.size() > 0 && ref_k - longint'(cw_llr.size()) + longint'(ncw) > whole)
      discard_codeword();
    ref_kend_valid = 0;
    ref_k = 0;
    flush_close = 1;
    ref_mode = 0;
    ref_pre = 0;
    ref_beat = 0;
    ref_qual = 0;
    ref_s1 = 0;
    ref_s2 = 0;
    ref_est_valid = 0;
    pend_valid.delete();
    pend_from.delete();
    pend_gain.delete();
    pend_shift.delete();
  endtask

  // stimulus state, as nsy_fsy would tag the beats
  longint gen_pos;
  longint gen_fnum;
  longint gen_g;
  longint gen_tag;
  bit gen_framed;

  task automatic make_beat(input int idle_lanes, input int step, input bit slip, input bit fade,
                           output frm_beat_t beat);
    beat = '0;
    if (slip) gen_pos += 8;
    if (gen_pos >= frame_len) begin
      gen_pos -= frame_len;
      gen_fnum++;
    end
    beat.frm.pos = POS_W'(gen_pos);
    beat.frm.fnum = FNUM_W'(gen_fnum);
    beat.sym.side.slip = slip;
    beat.sym.side.fade = fade;
    beat.sym.side.tag = TAG_W'(gen_tag);
    gen_tag += 5;
    for (int i = 0; i < 8; i++) begin
      longint q;
      q = gen_pos + i;
      if (!gen_framed || i < idle_lanes) begin
        beat.frm.cls[i] = CLS_IDLE;
      end else if (q >= frame_len) begin
        beat.frm.cls[i] = CLS_PREAMBLE;
      end else if (q < 64) begin
        beat.frm.cls[i] = CLS_PREAMBLE;
      end else if (pilots != 0 && ((q - 64) % spacing) == 0) begin
        beat.frm.cls[i] = CLS_PILOT;
      end else begin
        beat.frm.cls[i] = CLS_PAYLOAD;
      end
      beat.sym.x[i].re = SYM_W'(int'(hash(gen_g + i, 1) % 301) - 150);
      beat.sym.x[i].im = SYM_W'(int'(hash(gen_g + i, 2) % 301) - 150);
      beat.sym.y[i].re = SYM_W'(int'(hash(gen_g + i, 3) % 301) - 150);
      beat.sym.y[i].im = SYM_W'(int'(hash(gen_g + i, 4) % 301) - 150);
      if (erase_rate != 0 && (hash(gen_g + i, 5) % erase_rate) == 0) beat.sym.side.erase[i] = 1'b1;
    end
    gen_g += 8;
    gen_pos += 8 + step;
  endtask

  // handshake of the coming edge, taken at the falling edge before it
  task automatic collect();
    if (tvalid && tready) begin
      got_cur.push_back({tlast, tuser, tdata});
      if (tlast) begin
        got_cw.push_back(got_cur);
        got_cur.delete();
      end
    end
    cycle++;
  endtask

  function automatic logic ready_now();
    if (ready_mode == 1) return (hash(cycle, 7) % 4) != 0;
    if (ready_mode == 2) return !(cycle >= stall_from && cycle < stall_from + stall_len);
    return 1'b1;
  endfunction

  // the llr path places a beat when the fourth beat after it arrives
  frm_beat_t ref_queue[$];

  task automatic drive(input frm_beat_t beat);
    @(negedge clk);
    in_valid = 1'b1;
    in_beat  = beat;
    ctl.unlock = drive_unlock;
    tready   = ready_now();
    collect();
    // a beat whose tag lies in the window of one clock before counts as wholly erased,
    // because nsy_llr registers the window at its input
    if (tag_in_fade(unlock_q, beat.sym.side.tag)) beat.sym.side.erase = '1;
    ref_queue.push_back(beat);
    ref_kick = !ref_kick;
  endtask

  bit ref_kick = 0;
  fade_t drive_unlock = '0;
  fade_t unlock_q = '0;

  always @(posedge clk) unlock_q <= ctl.unlock;
  bit flush_close = 0;

  always @(ref_kick or flush_close) begin
    if (flush_close) begin
      while (cw_llr.size() > 0 && cw_llr.size() < ncw) begin
        cw_llr.push_back(0);
        cw_forced.push_back(1);
      end
      if (cw_llr.size() == ncw) emit_codeword();
      flush_close = 0;
    end
    while (ref_queue.size() > 4) ref_beat_in(ref_queue.pop_front());
  end

  task automatic drain(input int cycles);
    repeat (cycles) begin
      @(negedge clk);
      in_valid = 1'b0;
      tready   = ready_now();
      collect();
    end
  endtask

  task automatic run_frame_beats(input longint count, input int step_at, input int step,
                                 input int slip_at);
    for (longint n = 0; n < count; n++) begin
      frm_beat_t beat;
      make_beat(0, (n == step_at) ? step : 0, n == slip_at, 1'b0, beat);
      drive(beat);
    end
  endtask

  // coast beats of a catch-up, every erase bit set and catch_up symbols skipped after each
  // beat, a slip on every slip_every-th beat, and idle_num idle clocks per idle_den beats
  task automatic run_coast_beats(input longint count, input int catch_up, input int slip_every,
                                 input int idle_num, input int idle_den);
    int idle_acc;
    idle_acc = 0;
    for (longint n = 0; n < count; n++) begin
      frm_beat_t beat;
      make_beat(0, catch_up, slip_every != 0 && (n % slip_every) == slip_every - 1, 1'b0, beat);
      beat.sym.side.erase = '1;
      drive(beat);
      idle_acc += idle_num;
      while (idle_den != 0 && idle_acc >= idle_den) begin
        drain(1);
        idle_acc -= idle_den;
      end
    end
  endtask

  // fade flag over beats [from, to) and unresolved erase bits until beat to + unresolved
  task automatic run_fade_beats(input longint count, input longint from, input longint to,
                                input longint unresolved);
    for (longint n = 0; n < count; n++) begin
      frm_beat_t beat;
      make_beat(0, 0, 1'b0, n >= from && n < to, beat);
      if (n >= from && n < to + unresolved) beat.sym.side.erase = '1;
      drive(beat);
    end
  endtask

  // unlock window over the tags of beats [from, to) of the run, reported late_open beats
  // after its onset and late_end beats after its finish, and closed 10 beats later; a
  // negative from keeps the window already driven
  task automatic run_unlock_beats(input longint count, input longint from, input longint to,
                                  input longint late_open, input longint late_end);
    longint onset;
    longint finish;
    for (longint n = 0; n < count; n++) begin
      frm_beat_t beat;
      if (n == from) onset = gen_tag;
      if (n == to) finish = gen_tag;
      if (from >= 0 && n == from + late_open) begin
        drive_unlock = '{active: 1'b1, onset: TAG_W'(onset), ended: 1'b0, finish: '0};
      end
      if (n == to + late_end) begin
        drive_unlock.ended  = 1'b1;
        drive_unlock.finish = TAG_W'(finish);
      end
      if (n == to + late_end + 10) drive_unlock = '0;
      make_beat(0, 0, 1'b0, 1'b0, beat);
      drive(beat);
    end
  endtask

  // frame settings of the reference and of the unit
  task automatic configure(input int length, input int pilot_on, input int pilot_spacing,
                           input int codeword);
    frame_len = length;
    pilots = pilot_on;
    spacing = pilot_spacing;
    ncw = codeword;
    cfg.n_cw = NCW_W'(codeword);
    cfg.pilots_on = pilot_on[0];
    cfg.pilot_spacing = PSPC_W'(pilot_spacing);
    cfg.frame_len = FLEN_W'(length);
  endtask

  bit start_by_reset = 0;

  task automatic start(input mode_e scenario_mode, input int length, input int pilot_on,
                       input int pilot_spacing, input int codeword, input int erase);
    mode = scenario_mode;
    bits = (scenario_mode == MODE_SP_BPSK) ? 1 : (scenario_mode == MODE_DP_QPSK) ? 4 : 2;
    configure(length, pilot_on, pilot_spacing, codeword);
    erase_rate = erase;
    ready_mode = 0;
    exp_cw.delete();
    got_cw.delete();
    got_cur.delete();
    ref_discard = 0;
    ref_fc = 0;
    ref_k = 0;
    ref_pexp = 64;
    cw_llr.delete();
    cw_forced.delete();
    @(negedge clk);
    in_valid = 1'b0;
    if (start_by_reset) begin
      rst_n = 1'b0;
    end else begin
      ctl.flush = 1'b1;
    end
    ref_queue.delete();
    ref_flush();
    exp_cw.delete();
    ref_discard = 0;
    drain(3);
    rst_n = 1'b1;
    ctl.flush = 1'b0;
    got_cw.delete();
    got_cur.delete();
    drop_base = longint'(sts.drop_count);
    discard_base = longint'(sts.discard_count);
    ref_erased_llrs = 0;
    ref_erased_frames = 0;
    ref_frame_placed = 0;
    ref_frame_live = 0;
    erased_symbols_base = longint'(sts.erased_symbol_count);
    erased_frames_base = longint'(sts.erased_frame_count);
    gen_pos = 0;
    gen_fnum = 40;
    gen_g = 0;
    gen_framed = 0;
  endtask

  // detection beat as nsy_fsy delivers it, lane j holds symbol 63
  task automatic acquire(input int lead_beats, input int lane);
    frm_beat_t beat;
    for (int n = 0; n < lead_beats; n++) begin
      make_beat(0, 0, 1'b0, 1'b0, beat);
      drive(beat);
    end
    gen_framed = 1;
    gen_pos = 63 - lane;
    make_beat(lane + 1, 0, 1'b0, 1'b0, beat);
    drive(beat);
  endtask

  task automatic idle_tail(input int count);
    frm_beat_t beat;
    gen_framed = 0;
    for (int n = 0; n < count; n++) begin
      make_beat(0, 0, 1'b0, 1'b0, beat);
      drive(beat);
    end
  endtask

  // flush raised at the next clock, the reference flushed with it
  task automatic raise_flush();
    @(negedge clk);
    in_valid  = 1'b0;
    ctl.flush = 1'b1;
    ref_queue.delete();
    ref_flush();
    collect();
  endtask

  // flush with the configuration changed in its second clock, as nsy_csr presents a retune,
  // then a new acquisition under the new settings
  task automatic flush_retune(input int length, input int pilot_on, input int pilot_spacing,
                              input int codeword);
    raise_flush();

    @(negedge clk);
    configure(length, pilot_on, pilot_spacing, codeword);
    tready = ready_now();
    collect();
    drain(3);
    ctl.flush = 1'b0;

    gen_pos = 0;
    gen_fnum = 0;
    gen_framed = 0;
  endtask

  // codewords delivered under one frame number
  function automatic int codewords_of(input longint fnum);
    int count;
    count = 0;
    foreach (got_cw[c]) count += longint'(got_cw[c][0][AXIS_DATA_W+2+:32]) == fnum;
    return count;
  endfunction

  // flush with the last four beats still ahead of placement, after a fresh acquisition
  task automatic flush_after(input mode_e scenario_mode, input int length, input int pilot_on,
                             input int pilot_spacing, input int codeword, input int lane,
                             input longint beats);
    start(scenario_mode, length, pilot_on, pilot_spacing, codeword, 0);
    acquire(80, lane);
    run_frame_beats(beats, -1, 0, -1);
    raise_flush();
    drain(4);
    ctl.flush = 1'b0;
    drain(600);
  endtask

  // SP-BPSK frame lengthened from 1,024 to 2,048 by a retune after the given beats
  task automatic lengthen_at_flush(input int pilot_on, input longint beats);
    start(MODE_SP_BPSK, 1024, pilot_on, 64, 256, 0);
    acquire(80, 4);
    run_frame_beats(beats, -1, 0, -1);
    flush_retune(2048, pilot_on, 64, 512);
    acquire(80, 3);
    run_frame_beats(256 * 2, -1, 0, -1);
    idle_tail(8);
    drain(600);
  endtask

  // delivered codewords are the reference with whole codewords missing
  task automatic compare(input string name, input int expect_drops, input int check_discard,
                         input bit allow_empty = 0);
    int skipped;
    int mismatch;
    int got_index;
    int exp_index;
    skipped   = 0;
    mismatch  = 0;
    exp_index = 0;
    for (got_index = 0; got_index < got_cw.size(); got_index++) begin
      bit found;
      found = 0;
      while (exp_index < exp_cw.size() && !found) begin
        if (exp_cw[exp_index] == got_cw[got_index]) begin
          found = 1;
        end else begin
          skipped++;
        end
        exp_index++;
      end
      if (!found) begin
        mismatch++;
        if (mismatch < 3) begin
          $display("%s: delivered codeword %0d matches no reference codeword", name, got_index);
          if (got_index < exp_cw.size()) begin
            for (int b = 0; b < got_cw[got_index].size() && b < exp_cw[got_index].size(); b++) begin
              if (got_cw[got_index][b] != exp_cw[got_index][b]) begin
                $display("  beat %0d got %h", b, got_cw[got_index][b]);
                $display("  beat %0d exp %h", b, exp_cw[got_index][b]);
                break;
              end
            end
          end
        end
      end
    end
    skipped += exp_cw.size() - exp_index;
    $display("%s: reference %0d, delivered %0d, skipped %0d, drops %0d, discard %0d/%0d", name,
             exp_cw.size(), got_cw.size(), skipped, longint'(sts.drop_count) - drop_base,
             longint'(sts.discard_count) - discard_base, ref_discard);
    expect_check({name, " codewords"},
                 mismatch == 0 && (got_cw.size() > 0 || allow_empty) && got_cur.size() == 0);
    if (expect_drops == 0) begin
      expect_check({name, " no drops"}, skipped == 0 && longint'(sts.drop_count) == drop_base);
    end else begin
      expect_check({name, " drops counted"},
                   skipped > 0 && skipped == longint'(sts.drop_count) - drop_base);
    end
    if (check_discard != 0) begin
      expect_check({name, " discard count"},
                   longint'(sts.discard_count) - discard_base == ref_discard);
    end
    begin
      longint symbols;
      longint frames;
      longint expect_symbols;
      symbols = (longint'(sts.erased_symbol_count) - erased_symbols_base) & 64'hffff_ffff;
      frames = (longint'(sts.erased_frame_count) - erased_frames_base) & 64'hffff_ffff;
      expect_symbols = (mode == MODE_SP_QPSK || mode == MODE_DP_QPSK) ? ref_erased_llrs / 2 :
          ref_erased_llrs;
      $display("%s: erased symbols %0d/%0d, erased frames %0d/%0d", name, symbols, expect_symbols,
               frames, ref_erased_frames);
      expect_check({name, " erased counts"},
                   symbols == expect_symbols && frames == ref_erased_frames);
    end
  endtask

  task automatic expect_check(input string name, input bit ok);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s", name);
    end
  endtask

  initial begin
    mode = MODE_SP_BPSK;
    cfg = '0;
    cfg.noise_shift = 4'd5;
    ctl = '0;
    in_valid = 1'b0;
    in_beat = '0;
    tready = 1'b1;
    cycle = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // back to back codewords of 16384 llrs at 32 llrs per clock
    start(MODE_DP_QPSK, 262144, 0, 64, 16384, 0);
    acquire(80, 5);
    run_frame_beats(32768 + 64, -1, 0, -1);
    idle_tail(8);
    drain(1200);
    compare("ncw16384 back to back", 0, 1);

    // positions stepped forward and back, slip, erasures and pilots
    start(MODE_SP_QPSK, 1027, 1, 16, 64, 40);
    acquire(80, 2);
    run_frame_beats(128 * 3, 200, 1, 300);
    run_frame_beats(128 * 2, 60, -1, -1);
    idle_tail(8);
    drain(300);
    compare("steps and slip", 0, 0);

    // early frame end closes with erasures, leftovers discarded and counted
    start(MODE_SP_BPSK, 1024, 1, 32, 256, 0);
    acquire(80, 7);
    run_frame_beats(128 * 2 + 50, -1, 0, -1);
    idle_tail(8);
    drain(300);
    compare("frame ends", 0, 1);

    // unlock window over the first frame and again inside the third, reported after 5 of
    // its beats and ended 3 beats late, erased codewords delivered with their frame numbers
    // and the noise estimate taken only from the rest
    start(MODE_SP_BPSK, 1024, 0, 64, 256, 0);
    drive_unlock = '{active: 1'b1, onset: TAG_W'(gen_tag), ended: 1'b0, finish: '0};
    acquire(80, 5);
    run_unlock_beats(128 * 4, -1, 140, 0, 0);
    run_unlock_beats(128, 30, 45, 5, 3);
    idle_tail(8);
    drain(300);
    compare("unlock window", 0, 1);
    begin
      int erased_cw;
      erased_cw = 0;
      foreach (got_cw[c]) begin
        bit all_zero;
        all_zero = 1;
        foreach (got_cw[c][b]) all_zero &= (got_cw[c][b][AXIS_DATA_W-1:0] == '0) &&
            got_cw[c][b][AXIS_DATA_W+1];
        erased_cw += all_zero;
      end
      expect_check("unlock window: the first frame leaves as erasures", erased_cw >= 3);
    end

    // slips over frame ends: the codeword that fills the payload of a frame exactly is cut by
    // the loss of its last 5 symbols and completed with erasures, and with pilots and QPSK a
    // slip over the last 8 symbols cuts the last codeword of the frame
    start(MODE_SP_BPSK, 1024, 0, 64, 960, 0);
    acquire(80, 4);
    run_frame_beats(128 * 3, -1, 0, 119);
    idle_tail(8);
    drain(300);
    compare("slip at a frame end", 0, 1);
    expect_check("slip at a frame end: the cut frame delivers its codeword",
                 got_cw.size() == 4 && got_cw[0][got_cw[0].size()-1][AXIS_DATA_W+1]);
    start(MODE_SP_QPSK, 1027, 1, 16, 64, 0);
    acquire(80, 4);
    run_frame_beats(128 * 3, -1, 0, 119);
    idle_tail(8);
    drain(300);
    compare("slip at a frame end with pilots", 0, 1);

    // a fade over more than a whole frame: every frame delivered whole, the lost frame as
    // erasures under its own number, and frame numbers continuous
    start(MODE_SP_BPSK, 1024, 0, 64, 256, 0);
    acquire(80, 6);
    run_fade_beats(128 * 5, 240, 390, 20);
    idle_tail(8);
    drain(300);
    compare("frame lost in a fade", 0, 1);
    begin
      longint first_fnum;
      int per_frame[longint];
      bit continuous;
      bit lost_erased;
      continuous = 1;
      lost_erased = 0;
      first_fnum = longint'(got_cw[0][0][AXIS_DATA_W+2+:32]);
      foreach (got_cw[c]) begin
        longint fnum;
        fnum = longint'(got_cw[c][0][AXIS_DATA_W+2+:32]);
        if (c > 0 && fnum != longint'(got_cw[c-1][0][AXIS_DATA_W+2+:32]) &&
            fnum != longint'(got_cw[c-1][0][AXIS_DATA_W+2+:32]) + 1) continuous = 0;
        if (per_frame.exists(fnum)) per_frame[fnum]++;
        else per_frame[fnum] = 1;
      end
      // frame first_fnum + 2 lies wholly inside the fade
      if (per_frame.exists(first_fnum + 2) && per_frame[first_fnum + 2] == 3) begin
        lost_erased = 1;
        foreach (got_cw[c]) begin
          if (longint'(got_cw[c][0][AXIS_DATA_W+2+:32]) == first_fnum + 2) begin
            foreach (got_cw[c][b]) lost_erased &= (got_cw[c][b][AXIS_DATA_W-1:0] == '0) &&
                got_cw[c][b][AXIS_DATA_W+1];
          end
        end
      end
      expect_check("frame lost in a fade: frame numbers continuous", continuous);
      expect_check("frame lost in a fade: every frame of three codewords up to the last",
                   per_frame.size() == 6 && per_frame[first_fnum] == 3 && per_frame[first_fnum + 1] == 3 &&
                   per_frame[first_fnum + 3] == 3 && per_frame[first_fnum + 4] == 3);
      expect_check("frame lost in a fade: the lost frame delivered as erasures", lost_erased);
    end

    // random backpressure
    start(MODE_DP_QPSK, 4096, 1, 64, 1024, 50);
    ready_mode = 1;
    acquire(80, 0);
    run_frame_beats(512 * 6, -1, 0, -1);
    idle_tail(8);
    drain(3000);
    compare("random backpressure", 1, 0);

    // stall longer than the fifo
    start(MODE_DP_QPSK, 8192, 0, 64, 2048, 0);
    ready_mode = 2;
    stall_from = int'(cycle) + 400;
    stall_len  = 2500;
    acquire(80, 3);
    run_frame_beats(1024 * 3, -1, 0, -1);
    idle_tail(8);
    drain(3000);
    compare("long stall", 1, 0);

    // coast catch-up in DP-QPSK with tready high: 64 llrs a beat at 0.69 beats per clock and
    // at one beat per clock, then 96 llrs on every fourth beat with a slip, none dropped
    start(MODE_DP_QPSK, 1536, 0, 64, 512, 0);
    acquire(80, 3);
    run_frame_beats(100, -1, 0, -1);
    run_coast_beats(300, 8, 0, 4, 9);
    run_frame_beats(100, -1, 0, -1);
    drain(800);
    run_coast_beats(300, 8, 0, 0, 0);
    run_frame_beats(100, -1, 0, -1);
    drain(800);
    run_coast_beats(150, 8, 4, 0, 0);
    run_frame_beats(100, -1, 0, -1);
    idle_tail(8);
    drain(1500);
    compare("coast catch-up", 0, 1);
    expect_check("coast catch-up: frames inside the three catch-ups of eleven codewords",
                 codewords_of(41) == 11 && codewords_of(45) == 11 && codewords_of(48) == 11);

    // coast catch-up over frame ends without a slip, the payload a whole number of
    // codewords: the skipped tail of every frame is filled and nothing is discarded
    start(MODE_SP_BPSK, 1024, 0, 64, 192, 0);
    acquire(80, 3);
    run_frame_beats(128, -1, 0, -1);
    run_coast_beats(64 * 6, 8, 0, 0, 0);
    run_frame_beats(128, -1, 0, -1);
    idle_tail(8);
    drain(600);
    compare("skip over frame ends", 0, 1);
    begin
      bit whole;
      whole = 1;
      for (longint f = 41; f <= 47; f++) whole &= codewords_of(f) == 5;
      expect_check("skip over frame ends: five codewords in every frame, none discarded",
                   whole && ref_discard == 0 && longint'(sts.discard_count) == discard_base);
    end

    start(MODE_SP_QPSK, 1088, 1, 64, 224, 0);
    acquire(80, 3);
    run_frame_beats(136, -1, 0, -1);
    run_coast_beats(68 * 6, 8, 0, 0, 0);
    run_frame_beats(136, -1, 0, -1);
    idle_tail(8);
    drain(600);
    compare("skip over frame ends with pilots", 0, 1);
    begin
      bit whole;
      whole = 1;
      for (longint f = 41; f <= 47; f++) whole &= codewords_of(f) == 9;
      expect_check("skip over frame ends with pilots: nine codewords in every frame, none discarded",
                   whole && ref_discard == 0 && longint'(sts.discard_count) == discard_base);
    end

    // flush in a whole codeword of the frame
    flush_after(MODE_DP_BPSK, 2048, 0, 64, 256, 4, 400);
    compare("flush", 0, 1);
    expect_check("flush erasure",
                 got_cw.size() > 0 &&
                 got_cw[got_cw.size()-1][got_cw[got_cw.size()-1].size()-1][AXIS_DATA_W+1]);

    // flush in a leftover, every codeword of 4,096 is longer than the 3,968 llrs of a frame
    flush_after(MODE_DP_BPSK, 2048, 0, 64, 4096, 4, 400);
    compare("flush in a leftover", 0, 1, 1);
    expect_check("flush in a leftover delivers nothing", got_cw.size() == 0);

    // flush in the leftover of the first frame after a flush, with no normal frame end
    // before it, once with a frame shorter than a codeword and once after three whole
    // codewords with pilots
    flush_after(MODE_DP_BPSK, 2048, 0, 64, 4096, 4, 100);
    compare("flush in the first frame's leftover", 0, 1, 1);
    expect_check("flush in the first frame's leftover delivers nothing", got_cw.size() == 0);

    flush_after(MODE_SP_QPSK, 1027, 1, 16, 512, 2, 115);
    compare("flush in the first frame's leftover with pilots", 0, 1);
    expect_check("first frame's three whole codewords delivered and its leftover not",
                 got_cw.size() == 3);

    // frame lengthened from 1,024 to 2,048 by a retune whose flush meets a leftover, judged
    // with the old length, after a normal frame end and in the first frame after a flush
    lengthen_at_flush(0, 128 + 110);
    compare("leftover at a lengthening flush", 0, 1);
    expect_check("leftover at a lengthening flush: three whole codewords of the cut frame, no leftover",
                 codewords_of(41) == 3);

    lengthen_at_flush(0, 110);
    compare("first frame's leftover at a lengthening flush", 0, 1);
    expect_check("first frame's leftover at a lengthening flush: three whole codewords, no leftover",
                 codewords_of(40) == 3);

    lengthen_at_flush(1, 110);
    compare("first frame's leftover at a lengthening flush with pilots", 0, 1);
    expect_check("first frame's leftover at a lengthening flush with pilots: three whole codewords, no leftover",
                 codewords_of(40) == 3);

    // SP-BPSK, F = 1,088 and pilots at 64 give K = 1,008, 16 below the payload count
    // without pilots. With N_cw = 256 the fourth codeword of a frame is its leftover, and a
    // flush there discards it. A flush in the third codeword closes it with erasures.
    flush_after(MODE_SP_BPSK, 1088, 1, 64, 256, 4, 116);
    compare("flush in the fourth codeword with pilots", 0, 1);
    expect_check("flush in the fourth codeword with pilots: three whole codewords, leftover discarded",
                 got_cw.size() == 3 && ref_discard > 0);

    flush_after(MODE_SP_BPSK, 1088, 1, 64, 256, 4, 83);
    compare("flush in a whole codeword with pilots", 0, 1);
    expect_check("flush in a whole codeword with pilots: the open codeword closed with erasures",
                 got_cw.size() == 3 && ref_discard == 0 &&
                 got_cw[2][got_cw[2].size()-1][AXIS_DATA_W+1]);

    // reset in a codeword, the next scenario starts without a flush
    start(MODE_DP_BPSK, 2048, 0, 64, 4096, 0);
    acquire(80, 4);
    run_frame_beats(400, -1, 0, -1);
    start_by_reset = 1;
    start(MODE_DP_BPSK, 2048, 0, 64, 4096, 0);
    start_by_reset = 0;
    acquire(80, 4);
    run_frame_beats(256 * 3, -1, 0, -1);
    idle_tail(8);
    drain(600);
    compare("reset restart", 0, 1);

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
