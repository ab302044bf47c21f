module nsy_ddc_cov
  import nsy_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  accept,
    input logic [ DEC_LOG2_W-1:0] dec_log2,
    input logic [      NCO_W-1:0] phase,
    input logic [      NCO_W-1:0] freq
);

  logic signed [NCO_W+6:0] travel;
  logic signed [6:0] turns;
  logic [DEC_LOG2_W-1:0] dec_log2_q;
  logic [7:0] traffic_q;

  // phase at the end of the beat against the start, in whole turns
  assign travel = $signed({7'd0, phase}) + ($signed({{7{freq[NCO_W-1]}}, freq}) <<< 4);
  assign turns  = 7'(travel >>> NCO_W);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_log2_q <= '0;
      traffic_q  <= '0;
    end else begin
      dec_log2_q <= dec_log2;
      traffic_q  <= {traffic_q[6:0], accept};
    end
  end

  // verilator lint_off SYNCASYNCNET
  // the cover points sample the asynchronous reset synchronously in disable iff

  // the front nco wraps at least twice within one beat of 16 samples
  c_nco_two_wraps :
  cover property (@(posedge clk) disable iff (!rst_n) accept && (turns >= 7'sd2 || turns <= -7'sd2));

  // the decimation changes while converter beats arrive
  c_decimation_change_in_traffic :
  cover property (@(posedge clk) disable iff (!rst_n) dec_log2 != dec_log2_q && |traffic_q);

  // verilator lint_on SYNCASYNCNET

endmodule

bind nsy_ddc nsy_ddc_cov u_nsy_ddc_cov (
    .clk     (clk),
    .rst_n   (rst_n),
    .accept  (ain_ddc_valid),
    .dec_log2(dec_log2),
    .phase   (u_mix.phase_acc_q),
    .freq    (u_mix.freq_q)
);
