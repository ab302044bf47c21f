  // nsy_cpe takes no beat during reset and in the clock after, flushes the prefix
  // in the second clock after reset, and takes no beat while it flushes
  reg after_reset_q = 1'b1;
  reg flush_due_q = 1'b0;
  always @(posedge clk) begin
    after_reset_q <= !rst_n;
    flush_due_q <= after_reset_q && rst_n;
  end
  always @* begin
    if (!rst_n || after_reset_q) assume (!beat_en);
    if (rst_n && flush_due_q) assume (flush);
    assume (!(beat_en && flush));
  end
  // the reset values agree again once that first flush is taken
  always @* if (rst_n && !after_reset_q && !flush_due_q) assert (apart_equal);
