module nsy_cfe_valid_chk (
    input logic clk,
    input logic rst_n,
    input logic cfe_cpe_valid
);

  logic start_q = 1'b1;
  logic reset_past_q = 1'b1;

  always_ff @(posedge clk) begin
    start_q <= 1'b0;
    reset_past_q <= !rst_n;
  end

  // no beat during reset and in the clock after
  always_comb begin
    if (start_q) assume (!rst_n);
    if (!rst_n || reset_past_q) assert (!cfe_cpe_valid);
  end

endmodule

bind nsy_cfe nsy_cfe_valid_chk u_nsy_cfe_valid_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .cfe_cpe_valid(cfe_cpe_valid)
);
