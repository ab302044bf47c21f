module nsy_tr_repack #(
    parameter int unsigned LANES  = 16,
    parameter int unsigned WORD_W = 8
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     beat_en,
    input  logic                                     flush,
    input  logic [  $clog2(LANES+2)-1:0]             in_count,
    input  logic [              LANES:0][WORD_W-1:0] in_word,
    output logic                                     out_valid,
    output logic [            LANES-1:0][WORD_W-1:0] out_word,
    output logic [$clog2(3*LANES+1)-1:0]             fill,
    output logic                                     full
);

  localparam int unsigned IN_LANES = LANES + 1;
  localparam int unsigned DEPTH = 3 * LANES;
  localparam int unsigned HIGH = 3 * LANES / 2;
  localparam int unsigned FILL_W = $clog2(DEPTH + 1);
  localparam int unsigned SUM_W = $clog2(DEPTH + IN_LANES + 1);

  logic [DEPTH-1:0][WORD_W-1:0] buffer;
  logic [DEPTH+LANES-1:0][WORD_W-1:0] merged;
  logic [SUM_W-1:0] total;
  logic emit;
  logic [SUM_W-1:0] fill_next;
  // fill decoded ahead, so the slot muxes need no compare on the fill
  logic [DEPTH:0] at_fill;
  logic [DEPTH-1:0] held;

  assign total = SUM_W'(fill) + SUM_W'(in_count);
  assign emit = total >= SUM_W'(LANES);
  assign fill_next = emit ? total - SUM_W'(LANES) : total;

  // held slots followed by the new ones
  always_comb begin
    for (int j = 0; j < DEPTH + LANES; j++) begin
      merged[j] = '0;
      if (j < DEPTH && held[j]) begin
        merged[j] = buffer[j];
      end else begin
        for (int i = 0; i < IN_LANES; i++) begin
          if (j >= i && j - i <= DEPTH) begin
            merged[j] = merged[j] | (in_word[i] & {WORD_W{at_fill[j-i]}});
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill <= '0;
      at_fill <= (DEPTH + 1)'(1);
      held <= '0;
      full <= 1'b0;
      out_valid <= 1'b0;
    end else if (flush) begin
      fill <= '0;
      at_fill <= (DEPTH + 1)'(1);
      held <= '0;
      full <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      out_valid <= beat_en && emit;
      if (beat_en) begin
        fill <= FILL_W'(fill_next);
        for (int j = 0; j <= DEPTH; j++) at_fill[j] <= fill_next == SUM_W'(j);
        for (int j = 0; j < DEPTH; j++) held[j] <= SUM_W'(j) < fill_next;
        full <= fill_next >= SUM_W'(HIGH);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat_en) begin
      for (int j = 0; j < DEPTH; j++) begin
        buffer[j] <= emit ? merged[j+LANES] : merged[j];
      end
      if (emit) begin
        for (int i = 0; i < LANES; i++) begin
          out_word[i] <= merged[i];
        end
      end
    end
  end

endmodule
