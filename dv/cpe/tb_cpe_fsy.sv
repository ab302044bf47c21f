module tb_cpe_fsy;
  import nsy_pkg::*;

  localparam int FRAME = 1024;
  localparam int SPACING = 16;
  localparam int FIRST_START = 301;
  localparam real TWO_PI = 6.283185307179586;
  localparam real AMPLITUDE = 256.0;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  // power-on reset falls at time 0, so that the asynchronous resets see an edge
  initial rst_n = 1'b0;
  mode_e mode;
  cpe_cfg_t cpe_cfg;
  cpe_ctl_t cpe_ctl;
  fsy_cfg_t fsy_cfg;
  fsy_ctl_t fsy_ctl;
  fade_t fade;
  logic in_valid;
  sym_beat_t in_beat;
  logic cpe_valid;
  sym_beat_t cpe_beat;
  logic cpe_exchange;
  logic cpe_reload;
  cpe_eq_phase_t eq_phase;
  cpe_sts_t cpe_sts;
  fsy_cpe_amb_t amb;
  fsy_cpe_timing_t timing;
  fsy_cpe_ref_t ref_link;
  logic defer;
  logic out_valid;
  frm_beat_t out_beat;
  eq_map_t eq_map;
  fsy_sts_t fsy_sts;

  always #1 clk = ~clk;

  nsy_cpe u_cpe (
      .clk             (clk),
      .rst_n           (rst_n),
      .csr_cpe_mode    (mode),
      .csr_cpe_cfg     (cpe_cfg),
      .sup_cpe_ctl     (cpe_ctl),
      .sup_cpe_fade    (fade),
      .cfe_cpe_valid   (in_valid),
      .cfe_cpe_beat    (in_beat),
      .cfe_cpe_exchange(1'b0),
      .cfe_cpe_reload  (1'b0),
      .fsy_cpe_amb     (amb),
      .fsy_cpe_timing  (timing),
      .fsy_cpe_ref     (ref_link),
      .cpe_fsy_valid   (cpe_valid),
      .cpe_fsy_beat    (cpe_beat),
      .cpe_fsy_exchange(cpe_exchange),
      .cpe_fsy_reload  (cpe_reload),
      .cpe_eq_phase    (eq_phase),
      .cpe_sup_sts     (cpe_sts)
  );

  nsy_fsy u_fsy (
      .clk           (clk),
      .rst_n         (rst_n),
      .csr_fsy_mode  (mode),
      .csr_fsy_cfg   (fsy_cfg),
      .sup_fsy_ctl   (fsy_ctl),
      .sup_fsy_fade  (fade),
      .ain_fsy_valid (1'b1),
      .cpe_fsy_valid (cpe_valid),
      .cpe_fsy_beat  (cpe_beat),
      .cpe_fsy_exchange(cpe_exchange),
      .cpe_fsy_reload(cpe_reload),
      .fsy_llr_valid (out_valid),
      .fsy_llr_beat  (out_beat),
      .fsy_cpe_amb   (amb),
      .fsy_cpe_timing(timing),
      .fsy_cpe_ref   (ref_link),
      .fsy_tr_defer  (defer),
      .fsy_eq_map    (eq_map),
      .fsy_sup_sts   (fsy_sts)
  );

  int passed = 0;
  int failed = 0;
  longint unsigned rng_state = 64'h2545_f491_4f6c_dd1d;
  bit qpsk;
  int fade_first;
  int fade_last;
  int jump_symbol;
  real jump;
  int out_count;
  int wrong_payload;
  int good_payload;
  int erased_payload;
  int last_frame_good;
  int check_from;
  int last_frame_from;
  bit pilot_bit[FRAME];

  function automatic longint unsigned next_random();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state;
  endfunction

  function automatic int unsigned hash(input longint g, input int salt);
    int unsigned h;
    h = 32'(g) * 32'h9e37_79b1 ^ 32'(salt) * 32'h85eb_ca6b;
    h = h ^ (h >> 15);
    h = h * 32'h2c1b_3c6d;
    return h ^ (h >> 12);
  endfunction

  task automatic expect_check(input string name, input bit ok);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s", name);
    end
  endtask

  // transmitted bits of symbol g, preamble and pilots on both rails
  task automatic tx_bits(input longint g, output int bit_re, output int bit_im);
    int pos;
    bit_re = int'(hash(g, 1) & 1);
    bit_im = int'(hash(g, 2) & 1);
    if (g >= FIRST_START) begin
      pos = int'((g - FIRST_START) % FRAME);
      if (pos < PREAMBLE_LEN) begin
        bit_re = int'(PATTERN_A_RESET[pos]);
        bit_im = bit_re;
      end else if (((pos - 64) % SPACING) == 0) begin
        bit_re = int'(pilot_bit[(pos-64)/SPACING]);
        bit_im = bit_re;
      end
    end
  endtask

  function automatic logic signed [SYM_W-1:0] quantize(input real value);
    real rounded;
    rounded = (value >= 0.0) ? $floor(value + 0.5) : -$floor(-value + 0.5);
    if (rounded > 511.0) rounded = 511.0;
    if (rounded < -511.0) rounded = -511.0;
    return SYM_W'($rtoi(rounded));
  endfunction

  task automatic make_beat(input int beat, output sym_beat_t value);
    value = '0;
    for (int lane = 0; lane < SYM_PER_BEAT; lane++) begin
      longint g;
      int bit_re;
      int bit_im;
      real sym_re;
      real sym_im;
      real phase;
      real noise_re;
      real noise_im;
      g = 8 * beat + lane;
      tx_bits(g, bit_re, bit_im);
      if (qpsk) begin
        sym_re = (bit_re ? -1.0 : 1.0) * AMPLITUDE / $sqrt(2.0);
        sym_im = (bit_im ? -1.0 : 1.0) * AMPLITUDE / $sqrt(2.0);
      end else begin
        sym_re = (bit_re ? -1.0 : 1.0) * AMPLITUDE;
        sym_im = 0.0;
      end
      phase = 0.3 + ((g >= jump_symbol) ? jump : 0.0);
      noise_re = real'(int'(next_random() % 41) - 20);
      noise_im = real'(int'(next_random() % 41) - 20);
      if (beat >= fade_first && beat <= fade_last) begin
        sym_re = 0.0;
        sym_im = 0.0;
      end
      value.x[lane].re = quantize(sym_re * $cos(phase) - sym_im * $sin(phase) + noise_re);
      value.x[lane].im = quantize(sym_re * $sin(phase) + sym_im * $cos(phase) + noise_im);
    end
    value.side.tag  = TAG_W'(beat);
    value.side.fade = (beat >= fade_first && beat <= fade_last);
  endtask

  // payload signs on the output, counted only where the symbol is not erased
  always @(negedge clk) begin
    if (rst_n && out_valid) begin
      for (int lane = 0; lane < SYM_PER_BEAT; lane++) begin
        if (out_beat.frm.cls[lane] == CLS_PAYLOAD && out_count >= check_from &&
            !out_beat.sym.side.fade) begin
          int bit_re;
          int bit_im;
          bit wrong;
          tx_bits(8 * out_count + lane, bit_re, bit_im);
          wrong = ((out_beat.sym.x[lane].re < 0) != (bit_re != 0)) ||
              (qpsk && ((out_beat.sym.x[lane].im < 0) != (bit_im != 0)));
          if (out_beat.sym.side.erase[lane]) begin
            erased_payload++;
          end else if (wrong) begin
            if (wrong_payload < 5) $display("wrong payload symbol %0d", 8 * out_count + lane);
            wrong_payload++;
          end else begin
            good_payload++;
            if (out_count >= last_frame_from) last_frame_good++;
          end
        end
      end
      out_count++;
    end
  end

  task automatic run_case(input bit use_qpsk, input int fade_end_before, input bit pilots);
    int preamble_end_beat;
    int beats;
    qpsk = use_qpsk;
    mode = use_qpsk ? MODE_SP_QPSK : MODE_SP_BPSK;
    cpe_cfg.pilots_on = pilots;
    fsy_cfg.pilots_on = pilots;
    // preamble of frame 4 ends in this beat
    preamble_end_beat = (FIRST_START + 4 * FRAME + 63) / 8;
    fade_last = preamble_end_beat - fade_end_before;
    fade_first = fade_last - 3;
    jump_symbol = 8 * (fade_last - 1);
    jump = use_qpsk ? TWO_PI / 4.0 : TWO_PI / 2.0;
    check_from = (FIRST_START + 3 * FRAME) / 8;
    last_frame_from = (FIRST_START + 6 * FRAME) / 8;
    beats = (FIRST_START + 7 * FRAME) / 8;
    out_count = 0;
    wrong_payload = 0;
    good_payload = 0;
    erased_payload = 0;
    last_frame_good = 0;
    @(negedge clk);
    cpe_ctl.flush = 1'b1;
    fsy_ctl.flush = 1'b1;
    in_valid = 1'b0;
    @(negedge clk);
    @(negedge clk);
    cpe_ctl.flush = 1'b0;
    fsy_ctl.flush = 1'b0;
    // nsy_cpe registers its flush, so it lasts a clock after the port
    @(negedge clk);
    for (int beat = 0; beat < beats; beat++) begin
      while ((next_random() & 3) == 0) begin
        @(negedge clk);
        in_valid = 1'b0;
      end
      @(negedge clk);
      in_valid = 1'b1;
      make_beat(beat, in_beat);
    end
    @(negedge clk);
    in_valid = 1'b0;
    repeat (8) @(negedge clk);
    $display("%s, pilots %0d, fade ends %0d beats before the preamble end: %0d good, %0d erased, %0d wrong payload symbols, slips %0d",
             use_qpsk ? "SP-QPSK" : "SP-BPSK", pilots, fade_end_before, good_payload,
             erased_payload, wrong_payload, cpe_sts.slip_count);
    expect_check($sformatf("%s pilots %0d fade %0d no wrong payload symbol", use_qpsk ? "qpsk" : "bpsk",
                           pilots, fade_end_before), wrong_payload == 0);
    expect_check($sformatf("%s pilots %0d fade %0d resolved again", use_qpsk ? "qpsk" : "bpsk",
                           pilots, fade_end_before), last_frame_good > 400);
    expect_check($sformatf("%s pilots %0d fade %0d slip counted", use_qpsk ? "qpsk" : "bpsk",
                           pilots, fade_end_before), cpe_sts.slip_count == 1);
  endtask

  initial begin
    int unsigned r;
    r = 32'(PRBS_SEED_X);
    foreach (pilot_bit[k]) begin
      pilot_bit[k] = r[14];
      r = {17'd0, r[13:0], r[14] ^ r[13]};
    end
    mode = MODE_SP_BPSK;
    cpe_cfg = '0;
    cpe_cfg.win_len = 8'd64;
    cpe_cfg.pilots_on = 1'b1;
    cpe_cfg.pilot_spacing = PSPC_W'(SPACING);
    cpe_ctl = '0;
    fsy_cfg = '0;
    fsy_cfg.frame_len = FLEN_W'(FRAME);
    fsy_cfg.thresh_mult = 8'h60;
    fsy_cfg.verify_win = 4'd2;
    fsy_cfg.pattern_a = PATTERN_A_RESET;
    fsy_cfg.pattern_b = PATTERN_B_RESET;
    fsy_cfg.pilots_on = 1'b1;
    fsy_cfg.pilot_spacing = PSPC_W'(SPACING);
    fsy_cfg.miss_limit = 4'd3;
    fsy_cfg.map_lead = 6'd48;
    fsy_ctl = '0;
    fade = '0;
    in_valid = 1'b0;
    in_beat = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (int fade_end_before = 10; fade_end_before <= 13; fade_end_before++) begin
      run_case(1'b0, fade_end_before, 1'b1);
    end
    run_case(1'b1, 12, 1'b1);
    run_case(1'b1, 30, 1'b1);
    run_case(1'b0, 30, 1'b0);
    run_case(1'b1, 12, 1'b0);

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
