  // the sequencer does not sweep in the four clocks after a clear
  reg [3:0] clear_history_q = 4'b0;
  always @(posedge clk) clear_history_q <= {clear_history_q[2:0], seq_sweep_clear};
  always @* if (|clear_history_q) assume (!seq_sweep_active);
