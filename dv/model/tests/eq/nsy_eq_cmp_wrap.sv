// control structs are assembled by field name so the harness does not depend on their bit order
module nsy_eq_cmp_wrap
  import nsy_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic          [ 1:0] mode,
    input  logic          [ 7:0] cfg_cma_step,
    input  logic          [ 7:0] cfg_cma_decim,
    input  logic          [ 7:0] cfg_cma_lane,
    input  logic          [ 7:0] cfg_dd_step,
    input  logic          [ 7:0] cfg_dd_decim,
    input  logic                 cfg_dd_lms,
    input  logic                 ctl_flush,
    input  logic                 ctl_cma_en,
    input  logic                 ctl_dd_en,
    input  logic                 ctl_freeze,
    input  logic                 ctl_ortho,
    input  logic                 ctl_dd_wait,
    input  fade_t                sup_eq_fade,
    input  logic                 tr_eq_valid,
    input  t2_beat_t             tr_eq_beat,
    input  eq_map_t              fsy_eq_map,
    input  logic                 cfe_valid,
    input  logic          [15:0] cfe_phase,
    input  logic          [15:0] cfe_step,
    input  logic                 cpe_valid,
    input  logic          [15:0] cpe_phase_x,
    input  logic          [15:0] cpe_phase_y,
    input  logic          [15:0] llr_eq_snr,
    input  logic                 tap_snap,
    input  logic                 tap_load,
    input  logic          [ 1:0] tap_write,
    input  logic          [ 4:0] tap_index,
    input  logic          [23:0] tap_data_re,
    input  logic          [23:0] tap_data_im,
    output logic                 eq_cfe_valid,
    output sym_beat_t            eq_cfe_beat,
    output logic                 eq_cfe_exchange,
    output logic                 eq_cfe_reload,
    output logic          [15:0] sts_dispersion,
    output logic                 sts_dispersion_valid,
    output logic                 sts_dd_active,
    output logic          [ 4:0] sts_dd_step,
    output logic                 sts_reload,
    output logic                 tap_load_pending,
    output logic                 tap_flush,
    output logic          [23:0] tap_read_re,
    output logic          [23:0] tap_read_im
);

  eq_cfg_t csr_eq_cfg;
  eq_ctl_t sup_eq_ctl;
  eq_sts_t eq_sup_sts;
  cfe_eq_phase_t cfe_eq_phase;
  cpe_eq_phase_t cpe_eq_phase;
  eq_tap_req_t csr_eq_tap;
  eq_tap_rsp_t eq_csr_tap;

  always_comb begin
    csr_eq_cfg = '0;
    csr_eq_cfg.cma_step = cfg_cma_step[4:0];
    csr_eq_cfg.cma_decim = cfg_cma_decim[3:0];
    csr_eq_cfg.cma_lane = cfg_cma_lane[2:0];
    csr_eq_cfg.dd_step = cfg_dd_step[4:0];
    csr_eq_cfg.dd_decim = cfg_dd_decim[3:0];
    csr_eq_cfg.dd_lms = cfg_dd_lms;
  end

  always_comb begin
    cfe_eq_phase = '0;
    cfe_eq_phase.valid = cfe_valid;
    cfe_eq_phase.phase = cfe_phase;
    cfe_eq_phase.step = cfe_step;
    cpe_eq_phase = '0;
    cpe_eq_phase.valid = cpe_valid;
    cpe_eq_phase.phase[0] = cpe_phase_x;
    cpe_eq_phase.phase[1] = cpe_phase_y;
  end

  always_comb begin
    csr_eq_tap = '0;
    csr_eq_tap.snap = tap_snap;
    csr_eq_tap.load = tap_load;
    csr_eq_tap.write = tap_write;
    csr_eq_tap.index = tap_index;
    csr_eq_tap.data_re = tap_data_re;
    csr_eq_tap.data_im = tap_data_im;
  end

  always_comb begin
    sup_eq_ctl = '0;
    sup_eq_ctl.flush = ctl_flush;
    sup_eq_ctl.cma_en = ctl_cma_en;
    sup_eq_ctl.dd_en = ctl_dd_en;
    sup_eq_ctl.freeze = ctl_freeze;
    sup_eq_ctl.ortho = ctl_ortho;
    sup_eq_ctl.dd_wait = ctl_dd_wait;
  end

  assign sts_dispersion = eq_sup_sts.dispersion;
  assign sts_dispersion_valid = eq_sup_sts.dispersion_valid;
  assign sts_dd_active = eq_sup_sts.dd_active;
  assign sts_dd_step = eq_sup_sts.dd_step;
  assign sts_reload = eq_sup_sts.reload;
  assign tap_load_pending = eq_csr_tap.load_pending;
  assign tap_read_re = eq_csr_tap.data_re;
  assign tap_read_im = eq_csr_tap.data_im;

  nsy_eq u_eq (
      .clk            (clk),
      .rst_n          (rst_n),
      .csr_eq_mode    (mode_e'(mode)),
      .csr_eq_cfg     (csr_eq_cfg),
      .sup_eq_ctl     (sup_eq_ctl),
      .sup_eq_fade    (sup_eq_fade),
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
      .eq_csr_flush   (tap_flush),
      .eq_sup_sts     (eq_sup_sts)
  );

endmodule
