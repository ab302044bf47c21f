module nsy_pol_lag
  import nsy_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           pol_lag_flush,
    input  logic                           pol_lag_accept,
    input  logic        [             3:0] csr_lag_acc_log2,
    input  logic                           comb_lag_valid,
    input  logic                           comb_lag_fade,
    input  cplx_t       [SMP_PER_BEAT-1:0] comb_lag_z,
    output logic                           lag_sts_valid,
    output logic signed [            31:0] lag_sts_re,
    output logic signed [            31:0] lag_sts_im
);

  localparam int unsigned PROD_W = 2 * SMP_W + 1;
  localparam int unsigned GROUP_W = PROD_W + 2;
  localparam int unsigned BEAT_W = PROD_W + 4;
  localparam int unsigned WIN_W = BEAT_W + 15;
  localparam int unsigned OUT_W = 32;
  localparam int unsigned ACC_LOG2_MIN = 5;

  logic [3:0] acc_log2;
  logic [14:0] win_last;

  logic [3:1] lag_valid_q;
  logic [3:1] lag_fade_q;
  cplx_t prev_last_q;
  logic signed [PROD_W-1:0] prod_re_l1_q[SMP_PER_BEAT];
  logic signed [PROD_W-1:0] prod_im_l1_q[SMP_PER_BEAT];
  logic signed [GROUP_W-1:0] group_re_l2_q[4];
  logic signed [GROUP_W-1:0] group_im_l2_q[4];
  logic signed [BEAT_W-1:0] beat_re_l3_q;
  logic signed [BEAT_W-1:0] beat_im_l3_q;

  logic [14:0] win_count_q;
  logic win_step;
  logic win_first;
  logic signed [WIN_W-1:0] win_re;
  logic signed [WIN_W-1:0] win_im;
  logic signed [WIN_W-1:0] acc_re_q;
  logic signed [WIN_W-1:0] acc_im_q;
  logic signed [WIN_W-1:0] sum_re_q;
  logic signed [WIN_W-1:0] sum_im_q;
  logic win_fade;
  logic acc_fade_q;
  logic sum_fade_q;
  logic sum_done_q;
  logic signed [OUT_W-1:0] out_re_q;
  logic signed [OUT_W-1:0] out_im_q;
  logic out_pulse_q;

  function automatic logic signed [OUT_W-1:0] norm(input logic signed [WIN_W-1:0] value,
                                                   input logic [3:0] shift);
    logic signed [WIN_W-1:0] rounded;
    rounded = (value + (WIN_W'(1) <<< (shift - 4'd1))) >>> shift;
    if (rounded > $signed(WIN_W'(2 ** (OUT_W - 1) - 1))) begin
      return OUT_W'(2 ** (OUT_W - 1) - 1);
    end else if (rounded < -$signed(WIN_W'(2 ** (OUT_W - 1) - 1))) begin
      return -OUT_W'(2 ** (OUT_W - 1) - 1);
    end
    return rounded[OUT_W-1:0];
  endfunction

  assign acc_log2 = (csr_lag_acc_log2 < 4'(ACC_LOG2_MIN)) ? 4'(ACC_LOG2_MIN) : csr_lag_acc_log2;
  assign win_last = 15'((32'd1 << acc_log2) - 32'd1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lag_valid_q <= '0;
      lag_fade_q  <= '0;
      prev_last_q <= '0;
    end else if (pol_lag_flush) begin
      lag_valid_q <= '0;
      lag_fade_q  <= '0;
      prev_last_q <= '0;
    end else if (pol_lag_accept) begin
      lag_valid_q <= {lag_valid_q[2:1], comb_lag_valid};
      lag_fade_q  <= {lag_fade_q[2:1], comb_lag_valid && comb_lag_fade};
      if (comb_lag_valid) begin
        prev_last_q <= comb_lag_z[SMP_PER_BEAT-1];
      end
    end
  end

  // l1, z[s] * conj(z[s-1])
  always_ff @(posedge clk) begin
    if (pol_lag_accept) begin
      for (int smp = 0; smp < SMP_PER_BEAT; smp++) begin
        cplx_t newer;
        cplx_t older;
        newer = comb_lag_z[smp];
        older = (smp == 0) ? prev_last_q : comb_lag_z[(smp+SMP_PER_BEAT-1)%SMP_PER_BEAT];
        prod_re_l1_q[smp] <= PROD_W'(newer.re * older.re) + PROD_W'(newer.im * older.im);
        prod_im_l1_q[smp] <= PROD_W'(newer.im * older.re) - PROD_W'(newer.re * older.im);
      end
    end
  end

  // l2 and l3, beat sums
  always_ff @(posedge clk) begin
    if (pol_lag_accept) begin
      for (int group = 0; group < 4; group++) begin
        group_re_l2_q[group] <= GROUP_W'(prod_re_l1_q[4*group]) + GROUP_W'(prod_re_l1_q[4*group+1])
                              + GROUP_W'(prod_re_l1_q[4*group+2]) + GROUP_W'(prod_re_l1_q[4*group+3]);
        group_im_l2_q[group] <= GROUP_W'(prod_im_l1_q[4*group]) + GROUP_W'(prod_im_l1_q[4*group+1])
                              + GROUP_W'(prod_im_l1_q[4*group+2]) + GROUP_W'(prod_im_l1_q[4*group+3]);
      end
      beat_re_l3_q <= BEAT_W'(group_re_l2_q[0]) + BEAT_W'(group_re_l2_q[1])
                    + BEAT_W'(group_re_l2_q[2]) + BEAT_W'(group_re_l2_q[3]);
      beat_im_l3_q <= BEAT_W'(group_im_l2_q[0]) + BEAT_W'(group_im_l2_q[1])
                    + BEAT_W'(group_im_l2_q[2]) + BEAT_W'(group_im_l2_q[3]);
    end
  end

  // l4, window sums
  assign win_step = pol_lag_accept && lag_valid_q[3];
  assign win_first = (win_count_q == '0);
  assign win_re = (win_first ? '0 : acc_re_q) + WIN_W'(beat_re_l3_q);
  assign win_im = (win_first ? '0 : acc_im_q) + WIN_W'(beat_im_l3_q);
  assign win_fade = (!win_first && acc_fade_q) || lag_fade_q[3];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_count_q <= '0;
      sum_done_q  <= 1'b0;
      acc_fade_q  <= 1'b0;
      sum_fade_q  <= 1'b0;
    end else if (pol_lag_flush) begin
      win_count_q <= '0;
      sum_done_q  <= 1'b0;
      acc_fade_q  <= 1'b0;
      sum_fade_q  <= 1'b0;
    end else if (pol_lag_accept) begin
      sum_done_q <= win_step && (win_count_q == win_last);
      if (win_step) begin
        win_count_q <= (win_count_q == win_last) ? '0 : win_count_q + 1'b1;
        acc_fade_q  <= win_fade;
        if (win_count_q == win_last) begin
          sum_fade_q <= win_fade;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (win_step) begin
      acc_re_q <= win_re;
      acc_im_q <= win_im;
      if (win_count_q == win_last) begin
        sum_re_q <= win_re;
        sum_im_q <= win_im;
      end
    end
  end

  // l5, per-beat value, reset because the status registers show it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_re_q <= '0;
      out_im_q <= '0;
    end else if (pol_lag_accept && sum_done_q) begin
      out_re_q <= norm(sum_re_q, acc_log2);
      out_im_q <= norm(sum_im_q, acc_log2);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_pulse_q <= 1'b0;
    end else if (pol_lag_flush) begin
      out_pulse_q <= 1'b0;
    end else begin
      out_pulse_q <= pol_lag_accept && sum_done_q && !sum_fade_q;
    end
  end

  assign lag_sts_valid = out_pulse_q;
  assign lag_sts_re = out_re_q;
  assign lag_sts_im = out_im_q;

endmodule
