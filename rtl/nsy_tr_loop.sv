module nsy_tr_loop
  import nsy_pkg::*;
#(
    parameter int unsigned ERR_W = 27
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    beat_en,
    input  logic                    flush,
    input  logic        [NCO_W-1:0] cfg_step_nominal,
    input  logic        [      4:0] cfg_kp_acq,
    input  logic        [      4:0] cfg_ki_acq,
    input  logic        [      4:0] cfg_kp_trk,
    input  logic        [      4:0] cfg_ki_trk,
    input  logic                    ctl_track,
    input  logic                    ctl_holdover,
    input  logic                    win_live,
    input  logic signed [ERR_W-1:0] ted_loop_error,
    input  logic                    ted_loop_fade,
    input  logic        [TAG_W-1:0] ted_loop_tag,
    input  logic                    long_loop_usable,
    input  logic        [NCO_W-1:0] long_loop_step,
    output logic        [NCO_W-1:0] loop_pos_neg_phase,
    output logic        [NCO_W+3:0] loop_pos_advance,
    output logic                    loop_long_qualify,
    output logic        [TAG_W-1:0] loop_long_tag,
    output logic        [NCO_W-1:0] loop_sts_step,
    output logic        [     15:0] loop_sts_ted_power
);

  localparam int unsigned INT_W = 26;
  localparam int unsigned PROP_W = 30;
  localparam int unsigned SCALED_W = ERR_W + 16;
  localparam int unsigned SUM_W = NCO_W + 6;
  localparam int unsigned DELTA_W = INT_W + 2;
  localparam logic signed [INT_W-1:0] INT_MAX = INT_W'((1 << (INT_W - 1)) - 1);
  localparam logic [NCO_W+3:0] ADVANCE_MAX = (NCO_W + 4)'(17) << (NCO_W - 1);
  localparam int unsigned SHIFT_W = 5;
  localparam int unsigned DWELL_W = 15;

  logic signed [SCALED_W-1:0] scaled;
  logic signed [PROP_W-1:0] prop, prop_l1;
  logic signed [DELTA_W-1:0] delta, delta_l1;
  logic hold_l1, hold_prev_l1;

  logic [SHIFT_W-1:0] gear_kp, gear_ki, gear_kp_l1, gear_ki_l1;
  logic [SHIFT_W-1:0] step_kp, step_ki;
  logic [SHIFT_W:0] dwell_log2;
  logic [DWELL_W-1:0] dwell_end, dwell_count, dwell_count_l1;
  logic gear_step, gear_done, gear_settled, dwell_hold;
  logic qualify_l1, qualify_l2;
  logic [TAG_W-1:0] tag_l1, tag_l2;

  logic signed [INT_W-1:0] integ_l2;
  logic signed [PROP_W-1:0] prop_l2;
  logic signed [DELTA_W:0] integ_sum;
  logic signed [INT_W-1:0] integ_next;
  logic signed [NCO_W:0] load_diff;

  logic signed [SUM_W-1:0] advance_sum;

  logic [16:0] ted_abs;
  logic [15:0] ted_level;
  logic signed [17:0] ted_diff;
  logic signed [17:0] ted_step;

  function automatic logic signed [SCALED_W-1:0] round_shift(
      input logic signed [SCALED_W-1:0] value, input logic [4:0] shift);
    logic signed [SCALED_W:0] biased;
    if (shift == 5'd0) return value;
    biased = (SCALED_W + 1)'(value) + ((SCALED_W + 1)'(1) << (shift - 5'd1));
    return SCALED_W'(biased >>> shift);
  endfunction

  function automatic logic signed [SCALED_W-1:0] clip(input logic signed [SCALED_W-1:0] value,
                                                      input int unsigned width);
    logic signed [SCALED_W-1:0] limit;
    limit = (SCALED_W'(1) <<< (width - 1)) - SCALED_W'(1);
    if (value > limit) return limit;
    if (value < -limit) return -limit;
    return value;
  endfunction

  function automatic logic [SHIFT_W-1:0] toward(input logic [SHIFT_W-1:0] value,
                                                input logic [SHIFT_W-1:0] target,
                                                input logic [SHIFT_W-1:0] stride);
    if (value < target) begin
      return (target - value <= stride) ? target : value + stride;
    end
    if (value > target) begin
      return (value - target <= stride) ? target : value - stride;
    end
    return value;
  endfunction

  // gear steps
  assign dwell_log2 = ((SHIFT_W + 1)'(gear_ki_l1) + (SHIFT_W + 1)'(1)) >> 1;
  assign dwell_end = dwell_log2 > (SHIFT_W + 1)'(2) ? DWELL_W'(1) << (dwell_log2 - (SHIFT_W + 1)'(2)) :
      DWELL_W'(1);
  assign gear_step = dwell_count_l1 == dwell_end;
  assign gear_settled = (gear_kp_l1 == cfg_kp_trk) && (gear_ki_l1 == cfg_ki_trk);
  // the dwell waits while the loop is open
  assign dwell_hold = ctl_holdover || ted_loop_fade;
  assign step_kp = toward(gear_kp_l1, cfg_kp_trk, SHIFT_W'(1));
  assign step_ki = toward(gear_ki_l1, cfg_ki_trk, SHIFT_W'(2));
  assign gear_done = (step_kp == cfg_kp_trk) && (step_ki == cfg_ki_trk);

  always_comb begin
    if (!ctl_track) begin
      gear_kp = cfg_kp_acq;
      gear_ki = cfg_ki_acq;
      dwell_count = '0;
    end else if (gear_step) begin
      gear_kp = step_kp;
      gear_ki = step_ki;
      dwell_count = gear_done ? '0 : DWELL_W'(1);
    end else begin
      gear_kp = gear_kp_l1;
      gear_ki = gear_ki_l1;
      if (gear_settled) begin
        dwell_count = '0;
      end else if (dwell_hold) begin
        dwell_count = dwell_count_l1;
      end else begin
        dwell_count = dwell_count_l1 + DWELL_W'(1);
      end
    end
  end

  assign scaled = SCALED_W'(ted_loop_error) <<< 16;

  always_comb begin
    prop  = PROP_W'(clip(round_shift(scaled, gear_kp), PROP_W));
    // a clipped increment saturates the integrator exactly as the full one would
    delta = DELTA_W'(clip(round_shift(scaled, gear_ki), DELTA_W));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prop_l1 <= '0;
      delta_l1 <= '0;
      gear_kp_l1 <= '0;
      gear_ki_l1 <= '0;
      dwell_count_l1 <= '0;
      hold_l1 <= 1'b0;
      hold_prev_l1 <= 1'b0;
      qualify_l1 <= 1'b0;
      tag_l1 <= '0;
    end else if (flush) begin
      prop_l1 <= '0;
      delta_l1 <= '0;
      gear_kp_l1 <= '0;
      gear_ki_l1 <= '0;
      dwell_count_l1 <= '0;
      hold_l1 <= 1'b0;
      hold_prev_l1 <= 1'b0;
      qualify_l1 <= 1'b0;
      tag_l1 <= '0;
    end else if (beat_en) begin
      prop_l1 <= prop;
      delta_l1 <= delta;
      gear_kp_l1 <= gear_kp;
      gear_ki_l1 <= gear_ki;
      dwell_count_l1 <= dwell_count;
      hold_l1 <= ctl_holdover;
      hold_prev_l1 <= hold_l1;
      qualify_l1 <= ctl_track && !ctl_holdover && !ted_loop_fade;
      tag_l1 <= ted_loop_tag;
    end
  end

  // integrator
  assign integ_sum = (DELTA_W + 1)'(integ_l2) + (DELTA_W + 1)'(delta_l1);
  assign load_diff = $signed({1'b0, long_loop_step}) - $signed({1'b0, cfg_step_nominal});

  always_comb begin
    if (hold_l1 && !hold_prev_l1 && long_loop_usable) begin
      if (load_diff > (NCO_W + 1)'(INT_MAX)) begin
        integ_next = INT_MAX;
      end else if (load_diff < -(NCO_W + 1)'(INT_MAX)) begin
        integ_next = -INT_MAX;
      end else begin
        integ_next = INT_W'(load_diff);
      end
    end else if (hold_l1) begin
      integ_next = integ_l2;
    end else if (integ_sum > (DELTA_W + 1)'(INT_MAX)) begin
      integ_next = INT_MAX;
    end else if (integ_sum < -(DELTA_W + 1)'(INT_MAX)) begin
      integ_next = -INT_MAX;
    end else begin
      integ_next = INT_W'(integ_sum);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      integ_l2 <= '0;
      prop_l2 <= '0;
      qualify_l2 <= 1'b0;
      tag_l2 <= '0;
    end else if (flush) begin
      integ_l2 <= '0;
      prop_l2 <= '0;
      qualify_l2 <= 1'b0;
      tag_l2 <= '0;
    end else if (beat_en) begin
      integ_l2 <= integ_next;
      prop_l2 <= hold_l1 ? '0 : prop_l1;
      qualify_l2 <= qualify_l1;
      tag_l2 <= tag_l1;
    end
  end

  // advance per window
  assign advance_sum = ($signed(
      {6'b0, cfg_step_nominal}
  ) <<< 4) + (SUM_W'(integ_l2) <<< 4) + SUM_W'(prop_l2);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_pos_advance <= '0;
      loop_long_qualify <= 1'b0;
      loop_long_tag <= '0;
      loop_sts_step <= '0;
    end else if (flush) begin
      loop_pos_advance <= '0;
      loop_long_qualify <= 1'b0;
      loop_long_tag <= '0;
      loop_sts_step <= '0;
    end else if (beat_en) begin
      if (advance_sum < 0) begin
        loop_pos_advance <= '0;
      end else if (advance_sum > $signed(SUM_W'(ADVANCE_MAX))) begin
        loop_pos_advance <= ADVANCE_MAX;
      end else begin
        loop_pos_advance <= (NCO_W + 4)'(advance_sum);
      end
      loop_long_qualify <= qualify_l2;
      loop_long_tag <= tag_l2;
      loop_sts_step <= cfg_step_nominal + NCO_W'(integ_l2);
    end
  end

  // nco, one add per beat
  // the register holds the negated phase, so the distance to the next crossing
  // is its low bits and the position stage needs no negation.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_pos_neg_phase <= '0;
    end else if (flush) begin
      loop_pos_neg_phase <= '0;
    end else if (beat_en && win_live) begin
      loop_pos_neg_phase <= loop_pos_neg_phase - loop_pos_advance[NCO_W-1:0];
    end
  end

  // detector level
  assign ted_abs = ted_loop_error < 0 ? 17'(-(ERR_W + 1)'(ted_loop_error) >> 10) :
      17'(ted_loop_error >>> 10);
  assign ted_level = ted_abs > 17'hffff ? 16'hffff : ted_abs[15:0];
  assign ted_diff = $signed({2'b00, ted_level}) - $signed({2'b00, loop_sts_ted_power}) + 18'sd8;
  assign ted_step = ted_diff >>> 4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loop_sts_ted_power <= '0;
    end else if (flush) begin
      loop_sts_ted_power <= '0;
    end else if (beat_en && !ted_loop_fade) begin
      loop_sts_ted_power <= 16'($signed({2'b00, loop_sts_ted_power}) + ted_step);
    end
  end

endmodule
