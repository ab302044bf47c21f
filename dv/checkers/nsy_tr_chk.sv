module nsy_tr_chk #(
    parameter int unsigned LANES  = 16,
    parameter int unsigned WORD_W = 8,
    parameter int unsigned OUTS   = LANES + 1
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     beat_en,
    input logic                                     flush,
    input logic                                     pol_tr_valid,
    input logic                                     tr_eq_valid,
    input logic [  $clog2(LANES+2)-1:0]             repack_count,
    input logic [              LANES:0][WORD_W-1:0] repack_in,
    input logic                                     repack_valid,
    input logic [            LANES-1:0][WORD_W-1:0] repack_out,
    input logic [$clog2(3*LANES+1)-1:0]             repack_fill,
    input logic                                     gate_slip_drop,
    input logic [  $clog2(LANES+2)-1:0]             gate_drop_cnt,
    input logic [  $clog2(LANES+2)-1:0]             gate_remaining,
    input logic [                 31:0]             gate_slip_count,
    input logic                                     pos_live,
    input logic [                  4:0]             pos_count,
    input logic [             OUTS-1:0][       3:0] pos_base,
    input logic [             OUTS-1:0][      15:0] pos_mu,
    input logic [                 35:0]             nco_advance,
    input logic [                  4:0]             gear_kp,
    input logic [                  4:0]             gear_ki,
    input logic [                 14:0]             gear_dwell
);

  localparam int unsigned DEPTH = 3 * LANES;
  localparam int unsigned SHADOW = 4 * LANES;
  localparam int unsigned SLIP_BIT = WORD_W - 1;
  localparam int unsigned CENTRE_BIT = WORD_W - 3;
  // slot layout below the flags: tag, didx, sidx, mu, then the samples of y and x
  localparam int unsigned MU_LO = 2 * 2 * 10;
  localparam int unsigned SIDX_LO = MU_LO + 16;
  localparam int unsigned TAG_LO = SIDX_LO + 4 + 8;
  localparam int unsigned KEY_W = 16 + 4 + 16;

  if (WORD_W != TAG_LO + 16 + 4) begin : g_layout
    $error("slot layout differs from the one the checker decodes");
  end

  function automatic logic rises(input logic [KEY_W-1:0] prev_key,
                                 input logic [KEY_W-1:0] next_key);
    logic [KEY_W-1:0] step;
    step = next_key - prev_key;
    return step != '0 && !step[KEY_W-1];
  endfunction

  logic [WORD_W-1:0] shadow[SHADOW];
  int unsigned shadow_count;
  logic [LANES-1:0][WORD_W-1:0] expected;
  longint unsigned slip_dropped;
  logic ordered;
  logic later_slip;
  logic [KEY_W-1:0] key[LANES];
  logic [KEY_W-1:0] last_key;
  logic last_key_valid;
  logic keys_rise;

  // shadow queue of the repacker
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_count <= 0;
    end else if (flush) begin
      shadow_count <= 0;
    end else if (beat_en) begin
      logic [WORD_W-1:0] merged[SHADOW+LANES+1];
      int unsigned total;
      total = shadow_count;
      for (int i = 0; i < SHADOW; i++) merged[i] = shadow[i];
      for (int i = 0; i <= LANES; i++) begin
        if (i < int'(repack_count) && total < SHADOW) begin
          merged[total] = repack_in[i];
          total++;
        end
      end
      if (total >= LANES) begin
        for (int i = 0; i < LANES; i++) expected[i] <= merged[i];
        for (int i = 0; i + LANES < SHADOW; i++) shadow[i] <= merged[i+LANES];
        shadow_count <= total - LANES;
      end else begin
        for (int i = 0; i < SHADOW; i++) shadow[i] <= merged[i];
        shadow_count <= total;
      end
    end
  end

  // slip gate bookkeeping
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slip_dropped <= 0;
    end else if (flush) begin
      slip_dropped <= 0;
    end else if (beat_en) begin
      if (gate_slip_drop) slip_dropped <= slip_dropped + longint'(gate_drop_cnt);
    end
  end

  // every sample has a distinct position (tag, sidx, mu) that rises along the stream,
  // so a rising key through each beat and across beats rules out duplicates and reorders
  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      key[i] = {repack_out[i][TAG_LO+:16], repack_out[i][SIDX_LO+:4], repack_out[i][MU_LO+:16]};
    end
    keys_rise = 1'b1;
    for (int i = 1; i < LANES; i++) begin
      if (!rises(key[i-1], key[i])) keys_rise = 1'b0;
    end
    if (last_key_valid && !rises(last_key, key[0])) keys_rise = 1'b0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_key_valid <= 1'b0;
    end else if (flush) begin
      last_key_valid <= 1'b0;
    end else if (repack_valid) begin
      last_key <= key[LANES-1];
      last_key_valid <= 1'b1;
    end
  end

  always_comb begin
    later_slip = 1'b0;
    for (int i = 1; i < LANES; i++) later_slip = later_slip | repack_out[i][SLIP_BIT];
  end

  // positions rise within a window
  always_comb begin
    ordered = 1'b1;
    for (int k = 1; k < OUTS; k++) begin
      if (k < int'(pos_count) && {pos_base[k], pos_mu[k]} <= {pos_base[k-1], pos_mu[k-1]}) begin
        ordered = 1'b0;
      end
    end
  end

  a_positions_increase :
  assert property (@(posedge clk) disable iff (!rst_n) repack_valid |-> keys_rise);

  a_repack_order :
  assert property (@(posedge clk) disable iff (!rst_n) repack_valid |-> repack_out == expected);

  a_repack_fill :
  assert property (@(posedge clk) disable iff (!rst_n) int'(repack_fill) == int'(shadow_count));

  a_repack_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_en |-> int'(repack_fill) + int'(repack_count) <= DEPTH);

  a_slip_only_first :
  assert property (@(posedge clk) disable iff (!rst_n) repack_valid |-> !later_slip);

  a_centre_first :
  assert property (@(posedge clk) disable iff (!rst_n) repack_valid |-> repack_out[0][CENTRE_BIT]);

  a_slip_sixteen :
  assert property (@(posedge clk) disable iff (!rst_n)
      gate_remaining == '0 |-> slip_dropped == 64'(LANES) * 64'(gate_slip_count));

  a_out_after_in :
  assert property (@(posedge clk) disable iff (!rst_n) tr_eq_valid |-> $past(pol_tr_valid));

  a_positions_rise :
  assert property (@(posedge clk) disable iff (!rst_n) pos_live |-> ordered);

  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) pos_live |-> pos_count <= 5'(OUTS));

  a_advance_range :
  assert property (@(posedge clk) disable iff (!rst_n) nco_advance <= 36'(17) << 31);

  // gear steps
  logic [ 5:0] dwell_log2;
  logic [14:0] dwell_limit;

  assign dwell_log2  = (6'(gear_ki) + 6'd1) >> 1;
  assign dwell_limit = dwell_log2 > 6'd2 ? 15'(1) << (dwell_log2 - 6'd2) : 15'd1;

  a_gear_dwell_range :
  assert property (@(posedge clk) disable iff (!rst_n) gear_dwell <= dwell_limit);

  a_gear_held_in_dwell :
  assert property (@(posedge clk) disable iff (!rst_n) gear_dwell > 15'(1) |-> $stable(
      {gear_kp, gear_ki}
  ));

endmodule

bind nsy_tr nsy_tr_chk #(
    .LANES (T2_PER_BEAT),
    .WORD_W($bits(slot_t))
) u_tr_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .beat_en        (core_en),
    .flush          (flush),
    .pol_tr_valid   (pol_tr_valid),
    .tr_eq_valid    (tr_eq_valid),
    .repack_count   (gate_repack_count),
    .repack_in      (repack_in_word),
    .repack_valid   (repack_out_valid),
    .repack_out     (repack_out_word),
    .repack_fill    (repack_fill),
    .gate_slip_drop (u_gate.slip_drop),
    .gate_drop_cnt  (u_gate.drop_cnt),
    .gate_remaining (u_gate.remaining),
    .gate_slip_count(gate_sts_slip_count),
    .pos_live       (pos_live_p3),
    .pos_count      (pos_count_p3),
    .pos_base       (pos_base_p3),
    .pos_mu         (pos_mu_p3),
    .nco_advance    (loop_pos_advance),
    .gear_kp        (u_loop.gear_kp_l1),
    .gear_ki        (u_loop.gear_ki_l1),
    .gear_dwell     (u_loop.dwell_count_l1)
);
