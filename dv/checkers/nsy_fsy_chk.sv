module nsy_fsy_chk
  import nsy_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic                      flush,
    input logic                      beat_en,
    input logic                      step_en,
    input fsy_state_e                state_q,
    input logic                      detect,
    input logic                      fire,
    input logic         [       2:0] fire_lane,
    input logic signed  [       5:0] delta,
    input logic                      dly_fly_slip,
    input logic                      dly_fly_slip_next,
    input logic         [FLEN_W-1:0] frame_len,
    input frm_side_t                 tag,
    input fsy_cpe_amb_t              fsy_cpe_amb,
    input eq_map_t                   fsy_eq_map
);

  // symbol index of every frame start outside search
  longint step_count_q;
  longint last_start_q;
  logic   last_valid_q;
  logic   disturbed_q;
  longint start_index;
  logic   spacing_ok;

  assign start_index = 64'(8) * (step_count_q - 64'(1)) + 64'(fire_lane);
  assign spacing_ok = !last_valid_q || disturbed_q ||
      (start_index - last_start_q == 64'(frame_len));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_count_q <= '0;
      last_start_q <= '0;
      last_valid_q <= 1'b0;
      disturbed_q  <= 1'b0;
    end else if (flush) begin
      step_count_q <= '0;
      last_start_q <= '0;
      last_valid_q <= 1'b0;
      disturbed_q  <= 1'b0;
    end else if (step_en) begin
      step_count_q <= step_count_q + 64'(1);
      if (detect || state_q == FSY_SEARCH) begin
        last_valid_q <= 1'b0;
        disturbed_q  <= 1'b0;
      end else if (fire) begin
        last_start_q <= start_index;
        last_valid_q <= 1'b1;
        disturbed_q  <= (delta != 0) || dly_fly_slip_next;
      end else if ((delta != 0) || dly_fly_slip_next) begin
        disturbed_q <= 1'b1;
      end
    end
  end

  // verilator lint_off SYNCASYNCNET
  // the assertions sample the asynchronous reset synchronously in disable iff

  // the flywheel wraps once per frame length
  a_wrap_spacing :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      step_en && fire && !detect && state_q != FSY_SEARCH |-> spacing_ok);

  // positions stay inside the frame
  a_pos_in_frame :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      step_en && state_q != FSY_SEARCH |-> 19'(tag.pos) < frame_len);

  // search tags nothing
  a_search_idle :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      step_en && state_q == FSY_SEARCH && !detect |-> tag.cls == '0);

  // hand-over pulses last one beat
  a_amb_one_beat :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      beat_en && fsy_cpe_amb.valid |=> !fsy_cpe_amb.valid);

  a_map_one_beat :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
      beat_en && fsy_eq_map.valid |=> !fsy_eq_map.valid);

  // state moves only on steps
  a_state_on_step :
  assert property (@(posedge clk) disable iff (!rst_n || flush) !step_en |=> $stable(state_q));

  // verilator lint_on SYNCASYNCNET

  logic unused_ok;
  assign unused_ok = dly_fly_slip;

endmodule

bind nsy_fsy_fly nsy_fsy_chk u_nsy_fsy_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .flush            (flush),
    .beat_en          (beat_en),
    .step_en          (step_en),
    .state_q          (state_q),
    .detect           (detect),
    .fire             (fire),
    .fire_lane        (fire_lane),
    .delta            (delta),
    .dly_fly_slip     (dly_fly_slip),
    .dly_fly_slip_next(dly_fly_slip_next),
    .frame_len        (frame_len),
    .tag              (tag),
    .fsy_cpe_amb      (fsy_cpe_amb),
    .fsy_eq_map       (fsy_eq_map)
);
