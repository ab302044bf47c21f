module tb_nsy_cpe;
  import nsy_pkg::*;

  localparam int MAX_BEATS = 20000;
  localparam real TWO_PI = 6.283185307179586;
  localparam real AMPLITUDE = 256.0;
  localparam int LATENCY = 34;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  // power-on reset falls at time 0, so that the asynchronous resets see an edge
  initial rst_n = 1'b0;
  mode_e mode;
  cpe_cfg_t cfg;
  cpe_ctl_t ctl;
  fade_t fade;
  logic in_valid;
  sym_beat_t in_beat;
  logic in_exchange;
  fsy_cpe_amb_t amb;
  fsy_cpe_timing_t timing;
  fsy_cpe_ref_t ref_in;
  logic out_valid;
  sym_beat_t out_beat;
  cpe_eq_phase_t eq_phase;
  cpe_sts_t sts;

  nsy_cpe dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .csr_cpe_mode    (mode),
      .csr_cpe_cfg     (cfg),
      .sup_cpe_ctl     (ctl),
      .sup_cpe_fade    (fade),
      .cfe_cpe_valid   (in_valid),
      .cfe_cpe_beat    (in_beat),
      .cfe_cpe_exchange(in_exchange),
      .cfe_cpe_reload  (1'b0),
      .fsy_cpe_amb     (amb),
      .fsy_cpe_timing  (timing),
      .fsy_cpe_ref     (ref_in),
      .cpe_fsy_valid   (out_valid),
      .cpe_fsy_beat    (out_beat),
      .cpe_fsy_exchange(),
      .cpe_fsy_reload  (),
      .cpe_eq_phase    (eq_phase),
      .cpe_sup_sts     (sts)
  );

  always #5 clk = ~clk;

  int passed = 0;
  int failed = 0;
  longint unsigned rng_state = 64'h9e37_79b9_7f4a_7c15;
  longint cycle = 0;

  // stimulus, truth and recorded outputs
  real true_phase[STREAMS][MAX_BEATS*SYM_PER_BEAT];
  real data_re[STREAMS][MAX_BEATS*SYM_PER_BEAT];
  real data_im[STREAMS][MAX_BEATS*SYM_PER_BEAT];
  sym_beat_t seen_beat[MAX_BEATS];
  longint seen_cycle[MAX_BEATS];
  logic seen_resolved[MAX_BEATS];
  logic seen_slip[MAX_BEATS];
  logic [PHASE_W-1:0] causal_phase[STREAMS][MAX_BEATS];
  int out_count;
  int causal_count;
  int accepted;
  int taken;
  int first_out_after;
  int first_causal_after;

  // case settings
  real phase_start[STREAMS];
  real phase_freq;
  real phase_step;
  int step_symbol;
  real sigma;
  bit use_qpsk;
  int fade_beat;
  int pulse_beat;
  logic [STREAMS-1:0][1:0] pulse_quadrant;
  longint pulse_cycle;
  bit pulse_in_gap;
  int pulse_beat2;
  logic [STREAMS-1:0][1:0] pulse_quadrant2;
  real step_gain[STREAMS];
  int fade_last;
  bit pilots_tb;
  int pilot_spacing_tb;
  int pilot_first;
  int noisy_beat[2];
  int noisy_turn[2];
  int map_beat;
  int swap_beat;
  int swap_beat2;
  bit swap_delay;
  bit fade_silent;
  real walk_sigma;
  real walk_phase[STREAMS];
  int ref_seen;
  int win_beat[2];
  logic [7:0] win_value[2];
  int held_beats[$];
  bit ref_update_pending;

  always @(posedge clk) cycle <= cycle + 1;

  // beats taken by the unit, counted at the clock edge with the flush the unit registers
  always @(posedge clk) begin
    if (rst_n && in_valid && !dut.flush) taken++;
  end

  // beats whose windows the unit holds after a change of win_len, the window
  // register belongs to the beat 17 beats behind the newest accepted one
  always @(negedge clk) begin
    if (rst_n && dut.window_hold && dut.beat_en) held_beats.push_back(taken - 18);
  end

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

  function automatic real wrap_angle(input real value, input real period);
    real result;
    result = value;
    while (result >= period / 2.0) result -= period;
    while (result < -period / 2.0) result += period;
    return result;
  endfunction

  task automatic check(input bit condition, input string name);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s", name);
    end
  endtask

  // recorders
  always @(negedge clk) begin
    if (rst_n && out_valid) begin
      if (out_count < MAX_BEATS) begin
        seen_beat[out_count] = out_beat;
        seen_cycle[out_count] = cycle;
        seen_resolved[out_count] = sts.resolved;
        seen_slip[out_count] = sts.slip;
      end
      if (out_count == 0) first_out_after = taken;
      out_count++;
    end
    if (rst_n && eq_phase.valid) begin
      if (causal_count < MAX_BEATS) begin
        causal_phase[0][causal_count] = eq_phase.phase[0];
        causal_phase[1][causal_count] = eq_phase.phase[1];
      end
      if (causal_count == 0) first_causal_after = taken;
      causal_count++;
    end
  end

  task automatic do_flush();
    @(negedge clk);
    ctl.flush = 1'b1;
    in_valid = 1'b0;
    amb = '0;
    fade = '0;
    @(negedge clk);
    @(negedge clk);
    ctl.flush = 1'b0;
    // the unit registers the flush, so it lasts a clock after the port
    @(negedge clk);
    out_count = 0;
    causal_count = 0;
    accepted = 0;
    taken = 0;
    first_out_after = -1;
    first_causal_after = -1;
    fade_beat = -1;
    pulse_beat = -1;
    pulse_cycle = -1;
    pulse_in_gap = 1'b0;
    phase_freq = 0.0;
    phase_step = 0.0;
    step_symbol = 1 << 30;
    pulse_beat2 = -1;
    pulse_quadrant2 = '0;
    step_gain[0] = 1.0;
    step_gain[1] = 1.0;
    fade_last = -1;
    pilots_tb = 1'b0;
    pilot_spacing_tb = 16;
    pilot_first = 5;
    noisy_beat[0] = -1;
    noisy_beat[1] = -1;
    noisy_turn[0] = 0;
    noisy_turn[1] = 0;
    map_beat = -1;
    swap_beat = 1 << 30;
    swap_beat2 = 1 << 30;
    swap_delay = 1'b0;
    fade_silent = 1'b0;
    walk_sigma = 0.0;
    walk_phase[0] = 0.0;
    walk_phase[1] = 0.0;
    ref_seen = 0;
    win_beat[0] = -1;
    win_beat[1] = -1;
    held_beats.delete();
    ref_update_pending = 1'b0;
    ref_in = '0;
    cfg.pilots_on = 1'b0;
  endtask

  task automatic start_case(input mode_e case_mode, input real case_sigma, input real phase_x);
    do_flush();
    mode = case_mode;
    use_qpsk = (case_mode == MODE_SP_QPSK || case_mode == MODE_DP_QPSK);
    sigma = case_sigma;
    phase_start[0] = phase_x;
  endtask

  function automatic real phase_of(input int stream, input int symbol);
    return phase_start[stream] + TWO_PI * phase_freq * real'(symbol)
        + ((symbol >= step_symbol) ? phase_step * step_gain[stream] : 0.0);
  endfunction

  task automatic present(input sym_beat_t value, input int beat);
    while ((next_random() & 3) == 0) begin
      @(negedge clk);
      in_valid  = 1'b0;
      in_exchange = 1'b0;
      amb.valid = 1'b0;
      if (beat == pulse_beat && pulse_in_gap && pulse_cycle < 0) begin
        amb.valid = 1'b1;
        amb.quadrant = pulse_quadrant;
        pulse_cycle = cycle;
      end
    end
    @(negedge clk);
    for (int index = 0; index < 2; index++) if (beat == win_beat[index]) cfg.win_len = win_value[index];
    in_valid  = 1'b1;
    in_beat   = value;
    in_exchange = (beat == swap_beat) || (beat == swap_beat2);
    amb.valid = 1'b0;
    if (beat == pulse_beat2) begin
      amb.valid = 1'b1;
      amb.quadrant = pulse_quadrant2;
    end
    if (beat == pulse_beat && pulse_cycle < 0) begin
      amb.valid = 1'b1;
      amb.quadrant = pulse_quadrant;
      pulse_cycle = cycle;
    end
    accepted++;
  endtask

  task automatic run_stream(input int beats);
    for (int beat = 0; beat < beats; beat++) begin
      sym_beat_t value;
      value = '0;
      for (int stream = 0; stream < STREAMS; stream++) begin
        if (stream == 0 || mode == MODE_DP_QPSK || mode == MODE_DP_BPSK) begin
          for (int lane = 0; lane < SYM_PER_BEAT; lane++) begin
            int symbol;
            real phase;
            real rot_re;
            real rot_im;
            cplx_t point;
            symbol = beat * SYM_PER_BEAT + lane;
            if (use_qpsk) begin
              data_re[stream][symbol] = (next_random() & 1) ? 1.0 : -1.0;
              data_im[stream][symbol] = (next_random() & 1) ? 1.0 : -1.0;
              // pilots sit on the diagonal
              if (is_pilot(symbol)) data_im[stream][symbol] = data_re[stream][symbol];
            end else begin
              data_re[stream][symbol] = (next_random() & 1) ? $sqrt(2.0) : -$sqrt(2.0);
              data_im[stream][symbol] = 0.0;
            end
            // an exchanged map carries the other stream's phase from swap_beat on, and the
            // second exchange can delay the new stream X by one symbol
            phase = phase_of(stream ^ int'(beat >= swap_beat) ^ int'(beat >= swap_beat2),
                             symbol - int'(swap_delay && stream == 0 && beat >= swap_beat2));
            walk_phase[stream] += walk_sigma * gaussian();
            phase += walk_phase[stream];
            true_phase[stream][symbol] = phase;
            rot_re = AMPLITUDE / $sqrt(2.0) *
                (data_re[stream][symbol] * $cos(phase) - data_im[stream][symbol] * $sin(phase));
            rot_im = AMPLITUDE / $sqrt(2.0) *
                (data_re[stream][symbol] * $sin(phase) + data_im[stream][symbol] * $cos(phase));
            // a silent fade carries noise only
            if (fade_silent && beat_faded(beat)) begin
              rot_re = 0.0;
              rot_im = 0.0;
            end
            point.re = quantize(rot_re + sigma * gaussian());
            point.im = quantize(rot_im + sigma * gaussian());
            if (stream == 0) value.x[lane] = point;
            else value.y[lane] = point;
          end
        end
      end
      value.side.tag   = 16'(beat);
      value.side.erase = '0;
      if (beat == fade_beat) begin
        fade.active = 1'b1;
        fade.onset  = 16'(beat);
        fade.ended  = 1'b1;
        fade.finish = 16'((fade_last >= fade_beat) ? fade_last + 1 : beat + 1);
      end
      present(value, beat);
    end
    @(negedge clk);
    in_valid  = 1'b0;
    in_exchange = 1'b0;
    amb.valid = 1'b0;
    repeat (4) @(negedge clk);
  endtask

  function automatic bit is_pilot(input int symbol);
    return pilots_tb && symbol >= pilot_first && ((symbol - pilot_first) % pilot_spacing_tb) == 0;
  endfunction

  function automatic bit beat_faded(input int beat);
    return beat == fade_beat || (beat > fade_beat && beat <= fade_last);
  endfunction

  function automatic logic signed [PILOT_W-1:0] saturate_pilot(input int value);
    if (value > 1023) return 11'sd1023;
    if (value < -1023) return -11'sd1023;
    return PILOT_W'(value);
  endfunction

  // report of output beat b as nsy_fsy forms it, from the symbol seen and the sent pilot
  function automatic fsy_cpe_ref_t make_report(input int beat);
    fsy_cpe_ref_t report;
    report = '0;
    if (beat < 0 || beat_faded(beat)) return report;
    for (int lane = 0; lane < SYM_PER_BEAT; lane++) begin
      int symbol;
      symbol = beat * SYM_PER_BEAT + lane;
      if (is_pilot(symbol)) begin
        report.pilot = 1'b1;
        for (int stream = 0; stream < STREAMS; stream++) begin
          if (stream == 0 || mode == MODE_DP_QPSK || mode == MODE_DP_BPSK) begin
            cplx_t point;
            int sign;
            int value_re;
            int value_im;
            point = (stream == 0) ? seen_beat[beat].x[lane] : seen_beat[beat].y[lane];
            sign = (data_re[stream][symbol] > 0.0) ? 1 : -1;
            if (use_qpsk) begin
              value_re = sign * (int'(point.re) + int'(point.im));
              value_im = sign * (int'(point.im) - int'(point.re));
            end else begin
              value_re = sign * int'(point.re);
              value_im = sign * int'(point.im);
            end
            // a wrong pilot, turned by noisy_turn quarter turns
            for (int index = 0; index < 2; index++) begin
              if (beat == noisy_beat[index]) begin
                for (int turn = 0; turn < noisy_turn[index]; turn++) begin
                  int keep;
                  keep = value_re;
                  value_re = -value_im;
                  value_im = keep;
                end
              end
            end
            report.prod[stream].present = 1'b1;
            report.prod[stream].re = saturate_pilot(value_re);
            report.prod[stream].im = saturate_pilot(value_im);
          end
        end
      end
    end
    return report;
  endfunction

  // nsy_fsy side: after accepting beat j it shows the report of beat j - 8
  always @(negedge clk) begin
    if (rst_n && !ctl.flush) begin
      if (ref_update_pending) begin
        ref_in = make_report(ref_seen - 1 - 8);
        ref_in.map = (map_beat >= 0) && (ref_seen - 1 - 7 == map_beat);
        ref_update_pending = 1'b0;
      end
      if (out_valid) begin
        ref_seen++;
        ref_update_pending = 1'b1;
      end
    end
  end

  // beats of the pilots at or after a symbol
  function automatic int pilot_beat_after(input int symbol, input int index);
    int first;
    first = (symbol <= pilot_first) ? pilot_first :
        pilot_first + ((symbol - pilot_first + pilot_spacing_tb - 1) / pilot_spacing_tb) * pilot_spacing_tb;
    return (first + index * pilot_spacing_tb) / SYM_PER_BEAT;
  endfunction

  function automatic int first_slip_from(input int beat);
    for (int index = beat; index < out_count; index++) if (seen_slip[index]) return index;
    return -1;
  endfunction

  function automatic int slips_from(input int beat);
    int count;
    count = 0;
    for (int index = beat; index < out_count; index++) if (seen_slip[index]) count++;
    return count;
  endfunction

  // residual rotation of an output symbol against the sent data, in radians
  function automatic real residual(input int stream, input int symbol);
    cplx_t point;
    real   out_re;
    real   out_im;
    real   prod_re;
    real   prod_im;
    point = (stream == 0) ? seen_beat[symbol/SYM_PER_BEAT].x[symbol%SYM_PER_BEAT]
                          : seen_beat[symbol/SYM_PER_BEAT].y[symbol%SYM_PER_BEAT];
    out_re = real'(point.re);
    out_im = real'(point.im);
    prod_re = out_re * data_re[stream][symbol] + out_im * data_im[stream][symbol];
    prod_im = out_im * data_re[stream][symbol] - out_re * data_im[stream][symbol];
    return $atan2(prod_im, prod_re);
  endfunction

  // mean residual over a block of 64 symbols, worst block in a range of beats
  function automatic real worst_block(input int stream, input int from_beat, input int to_beat,
                                      input real offset);
    real worst;
    worst = 0.0;
    for (
        int block = from_beat * SYM_PER_BEAT; block + 64 <= to_beat * SYM_PER_BEAT; block += 64
    ) begin
      real sum_re;
      real sum_im;
      real angle;
      sum_re = 0.0;
      sum_im = 0.0;
      for (int symbol = block; symbol < block + 64; symbol++) begin
        real value;
        value = residual(stream, symbol) - offset;
        sum_re += $cos(value);
        sum_im += $sin(value);
      end
      angle = $atan2(sum_im, sum_re);
      if (angle < 0.0) angle = -angle;
      if (angle > worst) worst = angle;
    end
    return worst;
  endfunction

  function automatic int symbol_errors(input int stream, input int from_beat, input int to_beat,
                                       input real offset);
    int errors;
    errors = 0;
    for (int symbol = from_beat * SYM_PER_BEAT; symbol < to_beat * SYM_PER_BEAT; symbol++) begin
      real value;
      value = wrap_angle(residual(stream, symbol) - offset, TWO_PI);
      if (use_qpsk ? (value > TWO_PI / 8.0 || value < -TWO_PI / 8.0)
                   : (value > TWO_PI / 4.0 || value < -TWO_PI / 4.0)) begin
        errors++;
      end
    end
    return errors;
  endfunction

  // second beat emitted in or after the pulse cycle
  function automatic int first_rotated();
    int count;
    count = 0;
    for (int beat = 0; beat < out_count; beat++) begin
      if (seen_cycle[beat] >= pulse_cycle) begin
        count++;
        if (count == 2) return beat;
      end
    end
    return -1;
  endfunction

  // quadrant nsy_fsy would report, from the true phase and the principal estimate
  function automatic logic [1:0] expected_quadrant(input real phase);
    real step;
    step = use_qpsk ? TWO_PI / 4.0 : TWO_PI / 2.0;
    return 2'($rtoi($floor(phase / step + 0.5)) * (use_qpsk ? 1 : 2));
  endfunction

  initial begin
    mode = MODE_SP_QPSK;
    cfg = '0;
    cfg.win_len = 8'd64;
    ctl = '0;
    fade = '0;
    amb = '0;
    timing = '0;
    in_valid = 1'b0;
    in_beat = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // fixed_phase: SP-QPSK at 1.2 rad, hand-over of quadrant 1 on beat 600
    begin
      int early_wrong;
      int late_wrong;
      start_case(MODE_SP_QPSK, 40.0, 1.2);
      phase_start[1] = 0.0;
      pulse_beat = 600;
      pulse_quadrant = '0;
      pulse_quadrant[0] = expected_quadrant(1.2);
      run_stream(2000);
      check(first_out_after == LATENCY + 1, "fixed_phase first output after 35 beats");
      check(out_count == 2000 - LATENCY, "fixed_phase output count");
      early_wrong = 0;
      late_wrong  = 0;
      for (int beat = 0; beat < out_count; beat++) begin
        if (beat < first_rotated()) begin
          if (seen_resolved[beat] || seen_beat[beat].side.erase != '1) early_wrong++;
        end else begin
          if (!seen_resolved[beat] || seen_beat[beat].side.erase != '0) late_wrong++;
        end
      end
      check(early_wrong == 0, "fixed_phase erased up to the hand-over");
      check(late_wrong == 0, "fixed_phase resolved after the hand-over");
      $display("fixed_phase: first rotated beat %0d, pulse with input beat %0d", first_rotated(),
               pulse_beat);
      check(seen_resolved[first_rotated()] && !seen_resolved[first_rotated()-1],
            "fixed_phase resolved from the second beat emitted after the pulse");
      check(worst_block(0, first_rotated(), first_rotated() + 8, 0.0) < 0.1,
            "fixed_phase first rotated beat carries the quadrant");
      check(worst_block(0, first_rotated() - 8, first_rotated(), TWO_PI / 4.0) < 0.1,
            "fixed_phase beats before it do not");
      $display("fixed_phase: worst block %f rad, symbol errors %0d", worst_block(
               0, pulse_beat, out_count, 0.0), symbol_errors(0, pulse_beat, out_count, 0.0));
      check(worst_block(0, pulse_beat, out_count, 0.0) < 0.05,
            "fixed_phase block phase within 0.05");
      check(symbol_errors(0, pulse_beat, out_count, 0.0) < 10, "fixed_phase symbol errors");
      check(worst_block(0, 20, pulse_beat - LATENCY - 1, TWO_PI / 4.0) < 0.05,
            "fixed_phase unrotated by the quadrant before the hand-over");
      check(sts.slip_count == 0, "fixed_phase no slip");
    end

    // phase_ramp: DP-QPSK, 2e-4 cycles per symbol over 40,000 symbols per stream
    begin
      start_case(MODE_DP_QPSK, 30.0, 0.1);
      phase_start[1] = -0.5;
      phase_freq = 2.0e-4;
      pulse_beat = 100;
      pulse_quadrant[0] = expected_quadrant(0.1);
      pulse_quadrant[1] = expected_quadrant(-0.5);
      run_stream(5000);
      $display("phase_ramp: worst block %f %f rad, errors %0d %0d, slips %0d", worst_block(
               0, 200, out_count, 0.0), worst_block(1, 200, out_count, 0.0), symbol_errors(
               0, 200, out_count, 0.0), symbol_errors(1, 200, out_count, 0.0), sts.slip_count);
      check(worst_block(0, 200, out_count, 0.0) < 0.05, "phase_ramp stream X within 0.05 rad");
      check(worst_block(1, 200, out_count, 0.0) < 0.05, "phase_ramp stream Y within 0.05 rad");
      check(symbol_errors(0, 200, out_count, 0.0) < 10, "phase_ramp stream X symbol errors");
      check(symbol_errors(1, 200, out_count, 0.0) < 10, "phase_ramp stream Y symbol errors");
      check(sts.slip_count == 0, "phase_ramp no slip");
    end

    // bpsk_phase: SP-BPSK at 2.0 rad, sign hand-over
    begin
      start_case(MODE_SP_BPSK, 40.0, 2.0);
      pulse_beat = 300;
      pulse_quadrant = '0;
      pulse_quadrant[0] = expected_quadrant(2.0);
      run_stream(1500);
      $display("bpsk_phase: quadrant %0d, worst block %f rad, errors %0d", pulse_quadrant[0],
               worst_block(0, pulse_beat, out_count, 0.0), symbol_errors(0, pulse_beat, out_count,
                                                                         0.0));
      check(pulse_quadrant[0] == 2'd2, "bpsk_phase reported sign");
      check(worst_block(0, pulse_beat, out_count, 0.0) < 0.05, "bpsk_phase within 0.05 rad");
      check(symbol_errors(0, pulse_beat, out_count, 0.0) < 10, "bpsk_phase symbol errors");
    end

    // quadrant: every rotation, hand-over in a gap, accumulation
    for (int quadrant = 0; quadrant < 4; quadrant++) begin
      start_case(MODE_SP_QPSK, 20.0, 0.2);
      pulse_beat = 200;
      pulse_in_gap = (quadrant % 2 == 1);
      pulse_quadrant = '0;
      pulse_quadrant[0] = 2'(quadrant);
      run_stream(600);
      check(worst_block(0, pulse_beat, out_count, -TWO_PI / 4.0 * real'(quadrant)) < 0.05,
            $sformatf("quadrant %0d rotation applied", quadrant));
      check(first_rotated() == pulse_beat - LATENCY || first_rotated() == pulse_beat - LATENCY + 1,
            $sformatf("quadrant %0d first rotated beat near the pulse", quadrant));
      check(seen_resolved[first_rotated()] && !seen_resolved[first_rotated()-1], $sformatf(
            "quadrant %0d resolved from the first rotated beat", quadrant));
    end

    // fade: a faded beat clears resolved until the next hand-over
    begin
      int erased_wrong;
      start_case(MODE_SP_QPSK, 20.0, 0.2);
      pulse_beat = 100;
      pulse_quadrant = '0;
      fade_beat = 400;
      run_stream(800);
      erased_wrong = 0;
      for (int beat = 100; beat < out_count; beat++) begin
        if (beat < fade_beat && seen_beat[beat].side.erase != '0) erased_wrong++;
        if (beat >= fade_beat && (seen_beat[beat].side.erase != '1 || seen_resolved[beat])) begin
          erased_wrong++;
        end
      end
      check(erased_wrong == 0, "fade erases from the faded beat on");
      check(seen_beat[fade_beat].side.fade == 1'b1, "fade flag on the faded beat");
      check(seen_beat[fade_beat+1].side.fade == 1'b0, "fade flag only on the faded beat");
    end

    // window: centring against a phase step without noise, three window lengths
    for (int length_index = 0; length_index < 3; length_index++) begin
      int  length;
      real worst;
      length = (length_index == 0) ? 8 : (length_index == 1) ? 37 : 128;
      start_case(MODE_SP_QPSK, 0.0, 0.2);
      cfg.win_len = 8'(length);
      phase_step = 0.4;
      step_symbol = 4003;
      run_stream(1000);
      worst = 0.0;
      for (int symbol = 3800; symbol < 4200; symbol++) begin
        int  half;
        real sum_re;
        real sum_im;
        real estimate;
        real error;
        half   = length / 2;
        sum_re = 0.0;
        sum_im = 0.0;
        for (int index = symbol - half; index <= symbol + length - 1 - half; index++) begin
          sum_re += $cos(4.0 * phase_of(0, index));
          sum_im += $sin(4.0 * phase_of(0, index));
        end
        estimate = $atan2(sum_im, sum_re) / 4.0;
        error = wrap_angle(residual(0, symbol) - (true_phase[0][symbol] - estimate), TWO_PI);
        if (error < 0.0) error = -error;
        if (error > worst) worst = error;
      end
      $display("window %0d: worst error against the centred estimate %f rad", length, worst);
      check(worst < 0.02, $sformatf("window %0d centred on the symbol", length));
    end
    cfg.win_len = 8'd64;

    // fast_phase: phase moving more than pi/4 per beat is flagged as a slip
    begin
      int flagged;
      start_case(MODE_SP_QPSK, 0.0, 0.1);
      // odd length, so the window is centred exactly on the symbol
      cfg.win_len = 8'd9;
      phase_freq = 0.02;
      pulse_beat = 100;
      pulse_quadrant = '0;
      run_stream(600);
      flagged = 0;
      for (int beat = 20; beat < out_count; beat++) if (seen_slip[beat]) flagged++;
      $display("fast_phase: %0d of %0d beats flagged, slip_count %0d, worst block %f rad", flagged,
               out_count - 20, sts.slip_count, worst_block(0, 200, out_count, 0.0));
      check(flagged == out_count - 20, "fast_phase every beat flagged");
      check(worst_block(0, 200, out_count, 0.0) < 0.05, "fast_phase unwrap keeps tracking");
      cfg.win_len = 8'd64;
    end

    // causal: trailing estimate timing and value
    begin
      real worst;
      start_case(MODE_DP_QPSK, 20.0, 0.3);
      phase_start[1] = -0.6;
      run_stream(400);
      $display("causal: first estimate after %0d beats, %0d estimates", first_causal_after,
               causal_count);
      check(first_causal_after == 19, "causal first estimate after 19 beats");
      check(causal_count == 400 - 18, "causal estimate count");
      worst = 0.0;
      for (int beat = 8; beat < causal_count; beat++) begin
        for (int stream = 0; stream < STREAMS; stream++) begin
          real error;
          error = wrap_angle(
              TWO_PI * real'($signed(
                  causal_phase[stream][beat]
              )) / 65536.0 - phase_start[stream],
              TWO_PI / 4.0
          );
          if (error < 0.0) error = -error;
          if (error > worst) worst = error;
        end
      end
      $display("causal: worst error %f rad", worst);
      check(worst < 0.05, "causal estimate within 0.05 rad");
    end

    // pilot_jump: a jump by a multiple of 2pi/M while tracking, corrected from four pilots
    for (int jump_case = 0; jump_case < 4; jump_case++) begin
      int  step_beat;
      int  hit;
      real jump;
      int  third;
      int  fourth;
      int  corrected;
      // SP-BPSK by pi, SP-QPSK by pi/2 and by pi, DP-QPSK by pi/2 on stream Y only
      start_case(jump_case == 0 ? MODE_SP_BPSK : jump_case == 3 ? MODE_DP_QPSK : MODE_SP_QPSK, 20.0, 0.9);
      cfg.pilots_on = 1'b1;
      pilots_tb = 1'b1;
      pilot_spacing_tb = 16;
      phase_start[1] = -2.2;
      jump = (jump_case % 2 == 1) ? TWO_PI / 4.0 : TWO_PI / 2.0;
      hit = (jump_case == 3);
      if (hit == 1) step_gain[0] = 0.0;
      step_beat = 400;
      step_symbol = step_beat * SYM_PER_BEAT + 3;
      phase_step = jump;
      run_stream(700);
      third = pilot_beat_after(step_symbol, 2);
      fourth = pilot_beat_after(step_symbol, 3);
      corrected = first_slip_from(0);
      $display("pilot_jump %0d: corrected on beat %0d, third pilot in beat %0d, fourth in %0d",
               jump_case, corrected, third, fourth);
      check(seen_resolved[12] && !seen_resolved[11],
            $sformatf("pilot_jump %0d first report resolves beat 12", jump_case));
      check(corrected == third + 12 || corrected == fourth + 12,
            $sformatf("pilot_jump %0d corrected with the third or fourth pilot", jump_case));
      check(sts.slip_count == 1, $sformatf("pilot_jump %0d one slip counted", jump_case));
      check(worst_block(hit, 16, step_beat, 0.0) < 0.05,
            $sformatf("pilot_jump %0d right before the jump", jump_case));
      check(worst_block(hit, step_beat + 1, corrected, jump) < 0.1,
            $sformatf("pilot_jump %0d turned by the jump until the correction", jump_case));
      check(worst_block(hit, corrected, out_count, 0.0) < 0.05,
            $sformatf("pilot_jump %0d right after the correction", jump_case));
      if (hit == 1) begin
        check(worst_block(0, 16, out_count, 0.0) < 0.05, "pilot_jump stream X untouched");
      end
    end

    // pilot_noisy: single wrong pilots never turn a resolved interval
    for (int noisy_case = 0; noisy_case < 2; noisy_case++) begin
      start_case((noisy_case == 0) ? MODE_SP_QPSK : MODE_SP_BPSK, 20.0, 0.7);
      cfg.pilots_on = 1'b1;
      pilots_tb = 1'b1;
      pilot_spacing_tb = 16;
      noisy_beat[0] = pilot_beat_after(200 * SYM_PER_BEAT, 0);
      noisy_turn[0] = (noisy_case == 0) ? 1 : 2;
      noisy_beat[1] = pilot_beat_after(200 * SYM_PER_BEAT, 5);
      noisy_turn[1] = 2;
      run_stream(500);
      check(sts.slip_count == 0, $sformatf("pilot_noisy %0d no slip", noisy_case));
      check(worst_block(0, 16, out_count, 0.0) < 0.05,
            $sformatf("pilot_noisy %0d interval not turned", noisy_case));
    end

    // pilot_resolve: a quarter turn inside a fade, the first pilot after it resolves
    begin
      int first_pilot;
      int resolve;
      int wrong;
      start_case(MODE_SP_QPSK, 20.0, 0.4);
      cfg.pilots_on = 1'b1;
      pilots_tb = 1'b1;
      pilot_spacing_tb = 64;
      fade_beat = 300;
      fade_last = 302;
      step_symbol = 301 * SYM_PER_BEAT;
      phase_step = TWO_PI / 4.0;
      run_stream(600);
      first_pilot = pilot_beat_after((fade_last + 1) * SYM_PER_BEAT, 0);
      resolve = first_pilot + 12;
      wrong = 0;
      for (int beat = fade_beat; beat < resolve; beat++) begin
        if (seen_resolved[beat] || seen_beat[beat].side.erase != '1) wrong++;
      end
      $display("pilot_resolve: pilot in beat %0d, resolved from beat %0d", first_pilot, resolve);
      check(wrong == 0, "pilot_resolve erased from the fade to the resolution");
      check(seen_resolved[resolve] && seen_beat[resolve].side.erase == '0,
            "pilot_resolve resolved 12 beats after the pilot");
      check(seen_slip[resolve] && sts.slip_count == 1, "pilot_resolve slip flagged and counted");
      check(worst_block(0, resolve, out_count, 0.0) < 0.05, "pilot_resolve right after");
    end

    // fade_walk: noise only in the fade and a phase step of 1 rad inside it, the unwrap
    // bridges the fade and the first pilot after it resolves the quarter turn left over
    begin
      int first_pilot;
      int resolve;
      start_case(MODE_SP_QPSK, 20.0, 0.4);
      cfg.pilots_on = 1'b1;
      pilots_tb = 1'b1;
      pilot_spacing_tb = 64;
      fade_beat = 300;
      fade_last = 305;
      fade_silent = 1'b1;
      step_symbol = 302 * SYM_PER_BEAT;
      phase_step = 1.0;
      run_stream(600);
      first_pilot = pilot_beat_after((fade_last + 1) * SYM_PER_BEAT, 0);
      resolve = first_pilot + 12;
      $display("fade_walk: pilot in beat %0d, resolved from beat %0d, worst block %f", first_pilot,
               resolve, worst_block(0, resolve, out_count, 0.0));
      check(worst_block(0, 16, fade_beat - 8, 0.0) < 0.05, "fade_walk before the fade");
      check(seen_resolved[resolve] && seen_beat[resolve].side.erase == '0,
            "fade_walk resolved 12 beats after the pilot");
      check(worst_block(0, resolve, out_count, 0.0) < 0.05, "fade_walk phase after the fade");
      check(symbol_errors(0, resolve, out_count, 0.0) < 10, "fade_walk symbol errors after the fade");
    end

    // laser_noise: SP-QPSK at Es/N0 12 dB with the Wiener phase noise of two 300 kHz lasers
    // at 2.5 GBaud, N = 32 and pilots at 64
    begin
      int errors;
      start_case(MODE_SP_QPSK, 45.5, 0.3);
      cfg.win_len = 8'd32;
      cfg.pilots_on = 1'b1;
      pilots_tb = 1'b1;
      pilot_spacing_tb = 64;
      walk_sigma = 0.0388;
      pulse_beat = 100;
      pulse_quadrant = '0;
      run_stream(5000);
      errors = symbol_errors(0, 300, out_count, 0.0);
      $display("laser_noise: %0d symbol errors in %0d, slip count %0d, worst block %f", errors,
               (out_count - 300) * SYM_PER_BEAT, sts.slip_count, worst_block(0, 300, out_count, 0.0));
      check(errors < 40, "laser_noise fewer than 40 symbol errors");
      check(sts.slip_count == 0, "laser_noise no slip");
      check(worst_block(0, 300, out_count, 0.0) < 0.15, "laser_noise blocks within 0.15 rad");
      cfg.win_len = 8'd64;
    end

    // pilot_spacing: pilots off with hand-overs only
    begin
      int corrected;
      start_case(MODE_SP_BPSK, 20.0, 2.0);
      cfg.pilots_on = 1'b1;
      pulse_beat = 100;
      pulse_quadrant = '0;
      pulse_quadrant[0] = expected_quadrant(2.0);
      step_symbol = 300 * SYM_PER_BEAT + 1;
      phase_step = TWO_PI / 2.0;
      pulse_beat2 = 500;
      pulse_quadrant2 = '0;
      pulse_quadrant2[0] = 2'd2;
      run_stream(800);
      corrected = first_slip_from(0);
      $display("pilot_spacing off: corrected on beat %0d", corrected);
      check(sts.slip_count == 1, "pilot_spacing off one slip counted");
      check(corrected == pulse_beat2 - LATENCY || corrected == pulse_beat2 - LATENCY + 1,
            "pilot_spacing off corrected by the hand-over");
      check(worst_block(0, 301, corrected, TWO_PI / 2.0) < 0.1,
            "pilot_spacing off turned until the hand-over");
      check(worst_block(0, corrected, out_count, 0.0) < 0.05, "pilot_spacing off right after");
    end

    // pilot_spacing: 4,096
    begin
      int third;
      int fourth;
      int corrected;
      start_case(MODE_SP_BPSK, 20.0, 1.0);
      cfg.pilots_on = 1'b1;
      pilots_tb = 1'b1;
      pilot_spacing_tb = 4096;
      step_symbol = 700 * SYM_PER_BEAT + 5;
      phase_step = TWO_PI / 2.0;
      run_stream(2700);
      third = pilot_beat_after(step_symbol, 2);
      fourth = pilot_beat_after(step_symbol, 3);
      corrected = first_slip_from(0);
      $display("pilot_spacing 4096: corrected on beat %0d, third pilot %0d, fourth %0d", corrected,
               third, fourth);
      check(seen_resolved[12] && !seen_resolved[11], "pilot_spacing 4096 first report resolves");
      check(corrected == third + 12 || corrected == fourth + 12,
            "pilot_spacing 4096 corrected with the third or fourth pilot");
      check(sts.slip_count == 1, "pilot_spacing 4096 one slip counted");
      check(worst_block(0, corrected, out_count, 0.0) < 0.05, "pilot_spacing 4096 right after");
    end

    // pilot_spacing: 16 with pilots_on clear in the unit
    begin
      int resolved_beats;
      start_case(MODE_SP_QPSK, 20.0, 0.4);
      cfg.pilots_on = 1'b0;
      pilots_tb = 1'b1;
      pilot_spacing_tb = 16;
      run_stream(300);
      resolved_beats = 0;
      for (int beat = 0; beat < out_count; beat++) if (seen_resolved[beat]) resolved_beats++;
      check(resolved_beats == 0 && sts.slip_count == 0, "pilot_spacing reports ignored");
    end

    // exchange: the lanes keep their state, the output follows the mark
    begin
      int resolve;
      int unresolved;
      int corrected;
      real causal_worst;
      start_case(MODE_DP_QPSK, 30.0, 0.3);
      cfg.pilots_on = 1'b1;
      cfg.win_len = 8'd128;
      pilots_tb = 1'b1;
      pilot_spacing_tb = 64;
      phase_start[1] = -0.7;
      phase_freq = 5.0e-5;
      swap_beat = 300;
      map_beat = 300;
      swap_beat2 = 700;
      swap_delay = 1'b1;
      // a quarter turn on the stream carried by lane 1, while it is on output X
      step_symbol = 450 * SYM_PER_BEAT;
      phase_step = TWO_PI / 4.0;
      step_gain[0] = 0.0;
      step_gain[1] = 1.0;
      run_stream(1000);
      resolve = 0;
      while (resolve < out_count && !seen_resolved[resolve]) resolve++;
      unresolved = 0;
      for (int beat = resolve; beat < out_count; beat++) begin
        if (!seen_resolved[beat] || seen_beat[beat].side.erase != '0) unresolved++;
      end
      corrected = first_slip_from(resolve);
      causal_worst = 0.0;
      for (int beat = 40; beat < causal_count; beat++) begin
        for (int stream = 0; stream < STREAMS; stream++) begin
          real error;
          if (beat >= 440 && beat < 500) continue;
          error = wrap_angle(real'($signed(causal_phase[stream][beat])) * TWO_PI / 65536.0 -
                             true_phase[stream][beat*SYM_PER_BEAT+7], TWO_PI / 4.0);
          if (error < 0.0) error = -error;
          if (error > causal_worst) causal_worst = error;
        end
      end
      $display("exchange: resolved from beat %0d, slip corrected on beat %0d, causal within %0.3f rad",
               resolve, corrected, causal_worst);
      check(resolve <= 20, "exchange resolved by the first report");
      check(unresolved == 0, "exchange resolved without erasure across both exchanges");
      check(sts.slip_count == 1 && corrected > 450 && corrected < 520,
            "exchange one slip, corrected from the reports of the stream that turned");
      check(worst_block(0, resolve, 448, 0.0) < 0.05, "exchange stream X up to the turn");
      check(worst_block(1, resolve, 448, 0.0) < 0.05, "exchange stream Y up to the turn");
      check(worst_block(0, corrected, out_count, 0.0) < 0.05, "exchange stream X after the correction");
      check(worst_block(1, corrected, out_count, 0.0) < 0.05, "exchange stream Y after the correction");
      check(causal_worst < 0.1, "exchange causal estimates in the stream order of the beat");
    end

    // exchange_handover: the preamble beat of the hand-over lies before the exchange and
    // the beat it applies to after it, with a different quadrant on each stream
    begin
      int rotated;
      int unresolved;
      start_case(MODE_DP_QPSK, 30.0, 0.3 + TWO_PI / 4.0);
      cfg.win_len = 8'd64;
      phase_start[1] = -0.2 + TWO_PI / 2.0;
      swap_beat = 200;
      pulse_beat = 240;
      pulse_quadrant[0] = 2'd1;
      pulse_quadrant[1] = 2'd2;
      run_stream(500);
      rotated = first_rotated();
      unresolved = 0;
      for (int beat = rotated; beat < out_count; beat++) if (!seen_resolved[beat]) unresolved++;
      $display("exchange_handover: first rotated beat %0d", rotated);
      check(rotated > 200 && rotated - 16 < 200, "exchange_handover pulse between the beats");
      check(unresolved == 0 && sts.slip_count == 0, "exchange_handover resolved, no slip");
      check(worst_block(0, rotated, out_count, 0.0) < 0.05, "exchange_handover stream X");
      check(worst_block(1, rotated, out_count, 0.0) < 0.05, "exchange_handover stream Y");
    end

    // exchange_flush: a mark still in the pipeline is dropped by a flush
    begin
      int rotated;
      start_case(MODE_DP_QPSK, 30.0, 0.4);
      phase_start[1] = -0.6;
      swap_beat = 20;
      run_stream(40);
      start_case(MODE_DP_QPSK, 30.0, 0.4);
      phase_start[1] = -0.6;
      pulse_beat = 100;
      pulse_quadrant = '0;
      run_stream(300);
      rotated = first_rotated();
      check(worst_block(0, rotated, out_count, 0.0) < 0.05 &&
            worst_block(1, rotated, out_count, 0.0) < 0.05, "exchange_flush streams in place");
    end

    // exchange_close: a marked faded beat and a second mark five beats later, inside one window
    begin
      int resolve;
      int unresolved;
      start_case(MODE_DP_QPSK, 30.0, 0.3);
      cfg.pilots_on = 1'b1;
      cfg.win_len = 8'd128;
      pilots_tb = 1'b1;
      pilot_spacing_tb = 64;
      phase_start[1] = -0.7;
      swap_beat = 300;
      swap_beat2 = 305;
      fade_beat = 300;
      fade_last = 300;
      run_stream(700);
      resolve = 301;
      while (resolve < out_count && !seen_resolved[resolve]) resolve++;
      unresolved = 0;
      for (int beat = resolve; beat < out_count; beat++) begin
        if (!seen_resolved[beat] || seen_beat[beat].side.erase != '0) unresolved++;
      end
      $display("exchange_close: resolved again from beat %0d", resolve);
      check(resolve < 330 && unresolved == 0, "exchange_close resolved by the first report after the fade");
      check(worst_block(0, resolve, out_count, 0.0) < 0.05, "exchange_close stream X");
      check(worst_block(1, resolve, out_count, 0.0) < 0.05, "exchange_close stream Y");
    end

    // win_change: win_len changed without a flush, 32 to 64 and 64 to 9
    begin
      int rotated;
      cfg.win_len = 8'd32;
      start_case(MODE_DP_QPSK, 30.0, 0.3);
      phase_start[1] = -0.5;
      phase_freq = 5.0e-5;
      pulse_beat = 100;
      pulse_quadrant = '0;
      win_beat[0] = 300;
      win_value[0] = 8'd64;
      win_beat[1] = 600;
      win_value[1] = 8'd9;
      run_stream(900);
      rotated = first_rotated();
      $display("win_change: held beats %p", held_beats);
      // win_len is registered at the unit input, so the beat driven with a new value
      // still samples the old one and the change is taken with the next beat
      check(held_beats.size() == 2 && held_beats[0] == 285 && held_beats[1] == 585,
            "win_change held the beats sampled 16 beats before the change");
      check(sts.slip_count == 0, "win_change no slip");
      check(worst_block(0, rotated, out_count, 0.0) < 0.05, "win_change stream X");
      check(worst_block(1, rotated, out_count, 0.0) < 0.05, "win_change stream Y");
      cfg.win_len = 8'd32;
    end

    // flush: reset state
    begin
      do_flush();
      @(negedge clk);
      check(sts == '0, "flush clears status");
      check(dut.resolved_q == 1'b0, "flush clears resolved");
    end

    $display("%0d passed, %0d failed", passed, failed);
    $finish(0);
  end

endmodule
