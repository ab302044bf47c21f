module nsy_cpe_prefix_env_chk (
    input logic clk,
    input logic rst_n,
    input logic beat_en,
    input logic flush
);

  logic after_reset_q = 1'b1;
  logic flush_due_q = 1'b0;

  always_ff @(posedge clk) begin
    after_reset_q <= !rst_n;
    flush_due_q <= after_reset_q && rst_n;
  end

  always_comb begin
    if (!rst_n || after_reset_q) assert (!beat_en);
    if (rst_n && flush_due_q) assert (flush);
    assert (!(beat_en && flush));
  end

endmodule

module nsy_cpe_flush_env_chk
  import nsy_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    input logic     cfe_cpe_valid,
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

  // nsy_sup flushes and nsy_cfe gives no beat during reset and in the clock after
  always_comb begin
    if (start_q) assume (!rst_n);
    if (!rst_n || reset_past_q) assume (sup_cpe_ctl.flush);
    if (!rst_n || reset_past_q) assume (!cfe_cpe_valid);
  end

endmodule

bind nsy_cpe_prefix nsy_cpe_prefix_env_chk u_nsy_cpe_prefix_env_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .beat_en(beat_en),
    .flush  (flush)
);

bind nsy_cpe nsy_cpe_flush_env_chk u_nsy_cpe_flush_env_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .cfe_cpe_valid(cfe_cpe_valid),
    .sup_cpe_ctl  (sup_cpe_ctl)
);
