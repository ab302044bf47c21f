module nsy_sup_sweep_env_chk (
    input logic clk,
    input logic rst_n,
    input logic seq_idle,
    input logic seq_sweep_active
);

  logic start_q = 1'b1;
  logic [3:0] idle_history_q = '0;

  always_ff @(posedge clk) begin
    start_q <= 1'b0;
    idle_history_q <= {idle_history_q[2:0], seq_idle};
  end

  // no sweep in the four clocks after SUP_IDLE
  always_comb begin
    if (start_q) assume (!rst_n);
    if (|idle_history_q) assert (!seq_sweep_active);
  end

endmodule

bind nsy_sup nsy_sup_sweep_env_chk u_nsy_sup_sweep_env_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .seq_idle        (seq_idle),
    .seq_sweep_active(seq_sweep_active)
);
