module nsy_top
  import nsy_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // converter transport words
    input logic                  adc_valid,
    input logic [ADC_DATA_W-1:0] adc_data,
    input logic [    TIME_W-1:0] time_in,

    // soft output
    output logic                   m_axis_tvalid,
    input  logic                   m_axis_tready,
    output logic [AXIS_DATA_W-1:0] m_axis_tdata,
    output logic [AXIS_USER_W-1:0] m_axis_tuser,
    output logic                   m_axis_tlast,

    // registers
    input  logic [  APB_ADDR_W-1:0] paddr,
    input  logic                    psel,
    input  logic                    penable,
    input  logic                    pwrite,
    input  logic [  APB_DATA_W-1:0] pwdata,
    input  logic [APB_DATA_W/8-1:0] pstrb,
    input  logic [             2:0] pprot,
    output logic [  APB_DATA_W-1:0] prdata,
    output logic                    pready,
    output logic                    pslverr,
    output logic                    irq,

    // carrier residual and frame stamps
    output logic                    freq_report_valid,
    output logic [       NCO_W-1:0] freq_report,
    output logic                    stamp_valid,
    output logic [      FNUM_W-1:0] stamp_frame,
    output logic [      TIME_W-1:0] stamp_time,
    output logic [STAMP_FRAC_W-1:0] stamp_frac
);

  logic rst_sync_n;

  nsy_cfg_t csr_all_cfg;
  mode_e csr_all_mode;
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

  ain_sts_t ain_sup_sts;
  ddc_sts_t ddc_sup_sts;
  pol_sts_t pol_sup_sts;
  tr_sts_t tr_sup_sts;
  eq_sts_t eq_sup_sts;
  cfe_sts_t cfe_sup_sts;
  cpe_sts_t cpe_sup_sts;
  fsy_sts_t fsy_sup_sts;
  llr_sts_t llr_sup_sts;
  sup_sts_t sup_csr_sts;

  logic ain_ddc_valid;
  smp_beat_t ain_ddc_beat;
  logic ddc_pol_valid;
  smp_beat_t ddc_pol_beat;
  logic pol_tr_valid;
  smp_beat_t pol_tr_beat;
  logic tr_eq_valid;
  t2_beat_t tr_eq_beat;
  logic eq_cfe_valid;
  sym_beat_t eq_cfe_beat;
  logic eq_cfe_exchange;
  logic eq_cfe_reload;
  logic cfe_cpe_valid;
  sym_beat_t cfe_cpe_beat;
  logic cfe_cpe_exchange;
  logic cfe_cpe_reload;
  logic cpe_fsy_valid;
  sym_beat_t cpe_fsy_beat;
  logic cpe_fsy_exchange;
  logic cpe_fsy_reload;
  logic fsy_llr_valid;
  frm_beat_t fsy_llr_beat;

  eq_map_t fsy_eq_map;
  cfe_eq_phase_t cfe_eq_phase;
  cpe_eq_phase_t cpe_eq_phase;
  logic [15:0] llr_eq_snr;
  eq_tap_req_t csr_eq_tap;
  eq_tap_rsp_t eq_csr_tap;
  logic eq_csr_flush;
  fsy_cpe_amb_t fsy_cpe_amb;
  fsy_cpe_timing_t fsy_cpe_timing;
  fsy_cpe_ref_t fsy_cpe_ref;
  logic fsy_tr_defer;

  logic [AXIS_USER_W-1:0] llr_axis_tuser;

  assign csr_all_mode = csr_all_cfg.mode;
  assign m_axis_tuser = llr_axis_tuser;

  nsy_rst_sync u_rst_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  nsy_ain u_ain (
      .clk          (clk),
      .rst_n        (rst_sync_n),
      .csr_ain_cfg  (csr_all_cfg.ain),
      .sup_ain_ctl  (sup_ain_ctl),
      .sup_ain_fade (sup_dp_fade),
      .adc_ain_valid(adc_valid),
      .adc_ain_data (adc_data),
      .ain_ddc_valid(ain_ddc_valid),
      .ain_ddc_beat (ain_ddc_beat),
      .ain_sup_sts  (ain_sup_sts)
  );

  nsy_ddc u_ddc (
      .clk          (clk),
      .rst_n        (rst_sync_n),
      .csr_ddc_cfg  (csr_all_cfg.ddc),
      .sup_ddc_ctl  (sup_ddc_ctl),
      .sup_ddc_fade (sup_dp_fade),
      .ain_ddc_valid(ain_ddc_valid),
      .ain_ddc_beat (ain_ddc_beat),
      .ddc_pol_valid(ddc_pol_valid),
      .ddc_pol_beat (ddc_pol_beat),
      .ddc_sup_sts  (ddc_sup_sts)
  );

  nsy_pol u_pol (
      .clk          (clk),
      .rst_n        (rst_sync_n),
      .csr_pol_mode (csr_all_mode),
      .csr_pol_cfg  (csr_all_cfg.pol),
      .sup_pol_ctl  (sup_pol_ctl),
      .sup_pol_fade (sup_dp_fade),
      .ddc_pol_valid(ddc_pol_valid),
      .ddc_pol_beat (ddc_pol_beat),
      .pol_tr_valid (pol_tr_valid),
      .pol_tr_beat  (pol_tr_beat),
      .pol_sup_sts  (pol_sup_sts)
  );

  nsy_tr u_tr (
      .clk         (clk),
      .rst_n       (rst_sync_n),
      .csr_tr_mode (csr_all_mode),
      .csr_tr_cfg  (csr_all_cfg.tr),
      .sup_tr_ctl  (sup_tr_ctl),
      .sup_tr_fade (sup_dp_fade),
      .fsy_tr_defer(fsy_tr_defer),
      .pol_tr_valid(pol_tr_valid),
      .pol_tr_beat (pol_tr_beat),
      .tr_eq_valid (tr_eq_valid),
      .tr_eq_beat  (tr_eq_beat),
      .tr_sup_sts  (tr_sup_sts)
  );

  nsy_eq u_eq (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .csr_eq_mode    (csr_all_mode),
      .csr_eq_cfg     (csr_all_cfg.eq),
      .sup_eq_ctl     (sup_eq_ctl),
      .sup_eq_fade    (sup_dp_fade),
      .tr_eq_valid    (tr_eq_valid),
      .tr_eq_beat     (tr_eq_beat),
      .fsy_eq_map     (fsy_eq_map),
      .cfe_eq_phase   (cfe_eq_phase),
      .cpe_eq_phase   (cpe_eq_phase),
      .llr_eq_snr     (llr_eq_snr),
      .csr_eq_tap     (csr_eq_tap),
      .eq_cfe_valid   (eq_cfe_valid),
      .eq_cfe_beat    (eq_cfe_beat),
      .eq_cfe_exchange(eq_cfe_exchange),
      .eq_cfe_reload  (eq_cfe_reload),
      .eq_csr_tap     (eq_csr_tap),
      .eq_csr_flush   (eq_csr_flush),
      .eq_sup_sts     (eq_sup_sts)
  );

  nsy_cfe u_cfe (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .csr_cfe_mode    (csr_all_mode),
      .csr_cfe_cfg     (csr_all_cfg.cfe),
      .sup_cfe_ctl     (sup_cfe_ctl),
      .sup_cfe_fade    (sup_dp_fade),
      .eq_cfe_valid    (eq_cfe_valid),
      .eq_cfe_beat     (eq_cfe_beat),
      .eq_cfe_exchange (eq_cfe_exchange),
      .eq_cfe_reload   (eq_cfe_reload),
      .cfe_cpe_valid   (cfe_cpe_valid),
      .cfe_cpe_beat    (cfe_cpe_beat),
      .cfe_cpe_exchange(cfe_cpe_exchange),
      .cfe_cpe_reload  (cfe_cpe_reload),
      .cfe_eq_phase    (cfe_eq_phase),
      .cfe_sup_sts     (cfe_sup_sts)
  );

  nsy_cpe u_cpe (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .csr_cpe_mode    (csr_all_mode),
      .csr_cpe_cfg     (csr_all_cfg.cpe),
      .sup_cpe_ctl     (sup_cpe_ctl),
      .sup_cpe_fade    (sup_dp_fade),
      .cfe_cpe_valid   (cfe_cpe_valid),
      .cfe_cpe_beat    (cfe_cpe_beat),
      .cfe_cpe_exchange(cfe_cpe_exchange),
      .cfe_cpe_reload  (cfe_cpe_reload),
      .fsy_cpe_amb     (fsy_cpe_amb),
      .fsy_cpe_timing  (fsy_cpe_timing),
      .fsy_cpe_ref     (fsy_cpe_ref),
      .cpe_fsy_valid   (cpe_fsy_valid),
      .cpe_fsy_beat    (cpe_fsy_beat),
      .cpe_fsy_exchange(cpe_fsy_exchange),
      .cpe_fsy_reload  (cpe_fsy_reload),
      .cpe_eq_phase    (cpe_eq_phase),
      .cpe_sup_sts     (cpe_sup_sts)
  );

  nsy_fsy u_fsy (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .csr_fsy_mode    (csr_all_mode),
      .csr_fsy_cfg     (csr_all_cfg.fsy),
      .sup_fsy_ctl     (sup_fsy_ctl),
      .sup_fsy_fade    (sup_dp_fade),
      .ain_fsy_valid   (ain_ddc_valid),
      .cpe_fsy_valid   (cpe_fsy_valid),
      .cpe_fsy_beat    (cpe_fsy_beat),
      .cpe_fsy_exchange(cpe_fsy_exchange),
      .cpe_fsy_reload  (cpe_fsy_reload),
      .fsy_llr_valid   (fsy_llr_valid),
      .fsy_llr_beat    (fsy_llr_beat),
      .fsy_cpe_amb     (fsy_cpe_amb),
      .fsy_cpe_timing  (fsy_cpe_timing),
      .fsy_cpe_ref     (fsy_cpe_ref),
      .fsy_tr_defer    (fsy_tr_defer),
      .fsy_eq_map      (fsy_eq_map),
      .fsy_sup_sts     (fsy_sup_sts)
  );

  nsy_llr u_llr (
      .clk          (clk),
      .rst_n        (rst_sync_n),
      .csr_llr_mode (csr_all_mode),
      .csr_llr_cfg  (csr_all_cfg.llr),
      .sup_llr_ctl  (sup_llr_ctl),
      .fsy_llr_valid(fsy_llr_valid),
      .fsy_llr_beat (fsy_llr_beat),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tuser (llr_axis_tuser),
      .m_axis_tlast (m_axis_tlast),
      .llr_eq_snr   (llr_eq_snr),
      .llr_sup_sts  (llr_sup_sts)
  );

  nsy_sup u_sup (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .time_in          (time_in),
      .csr_sup_cfg      (csr_all_cfg),
      .ain_sup_sts      (ain_sup_sts),
      .ddc_sup_sts      (ddc_sup_sts),
      .pol_sup_sts      (pol_sup_sts),
      .tr_sup_sts       (tr_sup_sts),
      .eq_sup_sts       (eq_sup_sts),
      .cfe_sup_sts      (cfe_sup_sts),
      .cpe_sup_sts      (cpe_sup_sts),
      .fsy_sup_sts      (fsy_sup_sts),
      .llr_sup_sts      (llr_sup_sts),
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

  nsy_csr u_csr (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .paddr           (paddr),
      .psel            (psel),
      .penable         (penable),
      .pwrite          (pwrite),
      .pwdata          (pwdata),
      .pstrb           (pstrb),
      .pprot           (pprot),
      .prdata          (prdata),
      .pready          (pready),
      .pslverr         (pslverr),
      .irq             (irq),
      .csr_all_cfg     (csr_all_cfg),
      .ain_sup_sts     (ain_sup_sts),
      .ddc_sup_sts     (ddc_sup_sts),
      .pol_sup_sts     (pol_sup_sts),
      .tr_sup_sts      (tr_sup_sts),
      .eq_sup_sts      (eq_sup_sts),
      .cfe_sup_sts     (cfe_sup_sts),
      .cpe_sup_sts     (cpe_sup_sts),
      .fsy_sup_sts     (fsy_sup_sts),
      .llr_sup_sts     (llr_sup_sts),
      .sup_csr_sts     (sup_csr_sts),
      .ain_csr_valid   (ain_ddc_valid),
      .ain_csr_beat    (ain_ddc_beat),
      .ddc_csr_valid   (ddc_pol_valid),
      .ddc_csr_beat    (ddc_pol_beat),
      .pol_csr_valid   (pol_tr_valid),
      .pol_csr_beat    (pol_tr_beat),
      .tr_csr_valid    (tr_eq_valid),
      .tr_csr_beat     (tr_eq_beat),
      .cpe_csr_valid   (cpe_fsy_valid),
      .cpe_csr_beat    (cpe_fsy_beat),
      .csr_eq_tap      (csr_eq_tap),
      .eq_csr_tap      (eq_csr_tap),
      .sup_csr_eq_flush(eq_csr_flush)
  );

endmodule
