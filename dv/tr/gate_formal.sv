module nsy_tr_gate_formal #(
    parameter int unsigned LANES  = 4,
    parameter int unsigned WORD_W = 2
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   beat_en,
    input logic                                   flush,
    input logic                                   in_live,
    input logic [$clog2(LANES+2)-1:0]             in_count,
    input logic [            LANES:0][WORD_W-1:0] in_word,
    input logic [            LANES:0]             in_marker
);

  localparam int unsigned DEPTH = 3 * LANES;
  localparam int unsigned CNT_W = $clog2(LANES + 2);

  logic [CNT_W-1:0] gate_count;
  logic [LANES:0][WORD_W-1:0] gate_word;
  logic [LANES:0] gate_marker, gate_slip;
  logic slip_start;
  logic [31:0] slip_count;
  logic [LANES:0][WORD_W+1:0] repack_word;
  logic out_valid;
  logic [LANES-1:0][WORD_W+1:0] out_word;
  logic [$clog2(DEPTH+1)-1:0] fill;
  logic full;
  logic started = 1'b0;

  nsy_tr_gate #(
      .LANES (LANES),
      .WORD_W(WORD_W)
  ) gate (
      .clk        (clk),
      .rst_n      (rst_n),
      .beat_en    (beat_en),
      .flush      (flush),
      .in_live    (in_live),
      .in_count   (in_count),
      .in_word    (in_word),
      .in_marker  (in_marker),
      .repack_full(full),
      .out_count  (gate_count),
      .out_word   (gate_word),
      .out_marker (gate_marker),
      .out_slip   (gate_slip),
      .slip_start (slip_start),
      .slip_count (slip_count)
  );

  always_comb begin
    for (int i = 0; i <= LANES; i++) repack_word[i] = {gate_slip[i], gate_marker[i], gate_word[i]};
  end

  nsy_tr_repack #(
      .LANES (LANES),
      .WORD_W(WORD_W + 2)
  ) repack (
      .clk      (clk),
      .rst_n    (rst_n),
      .beat_en  (beat_en),
      .flush    (flush),
      .in_count (gate_count),
      .in_word  (repack_word),
      .out_valid(out_valid),
      .out_word (out_word),
      .fill     (fill),
      .full     (full)
  );

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  // environment: reset first, at most one lane more than an output beat
  always_comb begin
    if (!started) assume (!rst_n);
    assume (in_count <= LANES + 1);
  end

  // the gate keeps the repacker from overflowing at any input rate
  always_comb begin
    if (rst_n && started) begin
      if (beat_en) assert (int'(fill) + int'(gate_count) <= DEPTH);
      assert (fill <= DEPTH);
    end
  end

endmodule
