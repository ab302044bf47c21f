// configuration and status are connected by field name, so the harness
// does not depend on the bit order of the unit structs
module nsy_fsy_cmp_wrap
  import nsy_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic      [       1:0] cfg_mode,
    input  logic      [FLEN_W-1:0] cfg_frame_len,
    input  logic      [       7:0] cfg_thresh_mult,
    input  logic      [       3:0] cfg_verify_win,
    input  logic      [      63:0] cfg_pattern_a,
    input  logic      [      63:0] cfg_pattern_b,
    input  logic                   cfg_pilots_on,
    input  logic      [PSPC_W-1:0] cfg_pilot_spacing,
    input  logic      [       3:0] cfg_miss_limit,
    input  logic      [       5:0] cfg_map_lead,
    input  logic                   ctl_flush,
    input  logic                   ctl_hold,
    input  logic                   ctl_keep,
    input  logic      [      31:0] ctl_coast_rate,
    input  logic      [       2:0] ctl_coast_shift,
    input  fade_t                  sup_fsy_fade,
    input  logic                   ain_fsy_valid,
    input  logic                   cpe_fsy_valid,
    input  sym_beat_t              cpe_fsy_beat,
    input  logic                   cpe_fsy_exchange,
    input  logic                   cpe_fsy_reload,
    output logic                   fsy_llr_valid,
    output frm_beat_t              fsy_llr_beat,
    output logic                   amb_valid,
    output logic      [       1:0] amb_quadrant_x,
    output logic      [       1:0] amb_quadrant_y,
    output logic                   timing_locked,
    output logic      [FNUM_W-1:0] timing_fnum,
    output logic      [ POS_W-1:0] timing_pos,
    output logic                   map_valid,
    output logic                   map_swap,
    output logic      [       1:0] map_delay_x,
    output logic      [       1:0] map_delay_y,
    output logic                   ref_pilot,
    output logic                   ref_map,
    output logic                   ref_realign,
    output logic                   ref_x_present,
    output logic     [PILOT_W-1:0] ref_x_re,
    output logic     [PILOT_W-1:0] ref_x_im,
    output logic                   ref_y_present,
    output logic     [PILOT_W-1:0] ref_y_re,
    output logic     [PILOT_W-1:0] ref_y_im,
    output logic                   tr_defer,
    output logic      [       1:0] sts_state,
    output logic                   sts_locked,
    output logic      [FNUM_W-1:0] sts_fnum,
    output logic                   sts_frame_start,
    output logic      [ TAG_W-1:0] sts_start_tag,
    output logic      [DIDX_W-1:0] sts_start_didx,
    output logic      [SIDX_W-1:0] sts_start_sidx,
    output logic      [  MU_W-1:0] sts_start_mu,
    output logic      [       2:0] sts_start_lane,
    output logic                   sts_degenerate,
    output logic                   sts_renumbered
);

  fsy_cfg_t csr_fsy_cfg;
  fsy_ctl_t sup_fsy_ctl;
  fsy_cpe_amb_t fsy_cpe_amb;
  fsy_cpe_timing_t fsy_cpe_timing;
  eq_map_t fsy_eq_map;
  fsy_cpe_ref_t fsy_cpe_ref;
  fsy_sts_t fsy_sup_sts;

  always_comb begin
    csr_fsy_cfg = '0;
    csr_fsy_cfg.frame_len = cfg_frame_len;
    csr_fsy_cfg.thresh_mult = cfg_thresh_mult;
    csr_fsy_cfg.verify_win = cfg_verify_win;
    csr_fsy_cfg.pattern_a = cfg_pattern_a;
    csr_fsy_cfg.pattern_b = cfg_pattern_b;
    csr_fsy_cfg.pilots_on = cfg_pilots_on;
    csr_fsy_cfg.pilot_spacing = cfg_pilot_spacing;
    csr_fsy_cfg.miss_limit = cfg_miss_limit;
    csr_fsy_cfg.map_lead = cfg_map_lead;
  end

  always_comb begin
    sup_fsy_ctl = '0;
    sup_fsy_ctl.flush = ctl_flush;
    sup_fsy_ctl.hold = ctl_hold;
    sup_fsy_ctl.keep = ctl_keep;
    sup_fsy_ctl.coast_rate = ctl_coast_rate;
    sup_fsy_ctl.coast_shift = ctl_coast_shift;
  end

  assign amb_valid = fsy_cpe_amb.valid;
  assign amb_quadrant_x = fsy_cpe_amb.quadrant[0];
  assign amb_quadrant_y = fsy_cpe_amb.quadrant[1];
  assign timing_locked = fsy_cpe_timing.locked;
  assign timing_fnum = fsy_cpe_timing.fnum;
  assign timing_pos = fsy_cpe_timing.pos;
  assign map_valid = fsy_eq_map.valid;
  assign map_swap = fsy_eq_map.swap;
  assign map_delay_x = fsy_eq_map.delay_x;
  assign map_delay_y = fsy_eq_map.delay_y;
  assign ref_pilot = fsy_cpe_ref.pilot;
  assign ref_map = fsy_cpe_ref.map;
  assign ref_realign = fsy_cpe_ref.realign;
  assign ref_x_present = fsy_cpe_ref.prod[0].present;
  assign ref_x_re = fsy_cpe_ref.prod[0].re;
  assign ref_x_im = fsy_cpe_ref.prod[0].im;
  assign ref_y_present = fsy_cpe_ref.prod[1].present;
  assign ref_y_re = fsy_cpe_ref.prod[1].re;
  assign ref_y_im = fsy_cpe_ref.prod[1].im;
  assign sts_state = fsy_sup_sts.state;
  assign sts_locked = fsy_sup_sts.locked;
  assign sts_fnum = fsy_sup_sts.fnum;
  assign sts_frame_start = fsy_sup_sts.frame_start;
  assign sts_start_tag = fsy_sup_sts.start_tag;
  assign sts_start_didx = fsy_sup_sts.start_didx;
  assign sts_start_sidx = fsy_sup_sts.start_sidx;
  assign sts_start_mu = fsy_sup_sts.start_mu;
  assign sts_start_lane = fsy_sup_sts.start_lane;
  assign sts_degenerate = fsy_sup_sts.degenerate;
  assign sts_renumbered = fsy_sup_sts.renumbered;

  nsy_fsy u_fsy (
      .clk           (clk),
      .rst_n         (rst_n),
      .csr_fsy_mode  (mode_e'(cfg_mode)),
      .csr_fsy_cfg   (csr_fsy_cfg),
      .sup_fsy_ctl   (sup_fsy_ctl),
      .sup_fsy_fade  (sup_fsy_fade),
      .ain_fsy_valid (ain_fsy_valid),
      .cpe_fsy_valid (cpe_fsy_valid),
      .cpe_fsy_beat  (cpe_fsy_beat),
      .cpe_fsy_exchange(cpe_fsy_exchange),
      .cpe_fsy_reload(cpe_fsy_reload),
      .fsy_llr_valid (fsy_llr_valid),
      .fsy_llr_beat  (fsy_llr_beat),
      .fsy_cpe_amb   (fsy_cpe_amb),
      .fsy_cpe_timing(fsy_cpe_timing),
      .fsy_cpe_ref   (fsy_cpe_ref),
      .fsy_tr_defer  (tr_defer),
      .fsy_eq_map    (fsy_eq_map),
      .fsy_sup_sts   (fsy_sup_sts)
  );

endmodule
