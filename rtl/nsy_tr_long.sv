module nsy_tr_long
  import nsy_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
    input  logic             beat_en,
    input  logic             flush,
    input  logic [      4:0] cfg_lw_shift,
    input  logic             fade_active,
    input  logic [TAG_W-1:0] fade_onset,
    input  logic [NCO_W+3:0] loop_long_advance,
    input  logic             loop_long_qualify,
    input  logic [TAG_W-1:0] loop_long_tag,
    output logic             long_loop_usable,
    output logic [NCO_W-1:0] long_loop_step,
    output logic             long_sts_valid,
    output logic [NCO_W-1:0] long_sts_step
);

  localparam int unsigned LW_MIN = 10;
  localparam int unsigned LW_MAX = 20;
  localparam int unsigned ACC_W = NCO_W + 4 + LW_MAX + 1;

  logic [4:0] lw;
  logic [ACC_W-1:0] preset;
  logic [ACC_W-1:0] acc, acc_sum;
  logic [LW_MAX:0] count;
  logic window_done;

  logic done_q;
  logic [ACC_W-1:0] done_sum_q;
  logic [TAG_W-1:0] done_tag_q;

  logic recent_valid, older_valid;
  logic [NCO_W-1:0] recent_step, older_step;
  logic [TAG_W-1:0] recent_tag, older_tag;
  logic recent_usable, older_usable;

  always_comb begin
    lw = cfg_lw_shift;
    if (lw < 5'(LW_MIN)) lw = 5'(LW_MIN);
    if (lw > 5'(LW_MAX)) lw = 5'(LW_MAX);
  end

  assign preset = ACC_W'(1) << (lw + 5'd3);
  assign acc_sum = acc + ACC_W'(loop_long_advance);
  assign window_done = (count + 1'b1) == ((LW_MAX + 1)'(1) << lw);

  // window accumulation
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc <= '0;
      count <= '0;
      done_q <= 1'b0;
      done_tag_q <= '0;
    end else if (flush) begin
      acc <= '0;
      count <= '0;
      done_q <= 1'b0;
      done_tag_q <= '0;
    end else if (beat_en) begin
      done_q <= 1'b0;
      if (!loop_long_qualify || window_done) begin
        acc   <= preset;
        count <= '0;
      end else begin
        acc   <= acc_sum;
        count <= count + 1'b1;
      end
      if (loop_long_qualify && window_done) begin
        done_q <= 1'b1;
        done_tag_q <= loop_long_tag;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (beat_en) begin
      done_sum_q <= acc_sum;
    end
  end

  // two newest results
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      recent_valid <= 1'b0;
      older_valid <= 1'b0;
      recent_step <= '0;
      older_step <= '0;
      recent_tag <= '0;
      older_tag <= '0;
    end else if (flush) begin
      recent_valid <= 1'b0;
      older_valid <= 1'b0;
      recent_step <= '0;
      older_step <= '0;
      recent_tag <= '0;
      older_tag <= '0;
    end else if (beat_en && done_q) begin
      older_valid <= recent_valid;
      older_step <= recent_step;
      older_tag <= recent_tag;
      recent_valid <= 1'b1;
      recent_step <= NCO_W'(done_sum_q >> (lw + 5'd4));
      recent_tag <= done_tag_q;
    end
  end

  // newest result measured before the fade onset
  assign recent_usable = recent_valid && !(fade_active && tag_after(recent_tag, fade_onset));
  assign older_usable = older_valid && !(fade_active && tag_after(older_tag, fade_onset));
  assign long_loop_usable = recent_usable || older_usable;
  assign long_loop_step = recent_usable ? recent_step : older_step;

  assign long_sts_valid = recent_valid;
  assign long_sts_step = recent_step;

endmodule
