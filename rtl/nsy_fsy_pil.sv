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
  logic pil8_arm_q;
  logic pil8_present_q;
  logic [2:0] pil8_match_re_q;
  logic [2:0] pil8_match_im_q;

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
      pil8_match_re_q <= match_re;
      pil8_match_im_q <= match_im;
    end
  end

  // s8 accumulation over 8 pilots
  logic pil_acc_on_q;
  logic [3:0] pil_count_q;
  logic signed [SUM_W-1:0] pil_sum_re_q[3];
  logic signed [SUM_W-1:0] pil_sum_im_q[3];
  logic pil_done_q;
  logic pil_on;
  logic [3:0] pil_count;
  logic signed [SUM_W-1:0] pil_sum_re[3];
  logic signed [SUM_W-1:0] pil_sum_im[3];

  always_comb begin
    pil_on = pil_acc_on_q || pil8_arm_q;
    pil_count = pil8_arm_q ? 4'd0 : pil_count_q;
    for (int o = 0; o < 3; o++) begin
      pil_sum_re[o] = pil8_arm_q ? SUM_W'(0) : pil_sum_re_q[o];
      pil_sum_im[o] = pil8_arm_q ? SUM_W'(0) : pil_sum_im_q[o];
    end
    if (pil_on && pil8_present_q) begin
      pil_count = pil_count + 4'd1;
      for (int o = 0; o < 3; o++) begin
        pil_sum_re[o] = pil_sum_re[o] + (pil8_match_re_q[o] ? SUM_W'(1) : -SUM_W'(1));
        pil_sum_im[o] = pil_sum_im[o] + (pil8_match_im_q[o] ? SUM_W'(1) : -SUM_W'(1));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pil_acc_on_q <= 1'b0;
      pil_count_q  <= '0;
      pil_done_q   <= 1'b0;
      for (int o = 0; o < 3; o++) begin
        pil_sum_re_q[o] <= '0;
        pil_sum_im_q[o] <= '0;
      end
    end else if (flush) begin
      pil_acc_on_q <= 1'b0;
      pil_count_q  <= '0;
      pil_done_q   <= 1'b0;
      for (int o = 0; o < 3; o++) begin
        pil_sum_re_q[o] <= '0;
        pil_sum_im_q[o] <= '0;
      end
    end else if (step_en) begin
      if (kill) begin
        pil_acc_on_q <= 1'b0;
        pil_done_q   <= 1'b0;
      end else begin
        pil_done_q   <= pil_on && (pil_count == 4'd8);
        pil_acc_on_q <= pil_on && (pil_count != 4'd8);
        pil_count_q  <= pil_count;
        for (int o = 0; o < 3; o++) begin
          pil_sum_re_q[o] <= pil_sum_re[o];
          pil_sum_im_q[o] <= pil_sum_im[o];
        end
      end
    end
  end

  // report gate, sums up to and including the pilot being reported
  logic gate_counted;
  logic signed [SUM_W-1:0] gate_sum_re[3];
  logic signed [SUM_W-1:0] gate_sum_im[3];
  logic [2:0][SUM_W:0] gate_metric;

  assign gate_counted = pil7_present_q && (pil7_arm_q || (pil_on && pil_count != 4'd8));

  always_comb begin
    for (int o = 0; o < 3; o++) begin
      logic signed [SUM_W:0] wide_re;
      logic signed [SUM_W:0] wide_im;
      logic [SUM_W:0] mag_re;
      logic [SUM_W:0] mag_im;
      gate_sum_re[o] = pil7_arm_q ? SUM_W'(0) : pil_sum_re[o];
      gate_sum_im[o] = pil7_arm_q ? SUM_W'(0) : pil_sum_im[o];
      if (gate_counted) begin
        gate_sum_re[o] = gate_sum_re[o] + (match_re[o] ? SUM_W'(1) : -SUM_W'(1));
        gate_sum_im[o] = gate_sum_im[o] + (match_im[o] ? SUM_W'(1) : -SUM_W'(1));
      end
      wide_re = (SUM_W + 1)'(gate_sum_re[o]);
      wide_im = (SUM_W + 1)'(gate_sum_im[o]);
      mag_re = (wide_re < 0) ? (SUM_W + 1)'(-wide_re) : (SUM_W + 1)'(wide_re);
      mag_im = (wide_im < 0) ? (SUM_W + 1)'(-wide_im) : (SUM_W + 1)'(wide_im);
      gate_metric[o] = qpsk ? mag_re + mag_im : mag_re;
    end
  end

  // a neighbour offset ahead withholds the report, a tie lets it through
  assign pil_rep_hold = pil7_busy_q &&
      ((gate_metric[0] > gate_metric[1]) || (gate_metric[2] > gate_metric[1]));

  // s9 offset decision
  logic [2:0][SUM_W:0] pil_metric;

  always_comb begin
    for (int o = 0; o < 3; o++) begin
      logic signed [SUM_W:0] wide_re;
      logic signed [SUM_W:0] wide_im;
      logic [SUM_W:0] mag_re;
      logic [SUM_W:0] mag_im;
      wide_re = (SUM_W + 1)'(pil_sum_re_q[o]);
      wide_im = (SUM_W + 1)'(pil_sum_im_q[o]);
      mag_re = (wide_re < 0) ? (SUM_W + 1)'(-wide_re) : (SUM_W + 1)'(wide_re);
      mag_im = (wide_im < 0) ? (SUM_W + 1)'(-wide_im) : (SUM_W + 1)'(wide_im);
      pil_metric[o] = qpsk ? mag_re + mag_im : mag_re;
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
            best >= (qpsk ? (SUM_W + 1)'(12) : (SUM_W + 1)'(6))) begin
          pil_fly_delta <= late ? -2'sd1 : 2'sd1;
        end else begin
          pil_fly_delta <= '0;
        end
      end
    end
  end

endmodule
