  // nsy_cpe holds the flush during reset and in the clock after, and takes no beat
  // while it flushes
  reg reset_past_q = 1'b1;
  always @(posedge clk) reset_past_q <= !rst_n;
  always @* begin
    if (!rst_n || reset_past_q) assume (flush);
    assume (!(beat_en && flush));
  end
  // the reset values agree again once the first flush after reset is taken
  always @* if (rst_n && !reset_past_q) assert (apart_equal);
