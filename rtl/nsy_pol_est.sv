module nsy_pol_est
  import nsy_pkg::*;
  import nsy_pol_lut_pkg::*;
  import nsy_pol_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    pol_est_flush,
    input  logic                    pol_est_accept,
    input  pol_cfg_t                csr_est_cfg,
    input  logic                    sup_est_freeze,
    input  fade_t                   sup_est_fade,
    input  logic                    in_est_valid,
    input  smp_beat_t               in_est_beat,
    output logic      [PHASE_W-1:0] est_comb_theta,
    output logic      [PHASE_W-1:0] est_comb_phi,
    output logic                    est_sts_phi_frozen
);

  localparam int unsigned QTY = 4;
  localparam int unsigned Q_XX = 0;
  localparam int unsigned Q_YY = 1;
  localparam int unsigned Q_YX_RE = 2;
  localparam int unsigned Q_YX_IM = 3;
  localparam int unsigned SMP_SQ_W = 2 * SMP_W + 1;
  localparam int unsigned GROUP_W = SMP_SQ_W + 2;
  localparam int unsigned BEAT_W = SMP_SQ_W + 4;
  localparam int unsigned WIN_W = BEAT_W + 15;
  localparam int unsigned MEAN_W = 26;
  localparam int unsigned FILT_FRAC = 16;
  localparam int unsigned FILT_W = 42;
  localparam int unsigned CORDIC_W = 28;
  localparam int unsigned GAIN_PROD_W = CORDIC_W + 16;
  localparam int unsigned ACC_LOG2_MIN = 5;
  localparam int unsigned HIST_DEPTH = 8;
  localparam int unsigned HIST_PTR_W = $clog2(HIST_DEPTH);
  localparam int unsigned STEP_W = 5;

  // estimate steps, counted in accepted beats after the window completes
  localparam logic [STEP_W-1:0] STEP_IDLE = 5'd0;
  localparam logic [STEP_W-1:0] STEP_NORM = 5'd1;
  localparam logic [STEP_W-1:0] STEP_ERROR = 5'd2;
  localparam logic [STEP_W-1:0] STEP_LPF = 5'd3;
  localparam logic [STEP_W-1:0] STEP_LOAD_PHI = 5'd4;
  localparam logic [STEP_W-1:0] STEP_ITER_PHI = 5'd5;
  localparam logic [STEP_W-1:0] STEP_DONE_PHI = 5'd13;
  localparam logic [STEP_W-1:0] STEP_LOAD_THETA = 5'd14;
  localparam logic [STEP_W-1:0] STEP_ITER_THETA = 5'd15;
  localparam logic [STEP_W-1:0] STEP_DONE_THETA = 5'd23;
  localparam logic [STEP_W-1:0] STEP_TABLE = 5'd24;
  localparam logic [STEP_W-1:0] STEP_SQUARE = 5'd25;
  localparam logic [STEP_W-1:0] STEP_APPLY = 5'd26;

  typedef logic signed [CORDIC_W-1:0] cordic_t;

  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic [PHASE_W-1:0] theta;
    logic [PHASE_W-1:0] phi;
    logic frozen;
    logic [QTY-1:0][FILT_W-1:0] filt;
  } hist_entry_t;

  typedef struct packed {
    cordic_t x;
    cordic_t y;
    logic [CORDIC_Z_W-1:0] z;
  } cordic_state_t;

  logic [3:0] acc_log2;
  logic [14:0] win_last;

  // beat sums
  logic [3:1] stat_valid_q;
  logic [TAG_W-1:0] stat_tag_q[3:1];
  logic signed [SMP_SQ_W-1:0] smp_stat_s1_q[QTY][SMP_PER_BEAT];
  logic signed [GROUP_W-1:0] group_stat_s2_q[QTY][4];
  logic signed [BEAT_W-1:0] beat_stat_s3_q[QTY];

  // window sums
  logic [14:0] win_count_q;
  logic win_first;
  logic win_last_beat;
  logic win_step;
  logic beat_masked;
  logic win_taint_q;
  logic win_taint_now;
  logic win_good;
  logic signed [WIN_W-1:0] win_acc_q[QTY];
  logic signed [WIN_W-1:0] win_sum_q[QTY];
  logic signed [WIN_W-1:0] win_total[QTY];
  logic signed [WIN_W-1:0] win_added[QTY];
  logic signed [WIN_W-1:0] win_held[QTY];
  logic [TAG_W-1:0] win_tag_q;

  // estimate
  logic [STEP_W-1:0] step_q;
  logic [STEP_W-1:0] step_next;
  logic step_run;
  logic cordic_load_phi_q;
  logic cordic_load_theta_q;
  logic cordic_iterate_q;
  logic [3:0] cordic_iter_q;
  logic signed [MEAN_W-1:0] mean_q[QTY];
  logic signed [FILT_W-1:0] filt_q[QTY];
  logic [3:0] lpf_shift_q;
  logic [FILT_FRAC-1:0] filt_low_mask;
  logic [FILT_FRAC-1:0] filt_round;
  logic signed [FILT_W-1:0] decay_q[QTY];
  logic [QTY-1:0] decay_carry_q;
  logic signed [FILT_W-1:0] filt_decayed_q[QTY];
  logic signed [FILT_W-1:0] input_share_q[QTY];
  logic signed [MEAN_W-1:0] filt_rounded_q[QTY];
  logic signed [MEAN_W-1:0] diff_q;
  cordic_state_t cordic_q;
  cordic_state_t cordic_next;
  cordic_state_t cordic_load;
  cordic_t load_x;
  cordic_t load_y;
  cordic_t mag_c_q;
  logic [PHASE_W-1:0] phi_new_q;
  logic [PHASE_W-1:0] theta_new_q;
  wgt_t half_cos_q;
  wgt_t half_sin_q;
  logic [15:0] alpha_new_q;
  logic [15:0] beta_new_q;
  logic phi_freeze;

  // applied state
  logic [PHASE_W-1:0] theta_q;
  logic [PHASE_W-1:0] phi_q;
  logic phi_frozen_q;

  // history and restore
  hist_entry_t hist_q[HIST_DEPTH];
  logic [HIST_DEPTH-1:0] hist_valid_q;
  logic [HIST_PTR_W-1:0] hist_wr_ptr_q;
  logic fade_active_prev_q;
  logic restore_request;
  logic restore_found;
  logic [HIST_PTR_W-1:0] restore_index;
  logic restore_pending_q;
  logic restore_found_q;
  logic [PHASE_W-1:0] restore_theta_q;
  logic [PHASE_W-1:0] restore_phi_q;
  logic restore_frozen_q;
  logic [QTY-1:0][FILT_W-1:0] restore_filt_q;
  logic restore_load;

  function automatic logic signed [MEAN_W-1:0] filt_int(input logic signed [FILT_W-1:0] value);
    return MEAN_W'((value + FILT_W'(1 << (FILT_FRAC - 1))) >>> FILT_FRAC);
  endfunction

  function automatic cordic_state_t cordic_iter(input cordic_state_t state, input logic [3:0] iter);
    cordic_state_t next;
    if (!state.y[CORDIC_W-1]) begin
      next.x = state.x + (state.y >>> iter);
      next.y = state.y - (state.x >>> iter);
      next.z = state.z + CORDIC_ATAN[iter];
    end else begin
      next.x = state.x - (state.y >>> iter);
      next.y = state.y + (state.x >>> iter);
      next.z = state.z - CORDIC_ATAN[iter];
    end
    return next;
  endfunction

  function automatic logic [PHASE_W-1:0] cordic_angle(input logic [CORDIC_Z_W-1:0] z);
    return PHASE_W'((z + CORDIC_Z_W'(8)) >> 4);
  endfunction

  assign acc_log2 = (csr_est_cfg.acc_log2 < 4'(ACC_LOG2_MIN)) ? 4'(ACC_LOG2_MIN) : csr_est_cfg.acc_log2;
  assign win_last = 15'((32'd1 << acc_log2) - 32'd1);

  // s1, per-sample products of the selected samples
  always_ff @(posedge clk) begin
    if (pol_est_accept) begin
      for (int smp = 0; smp < SMP_PER_BEAT; smp++) begin
        logic signed [SMP_W-1:0] xr;
        logic signed [SMP_W-1:0] xi;
        logic signed [SMP_W-1:0] yr;
        logic signed [SMP_W-1:0] yi;
        logic used;
        xr   = in_est_beat.x[smp].re;
        xi   = in_est_beat.x[smp].im;
        yr   = in_est_beat.y[smp].re;
        yi   = in_est_beat.y[smp].im;
        used = (4'(smp) & ((4'd1 << csr_est_cfg.acc_stride) - 4'd1)) == 4'd0;
        smp_stat_s1_q[Q_XX][smp] <= used ? SMP_SQ_W'(xr * xr) + SMP_SQ_W'(xi * xi) : '0;
        smp_stat_s1_q[Q_YY][smp] <= used ? SMP_SQ_W'(yr * yr) + SMP_SQ_W'(yi * yi) : '0;
        smp_stat_s1_q[Q_YX_RE][smp] <= used ? SMP_SQ_W'(yr * xr) + SMP_SQ_W'(yi * xi) : '0;
        smp_stat_s1_q[Q_YX_IM][smp] <= used ? SMP_SQ_W'(yi * xr) - SMP_SQ_W'(yr * xi) : '0;
      end
    end
  end

  // s2 and s3, beat sums
  always_ff @(posedge clk) begin
    if (pol_est_accept) begin
      for (int qty = 0; qty < QTY; qty++) begin
        for (int group = 0; group < 4; group++) begin
          group_stat_s2_q[qty][group] <= GROUP_W'(smp_stat_s1_q[qty][4*group])
                                       + GROUP_W'(smp_stat_s1_q[qty][4*group+1])
                                       + GROUP_W'(smp_stat_s1_q[qty][4*group+2])
                                       + GROUP_W'(smp_stat_s1_q[qty][4*group+3]);
        end
        beat_stat_s3_q[qty] <= BEAT_W'(group_stat_s2_q[qty][0]) + BEAT_W'(group_stat_s2_q[qty][1])
                             + BEAT_W'(group_stat_s2_q[qty][2]) + BEAT_W'(group_stat_s2_q[qty][3]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stat_valid_q <= '0;
    end else if (pol_est_flush) begin
      stat_valid_q <= '0;
    end else if (pol_est_accept) begin
      stat_valid_q <= {stat_valid_q[2:1], in_est_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (pol_est_accept) begin
      stat_tag_q[1] <= in_est_beat.side.tag;
      stat_tag_q[2] <= stat_tag_q[1];
      stat_tag_q[3] <= stat_tag_q[2];
    end
  end

  // window sums, a window with a faded beat or a restore is discarded
  assign win_step = pol_est_accept && stat_valid_q[3];
  assign win_first = (win_count_q == '0);
  assign win_last_beat = (win_count_q == win_last);
  assign beat_masked = tag_in_fade(sup_est_fade, stat_tag_q[3]);
  assign win_taint_now = (win_step && beat_masked) || restore_load;
  assign win_good = !(win_first ? win_taint_now : (win_taint_q || win_taint_now)) && !sup_est_freeze;

  // the fade mask arrives late from the port, so it selects between two finished totals
  always_comb begin
    for (int qty = 0; qty < QTY; qty++) begin
      win_added[qty] = win_first ? WIN_W'(beat_stat_s3_q[qty]) : win_acc_q[qty] + WIN_W'(beat_stat_s3_q[qty]);
      win_held[qty] = win_first ? '0 : win_acc_q[qty];
      win_total[qty] = beat_masked ? win_held[qty] : win_added[qty];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_count_q <= '0;
      win_taint_q <= 1'b0;
    end else if (pol_est_flush) begin
      win_count_q <= '0;
      win_taint_q <= 1'b0;
    end else if (pol_est_accept) begin
      if (win_step) begin
        win_count_q <= win_last_beat ? '0 : win_count_q + 1'b1;
        win_taint_q <= win_first ? win_taint_now : (win_taint_q || win_taint_now);
      end else if (restore_load) begin
        win_taint_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (win_step) begin
      for (int qty = 0; qty < QTY; qty++) begin
        win_acc_q[qty] <= win_total[qty];
      end
      if (win_last_beat) begin
        win_sum_q <= win_total;
        win_tag_q <= stat_tag_q[3];
      end
    end
  end

  // estimate sequence
  assign step_run = pol_est_accept && !restore_load;

  always_comb begin
    if (restore_load) begin
      step_next = STEP_IDLE;
    end else if (win_step && win_last_beat && win_good) begin
      step_next = STEP_NORM;
    end else if (step_q == STEP_APPLY) begin
      step_next = STEP_IDLE;
    end else if (step_q != STEP_IDLE) begin
      step_next = step_q + 1'b1;
    end else begin
      step_next = STEP_IDLE;
    end
  end

  // cordic controls decoded one beat ahead, off the path into cordic_q
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q <= STEP_IDLE;
      cordic_load_phi_q <= 1'b0;
      cordic_load_theta_q <= 1'b0;
      cordic_iterate_q <= 1'b0;
      cordic_iter_q <= '0;
    end else if (pol_est_flush) begin
      step_q <= STEP_IDLE;
      cordic_load_phi_q <= 1'b0;
      cordic_load_theta_q <= 1'b0;
      cordic_iterate_q <= 1'b0;
      cordic_iter_q <= '0;
    end else if (pol_est_accept) begin
      step_q <= step_next;
      cordic_load_phi_q <= (step_next == STEP_LOAD_PHI);
      cordic_load_theta_q <= (step_next == STEP_LOAD_THETA);
      cordic_iterate_q <= (step_next >= STEP_ITER_PHI && step_next < STEP_DONE_PHI)
                          || (step_next >= STEP_ITER_THETA && step_next < STEP_DONE_THETA);
      if (step_next == STEP_ITER_PHI || step_next == STEP_ITER_THETA) begin
        cordic_iter_q <= '0;
      end else if (cordic_iterate_q) begin
        cordic_iter_q <= cordic_iter_q + 4'd2;
      end
    end
  end

  // normalization to a per-beat mean and the low-pass filter
  always_ff @(posedge clk) begin
    if (step_run && step_q == STEP_NORM) begin
      for (int qty = 0; qty < QTY; qty++) begin
        mean_q[qty] <= MEAN_W'((win_sum_q[qty] + (WIN_W'(1) <<< (acc_log2 - 4'd1))) >>> acc_log2);
      end
    end
  end

  // low-pass update in three stages
  // No stage holds both a shift and an add. With F = Fh * 2^s + Fl and 0 <= Fl < 2^s,
  // rnd(G * 2^16 - F, s) = G * 2^(16-s) + ~Fh + (Fl <= r) exactly, so NORM registers ~Fh and
  // the carry, and ERROR adds them to F. lpf_shift is sampled once, with NORM, because the
  // register can be written while a window is in progress.
  assign filt_low_mask = FILT_FRAC'((17'd1 << csr_est_cfg.lpf_shift) - 17'd1);
  assign filt_round = (csr_est_cfg.lpf_shift == 4'd0) ? '0
      : FILT_FRAC'(17'd1 << (csr_est_cfg.lpf_shift - 4'd1));

  always_ff @(posedge clk) begin
    if (step_run && step_q == STEP_NORM) begin
      lpf_shift_q <= csr_est_cfg.lpf_shift;
      for (int qty = 0; qty < QTY; qty++) begin
        decay_q[qty] <= ~(filt_q[qty] >>> csr_est_cfg.lpf_shift);
        decay_carry_q[qty] <= ((FILT_FRAC'(filt_q[qty]) & filt_low_mask) <= filt_round);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (step_run && step_q == STEP_ERROR) begin
      for (int qty = 0; qty < QTY; qty++) begin
        filt_decayed_q[qty] <= filt_q[qty] + decay_q[qty] + FILT_W'(decay_carry_q[qty]);
        input_share_q[qty]  <= FILT_W'(mean_q[qty]) <<< (5'(FILT_FRAC) - 5'(lpf_shift_q));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int qty = 0; qty < QTY; qty++) begin
        filt_q[qty] <= '0;
      end
    end else if (pol_est_flush) begin
      for (int qty = 0; qty < QTY; qty++) begin
        filt_q[qty] <= '0;
      end
    end else if (pol_est_accept && restore_load && restore_found_q) begin
      for (int qty = 0; qty < QTY; qty++) begin
        filt_q[qty] <= $signed(restore_filt_q[qty]);
      end
    end else if (step_run && step_q == STEP_LPF) begin
      for (int qty = 0; qty < QTY; qty++) begin
        filt_q[qty] <= filt_decayed_q[qty] + input_share_q[qty];
      end
    end
  end

  // The cordic load reads the rounded states in the beat after the low-pass write. They are
  // rounded from the same sum here, which keeps the rounding add out of the load path.
  always_ff @(posedge clk) begin
    if (step_run && step_q == STEP_LPF) begin
      for (int qty = 0; qty < QTY; qty++) begin
        filt_rounded_q[qty] <= filt_int(FILT_W'(filt_decayed_q[qty] + input_share_q[qty]));
      end
    end
  end

  // time-shared cordic, two iterations per beat
  always_comb begin
    if (cordic_load_phi_q) begin
      load_x = CORDIC_W'(filt_rounded_q[Q_YX_RE]);
      load_y = CORDIC_W'(filt_rounded_q[Q_YX_IM]);
    end else begin
      load_x = CORDIC_W'(diff_q);
      load_y = mag_c_q <<< 1;
    end
    if (load_x < 0) begin
      cordic_load.x = -load_x;
      cordic_load.y = -load_y;
      cordic_load.z = CORDIC_Z_W'(1 << (CORDIC_Z_W - 1));
    end else begin
      cordic_load.x = load_x;
      cordic_load.y = load_y;
      cordic_load.z = '0;
    end
  end

  assign cordic_next = cordic_iter(cordic_iter(cordic_q, cordic_iter_q), cordic_iter_q | 4'd1);

  always_ff @(posedge clk) begin
    if (step_run) begin
      if (cordic_load_phi_q || cordic_load_theta_q) begin
        cordic_q <= cordic_load;
      end else if (cordic_iterate_q) begin
        cordic_q <= cordic_next;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (step_run) begin
      if (step_q == STEP_LOAD_PHI) begin
        diff_q <= filt_rounded_q[Q_XX] - filt_rounded_q[Q_YY];
      end
      if (step_q == STEP_DONE_PHI) begin
        logic signed [GAIN_PROD_W-1:0] scaled;
        scaled = GAIN_PROD_W'(cordic_q.x) * GAIN_PROD_W'({1'b0, CORDIC_INV_GAIN});
        scaled = (scaled + GAIN_PROD_W'(1 << 14)) >>> 15;
        mag_c_q   <= CORDIC_W'(scaled);
        phi_new_q <= cordic_angle(cordic_q.z);
      end
      if (step_q == STEP_DONE_THETA) begin
        theta_new_q <= cordic_angle(cordic_q.z);
      end
      if (step_q == STEP_TABLE) begin
        logic [PHASE_W-1:0] half_angle;
        half_angle = PHASE_W'(({1'b0, theta_new_q} + 1'b1) >> 1);
        half_cos_q <= pol_cos(half_angle);
        half_sin_q <= pol_sin(half_angle);
      end
      if (step_q == STEP_SQUARE) begin
        logic signed [2*WGT_W-1:0] cos_sq;
        logic signed [2*WGT_W-1:0] sin_sq;
        cos_sq = (2 * WGT_W)'(half_cos_q) * (2 * WGT_W)'(half_cos_q) + (2 * WGT_W)'(1 << 14);
        sin_sq = (2 * WGT_W)'(half_sin_q) * (2 * WGT_W)'(half_sin_q) + (2 * WGT_W)'(1 << 14);
        alpha_new_q <= 16'(cos_sq >>> 15);
        beta_new_q  <= 16'(sin_sq >>> 15);
      end
    end
  end

  // apply, restore and flush of the weight angles
  assign phi_freeze = ((alpha_new_q < beta_new_q) ? alpha_new_q : beta_new_q) < csr_est_cfg.alpha_min;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      theta_q <= '0;
      phi_q <= '0;
      phi_frozen_q <= 1'b0;
    end else if (pol_est_flush) begin
      theta_q <= '0;
      phi_q <= '0;
      phi_frozen_q <= 1'b0;
    end else if (pol_est_accept && restore_load) begin
      if (restore_found_q) begin
        theta_q <= restore_theta_q;
        phi_q <= restore_phi_q;
        phi_frozen_q <= restore_frozen_q;
      end
    end else if (step_run && step_q == STEP_APPLY) begin
      theta_q <= theta_new_q;
      if (!phi_freeze) begin
        phi_q <= phi_new_q;
      end
      phi_frozen_q <= phi_freeze;
    end
  end

  // history of applied estimates
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_wr_ptr_q <= '0;
      hist_valid_q  <= '0;
    end else if (pol_est_flush) begin
      hist_wr_ptr_q <= '0;
      hist_valid_q  <= '0;
    end else if (step_run && step_q == STEP_APPLY) begin
      hist_wr_ptr_q <= hist_wr_ptr_q + 1'b1;
      hist_valid_q[hist_wr_ptr_q] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (step_run && step_q == STEP_APPLY) begin
      hist_q[hist_wr_ptr_q].tag <= win_tag_q;
      hist_q[hist_wr_ptr_q].theta <= theta_new_q;
      hist_q[hist_wr_ptr_q].phi <= phi_freeze ? phi_q : phi_new_q;
      hist_q[hist_wr_ptr_q].frozen <= phi_freeze;
      for (int qty = 0; qty < QTY; qty++) begin
        hist_q[hist_wr_ptr_q].filt[qty] <= filt_q[qty];
      end
    end
  end

  // newest entry whose window ended before the onset
  always_comb begin
    restore_found = 1'b0;
    restore_index = '0;
    for (int age = 0; age < HIST_DEPTH; age++) begin
      logic [HIST_PTR_W-1:0] index;
      logic [TAG_W-1:0] distance;
      index = hist_wr_ptr_q - HIST_PTR_W'(age + 1);
      distance = sup_est_fade.onset - 1'b1 - hist_q[index].tag;
      if (!restore_found && hist_valid_q[index] && !distance[TAG_W-1]) begin
        restore_found = 1'b1;
        restore_index = index;
      end
    end
  end

  assign restore_request = pol_est_accept && sup_est_fade.active && !fade_active_prev_q;
  assign restore_load = pol_est_accept && restore_pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fade_active_prev_q <= 1'b0;
      restore_pending_q <= 1'b0;
      restore_found_q <= 1'b0;
    end else if (pol_est_flush) begin
      fade_active_prev_q <= 1'b0;
      restore_pending_q <= 1'b0;
      restore_found_q <= 1'b0;
    end else if (pol_est_accept) begin
      fade_active_prev_q <= sup_est_fade.active;
      restore_pending_q <= restore_request;
      restore_found_q <= restore_request && restore_found;
    end
  end

  always_ff @(posedge clk) begin
    if (restore_request) begin
      restore_theta_q <= hist_q[restore_index].theta;
      restore_phi_q <= hist_q[restore_index].phi;
      restore_frozen_q <= hist_q[restore_index].frozen;
      restore_filt_q <= hist_q[restore_index].filt;
    end
  end

  assign est_comb_theta = theta_q;
  assign est_comb_phi = phi_q;
  assign est_sts_phi_frozen = phi_frozen_q;

endmodule
