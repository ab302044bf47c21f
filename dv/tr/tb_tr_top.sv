module tb_tr_top
  import nsy_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic        [             1:0] mode,
    input  logic        [       NCO_W-1:0] step_nominal,
    input  logic        [            18:0] step_recip,
    input  logic        [             4:0] kp_acq,
    input  logic        [             4:0] ki_acq,
    input  logic        [             4:0] kp_trk,
    input  logic        [             4:0] ki_trk,
    input  logic        [             4:0] lw_shift,
    input  logic                           flush,
    input  logic                           track,
    input  logic                           holdover,
    input  logic                           fade_active,
    input  logic        [       TAG_W-1:0] fade_onset,
    input  logic                           fade_ended,
    input  logic        [       TAG_W-1:0] fade_finish,
    input  logic                           in_valid,
    input  logic signed [       SMP_W-1:0] in_x_re            [SMP_PER_BEAT],
    input  logic signed [       SMP_W-1:0] in_x_im            [SMP_PER_BEAT],
    input  logic signed [       SMP_W-1:0] in_y_re            [SMP_PER_BEAT],
    input  logic signed [       SMP_W-1:0] in_y_im            [SMP_PER_BEAT],
    input  logic        [       TAG_W-1:0] in_tag,
    input  logic        [      DIDX_W-1:0] in_didx,
    input  logic                           in_marker,
    input  logic                           in_fade,
    output logic                           out_valid,
    output logic signed [       SMP_W-1:0] out_x_re           [ T2_PER_BEAT],
    output logic signed [       SMP_W-1:0] out_x_im           [ T2_PER_BEAT],
    output logic signed [       SMP_W-1:0] out_y_re           [ T2_PER_BEAT],
    output logic signed [       SMP_W-1:0] out_y_im           [ T2_PER_BEAT],
    output logic                           out_fade,
    output logic                           out_marker,
    output logic                           out_slip,
    output logic        [SYM_PER_BEAT-1:0] out_erase,
    output logic        [       TAG_W-1:0] out_tag,
    output logic        [      DIDX_W-1:0] out_didx,
    output logic        [      SIDX_W-1:0] out_sidx,
    output logic        [        MU_W-1:0] out_mu,
    output logic        [       NCO_W-1:0] sts_step,
    output logic        [       NCO_W-1:0] sts_step_long,
    output logic                           sts_step_long_valid,
    output logic        [            15:0] sts_ted_power,
    output logic                           sts_slip,
    output logic        [            31:0] sts_slip_count,
    output logic                           sts_full,
    output logic signed [            26:0] ted_error,
    output logic                           ted_fade
);

  tr_cfg_t cfg;
  tr_ctl_t ctl;
  fade_t fade;
  smp_beat_t beat;
  t2_beat_t out_beat;
  tr_sts_t sts;

  always_comb begin
    cfg = '0;
    cfg.step_nominal = step_nominal;
    cfg.step_recip = step_recip;
    cfg.kp_acq = kp_acq;
    cfg.ki_acq = ki_acq;
    cfg.kp_trk = kp_trk;
    cfg.ki_trk = ki_trk;
    cfg.lw_shift = lw_shift;
    ctl.flush = flush;
    ctl.track = track;
    ctl.holdover = holdover;
    fade.active = fade_active;
    fade.onset = fade_onset;
    fade.ended = fade_ended;
    fade.finish = fade_finish;
    for (int i = 0; i < SMP_PER_BEAT; i++) begin
      beat.x[i].re = in_x_re[i];
      beat.x[i].im = in_x_im[i];
      beat.y[i].re = in_y_re[i];
      beat.y[i].im = in_y_im[i];
    end
    beat.side.tag = in_tag;
    beat.side.didx = in_didx;
    beat.side.marker = in_marker;
    beat.side.fade = in_fade;
  end

  nsy_tr u_tr (
      .clk         (clk),
      .rst_n       (rst_n),
      .csr_tr_mode (mode_e'(mode)),
      .csr_tr_cfg  (cfg),
      .sup_tr_ctl  (ctl),
      .sup_tr_fade (fade),
      .fsy_tr_defer(1'b0),
      .pol_tr_valid(in_valid),
      .pol_tr_beat (beat),
      .tr_eq_valid (out_valid),
      .tr_eq_beat  (out_beat),
      .tr_sup_sts  (sts)
  );

  always_comb begin
    for (int i = 0; i < T2_PER_BEAT; i++) begin
      out_x_re[i] = out_beat.x[i].re;
      out_x_im[i] = out_beat.x[i].im;
      out_y_re[i] = out_beat.y[i].re;
      out_y_im[i] = out_beat.y[i].im;
    end
    out_fade = out_beat.side.fade;
    out_marker = out_beat.side.marker;
    out_slip = out_beat.side.slip;
    out_erase = out_beat.side.erase;
    out_tag = out_beat.side.tag;
    out_didx = out_beat.side.didx;
    out_sidx = out_beat.side.sidx;
    out_mu = out_beat.side.mu;
    sts_step = sts.step;
    sts_step_long = sts.step_long;
    sts_step_long_valid = sts.step_long_valid;
    sts_ted_power = sts.ted_power;
    sts_slip = sts.slip;
    sts_slip_count = sts.slip_count;
    sts_full = sts.full;
  end

  // detector output at the loop filter, for the gear case
  assign ted_error = u_tr.ted_loop_error;
  assign ted_fade  = u_tr.ted_loop_fade;

endmodule
