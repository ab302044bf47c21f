module nsy_ain_chk
  import nsy_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     sup_ain_flush,
    input logic                     adc_ain_valid,
    input logic                     ain_ddc_valid,
    input cplx_t [SMP_PER_BEAT-1:0] ain_ddc_x,
    input cplx_t [SMP_PER_BEAT-1:0] ain_ddc_y,
    input logic  [       TAG_W-1:0] ain_ddc_tag,
    input logic                     ain_sts_power_valid,
    input logic  [            15:0] agc_gain
);

  localparam logic signed [SMP_W-1:0] SMP_MIN = -(2 ** (SMP_W - 1) - 1);

  logic beat_accept;
  logic beat_accept_q;
  logic out_seen_q;
  logic [TAG_W-1:0] out_tag_q;

  function automatic logic beat_in_range(input cplx_t [SMP_PER_BEAT-1:0] smp_x,
                                         input cplx_t [SMP_PER_BEAT-1:0] smp_y);
    for (int smp = 0; smp < SMP_PER_BEAT; smp++) begin
      if ($signed(smp_x[smp].re) < SMP_MIN || $signed(smp_x[smp].im) < SMP_MIN) return 1'b0;
      if ($signed(smp_y[smp].re) < SMP_MIN || $signed(smp_y[smp].im) < SMP_MIN) return 1'b0;
    end
    return 1'b1;
  endfunction

  assign beat_accept = adc_ain_valid && !sup_ain_flush;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_accept_q <= 1'b0;
      out_seen_q <= 1'b0;
      out_tag_q <= '0;
    end else if (sup_ain_flush) begin
      beat_accept_q <= 1'b0;
      out_seen_q <= 1'b0;
      out_tag_q <= '0;
    end else begin
      beat_accept_q <= beat_accept;
      if (ain_ddc_valid) begin
        out_seen_q <= 1'b1;
        out_tag_q  <= ain_ddc_tag;
      end
    end
  end

  // verilator lint_off SYNCASYNCNET
  // the assertions sample the asynchronous reset synchronously in disable iff

  a_valid_after_beat :
  assert property (@(posedge clk) disable iff (!rst_n) ain_ddc_valid |-> beat_accept_q);

  a_power_after_beat :
  assert property (@(posedge clk) disable iff (!rst_n) ain_sts_power_valid |-> beat_accept_q);

  a_flush_empties :
  assert property (@(posedge clk) disable iff (!rst_n) sup_ain_flush |=> !ain_ddc_valid);

  a_symmetric_saturation :
  assert property (@(posedge clk) disable iff (!rst_n) ain_ddc_valid |-> beat_in_range(
      ain_ddc_x, ain_ddc_y
  ));

  a_tags_consecutive :
  assert property (@(posedge clk) disable iff (!rst_n)
      ain_ddc_valid && out_seen_q |-> ain_ddc_tag == out_tag_q + 1'b1);

  a_gain_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) agc_gain >= 16'd64);

  // verilator lint_on SYNCASYNCNET

endmodule

bind nsy_ain nsy_ain_chk u_nsy_ain_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .sup_ain_flush      (sup_ain_flush_q),
    .adc_ain_valid      (adc_ain_valid),
    .ain_ddc_valid      (ain_ddc_valid),
    .ain_ddc_x          (ain_ddc_beat.x),
    .ain_ddc_y          (ain_ddc_beat.y),
    .ain_ddc_tag        (ain_ddc_beat.side.tag),
    .ain_sts_power_valid(ain_sup_sts.power_valid),
    .agc_gain           (ain_sup_sts.agc_gain)
);
