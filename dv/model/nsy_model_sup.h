#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <string>
#include <vector>

#include "nsy_model_beats.h"

namespace nsy_model {

enum SupState : uint8_t {
  sup_idle = 0,
  sup_agc = 1,
  sup_sweep = 2,
  sup_timing = 3,
  sup_cma = 4,
  sup_carrier = 5,
  sup_frame = 6,
  sup_track = 7,
  sup_holdover = 8
};

enum SupLock : unsigned { lock_agc, lock_timing, lock_cma, lock_freq, lock_vv, lock_frame, LOCK_FLAGS };

enum SupStat : unsigned {
  stat_frames,
  stat_erased_frames,
  stat_erased_symbols,
  stat_cw_drops,
  stat_cycle_slips,
  stat_fades,
  stat_reacqs,
  stat_timeouts,
  stat_gate_drops,
  stat_reloads,
  SUP_STATS
};

// sup_cfg_t and the other csr_sup_cfg fields that nsy_sup reads
struct SupCfg {
  bool acq_en = true;
  bool sweep_en = true;
  uint8_t loss_mask = 0x3f;
  uint8_t lock_dwell = 0;
  uint8_t unlock_dwell = 0;
  // agc, sweep, timing, cma, carrier, frame
  std::array<uint32_t, 6> timeout{};
  uint16_t timing_thresh = 0;
  uint16_t cma_thresh = 0;
  uint16_t freq_thresh = 0;
  uint16_t vv_thresh = 0;
  uint32_t sweep_step = 0;
  uint32_t sweep_span = 0;
  uint16_t sweep_tol = 0;
  uint8_t sweep_settle = 0;
  uint16_t fade_thresh = 0;
  uint16_t fade_hyst = 0;
  uint8_t fade_win = 0;
  uint8_t fade_ref_shift = 0;
  uint32_t holdover_max = 0;
  uint32_t hand_thresh = 0;
  uint32_t hand_step = 0;

  // mode_e, the DP modes are 2 and 3
  uint8_t mode = 0;
  bool retune = false;
  bool stats_snapshot = false;
  uint32_t nco_freq = 0;
  uint8_t dec_log2 = 0;
  uint32_t step_recip = 0;
  uint32_t step_nominal = 0;
};

// the status fields of the units that nsy_sup reads, in one clock
struct SupIn {
  uint64_t time = 0;
  SupCfg cfg;
  bool agc_locked = false;
  bool beat_valid = false;
  uint8_t beat_didx = 0;
  uint16_t beat_tag = 0;
  uint32_t beat_power = 0;
  uint32_t ddc_freq = 0;
  bool lag_valid = false;
  int32_t lag_re = 0;
  int32_t lag_im = 0;
  uint32_t tr_step = 0;
  uint16_t ted_power = 0;
  bool tr_slip = false;
  uint16_t dispersion = 0;
  bool dispersion_valid = false;
  bool eq_reload = false;
  bool freq_valid = false;
  int32_t cfe_freq = 0;
  uint16_t variance = 0;
  uint16_t vv_mag = 0;
  uint16_t cpe_slip_count = 0;
  bool fsy_locked = false;
  bool fsy_search = true;
  uint32_t fnum = 0;
  bool frame_start = false;
  uint8_t start_didx = 0;
  uint8_t start_sidx = 0;
  uint16_t start_mu = 0;
  uint8_t start_lane = 0;
  bool degenerate = false;
  uint32_t drop_count = 0;
  uint32_t erased_frame_count = 0;
  uint32_t erased_symbol_count = 0;
};

// the outputs of nsy_sup in one clock
struct SupOut {
  Fade fade;
  bool ain_flush = true, ain_hold = false;
  bool ddc_flush = true, ddc_freq_load = false;
  uint32_t ddc_freq = 0;
  bool pol_flush = true, pol_freeze = false;
  bool tr_flush = true, tr_track = false, tr_holdover = false;
  bool eq_flush = true, eq_cma_en = false, eq_dd_en = false, eq_freeze = false, eq_ortho = false, eq_dd_wait = true;
  bool cfe_flush = true, cfe_loop_en = false, cfe_track = false, cfe_holdover = false;
  uint32_t cfe_front_step = 0;
  bool cpe_flush = true;
  bool fsy_flush = true, fsy_hold = false, fsy_keep = false;
  uint32_t fsy_coast_rate = 0;
  uint8_t fsy_coast_shift = 0;
  bool llr_flush = true;
  Fade llr_unlock = {true, 0, false, 0};

