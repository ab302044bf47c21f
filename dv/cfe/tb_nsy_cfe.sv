module tb_nsy_cfe;
  import nsy_pkg::*;

  localparam int MAX_BEATS = 24000;
  localparam int OUT_LATENCY = 9;
  localparam int LOOP_LATENCY = 23;

  `include "tb_cfe_dut.svh"

  longint unsigned rng_state = 64'h2545_f491_4f6c_dd1d;

  // stimulus and recorded outputs
  real true_freq[MAX_BEATS];
  real true_phase[MAX_BEATS];
  sym_beat_t sent[MAX_BEATS];
  real seen_freq[MAX_BEATS];
  logic seen_locked[MAX_BEATS];
  logic [15:0] seen_variance[MAX_BEATS];
  sym_beat_t seen_beat[MAX_BEATS];
  logic [PHASE_W-1:0] seen_phase[MAX_BEATS];
  int out_count;
  int first_out_after;
  int accepted;
  int taken;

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

  // beats taken by the unit, counted at the clock edge with the flush the unit registers
  always @(posedge clk) begin
    if (rst_n && in_valid && !dut.flush) taken++;
  end

  // output recorder
  always @(negedge clk) begin
    if (rst_n && out_valid) begin
      if (out_count < MAX_BEATS) begin
        seen_freq[out_count] = real'($signed(sts.freq)) / 4294967296.0;
        seen_locked[out_count] = sts.freq_valid;
        seen_variance[out_count] = sts.variance;
        seen_beat[out_count] = out_beat;
        seen_phase[out_count] = eq_phase.phase;
      end
      if (out_count == 0) first_out_after = taken;
      out_count++;
    end
  end

  // the unit registers the flush, so it lasts a clock after the port
  task automatic do_flush();
    @(negedge clk);
    ctl.flush = 1'b1;
    in_valid  = 1'b0;
    @(negedge clk);
    @(negedge clk);
    ctl.flush = 1'b0;
    @(negedge clk);
    out_count = 0;
    accepted = 0;
    taken = 0;
    first_out_after = -1;
  endtask

  // one case: carrier ramp, noise, optional marker step and holdover window
  task automatic run_stream(input int beats, input bit qpsk, input real freq_start,
                            input real freq_rate, input real sigma, input int marker_beat,
                            input logic [31:0] front_step, input int hold_from, input int hold_to,
                            input int track_from, input int slip_beat = -1, input int win_beat = -1,
                            input logic [3:0] win_after = 4'd5, input int win_beat2 = -1,
                            input logic [3:0] win_after2 = 4'd5, input real odd_tilt = 0.0);
    real phase_x;
    real phase_y;
    real freq;
    real step_cycles;
    phase_x = 0.3;
    phase_y = -1.1;
    freq = freq_start;
    step_cycles = 0.0;
    for (int beat = 0; beat < beats; beat++) begin
      sym_beat_t value;
      value = '0;
      if (beat == marker_beat) begin
        step_cycles = real'($signed(front_step)) * real'(cfg.front_scale) / 2048.0 / 4294967296.0;
        freq = freq - step_cycles;
      end
      // a slip drops the 8 symbols ahead of the flagged beat
      if (beat == slip_beat) begin
        for (int lane = 0; lane < SYM_PER_BEAT; lane++) begin
          phase_x = phase_x + TWO_PI * freq;
          phase_y = phase_y + TWO_PI * freq;
          freq = freq + freq_rate;
        end
      end
      true_freq[beat]  = freq + freq_rate * 3.5;
      true_phase[beat] = phase_x;
      for (int lane = 0; lane < SYM_PER_BEAT; lane++) begin
        real data_re;
        real data_im;
        real rot_re;
        real rot_im;
        real tilt;
        if (qpsk) begin
          data_re = (next_random() & 1) ? AMPLITUDE / $sqrt(2.0) : -AMPLITUDE / $sqrt(2.0);
          data_im = (next_random() & 1) ? AMPLITUDE / $sqrt(2.0) : -AMPLITUDE / $sqrt(2.0);
        end else begin
          data_re = (next_random() & 1) ? AMPLITUDE : -AMPLITUDE;
          data_im = 0.0;
        end
        tilt = (beat % 2 == 1) ? odd_tilt : 0.0;
        rot_re = data_re * $cos(phase_x + tilt) - data_im * $sin(phase_x + tilt);
        rot_im = data_re * $sin(phase_x + tilt) + data_im * $cos(phase_x + tilt);
        value.x[lane].re = quantize(rot_re + sigma * gaussian());
        value.x[lane].im = quantize(rot_im + sigma * gaussian());
        if (mode == MODE_DP_QPSK || mode == MODE_DP_BPSK) begin
          if (qpsk) begin
            data_re = (next_random() & 1) ? AMPLITUDE / $sqrt(2.0) : -AMPLITUDE / $sqrt(2.0);
            data_im = (next_random() & 1) ? AMPLITUDE / $sqrt(2.0) : -AMPLITUDE / $sqrt(2.0);
          end else begin
            data_re = (next_random() & 1) ? AMPLITUDE : -AMPLITUDE;
            data_im = 0.0;
          end
          rot_re = data_re * $cos(phase_y) - data_im * $sin(phase_y);
          rot_im = data_re * $sin(phase_y) + data_im * $cos(phase_y);
          value.y[lane].re = quantize(rot_re + sigma * gaussian());
          value.y[lane].im = quantize(rot_im + sigma * gaussian());
        end
        phase_x = phase_x + TWO_PI * freq;
        phase_y = phase_y + TWO_PI * freq;
        freq = freq + freq_rate;
      end
      value.side.tag = 16'(beat);
      value.side.marker = (beat == marker_beat);
      value.side.slip = (beat == slip_beat);
      sent[beat] = value;

      // random gaps
      while ((next_random() & 3) == 0) begin
        @(negedge clk);
        in_valid = 1'b0;
      end
      @(negedge clk);
      in_valid = 1'b1;
      in_beat = value;
      ctl.front_step = (beat == marker_beat) ? front_step : 32'd0;
      ctl.holdover = (beat >= hold_from) && (beat < hold_to);
      ctl.track = (beat >= track_from);
      if (beat == win_beat) cfg.win_log2 = win_after;
      if (beat == win_beat2) cfg.win_log2 = win_after2;
      accepted++;
    end
    @(negedge clk);
    in_valid = 1'b0;
    repeat (4) @(negedge clk);
  endtask

  function automatic real rms_error(input int from, input int to);
    real total;
    total = 0.0;
    for (int beat = from; beat < to; beat++) begin
      total += (seen_freq[beat] - true_freq[beat]) ** 2;
    end
    return $sqrt(total / real'(to - from));
  endfunction

  function automatic real mean_error(input int from, input int to);
    real total;
    total = 0.0;
    for (int beat = from; beat < to; beat++) total += seen_freq[beat] - true_freq[beat];
    return total / real'(to - from);
  endfunction

  function automatic real max_error(input int from, input int to);
    real worst;
    worst = 0.0;
    for (int beat = from; beat < to; beat++) begin
      real error;
      error = seen_freq[beat] - true_freq[beat];
      if (error < 0.0) error = -error;
      if (error > worst) worst = error;
    end
    return worst;
  endfunction

  initial begin
    mode = MODE_SP_QPSK;
    cfg = '0;
    cfg.win_log2 = 4'd5;
    cfg.lpf_shift = 4'd1;
    cfg.kf_acq = 5'd2;
    cfg.kr_acq = 5'd6;
    cfg.kf_trk = 5'd4;
    cfg.kr_trk = 5'd9;
    cfg.front_scale = 20'd4096;
    ctl = '0;
    ctl.loop_en = 1'b1;
    fade = '0;
    in_valid = 1'b0;
    in_beat = '0;
    out_count = 0;
    accepted = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // zero_offset: no offset and no noise, output follows input
    begin
      int  worst;
      real rotation_worst;
      do_flush();
      run_stream(2000, 1'b1, 0.0, 0.0, 0.0, -1, 0, -1, -1, 0);
      check(out_count == 2000 - OUT_LATENCY, "zero_offset output count");
      check(first_out_after == OUT_LATENCY + 1, "zero_offset first output after ten beats");
      worst = 0;
      for (int beat = 0; beat < 64; beat++) begin
        for (int lane = 0; lane < SYM_PER_BEAT; lane++) begin
          int dev;
          dev = int'(seen_beat[beat].x[lane].re) - int'(sent[beat].x[lane].re);
          if (dev < 0) dev = -dev;
          if (dev > worst) worst = dev;
          dev = int'(seen_beat[beat].x[lane].im) - int'(sent[beat].x[lane].im);
          if (dev < 0) dev = -dev;
          if (dev > worst) worst = dev;
        end
        check(seen_phase[beat] == '0, "zero_offset eq phase zero before the first update");
      end
      check(worst <= 1, "zero_offset symbols within 1 LSB before the first update");
      rotation_worst = 0.0;
      for (int beat = 0; beat < out_count; beat++) begin
        real angle_in;
        real angle_out;
        real reported;
        real dev;
        angle_in = $atan2(real'(sent[beat].x[0].im), real'(sent[beat].x[0].re));
        angle_out = $atan2(real'(seen_beat[beat].x[0].im), real'(seen_beat[beat].x[0].re));
        reported = TWO_PI * real'($signed(seen_phase[beat])) / 65536.0;
        dev = angle_in - angle_out - reported;
        while (dev > TWO_PI / 2.0) dev -= TWO_PI;
        while (dev < -TWO_PI / 2.0) dev += TWO_PI;
        if (dev < 0.0) dev = -dev;
        if (dev > rotation_worst) rotation_worst = dev;
      end
      $display("zero_offset: worst symbol error %0d, worst rotation against eq phase %f rad",
               worst, rotation_worst);
      check(rotation_worst < 0.02, "zero_offset rotation matches cfe_eq_phase within 0.02 rad");
      check(max_error(0, out_count) < 1.0e-5, "zero_offset frequency within 1e-5");
    end

    // offset_qpsk: +Rs/16, half the QPSK range
    begin
      real rms;
      real mean;
      do_flush();
      mode = MODE_SP_QPSK;
      run_stream(9000, 1'b1, 1.0 / 16.0, 0.0, 40.0, -1, 0, -1, -1, 3000);
      rms  = rms_error(6000, out_count);
      mean = mean_error(6000, out_count);
      $display("offset_qpsk: rms %e mean %e max %e cycles per symbol", rms, mean, max_error(
               6000, out_count));
      check(rms < 6.0e-4, "offset_qpsk rms frequency error below 6e-4");
      check(mean < 2.0e-4 && mean > -2.0e-4, "offset_qpsk mean frequency error below 2e-4");
      check(seen_locked[out_count-1] == 1'b1, "offset_qpsk freq_valid");
      // first window closes with beat 31 and updates beat 54, where |e| / 2^14 saturates dev
      check(seen_variance[31+LOOP_LATENCY-1] == 16'd0 && seen_variance[31+LOOP_LATENCY] == 16'd4096,
            "offset_qpsk variance after the first update");
      check(!seen_locked[31+LOOP_LATENCY-1] && seen_locked[31+LOOP_LATENCY],
            "offset_qpsk freq_valid from the first update");
    end

    // qpsk_12db: acquisition gains throughout at Es/N0 12 dB
    // The loop model gives 1.8e-4 rms for the combined estimate and 1.2e-3 for the
    // symbol differential alone, so the bound separates the two.
    begin
      real rms;
      do_flush();
      mode = MODE_SP_QPSK;
      run_stream(12000, 1'b1, 1.0 / 16.0, 0.0, 45.5, -1, 0, -1, -1, MAX_BEATS);
      rms = rms_error(4000, out_count);
      $display("qpsk_12db: rms %e mean %e max %e cycles per symbol", rms, mean_error(
               4000, out_count), max_error(4000, out_count));
      check(rms < 3.0e-4, "qpsk_12db rms frequency error below 3e-4 with acquisition gains");
    end

    // window_change: W 32 -> 64 -> 16 under the loop, each taken at a window start
    begin
      int window_start;
      int window_log2;
      int due[$];
      int moved;
      int misplaced;
      do_flush();
      mode = MODE_SP_QPSK;
      cfg.win_log2 = 4'd5;
      run_stream(16000, 1'b1, 1.0 / 16.0, 0.0, 40.0, -1, 0, -1, -1, 3000, -1, 6405, 4'd6, 11001,
                 4'd4);
      // the length of a window is sampled with beat s + 12 for its first beat s
      window_start = 0;
      while (window_start < out_count) begin
        window_log2 = (window_start + 12 >= 11001) ? 4 : (window_start + 12 >= 6405) ? 6 : 5;
        due.push_back(window_start + (1 << window_log2) - 1 + LOOP_LATENCY);
        window_start += 1 << window_log2;
      end
      moved = 0;
      misplaced = 0;
      for (int beat = 1; beat < out_count; beat++) begin
        if (seen_freq[beat] != seen_freq[beat-1]) begin
          moved++;
          if (!(beat inside {due})) misplaced++;
        end
      end
      $display(
          "window_change: %0d frequency moves, %0d off the window schedule, rms %e at W = 64, %e at W = 16",
          moved, misplaced, rms_error(8000, 11000), rms_error(13000, out_count));
      check(moved > 400 && misplaced == 0, "window_change updates follow the window lengths");
      check(rms_error(8000, 11000) < 6.0e-4,
            "window_change rms frequency error below 6e-4 at W = 64");
      check(rms_error(13000, out_count) < 6.0e-4,
            "window_change rms frequency error below 6e-4 at W = 16");
      cfg.win_log2 = 4'd5;
    end

    // period_sweep: without noise, offsets midway between the fine periods and near the range edges
    begin
      real offsets[6];
      real worst;
      for (int bpsk = 0; bpsk < 2; bpsk++) begin
        real period;
        period = (bpsk != 0) ? 1.0 / 16.0 : 1.0 / 32.0;
        offsets = '{
            0.5 * period,
            1.5 * period,
            2.5 * period,
            -3.5 * period,
            3.9 * period,
            -3.9 * period
        };
        foreach (offsets[index]) begin
          do_flush();
          mode = (bpsk != 0) ? MODE_SP_BPSK : MODE_SP_QPSK;
          run_stream(6000, bpsk == 0, offsets[index], 0.0, 0.0, -1, 0, -1, -1, MAX_BEATS);
          worst = max_error(4000, out_count);
          $display("period_sweep: %s offset %f, worst error %e cycles per symbol",
                   (bpsk != 0) ? "BPSK" : "QPSK", offsets[index], worst);
          check(
              worst < 1.0e-5, $sformatf(
              "period_sweep %s offset %f within 1e-5", (bpsk != 0) ? "BPSK" : "QPSK", offsets[index]
              ));
        end
      end
    end

    // fine_select: odd beats turned by pi/8 cancel the one-beat sum, so the window must fall
    // back to the coarse angle; turned by pi/16 the fine angle must stay in use. The wrong
    // branch costs up to half a fine period (1/64) in the first run and the coarse noise
    // (about 1.2e-3 rms) in the second, far outside both bounds.
    begin
      real worst;
      real rms;
      do_flush();
      mode = MODE_SP_QPSK;
      run_stream(6000, 1'b1, 1.0 / 128.0, 0.0, 0.0, -1, 0, -1, -1, MAX_BEATS, -1, -1, 4'd5, -1,
                 4'd5, 3.14159265358979 / 8.0);
      worst = max_error(4000, out_count);
      do_flush();
      run_stream(12000, 1'b1, 1.0 / 128.0, 0.0, 45.5, -1, 0, -1, -1, MAX_BEATS, -1, -1, 4'd5, -1,
                 4'd5, 3.14159265358979 / 16.0);
      rms = rms_error(4000, out_count);
      $display("fine_select: worst error %e with pi/8, rms %e with pi/16 at 12 dB", worst, rms);
      check(worst < 1.0e-4, "fine_select falls back to the coarse angle when the fine sum cancels");
      check(rms < 5.0e-4, "fine_select keeps the fine angle at a magnitude ratio near 0.7");
    end

    // offset_bpsk: -Rs/8, half the BPSK range
    begin
      real rms;
      real mean;
      do_flush();
      mode = MODE_SP_BPSK;
      run_stream(9000, 1'b0, -1.0 / 8.0, 0.0, 40.0, -1, 0, -1, -1, 3000);
      rms  = rms_error(6000, out_count);
      mean = mean_error(6000, out_count);
      $display("offset_bpsk: rms %e mean %e max %e cycles per symbol", rms, mean, max_error(
               6000, out_count));
      check(rms < 6.0e-4, "offset_bpsk rms frequency error below 6e-4");
      check(mean < 2.0e-4 && mean > -2.0e-4, "offset_bpsk mean frequency error below 2e-4");
    end

    // doppler_ramp: -0.02 to +0.02 cycles per symbol through zero, DP-QPSK
    begin
      real rms;
      real rate;
      int  zero_beat;
      do_flush();
      mode = MODE_DP_QPSK;
      rate = 0.04 / (20000.0 * 8.0);
      run_stream(20000, 1'b1, -0.02, rate, 40.0, -1, 0, -1, -1, 3000);
      rms = rms_error(4000, out_count);
      $display("doppler_ramp: rms %e mean %e max %e cycles per symbol", rms, mean_error(
               4000, out_count), max_error(4000, out_count));
      check(rms < 6.0e-4, "doppler_ramp rms tracking error below 6e-4");
      check(mean_error(4000, out_count) < 2.0e-4 && mean_error(4000, out_count) > -2.0e-4,
            "doppler_ramp mean tracking error below 2e-4");
      check(max_error(4000, out_count) < 3.0e-3, "doppler_ramp no excursion above 3e-3");
      zero_beat = -1;
      for (int beat = 1; beat < out_count; beat++) begin
        if (true_freq[beat-1] < 0.0 && true_freq[beat] >= 0.0) zero_beat = beat;
      end
      check(rms_error(zero_beat - 500, zero_beat + 500) < 6.0e-4,
            "doppler_ramp tracks through zero");
    end

    // ramp_zero: largest Doppler rate through zero, SP-BPSK
    begin
      real rate;
      int  zero_beat;
      int  wrong_sign;
      do_flush();
      mode = MODE_SP_BPSK;
      rate = 2.5e-7;
      run_stream(10000, 1'b0, -0.01, rate, 40.0, -1, 0, -1, -1, 3000);
      $display("ramp_zero: rms %e mean %e max %e cycles per symbol", rms_error(4000, out_count),
               mean_error(4000, out_count), max_error(4000, out_count));
      check(rms_error(4000, out_count) < 6.0e-4, "ramp_zero rms tracking error below 6e-4");
      check(max_error(4000, out_count) < 3.0e-3, "ramp_zero no excursion above 3e-3");
      zero_beat = -1;
      for (int beat = 1; beat < out_count; beat++) begin
        if (true_freq[beat-1] < 0.0 && true_freq[beat] >= 0.0) zero_beat = beat;
      end
      check(zero_beat > 4500 && zero_beat < out_count - 500, "ramp_zero crosses zero in the run");
      check(rms_error(zero_beat - 500, zero_beat + 500) < 6.0e-4, "ramp_zero tracks through zero");
      wrong_sign = 0;
      for (int beat = 4000; beat < out_count; beat++) begin
        if ((true_freq[beat] > 2.0e-3 && seen_freq[beat] <= 0.0)
            || (true_freq[beat] < -2.0e-3 && seen_freq[beat] >= 0.0)) begin
          wrong_sign++;
        end
      end
      check(wrong_sign == 0, "ramp_zero reported frequency has the sign of the true one");
    end

    // slip: the NCO counts the 8 symbols dropped ahead of a flagged beat
    begin
      real residual[MAX_BEATS];
      real before_mean;
      real after_mean;
      real step;
      do_flush();
      mode = MODE_SP_QPSK;
      run_stream(6000, 1'b1, 0.03, 0.0, 0.0, -1, 0, -1, -1, 3000, 5000);
      for (int beat = 4980; beat < 5020; beat++) begin
        real rotation;
        rotation = $atan2(real'(sent[beat].x[0].im), real'(sent[beat].x[0].re)) -
            $atan2(real'(seen_beat[beat].x[0].im), real'(seen_beat[beat].x[0].re));
        residual[beat] = true_phase[beat] - rotation;
      end
      // relative to the first beat, so that the means do not straddle a wrap
      for (int beat = 4981; beat < 5020; beat++) begin
        residual[beat] = residual[beat] - residual[4980];
        residual[beat] = residual[beat] - TWO_PI * $floor(residual[beat] / TWO_PI + 0.5);
      end
      before_mean = 0.0;
      after_mean  = 0.0;
      for (int beat = 0; beat < 16; beat++) begin
        before_mean += residual[4984+beat] / 16.0;
        after_mean += residual[5000+beat] / 16.0;
      end
      step = after_mean - before_mean;
      step = step - TWO_PI * $floor(step / TWO_PI + 0.5);
      $display("slip: carrier against derotation moves by %f rad at the slip", step);
      check(step < 0.1 && step > -0.1, "slip derotation phase continuous across the slip");
    end

    // marker: front-NCO step removed on the marked beat
    begin
      real jump;
      real expected;
      do_flush();
      mode = MODE_SP_QPSK;
      cfg.front_scale = 20'd12288;
      run_stream(8000, 1'b1, 0.01, 0.0, 40.0, 5005, 32'h0010_0000, -1, -1, 3000);
      jump = seen_freq[5005] - seen_freq[5004];
      expected = -real'(32'h0010_0000) * 6.0 / 4294967296.0;
      $display("marker: jump %e expected %e, rms after %e", jump, expected, rms_error(5005,
                                                                                      out_count));
      check(jump > expected - 1.0e-9 && jump < expected + 1.0e-9, "marker step on the marked beat");
      check(rms_error(5005, out_count) < 6.0e-4, "marker loop stays locked");
      cfg.front_scale = 20'd4096;
    end

    // holdover: frequency follows the held rate
    begin
      real rate;
      real moved;
      do_flush();
      mode = MODE_SP_QPSK;
      rate = 2.0e-7;
      run_stream(16000, 1'b1, -0.005, rate, 20.0, -1, 0, 12000, 15000, 3000);
      moved = seen_freq[14990] - seen_freq[12040];
      $display("holdover: error at end %e, frequency moved %e, ramp moved %e",
               seen_freq[14990] - true_freq[14990], moved, true_freq[14990] - true_freq[12040]);
      check(max_error(14900, 15000) < 1.0e-3, "holdover error within 1e-3 at the end");
      check(moved > 0.5 * (true_freq[14990] - true_freq[12040]), "holdover frequency keeps moving");
    end

    // window_ramp: W 32 -> 16 under the loop on a ramp, where r and h must follow the length
    begin
      real rate;
      do_flush();
      mode = MODE_SP_QPSK;
      rate = 2.0e-7;
      run_stream(16000, 1'b1, -0.005, rate, 20.0, -1, 0, -1, -1, 3000, -1, 10005, 4'd4);
      $display("window_ramp: largest error %e before the change, %e after it",
               max_error(6000, 10000), max_error(10100, out_count));
      check(max_error(10100, out_count) < 2.0 * max_error(6000, 10000) + 5.0e-5,
            "window_ramp error after the change within twice that before it");
      cfg.win_log2 = 4'd5;
    end

    // window_ramp_up: W 32 -> 64 under the loop on the same ramp
    begin
      real rate;
      do_flush();
      mode = MODE_SP_QPSK;
      rate = 2.0e-7;
      run_stream(16000, 1'b1, -0.005, rate, 20.0, -1, 0, -1, -1, 3000, -1, 10005, 4'd6);
      $display("window_ramp_up: largest error %e before the change, %e after it",
               max_error(6000, 10000), max_error(10300, out_count));
      check(max_error(10300, out_count) < 2.0 * max_error(6000, 10000) + 5.0e-5,
            "window_ramp_up error after the change within twice that before it");
      cfg.win_log2 = 4'd5;
    end

    // window_lengths: the reset acquisition gains at every window length of the gear table
    begin
      int logs[5] = '{2, 3, 4, 6, 7};
      int settle[5] = '{6000, 6000, 6000, 10000, 16000};
      for (int index = 0; index < 5; index++) begin
        real worst;
        do_flush();
        mode = MODE_SP_QPSK;
        cfg.win_log2 = 4'(logs[index]);
        run_stream(settle[index] + 2000, 1'b1, 1.0 / 16.0, 0.0, 0.0, -1, 0, -1, -1, MAX_BEATS);
        worst = max_error(settle[index], out_count);
        $display("window_lengths: W = %0d, largest error %e from beat %0d", 1 << logs[index],
                 worst, settle[index]);
        check(worst < 1.0e-4, $sformatf("window_lengths W = %0d within 1e-4 with the reset gains",
                                        1 << logs[index]));
      end
      cfg.win_log2 = 4'd5;
    end

    // holdover_noise: without a ramp the held rate is the long mean, near zero, where the
    // last rate of the loop would carry its integrated noise
    begin
      real moved;
      do_flush();
      mode = MODE_SP_BPSK;
      // the acquisition gains in both gears, where r is noisiest
      cfg.kf_trk = 5'd2;
      cfg.kr_trk = 5'd6;
      run_stream(20500, 1'b0, 0.01, 0.0, 40.0, -1, 0, 12000, 20000, 3000);
      moved = seen_freq[19990] - seen_freq[12040];
      $display("holdover_noise: frequency moved %e over the holdover", moved);
      check(moved < 6.0e-4 && moved > -6.0e-4, "holdover_noise held frequency within 6e-4");
      cfg.kf_trk = 5'd4;
      cfg.kr_trk = 5'd9;
    end

    // fade: faded beats hold the estimator like holdover and carry the fade bit
    begin
      real moved;
      int  fade_wrong;
      do_flush();
      mode = MODE_SP_QPSK;
      fade.active = 1'b1;
      fade.onset = 16'd12000;
      fade.ended = 1'b1;
      fade.finish = 16'd15000;
      run_stream(16000, 1'b1, -0.005, 2.0e-7, 20.0, -1, 0, -1, -1, 3000);
      fade = '0;
      moved = seen_freq[14990] - seen_freq[12040];
      fade_wrong = 0;
      for (int beat = 0; beat < out_count; beat++) begin
        if (seen_beat[beat].side.fade != (beat >= 12000 && beat < 15000)) fade_wrong++;
      end
      $display("fade: error at end %e, frequency moved %e", seen_freq[14990] - true_freq[14990],
               moved);
      check(fade_wrong == 0, "fade bit set on exactly the faded beats");
      check(max_error(14900, 15000) < 1.0e-3, "fade error within 1e-3 at the end");
      check(moved > 0.5 * (true_freq[14990] - true_freq[12040]), "fade frequency keeps moving");
      check(rms_error(15500, out_count) < 6.0e-4, "fade loop tracks again after the fade");
    end

    // flush: state back to reset values
    begin
      do_flush();
      @(negedge clk);
      check(sts.freq == '0 && sts.freq_valid == 1'b0, "flush clears status");
      check(dut.freq_q == '0, "flush clears frequency register");
    end

    // reset_restart: reset mid-stream, then a clean stream without a flush; the first
    // stream ends on a window close, so the loop stages hold live stale state at reset
    begin
      do_flush();
      mode = MODE_SP_QPSK;
      run_stream(1505, 1'b1, 1.0 / 16.0, 0.0, 40.0, -1, 0, -1, -1, 0);
      @(negedge clk);
      rst_n = 1'b0;
      repeat (3) @(negedge clk);
      rst_n = 1'b1;
      out_count = 0;
      accepted = 0;
      taken = 0;
      first_out_after = -1;
      run_stream(200, 1'b1, 0.0, 0.0, 0.0, -1, 0, -1, -1, 0);
      check(out_count == 200 - OUT_LATENCY, "reset_restart output count");
      check(max_error(0, out_count) < 1.0e-5, "reset_restart frequency within 1e-5");
    end

    $display("%0d passed, %0d failed", passed, failed);
    $finish(0);
  end

endmodule
