module nsy_sup_lock
  import nsy_pkg::*;
  import nsy_sup_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      seq_lock_clear,
    input  logic                      fade_lock_hold,
    input  logic                      ddc_lock_tick,
    // verilator lint_off UNUSEDSIGNAL
    // each block reads its own fields of the configuration
    input  sup_cfg_t                  csr_lock_cfg,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                      ain_lock_agc,
    input  logic     [          15:0] tr_lock_ted_power,
    input  logic     [          15:0] eq_lock_dispersion,
    input  logic                      eq_lock_dispersion_valid,
    input  logic     [          15:0] cfe_lock_variance,
    input  logic                      cfe_lock_variance_valid,
    input  logic     [          15:0] cpe_lock_vv_mag,
    input  logic                      fsy_lock_locked,
    output logic     [LOCK_FLAGS-1:0] lock_seq_flags,
    output logic                      lock_seq_tick,
    output logic                      lock_seq_frozen
);

  localparam int unsigned DWELL_W = 8;
  localparam int unsigned GUARD_W = $clog2(FADE_GUARD_TICKS + 1);

  logic [15:0] disp_hold_q;
  logic disp_seen_q;
  logic [15:0] var_hold_q;
  logic var_seen_q;
  logic [15:0] disp_now;
  logic disp_seen_now;
  logic [15:0] var_now;
  logic var_seen_now;

  logic tick_s1_q;
  logic agc_s1_q;
  logic [15:0] ted_s1_q;
  logic [15:0] disp_s1_q;
  logic disp_seen_s1_q;
  logic [15:0] var_s1_q;
  logic var_seen_s1_q;
  logic [15:0] vv_s1_q;
  logic frame_s1_q;

  logic tick_s2_q;
  logic [LOCK_FLAGS-1:0] cond_s2_q;

  logic tick_s3_q;
  logic [GUARD_W-1:0] guard_q;
  logic freeze;
  logic [LOCK_FLAGS-1:0] flag_q;
  logic [LOCK_FLAGS-1:0][DWELL_W-1:0] dwell_q;

  // held qualified metrics
  assign disp_now = eq_lock_dispersion_valid ? eq_lock_dispersion : disp_hold_q;
  assign disp_seen_now = eq_lock_dispersion_valid || disp_seen_q;
  assign var_now = cfe_lock_variance_valid ? cfe_lock_variance : var_hold_q;
  assign var_seen_now = cfe_lock_variance_valid || var_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      disp_hold_q <= '0;
      disp_seen_q <= 1'b0;
      var_hold_q  <= '0;
      var_seen_q  <= 1'b0;
    end else if (seq_lock_clear) begin
      disp_hold_q <= '0;
      disp_seen_q <= 1'b0;
      var_hold_q  <= '0;
      var_seen_q  <= 1'b0;
    end else begin
      disp_hold_q <= disp_now;
      disp_seen_q <= disp_seen_now;
      var_hold_q  <= var_now;
      var_seen_q  <= var_seen_now;
    end
  end

  // sample on the tick
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_s1_q <= 1'b0;
    end else begin
      tick_s1_q <= ddc_lock_tick && !seq_lock_clear;
    end
  end

  always_ff @(posedge clk) begin
    if (ddc_lock_tick) begin
      agc_s1_q <= ain_lock_agc;
      ted_s1_q <= tr_lock_ted_power;
      disp_s1_q <= disp_now;
      disp_seen_s1_q <= disp_seen_now;
      var_s1_q <= var_now;
      var_seen_s1_q <= var_seen_now;
      vv_s1_q <= cpe_lock_vv_mag;
      frame_s1_q <= fsy_lock_locked;
    end
  end

  // conditions
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_s2_q <= 1'b0;
    end else begin
      tick_s2_q <= tick_s1_q && !seq_lock_clear;
    end
  end

  always_ff @(posedge clk) begin
    if (tick_s1_q) begin
      cond_s2_q[LOCK_AGC] <= agc_s1_q;
      cond_s2_q[LOCK_TIMING] <= ted_s1_q <= csr_lock_cfg.timing_thresh;
      cond_s2_q[LOCK_CMA] <= disp_seen_s1_q && (disp_s1_q <= csr_lock_cfg.cma_thresh);
      cond_s2_q[LOCK_FREQ] <= var_seen_s1_q && (var_s1_q <= csr_lock_cfg.freq_thresh);
      cond_s2_q[LOCK_VV] <= vv_s1_q >= csr_lock_cfg.vv_thresh;
      cond_s2_q[LOCK_FRAME] <= frame_s1_q;
    end
  end

  // dwell counters, frozen while a fade is in effect so that faded status never moves a flag
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_s3_q <= 1'b0;
    end else begin
      tick_s3_q <= tick_s2_q && !seq_lock_clear;
    end
  end

  // faded beats still reach the detectors after the end decision, so the freeze
  // outlasts the fade by a fixed number of ticks
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      guard_q <= '0;
    end else if (seq_lock_clear) begin
      guard_q <= '0;
    end else if (fade_lock_hold) begin
      guard_q <= GUARD_W'(FADE_GUARD_TICKS);
    end else if (tick_s2_q && guard_q != '0) begin
      guard_q <= guard_q - 1'b1;
    end
  end

  assign freeze = fade_lock_hold || (guard_q != '0);

  for (genvar f = 0; f < LOCK_FLAGS; f++) begin : g_flag
    logic [DWELL_W-1:0] dwell_limit;
    logic [  DWELL_W:0] dwell_next;

    assign dwell_limit = flag_q[f] ? csr_lock_cfg.unlock_dwell : csr_lock_cfg.lock_dwell;
    assign dwell_next  = {1'b0, dwell_q[f]} + 1'b1;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        flag_q[f]  <= 1'b0;
        dwell_q[f] <= '0;
      end else if (seq_lock_clear) begin
        flag_q[f]  <= 1'b0;
        dwell_q[f] <= '0;
      end else if (tick_s2_q && !freeze) begin
        if (cond_s2_q[f] == flag_q[f]) begin
          dwell_q[f] <= '0;
        end else if (dwell_next >= {1'b0, dwell_limit}) begin
          flag_q[f]  <= cond_s2_q[f];
          dwell_q[f] <= '0;
        end else begin
          dwell_q[f] <= dwell_next[DWELL_W-1:0];
        end
      end
    end
  end

  assign lock_seq_flags  = flag_q;
  assign lock_seq_tick   = tick_s3_q;
  assign lock_seq_frozen = freeze;

endmodule
