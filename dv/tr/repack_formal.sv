module nsy_tr_repack_formal #(
    parameter int unsigned LANES  = 4,
    parameter int unsigned WORD_W = 8
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       beat_en,
    input logic                       flush,
    input logic [$clog2(LANES+2)-1:0] in_count
);

  localparam int unsigned DEPTH = 3 * LANES;
  localparam int unsigned FILL_W = $clog2(DEPTH + 1);

  logic [LANES:0][WORD_W-1:0] in_word;
  logic out_valid;
  logic [LANES-1:0][WORD_W-1:0] out_word;
  logic [FILL_W-1:0] fill;
  logic full;

  logic [WORD_W-1:0] seq_in, seq_out, head;
  logic started = 1'b0;
  logic emit_expected;

  // every word carries its own sequence number
  always_comb begin
    for (int i = 0; i <= LANES; i++) in_word[i] = seq_in + WORD_W'(i);
  end

  nsy_tr_repack #(
      .LANES (LANES),
      .WORD_W(WORD_W)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .beat_en  (beat_en),
      .flush    (flush),
      .in_count (in_count),
      .in_word  (in_word),
      .out_valid(out_valid),
      .out_word (out_word),
      .fill     (fill),
      .full     (full)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_in <= '0;
      seq_out <= '0;
      emit_expected <= 1'b0;
    end else if (flush) begin
      seq_in <= '0;
      seq_out <= '0;
      emit_expected <= 1'b0;
    end else begin
      if (beat_en) seq_in <= seq_in + WORD_W'(in_count);
      if (out_valid) seq_out <= seq_out + WORD_W'(LANES);
      emit_expected <= beat_en && (int'(fill) + int'(in_count) >= LANES);
    end
  end

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assign head = seq_out + (out_valid ? WORD_W'(LANES) : '0);

  // environment: reset first, and the slip gate keeps the repacker from overflowing
  always_comb begin
    if (!started) assume (!rst_n);
    assume (in_count <= LANES + 1);
    if (beat_en) assume (int'(fill) + int'(in_count) <= DEPTH);
  end

  // lossless, no duplicate, order kept
  always_comb begin
    if (rst_n && started) begin
      if (out_valid) begin
        for (int i = 0; i < LANES; i++) assert (out_word[i] == seq_out + WORD_W'(i));
      end
      assert (fill <= DEPTH);
      assert (WORD_W'(fill) == seq_in - head);
      assert (out_valid == emit_expected);
      assert (full == (fill >= 3 * LANES / 2));
      for (int j = 0; j < DEPTH; j++) begin
        if (j < int'(fill)) assert (dut.buffer[j] == head + WORD_W'(j));
        assert (dut.held[j] == (j < int'(fill)));
      end
      for (int j = 0; j <= DEPTH; j++) assert (dut.at_fill[j] == (j == int'(fill)));
    end
  end

endmodule
