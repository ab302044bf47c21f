module nsy_ddc_chk
  import nsy_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     sup_ddc_flush,
    input logic                     ain_ddc_valid,
    input logic                     ddc_pol_valid,
    input cplx_t [SMP_PER_BEAT-1:0] ddc_pol_x,
    input cplx_t [SMP_PER_BEAT-1:0] ddc_pol_y,
    input logic  [      DIDX_W-1:0] ddc_pol_didx,
    input logic                     ddc_sts_valid,
    input logic  [  DEC_LOG2_W-1:0] dec_log2
);

  localparam logic signed [SMP_W-1:0] SMP_MIN = -(2 ** (SMP_W - 1) - 1);

  logic beat_accept;
  logic beat_accept_q;
  logic out_seen_q;
  logic [DIDX_W-1:0] out_didx_q;
  logic [7:0] gap_count_q;
  logic [DEC_LOG2_W-1:0] out_dec_q;

  function automatic logic beat_in_range(input cplx_t [SMP_PER_BEAT-1:0] smp_x,
                                         input cplx_t [SMP_PER_BEAT-1:0] smp_y);
    for (int smp = 0; smp < SMP_PER_BEAT; smp++) begin
      if ($signed(smp_x[smp].re) < SMP_MIN || $signed(smp_x[smp].im) < SMP_MIN) return 1'b0;
      if ($signed(smp_y[smp].re) < SMP_MIN || $signed(smp_y[smp].im) < SMP_MIN) return 1'b0;
    end
    return 1'b1;
  endfunction

  assign beat_accept = ain_ddc_valid && !sup_ddc_flush;

  // last output beat index and accepted beats since it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_accept_q <= 1'b0;
      out_seen_q <= 1'b0;
      out_didx_q <= '0;
      out_dec_q <= '0;
      gap_count_q <= '0;
    end else if (sup_ddc_flush) begin
      beat_accept_q <= 1'b0;
      out_seen_q <= 1'b0;
      out_didx_q <= '0;
      out_dec_q <= '0;
      gap_count_q <= '0;
    end else begin
      beat_accept_q <= beat_accept;
      if (ddc_pol_valid) begin
        out_seen_q <= 1'b1;
        out_didx_q <= ddc_pol_didx;
        out_dec_q  <= dec_log2;
      end
      if (ddc_pol_valid) begin
        gap_count_q <= beat_accept ? 8'd1 : 8'd0;
      end else if (beat_accept && gap_count_q != '1) begin
        gap_count_q <= gap_count_q + 1'b1;
      end
    end
  end

  // verilator lint_off SYNCASYNCNET
  // the assertions sample the asynchronous reset synchronously in disable iff

  a_valid_after_beat :
  assert property (@(posedge clk) disable iff (!rst_n) ddc_pol_valid |-> beat_accept_q);

  a_status_after_beat :
  assert property (@(posedge clk) disable iff (!rst_n) ddc_sts_valid |-> beat_accept_q);

  a_flush_empties :
  assert property (@(posedge clk) disable iff (!rst_n) sup_ddc_flush |=> !ddc_pol_valid);

  a_symmetric_saturation :
  assert property (@(posedge clk) disable iff (!rst_n) ddc_pol_valid |-> beat_in_range(
      ddc_pol_x, ddc_pol_y
  ));

  a_didx_counts :
  assert property (@(posedge clk) disable iff (!rst_n)
      ddc_pol_valid && out_seen_q |-> ddc_pol_didx == out_didx_q + 1'b1);

  // one output beat per D accepted input beats while the decimation holds
  a_output_rate :
  assert property (@(posedge clk) disable iff (!rst_n)
      ddc_pol_valid && out_seen_q && !sup_ddc_flush && dec_log2 == out_dec_q
      |-> gap_count_q == 8'(1 << dec_log2));

  // verilator lint_on SYNCASYNCNET

endmodule

bind nsy_ddc nsy_ddc_chk u_nsy_ddc_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .sup_ddc_flush(sup_ddc_flush_q),
    .ain_ddc_valid(ain_ddc_valid),
    .ddc_pol_valid(ddc_pol_valid),
    .ddc_pol_x    (ddc_pol_beat.x),
    .ddc_pol_y    (ddc_pol_beat.y),
    .ddc_pol_didx (ddc_pol_beat.side.didx),
    .ddc_sts_valid(ddc_sup_sts.beat_valid),
    .dec_log2     (dec_log2)
);
