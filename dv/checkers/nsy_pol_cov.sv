module nsy_pol_cov (
    input logic        clk,
    input logic        rst_n,
    input logic [15:0] alpha,
    input logic [15:0] beta
);

  // verilator lint_off SYNCASYNCNET
  // the cover points sample the asynchronous reset synchronously in disable iff

  // alpha below 1/17 and above 16/17 of the power
  c_alpha_near_zero :
  cover property (@(posedge clk) disable iff (!rst_n) beta != '0 && 20'(alpha) * 20'd16 < 20'(beta));

  c_alpha_near_one :
  cover property (@(posedge clk) disable iff (!rst_n) alpha != '0 && 20'(beta) * 20'd16 < 20'(alpha));

  // verilator lint_on SYNCASYNCNET

endmodule

bind nsy_pol_est nsy_pol_cov u_nsy_pol_est_cov (
    .clk  (clk),
    .rst_n(rst_n),
    .alpha(alpha_new_q),
    .beta (beta_new_q)
);