  // sup_csr_sts
  uint8_t state = sup_idle;
  uint8_t locks = 0;
  bool sts_fade = false;
  uint32_t sweep_offset = 0;
  uint32_t sts_freq_report = 0;
  bool freq_held = true;
  bool hand_busy = false;
  uint32_t fade_count = 0, relock_count = 0, loss_count = 0, timeout_count = 0;
  uint32_t sts_stamp_frame = 0;
  uint64_t sts_stamp_time = 0;
  uint8_t stamp_sidx = 0;
  uint16_t sts_stamp_frac = 0;
  bool ev_lock = false, ev_loss = false, ev_fade_on = false, ev_fade_off = false;
  bool ev_expire = false, ev_timeout = false, ev_stamp = false, ev_reacq = false, ev_reload = false;
  std::array<uint32_t, SUP_STATS> stat{};

  bool freq_report_valid = false;
  uint32_t freq_report = 0;
  bool stamp_valid = false;
  uint32_t stamp_frame = 0;
  uint64_t stamp_time = 0;
  uint16_t stamp_frac = 0;
  // false while the time log entry of the stamp was never written
  bool stamp_time_known = true;
};

// what became of the sweep check blocks, for the coverage of the testbenches
struct SupCheckCounts {
  uint64_t blocks = 0;
  uint64_t passes = 0;
  uint64_t failures = 0;
  uint64_t restarts = 0;
  // failures in the clock of a step timeout, of a higher restart cause or of a state change
  uint64_t with_timeout = 0;
  uint64_t with_higher = 0;
  uint64_t dropped = 0;
  // failures outside SUP_TIMING to SUP_FRAME, and failures while a fade is in effect
  uint64_t ignored = 0;
  uint64_t in_fade = 0;
  // partial blocks cleared by the state, by sweep_en low or by a fade
  uint64_t cleared_state = 0;
  uint64_t cleared_sweep_en = 0;
  uint64_t cleared_fade = 0;
};

// nsy_sup by clock: clock() takes the inputs of clock c and leaves out() at the
// register values of clock c + 1
class Sup {
 public:
  Sup() { reset(); }

  void reset();
  void clock(const SupIn& port);
  const SupOut& out() const { return out_; }

  // the sequencer state register, one clock ahead of out().state
  uint8_t state() const { return state_; }
  bool frozen() const { return frozen_; }
  uint32_t step_timer() const { return step_timer_; }
  uint32_t holdover_timer() const { return holdover_; }
  // estimates of the open sweep check block, counting the one registered for the next clock
  unsigned check_estimates() const { return (check_count_ + (check_lag_.valid ? 1u : 0u)) & 15u; }
  // clocks from the next clock to the decision of the newest block in flight, or -1
  int check_due() const;
  const SupCheckCounts& check_counts() const { return check_counts_; }

 private:
  SupCfg registered_cfg_;

  // one tick on its way through the detector pipeline
  struct Tick {
    bool valid = false;
    bool active = false;
    uint16_t tag = 0;
  };

  struct Sampled {
    bool agc = false;
    uint16_t ted_power = 0;
    bool cma_seen = false;
    uint16_t dispersion = 0;
    bool freq_seen = false;
    uint16_t variance = 0;
    uint16_t vv_mag = 0;
    bool fsy_locked = false;
  };

  struct PowerSample {
    uint32_t power = 0;
    uint16_t tag = 0;
    uint32_t reference = 0;
    bool low = false;
    bool high = false;
  };

  struct Lag {
    bool valid = false;
    bool in_range = false;
    bool positive = false;
    int64_t re = 0;
    int64_t im = 0;
  };

