module tb_carrier_chain;
  import nsy_pkg::*;

  localparam real TWO_PI = 6.283185307179586;
  localparam int BEATS = 12000;
  localparam int HANDOVER_BEAT = 5000;
  localparam int CHECK_FROM = 5100;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  // power-on reset falls at time 0, so that the asynchronous resets see an edge
  initial rst_n = 1'b0;
  cfe_cfg_t cfe_cfg;
  cfe_ctl_t cfe_ctl;
  cpe_cfg_t cpe_cfg;
  cpe_ctl_t cpe_ctl;
  fade_t fade;
  logic in_valid;
  sym_beat_t in_beat;
  logic mid_valid;
  sym_beat_t mid_beat;
  cfe_eq_phase_t cfe_phase;
  cfe_sts_t cfe_sts;
  logic out_valid;
  sym_beat_t out_beat;
  cpe_eq_phase_t cpe_phase;
  cpe_sts_t cpe_sts;
  fsy_cpe_amb_t amb;
  fsy_cpe_timing_t timing;
  logic mid_exchange;
  logic mid_reload;

  nsy_cfe u_cfe (
      .clk             (clk),
      .rst_n           (rst_n),
      .csr_cfe_mode    (MODE_SP_QPSK),
      .csr_cfe_cfg     (cfe_cfg),
      .sup_cfe_ctl     (cfe_ctl),
      .sup_cfe_fade    (fade),
      .eq_cfe_valid    (in_valid),
      .eq_cfe_beat     (in_beat),
      .eq_cfe_exchange (1'b0),
      .eq_cfe_reload   (1'b0),
      .cfe_cpe_valid   (mid_valid),
      .cfe_cpe_beat    (mid_beat),
      .cfe_cpe_exchange(mid_exchange),
      .cfe_cpe_reload  (mid_reload),
      .cfe_eq_phase    (cfe_phase),
      .cfe_sup_sts     (cfe_sts)
  );

  nsy_cpe u_cpe (
      .clk             (clk),
      .rst_n           (rst_n),
      .csr_cpe_mode    (MODE_SP_QPSK),
      .csr_cpe_cfg     (cpe_cfg),
      .sup_cpe_ctl     (cpe_ctl),
      .sup_cpe_fade    (fade),
      .cfe_cpe_valid   (mid_valid),
      .cfe_cpe_beat    (mid_beat),
      .cfe_cpe_exchange(mid_exchange),
      .cfe_cpe_reload  (mid_reload),
      .fsy_cpe_amb     (amb),
      .fsy_cpe_timing  (timing),
      .fsy_cpe_ref     ('0),
      .cpe_fsy_valid   (out_valid),
      .cpe_fsy_beat    (out_beat),
      .cpe_fsy_exchange(),
      .cpe_fsy_reload  (),
      .cpe_eq_phase    (cpe_phase),
      .cpe_sup_sts     (cpe_sts)
  );

  always #5 clk = ~clk;

  longint unsigned rng_state = 64'h1234_5678_9abc_def1;
  real data_re[BEATS*SYM_PER_BEAT];
  real data_im[BEATS*SYM_PER_BEAT];
  sym_beat_t seen[BEATS];
  int out_count = 0;
  int passed = 0;
  int failed = 0;

  function automatic longint unsigned next_random();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state;
  endfunction

  function automatic real uniform();
    return (real'(next_random() >> 11) + 0.5) / 9007199254740992.0;
  endfunction

  function automatic real gaussian();
    return $sqrt(-2.0 * $ln(uniform())) * $cos(TWO_PI * uniform());
  endfunction

  function automatic logic signed [SYM_W-1:0] quantize(input real value);
    real rounded;
    rounded = (value >= 0.0) ? $floor(value + 0.5) : -$floor(-value + 0.5);
    if (rounded > 511.0) rounded = 511.0;
    if (rounded < -511.0) rounded = -511.0;
    return SYM_W'($rtoi(rounded));
  endfunction

  task automatic check(input bit condition, input string name);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s", name);
    end
  endtask

  // outputs of stream X
  always @(negedge clk) begin
    if (rst_n && out_valid) begin
      seen[out_count] = out_beat;
      out_count++;
    end
  end

  // decisions against the sent data after a rotation by -q*90 degrees
  function automatic int rotation_errors(input int from_beat, input int to_beat,
                                         input int quadrant);
    int count;
    count = 0;
    for (int beat = from_beat; beat < to_beat; beat++) begin
      for (int lane = 0; lane < SYM_PER_BEAT; lane++) begin
        int  symbol;
        real re;
        real im;
        real rot_re;
        real rot_im;
        symbol = beat * SYM_PER_BEAT + lane;
        re = real'(seen[beat].x[lane].re);
        im = real'(seen[beat].x[lane].im);
        rot_re = (quadrant == 0) ? re : (quadrant == 1) ? im : (quadrant == 2) ? -re : -im;
        rot_im = (quadrant == 0) ? im : (quadrant == 1) ? -re : (quadrant == 2) ? -im : re;
        if ((rot_re > 0.0) != (data_re[symbol] > 0.0) || (rot_im > 0.0) != (data_im[symbol] > 0.0)) begin
          count++;
        end
      end
    end
    return count;
  endfunction

  initial begin
    real phase;
    int  best;
    int  errors;
    int  erased;
    phase = 0.7;
    cfe_cfg = '0;
    cfe_cfg.win_log2 = 4'd5;
    cfe_cfg.lpf_shift = 4'd1;
    cfe_cfg.kf_acq = 5'd2;
    cfe_cfg.kr_acq = 5'd6;
    cfe_cfg.kf_trk = 5'd4;
    cfe_cfg.kr_trk = 5'd9;
    cfe_cfg.front_scale = 20'd4096;
    cfe_ctl = '0;
    cfe_ctl.loop_en = 1'b1;
    cpe_cfg = '0;
    cpe_cfg.win_len = 8'd64;
    cpe_ctl = '0;
    fade = '0;
    amb = '0;
    timing = '0;
    in_valid = 1'b0;
    in_beat = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // 0.03 cycles per symbol, phase noise and Gaussian noise of 30 LSB per rail
    for (int beat = 0; beat < BEATS; beat++) begin
      sym_beat_t value;
      value = '0;
      if (beat == 3000) begin
        cfe_ctl.track = 1'b1;
      end
      for (int lane = 0; lane < SYM_PER_BEAT; lane++) begin
        int symbol;
        symbol = beat * SYM_PER_BEAT + lane;
        data_re[symbol] = (next_random() & 1) ? 1.0 : -1.0;
        data_im[symbol] = (next_random() & 1) ? 1.0 : -1.0;
        value.x[lane].re = quantize(
            181.0 * (data_re[symbol] * $cos(
                phase
            ) - data_im[symbol] * $sin(
                phase)) + 30.0 * gaussian()
        );
        value.x[lane].im = quantize(
            181.0 * (data_re[symbol] * $sin(
                phase
            ) + data_im[symbol] * $cos(
                phase)) + 30.0 * gaussian()
        );
        phase += TWO_PI * 0.03 + 0.01 * gaussian();
      end
      value.side.tag = 16'(beat);
      @(negedge clk);
      in_valid  = 1'b1;
      in_beat   = value;
      amb.valid = 1'b0;

      // play nsy_fsy: hand over the rotation seen on the output so far
      if (beat == HANDOVER_BEAT) begin
        best = 0;
        for (int quadrant = 1; quadrant < 4; quadrant++) begin
          if (rotation_errors(4000, 4900, quadrant) < rotation_errors(4000, 4900, best)) begin
            best = quadrant;
          end
        end
        amb.valid = 1'b1;
        amb.quadrant[0] = 2'(best);
      end
      @(negedge clk);
      in_valid  = 1'b0;
      amb.valid = 1'b0;
    end
    repeat (10) @(negedge clk);

    erased = 0;
    for (int beat = CHECK_FROM; beat < out_count; beat++) begin
      if (seen[beat].side.erase != '0) erased++;
    end
    errors = rotation_errors(CHECK_FROM, out_count, 0);
    $display("carrier chain: %0d beats checked, %0d symbol errors after the hand-over, %0d erased",
             out_count - CHECK_FROM, errors, erased);
    $display("carrier chain: cfe frequency %f, slip count %0d", real'($signed(cfe_sts.freq)
             ) / 4294967296.0, cpe_sts.slip_count);
    check(out_count - CHECK_FROM > 6000, "carrier chain beats checked");
    check(errors < 10, "carrier chain symbol errors below 10 after the hand-over");
    check(erased == 0, "carrier chain resolved after the hand-over");
    check(cfe_sts.freq_valid, "carrier chain frequency valid");
    $display("%0d passed, %0d failed", passed, failed);
    $finish(0);
  end

endmodule
