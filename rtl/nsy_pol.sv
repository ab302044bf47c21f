module nsy_pol
  import nsy_pkg::*;
(
    input  logic      clk,
    input  logic      rst_n,
    input  mode_e     csr_pol_mode,
    input  pol_cfg_t  csr_pol_cfg,
    input  pol_ctl_t  sup_pol_ctl,
    input  fade_t     sup_pol_fade,
    input  logic      ddc_pol_valid,
    input  smp_beat_t ddc_pol_beat,
    output logic      pol_tr_valid,
    output smp_beat_t pol_tr_beat,
    output pol_sts_t  pol_sup_sts
);

  logic sup_pol_flush_q;
  logic beat_accept;
  logic sp_mode;
  logic sp_mode_c0_q;
  logic [3:0] acc_log2_c0_q;
  logic [1:0] acc_stride_c0_q;
  logic [15:0] alpha_min_c0_q;
  pol_cfg_t est_cfg;
  logic in_valid_c0_q;
  smp_beat_t in_beat_c0_q;

  logic [PHASE_W-1:0] est_theta;
  logic [PHASE_W-1:0] est_phi;
  logic est_phi_frozen;
  logic [15:0] comb_alpha;
  logic comb_lag_valid;
  logic lag_valid;
  logic signed [31:0] lag_re;
  logic signed [31:0] lag_im;

  assign beat_accept = ddc_pol_valid && !sup_pol_flush_q;

  // flush and static configuration, registered off the port
  // lpf_shift is not registered here. It can be written during a run and must reach
  // the estimator with the beat it arrives with.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sup_pol_flush_q <= 1'b0;
      sp_mode_c0_q <= 1'b0;
      acc_log2_c0_q <= '0;
      acc_stride_c0_q <= '0;
      alpha_min_c0_q <= '0;
    end else begin
      sup_pol_flush_q <= sup_pol_ctl.flush;
      sp_mode_c0_q <= (csr_pol_mode == MODE_SP_BPSK) || (csr_pol_mode == MODE_SP_QPSK);
      acc_log2_c0_q <= csr_pol_cfg.acc_log2;
      acc_stride_c0_q <= csr_pol_cfg.acc_stride;
      alpha_min_c0_q <= csr_pol_cfg.alpha_min;
    end
  end

  assign sp_mode = sp_mode_c0_q;

  always_comb begin
    est_cfg.acc_log2   = acc_log2_c0_q;
    est_cfg.acc_stride = acc_stride_c0_q;
    est_cfg.lpf_shift  = csr_pol_cfg.lpf_shift;
    est_cfg.alpha_min  = alpha_min_c0_q;
  end

  // c0, input register shared by the combiner and the estimator
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_c0_q <= 1'b0;
    end else if (sup_pol_flush_q) begin
      in_valid_c0_q <= 1'b0;
    end else if (beat_accept) begin
      in_valid_c0_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_accept) begin
      in_beat_c0_q <= ddc_pol_beat;
    end
  end

  nsy_pol_comb u_comb (
      .clk            (clk),
      .rst_n          (rst_n),
      .pol_comb_flush (sup_pol_flush_q),
      .pol_comb_accept(beat_accept),
      .csr_comb_sp    (sp_mode),
      .sup_comb_fade  (sup_pol_fade),
      .est_comb_theta (est_theta),
      .est_comb_phi   (est_phi),
      .in_comb_valid  (in_valid_c0_q),
      .in_comb_beat   (in_beat_c0_q),
      .comb_tr_valid  (pol_tr_valid),
      .comb_tr_beat   (pol_tr_beat),
      .comb_lag_load  (comb_lag_valid),
      .comb_sts_alpha (comb_alpha)
  );

  nsy_pol_est u_est (
      .clk               (clk),
      .rst_n             (rst_n),
      .pol_est_flush     (sup_pol_flush_q),
      .pol_est_accept    (beat_accept),
      .csr_est_cfg       (est_cfg),
      .sup_est_freeze    (sup_pol_ctl.freeze),
      .sup_est_fade      (sup_pol_fade),
      .in_est_valid      (in_valid_c0_q),
      .in_est_beat       (in_beat_c0_q),
      .est_comb_theta    (est_theta),
      .est_comb_phi      (est_phi),
      .est_sts_phi_frozen(est_phi_frozen)
  );

  nsy_pol_lag u_lag (
      .clk             (clk),
      .rst_n           (rst_n),
      .pol_lag_flush   (sup_pol_flush_q),
      .pol_lag_accept  (beat_accept),
      .csr_lag_acc_log2(acc_log2_c0_q),
      .comb_lag_valid  (comb_lag_valid),
      .comb_lag_fade   (pol_tr_beat.side.fade),
      .comb_lag_z      (pol_tr_beat.x),
      .lag_sts_valid   (lag_valid),
      .lag_sts_re      (lag_re),
      .lag_sts_im      (lag_im)
  );

  always_comb begin
    pol_sup_sts = '0;
    pol_sup_sts.alpha = comb_alpha;
    pol_sup_sts.phi = est_phi;
    pol_sup_sts.phi_frozen = est_phi_frozen;
    pol_sup_sts.lag_valid = lag_valid;
    pol_sup_sts.lag_re = lag_re;
    pol_sup_sts.lag_im = lag_im;
  end

endmodule
