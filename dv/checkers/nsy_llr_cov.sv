module nsy_llr_cov (
    input logic        clk,
    input logic        rst_n,
    input logic        overflow_q,
    input logic [31:0] ring_drop_count,
    input logic [ 2:0] moves,
    input logic [ 2:0] commits
);

  logic [31:0] drop_count_q;

  always_ff @(posedge clk) drop_count_q <= ring_drop_count;

  // verilator lint_off SYNCASYNCNET
  // the cover points sample the asynchronous reset synchronously in disable iff

  // a codeword dropped because the fifo filled before its last beat
  c_fifo_full_drop :
  cover property (@(posedge clk) disable iff (!rst_n) overflow_q);

  c_drop_counted :
  cover property (@(posedge clk) disable iff (!rst_n) ring_drop_count != drop_count_q);

  // the writer moving several beats, and committing several codewords, in one clock
  c_three_moves :
  cover property (@(posedge clk) disable iff (!rst_n) moves == 3'd3);

  c_four_moves :
  cover property (@(posedge clk) disable iff (!rst_n) moves == 3'd4);

  c_two_commits :
  cover property (@(posedge clk) disable iff (!rst_n) commits >= 3'd2);

  // verilator lint_on SYNCASYNCNET

endmodule

bind nsy_llr_ring nsy_llr_cov u_nsy_llr_ring_cov (
    .clk            (clk),
    .rst_n          (rst_n),
    .overflow_q     (overflow_q),
    .ring_drop_count(ring_drop_count),
    .moves          (moves),
    .commits        (commits)
);
