module nsy_ain_chk_agc (
    input logic        clk,
    input logic        rst_n,
    input logic        accept,
    input logic [15:0] gain_avg,
    input logic        restore_pending,
    input logic        restore_from_kept,
    input logic        kept_valid
);

  // verilator lint_off SYNCASYNCNET

  a_average_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) gain_avg >= 16'd64);

  a_kept_load_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept && restore_pending && restore_from_kept |-> kept_valid);

  // verilator lint_on SYNCASYNCNET

endmodule

bind nsy_ain_agc nsy_ain_chk_agc u_nsy_ain_chk_agc (
    .clk              (clk),
    .rst_n            (rst_n),
    .accept           (ain_agc_accept),
    .gain_avg         (gain_avg_q[23:8]),
    .restore_pending  (restore_pending_q),
    .restore_from_kept(restore_from_kept_q),
    .kept_valid       (kept_valid_q)
);
