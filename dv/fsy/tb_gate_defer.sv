module tb_gate_defer;

  localparam int LANES = 16;
  localparam int SEQ_W = 16;
  localparam int WORD_W = SEQ_W + 1;
  localparam int CNT_W = $clog2(LANES + 2);
  localparam int DEPTH = 3 * LANES;
  localparam int DEFER_FILL = 28;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  // power-on reset falls at time 0, so that the asynchronous resets see an edge
  initial rst_n = 1'b0;
  logic beat_en;
  logic flush;
  logic in_live;
  logic [CNT_W-1:0] in_count;
  logic [LANES:0][WORD_W-1:0] in_word;
  logic [LANES:0] in_marker;
  logic defer;
  logic repack_full;
  logic [CNT_W-1:0] gate_count;
  logic [LANES:0][WORD_W-1:0] gate_word;
  logic [LANES:0] gate_marker;
  logic [LANES:0] gate_slip;
  logic slip_start;
  logic [31:0] slip_count;
  logic [LANES:0][WORD_W-1:0] repack_in;
  logic repack_valid;
  logic [LANES-1:0][WORD_W-1:0] repack_word;
  logic [$clog2(DEPTH+1)-1:0] repack_fill;

  always #1 clk = ~clk;

  nsy_tr_gate #(
      .LANES (LANES),
      .WORD_W(WORD_W)
  ) u_gate (
      .clk        (clk),
      .rst_n      (rst_n),
      .beat_en    (beat_en),
      .flush      (flush),
      .in_live    (in_live),
      .in_count   (in_count),
      .in_word    (in_word),
      .in_marker  (in_marker),
      .repack_full(repack_full),
      .defer      (defer),
      .out_count  (gate_count),
      .out_word   (gate_word),
      .out_marker (gate_marker),
      .out_slip   (gate_slip),
      .slip_start (slip_start),
      .slip_count (slip_count)
  );

  // the slip bit rides in the top bit of each word
  always_comb begin
    for (int k = 0; k <= LANES; k++) begin
      repack_in[k] = {gate_slip[k], gate_word[k][SEQ_W-1:0]};
    end
  end

  nsy_tr_repack #(
      .LANES (LANES),
      .WORD_W(WORD_W)
  ) u_repack (
      .clk      (clk),
      .rst_n    (rst_n),
      .beat_en  (beat_en),
      .flush    (flush),
      .in_count (gate_count),
      .in_word  (repack_in),
      .out_valid(repack_valid),
      .out_word (repack_word),
      .fill     (repack_fill),
      .full     (repack_full)
  );

  int passed = 0;
  int failed = 0;
  int seq;
  int expect_seq;
  int order_errors;
  int held_starts;
  int deferred_starts;
  int starts;
  int fill_max;
  int beat;
  bit sample_defer;
  int sample_fill;

  task automatic expect_check(input string name, input bit ok);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s", name);
    end
  endtask

  // output order: consecutive samples, or a gap of exactly one drop on a slip word
  always @(negedge clk) begin
    if (rst_n && repack_valid) begin
      for (int i = 0; i < LANES; i++) begin
        int value;
        value = int'(repack_word[i][SEQ_W-1:0]);
        if (expect_seq >= 0 && value != (expect_seq & 16'hffff)) begin
          if (!(repack_word[i][SEQ_W] && value == ((expect_seq + LANES) & 16'hffff))) begin
            if (order_errors < 5) $display("sample %0d after %0d", value, expect_seq - 1);
            order_errors++;
          end
        end
        expect_seq = value + 1;
      end
    end
  end

  // a drop may start only outside a held-off beat, judged from the repacker's own fill
  always @(posedge clk) begin
    if (rst_n && beat_en && !flush) begin
      sample_defer <= defer;
      sample_fill  <= int'(repack_fill);
    end
  end

  always @(negedge clk) begin
    if (rst_n && !flush) begin
      if (int'(repack_fill) > fill_max) fill_max = int'(repack_fill);
      if (u_gate.fill_copy_q != repack_fill) begin
        if (order_errors < 5) $display("fill copy %0d, repacker %0d", u_gate.fill_copy_q, repack_fill);
        order_errors++;
      end
    end
  end

  task automatic run(input int beats, input int extra_every, input int zone_period, input int zone_len);
    expect_seq = -1;
    order_errors = 0;
    held_starts = 0;
    deferred_starts = 0;
    starts = 0;
    fill_max = 0;
    @(negedge clk);
    flush = 1'b1;
    @(negedge clk);
    flush = 1'b0;
    seq = 0;
    for (beat = 0; beat < beats; beat++) begin
      int count;
      count = ((beat % extra_every) == extra_every - 1) ? LANES + 1 : LANES;
      beat_en = 1'b1;
      in_live = 1'b1;
      in_count = CNT_W'(count);
      in_marker = '0;
      for (int k = 0; k <= LANES; k++) begin
        in_word[k] = (k < count) ? WORD_W'((seq + k) & 16'hffff) : '0;
      end
      seq += count;
      defer = (zone_period > 0) && ((beat % zone_period) < zone_len);
      @(negedge clk);
      if (slip_start) begin
        starts++;
        if (defer_at_start && fill_at_start <= DEFER_FILL) held_starts++;
        if (defer_at_start) deferred_starts++;
      end
    end
    beat_en = 1'b0;
    repeat (4) @(negedge clk);
  endtask

  // defer and fill as the gate saw them on the beat whose start is reported
  bit defer_at_start;
  int fill_at_start;

  always @(posedge clk) begin
    defer_at_start <= defer;
    fill_at_start  <= int'(u_gate.fill_copy_q);
  end

  initial begin
    beat_en = 1'b0;
    flush = 1'b0;
    in_live = 1'b0;
    in_count = '0;
    in_word = '0;
    in_marker = '0;
    defer = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // slow growth with a zone in every 100 beats: drops leave the zone
    run(6000, 40, 100, 32);
    $display("slow: %0d starts, %0d in the zone, fill max %0d", starts, deferred_starts, fill_max);
    // 150 extra slots, the first 24 fill the repacker to the mark
    expect_check("slow drops happen", starts >= 7);
    expect_check("slow no drop starts in the zone", deferred_starts == 0);
    expect_check("slow order and fill copy", order_errors == 0);
    expect_check("slow fill within the repacker", fill_max <= DEPTH - LANES - 1);

    // fast growth with the zone always high: the fill bound overrides the deferral
    run(3000, 2, 1, 1);
    $display("override: %0d starts, %0d held, fill max %0d", starts, held_starts, fill_max);
    expect_check("override drops still happen", starts >= 10);
    expect_check("override no start while held off", held_starts == 0);
    expect_check("override order and fill copy", order_errors == 0);
    expect_check("override fill within the repacker", fill_max <= DEPTH - LANES - 1);

    // no zone: the gate slips as soon as it is armed
    run(3000, 20, 0, 0);
    $display("free: %0d starts, fill max %0d", starts, fill_max);
    expect_check("free drops happen", starts >= 7);
    expect_check("free order and fill copy", order_errors == 0);
    expect_check("free fill within the repacker", fill_max <= DEPTH - LANES - 1);

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
