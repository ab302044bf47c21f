module nsy_cpe_prefix_env_chk (
    input logic clk,
    input logic rst_n,
    input logic beat_en,
    input logic flush
);

  logic reset_past_q = 1'b1;

  always_ff @(posedge clk) begin
    reset_past_q <= !rst_n;
  end

  always_comb begin
    if (!rst_n || reset_past_q) assert (flush);
    assert (!(beat_en && flush));
  end

endmodule

module nsy_cpe_flush_env_chk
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

  // nsy_sup flushes during reset and in the clock after
  always_comb begin
    if (start_q) assume (!rst_n);
    if (!rst_n || reset_past_q) assume (sup_cpe_ctl.flush);
  end

endmodule

bind nsy_cpe_prefix nsy_cpe_prefix_env_chk u_nsy_cpe_prefix_env_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .beat_en(beat_en),
    .flush  (flush)
);

bind nsy_cpe nsy_cpe_flush_env_chk u_nsy_cpe_flush_env_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .sup_cpe_ctl(sup_cpe_ctl)
);
