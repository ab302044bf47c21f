// control structs are assembled by field name so the harness does not depend on their bit order
module nsy_pol_cmp_wrap
  import nsy_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic      [        1:0] mode,
    input  logic      [        7:0] cfg_acc_log2,
    input  logic      [        7:0] cfg_acc_stride,
    input  logic      [        7:0] cfg_lpf_shift,
    input  logic      [       15:0] cfg_alpha_min,
    input  logic                    ctl_flush,
    input  logic                    ctl_freeze,
    input  fade_t                   sup_pol_fade,
    input  logic                    ddc_pol_valid,
    input  smp_beat_t               ddc_pol_beat,
    output logic                    pol_tr_valid,
    output smp_beat_t               pol_tr_beat,
    output logic      [       15:0] sts_alpha,
    output logic      [PHASE_W-1:0] sts_phi,
    output logic                    sts_phi_frozen,
    output logic                    sts_lag_valid,
    output logic      [       31:0] sts_lag_re,
    output logic      [       31:0] sts_lag_im
);

  pol_cfg_t csr_pol_cfg;
  pol_ctl_t sup_pol_ctl;
  pol_sts_t pol_sup_sts;

  always_comb begin
    csr_pol_cfg = '0;
    csr_pol_cfg.acc_log2 = cfg_acc_log2[3:0];
    csr_pol_cfg.acc_stride = cfg_acc_stride[1:0];
    csr_pol_cfg.lpf_shift = cfg_lpf_shift[3:0];
    csr_pol_cfg.alpha_min = cfg_alpha_min;
  end

  always_comb begin
    sup_pol_ctl = '0;
    sup_pol_ctl.flush = ctl_flush;
    sup_pol_ctl.freeze = ctl_freeze;
  end

  assign sts_alpha = pol_sup_sts.alpha;
  assign sts_phi = pol_sup_sts.phi;
  assign sts_phi_frozen = pol_sup_sts.phi_frozen;
  assign sts_lag_valid = pol_sup_sts.lag_valid;
  assign sts_lag_re = pol_sup_sts.lag_re;
  assign sts_lag_im = pol_sup_sts.lag_im;

  nsy_pol u_pol (
      .clk          (clk),
      .rst_n        (rst_n),
      .csr_pol_mode (mode_e'(mode)),
      .csr_pol_cfg  (csr_pol_cfg),
      .sup_pol_ctl  (sup_pol_ctl),
      .sup_pol_fade (sup_pol_fade),
      .ddc_pol_valid(ddc_pol_valid),
      .ddc_pol_beat (ddc_pol_beat),
      .pol_tr_valid (pol_tr_valid),
      .pol_tr_beat  (pol_tr_beat),
      .pol_sup_sts  (pol_sup_sts)
  );

endmodule
