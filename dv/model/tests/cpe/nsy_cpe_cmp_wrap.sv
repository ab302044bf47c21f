// configuration and status are connected by field name, so the harness
// does not depend on the bit order of the unit structs
module nsy_cpe_cmp_wrap
  import nsy_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic      [        1:0] cfg_mode,
    input  logic      [        7:0] cfg_win_len,
    input  logic                    cfg_pilots_on,
    input  logic      [ PSPC_W-1:0] cfg_pilot_spacing,
    input  logic                    ctl_flush,
    input  fade_t                   sup_cpe_fade,
    input  logic                    cfe_cpe_valid,
    input  sym_beat_t               cfe_cpe_beat,
    input  logic                    cfe_cpe_exchange,
    input  logic                    cfe_cpe_reload,
    input  logic                    amb_valid,
    input  logic      [        1:0] amb_quadrant_x,
    input  logic      [        1:0] amb_quadrant_y,
    input  logic                    timing_locked,
    input  logic      [ FNUM_W-1:0] timing_fnum,
    input  logic      [  POS_W-1:0] timing_pos,
    input  logic                    ref_pilot,
    input  logic                    ref_map,
    input  logic                    ref_realign,
    input  logic                    ref_present_x,
    input  logic      [PILOT_W-1:0] ref_re_x,
    input  logic      [PILOT_W-1:0] ref_im_x,
    input  logic                    ref_present_y,
    input  logic      [PILOT_W-1:0] ref_re_y,
    input  logic      [PILOT_W-1:0] ref_im_y,
    output logic                    cpe_fsy_valid,
    output sym_beat_t               cpe_fsy_beat,
    output logic                    cpe_fsy_exchange,
    output logic                    cpe_fsy_reload,
    output logic                    phase_valid,
    output logic      [PHASE_W-1:0] phase_x,
    output logic      [PHASE_W-1:0] phase_y,
    output logic      [       15:0] sts_vv_mag,
    output logic                    sts_slip,
    output logic                    sts_resolved,
    output logic      [       15:0] sts_slip_count
);

  cpe_cfg_t csr_cpe_cfg;
  cpe_ctl_t sup_cpe_ctl;
  fsy_cpe_amb_t fsy_cpe_amb;
  fsy_cpe_timing_t fsy_cpe_timing;
  fsy_cpe_ref_t fsy_cpe_ref;
  cpe_eq_phase_t cpe_eq_phase;
  cpe_sts_t cpe_sup_sts;

  always_comb begin
    csr_cpe_cfg = '0;
    csr_cpe_cfg.win_len = cfg_win_len;
    csr_cpe_cfg.pilots_on = cfg_pilots_on;
    csr_cpe_cfg.pilot_spacing = cfg_pilot_spacing;
  end

  always_comb begin
    sup_cpe_ctl = '0;
    sup_cpe_ctl.flush = ctl_flush;
  end

  always_comb begin
    fsy_cpe_amb = '0;
    fsy_cpe_amb.valid = amb_valid;
    fsy_cpe_amb.quadrant[0] = amb_quadrant_x;
    fsy_cpe_amb.quadrant[1] = amb_quadrant_y;
    fsy_cpe_timing = '0;
    fsy_cpe_timing.locked = timing_locked;
    fsy_cpe_timing.fnum = timing_fnum;
    fsy_cpe_timing.pos = timing_pos;
  end

  always_comb begin
    fsy_cpe_ref = '0;
    fsy_cpe_ref.pilot = ref_pilot;
    fsy_cpe_ref.map = ref_map;
    fsy_cpe_ref.realign = ref_realign;
    fsy_cpe_ref.prod[0].present = ref_present_x;
    fsy_cpe_ref.prod[0].re = ref_re_x;
    fsy_cpe_ref.prod[0].im = ref_im_x;
    fsy_cpe_ref.prod[1].present = ref_present_y;
    fsy_cpe_ref.prod[1].re = ref_re_y;
    fsy_cpe_ref.prod[1].im = ref_im_y;
  end

  assign phase_valid = cpe_eq_phase.valid;
  assign phase_x = cpe_eq_phase.phase[0];
  assign phase_y = cpe_eq_phase.phase[1];
  assign sts_vv_mag = cpe_sup_sts.vv_mag;
  assign sts_slip = cpe_sup_sts.slip;
  assign sts_resolved = cpe_sup_sts.resolved;
  assign sts_slip_count = cpe_sup_sts.slip_count;

  nsy_cpe u_cpe (
      .clk             (clk),
      .rst_n           (rst_n),
      .csr_cpe_mode    (mode_e'(cfg_mode)),
      .csr_cpe_cfg     (csr_cpe_cfg),
      .sup_cpe_ctl     (sup_cpe_ctl),
      .sup_cpe_fade    (sup_cpe_fade),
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

endmodule
