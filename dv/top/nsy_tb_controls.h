#pragma once

#include "Vnsy_top.h"
#include "Vnsy_top___024root.h"
#include "nsy_model_beats.h"
#include "nsy_model_top.h"

#define PROBE(name) (top_.rootp->nsy_top__DOT__u_tb_probe__DOT__probe_##name)

namespace nsy_model {

// settings and controls at the unit ports, as the probe shows them before the edge
inline TopControls probe_controls(const Vnsy_top& top_) {
  TopControls c;
  c.mode = static_cast<Mode>(PROBE(mode));
  c.fade = from_port<Fade>(PROBE(fade));
  for (unsigned lane = 0; lane < ADC_LANES; ++lane) c.ain_cfg.deskew[lane] = PROBE(ain_deskew)[lane];
  c.ain_cfg.dc_shift = PROBE(ain_dc_shift);
  for (unsigned stream = 0; stream < STREAMS; ++stream) {
    c.ain_cfg.iq_gain[stream] = static_cast<int16_t>(PROBE(ain_iq_gain)[stream]);
    c.ain_cfg.iq_phase[stream] = static_cast<int16_t>(PROBE(ain_iq_phase)[stream]);
  }
  c.ain_cfg.agc_en = PROBE(ain_agc_en);
  c.ain_cfg.agc_target = PROBE(ain_agc_target);
  c.ain_cfg.agc_attack = PROBE(ain_agc_attack);
  c.ain_cfg.agc_decay = PROBE(ain_agc_decay);
  c.ain_ctl.flush = PROBE(ain_flush);
  c.ain_ctl.hold = PROBE(ain_hold);

  c.ddc_cfg.dec_log2 = PROBE(ddc_dec_log2);
  c.ddc_ctl.flush = PROBE(ddc_flush);
  c.ddc_ctl.freq_load = PROBE(ddc_freq_load);
  c.ddc_ctl.freq = PROBE(ddc_freq);

  c.pol_cfg.acc_log2 = PROBE(pol_acc_log2);
  c.pol_cfg.acc_stride = PROBE(pol_acc_stride);
  c.pol_cfg.lpf_shift = PROBE(pol_lpf_shift);
  c.pol_cfg.alpha_min = PROBE(pol_alpha_min);
  c.pol_ctl.flush = PROBE(pol_flush);
  c.pol_ctl.freeze = PROBE(pol_freeze);

  c.tr_cfg.step_nominal = PROBE(tr_step_nominal);
  c.tr_cfg.step_recip = PROBE(tr_step_recip);
  c.tr_cfg.kp_acq = PROBE(tr_kp_acq);
  c.tr_cfg.ki_acq = PROBE(tr_ki_acq);
  c.tr_cfg.kp_trk = PROBE(tr_kp_trk);
  c.tr_cfg.ki_trk = PROBE(tr_ki_trk);
  c.tr_cfg.lw_shift = PROBE(tr_lw_shift);
  c.tr_ctl.flush = PROBE(tr_flush);
  c.tr_ctl.track = PROBE(tr_track);
  c.tr_ctl.holdover = PROBE(tr_holdover);

  c.eq_cfg.cma_step = PROBE(eq_cma_step);
  c.eq_cfg.cma_decim = PROBE(eq_cma_decim);
  c.eq_cfg.cma_lane = PROBE(eq_cma_lane);
  c.eq_cfg.dd_step = PROBE(eq_dd_step);
  c.eq_cfg.dd_decim = PROBE(eq_dd_decim);
  c.eq_cfg.dd_lms = PROBE(eq_dd_lms);
  c.eq_ctl.flush = PROBE(eq_flush);
  c.eq_ctl.cma_en = PROBE(eq_cma_en);
  c.eq_ctl.dd_en = PROBE(eq_dd_en);
  c.eq_ctl.freeze = PROBE(eq_freeze);
  c.eq_ctl.ortho = PROBE(eq_ortho);
  c.eq_ctl.dd_wait = PROBE(eq_dd_wait);
  c.eq_map = from_port<EqMap>(PROBE(eq_map));
  c.eq_tap.snap = PROBE(eq_tap_snap);
  c.eq_tap.load = PROBE(eq_tap_load);
  c.eq_tap.write = PROBE(eq_tap_write);
  c.eq_tap.index = PROBE(eq_tap_index);
  c.eq_tap.data_re = static_cast<int32_t>(static_cast<uint32_t>(PROBE(eq_tap_data_re)) << 8) >> 8;
  c.eq_tap.data_im = static_cast<int32_t>(static_cast<uint32_t>(PROBE(eq_tap_data_im)) << 8) >> 8;
  c.eq_cfe_phase.valid = PROBE(cfe_phase_valid);
  c.eq_cfe_phase.phase = PROBE(cfe_phase);
  c.eq_cfe_phase.step = PROBE(cfe_step);
  c.eq_cpe_phase.valid = PROBE(cpe_phase_valid);
  c.eq_cpe_phase.phase = {static_cast<uint16_t>(PROBE(cpe_phase_x)), static_cast<uint16_t>(PROBE(cpe_phase_y))};
  c.eq_snr = PROBE(llr_snr);

  c.cfe_cfg.win_log2 = PROBE(cfe_win_log2);
  c.cfe_cfg.lpf_shift = PROBE(cfe_lpf_shift);
  c.cfe_cfg.kf_acq = PROBE(cfe_kf_acq);
  c.cfe_cfg.kr_acq = PROBE(cfe_kr_acq);
  c.cfe_cfg.kf_trk = PROBE(cfe_kf_trk);
  c.cfe_cfg.kr_trk = PROBE(cfe_kr_trk);
  c.cfe_cfg.front_scale = PROBE(cfe_front_scale);
  c.cfe_ctl.flush = PROBE(cfe_flush);
  c.cfe_ctl.loop_en = PROBE(cfe_loop_en);
  c.cfe_ctl.holdover = PROBE(cfe_holdover);
  c.cfe_ctl.track = PROBE(cfe_track);
  c.cfe_ctl.front_step = PROBE(cfe_front_step);

  c.cpe_cfg.win_len = PROBE(cpe_win_len);
  c.cpe_cfg.pilots_on = PROBE(cpe_pilots_on);
  c.cpe_cfg.pilot_spacing = PROBE(cpe_pilot_spacing);
  c.cpe_flush = PROBE(cpe_flush);
  c.cpe_amb = from_port<FsyCpeAmb>(PROBE(cpe_amb));
  c.cpe_ref.pilot = PROBE(cpe_ref_pilot);
  c.cpe_ref.map = PROBE(cpe_ref_map);
  c.cpe_ref.realign = PROBE(cpe_ref_realign);
  c.cpe_ref.prod[0].present = PROBE(cpe_ref_present) & 1;
  c.cpe_ref.prod[0].re = static_cast<int16_t>(PROBE(cpe_ref_x_re));
  c.cpe_ref.prod[0].im = static_cast<int16_t>(PROBE(cpe_ref_x_im));
  c.cpe_ref.prod[1].present = (PROBE(cpe_ref_present) >> 1) & 1;
  c.cpe_ref.prod[1].re = static_cast<int16_t>(PROBE(cpe_ref_y_re));
  c.cpe_ref.prod[1].im = static_cast<int16_t>(PROBE(cpe_ref_y_im));
  c.tr_defer = PROBE(tr_defer);

  c.fsy_cfg.frame_len = PROBE(fsy_frame_len);
  c.fsy_cfg.thresh_mult = PROBE(fsy_thresh_mult);
  c.fsy_cfg.verify_win = PROBE(fsy_verify_win);
  c.fsy_cfg.pattern_a = PROBE(fsy_pattern_a);
  c.fsy_cfg.pattern_b = PROBE(fsy_pattern_b);
  c.fsy_cfg.pilots_on = PROBE(fsy_pilots_on);
  c.fsy_cfg.pilot_spacing = PROBE(fsy_pilot_spacing);
  c.fsy_cfg.miss_limit = PROBE(fsy_miss_limit);
  c.fsy_cfg.map_lead = PROBE(fsy_map_lead);
  c.fsy_ctl.flush = PROBE(fsy_flush);
  c.fsy_ctl.hold = PROBE(fsy_hold);
  c.fsy_ctl.keep = PROBE(fsy_keep);
  c.fsy_ctl.coast_rate = PROBE(fsy_coast_rate);
  c.fsy_ctl.coast_shift = PROBE(fsy_coast_shift);

  c.llr_cfg.n_cw = PROBE(llr_n_cw);
  c.llr_cfg.noise_shift = PROBE(llr_noise_shift);
  c.llr_cfg.pilots_on = PROBE(llr_pilots_on);
  c.llr_cfg.pilot_spacing = PROBE(llr_pilot_spacing);
  c.llr_cfg.frame_len = PROBE(llr_frame_len);
  c.llr_flush = PROBE(llr_flush);
  c.llr_unlock = from_port<Fade>(PROBE(llr_unlock));
  return c;
}

}  // namespace nsy_model
