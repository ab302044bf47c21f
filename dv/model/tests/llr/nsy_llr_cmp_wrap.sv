// configuration and status are connected by field name, so the harness
// does not depend on the bit order of the unit structs
module nsy_llr_cmp_wrap
  import nsy_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic      [            1:0] cfg_mode,
    input  logic      [      NCW_W-1:0] cfg_n_cw,
    input  logic      [            3:0] cfg_noise_shift,
    input  logic                        cfg_pilots_on,
    input  logic      [     PSPC_W-1:0] cfg_pilot_spacing,
    input  logic      [     FLEN_W-1:0] cfg_frame_len,
    input  logic                        ctl_flush,
    input  fade_t                       ctl_unlock,
    input  logic                        fsy_llr_valid,
    input  frm_beat_t                   fsy_llr_beat,
    output logic                        m_axis_tvalid,
    input  logic                        m_axis_tready,
    output logic      [AXIS_DATA_W-1:0] m_axis_tdata,
    output logic      [AXIS_USER_W-1:0] m_axis_tuser,
    output logic                        m_axis_tlast,
    output logic      [           15:0] llr_eq_snr,
    output logic      [           15:0] sts_snr,
    output logic      [           31:0] sts_drop_count,
    output logic      [           31:0] sts_discard_count,
    output logic      [           31:0] sts_erased_symbol_count,
    output logic      [           31:0] sts_erased_frame_count,
    output logic      [           31:0] sts_cw_count
);

  llr_cfg_t csr_llr_cfg;
  llr_ctl_t sup_llr_ctl;
  llr_sts_t llr_sup_sts;

  always_comb begin
    csr_llr_cfg = '0;
    csr_llr_cfg.n_cw = cfg_n_cw;
    csr_llr_cfg.noise_shift = cfg_noise_shift;
    csr_llr_cfg.pilots_on = cfg_pilots_on;
    csr_llr_cfg.pilot_spacing = cfg_pilot_spacing;
    csr_llr_cfg.frame_len = cfg_frame_len;
  end

  always_comb begin
    sup_llr_ctl = '0;
    sup_llr_ctl.flush = ctl_flush;
    sup_llr_ctl.unlock = ctl_unlock;
  end

  assign sts_snr = llr_sup_sts.snr;
  assign sts_drop_count = llr_sup_sts.drop_count;
  assign sts_discard_count = llr_sup_sts.discard_count;
  assign sts_erased_symbol_count = llr_sup_sts.erased_symbol_count;
  assign sts_erased_frame_count = llr_sup_sts.erased_frame_count;
  assign sts_cw_count = llr_sup_sts.cw_count;

  nsy_llr u_llr (
      .clk          (clk),
      .rst_n        (rst_n),
      .csr_llr_mode (mode_e'(cfg_mode)),
      .csr_llr_cfg  (csr_llr_cfg),
      .sup_llr_ctl  (sup_llr_ctl),
      .fsy_llr_valid(fsy_llr_valid),
      .fsy_llr_beat (fsy_llr_beat),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tuser (m_axis_tuser),
      .m_axis_tlast (m_axis_tlast),
      .llr_eq_snr   (llr_eq_snr),
      .llr_sup_sts  (llr_sup_sts)
  );

endmodule
