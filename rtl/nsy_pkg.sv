package nsy_pkg;

  // converter and sample domain
  localparam int unsigned ADC_LANES = 4;
  localparam int unsigned ADC_W = 8;
  localparam int unsigned SMP_PER_BEAT = 16;
  localparam int unsigned ADC_DATA_W = ADC_LANES * SMP_PER_BEAT * ADC_W;
  localparam int unsigned SMP_W = 10;
  localparam int unsigned TAG_W = 16;
  localparam int unsigned DIDX_W = 8;
  localparam int unsigned DEC_LOG2_W = 3;
  localparam int unsigned DEC_LOG2_MAX = 6;

  // symbol domain
  localparam int unsigned T2_PER_BEAT = 16;
  localparam int unsigned SYM_PER_BEAT = 8;
  localparam int unsigned SYM_W = 10;
  localparam int unsigned STREAMS = 2;
  localparam int unsigned SIDX_W = 4;
  localparam int unsigned MU_W = 16;
  localparam int unsigned PHASE_W = 16;
  localparam int unsigned NCO_W = 32;

  // frame
  localparam int unsigned PREAMBLE_LEN = 64;
  // programmable ranges, checked by testbenches and software rather than by logic
  /* verilator lint_off UNUSEDPARAM */
  localparam int unsigned FRAME_LEN_MIN = 1024;
  localparam int unsigned FRAME_LEN_MAX = 262144;
  /* verilator lint_on UNUSEDPARAM */
  localparam int unsigned FLEN_W = 19;
  localparam int unsigned POS_W = 18;
  localparam int unsigned FNUM_W = 32;
  localparam int unsigned PSPC_W = 13;
  /* verilator lint_off UNUSEDPARAM */
  localparam int unsigned PILOT_SPACING_MIN = 16;
  localparam int unsigned PILOT_SPACING_MAX = 4096;
  /* verilator lint_on UNUSEDPARAM */
  localparam int unsigned PRBS_W = 15;
  localparam int unsigned PILOT_W = SYM_W + 1;
  localparam logic [63:0] PATTERN_A_RESET = 64'h9e1a_6a80_fd12_38de;
  localparam logic [63:0] PATTERN_B_RESET = 64'hb245_ce68_5845_4075;
  localparam logic [PRBS_W-1:0] PRBS_SEED_X = 15'h0001;
  // the stream Y pilot sequence has no user until pilot-aided correction in DP modes
  /* verilator lint_off UNUSEDPARAM */
  localparam logic [PRBS_W-1:0] PRBS_SEED_Y = 15'h5555;
  /* verilator lint_on UNUSEDPARAM */

  // soft output
  localparam int unsigned LLR_W = 6;
  localparam int unsigned LLR_PER_BEAT = 32;
  localparam int unsigned AXIS_DATA_W = LLR_W * LLR_PER_BEAT;
  localparam int unsigned AXIS_USER_W = 2 + FNUM_W;
  localparam int unsigned NCW_W = 15;
  /* verilator lint_off UNUSEDPARAM */
  localparam int unsigned NCW_MIN = 32;
  localparam int unsigned NCW_MAX = 16384;
  /* verilator lint_on UNUSEDPARAM */
  localparam int unsigned LLR_FIFO_DEPTH = 16384;

  // registers and stamps
  localparam int unsigned APB_ADDR_W = 16;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned TIME_W = 64;
  localparam int unsigned STAMP_FRAC_W = 16;

  typedef enum logic [1:0] {
    MODE_SP_BPSK = 2'd0,
    MODE_SP_QPSK = 2'd1,
    MODE_DP_BPSK = 2'd2,
    MODE_DP_QPSK = 2'd3
  } mode_e;

  typedef enum logic [1:0] {
    CLS_IDLE     = 2'd0,
    CLS_PREAMBLE = 2'd1,
    CLS_PILOT    = 2'd2,
    CLS_PAYLOAD  = 2'd3
  } sym_class_e;

  typedef enum logic [1:0] {
    FSY_SEARCH = 2'd0,
    FSY_VERIFY = 2'd1,
    FSY_LOCK   = 2'd2,
    FSY_HOLD   = 2'd3
  } fsy_state_e;

  typedef enum logic [3:0] {
    SUP_IDLE     = 4'd0,
    SUP_AGC      = 4'd1,
    SUP_SWEEP    = 4'd2,
    SUP_TIMING   = 4'd3,
    SUP_CMA      = 4'd4,
    SUP_CARRIER  = 4'd5,
    SUP_FRAME    = 4'd6,
    SUP_TRACK    = 4'd7,
    SUP_HOLDOVER = 4'd8
  } sup_state_e;

  typedef struct packed {
    logic signed [SMP_W-1:0] im;
    logic signed [SMP_W-1:0] re;
  } cplx_t;

  // sample beat
  typedef struct packed {
    logic fade;
    logic marker;
    logic [TAG_W-1:0] tag;
    logic [DIDX_W-1:0] didx;
  } smp_side_t;

  typedef struct packed {
    smp_side_t side;
    cplx_t [SMP_PER_BEAT-1:0] y;
    cplx_t [SMP_PER_BEAT-1:0] x;
  } smp_beat_t;

  // symbol domain sideband, timing fields belong to symbol 0
  typedef struct packed {
    logic fade;
    logic marker;
    logic slip;
    logic [SYM_PER_BEAT-1:0] erase;
    logic [TAG_W-1:0] tag;
    logic [DIDX_W-1:0] didx;
    logic [SIDX_W-1:0] sidx;
    logic [MU_W-1:0] mu;
  } sym_side_t;

  typedef struct packed {
    sym_side_t side;
    cplx_t [T2_PER_BEAT-1:0] y;
    cplx_t [T2_PER_BEAT-1:0] x;
  } t2_beat_t;

  typedef struct packed {
    sym_side_t side;
    cplx_t [SYM_PER_BEAT-1:0] y;
    cplx_t [SYM_PER_BEAT-1:0] x;
  } sym_beat_t;

  // framed symbol beat
  typedef struct packed {
    logic tentative;
    logic [FNUM_W-1:0] fnum;
    logic [POS_W-1:0] pos;
    sym_class_e [SYM_PER_BEAT-1:0] cls;
  } frm_side_t;

  typedef struct packed {
    frm_side_t frm;
    sym_beat_t sym;
  } frm_beat_t;

  // soft output beat
  typedef struct packed {
    logic last;
    logic [FNUM_W-1:0] fnum;
    logic erasure;
    logic cw_start;
    logic signed [LLR_PER_BEAT-1:0][LLR_W-1:0] llr;
  } llr_beat_t;

  // fade window, onset and end as converter-beat tags
  typedef struct packed {
    logic active;
    logic [TAG_W-1:0] onset;
    logic ended;
    logic [TAG_W-1:0] finish;
  } fade_t;

  function automatic logic tag_after(input logic [TAG_W-1:0] tag, input logic [TAG_W-1:0] ref_tag);
    logic [TAG_W-1:0] diff;
    diff = tag - ref_tag;
    return ~diff[TAG_W-1];
  endfunction

  function automatic logic tag_in_fade(input fade_t fade, input logic [TAG_W-1:0] tag);
    return fade.active && tag_after(tag, fade.onset) &&
        !(fade.ended && tag_after(tag, fade.finish));
  endfunction

  // nsy_ain
  typedef struct packed {
    logic [ADC_LANES-1:0][5:0] deskew;
    logic [3:0] dc_shift;
    logic [STREAMS-1:0][15:0] iq_gain;
    logic [STREAMS-1:0][15:0] iq_phase;
    logic agc_en;
    logic [15:0] agc_target;
    logic [3:0] agc_attack;
    logic [3:0] agc_decay;
  } ain_cfg_t;

  typedef struct packed {
    logic flush;
    logic hold;
  } ain_ctl_t;

  typedef struct packed {
    logic power_valid;
    logic [TAG_W-1:0] power_tag;
    logic [23:0] power;
    logic [15:0] agc_gain;
    logic agc_locked;
  } ain_sts_t;

  // nsy_ddc
  typedef struct packed {logic [DEC_LOG2_W-1:0] dec_log2;} ddc_cfg_t;

  typedef struct packed {
    logic flush;
    logic freq_load;
    logic [NCO_W-1:0] freq;
  } ddc_ctl_t;

  typedef struct packed {
    logic beat_valid;
    logic [DIDX_W-1:0] beat_didx;
    logic [TAG_W-1:0] beat_tag;
    logic [23:0] beat_power;
    logic [NCO_W-1:0] freq;
  } ddc_sts_t;

  // nsy_pol
  typedef struct packed {
    logic [3:0]  acc_log2;
    logic [1:0]  acc_stride;
    logic [3:0]  lpf_shift;
    logic [15:0] alpha_min;
  } pol_cfg_t;

  typedef struct packed {
    logic flush;
    logic freeze;
  } pol_ctl_t;

  typedef struct packed {
    logic [15:0] alpha;
    logic [PHASE_W-1:0] phi;
    logic phi_frozen;
    logic lag_valid;
    logic signed [31:0] lag_re;
    logic signed [31:0] lag_im;
  } pol_sts_t;

  // nsy_tr
  typedef struct packed {
    logic [NCO_W-1:0] step_nominal;
    logic [18:0] step_recip;
    logic [4:0] kp_acq;
    logic [4:0] ki_acq;
    logic [4:0] kp_trk;
    logic [4:0] ki_trk;
    logic [4:0] lw_shift;
  } tr_cfg_t;

  typedef struct packed {
    logic flush;
    logic track;
    logic holdover;
  } tr_ctl_t;

  typedef struct packed {
    logic [NCO_W-1:0] step;
    logic [NCO_W-1:0] step_long;
    logic step_long_valid;
    logic [15:0] ted_power;
    logic slip;
    logic [31:0] slip_count;
    logic full;
  } tr_sts_t;

  // nsy_eq
  typedef struct packed {
    logic dd_lms;
    logic [4:0] cma_step;
    logic [3:0] cma_decim;
    logic [2:0] cma_lane;
    logic [4:0] dd_step;
    logic [3:0] dd_decim;
  } eq_cfg_t;

  typedef struct packed {
    logic flush;
    logic cma_en;
    logic dd_en;
    logic freeze;
    logic ortho;
    logic dd_wait;
  } eq_ctl_t;

  typedef struct packed {
    logic [15:0] dispersion;
    logic dispersion_valid;
    logic dd_active;
    logic [4:0] dd_step;
    logic reload;
  } eq_sts_t;

  // equalizer tap window, tap index 7b + i for branch b = xx, xy, yx, yy and tap i
  localparam int unsigned EQ_TAP_INDEX_W = 5;
  localparam int unsigned EQ_TAP_W = 24;

  typedef struct packed {
    logic snap;
    logic load;
    logic [1:0] write;
    logic [EQ_TAP_INDEX_W-1:0] index;
    logic signed [EQ_TAP_W-1:0] data_im;
    logic signed [EQ_TAP_W-1:0] data_re;
  } eq_tap_req_t;

  typedef struct packed {
    logic load_pending;
    logic signed [EQ_TAP_W-1:0] data_im;
    logic signed [EQ_TAP_W-1:0] data_re;
  } eq_tap_rsp_t;

  typedef struct packed {
    logic valid;
    logic swap;
    logic [1:0] delay_x;
    logic [1:0] delay_y;
  } eq_map_t;

  // nsy_cfe
  typedef struct packed {
    logic [3:0]  win_log2;
    logic [3:0]  lpf_shift;
    logic [4:0]  kf_acq;
    logic [4:0]  kr_acq;
    logic [4:0]  kf_trk;
    logic [4:0]  kr_trk;
    logic [19:0] front_scale;
  } cfe_cfg_t;

  typedef struct packed {
    logic flush;
    logic loop_en;
    logic track;
    logic holdover;
    logic [NCO_W-1:0] front_step;
  } cfe_ctl_t;

  typedef struct packed {
    logic freq_valid;
    logic signed [NCO_W-1:0] freq;
    logic [15:0] variance;
  } cfe_sts_t;

  typedef struct packed {
    logic valid;
    logic [PHASE_W-1:0] phase;
    logic [PHASE_W-1:0] step;
  } cfe_eq_phase_t;

  // nsy_cpe
  typedef struct packed {
    logic [7:0] win_len;
    logic pilots_on;
    logic [PSPC_W-1:0] pilot_spacing;
  } cpe_cfg_t;

  typedef struct packed {logic flush;} cpe_ctl_t;

  typedef struct packed {
    logic [15:0] vv_mag;
    logic slip;
    logic resolved;
    logic [15:0] slip_count;
  } cpe_sts_t;

  typedef struct packed {
    logic valid;
    logic [STREAMS-1:0][PHASE_W-1:0] phase;
  } cpe_eq_phase_t;

  // nsy_fsy
  typedef struct packed {
    logic [FLEN_W-1:0] frame_len;
    logic [7:0] thresh_mult;
    logic [3:0] verify_win;
    logic [63:0] pattern_a;
    logic [63:0] pattern_b;
    logic pilots_on;
    logic [PSPC_W-1:0] pilot_spacing;
    logic [3:0] miss_limit;
    logic [5:0] map_lead;
  } fsy_cfg_t;

  // flush and hold stay at the low bits
  typedef struct packed {
    logic [2:0] coast_shift;
    logic [31:0] coast_rate;
    logic keep;
    logic flush;
    logic hold;
  } fsy_ctl_t;

  typedef struct packed {
    logic renumbered;
    fsy_state_e state;
    logic locked;
    logic [FNUM_W-1:0] fnum;
    logic frame_start;
    logic [TAG_W-1:0] start_tag;
    logic [DIDX_W-1:0] start_didx;
    logic [SIDX_W-1:0] start_sidx;
    logic [MU_W-1:0] start_mu;
    logic [2:0] start_lane;
    logic degenerate;
  } fsy_sts_t;

  typedef struct packed {
    logic valid;
    logic [STREAMS-1:0][1:0] quadrant;
  } fsy_cpe_amb_t;

  typedef struct packed {
    logic locked;
    logic [FNUM_W-1:0] fnum;
    logic [POS_W-1:0] pos;
  } fsy_cpe_timing_t;

  // pilot times conjugate reference, one pilot per stream and beat at most
  typedef struct packed {
    logic present;
    logic signed [PILOT_W-1:0] im;
    logic signed [PILOT_W-1:0] re;
  } pilot_prod_t;

  typedef struct packed {
    logic pilot;
    logic map;
    logic realign;
    pilot_prod_t [STREAMS-1:0] prod;
  } fsy_cpe_ref_t;

  // nsy_llr
  typedef struct packed {
    logic [NCW_W-1:0] n_cw;
    logic [3:0] noise_shift;
    logic pilots_on;
    logic [PSPC_W-1:0] pilot_spacing;
    logic [FLEN_W-1:0] frame_len;
  } llr_cfg_t;

  typedef struct packed {
    logic  flush;
    fade_t unlock;
  } llr_ctl_t;

  typedef struct packed {
    logic [15:0] snr;
    logic [31:0] drop_count;
    logic [31:0] discard_count;
    logic [31:0] cw_count;
    // running counts of frames delivered wholly as erasures and of erased payload symbols
    logic [31:0] erased_frame_count;
    logic [31:0] erased_symbol_count;
  } llr_sts_t;

  // nsy_sup
  typedef struct packed {
    logic acq_en;
    logic sweep_en;
    logic [5:0] loss_mask;
    logic [7:0] lock_dwell;
    logic [7:0] unlock_dwell;
    logic [19:0] agc_timeout;
    logic [19:0] sweep_timeout;
    logic [19:0] timing_timeout;
    logic [19:0] cma_timeout;
    logic [19:0] carrier_timeout;
    logic [19:0] frame_timeout;
    logic [15:0] timing_thresh;
    logic [15:0] cma_thresh;
    logic [15:0] freq_thresh;
    logic [15:0] vv_thresh;
    logic [NCO_W-1:0] sweep_step;
    logic [NCO_W-1:0] sweep_span;
    logic [15:0] sweep_tol;
    logic [3:0] sweep_settle;
    logic [15:0] fade_thresh;
    logic [15:0] fade_hyst;
    logic [3:0] fade_win;
    logic [4:0] fade_ref_shift;
    logic [23:0] holdover_max;
    logic [NCO_W-1:0] hand_thresh;
    logic [23:0] hand_step;
  } sup_cfg_t;

  typedef struct packed {
    sup_state_e state;
    logic [5:0] locks;
    logic fade;
    logic [NCO_W-1:0] sweep_offset;
    logic [NCO_W-1:0] freq_report;
    logic freq_held;
    logic hand_busy;
    logic [31:0] fade_count;
    logic [31:0] relock_count;
    logic [31:0] loss_count;
    logic [31:0] timeout_count;
    logic [FNUM_W-1:0] stamp_frame;
    logic [TIME_W-1:0] stamp_time;
    logic [SIDX_W-1:0] stamp_sidx;
    logic [MU_W-1:0] stamp_frac;
    logic ev_lock;
    logic ev_loss;
    logic ev_fade_on;
    logic ev_fade_off;
    logic ev_expire;
    logic ev_timeout;
    logic ev_stamp;
    logic ev_reacq;
    logic ev_reload;
    // statistics snapshot
    logic [31:0] stat_frames;
    logic [31:0] stat_erased_frames;
    logic [31:0] stat_erased_symbols;
    logic [31:0] stat_cw_drops;
    logic [31:0] stat_cycle_slips;
    logic [31:0] stat_fades;
    logic [31:0] stat_reacqs;
    logic [31:0] stat_timeouts;
    logic [31:0] stat_gate_drops;
    logic [31:0] stat_reloads;
  } sup_sts_t;

  // register file outputs
  typedef struct packed {
    mode_e mode;
    logic retune;
    logic stats_snapshot;
    ain_cfg_t ain;
    ddc_cfg_t ddc;
    logic [NCO_W-1:0] nco_freq;
    pol_cfg_t pol;
    tr_cfg_t tr;
    eq_cfg_t eq;
    cfe_cfg_t cfe;
    cpe_cfg_t cpe;
    fsy_cfg_t fsy;
    llr_cfg_t llr;
    sup_cfg_t sup;
  } nsy_cfg_t;

endpackage
