module nsy_pol_chk
  import nsy_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     sup_pol_flush,
    input logic                     sp_mode,
    input logic                     ddc_pol_valid,
    input logic                     pol_tr_valid,
    input cplx_t [SMP_PER_BEAT-1:0] pol_tr_x,
    input cplx_t [SMP_PER_BEAT-1:0] pol_tr_y,
    input logic  [       TAG_W-1:0] pol_tr_tag,
    input logic  [       TAG_W-1:0] ddc_pol_tag,
    input logic  [            15:0] pol_sts_alpha,
    input logic                     pol_sts_lag_valid
);

  localparam logic signed [SMP_W-1:0] SMP_MIN = -(2 ** (SMP_W - 1) - 1);

  logic beat_accept;
  logic beat_accept_q;
  logic [TAG_W-1:0] tag_hist_q[3];
  logic [1:0] tag_fill_q;

  function automatic logic beat_in_range(input cplx_t [SMP_PER_BEAT-1:0] smp_x);
    for (int smp = 0; smp < SMP_PER_BEAT; smp++) begin
      if ($signed(smp_x[smp].re) < SMP_MIN || $signed(smp_x[smp].im) < SMP_MIN) return 1'b0;
    end
    return 1'b1;
  endfunction

  assign beat_accept = ddc_pol_valid && !sup_pol_flush;

  // tags of the last three accepted beats, the output carries the oldest
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_accept_q <= 1'b0;
      tag_fill_q <= '0;
    end else if (sup_pol_flush) begin
      beat_accept_q <= 1'b0;
      tag_fill_q <= '0;
    end else begin
      beat_accept_q <= beat_accept;
      if (beat_accept && tag_fill_q != 2'd3) begin
        tag_fill_q <= tag_fill_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat_accept) begin
      tag_hist_q[0] <= ddc_pol_tag;
      tag_hist_q[1] <= tag_hist_q[0];
      tag_hist_q[2] <= tag_hist_q[1];
    end
  end

  // verilator lint_off SYNCASYNCNET
  // the assertions sample the asynchronous reset synchronously in disable iff

  a_valid_after_beat :
  assert property (@(posedge clk) disable iff (!rst_n) pol_tr_valid |-> beat_accept_q);

  a_lag_after_beat :
  assert property (@(posedge clk) disable iff (!rst_n) pol_sts_lag_valid |-> beat_accept_q);

  a_flush_empties :
  assert property (@(posedge clk) disable iff (!rst_n) sup_pol_flush |=> !pol_tr_valid);

  a_latency_three :
  assert property (@(posedge clk) disable iff (!rst_n)
      pol_tr_valid |-> tag_fill_q == 2'd3 && pol_tr_tag == tag_hist_q[2]);

  a_sp_y_zero :
  assert property (@(posedge clk) disable iff (!rst_n) pol_tr_valid && sp_mode |-> pol_tr_y == '0);

  a_symmetric_saturation :
  assert property (@(posedge clk) disable iff (!rst_n) pol_tr_valid |-> beat_in_range(pol_tr_x));

  a_alpha_range :
  assert property (@(posedge clk) disable iff (!rst_n) pol_sts_alpha <= 16'd32767);

  // verilator lint_on SYNCASYNCNET

endmodule

bind nsy_pol nsy_pol_chk u_nsy_pol_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .sup_pol_flush    (sup_pol_flush_q),
    .sp_mode          (sp_mode),
    .ddc_pol_valid    (ddc_pol_valid),
    .pol_tr_valid     (pol_tr_valid),
    .pol_tr_x         (pol_tr_beat.x),
    .pol_tr_y         (pol_tr_beat.y),
    .pol_tr_tag       (pol_tr_beat.side.tag),
    .ddc_pol_tag      (ddc_pol_beat.side.tag),
    .pol_sts_alpha    (pol_sup_sts.alpha),
    .pol_sts_lag_valid(pol_sup_sts.lag_valid)
);
