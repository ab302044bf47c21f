module tb_cfe_latency;
  import nsy_pkg::*;

  localparam int MAX_BEATS = 4096;
  localparam int LATENCY_LIMIT = 24;

  `include "tb_cfe_dut.svh"

  int unsigned gap_state = 32'h1234_5678;

  logic [NCO_W-1:0] seen_freq[MAX_BEATS];
  logic [PHASE_W-1:0] seen_step[MAX_BEATS];
  int out_count;

  always @(negedge clk) begin
    if (rst_n && out_valid && out_count < MAX_BEATS) begin
      seen_freq[out_count] = sts.freq;
      seen_step[out_count] = eq_phase.step;
      out_count++;
    end
  end

  // the unit registers the flush, so it lasts a clock after the port
  task automatic do_flush();
    @(negedge clk);
    ctl.flush = 1'b1;
    in_valid  = 1'b0;
    repeat (2) @(negedge clk);
    ctl.flush = 1'b0;
    @(negedge clk);
    out_count = 0;
  endtask

  // beats of a carrier at offset cycles per symbol, valid with gaps
  task automatic run_beats(input int beats, input real offset, input int hold_from,
                           input int hold_to);
    real phase;
    phase = 0.0;
    for (int beat = 0; beat < beats; beat++) begin
      sym_beat_t value;
      value = '0;
      for (int lane = 0; lane < SYM_PER_BEAT; lane++) begin
        real angle;
        angle = TWO_PI * (phase + offset * real'(lane)) + TWO_PI / 8.0;
        value.x[lane].re = SYM_W'($rtoi(AMPLITUDE * $cos(angle)));
        value.x[lane].im = SYM_W'($rtoi(AMPLITUDE * $sin(angle)));
        value.y[lane] = value.x[lane];
      end
      value.side.tag = TAG_W'(beat);
      phase = phase + 8.0 * offset;
      phase = phase - $floor(phase);
      gap_state = gap_state * 32'd1103515245 + 32'd12345;
      if (gap_state[30:28] == 3'd0) begin
        @(negedge clk);
        in_valid = 1'b0;
      end
      @(negedge clk);
      in_valid = 1'b1;
      in_beat = value;
      ctl.holdover = (beat >= hold_from) && (beat < hold_to);
    end
    @(negedge clk);
    in_valid = 1'b0;
    repeat (8) @(negedge clk);
  endtask

  // output beats on which the reported frequency moves
  function automatic int find_changes(ref int changes[$]);
    changes.delete();
    for (int beat = 0; beat < out_count; beat++) begin
      logic [NCO_W-1:0] previous;
      previous = (beat == 0) ? '0 : seen_freq[beat-1];
      if (seen_freq[beat] != previous) changes.push_back(beat);
    end
    return changes.size();
  endfunction

  // The first move can only come from the first window, whose last beat is
  // window - 1, so the latency taken from it is never below the true one.
  task automatic measure(input string name, input int window, input int windows,
                         output int latency);
    int changes[$];
    void'(find_changes(changes));
    latency = -1;
    check(changes.size() >= windows, $sformatf(
          "%s: frequency moves after %0d windows", name, windows));
    if (changes.size() == 0) return;
    latency = changes[0] - (window - 1);
    $display("%s: window %0d beats, first move on beat %0d, latency %0d beats", name, window,
             changes[0], latency);
    check(latency >= 0 && latency <= LATENCY_LIMIT, $sformatf(
          "%s: latency %0d within %0d", name, latency, LATENCY_LIMIT));
    for (int index = 1; index < changes.size() && index < windows; index++) begin
      check(changes[index] == changes[0] + index * window, $sformatf(
            "%s: move %0d on beat %0d, one window after the last", name, index, changes[index]));
    end
  endtask

  task automatic setup(input logic [4:0] kf, input logic [4:0] kr, input logic [3:0] win_log2);
    cfg = '0;
    cfg.win_log2 = win_log2;
    cfg.lpf_shift = 4'd1;
    cfg.kf_acq = kf;
    cfg.kr_acq = kr;
    cfg.kf_trk = 5'd4;
    cfg.kr_trk = 5'd9;
    cfg.front_scale = 20'd4096;
    ctl = '0;
    ctl.loop_en = 1'b1;
  endtask

  initial begin
    string path;
    mode = MODE_SP_QPSK;
    fade = '0;
    in_valid = 1'b0;
    in_beat = '0;
    out_count = 0;
    setup(5'd2, 5'd6, 4'd5);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    if (!$value$plusargs("path=%s", path)) path = "freq";

    if (path == "freq") begin
      // frequency path: a step of 0.01 cycles per symbol at beat 0
      // reset acquisition gains, the unit adds the window offset
      int windows[3] = '{8, 32, 64};
      int logs[3] = '{3, 5, 6};
      for (int index = 0; index < 3; index++) begin
        int latency;
        int changes [$];
        setup(5'd2, 5'd6, 4'(logs[index]));
        do_flush();
        run_beats(8 * windows[index] + 64, 0.01, -1, -1);
        measure($sformatf("freq W=%0d", windows[index]), windows[index], 6, latency);
        void'(find_changes(changes));
        if (changes.size() > 0) begin
          check(seen_step[changes[0]] != seen_step[changes[0]-1],
                "freq: derotator step moves on the same beat as the report");
        end
      end
    end else begin
      // rate path: kf = 31 leaves only rnd(s, kr) + r in the update
      int latency;
      int changes[$];
      int hold_first;
      setup(5'd31, 5'd4, 4'd5);
      do_flush();
      // holdover covers windows 10 to 15, beats 320 to 511
      run_beats(640, 2.0e-4, 320, 512);
      measure("rate", 32, 8, latency);
      void'(find_changes(changes));
      // in the acquisition gear the held rate is not complete, so holdover holds F
      hold_first = 0;
      for (int window = 10; window < 16; window++) begin
        int due;
        due = 32 * window + 31 + latency;
        for (int beat = due - 31; beat <= due && beat < out_count; beat++) begin
          check(seen_freq[beat] == seen_freq[beat-1], $sformatf(
                "rate: holdover window %0d holds the frequency on beat %0d", window, beat));
        end
        hold_first++;
      end
      check(hold_first == 6, "rate: six holdover windows seen");
    end

    $display("%0d passed, %0d failed", passed, failed);
    $finish(0);
  end

endmodule
