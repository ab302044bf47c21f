module nsy_sup_flush_chk
  import nsy_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    // verilator lint_off UNUSEDSIGNAL
    input cpe_ctl_t sup_cpe_ctl
    // verilator lint_on UNUSEDSIGNAL
);

  logic start_q = 1'b1;
  logic reset_past_q = 1'b1;

  always_ff @(posedge clk) begin
    start_q <= 1'b0;
    reset_past_q <= !rst_n;
  end

  // flush during reset and in the clock after
  always_comb begin
    if (start_q) assume (!rst_n);
    if (!rst_n || reset_past_q) assert (sup_cpe_ctl.flush);
  end

endmodule

bind nsy_sup nsy_sup_flush_chk u_nsy_sup_flush_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .sup_cpe_ctl(sup_cpe_ctl)
);
