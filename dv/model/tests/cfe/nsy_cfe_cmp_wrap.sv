// configuration and control are assembled by field name, so the harness
// does not depend on the bit order of the unit structs
module nsy_cfe_cmp_wrap
  import nsy_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic      [        1:0] cfg_mode,
    input  logic      [        3:0] cfg_win_log2,
    input  logic      [        3:0] cfg_lpf_shift,
    input  logic      [        4:0] cfg_kf_acq,
    input  logic      [        4:0] cfg_kr_acq,
    input  logic      [        4:0] cfg_kf_trk,
    input  logic      [        4:0] cfg_kr_trk,
    input  logic      [       19:0] cfg_front_scale,
    input  logic                    ctl_flush,
    input  logic                    ctl_loop_en,
    input  logic                    ctl_track,
    input  logic                    ctl_holdover,
    input  logic      [  NCO_W-1:0] ctl_front_step,
    input  fade_t                   sup_cfe_fade,
    input  logic                    eq_cfe_valid,
    input  sym_beat_t               eq_cfe_beat,
    input  logic                    eq_cfe_exchange,
    output logic                    cfe_cpe_valid,
    output sym_beat_t               cfe_cpe_beat,
    output logic                    cfe_cpe_exchange,
    output logic                    phase_valid,
    output logic      [PHASE_W-1:0] phase_phase,
    output logic      [PHASE_W-1:0] phase_step,
    output logic                    sts_freq_valid,
    output logic      [  NCO_W-1:0] sts_freq,
    output logic      [       15:0] sts_variance
);

  cfe_cfg_t csr_cfe_cfg;
  cfe_ctl_t sup_cfe_ctl;
  cfe_eq_phase_t cfe_eq_phase;
  cfe_sts_t cfe_sup_sts;

  always_comb begin
    csr_cfe_cfg = '0;
    csr_cfe_cfg.win_log2 = cfg_win_log2;
    csr_cfe_cfg.lpf_shift = cfg_lpf_shift;
    csr_cfe_cfg.kf_acq = cfg_kf_acq;
    csr_cfe_cfg.kr_acq = cfg_kr_acq;
    csr_cfe_cfg.kf_trk = cfg_kf_trk;
    csr_cfe_cfg.kr_trk = cfg_kr_trk;
    csr_cfe_cfg.front_scale = cfg_front_scale;
  end

  always_comb begin
    sup_cfe_ctl = '0;
    sup_cfe_ctl.flush = ctl_flush;
    sup_cfe_ctl.loop_en = ctl_loop_en;
    sup_cfe_ctl.track = ctl_track;
    sup_cfe_ctl.holdover = ctl_holdover;
    sup_cfe_ctl.front_step = ctl_front_step;
  end

  assign phase_valid = cfe_eq_phase.valid;
  assign phase_phase = cfe_eq_phase.phase;
  assign phase_step = cfe_eq_phase.step;
  assign sts_freq_valid = cfe_sup_sts.freq_valid;
  assign sts_freq = cfe_sup_sts.freq;
  assign sts_variance = cfe_sup_sts.variance;

  nsy_cfe u_cfe (
      .clk             (clk),
      .rst_n           (rst_n),
      .csr_cfe_mode    (mode_e'(cfg_mode)),
      .csr_cfe_cfg     (csr_cfe_cfg),
      .sup_cfe_ctl     (sup_cfe_ctl),
      .sup_cfe_fade    (sup_cfe_fade),
      .eq_cfe_valid    (eq_cfe_valid),
      .eq_cfe_beat     (eq_cfe_beat),
      .eq_cfe_exchange (eq_cfe_exchange),
      .eq_cfe_reload   (1'b0),
      .cfe_cpe_valid   (cfe_cpe_valid),
      .cfe_cpe_beat    (cfe_cpe_beat),
      .cfe_cpe_exchange(cfe_cpe_exchange),
      .cfe_cpe_reload  (),
      .cfe_eq_phase    (cfe_eq_phase),
      .cfe_sup_sts     (cfe_sup_sts)
  );

endmodule
