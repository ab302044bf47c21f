module nsy_ain_agc
  import nsy_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    csr_agc_en,
    input  logic        [     15:0] csr_agc_target,
    input  logic        [      3:0] csr_agc_attack,
    input  logic        [      3:0] csr_agc_decay,
    input  logic                    sup_agc_flush,
    input  logic                    sup_agc_hold,
    input  fade_t                   sup_agc_fade,
    input  logic                    ain_agc_accept,
    input  logic                    ain_agc_wr_valid,
    input  logic        [TAG_W-1:0] ain_agc_wr_tag,
    input  logic                    ain_agc_valid,
    input  logic        [TAG_W-1:0] ain_agc_tag,
    input  logic signed [SMP_W-1:0] ain_agc_smp     [ADC_LANES][SMP_PER_BEAT],
    output logic        [     15:0] agc_ain_gain,
    output ain_sts_t                agc_sup_sts
);

  localparam int unsigned GAIN_W = 16;
  localparam logic [GAIN_W-1:0] GAIN_UNITY = 16'd4096;
  localparam logic [GAIN_W-1:0] GAIN_MIN = 16'd64;
  localparam logic [GAIN_W-1:0] GAIN_MAX = 16'hffff;
  localparam int unsigned AVG_FRAC = 8;
  localparam int unsigned AVG_W = GAIN_W + AVG_FRAC;
  localparam int unsigned HIST_DEPTH = 2048;
  localparam int unsigned HIST_ADDR_W = $clog2(HIST_DEPTH);
  localparam int unsigned HIST_PACK = 4;
  localparam int unsigned HIST_LANE_W = $clog2(HIST_PACK);
  localparam int unsigned HIST_WORDS = HIST_DEPTH / HIST_PACK;
  localparam int unsigned SQ_W = 2 * SMP_W - 2;
  localparam int unsigned RAILS = ADC_LANES * SMP_PER_BEAT;
  localparam int unsigned POWER_W = 24;
  localparam int unsigned AGE_W = 10;
  localparam logic [AGE_W-1:0] AGE_MAX = '1;
  // tracking gear: steps 2^-GEAR_SHIFT of the acquisition steps after TRACK_RUN locked updates
  localparam int unsigned GEAR_SHIFT = 4;
  localparam int unsigned RUN_W = 8;
  localparam logic [RUN_W-1:0] TRACK_RUN = '1;

  // loop state of one beat in the restore history
  typedef struct packed {
    logic [GAIN_W-1:0] gain;
    logic [RUN_W-1:0]  run;
    logic [AGE_W-1:0]  age;
  } loop_state_t;

  localparam int unsigned STATE_W = $bits(loop_state_t);
  localparam int unsigned HIST_WORD_W = HIST_PACK * STATE_W;

  // power pipeline
  logic [4:1] power_valid_q;
  logic [TAG_W-1:0] power_tag_q[4:1];
  logic [SQ_W-1:0] power_sq_p1_q[RAILS];
  logic [SQ_W+1:0] power_sum_p2_q[RAILS/4];
  logic [SQ_W+3:0] power_sum_p3_q[RAILS/16];
  logic [POWER_W-1:0] power_p4_q;
  logic power_above_p4_q;
  logic power_below_p4_q;
  logic power_over_p4_q;
  logic power_under_p4_q;
  logic power_pulse_q;

  logic [GAIN_W-1:0] gain_q;
  logic [GAIN_W-1:0] gain_attack_step;
  logic [GAIN_W-1:0] gain_decay_step;
  logic [GAIN_W:0] gain_attack;
  logic [GAIN_W:0] gain_decay;
  logic [POWER_W-1:0] power_target;
  logic [POWER_W-1:0] power_total;
  logic gain_update;
  logic gain_held;

  logic [AVG_W-1:0] gain_avg_q;
  logic signed [AVG_W+1:0] gain_avg_diff;
  logic [AVG_W-1:0] gain_avg_next;

  logic [AGE_W-1:0] attack_age_q;
  logic [RUN_W-1:0] lock_run_q;
  logic agc_locked;
  logic gear_track;
  logic [3:0] attack_shift;
  logic [3:0] decay_shift;

  logic fade_in_effect;
  logic fade_effect_prev_q;
  logic restore_request;
  logic restore_in_range;
  logic restore_kept_rd;
  logic restore_pending_q;
  logic restore_from_kept_q;
  logic [TAG_W-1:0] restore_delta;
  logic [HIST_ADDR_W-1:0] hist_count_q;
  logic hist_wr_en;
  logic hist_word_wr_en;
  loop_state_t hist_wr_state;
  logic [HIST_WORD_W-1:0] hist_wr_word;
  logic hist_rd_en;
  logic [TAG_W-1:0] hist_rd_tag;
  logic [HIST_WORD_W-1:0] hist_rd_word;
  loop_state_t hist_pack_q[HIST_PACK-1];
  logic [HIST_LANE_W-1:0] restore_lane_q;
  logic restore_from_pack_q;
  loop_state_t restore_pack_state_q;
  loop_state_t restore_hist_state;
  loop_state_t restore_state;
  loop_state_t kept_state_q;
  logic [TAG_W-1:0] kept_onset_q;
  logic kept_valid_q;

  function automatic logic [GAIN_W-1:0] gain_step(input logic [GAIN_W-1:0] gain,
                                                  input logic [3:0] shift);
    logic [GAIN_W:0] rounded;
    if (shift == 4'd0) begin
      rounded = {1'b0, gain};
    end else begin
      rounded = ({1'b0, gain} + ((GAIN_W + 1)'(1) << (shift - 4'd1))) >> shift;
    end
    return (rounded == '0) ? GAIN_W'(1) : rounded[GAIN_W-1:0];
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      power_valid_q <= '0;
    end else if (sup_agc_flush) begin
      power_valid_q <= '0;
    end else if (ain_agc_accept) begin
      power_valid_q <= {power_valid_q[3:1], ain_agc_valid};
    end
  end

  // the tag and the power of the last stage are status, so they are reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 1; stage <= 4; stage++) begin
        power_tag_q[stage] <= '0;
      end
    end else if (ain_agc_accept) begin
      power_tag_q[1] <= ain_agc_tag;
      for (int stage = 2; stage <= 4; stage++) begin
        power_tag_q[stage] <= power_tag_q[stage-1];
      end
    end
  end

  assign power_total = POWER_W'(power_sum_p3_q[0]) + POWER_W'(power_sum_p3_q[1])
      + POWER_W'(power_sum_p3_q[2]) + POWER_W'(power_sum_p3_q[3]);

  // squares, then a four-way tree per stage
  always_ff @(posedge clk) begin
    if (ain_agc_accept) begin
      for (int lane = 0; lane < ADC_LANES; lane++) begin
        for (int smp = 0; smp < SMP_PER_BEAT; smp++) begin
          power_sq_p1_q[lane*SMP_PER_BEAT+smp] <= SQ_W'(ain_agc_smp[lane][smp] * ain_agc_smp[lane][smp]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ain_agc_accept) begin
      for (int idx = 0; idx < RAILS / 4; idx++) begin
        power_sum_p2_q[idx] <= (SQ_W + 2)'(power_sq_p1_q[4*idx]) + (SQ_W + 2)'(power_sq_p1_q[4*idx+1])
                             + (SQ_W + 2)'(power_sq_p1_q[4*idx+2]) + (SQ_W + 2)'(power_sq_p1_q[4*idx+3]);
      end
      for (int idx = 0; idx < RAILS / 16; idx++) begin
        power_sum_p3_q[idx] <= (SQ_W + 4)'(power_sum_p2_q[4*idx]) + (SQ_W + 4)'(power_sum_p2_q[4*idx+1])
                             + (SQ_W + 4)'(power_sum_p2_q[4*idx+2]) + (SQ_W + 4)'(power_sum_p2_q[4*idx+3]);
      end
      power_above_p4_q <= power_total > power_target;
      power_below_p4_q <= power_total < power_target;
      power_over_p4_q  <= {1'b0, power_total} > {power_target, 1'b0};
      power_under_p4_q <= {power_total, 2'b00} < {2'b00, power_target};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      power_p4_q <= '0;
    end else if (ain_agc_accept) begin
      power_p4_q <= power_total;
    end
  end

  // gain update
  assign power_target = {csr_agc_target, 8'h00};
  // the tracking gear keeps the ratio of the two steps, and an overload above twice the
  // target or an underload below a quarter of it still takes the acquisition step
  function automatic logic [3:0] gear_step_shift(input logic [3:0] shift);
    logic [4:0] sum;
    sum = 5'(shift) + 5'(GEAR_SHIFT);
    return sum[4] ? 4'd15 : sum[3:0];
  endfunction

  assign gear_track = lock_run_q == TRACK_RUN;
  assign attack_shift = (gear_track && !power_over_p4_q) ? gear_step_shift(
      csr_agc_attack
  ) : csr_agc_attack;
  assign decay_shift = (gear_track && !power_under_p4_q) ? gear_step_shift(
      csr_agc_decay
  ) : csr_agc_decay;
  assign gain_attack_step = gain_step(gain_q, attack_shift);
  assign gain_decay_step = gain_step(gain_q, decay_shift);
  assign gain_attack = {1'b0, gain_q} - {1'b0, gain_attack_step};
  assign gain_decay = {1'b0, gain_q} + {1'b0, gain_decay_step};
  assign gain_held = sup_agc_hold || tag_in_fade(sup_agc_fade, power_tag_q[4]);
  assign gain_update = ain_agc_accept && power_valid_q[4] && csr_agc_en && !gain_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gain_q <= GAIN_UNITY;
    end else if (sup_agc_flush) begin
      gain_q <= GAIN_UNITY;
    end else if (ain_agc_accept && restore_pending_q) begin
      gain_q <= restore_state.gain;
    end else if (gain_update) begin
      if (power_above_p4_q) begin
        gain_q <= (gain_attack[GAIN_W] || gain_attack[GAIN_W-1:0] < GAIN_MIN) ? GAIN_MIN : gain_attack[GAIN_W-1:0];
      end else if (power_below_p4_q) begin
        gain_q <= gain_decay[GAIN_W] ? GAIN_MAX : gain_decay[GAIN_W-1:0];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      attack_age_q <= AGE_MAX;
    end else if (sup_agc_flush) begin
      attack_age_q <= AGE_MAX;
    end else if (ain_agc_accept && restore_pending_q) begin
      attack_age_q <= restore_state.age;
    end else if (gain_update) begin
      if (power_above_p4_q) begin
        attack_age_q <= '0;
      end else if (attack_age_q != AGE_MAX) begin
        attack_age_q <= attack_age_q + 1'b1;
      end
    end
  end

  // a full run of locked updates without an underload selects the tracking gear, which an
  // underload does not leave
  assign agc_locked = (attack_age_q != AGE_MAX) && (gain_q != GAIN_MIN) && (gain_q != GAIN_MAX);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_run_q <= '0;
    end else if (sup_agc_flush) begin
      lock_run_q <= '0;
    end else if (ain_agc_accept && restore_pending_q) begin
      lock_run_q <= restore_state.run;
    end else if (gain_update) begin
      if (!agc_locked || (power_under_p4_q && !gear_track)) begin
        lock_run_q <= '0;
      end else if (lock_run_q != TRACK_RUN) begin
        lock_run_q <= lock_run_q + 1'b1;
      end
    end
  end

  // gain average, following the gain while the loop is unlocked and on an overload
  assign gain_avg_diff = (AVG_W + 2)'({gain_q, 8'h80}) - (AVG_W + 2)'(gain_avg_q);
  assign gain_avg_next = gain_avg_q + AVG_W'(gain_avg_diff >>> AVG_FRAC);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gain_avg_q <= {GAIN_UNITY, 8'h00};
    end else if (sup_agc_flush) begin
      gain_avg_q <= {GAIN_UNITY, 8'h00};
    end else if (ain_agc_accept && restore_pending_q) begin
      gain_avg_q <= {restore_state.gain, 8'h00};
    end else if (gain_update) begin
      gain_avg_q <= (agc_locked && !power_over_p4_q) ? gain_avg_next : {gain_q, 8'h00};
    end
  end

  // loop state history for fade restore
  assign fade_in_effect = sup_agc_fade.active && !sup_agc_fade.ended;
  assign hist_wr_en = ain_agc_accept && ain_agc_wr_valid;
  assign restore_request = ain_agc_accept && csr_agc_en && fade_in_effect && !fade_effect_prev_q;
  assign restore_delta = ain_agc_wr_tag - sup_agc_fade.onset + 1'b1;
  assign restore_in_range = (restore_delta != '0) && (restore_delta < TAG_W'(HIST_DEPTH))
      && (restore_delta <= TAG_W'(hist_count_q));
  // a reopened window keeps its onset, so it takes the state kept from its first restore
  assign restore_kept_rd = restore_request && kept_valid_q && (kept_onset_q == sup_agc_fade.onset);
  assign hist_rd_en = restore_request && !restore_kept_rd && restore_in_range;
  assign hist_rd_tag = sup_agc_fade.onset - 1'b1;

  // four entries per word, the word of the group being filled waits in flops
  assign hist_wr_state.gain = gain_avg_q[AVG_W-1:AVG_FRAC];
  assign hist_wr_state.run = lock_run_q;
  assign hist_wr_state.age = attack_age_q;
  assign hist_word_wr_en = hist_wr_en && (ain_agc_wr_tag[HIST_LANE_W-1:0] == '1);
  assign hist_wr_word = {hist_wr_state, hist_pack_q[2], hist_pack_q[1], hist_pack_q[0]};

  always_ff @(posedge clk) begin
    if (hist_wr_en && ain_agc_wr_tag[HIST_LANE_W-1:0] != '1) begin
      hist_pack_q[ain_agc_wr_tag[HIST_LANE_W-1:0]] <= hist_wr_state;
    end
  end

  // an entry of the unfinished group is not in the ram yet
  always_ff @(posedge clk) begin
    if (hist_rd_en) begin
      restore_lane_q <= hist_rd_tag[HIST_LANE_W-1:0];
      restore_from_pack_q <= hist_rd_tag[TAG_W-1:HIST_LANE_W] == ain_agc_wr_tag[TAG_W-1:HIST_LANE_W];
      restore_pack_state_q <= hist_pack_q[hist_rd_tag[HIST_LANE_W-1:0]];
    end
  end

  assign restore_hist_state = restore_from_pack_q ? restore_pack_state_q : hist_rd_word[restore_lane_q*STATE_W+:STATE_W];
  assign restore_state = restore_from_kept_q ? kept_state_q : restore_hist_state;

  always_ff @(posedge clk) begin
    if (ain_agc_accept && restore_pending_q) begin
      kept_state_q <= restore_state;
    end
  end

  // no other request comes before the load, so the onset can be taken at the read
  always_ff @(posedge clk) begin
    if (hist_rd_en) begin
      kept_onset_q <= sup_agc_fade.onset;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fade_effect_prev_q <= 1'b0;
      restore_pending_q <= 1'b0;
      restore_from_kept_q <= 1'b0;
      kept_valid_q <= 1'b0;
      hist_count_q <= '0;
    end else if (sup_agc_flush) begin
      fade_effect_prev_q <= 1'b0;
      restore_pending_q <= 1'b0;
      restore_from_kept_q <= 1'b0;
      kept_valid_q <= 1'b0;
      hist_count_q <= '0;
    end else if (ain_agc_accept) begin
      fade_effect_prev_q  <= fade_in_effect;
      restore_pending_q   <= hist_rd_en || restore_kept_rd;
      restore_from_kept_q <= restore_kept_rd;
      if (!sup_agc_fade.active) begin
        kept_valid_q <= 1'b0;
      end else if (restore_pending_q) begin
        kept_valid_q <= 1'b1;
      end
      if (ain_agc_wr_valid && hist_count_q != '1) begin
        hist_count_q <= hist_count_q + 1'b1;
      end
    end
  end

  nsy_ram_1r1w #(
      .DEPTH(HIST_WORDS),
      .WIDTH(HIST_WORD_W)
  ) u_state_hist (
      .clk    (clk),
      .wr_en  (hist_word_wr_en),
      .wr_addr(ain_agc_wr_tag[HIST_ADDR_W-1:HIST_LANE_W]),
      .wr_data(hist_wr_word),
      .rd_en  (hist_rd_en),
      .rd_addr(hist_rd_tag[HIST_ADDR_W-1:HIST_LANE_W]),
      .rd_data(hist_rd_word)
  );

  // status
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      power_pulse_q <= 1'b0;
    end else if (sup_agc_flush) begin
      power_pulse_q <= 1'b0;
    end else begin
      power_pulse_q <= ain_agc_accept && power_valid_q[3];
    end
  end

  assign agc_ain_gain = gain_q;

  always_comb begin
    agc_sup_sts = '0;
    agc_sup_sts.power_valid = power_pulse_q;
    agc_sup_sts.power_tag = power_tag_q[4];
    agc_sup_sts.power = power_p4_q;
    agc_sup_sts.agc_gain = gain_q;
    agc_sup_sts.agc_locked = agc_locked;
  end

endmodule
