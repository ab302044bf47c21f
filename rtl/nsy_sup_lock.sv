module nsy_sup_lock
  import nsy_pkg::*;
  import nsy_sup_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      seq_lock_clear,
    input  logic                      fade_lock_hold,
    input  logic                      ddc_lock_tick,
    input  logic     [     TAG_W-1:0] ddc_lock_tag,
    input  logic     [DEC_LOG2_W-1:0] csr_lock_dec_log2,
    input  logic     [          18:0] csr_lock_step_recip,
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
    output logic                      lock_seq_frozen,
    output fade_t                     lock_llr_unlock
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
  logic [TAG_W-1:0] tag_s1_q;
  logic agc_s1_q;
  logic [15:0] ted_s1_q;
  logic [15:0] disp_s1_q;
  logic disp_seen_s1_q;
  logic [15:0] var_s1_q;
  logic var_seen_s1_q;
  logic [15:0] vv_s1_q;
  logic frame_s1_q;

  logic tick_s2_q;
  logic [TAG_W-1:0] tag_s2_q;
  logic [LOCK_FLAGS-1:0] cond_s2_q;

  logic tick_s3_q;
  logic [GUARD_W-1:0] guard_q;
  logic freeze;
  logic [LOCK_FLAGS-1:0] flag_q;
  logic [LOCK_FLAGS-1:0][DWELL_W-1:0] dwell_q;

  localparam int unsigned AGE_W = 8;
  localparam logic [TAG_W-1:0] TAG_QUARTER = TAG_W'(1) << (TAG_W - 2);
  localparam int unsigned CLOSE_BASE_LOG2 = 8;

  logic [2:0] dec_shift;
  logic [LOCK_VV:LOCK_TIMING][TAG_W-1:0] edge_q;
  logic [LOCK_VV:LOCK_TIMING] flag_prev_q;
  logic idle_prev_q;
  logic [TAG_W-1:0] newest_tag_q;
  logic [TAG_W-1:0] hold_tags_q;
  fade_t unlock_q;
  logic since_idle_q;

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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_s1_q <= '0;
    end else if (ddc_lock_tick) begin
      tag_s1_q <= ddc_lock_tag;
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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_s2_q <= '0;
    end else if (tick_s1_q) begin
      tag_s2_q <= tag_s1_q;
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

  // edge tags of the flags that open the unlock window
  for (genvar f = LOCK_TIMING; f <= LOCK_VV; f++) begin : g_edge
    localparam logic [AGE_W-1:0] AGE_TICKS = AGE_W'(UNLOCK_AGE_TICKS);
    localparam logic [5:0] AGE_BEATS = 6'(unlock_age_beats(f));

    // verilator lint_off UNUSEDSIGNAL
    // the product is rounded to whole ticks
    logic [AGE_W+16:0] age_product;
    // verilator lint_on UNUSEDSIGNAL
    logic [AGE_W-1:0] age;
    logic [TAG_W-1:0] age_tags_q;
    logic [TAG_W-1:0] run_tag_q;
    logic [TAG_W-1:0] first_tag;
    logic run_ends;

    // age in ticks from the samples per symbol, then in converter beats
    assign age_product = (AGE_W + 17)'(AGE_BEATS) * (AGE_W + 17)'(csr_lock_step_recip) +
        (AGE_W + 17)'(1 << 16);
    assign age = AGE_TICKS + age_product[AGE_W+16:17];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        age_tags_q <= '0;
      end else if (tick_s1_q) begin
        age_tags_q <= TAG_W'(age) << dec_shift;
      end
    end

    // the edge is the first tick of the run that changes the flag
    assign first_tag = (dwell_q[f] == '0) ? tag_s2_q : run_tag_q;
    assign run_ends = {1'b0, dwell_q[f]} + 1'b1 >=
        {1'b0, flag_q[f] ? csr_lock_cfg.unlock_dwell : csr_lock_cfg.lock_dwell};

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        run_tag_q <= '0;
        edge_q[f] <= '0;
      end else if (seq_lock_clear) begin
        run_tag_q <= '0;
        edge_q[f] <= '0;
      end else if (tick_s2_q && !freeze && cond_s2_q[f] != flag_q[f]) begin
        run_tag_q <= first_tag;
        if (run_ends) begin
          edge_q[f] <= first_tag - age_tags_q;
        end
      end else if (tick_s2_q && freeze) begin
        // a run that spans a fade restarts its edge after it, so no edge is older than the fade
        run_tag_q <= tag_s2_q;
      end
    end
  end

  // unlock window, open while a loop that the symbols depend on is unlocked
  assign dec_shift = (csr_lock_dec_log2 > 3'd6) ? 3'd6 : csr_lock_dec_log2;

  logic [TAG_W-1:0] hold_tags;

  assign hold_tags = TAG_W'(1) << (CLOSE_BASE_LOG2 + int'(dec_shift));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_tags_q <= '0;
    end else if (hold_tags_q != hold_tags) begin
      hold_tags_q <= hold_tags;
    end
  end

  // edge detectors, loaded only when their input moves
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flag_prev_q  <= '0;
      idle_prev_q  <= 1'b1;
      newest_tag_q <= '0;
    end else begin
      if (flag_prev_q != flag_q[LOCK_VV:LOCK_TIMING]) begin
        flag_prev_q <= flag_q[LOCK_VV:LOCK_TIMING];
      end
      if (idle_prev_q != seq_lock_clear) begin
        idle_prev_q <= seq_lock_clear;
      end
      if (tick_s2_q) begin
        newest_tag_q <= tag_s2_q;
      end
    end
  end

  logic unlocked;
  logic window_open;
  logic [LOCK_VV:LOCK_TIMING] falling;
  logic [LOCK_VV:LOCK_TIMING] rising;
  logic any_falling;
  logic any_rising;
  logic fall_earlier;
  logic [TAG_W-1:0] earliest_fall;
  logic [TAG_W-1:0] latest_rise;
  logic [TAG_W-1:0] onset_moved;
  logic [TAG_W-1:0] finish_seen;
  logic [TAG_W-1:0] onset_next;
  logic [TAG_W-1:0] onset_reopen;
  logic [TAG_W-1:0] onset_trail;
  // verilator lint_off UNUSEDSIGNAL
  // only the top bits of the tag distances are tested
  logic [TAG_W-1:0] onset_age;
  logic [TAG_W-1:0] finish_age;
  // verilator lint_on UNUSEDSIGNAL

  assign unlocked = !(&flag_q[LOCK_VV:LOCK_TIMING]);
  assign window_open = unlock_q.active && !unlock_q.ended;
  assign falling = flag_prev_q & ~flag_q[LOCK_VV:LOCK_TIMING];
  assign rising = ~flag_prev_q & flag_q[LOCK_VV:LOCK_TIMING];
  assign any_falling = |falling;
  assign any_rising = |rising;
  assign onset_age = newest_tag_q - unlock_q.onset;
  assign finish_age = newest_tag_q - unlock_q.finish;

  // every tag comparison of the edges is made side by side from registers, so that the
  // picks below are small selects instead of a chain of four subtractions
  logic [LOCK_VV:LOCK_TIMING][LOCK_VV:LOCK_TIMING] edge_before;
  logic [LOCK_VV:LOCK_TIMING] edge_before_onset;
  logic [LOCK_VV:LOCK_TIMING] edge_after_finish;
  logic [2:0] fall_index;
  logic [2:0] rise_index;

  always_comb begin
    for (int f = LOCK_TIMING; f <= int'(LOCK_VV); f++) begin
      for (int g = LOCK_TIMING; g <= int'(LOCK_VV); g++) begin
        edge_before[f][g] = !tag_after(edge_q[f], edge_q[g]);
      end
      edge_before_onset[f] = !tag_after(edge_q[f], unlock_q.onset);
      edge_after_finish[f] = tag_after(edge_q[f], unlock_q.finish);
    end
  end

  // earliest falling and latest rising edge of the four flags, scanned in flag order
  always_comb begin
    logic fall_found;
    logic rise_found;
    fall_found = 1'b0;
    rise_found = 1'b0;
    fall_index = 3'(LOCK_TIMING);
    rise_index = 3'(LOCK_TIMING);
    for (int f = LOCK_TIMING; f <= int'(LOCK_VV); f++) begin
      if (falling[f]) begin
        if (!fall_found || edge_before[f][fall_index]) fall_index = 3'(f);
        fall_found = 1'b1;
      end
      if (rising[f]) begin
        if (!rise_found || !edge_before[f][rise_index]) rise_index = 3'(f);
        rise_found = 1'b1;
      end
    end
  end

  assign earliest_fall = any_falling ? edge_q[fall_index] : unlock_q.onset;
  assign latest_rise = any_rising ? edge_q[rise_index] : unlock_q.finish;

  // onset kept in the tag range, and trailing the newest tick from a flush until the window
  // ends because the tags may or may not restart with the flush
  assign onset_trail = newest_tag_q - TAG_QUARTER;
  assign onset_moved = (since_idle_q || onset_age[TAG_W-1:TAG_W-3] == 3'b011) ? onset_trail : unlock_q.onset;
  assign fall_earlier = any_falling && edge_before_onset[fall_index];
  assign onset_reopen = fall_earlier ? earliest_fall : unlock_q.onset;
  assign onset_next = fall_earlier ? earliest_fall : onset_moved;
  assign finish_seen = (any_rising && edge_after_finish[rise_index]) ? latest_rise : unlock_q.finish;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unlock_q <= '{active: 1'b1, onset: '0, ended: 1'b0, finish: '0};
      since_idle_q <= 1'b1;
    end else if (idle_prev_q) begin
      unlock_q <= '{active: 1'b1, onset: onset_trail, ended: 1'b0, finish: onset_trail};
      since_idle_q <= 1'b1;
    end else if (unlocked && window_open) begin
      // finish is never before onset
      unlock_q.onset  <= onset_next;
      unlock_q.finish <= tag_after(finish_seen, onset_next) ? finish_seen : onset_next;
    end else if (unlocked) begin
      unlock_q.active <= 1'b1;
      unlock_q.ended  <= 1'b0;
      if (!unlock_q.active) begin
        unlock_q.onset  <= earliest_fall;
        unlock_q.finish <= earliest_fall;
      end else begin
        unlock_q.onset  <= onset_reopen;
        unlock_q.finish <= onset_reopen;
      end
    end else if (window_open) begin
      unlock_q.ended  <= 1'b1;
      unlock_q.finish <= finish_seen;
      since_idle_q    <= 1'b0;
    end else if (unlock_q.active && !finish_age[TAG_W-1] && finish_age >= hold_tags_q) begin
      unlock_q.active <= 1'b0;
      unlock_q.ended  <= 1'b0;
    end else if (unlock_q.active) begin
      unlock_q.onset <= onset_moved;
      if (!tag_after(unlock_q.finish, onset_moved)) begin
        unlock_q.finish <= onset_moved;
      end
    end
  end

  assign lock_llr_unlock = unlock_q;

  assign lock_seq_flags  = flag_q;
  assign lock_seq_tick   = tick_s3_q;
  assign lock_seq_frozen = freeze;

endmodule
