// the structs cross the harness boundary packed, and the harness reads them in the
// declaration order of nsy_pkg; the widths are reported so that it can check that order
module nsy_sup_cmp_wrap
  import nsy_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic [             TIME_W-1:0] time_in,
    input  logic [   $bits(sup_cfg_t)-1:0] cfg_sup,
    input  logic [                    1:0] cfg_mode,
    input  logic                           cfg_retune,
    input  logic                           cfg_stats_snapshot,
    input  logic [              NCO_W-1:0] cfg_nco_freq,
    input  logic [         DEC_LOG2_W-1:0] cfg_dec_log2,
    input  logic [                   18:0] cfg_step_recip,
    input  logic [              NCO_W-1:0] cfg_step_nominal,
    input  logic                           cfg_dd_lms,
    input  logic [   $bits(ain_sts_t)-1:0] ain_sts,
    input  logic [   $bits(ddc_sts_t)-1:0] ddc_sts,
    input  logic [   $bits(pol_sts_t)-1:0] pol_sts,
    input  logic [    $bits(tr_sts_t)-1:0] tr_sts,
    input  logic [    $bits(eq_sts_t)-1:0] eq_sts,
    input  logic [   $bits(cfe_sts_t)-1:0] cfe_sts,
    input  logic [   $bits(cpe_sts_t)-1:0] cpe_sts,
    input  logic [   $bits(fsy_sts_t)-1:0] fsy_sts,
    input  logic [   $bits(llr_sts_t)-1:0] llr_sts,
    output logic [      $bits(fade_t)-1:0] fade,
    output logic [   $bits(ain_ctl_t)-1:0] ain_ctl,
    output logic [   $bits(ddc_ctl_t)-1:0] ddc_ctl,
    output logic [   $bits(pol_ctl_t)-1:0] pol_ctl,
    output logic [    $bits(tr_ctl_t)-1:0] tr_ctl,
    output logic [    $bits(eq_ctl_t)-1:0] eq_ctl,
    output logic [   $bits(cfe_ctl_t)-1:0] cfe_ctl,
    output logic [   $bits(cpe_ctl_t)-1:0] cpe_ctl,
    output logic [   $bits(fsy_ctl_t)-1:0] fsy_ctl,
    output logic [   $bits(llr_ctl_t)-1:0] llr_ctl,
    output logic [   $bits(sup_sts_t)-1:0] sts,
    output logic                           freq_report_valid,
    output logic [              NCO_W-1:0] freq_report,
    output logic                           stamp_valid,
    output logic [             FNUM_W-1:0] stamp_frame,
    output logic [             TIME_W-1:0] stamp_time,
    output logic [       STAMP_FRAC_W-1:0] stamp_frac,
    output logic [                   15:0] width_cfg,
    output logic [                   15:0] width_sts,
    output logic [8:0][                15:0] width_status
);

  nsy_cfg_t csr_sup_cfg;

  always_comb begin
    csr_sup_cfg = '0;
    csr_sup_cfg.sup = cfg_sup;
    csr_sup_cfg.mode = mode_e'(cfg_mode);
    csr_sup_cfg.retune = cfg_retune;
    csr_sup_cfg.stats_snapshot = cfg_stats_snapshot;
    csr_sup_cfg.nco_freq = cfg_nco_freq;
    csr_sup_cfg.ddc.dec_log2 = cfg_dec_log2;
    csr_sup_cfg.tr.step_recip = cfg_step_recip;
    csr_sup_cfg.tr.step_nominal = cfg_step_nominal;
    csr_sup_cfg.eq.dd_lms = cfg_dd_lms;
  end

  assign width_cfg = 16'($bits(sup_cfg_t));
  assign width_sts = 16'($bits(sup_sts_t));
  assign width_status[0] = 16'($bits(ain_sts_t));
  assign width_status[1] = 16'($bits(ddc_sts_t));
  assign width_status[2] = 16'($bits(pol_sts_t));
  assign width_status[3] = 16'($bits(tr_sts_t));
  assign width_status[4] = 16'($bits(eq_sts_t));
  assign width_status[5] = 16'($bits(cfe_sts_t));
  assign width_status[6] = 16'($bits(cpe_sts_t));
  assign width_status[7] = 16'($bits(fsy_sts_t));
  assign width_status[8] = 16'($bits(llr_sts_t));

  fade_t sup_dp_fade;
  ain_ctl_t sup_ain_ctl;
  ddc_ctl_t sup_ddc_ctl;
  pol_ctl_t sup_pol_ctl;
  tr_ctl_t sup_tr_ctl;
  eq_ctl_t sup_eq_ctl;
  cfe_ctl_t sup_cfe_ctl;
  cpe_ctl_t sup_cpe_ctl;
  fsy_ctl_t sup_fsy_ctl;
  llr_ctl_t sup_llr_ctl;
  sup_sts_t sup_csr_sts;

  nsy_sup u_sup (
      .clk              (clk),
      .rst_n            (rst_n),
      .time_in          (time_in),
      .csr_sup_cfg      (csr_sup_cfg),
      .ain_sup_sts      (ain_sts),
      .ddc_sup_sts      (ddc_sts),
      .pol_sup_sts      (pol_sts),
      .tr_sup_sts       (tr_sts),
      .eq_sup_sts       (eq_sts),
      .cfe_sup_sts      (cfe_sts),
      .cpe_sup_sts      (cpe_sts),
      .fsy_sup_sts      (fsy_sts),
      .llr_sup_sts      (llr_sts),
      .sup_dp_fade      (sup_dp_fade),
      .sup_ain_ctl      (sup_ain_ctl),
      .sup_ddc_ctl      (sup_ddc_ctl),
      .sup_pol_ctl      (sup_pol_ctl),
      .sup_tr_ctl       (sup_tr_ctl),
      .sup_eq_ctl       (sup_eq_ctl),
      .sup_cfe_ctl      (sup_cfe_ctl),
      .sup_cpe_ctl      (sup_cpe_ctl),
      .sup_fsy_ctl      (sup_fsy_ctl),
      .sup_llr_ctl      (sup_llr_ctl),
      .sup_csr_sts      (sup_csr_sts),
      .freq_report_valid(freq_report_valid),
      .freq_report      (freq_report),
      .stamp_valid      (stamp_valid),
      .stamp_frame      (stamp_frame),
      .stamp_time       (stamp_time),
      .stamp_frac       (stamp_frac)
  );

  assign fade = sup_dp_fade;
  assign ain_ctl = sup_ain_ctl;
  assign ddc_ctl = sup_ddc_ctl;
  assign pol_ctl = sup_pol_ctl;
  assign tr_ctl = sup_tr_ctl;
  assign eq_ctl = sup_eq_ctl;
  assign cfe_ctl = sup_cfe_ctl;
  assign cpe_ctl = sup_cpe_ctl;
  assign fsy_ctl = sup_fsy_ctl;
  assign llr_ctl = sup_llr_ctl;
  assign sts = sup_csr_sts;

endmodule