  void sequencer(const SupIn& in, SupOut& next);
  void detectors(const SupIn& in);
  void step_timer(const SupIn& in);
  void holdover_timer(const SupIn& in);
  void controls(const SupIn& in, SupOut& next);
  void unlock_window(SupOut& next);
  void settle(const SupIn& in);
  void front_nco(const SupIn& in, SupOut& next);
  void sweep_check(const SupIn& in);
  void fade_detector(const SupIn& in, SupOut& next);
  void frequency_report(const SupIn& in, SupOut& next);
  void stamps(const SupIn& in, SupOut& next);
  void statistics(const SupIn& in, SupOut& next);

  bool in_effect() const { return out_.fade.active && !out_.fade.ended; }
  static bool acquiring(uint8_t state) { return state >= sup_agc && state <= sup_frame; }
  static bool tracking(uint8_t state) { return state == sup_frame || state == sup_track || state == sup_holdover; }

  SupOut out_;

  // sequencer
  uint8_t state_ = sup_idle;
  uint8_t state_prev_ = sup_idle;
  uint8_t next_state_ = sup_idle;
  uint32_t flush_count_ = 256;
  bool tracked_since_retune_ = false;
  // set by a restart of nsy_sup's own, the frame count survives the flush
  bool keep_ = false;
  bool keep_next_ = false;

  // lock detectors
  bool frozen_ = false;
  uint32_t guard_ = 0;
  uint8_t flags_ = 0;
  std::array<uint8_t, LOCK_FLAGS> dwell_{};
  // unlock window edges, the first tag of each run and the flags of the clock before
  std::array<uint16_t, LOCK_FLAGS> edge_{};
  std::array<uint16_t, LOCK_FLAGS> lock_run_tag_{};
  uint16_t newest_tag_ = 0;
  uint8_t flags_before_ = 0;
  // the window has not ended since the flush
  bool trailing_ = false;
  std::array<uint32_t, LOCK_FLAGS> age_{};
  uint32_t hold_ = 0;
  bool cma_seen_ = false;
  uint16_t dispersion_held_ = 0;
  bool freq_seen_ = false;
  uint16_t variance_held_ = 0;
  Tick tick1_, tick2_;
  std::array<Tick, 3> timer_ticks_{};
  std::array<bool, 3> holdover_ticks_{};
  Sampled sampled_;
  uint8_t conditions_ = 0;
  uint32_t step_timer_ = 0;
  bool timeout_ = false;
  uint32_t holdover_ = 0;
  uint32_t holdover_start_ = 0;
  bool expire_ = false;

  // gears
  uint32_t cfe_settle_ = 0;
  uint32_t dd_settle_ = 0;
  uint32_t ortho_count_ = 0;

  // settle detector, dispersion blocks and the run of carrier lock
  uint32_t block_ticks_ = 0;
  uint64_t block_sum_ = 0;
  uint64_t block_prev_ = 0;
  bool block_prev_valid_ = false;
  bool eq_settled_ = false;
  uint32_t carrier_run_ = 0;
  bool degenerate_prev_ = false;

  // front NCO, sweep and handover
  uint32_t sweep_part_ = 0;
  uint32_t hand_part_ = 0;
  uint8_t sweep_settle_ = 0;
  std::array<Lag, 6> lag_pipe_{};
  bool sweep_evaluates_ = false;
  bool step_decided_ = false;
  bool step_pending_ = false;
  uint32_t step_target_ = 0;
  uint32_t step_delta_ = 0;
  bool load_run_ = false;
  bool load_wait_ = false;
  uint32_t front_step_ = 0;
  bool front_step_new_ = false;
  bool hand_candidate_ = false;
  bool hand_up_ = false;
  uint32_t hand_size_ = 0;
  bool hand_flight_ = false;
  bool hand_loading_ = false;
  uint32_t hand_ticks_ = 0;
  bool hand_counting_ = false;

