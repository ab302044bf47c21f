module nsy_sup_sweep
  import nsy_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    seq_sweep_clear,
    input  logic                    seq_sweep_drop,
    input  logic                    seq_sweep_active,
    input  logic                    fade_sweep_open,
    // verilator lint_off UNUSEDSIGNAL
    // each block reads its own fields of the configuration
    input  sup_cfg_t                csr_sweep_cfg,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                    pol_sweep_valid,
    input  logic signed [     31:0] pol_sweep_lag_re,
    input  logic signed [     31:0] pol_sweep_lag_im,
    input  logic                    hand_sweep_step,
    input  logic        [NCO_W-1:0] hand_sweep_value,
    output logic                    sweep_seq_done,
    output logic        [NCO_W-1:0] sweep_seq_offset,
    output logic        [NCO_W-1:0] sweep_seq_front_step,
    output logic                    sweep_seq_load
);

  localparam int unsigned TOL_W = 16;
  localparam int unsigned PROD_W = 31 + TOL_W;
  localparam int unsigned WIDE_W = NCO_W + 1;
  localparam logic [3:0] SETTLE_AFTER_STEP_MIN = 4'd1;

  logic v1_q;
  logic signed [31:0] re_s1_q;
  logic signed [31:0] im_s1_q;

  logic v2_q;
  logic re_pos_s2_q;
  logic [30:0] re_s2_q;
  logic [31:0] mag_s2_q;
  logic up_s2_q;

  logic v3_q;
  logic re_pos_s3_q;
  logic [31:0] pp_lo_s3_q;
  logic [30:0] pp_hi_s3_q;
  logic [31:0] mag_s3_q;
  logic up_s3_q;

  logic v4_q;
  logic re_pos_s4_q;
  logic [PROD_W-1:0] rhs_s4_q;
  logic [31:0] mag_s4_q;
  logic up_s4_q;

  logic v5_q;
  logic in_range_s5_q;
  logic up_s5_q;

  logic eval;
  logic in_range;
  logic [3:0] settle_q;
  logic [3:0] settle_after_step;
  logic step_req;

  logic step_s1_q;
  logic signed [WIDE_W-1:0] sum_s1_q;
  logic signed [WIDE_W-1:0] limit_s1_q;
  logic [NCO_W-1:0] limit_diff_s1_q;
  logic [NCO_W-1:0] step_s1_value_q;
  logic up_step_s1_q;

  logic [NCO_W-1:0] offset_q;
  logic [NCO_W-1:0] front_step_q;
  logic load_q;
  logic [NCO_W-1:0] base_q;
  logic [NCO_W-1:0] total_q;
  logic [NCO_W-1:0] offset_next;
  logic [NCO_W-1:0] base_next;

  logic signed [WIDE_W-1:0] offset_wide;
  logic signed [WIDE_W-1:0] step_wide;
  logic signed [WIDE_W-1:0] span_wide;
  logic over_limit;

  // lag estimate pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v1_q <= 1'b0;
      v2_q <= 1'b0;
      v3_q <= 1'b0;
      v4_q <= 1'b0;
      v5_q <= 1'b0;
    end else if (seq_sweep_clear) begin
      v1_q <= 1'b0;
      v2_q <= 1'b0;
      v3_q <= 1'b0;
      v4_q <= 1'b0;
      v5_q <= 1'b0;
    end else begin
      v1_q <= pol_sweep_valid;
      v2_q <= v1_q;
      v3_q <= v2_q;
      v4_q <= v3_q;
      v5_q <= v4_q;
    end
  end

  always_ff @(posedge clk) begin
    if (pol_sweep_valid) begin
      re_s1_q <= pol_sweep_lag_re;
      im_s1_q <= pol_sweep_lag_im;
    end
  end

  always_ff @(posedge clk) begin
    if (v1_q) begin
      re_pos_s2_q <= !re_s1_q[31] && (re_s1_q != '0);
      re_s2_q <= re_s1_q[30:0];
      mag_s2_q <= im_s1_q[31] ? unsigned'(-im_s1_q) : unsigned'(im_s1_q);
      up_s2_q <= !im_s1_q[31];
    end
  end

  always_ff @(posedge clk) begin
    if (v2_q) begin
      re_pos_s3_q <= re_pos_s2_q;
      pp_lo_s3_q <= 32'(re_s2_q[15:0]) * 32'(csr_sweep_cfg.sweep_tol);
      pp_hi_s3_q <= 31'(re_s2_q[30:16]) * 31'(csr_sweep_cfg.sweep_tol);
      mag_s3_q <= mag_s2_q;
      up_s3_q <= up_s2_q;
    end
  end

  always_ff @(posedge clk) begin
    if (v3_q) begin
      re_pos_s4_q <= re_pos_s3_q;
      rhs_s4_q <= PROD_W'(pp_lo_s3_q) + {pp_hi_s3_q, 16'd0};
      mag_s4_q <= mag_s3_q;
      up_s4_q <= up_s3_q;
    end
  end

  always_ff @(posedge clk) begin
    if (v4_q) begin
      in_range_s5_q <= re_pos_s4_q && ({mag_s4_q, 16'd0} <= {1'b0, rhs_s4_q});
      up_s5_q <= up_s4_q;
    end
  end

  // evaluation
  assign eval = v5_q && seq_sweep_active && !step_s1_q;
  assign in_range = in_range_s5_q;
  assign sweep_seq_done = eval && !fade_sweep_open && (settle_q == '0) && in_range;
  assign step_req = eval && !fade_sweep_open && (settle_q == '0) && !in_range;

  // the lag window after a step was summed mostly at the old frequency
  assign settle_after_step = (csr_sweep_cfg.sweep_settle < SETTLE_AFTER_STEP_MIN)
      ? SETTLE_AFTER_STEP_MIN : csr_sweep_cfg.sweep_settle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_q <= '0;
    end else if (!seq_sweep_active) begin
      settle_q <= csr_sweep_cfg.sweep_settle;
    end else if (fade_sweep_open) begin
      settle_q <= settle_after_step;
    end else if (eval) begin
      if (settle_q != '0) begin
        settle_q <= settle_q - 1'b1;
      end else if (!in_range) begin
        settle_q <= settle_after_step;
      end
    end
  end

  // offset step and clamp
  assign offset_wide = WIDE_W'(signed'(offset_q));
  assign step_wide   = WIDE_W'(signed'(csr_sweep_cfg.sweep_step));
  assign span_wide   = WIDE_W'(signed'(csr_sweep_cfg.sweep_span));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_s1_q <= 1'b0;
    end else begin
      step_s1_q <= step_req && !seq_sweep_clear;
    end
  end

  always_ff @(posedge clk) begin
    if (step_req) begin
      up_step_s1_q <= up_s5_q;
      sum_s1_q <= up_s5_q ? offset_wide + step_wide : offset_wide - step_wide;
      limit_s1_q <= up_s5_q ? span_wide : -span_wide;
      limit_diff_s1_q <= up_s5_q ? unsigned'(NCO_W'(span_wide - offset_wide)) : unsigned'(NCO_W'(-span_wide - offset_wide));
      step_s1_value_q <= up_s5_q ? csr_sweep_cfg.sweep_step : unsigned'(NCO_W'(-step_wide));
    end
  end

  assign over_limit = up_step_s1_q ? (sum_s1_q > limit_s1_q) : (sum_s1_q < limit_s1_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      front_step_q <= '0;
      load_q <= 1'b0;
    end else if (seq_sweep_clear) begin
      front_step_q <= '0;
      load_q <= 1'b0;
    end else begin
      load_q <= step_s1_q || hand_sweep_step;
      if (step_s1_q) begin
        front_step_q <= over_limit ? limit_diff_s1_q : step_s1_value_q;
      end else if (hand_sweep_step) begin
        front_step_q <= hand_sweep_value;
      end
    end
  end

  // sweep part, and the handover part kept across restarts other than a retune
  assign offset_next = seq_sweep_clear ? '0
      : step_s1_q ? (over_limit ? limit_s1_q[NCO_W-1:0] : sum_s1_q[NCO_W-1:0]) : offset_q;
  assign base_next = seq_sweep_drop ? '0
      : (hand_sweep_step && !seq_sweep_clear) ? base_q + hand_sweep_value : base_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offset_q <= '0;
      base_q   <= '0;
      total_q  <= '0;
    end else begin
      offset_q <= offset_next;
      base_q   <= base_next;
      total_q  <= base_next + offset_next;
    end
  end

  assign sweep_seq_offset = total_q;
  assign sweep_seq_front_step = front_step_q;
  assign sweep_seq_load = load_q;

endmodule
