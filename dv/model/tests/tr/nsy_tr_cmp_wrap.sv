// control structs are assembled by field name so the harness does not depend on their bit order
module nsy_tr_cmp_wrap
  import nsy_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic      [      1:0] mode,
    input  logic      [NCO_W-1:0] cfg_step_nominal,
    input  logic      [     31:0] cfg_step_recip,
    input  logic      [      7:0] cfg_kp_acq,
    input  logic      [      7:0] cfg_ki_acq,
    input  logic      [      7:0] cfg_kp_trk,
    input  logic      [      7:0] cfg_ki_trk,
    input  logic      [      7:0] cfg_lw_shift,
    input  logic                  ctl_flush,
    input  logic                  ctl_track,
    input  logic                  ctl_holdover,
    input  fade_t                 sup_tr_fade,
    input  logic                  fsy_tr_defer,
    input  logic                  pol_tr_valid,
    input  smp_beat_t             pol_tr_beat,
    output logic                  tr_eq_valid,
    output t2_beat_t              tr_eq_beat,
    output logic      [NCO_W-1:0] sts_step,
    output logic      [NCO_W-1:0] sts_step_long,
    output logic                  sts_step_long_valid,
    output logic      [     15:0] sts_ted_power,
    output logic                  sts_slip,
    output logic      [     31:0] sts_slip_count,
    output logic                  sts_full
);

  tr_cfg_t csr_tr_cfg;
  tr_ctl_t sup_tr_ctl;
  tr_sts_t tr_sup_sts;

  always_comb begin
    csr_tr_cfg = '0;
    csr_tr_cfg.step_nominal = cfg_step_nominal;
    csr_tr_cfg.step_recip = cfg_step_recip[18:0];
    csr_tr_cfg.kp_acq = cfg_kp_acq[4:0];
    csr_tr_cfg.ki_acq = cfg_ki_acq[4:0];
    csr_tr_cfg.kp_trk = cfg_kp_trk[4:0];
    csr_tr_cfg.ki_trk = cfg_ki_trk[4:0];
    csr_tr_cfg.lw_shift = cfg_lw_shift[4:0];
  end

  always_comb begin
    sup_tr_ctl = '0;
    sup_tr_ctl.flush = ctl_flush;
    sup_tr_ctl.track = ctl_track;
    sup_tr_ctl.holdover = ctl_holdover;
  end

  assign sts_step = tr_sup_sts.step;
  assign sts_step_long = tr_sup_sts.step_long;
  assign sts_step_long_valid = tr_sup_sts.step_long_valid;
  assign sts_ted_power = tr_sup_sts.ted_power;
  assign sts_slip = tr_sup_sts.slip;
  assign sts_slip_count = tr_sup_sts.slip_count;
  assign sts_full = tr_sup_sts.full;

  nsy_tr u_tr (
      .clk         (clk),
      .rst_n       (rst_n),
      .csr_tr_mode (mode_e'(mode)),
      .csr_tr_cfg  (csr_tr_cfg),
      .sup_tr_ctl  (sup_tr_ctl),
      .sup_tr_fade (sup_tr_fade),
      .fsy_tr_defer(fsy_tr_defer),
      .pol_tr_valid(pol_tr_valid),
      .pol_tr_beat (pol_tr_beat),
      .tr_eq_valid (tr_eq_valid),
      .tr_eq_beat  (tr_eq_beat),
      .tr_sup_sts  (tr_sup_sts)
  );

endmodule
