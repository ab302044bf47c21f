// testbench view of the unit boundaries inside nsy_top, bound in the chain build only
module nsy_tb_top_probe
  import nsy_pkg::*;
(
    input logic rst_sync_n,
    input nsy_cfg_t csr_all_cfg,
    input fade_t sup_dp_fade,
    input ain_ctl_t sup_ain_ctl,
    input ddc_ctl_t sup_ddc_ctl,
    input pol_ctl_t sup_pol_ctl,
    input tr_ctl_t sup_tr_ctl,
    input eq_ctl_t sup_eq_ctl,
    input cfe_ctl_t sup_cfe_ctl,
    input cpe_ctl_t sup_cpe_ctl,
    input fsy_ctl_t sup_fsy_ctl,
    input llr_ctl_t sup_llr_ctl,
    input logic ain_ddc_valid,
    input smp_beat_t ain_ddc_beat,
    input logic ddc_pol_valid,
    input smp_beat_t ddc_pol_beat,
    input logic pol_tr_valid,
    input smp_beat_t pol_tr_beat,
    input logic tr_eq_valid,
    input t2_beat_t tr_eq_beat,
    input logic eq_cfe_valid,
    input sym_beat_t eq_cfe_beat,
    input logic cfe_cpe_valid,
    input sym_beat_t cfe_cpe_beat,
    input logic cfe_cpe_exchange,
    input logic cpe_fsy_valid,
    input sym_beat_t cpe_fsy_beat,
    input logic fsy_llr_valid,
    input frm_beat_t fsy_llr_beat,
    input eq_map_t fsy_eq_map,
    input eq_tap_req_t csr_eq_tap,
    input cfe_eq_phase_t cfe_eq_phase,
    input cpe_eq_phase_t cpe_eq_phase,
    input logic [15:0] llr_eq_snr,
    input fsy_cpe_amb_t fsy_cpe_amb,
    input fsy_cpe_ref_t fsy_cpe_ref,
    input logic fsy_tr_defer,
    input sup_sts_t sup_csr_sts,
    input ain_sts_t ain_sup_sts,
    input ddc_sts_t ddc_sup_sts,
    input pol_sts_t pol_sup_sts,
    input tr_sts_t tr_sup_sts,
    input eq_sts_t eq_sup_sts,
    input cfe_sts_t cfe_sup_sts,
    input cpe_sts_t cpe_sup_sts,
    input fsy_sts_t fsy_sup_sts,
    input llr_sts_t llr_sup_sts
);

  logic probe_rst_sync_n  /*verilator public_flat_rd*/;

  assign probe_rst_sync_n = rst_sync_n;

  // unit boundaries
  logic probe_ain_valid  /*verilator public_flat_rd*/;
  logic [$bits(smp_beat_t)-1:0] probe_ain_beat  /*verilator public_flat_rd*/;
  logic probe_ddc_valid  /*verilator public_flat_rd*/;
  logic [$bits(smp_beat_t)-1:0] probe_ddc_beat  /*verilator public_flat_rd*/;
  logic probe_pol_valid  /*verilator public_flat_rd*/;
  logic [$bits(smp_beat_t)-1:0] probe_pol_beat  /*verilator public_flat_rd*/;
  logic probe_tr_valid  /*verilator public_flat_rd*/;
  logic [$bits(t2_beat_t)-1:0] probe_tr_beat  /*verilator public_flat_rd*/;
  logic probe_eq_valid  /*verilator public_flat_rd*/;
  logic [$bits(sym_beat_t)-1:0] probe_eq_beat  /*verilator public_flat_rd*/;
  logic probe_cfe_valid  /*verilator public_flat_rd*/;
  logic [$bits(sym_beat_t)-1:0] probe_cfe_beat  /*verilator public_flat_rd*/;
  logic probe_cfe_exchange  /*verilator public_flat_rd*/;
  logic [15:0] probe_cpe_slip_count  /*verilator public_flat_rd*/;
  logic probe_cpe_valid  /*verilator public_flat_rd*/;
  logic [$bits(sym_beat_t)-1:0] probe_cpe_beat  /*verilator public_flat_rd*/;
  logic probe_fsy_valid  /*verilator public_flat_rd*/;
  logic [$bits(frm_beat_t)-1:0] probe_fsy_beat  /*verilator public_flat_rd*/;

  assign probe_ain_valid = ain_ddc_valid;
  assign probe_ain_beat  = ain_ddc_beat;
  assign probe_ddc_valid = ddc_pol_valid;
  assign probe_ddc_beat  = ddc_pol_beat;
  assign probe_pol_valid = pol_tr_valid;
  assign probe_pol_beat  = pol_tr_beat;
  assign probe_tr_valid  = tr_eq_valid;
  assign probe_tr_beat   = tr_eq_beat;
  assign probe_eq_valid  = eq_cfe_valid;
  assign probe_eq_beat   = eq_cfe_beat;
  assign probe_cfe_valid = cfe_cpe_valid;
  assign probe_cfe_beat  = cfe_cpe_beat;
  assign probe_cfe_exchange = cfe_cpe_exchange;
  assign probe_cpe_slip_count = cpe_sup_sts.slip_count;
  assign probe_cpe_valid = cpe_fsy_valid;
  assign probe_cpe_beat  = cpe_fsy_beat;
  assign probe_fsy_valid = fsy_llr_valid;
  assign probe_fsy_beat  = fsy_llr_beat;

  // side structs in their packed layout
  logic [$bits(fade_t)-1:0] probe_fade  /*verilator public_flat_rd*/;
  logic [$bits(eq_map_t)-1:0] probe_eq_map  /*verilator public_flat_rd*/;
  logic [$bits(fsy_cpe_amb_t)-1:0] probe_cpe_amb  /*verilator public_flat_rd*/;

  assign probe_fade    = sup_dp_fade;
  assign probe_eq_map  = fsy_eq_map;
  assign probe_cpe_amb = fsy_cpe_amb;

  // pilot reports and preamble zone, fed back to the models of nsy_cpe and nsy_tr
  logic probe_cpe_ref_pilot  /*verilator public_flat_rd*/;
  logic probe_cpe_ref_map  /*verilator public_flat_rd*/;
  logic probe_cpe_ref_realign  /*verilator public_flat_rd*/;
  logic [1:0] probe_cpe_ref_present  /*verilator public_flat_rd*/;
  logic [15:0] probe_cpe_ref_x_re  /*verilator public_flat_rd*/;
  logic [15:0] probe_cpe_ref_x_im  /*verilator public_flat_rd*/;
  logic [15:0] probe_cpe_ref_y_re  /*verilator public_flat_rd*/;
  logic [15:0] probe_cpe_ref_y_im  /*verilator public_flat_rd*/;
  logic probe_tr_defer  /*verilator public_flat_rd*/;
  assign probe_cpe_ref_pilot = fsy_cpe_ref.pilot;
  assign probe_cpe_ref_map = fsy_cpe_ref.map;
  assign probe_cpe_ref_realign = fsy_cpe_ref.realign;
  assign probe_cpe_ref_present = {fsy_cpe_ref.prod[1].present, fsy_cpe_ref.prod[0].present};
  assign probe_cpe_ref_x_re = 16'(fsy_cpe_ref.prod[0].re);
  assign probe_cpe_ref_x_im = 16'(fsy_cpe_ref.prod[0].im);
  assign probe_cpe_ref_y_re = 16'(fsy_cpe_ref.prod[1].re);
  assign probe_cpe_ref_y_im = 16'(fsy_cpe_ref.prod[1].im);
  assign probe_tr_defer = fsy_tr_defer;

  // mode and ain
  logic [1:0] probe_mode  /*verilator public_flat_rd*/;
  logic [5:0] probe_ain_deskew[ADC_LANES]  /*verilator public_flat_rd*/;
  logic [3:0] probe_ain_dc_shift  /*verilator public_flat_rd*/;
  logic [15:0] probe_ain_iq_gain[STREAMS]  /*verilator public_flat_rd*/;
  logic [15:0] probe_ain_iq_phase[STREAMS]  /*verilator public_flat_rd*/;
  logic probe_ain_agc_en  /*verilator public_flat_rd*/;
  logic [15:0] probe_ain_agc_target  /*verilator public_flat_rd*/;
  logic [3:0] probe_ain_agc_attack  /*verilator public_flat_rd*/;
  logic [3:0] probe_ain_agc_decay  /*verilator public_flat_rd*/;
  logic probe_ain_flush  /*verilator public_flat_rd*/;
  logic probe_ain_hold  /*verilator public_flat_rd*/;

  assign probe_mode = csr_all_cfg.mode;
  for (genvar lane = 0; lane < ADC_LANES; lane++) begin : g_lane
    assign probe_ain_deskew[lane] = csr_all_cfg.ain.deskew[lane];
  end
  for (genvar stream = 0; stream < STREAMS; stream++) begin : g_stream
    assign probe_ain_iq_gain[stream]  = csr_all_cfg.ain.iq_gain[stream];
    assign probe_ain_iq_phase[stream] = csr_all_cfg.ain.iq_phase[stream];
  end
  assign probe_ain_dc_shift   = csr_all_cfg.ain.dc_shift;
  assign probe_ain_agc_en     = csr_all_cfg.ain.agc_en;
  assign probe_ain_agc_target = csr_all_cfg.ain.agc_target;
  assign probe_ain_agc_attack = csr_all_cfg.ain.agc_attack;
  assign probe_ain_agc_decay  = csr_all_cfg.ain.agc_decay;
  assign probe_ain_flush      = sup_ain_ctl.flush;
  assign probe_ain_hold       = sup_ain_ctl.hold;

  // ddc
  logic [DEC_LOG2_W-1:0] probe_ddc_dec_log2  /*verilator public_flat_rd*/;
  logic probe_ddc_flush  /*verilator public_flat_rd*/;
  logic probe_ddc_freq_load  /*verilator public_flat_rd*/;
  logic [NCO_W-1:0] probe_ddc_freq  /*verilator public_flat_rd*/;

  assign probe_ddc_dec_log2  = csr_all_cfg.ddc.dec_log2;
  assign probe_ddc_flush     = sup_ddc_ctl.flush;
  assign probe_ddc_freq_load = sup_ddc_ctl.freq_load;
  assign probe_ddc_freq      = sup_ddc_ctl.freq;

  // pol
  logic [3:0] probe_pol_acc_log2  /*verilator public_flat_rd*/;
  logic [1:0] probe_pol_acc_stride  /*verilator public_flat_rd*/;
  logic [3:0] probe_pol_lpf_shift  /*verilator public_flat_rd*/;
  logic [15:0] probe_pol_alpha_min  /*verilator public_flat_rd*/;
  logic probe_pol_flush  /*verilator public_flat_rd*/;
  logic probe_pol_freeze  /*verilator public_flat_rd*/;

  assign probe_pol_acc_log2   = csr_all_cfg.pol.acc_log2;
  assign probe_pol_acc_stride = csr_all_cfg.pol.acc_stride;
  assign probe_pol_lpf_shift  = csr_all_cfg.pol.lpf_shift;
  assign probe_pol_alpha_min  = csr_all_cfg.pol.alpha_min;
  assign probe_pol_flush      = sup_pol_ctl.flush;
  assign probe_pol_freeze     = sup_pol_ctl.freeze;

  // tr
  logic [NCO_W-1:0] probe_tr_step_nominal  /*verilator public_flat_rd*/;
  logic [18:0] probe_tr_step_recip  /*verilator public_flat_rd*/;
  logic [4:0] probe_tr_kp_acq  /*verilator public_flat_rd*/;
  logic [4:0] probe_tr_ki_acq  /*verilator public_flat_rd*/;
  logic [4:0] probe_tr_kp_trk  /*verilator public_flat_rd*/;
  logic [4:0] probe_tr_ki_trk  /*verilator public_flat_rd*/;
  logic [4:0] probe_tr_lw_shift  /*verilator public_flat_rd*/;
  logic probe_tr_flush  /*verilator public_flat_rd*/;
  logic probe_tr_track  /*verilator public_flat_rd*/;
  logic probe_tr_holdover  /*verilator public_flat_rd*/;

  assign probe_tr_step_nominal = csr_all_cfg.tr.step_nominal;
  assign probe_tr_step_recip   = csr_all_cfg.tr.step_recip;
  assign probe_tr_kp_acq       = csr_all_cfg.tr.kp_acq;
  assign probe_tr_ki_acq       = csr_all_cfg.tr.ki_acq;
  assign probe_tr_kp_trk       = csr_all_cfg.tr.kp_trk;
  assign probe_tr_ki_trk       = csr_all_cfg.tr.ki_trk;
  assign probe_tr_lw_shift     = csr_all_cfg.tr.lw_shift;
  assign probe_tr_flush        = sup_tr_ctl.flush;
  assign probe_tr_track        = sup_tr_ctl.track;
  assign probe_tr_holdover     = sup_tr_ctl.holdover;

  // eq
  logic [4:0] probe_eq_cma_step  /*verilator public_flat_rd*/;
  logic [3:0] probe_eq_cma_decim  /*verilator public_flat_rd*/;
  logic [2:0] probe_eq_cma_lane  /*verilator public_flat_rd*/;
  logic [4:0] probe_eq_dd_step  /*verilator public_flat_rd*/;
  logic [3:0] probe_eq_dd_decim  /*verilator public_flat_rd*/;
  logic probe_eq_dd_lms  /*verilator public_flat_rd*/;
  logic probe_eq_flush  /*verilator public_flat_rd*/;
  logic probe_eq_cma_en  /*verilator public_flat_rd*/;
  logic probe_eq_dd_en  /*verilator public_flat_rd*/;
  logic probe_eq_freeze  /*verilator public_flat_rd*/;
  logic probe_eq_ortho  /*verilator public_flat_rd*/;
  logic probe_eq_dd_wait  /*verilator public_flat_rd*/;

  assign probe_eq_cma_step  = csr_all_cfg.eq.cma_step;
  assign probe_eq_cma_decim = csr_all_cfg.eq.cma_decim;
  assign probe_eq_cma_lane  = csr_all_cfg.eq.cma_lane;
  assign probe_eq_dd_step   = csr_all_cfg.eq.dd_step;
  assign probe_eq_dd_decim  = csr_all_cfg.eq.dd_decim;
  assign probe_eq_dd_lms    = csr_all_cfg.eq.dd_lms;
  assign probe_eq_flush     = sup_eq_ctl.flush;
  assign probe_eq_cma_en    = sup_eq_ctl.cma_en;
  assign probe_eq_dd_en     = sup_eq_ctl.dd_en;
  assign probe_eq_freeze    = sup_eq_ctl.freeze;
  assign probe_eq_ortho     = sup_eq_ctl.ortho;
  assign probe_eq_dd_wait   = sup_eq_ctl.dd_wait;

  // eq tap window
  logic probe_eq_tap_snap  /*verilator public_flat_rd*/;
  logic probe_eq_tap_load  /*verilator public_flat_rd*/;
  logic [1:0] probe_eq_tap_write  /*verilator public_flat_rd*/;
  logic [EQ_TAP_INDEX_W-1:0] probe_eq_tap_index  /*verilator public_flat_rd*/;
  logic [EQ_TAP_W-1:0] probe_eq_tap_data_re  /*verilator public_flat_rd*/;
  logic [EQ_TAP_W-1:0] probe_eq_tap_data_im  /*verilator public_flat_rd*/;

  assign probe_eq_tap_snap    = csr_eq_tap.snap;
  assign probe_eq_tap_load    = csr_eq_tap.load;
  assign probe_eq_tap_write   = csr_eq_tap.write;
  assign probe_eq_tap_index   = csr_eq_tap.index;
  assign probe_eq_tap_data_re = csr_eq_tap.data_re;
  assign probe_eq_tap_data_im = csr_eq_tap.data_im;

  // eq phase references and snr
  logic probe_cfe_phase_valid  /*verilator public_flat_rd*/;
  logic [PHASE_W-1:0] probe_cfe_phase  /*verilator public_flat_rd*/;
  logic [PHASE_W-1:0] probe_cfe_step  /*verilator public_flat_rd*/;
  logic probe_cpe_phase_valid  /*verilator public_flat_rd*/;
  logic [PHASE_W-1:0] probe_cpe_phase_x  /*verilator public_flat_rd*/;
  logic [PHASE_W-1:0] probe_cpe_phase_y  /*verilator public_flat_rd*/;
  logic [15:0] probe_llr_snr  /*verilator public_flat_rd*/;

  assign probe_cfe_phase_valid = cfe_eq_phase.valid;
  assign probe_cfe_phase       = cfe_eq_phase.phase;
  assign probe_cfe_step        = cfe_eq_phase.step;
  assign probe_cpe_phase_valid = cpe_eq_phase.valid;
  assign probe_cpe_phase_x     = cpe_eq_phase.phase[0];
  assign probe_cpe_phase_y     = cpe_eq_phase.phase[1];
  assign probe_llr_snr         = llr_eq_snr;

  // cfe
  logic [3:0] probe_cfe_win_log2  /*verilator public_flat_rd*/;
  logic [3:0] probe_cfe_lpf_shift  /*verilator public_flat_rd*/;
  logic [4:0] probe_cfe_kf  /*verilator public_flat_rd*/;
  logic [4:0] probe_cfe_kr  /*verilator public_flat_rd*/;
  logic [19:0] probe_cfe_front_scale  /*verilator public_flat_rd*/;
  logic probe_cfe_flush  /*verilator public_flat_rd*/;
  logic probe_cfe_loop_en  /*verilator public_flat_rd*/;
  logic probe_cfe_holdover  /*verilator public_flat_rd*/;
  logic probe_cfe_track  /*verilator public_flat_rd*/;
  logic [NCO_W-1:0] probe_cfe_front_step  /*verilator public_flat_rd*/;

  assign probe_cfe_win_log2    = csr_all_cfg.cfe.win_log2;
  assign probe_cfe_lpf_shift   = csr_all_cfg.cfe.lpf_shift;
  assign probe_cfe_kf          = sup_cfe_ctl.track ? csr_all_cfg.cfe.kf_trk : csr_all_cfg.cfe.kf_acq;
  assign probe_cfe_kr          = sup_cfe_ctl.track ? csr_all_cfg.cfe.kr_trk : csr_all_cfg.cfe.kr_acq;
  assign probe_cfe_front_scale = csr_all_cfg.cfe.front_scale;
  assign probe_cfe_flush       = sup_cfe_ctl.flush;
  assign probe_cfe_loop_en     = sup_cfe_ctl.loop_en;
  assign probe_cfe_holdover    = sup_cfe_ctl.holdover;
  assign probe_cfe_track       = sup_cfe_ctl.track;
  assign probe_cfe_front_step  = sup_cfe_ctl.front_step;

  // cpe
  logic [7:0] probe_cpe_win_len  /*verilator public_flat_rd*/;
  logic probe_cpe_pilots_on  /*verilator public_flat_rd*/;
  logic [PSPC_W-1:0] probe_cpe_pilot_spacing  /*verilator public_flat_rd*/;
  logic probe_cpe_flush  /*verilator public_flat_rd*/;

  assign probe_cpe_win_len       = csr_all_cfg.cpe.win_len;
  assign probe_cpe_pilots_on     = csr_all_cfg.cpe.pilots_on;
  assign probe_cpe_pilot_spacing = csr_all_cfg.cpe.pilot_spacing;
  assign probe_cpe_flush         = sup_cpe_ctl.flush;

  // fsy
  logic [FLEN_W-1:0] probe_fsy_frame_len  /*verilator public_flat_rd*/;
  logic [7:0] probe_fsy_thresh_mult  /*verilator public_flat_rd*/;
  logic [3:0] probe_fsy_verify_win  /*verilator public_flat_rd*/;
  logic [63:0] probe_fsy_pattern_a  /*verilator public_flat_rd*/;
  logic [63:0] probe_fsy_pattern_b  /*verilator public_flat_rd*/;
  logic probe_fsy_pilots_on  /*verilator public_flat_rd*/;
  logic [PSPC_W-1:0] probe_fsy_pilot_spacing  /*verilator public_flat_rd*/;
  logic [3:0] probe_fsy_miss_limit  /*verilator public_flat_rd*/;
  logic [5:0] probe_fsy_map_lead  /*verilator public_flat_rd*/;
  logic probe_fsy_flush  /*verilator public_flat_rd*/;
  logic probe_fsy_hold  /*verilator public_flat_rd*/;
  logic probe_fsy_keep  /*verilator public_flat_rd*/;
  logic [31:0] probe_fsy_coast_rate  /*verilator public_flat_rd*/;
  logic [2:0] probe_fsy_coast_shift  /*verilator public_flat_rd*/;

  assign probe_fsy_frame_len     = csr_all_cfg.fsy.frame_len;
  assign probe_fsy_thresh_mult   = csr_all_cfg.fsy.thresh_mult;
  assign probe_fsy_verify_win    = csr_all_cfg.fsy.verify_win;
  assign probe_fsy_pattern_a     = csr_all_cfg.fsy.pattern_a;
  assign probe_fsy_pattern_b     = csr_all_cfg.fsy.pattern_b;
  assign probe_fsy_pilots_on     = csr_all_cfg.fsy.pilots_on;
  assign probe_fsy_pilot_spacing = csr_all_cfg.fsy.pilot_spacing;
  assign probe_fsy_miss_limit    = csr_all_cfg.fsy.miss_limit;
  assign probe_fsy_map_lead      = csr_all_cfg.fsy.map_lead;
  assign probe_fsy_flush         = sup_fsy_ctl.flush;
  assign probe_fsy_hold          = sup_fsy_ctl.hold;
  assign probe_fsy_keep          = sup_fsy_ctl.keep;
  assign probe_fsy_coast_rate    = sup_fsy_ctl.coast_rate;
  assign probe_fsy_coast_shift   = sup_fsy_ctl.coast_shift;

  // llr
  logic [NCW_W-1:0] probe_llr_n_cw  /*verilator public_flat_rd*/;
  logic [3:0] probe_llr_noise_shift  /*verilator public_flat_rd*/;
  logic probe_llr_pilots_on  /*verilator public_flat_rd*/;
  logic [PSPC_W-1:0] probe_llr_pilot_spacing  /*verilator public_flat_rd*/;
  logic [FLEN_W-1:0] probe_llr_frame_len  /*verilator public_flat_rd*/;
  logic probe_llr_flush  /*verilator public_flat_rd*/;
  logic [$bits(fade_t)-1:0] probe_llr_unlock  /*verilator public_flat_rd*/;

  assign probe_llr_n_cw          = csr_all_cfg.llr.n_cw;
  assign probe_llr_noise_shift   = csr_all_cfg.llr.noise_shift;
  assign probe_llr_pilots_on     = csr_all_cfg.llr.pilots_on;
  assign probe_llr_pilot_spacing = csr_all_cfg.llr.pilot_spacing;
  assign probe_llr_frame_len     = csr_all_cfg.llr.frame_len;
  assign probe_llr_flush         = sup_llr_ctl.flush;
  assign probe_llr_unlock        = sup_llr_ctl.unlock;

  // status
  logic [3:0] probe_sup_state  /*verilator public_flat_rd*/;
  logic [5:0] probe_sup_locks  /*verilator public_flat_rd*/;
  logic probe_fsy_locked  /*verilator public_flat_rd*/;
  logic [FNUM_W-1:0] probe_fsy_fnum  /*verilator public_flat_rd*/;
  logic [31:0] probe_llr_drop_count  /*verilator public_flat_rd*/;
  logic [31:0] probe_llr_discard_count  /*verilator public_flat_rd*/;
  logic [31:0] probe_llr_cw_count  /*verilator public_flat_rd*/;

  assign probe_sup_state         = sup_csr_sts.state;
  assign probe_sup_locks         = sup_csr_sts.locks;
  assign probe_fsy_locked        = fsy_sup_sts.locked;
  assign probe_fsy_fnum          = fsy_sup_sts.fnum;
  assign probe_llr_drop_count    = llr_sup_sts.drop_count;
  assign probe_llr_discard_count = llr_sup_sts.discard_count;
  assign probe_llr_cw_count      = llr_sup_sts.cw_count;

  // carrier statuses, for the carrier trace of the chain bench
  logic [31:0] probe_cfe_freq  /*verilator public_flat_rd*/;
  logic probe_cpe_slip  /*verilator public_flat_rd*/;
  logic probe_cpe_resolved  /*verilator public_flat_rd*/;

  assign probe_cfe_freq     = cfe_sup_sts.freq;
  assign probe_cpe_slip     = cpe_sup_sts.slip;
  assign probe_cpe_resolved = cpe_sup_sts.resolved;

  logic [SIDX_W-1:0] probe_stamp_sidx  /*verilator public_flat_rd*/;

  assign probe_stamp_sidx = sup_csr_sts.stamp_sidx;

  // nsy_sup inputs and outputs in their packed layout, for the nsy_sup model
  logic [$bits(sup_cfg_t)-1:0] probe_sup_cfg  /*verilator public_flat_rd*/;
  logic probe_sup_retune  /*verilator public_flat_rd*/;
  logic probe_sup_snapshot  /*verilator public_flat_rd*/;
  logic [NCO_W-1:0] probe_sup_nco_freq  /*verilator public_flat_rd*/;
  logic [$bits(ain_sts_t)-1:0] probe_sup_ain_sts  /*verilator public_flat_rd*/;
  logic [$bits(ddc_sts_t)-1:0] probe_sup_ddc_sts  /*verilator public_flat_rd*/;
  logic [$bits(pol_sts_t)-1:0] probe_sup_pol_sts  /*verilator public_flat_rd*/;
  logic [$bits(tr_sts_t)-1:0] probe_sup_tr_sts  /*verilator public_flat_rd*/;
  logic [$bits(eq_sts_t)-1:0] probe_sup_eq_sts  /*verilator public_flat_rd*/;
  logic [$bits(cfe_sts_t)-1:0] probe_sup_cfe_sts  /*verilator public_flat_rd*/;
  logic [$bits(cpe_sts_t)-1:0] probe_sup_cpe_sts  /*verilator public_flat_rd*/;
  logic [$bits(fsy_sts_t)-1:0] probe_sup_fsy_sts  /*verilator public_flat_rd*/;
  logic [$bits(llr_sts_t)-1:0] probe_sup_llr_sts  /*verilator public_flat_rd*/;
  logic [$bits(ain_ctl_t)-1:0] probe_sup_ain_ctl  /*verilator public_flat_rd*/;
  logic [$bits(ddc_ctl_t)-1:0] probe_sup_ddc_ctl  /*verilator public_flat_rd*/;
  logic [$bits(pol_ctl_t)-1:0] probe_sup_pol_ctl  /*verilator public_flat_rd*/;
  logic [$bits(tr_ctl_t)-1:0] probe_sup_tr_ctl  /*verilator public_flat_rd*/;
  logic [$bits(eq_ctl_t)-1:0] probe_sup_eq_ctl  /*verilator public_flat_rd*/;
  logic [$bits(cfe_ctl_t)-1:0] probe_sup_cfe_ctl  /*verilator public_flat_rd*/;
  logic [$bits(cpe_ctl_t)-1:0] probe_sup_cpe_ctl  /*verilator public_flat_rd*/;
  logic [$bits(fsy_ctl_t)-1:0] probe_sup_fsy_ctl  /*verilator public_flat_rd*/;
  logic [$bits(llr_ctl_t)-1:0] probe_sup_llr_ctl  /*verilator public_flat_rd*/;
  logic [$bits(sup_sts_t)-1:0] probe_sup_sts  /*verilator public_flat_rd*/;
  logic [4:0] probe_cfe_kf_acq  /*verilator public_flat_rd*/;
  logic [4:0] probe_cfe_kr_acq  /*verilator public_flat_rd*/;
  logic [4:0] probe_cfe_kf_trk  /*verilator public_flat_rd*/;
  logic [4:0] probe_cfe_kr_trk  /*verilator public_flat_rd*/;

  assign probe_sup_cfg      = csr_all_cfg.sup;
  assign probe_sup_retune   = csr_all_cfg.retune;
  assign probe_sup_snapshot = csr_all_cfg.stats_snapshot;
  assign probe_sup_nco_freq = csr_all_cfg.nco_freq;
  assign probe_sup_ain_sts  = ain_sup_sts;
  assign probe_sup_ddc_sts  = ddc_sup_sts;
  assign probe_sup_pol_sts  = pol_sup_sts;
  assign probe_sup_tr_sts   = tr_sup_sts;
  assign probe_sup_eq_sts   = eq_sup_sts;
  assign probe_sup_cfe_sts  = cfe_sup_sts;
  assign probe_sup_cpe_sts  = cpe_sup_sts;
  assign probe_sup_fsy_sts  = fsy_sup_sts;
  assign probe_sup_llr_sts  = llr_sup_sts;
  assign probe_sup_ain_ctl  = sup_ain_ctl;
  assign probe_sup_ddc_ctl  = sup_ddc_ctl;
  assign probe_sup_pol_ctl  = sup_pol_ctl;
  assign probe_sup_tr_ctl   = sup_tr_ctl;
  assign probe_sup_eq_ctl   = sup_eq_ctl;
  assign probe_sup_cfe_ctl  = sup_cfe_ctl;
  assign probe_sup_cpe_ctl  = sup_cpe_ctl;
  assign probe_sup_fsy_ctl  = sup_fsy_ctl;
  assign probe_sup_llr_ctl  = sup_llr_ctl;
  assign probe_sup_sts      = sup_csr_sts;
  assign probe_cfe_kf_acq   = csr_all_cfg.cfe.kf_acq;
  assign probe_cfe_kr_acq   = csr_all_cfg.cfe.kr_acq;
  assign probe_cfe_kf_trk   = csr_all_cfg.cfe.kf_trk;
  assign probe_cfe_kr_trk   = csr_all_cfg.cfe.kr_trk;

  // power samples of the fade detector
  logic probe_power_valid  /*verilator public_flat_rd*/;
  logic [23:0] probe_power  /*verilator public_flat_rd*/;
  logic [15:0] probe_power_tag  /*verilator public_flat_rd*/;

  assign probe_power_valid = ddc_sup_sts.beat_valid;
  assign probe_power       = ddc_sup_sts.beat_power;
  assign probe_power_tag   = ddc_sup_sts.beat_tag;

endmodule

bind nsy_top nsy_tb_top_probe u_tb_probe (.*);
