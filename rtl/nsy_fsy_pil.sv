module nsy_fsy_pil
  import nsy_pkg::*;
#(
    localparam int unsigned SUM_W = 5
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           flush,
    input  logic                           step_en,
    input  logic                           qpsk,
    input  logic                           fly_pil_arm_ok,
    input  logic                           fly_pil_kill,
    input  logic                           fly_pil_present,
    input  logic        [             2:0] fly_pil_lane,
    input  logic                           fly_pil_bit,
    input  cplx_t                          dly_pil_x_prev,
    input  cplx_t       [SYM_PER_BEAT-1:0] dly_pil_x_cur,
    input  cplx_t                          dly_pil_x_next,
    output logic                           pil_fly_valid,
    output logic signed [             1:0] pil_fly_delta,
    output logic                           pil_rep_hold
);

  logic kill;
  logic pil_busy_q;

  assign kill = fly_pil_kill;

  // s6 arming and pilot lane
  logic pil_arm;
  logic pil7_arm_q;
  logic pil7_present_q;
  logic [2:0] pil7_lane_q;
  logic pil7_bit_q;
  logic pil7_busy_q;

  assign pil_arm = fly_pil_arm_ok && !pil_busy_q && !kill;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pil_busy_q <= 1'b0;
      pil7_arm_q <= 1'b0;
      pil7_present_q <= 1'b0;
      pil7_busy_q <= 1'b0;
    end else if (flush) begin
      pil_busy_q <= 1'b0;
      pil7_arm_q <= 1'b0;
      pil7_present_q <= 1'b0;
      pil7_busy_q <= 1'b0;
    end else if (step_en) begin
      pil7_busy_q <= pil_arm || (pil_busy_q && !kill);
      if (kill) begin
        pil_busy_q <= 1'b0;
      end else if (pil_arm) begin
        pil_busy_q <= 1'b1;
      end else if (pil_fly_valid) begin
        pil_busy_q <= 1'b0;
      end
      pil7_arm_q <= pil_arm;
      pil7_present_q <= !kill && fly_pil_present;
    end
  end

  always_ff @(posedge clk) begin
    if (step_en) begin
      pil7_lane_q <= fly_pil_lane;
      pil7_bit_q  <= fly_pil_bit;
    end
  end

  // s7 sign agreement at offsets -1, 0, +1
  cplx_t [SYM_PER_BEAT+1:0] pil_window;
  logic [2:0] match_re;
  logic [2:0] match_im;
  logic [2:0] part_late;
  logic pil8_arm_q;
  logic pil8_present_q;
  logic [2:0] pil8_match_re_q;
  logic [2:0] pil8_match_im_q;
  logic [2:0] pil8_part_late_q;

  always_comb begin
    pil_window[0] = dly_pil_x_prev;
    for (int i = 0; i < SYM_PER_BEAT; i++) begin
      pil_window[i+1] = dly_pil_x_cur[i];
    end
    pil_window[SYM_PER_BEAT+1] = dly_pil_x_next;
    for (int o = 0; o < 3; o++) begin
      match_re[o] = !(pil_window[int'(pil7_lane_q)+o].re[SYM_W-1] ^ pil7_bit_q);
      match_im[o] = !(pil_window[int'(pil7_lane_q)+o].im[SYM_W-1] ^ pil7_bit_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pil8_arm_q <= 1'b0;
      pil8_present_q <= 1'b0;
    end else if (flush) begin
      pil8_arm_q <= 1'b0;
      pil8_present_q <= 1'b0;
    end else if (step_en) begin
      pil8_arm_q <= pil7_arm_q && !kill;
      pil8_present_q <= pil7_present_q && !kill;
    end
  end

  always_ff @(posedge clk) begin
    if (step_en) begin
      pil8_match_re_q  <= match_re;
      pil8_match_im_q  <= match_im;
      pil8_part_late_q <= part_late;
    end
  end

  // s8 accumulation over 8 pilots, apart before and after the resolution
  logic pil_acc_on_q;
  logic [3:0] pil_count_q;
  logic signed [SUM_W-1:0] pil_sum_re_q[2][3];
  logic signed [SUM_W-1:0] pil_sum_im_q[2][3];
  logic pil_done_q;
  logic pil_on;
  logic [3:0] pil_count;
  logic signed [SUM_W-1:0] pil_sum_re[2][3];
  logic signed [SUM_W-1:0] pil_sum_im[2][3];

  always_comb begin
    pil_on = pil_acc_on_q || pil8_arm_q;
    pil_count = pil8_arm_q ? 4'd0 : pil_count_q;
    for (int part = 0; part < 2; part++) begin
      for (int o = 0; o < 3; o++) begin
        pil_sum_re[part][o] = pil8_arm_q ? SUM_W'(0) : pil_sum_re_q[part][o];
        pil_sum_im[part][o] = pil8_arm_q ? SUM_W'(0) : pil_sum_im_q[part][o];
      end
    end
    if (pil_on && pil8_present_q) begin
      pil_count = pil_count + 4'd1;
      for (int o = 0; o < 3; o++) begin
        pil_sum_re[pil8_part_late_q[o]][o] = pil_sum_re[pil8_part_late_q[o]][o] +
            (pil8_match_re_q[o] ? SUM_W'(1) : -SUM_W'(1));
        pil_sum_im[pil8_part_late_q[o]][o] = pil_sum_im[pil8_part_late_q[o]][o] +
            (pil8_match_im_q[o] ? SUM_W'(1) : -SUM_W'(1));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pil_acc_on_q <= 1'b0;
      pil_count_q  <= '0;
      pil_done_q   <= 1'b0;
      pil_sum_re_q <= '{default: '0};
      pil_sum_im_q <= '{default: '0};
    end else if (flush) begin
      pil_acc_on_q <= 1'b0;
      pil_count_q  <= '0;
      pil_done_q   <= 1'b0;
      pil_sum_re_q <= '{default: '0};
      pil_sum_im_q <= '{default: '0};
    end else if (step_en) begin
      if (kill) begin
        pil_acc_on_q <= 1'b0;
        pil_done_q   <= 1'b0;
      end else begin
        pil_done_q   <= pil_on && (pil_count == 4'd8);
        pil_acc_on_q <= pil_on && (pil_count != 4'd8);
        pil_count_q  <= pil_count;
        pil_sum_re_q <= pil_sum_re;
        pil_sum_im_q <= pil_sum_im;
      end
    end
  end

  // magnitudes of both parts, so that a turn between them leaves the metric
  function automatic logic [SUM_W:0] check_metric(
      input logic signed [SUM_W-1:0] re_early, input logic signed [SUM_W-1:0] re_late,
      input logic signed [SUM_W-1:0] im_early, input logic signed [SUM_W-1:0] im_late,
      input logic qpsk_mode);
    logic [SUM_W-1:0] mag[4];
    mag[0] = (re_early < 0) ? SUM_W'(-re_early) : SUM_W'(re_early);
    mag[1] = (re_late < 0) ? SUM_W'(-re_late) : SUM_W'(re_late);
    mag[2] = (im_early < 0) ? SUM_W'(-im_early) : SUM_W'(im_early);
    mag[3] = (im_late < 0) ? SUM_W'(-im_late) : SUM_W'(im_late);
    return qpsk_mode ? (SUM_W + 1)'(mag[0]) + (SUM_W + 1)'(mag[1]) + (SUM_W + 1)'(mag[2]) +
        (SUM_W + 1)'(mag[3]) : (SUM_W + 1)'(mag[0]) + (SUM_W + 1)'(mag[1]);
  endfunction

  // report gate, sums up to and including the pilot being reported
  logic gate_counted;
  logic signed [SUM_W-1:0] gate_sum_re[2][3];
  logic signed [SUM_W-1:0] gate_sum_im[2][3];
  logic [2:0][SUM_W:0] gate_metric;

  assign gate_counted = pil7_present_q && (pil7_arm_q || (pil_on && pil_count != 4'd8));

  // beats since the first pilot of the check. nsy_cpe resolves from its report and
  // applies the rotation 12 beats later, so the symbols from then on go to the late part.
  logic pil_first;
  logic [3:0] pil_dist;
  logic [3:0] pil_dist_q;

  assign pil_first = gate_counted && (pil7_arm_q || pil_count == 4'd0);
  assign pil_dist  = pil_first ? 4'd0 : pil_dist_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pil_dist_q <= '0;
    end else if (flush) begin
      pil_dist_q <= '0;
    end else if (step_en) begin
      pil_dist_q <= (pil_dist == 4'd13) ? 4'd13 : pil_dist + 4'd1;
    end
  end

  // a neighbour symbol can lie in the beat before or after the pilot
  always_comb begin
    part_late[0] = (pil7_lane_q == 3'd0) ? (pil_dist >= 4'd13) : (pil_dist >= 4'd12);
    part_late[1] = pil_dist >= 4'd12;
    part_late[2] = (pil7_lane_q == 3'd7) ? (pil_dist >= 4'd11) : (pil_dist >= 4'd12);
  end

  always_comb begin
    for (int part = 0; part < 2; part++) begin
      for (int o = 0; o < 3; o++) begin
        gate_sum_re[part][o] = pil7_arm_q ? SUM_W'(0) : pil_sum_re[part][o];
        gate_sum_im[part][o] = pil7_arm_q ? SUM_W'(0) : pil_sum_im[part][o];
      end
    end
    if (gate_counted) begin
      for (int o = 0; o < 3; o++) begin
        gate_sum_re[part_late[o]][o] = gate_sum_re[part_late[o]][o] + (match_re[o] ? SUM_W'(1) : -SUM_W'(1));
        gate_sum_im[part_late[o]][o] = gate_sum_im[part_late[o]][o] + (match_im[o] ? SUM_W'(1) : -SUM_W'(1));
      end
    end
    for (int o = 0; o < 3; o++) begin
      gate_metric[o] = check_metric(gate_sum_re[0][o], gate_sum_re[1][o], gate_sum_im[0][o],
                                    gate_sum_im[1][o], qpsk);
    end
  end

  // a neighbour offset ahead withholds the report, a tie lets it through
  assign pil_rep_hold = pil7_busy_q &&
      ((gate_metric[0] > gate_metric[1]) || (gate_metric[2] > gate_metric[1]));

  // s9 offset decision
  logic [2:0][SUM_W:0] pil_metric;

  always_comb begin
    for (int o = 0; o < 3; o++) begin
      pil_metric[o] = check_metric(pil_sum_re_q[0][o], pil_sum_re_q[1][o], pil_sum_im_q[0][o],
                                   pil_sum_im_q[1][o], qpsk);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pil_fly_valid <= 1'b0;
      pil_fly_delta <= '0;
    end else if (flush) begin
      pil_fly_valid <= 1'b0;
      pil_fly_delta <= '0;
    end else if (step_en) begin
      if (kill) begin
        pil_fly_valid <= 1'b0;
        pil_fly_delta <= '0;
      end else begin
        logic late;
        logic [SUM_W:0] best;
        late = pil_metric[2] > pil_metric[0];
        best = late ? pil_metric[2] : pil_metric[0];
        pil_fly_valid <= pil_done_q;
        if (pil_done_q && best > pil_metric[1] &&
            best >= (qpsk ? (SUM_W + 1)'(14) : (SUM_W + 1)'(8))) begin
          pil_fly_delta <= late ? -2'sd1 : 2'sd1;
        end else begin
          pil_fly_delta <= '0;
        end
      end
    end
  end

endmodule
