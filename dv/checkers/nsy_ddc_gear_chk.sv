module nsy_ddc_gear_chk
  import nsy_pkg::*;
#(
    parameter int unsigned LEVEL_W = 12
) (
    input logic               clk,
    input logic               rst_n,
    input logic               ddc_gear_flush,
    input logic               ddc_gear_accept,
    input logic               level_update_q,
    input logic [LEVEL_W-1:0] level_q,
    input logic [LEVEL_W-1:0] level_next
);

  localparam logic [LEVEL_W-1:0] LEVEL_ONE = LEVEL_W'(2048);
  localparam logic [LEVEL_W-1:0] LEVEL_MIN = LEVEL_W'(64);

  logic [LEVEL_W-1:0] level_prev_q;
  logic update_prev_q;
  logic flush_prev_q;

  // registered copies, because Verilator samples ports driven by the testbench after the edge
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_prev_q  <= LEVEL_ONE;
      update_prev_q <= 1'b0;
      flush_prev_q  <= 1'b0;
    end else begin
      level_prev_q  <= level_q;
      update_prev_q <= ddc_gear_accept && level_update_q;
      flush_prev_q  <= ddc_gear_flush;
    end
  end

  // the assertions sample rst_n synchronously through disable iff
  // verilator lint_off SYNCASYNCNET

  // limiter gain within its range, never above unity
  a_level_range :
  assert property (@(posedge clk) disable iff (!rst_n) level_q >= LEVEL_MIN && level_q <= LEVEL_ONE);

  a_level_next_range :
  assert property (@(posedge clk) disable iff (!rst_n) level_next >= LEVEL_MIN && level_next <= LEVEL_ONE);

  // the gain moves only with an accepted update or a flush
  a_level_moves_on_update :
  assert property (@(posedge clk) disable iff (!rst_n)
      level_q != level_prev_q |-> update_prev_q || flush_prev_q);

  // verilator lint_on SYNCASYNCNET

endmodule

bind nsy_ddc_gear nsy_ddc_gear_chk #(
    .LEVEL_W(LEVEL_W)
) u_nsy_ddc_gear_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .ddc_gear_flush (ddc_gear_flush),
    .ddc_gear_accept(ddc_gear_accept),
    .level_update_q (level_update_q),
    .level_q        (level_q),
    .level_next     (level_next)
);
