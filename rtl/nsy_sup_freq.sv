module nsy_sup_freq
  import nsy_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         cfe_freq_valid,
    input  logic signed [     NCO_W-1:0] cfe_freq_residual,
    input  logic        [     NCO_W-1:0] tr_freq_step,
    input  logic        [DEC_LOG2_W-1:0] csr_freq_dec_log2,
    input  logic                         seq_freq_hold,
    output logic                         freq_report_valid,
    output logic        [     NCO_W-1:0] freq_report,
    output logic                         freq_report_held
);

  localparam int unsigned HALF_W = NCO_W / 2;
  localparam int unsigned HIGH_W = NCO_W + 3;

  logic take;
  logic seen_q;
  logic [NCO_W-1:0] last_f_q;

  logic v1_q;
  logic signed [NCO_W-1:0] f_s1_q;
  logic [NCO_W-1:0] s_s1_q;
  logic [DEC_LOG2_W-1:0] n_s1_q;

  logic v2_q;
  logic [NCO_W-1:0] pp_ll_s2_q;
  logic signed [NCO_W:0] pp_hl_s2_q;
  logic [NCO_W-1:0] pp_lh_s2_q;
  logic signed [NCO_W:0] pp_hh_s2_q;
  logic [DEC_LOG2_W-1:0] n_s2_q;

  logic v3_q;
  logic [NCO_W-1:0] pp_ll_s3_q;
  logic signed [NCO_W+2:0] mid_s3_q;
  logic signed [NCO_W:0] pp_hh_s3_q;
  logic [DEC_LOG2_W-1:0] n_s3_q;

  logic v4_q;
  logic [1:0] carry_s4_q;
  logic signed [NCO_W+2:0] mid_s4_q;
  logic signed [NCO_W:0] pp_hh_s4_q;
  logic [DEC_LOG2_W-1:0] n_s4_q;

  logic v5_q;
  logic signed [HIGH_W-1:0] high_s5_q;
  logic [DEC_LOG2_W-1:0] n_s5_q;

  // verilator lint_off UNUSEDSIGNAL
  // only the carry of the low word is kept
  logic [NCO_W+1:0] low_sum;
  // verilator lint_on UNUSEDSIGNAL
  logic [NCO_W-1:0] round_low;
  logic [HIGH_W-1:0] round_high;
  logic signed [HIGH_W-1:0] high_sum;
  logic [NCO_W-1:0] report_q;
  logic report_valid_q;
  logic [5:1] measured_q;
  logic held_q;

  // a report for every new residual
  assign take = cfe_freq_valid && (!seen_q || (unsigned'(cfe_freq_residual) != last_f_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen_q   <= 1'b0;
      last_f_q <= '0;
    end else begin
      seen_q <= cfe_freq_valid;
      if (cfe_freq_valid) begin
        last_f_q <= unsigned'(cfe_freq_residual);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v1_q <= 1'b0;
      v2_q <= 1'b0;
      v3_q <= 1'b0;
      v4_q <= 1'b0;
      v5_q <= 1'b0;
      report_valid_q <= 1'b0;
      measured_q <= '0;
    end else begin
      measured_q <= {measured_q[4:1], take && !seq_freq_hold};
      v1_q <= take;
      v2_q <= v1_q;
      v3_q <= v2_q;
      v4_q <= v3_q;
      v5_q <= v4_q;
      report_valid_q <= v5_q;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      f_s1_q <= cfe_freq_residual;
      s_s1_q <= tr_freq_step;
      n_s1_q <= (csr_freq_dec_log2 > DEC_LOG2_W'(DEC_LOG2_MAX)) ? DEC_LOG2_W'(DEC_LOG2_MAX)
          : csr_freq_dec_log2;
    end
  end

  // partial products, signed high half of F
  always_ff @(posedge clk) begin
    if (v1_q) begin
      pp_ll_s2_q <= f_s1_q[HALF_W-1:0] * s_s1_q[HALF_W-1:0];
      pp_hl_s2_q <= (NCO_W + 1)'($signed(
          f_s1_q[NCO_W-1:HALF_W]
      )) * (NCO_W + 1)'($signed(
          {1'b0, s_s1_q[HALF_W-1:0]}
      ));
      pp_lh_s2_q <= f_s1_q[HALF_W-1:0] * s_s1_q[NCO_W-1:HALF_W];
      pp_hh_s2_q <= (NCO_W + 1)'($signed(
          f_s1_q[NCO_W-1:HALF_W]
      )) * (NCO_W + 1)'($signed(
          {1'b0, s_s1_q[NCO_W-1:HALF_W]}
      ));
      n_s2_q <= n_s1_q;
    end
  end

  // middle terms
  always_ff @(posedge clk) begin
    if (v2_q) begin
      pp_ll_s3_q <= pp_ll_s2_q;
      mid_s3_q <= (NCO_W + 3)'(pp_hl_s2_q) + $signed({3'b000, pp_lh_s2_q});
      pp_hh_s3_q <= pp_hh_s2_q;
      n_s3_q <= n_s2_q;
    end
  end

  // low word with rounding, keep only its carry
  assign round_low = (n_s3_q == '0) ? {1'b1, {(NCO_W - 1) {1'b0}}} : '0;
  assign low_sum = {2'b00, pp_ll_s3_q} + {2'b00, mid_s3_q[HALF_W-1:0], {HALF_W{1'b0}}} + {2'b00, round_low};

  always_ff @(posedge clk) begin
    if (v3_q) begin
      carry_s4_q <= low_sum[NCO_W+1:NCO_W];
      mid_s4_q <= mid_s3_q;
      pp_hh_s4_q <= pp_hh_s3_q;
      n_s4_q <= n_s3_q;
    end
  end

  // high word
  assign round_high = (n_s4_q == '0) ? '0 : {{(HIGH_W - 1) {1'b0}}, 1'b1} << (n_s4_q - 1'b1);
  assign high_sum = HIGH_W'(pp_hh_s4_q) + (mid_s4_q >>> HALF_W) + HIGH_W'($signed(
      {1'b0, carry_s4_q}
  )) + signed'(round_high);

  always_ff @(posedge clk) begin
    if (v4_q) begin
      high_s5_q <= high_sum;
      n_s5_q <= n_s4_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_q <= '0;
    end else if (v5_q) begin
      report_q <= unsigned'(NCO_W'(high_s5_q >>> n_s5_q));
    end
  end

  // held until a report measured outside the lock freeze and a flush
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= 1'b1;
    end else if (seq_freq_hold) begin
      held_q <= 1'b1;
    end else if (v5_q && measured_q[5]) begin
      held_q <= 1'b0;
    end
  end

  assign freq_report_held = held_q;
  assign freq_report_valid = report_valid_q;
  assign freq_report = report_q;

endmodule
