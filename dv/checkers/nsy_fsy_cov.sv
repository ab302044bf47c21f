module nsy_fsy_cov
  import nsy_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    step_en,
    input logic                    handover,
    input logic                    detect,
    input logic                    faded_since,
    input logic [STREAMS-1:0][1:0] quadrant
);

  // verilator lint_off SYNCASYNCNET
  // the cover points sample the asynchronous reset synchronously in disable iff

  // a slip inside a fade, seen as a rotated preamble at the first hit after it
  c_slip_in_fade :
  cover property (@(posedge clk) disable iff (!rst_n)
      step_en && handover && !detect && faded_since && quadrant != '0);

  // verilator lint_on SYNCASYNCNET

endmodule

bind nsy_fsy_fly nsy_fsy_cov u_nsy_fsy_fly_cov (
    .clk        (clk),
    .rst_n      (rst_n),
    .step_en    (step_en),
    .handover   (handover),
    .detect     (detect),
    .faded_since(faded_since_q),
    .quadrant   (handover_quadrant)
);