  // sweep check, a block taken in clock T is scaled in T + 10, compared in T + 11 and
  // decides in T + 12
  struct CheckLag {
    bool valid = false;
    int64_t re = 0;
    int64_t im = 0;
  };
  struct CheckBlock {
    bool valid = false;
    int64_t angle = 0;
    // distance to the carrier loop, 2^-32 cycles per symbol, and its lock flags
    int32_t distance = 0;
    bool carrier = false;
    bool out = false;
  };
  CheckLag check_lag_;
  unsigned check_count_ = 0;
  int64_t check_re_ = 0;
  int64_t check_im_ = 0;
  std::array<CheckBlock, 12> check_pipe_{};
  bool check_fail_ = false;
  SupCheckCounts check_counts_;

  // fade detector
  std::deque<PowerSample> samples_;
  uint32_t reference_ = 0;
  bool reference_init_ = false;
  uint32_t run_ = 0;
  uint16_t run_tag_ = 0;
  uint32_t onset_sum_prev_ = 0;
  bool fade_changed_on_ = false;
  bool fade_changed_off_ = false;

  // frequency report
  bool freq_valid_prev_ = false;
  int32_t freq_prev_ = 0;
  struct Report {
    uint32_t value = 0;
    bool clean = false;
  };
  std::deque<std::pair<bool, Report>> reports_;

  // stamps
  std::array<uint64_t, 256> log_{};
  std::array<bool, 256> log_written_{};
  bool log_write_ = false;
  uint8_t log_addr_ = 0;
  uint64_t log_data_ = 0;
  bool frame_start_prev_ = false;
  bool fsy_search_prev_ = true;
  struct StampJob {
    bool valid = false;
    uint8_t didx = 0;
    uint8_t sidx = 0;
    uint16_t mu = 0;
    uint32_t frame = 0;
    uint64_t time = 0;
    bool known = true;
  };
  std::array<StampJob, 3> stamp_pipe_{};

  // statistics
  std::array<uint64_t, SUP_STATS> live_{};
  std::array<uint32_t, SUP_STATS> pending_{};
  bool slip_prev_valid_ = false;
  uint16_t slip_prev_ = 0;
  uint32_t drop_prev_ = 0;
  uint32_t erased_frames_prev_ = 0;
  uint32_t erased_symbols_prev_ = 0;
};

// layout of the packed structs at the nsy_sup ports, in the declaration order of nsy_pkg
struct SupPorts {
  // each vector holds 32-bit words, least significant first, as Verilator keeps them
  std::vector<uint32_t> sup_cfg, ain_sts, ddc_sts, pol_sts, tr_sts, eq_sts, cfe_sts, cpe_sts, fsy_sts, llr_sts;
  std::vector<uint32_t> fade, ain_ctl, ddc_ctl, pol_ctl, tr_ctl, eq_ctl, cfe_ctl, cpe_ctl, fsy_ctl, llr_ctl, sts;
};

unsigned sup_cfg_bits();
unsigned sup_sts_bits();
// widths of ain, ddc, pol, tr, eq, cfe, cpe, fsy and llr status structs
std::array<unsigned, 9> sup_status_bits();
// widths of ain, ddc, pol, tr, eq, cfe, cpe, fsy and llr control structs
std::array<unsigned, 9> sup_control_bits();

// the inputs from the packed structs, with the fields outside sup_cfg_t set by the caller
void sup_unpack_inputs(const SupPorts& ports, SupIn& in);
// the struct outputs from the packed structs; the scalar outputs are set by the caller
void sup_unpack_outputs(const SupPorts& ports, SupOut& out);

// first differing output field, or empty; stamp_time is skipped while unknown
std::string sup_first_diff(const SupOut& expected, const SupOut& seen);

// names of the compared fields and the clocks by which the chapter leaves each one open
struct SupField {
  const char* name;
  unsigned slack;
};
const std::vector<SupField>& sup_fields();
// value of field index in out, as 64 bits
uint64_t sup_field(const SupOut& out, unsigned index);

// scores the outputs of the block against the model every clock; a field with slack s may
// differ for up to s consecutive clocks
class SupScore {
 public:
  void compare(uint64_t clock, const SupOut& expected, const SupOut& seen);
  bool failed() const { return !first_.empty(); }
  const std::string& first() const { return first_; }
  uint64_t compared() const { return compared_; }

 private:
  std::vector<unsigned> runs_;
  std::string first_;
  uint64_t compared_ = 0;
};

}  // namespace nsy_model
