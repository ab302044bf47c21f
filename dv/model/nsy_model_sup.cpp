#include "nsy_model_sup.h"

#include <algorithm>
#include <cstdio>
#include <cstdlib>

#include "nsy_model_math.h"

namespace nsy_model {

namespace {

constexpr uint32_t kFlushClocks = 256;
constexpr uint32_t kGuardTicks = 256;
constexpr uint32_t kTimerMax = (1u << 20) - 1;
constexpr uint32_t kHoldoverMax = (1u << 24) - 1;
constexpr uint32_t kSettleTicks = 8191;
constexpr uint32_t kOrthoClocks = 256;
constexpr uint32_t kSettleBlockTicks = 1024;
constexpr unsigned kSettleShift = 4;
constexpr uint32_t kCarrierRunTicks = 1024;
constexpr uint32_t kHandHoldTicks = 256;
constexpr uint32_t kHandThreshMin = 1u << 24;
constexpr unsigned kReportDelay = 6;
constexpr uint8_t kUnlockFlags = 0x1e;
constexpr unsigned kCheckBlock = 16;
// half the alias spacing of the carrier loop, Rs/8 and Rs/4 in 2^-32 cycles per symbol
constexpr uint64_t kCheckAliasQpsk = uint64_t{1} << 29;
constexpr uint64_t kCheckAliasBpsk = uint64_t{1} << 30;

// age of the symbols that a status describes, a + b S/2 ticks
struct Age {
  uint32_t base;
  uint32_t beats;
};
constexpr std::array<Age, LOCK_FLAGS> kAges{{{0, 0}, {22, 0}, {22, 9}, {22, 20}, {22, 49}, {0, 0}}};

uint32_t age_ticks(unsigned flag, uint32_t step_recip) {
  return kAges[flag].base + ((kAges[flag].beats * step_recip + (1u << 16)) >> 17);
}

// tag comes before ref_tag when ref_tag - tag is in [1, 2^15]
bool tag_before(uint16_t tag, uint16_t ref_tag) {
  const uint16_t diff = static_cast<uint16_t>(ref_tag - tag);
  return diff != 0 && diff <= 0x8000u;
}

uint32_t step_timeout(const SupCfg& cfg, uint8_t state) {
  if (state < sup_agc || state > sup_frame) return 0;
  return cfg.timeout[state - sup_agc];
}

uint32_t saturating_add(uint64_t value, uint64_t add) {
  const uint64_t sum = value + add;
  return sum > 0xffffffffull ? 0xffffffffu : static_cast<uint32_t>(sum);
}

// the sup_cfg_t fields of a configuration
void copy_sup_fields(SupCfg& to, const SupCfg& from) {
  to.acq_en = from.acq_en;
  to.sweep_en = from.sweep_en;
  to.loss_mask = from.loss_mask;
  to.lock_dwell = from.lock_dwell;
  to.unlock_dwell = from.unlock_dwell;
  to.timeout = from.timeout;
  to.timing_thresh = from.timing_thresh;
  to.cma_thresh = from.cma_thresh;
  to.freq_thresh = from.freq_thresh;
  to.vv_thresh = from.vv_thresh;
  to.sweep_step = from.sweep_step;
  to.sweep_span = from.sweep_span;
  to.sweep_tol = from.sweep_tol;
  to.sweep_settle = from.sweep_settle;
  to.fade_thresh = from.fade_thresh;
  to.fade_hyst = from.fade_hyst;
  to.fade_win = from.fade_win;
  to.fade_ref_shift = from.fade_ref_shift;
  to.holdover_max = from.holdover_max;
  to.hand_thresh = from.hand_thresh;
  to.hand_step = from.hand_step;
}

}  // namespace

void Sup::reset() {
  // the input register of the sup_cfg_t fields resets to zero
  SupCfg cleared;
  cleared.acq_en = false;
  cleared.sweep_en = false;
  cleared.loss_mask = 0;
  copy_sup_fields(registered_cfg_, cleared);

  out_ = SupOut();
  state_ = state_prev_ = sup_idle;
  flush_count_ = kFlushClocks;
  tracked_since_retune_ = false;
  keep_ = keep_next_ = false;
  frozen_ = false;
  guard_ = 0;
  flags_ = 0;
  dwell_ = {};
  edge_ = lock_run_tag_ = {};
  newest_tag_ = 0;
  flags_before_ = 0;
  trailing_ = false;
  age_ = {};
  hold_ = 0;
  cma_seen_ = freq_seen_ = false;
  dispersion_held_ = variance_held_ = 0;
  tick1_ = tick2_ = Tick();
  timer_ticks_ = {};
  sampled_ = Sampled();
  conditions_ = 0;
  step_timer_ = 0;
  holdover_ = 0;
  cfe_settle_ = dd_settle_ = 0;
  ortho_count_ = 0;
  degenerate_prev_ = false;
  block_ticks_ = 0;
  block_sum_ = block_prev_ = 0;
  block_prev_valid_ = eq_settled_ = false;
  carrier_run_ = 0;
  sweep_part_ = hand_part_ = 0;
  sweep_settle_ = 0;
  lag_pipe_ = {};
  step_decided_ = step_pending_ = false;
  step_target_ = step_delta_ = 0;
  load_run_ = load_wait_ = false;
  front_step_ = 0;
  front_step_new_ = false;
  hand_candidate_ = hand_flight_ = hand_loading_ = hand_counting_ = false;
  hand_ticks_ = 0;
  samples_.clear();
  reference_ = 0;
  reference_init_ = false;
  run_ = 0;
  run_tag_ = 0;
  onset_sum_prev_ = 0;
  fade_changed_on_ = fade_changed_off_ = false;
  freq_valid_prev_ = false;
  freq_prev_ = 0;
  reports_.clear();
  log_write_ = false;
  frame_start_prev_ = false;
  fsy_search_prev_ = true;
  stamp_pipe_ = {};
  live_ = {};
  pending_ = {};
  slip_prev_ = 0;
  slip_prev_valid_ = false;
  drop_prev_ = erased_frames_prev_ = erased_symbols_prev_ = 0;
  next_state_ = sup_idle;
  holdover_ticks_ = {};
  sweep_evaluates_ = false;
  expire_ = timeout_ = false;
  check_lag_ = CheckLag();
  check_count_ = 0;
  check_re_ = check_im_ = 0;
  check_pipe_ = {};
  check_fail_ = false;
  check_counts_ = SupCheckCounts();
}

int Sup::check_due() const {
  for (unsigned stage = 0; stage < check_pipe_.size(); ++stage)
    if (check_pipe_[stage].valid) return static_cast<int>(check_pipe_.size() - 1 - stage);
  return -1;
}

void Sup::clock(const SupIn& port) {
  // the sup_cfg_t fields but acq_en arrive one clock late, through the input register
  SupIn in = port;
  const bool acq_en = port.cfg.acq_en;
  copy_sup_fields(in.cfg, registered_cfg_);
  in.cfg.acq_en = acq_en;
  copy_sup_fields(registered_cfg_, port.cfg);

  SupOut next = out_;
  next.ev_lock = next.ev_loss = next.ev_fade_on = next.ev_fade_off = false;
  next.ev_expire = next.ev_timeout = next.ev_stamp = next.ev_reacq = next.ev_reload = false;
  next.freq_report_valid = false;
  next.stamp_valid = false;
  next.ddc_freq_load = false;

  // the order follows the data flow of one clock, each step reads registers of this clock
  frozen_ = in_effect() || guard_ > 0;
  step_timer(in);
  holdover_timer(in);
  fade_detector(in, next);
  front_nco(in, next);
  sweep_check(in);
  sequencer(in, next);
  controls(in, next);
  unlock_window(next);
  settle(in);
  detectors(in);
  frequency_report(in, next);
  stamps(in, next);
  statistics(in, next);

  // unlock ages and hold, registered for the next clock
  const unsigned n = std::min<unsigned>(in.cfg.dec_log2, 6);
  for (unsigned flag = 0; flag < LOCK_FLAGS; ++flag) age_[flag] = age_ticks(flag, in.cfg.step_recip) << n;
  hold_ = 1u << (8 + n);

  state_prev_ = state_;
  state_ = next_state_;
  keep_ = keep_next_;
  out_ = next;
}

// sequencer, restart causes in priority order ahead of the step conditions
void Sup::sequencer(const SupIn& in, SupOut& next) {
  const uint8_t state = state_;
  const bool effect = in_effect();
  uint8_t following = state;
  bool restart = false;

  if (in.cfg.retune) {
    following = sup_idle;
    restart = true;
    tracked_since_retune_ = false;
  } else if (!in.cfg.acq_en) {
    following = sup_idle;
    restart = true;
  } else if (state != sup_idle && expire_) {
    following = sup_idle;
    restart = true;
    next.ev_loss = next.ev_expire = next.ev_reacq = true;
    ++next.loss_count;
  } else if (state == sup_track && !effect && (flags_ & in.cfg.loss_mask) != in.cfg.loss_mask) {
    following = sup_idle;
    restart = true;
    next.ev_loss = next.ev_reacq = true;
    ++next.loss_count;
  } else if (state == sup_track && effect) {
    following = sup_holdover;
  } else if (state == sup_holdover && !effect) {
    following = sup_track;
  } else if (state == sup_idle) {
    if (flush_count_ <= 1) following = sup_agc;
    else --flush_count_;
  } else {
    bool advance = false;
    switch (state) {
      case sup_agc:
        advance = flags_ & (1u << lock_agc);
        if (advance) following = in.cfg.sweep_en ? sup_sweep : sup_timing;
        break;
      case sup_sweep:
        advance = sweep_evaluates_;
        if (advance) following = sup_timing;
        break;
      case sup_timing:
        advance = flags_ & (1u << lock_timing);
        if (advance) following = sup_cma;
        break;
      case sup_cma:
        // the DP modes also wait for the dispersion to level off
        advance = (flags_ & (1u << lock_cma)) && (in.cfg.mode < 2 || eq_settled_);
        if (advance) following = sup_carrier;
        break;
      case sup_carrier:
        advance = (flags_ & (1u << lock_freq)) && (flags_ & (1u << lock_vv));
        if (advance) following = sup_frame;
        break;
      case sup_frame: {
        const uint8_t carrier = (1u << lock_freq) | (1u << lock_vv);
        advance = (flags_ & (1u << lock_frame)) && eq_settled_ && carrier_run_ >= kCarrierRunTicks &&
                  (flags_ & carrier) == carrier;
        if (advance) {
          following = sup_track;
          next.ev_lock = true;
        }
        break;
      }
      default:
        break;
    }
    // a failed sweep check counts as a step timeout, and the two make one restart
    const bool check = check_fail_ && state >= sup_timing && state <= sup_frame;
    if (check) {
      if (advance) ++check_counts_.dropped;
      else if (timeout_) ++check_counts_.with_timeout;
      else ++check_counts_.restarts;
    }
    if (!advance && (timeout_ || check)) {
      following = sup_idle;
      restart = true;
      next.ev_timeout = next.ev_reacq = true;
      ++next.timeout_count;
    }
  }
  if (check_fail_) {
    if (effect) ++check_counts_.in_fade;
    if (state < sup_timing || state > sup_frame) ++check_counts_.ignored;
    else if (restart && !next.ev_timeout) ++check_counts_.with_higher;
  }

  // a restart of causes 3 to 5 keeps the frame count once nsy_fsy has numbered a frame,
  // a retune or acq_en low clears it
  keep_next_ = keep_;
  if (restart && in.fnum != 0xffffffffu) keep_next_ = true;
  if (in.cfg.retune || !in.cfg.acq_en) keep_next_ = false;

  if (following == sup_track && state != sup_track) {
    if (tracked_since_retune_) ++next.relock_count;
    tracked_since_retune_ = true;
  }
  if (restart) flush_count_ = kFlushClocks;
  if (state != following) step_timer_ = 0;
  next_state_ = following;
  next.state = state;
  next.locks = flags_;
}

// step timer, a tick of clock c counts in clock c + 3
void Sup::step_timer(const SupIn& in) {
  timeout_ = false;
  const Tick oldest = timer_ticks_[2];
  if (oldest.valid && oldest.active && !frozen_ && acquiring(state_)) {
    const uint32_t counted = std::min(step_timer_ + 1, kTimerMax);
    step_timer_ = counted;
    const uint32_t limit = step_timeout(in.cfg, state_);
    timeout_ = limit != 0 && counted >= limit;
  }
}

// holdover timer, ticks of a fade in effect counted in clock c + 3
void Sup::holdover_timer(const SupIn& in) {
  expire_ = false;
  holdover_start_ = holdover_;
  if (!in_effect()) {
    holdover_ = 0;
    return;
  }
  if (holdover_ticks_[2] && state_ != sup_idle) {
    const uint32_t counted = std::min(holdover_ + 1, kHoldoverMax);
    holdover_ = counted;
    expire_ = in.cfg.holdover_max != 0 && counted >= in.cfg.holdover_max;
  }
}

// lock detectors, sample in the tick clock, condition one clock later, flag one clock after
void Sup::detectors(const SupIn& in) {
  const bool idle = state_ == sup_idle;

  // stage 3, update of a tick two clocks old
  const bool update = tick2_.valid && tick2_.active && !idle;
  // the newest tag follows every tick that reaches this stage, also one that meets a restart here
  if (tick2_.valid && tick2_.active) newest_tag_ = tick2_.tag;
  if (idle) {
    flags_ = 0;
    dwell_ = {};
    guard_ = 0;
    edge_ = {};
  } else if (in_effect()) {
    guard_ = kGuardTicks;
    if (update) lock_run_tag_.fill(tick2_.tag);
  } else if (update) {
    // a frozen tick restarts the first tag of every run, so no edge is older than the fade
    if (frozen_) {
      if (guard_ > 0) --guard_;
      lock_run_tag_.fill(tick2_.tag);
    } else {
      for (unsigned flag = 0; flag < LOCK_FLAGS; ++flag) {
        const bool x = (conditions_ >> flag) & 1u;
        const bool f = (flags_ >> flag) & 1u;
        if (x == f) {
          dwell_[flag] = 0;
          continue;
        }
        // the edge is placed on the symbols that the first tick of the run describes
        if (dwell_[flag] == 0) lock_run_tag_[flag] = tick2_.tag;
        const unsigned dwell = f ? in.cfg.unlock_dwell : in.cfg.lock_dwell;
        if (dwell_[flag] + 1u >= dwell) {
          flags_ ^= static_cast<uint8_t>(1u << flag);
          edge_[flag] = static_cast<uint16_t>(lock_run_tag_[flag] - age_[flag]);
          dwell_[flag] = 0;
        } else {
          ++dwell_[flag];
        }
      }
    }
  }

  // stage 2, conditions with the thresholds of the clock after the tick
  if (tick1_.valid) {
    uint8_t x = 0;
    if (sampled_.agc) x |= 1u << lock_agc;
    if (sampled_.ted_power <= in.cfg.timing_thresh) x |= 1u << lock_timing;
    if (sampled_.cma_seen && sampled_.dispersion <= in.cfg.cma_thresh) x |= 1u << lock_cma;
    if (sampled_.freq_seen && sampled_.variance <= in.cfg.freq_thresh) x |= 1u << lock_freq;
    if (sampled_.vv_mag >= in.cfg.vv_thresh) x |= 1u << lock_vv;
    if (sampled_.fsy_locked) x |= 1u << lock_frame;
    conditions_ = x;
  }
  tick2_ = tick1_;
  tick2_.active = tick1_.active && !idle;

  // stage 1, held qualifiers and the sample of the tick clock
  if (idle) {
    cma_seen_ = freq_seen_ = false;
  } else {
    if (in.dispersion_valid) {
      cma_seen_ = true;
      dispersion_held_ = in.dispersion;
    }
    if (in.freq_valid) {
      freq_seen_ = true;
      variance_held_ = in.variance;
    }
  }
  tick1_.valid = in.beat_valid;
  tick1_.active = !idle;
  if (in.beat_valid) {
    tick1_.tag = in.beat_tag;
    sampled_.agc = in.agc_locked;
    sampled_.ted_power = in.ted_power;
    sampled_.cma_seen = cma_seen_;
    sampled_.dispersion = dispersion_held_;
    sampled_.freq_seen = freq_seen_;
    sampled_.variance = variance_held_;
    sampled_.vv_mag = in.vv_mag;
    sampled_.fsy_locked = in.fsy_locked;
  }

  // tick pipelines of the step and holdover timers
  timer_ticks_[2] = timer_ticks_[1];
  timer_ticks_[1] = timer_ticks_[0];
  timer_ticks_[0] = Tick{in.beat_valid, !idle};
  timer_ticks_[1].active = timer_ticks_[1].active && !idle;
  timer_ticks_[2].active = timer_ticks_[2].active && !idle;
  holdover_ticks_[2] = holdover_ticks_[1];
  holdover_ticks_[1] = holdover_ticks_[0];
  holdover_ticks_[0] = in.beat_valid;
}

// controls per state, gears and the equalizer reload
void Sup::controls(const SupIn& in, SupOut& next) {
  const uint8_t state = state_;
  const bool idle = state == sup_idle;
  const bool holdover = state == sup_holdover;
  // a tick of clock c counts in clock c + 3, as for the step timer
  const bool tick_counts = timer_ticks_[2].valid && timer_ticks_[2].active && out_.cfe_loop_en && !frozen_;

  next.ddc_flush = next.pol_flush = next.tr_flush = idle;
  next.eq_flush = next.cfe_flush = next.cpe_flush = next.fsy_flush = idle;
  next.fsy_keep = keep_;
  next.ain_flush = idle && !keep_;
  next.llr_flush = state <= sup_carrier && !keep_;
  next.fsy_coast_shift = static_cast<uint8_t>(std::min<unsigned>(in.cfg.dec_log2, 6));
  next.fsy_coast_rate = in.cfg.step_nominal >> next.fsy_coast_shift;
  next.tr_track = state >= sup_cma;
  next.ain_hold = next.pol_freeze = next.tr_holdover = holdover;
  next.eq_freeze = next.cfe_holdover = next.fsy_hold = holdover;
  // from D = 16 up nsy_cfe follows its held rate through a fade
  const bool hold_frequency = in.cfg.dec_log2 < 4 && in_effect();
  next.cfe_loop_en = state >= sup_cma && !hold_frequency;

  // carrier gear after its settle time
  const bool cfe_track = !idle && (out_.cfe_track || (tracking(state) && cfe_settle_ >= kSettleTicks));
  next.cfe_track = cfe_track;

  // equalizer gear and the DD start
  next.eq_cma_en = state >= sup_timing && state <= sup_carrier;
  next.eq_dd_en = tracking(state);
  const bool vv = flags_ & (1u << lock_vv);
  next.eq_dd_wait = !(tracking(state) && cfe_track && dd_settle_ >= kSettleTicks && vv);

  if (idle) cfe_settle_ = 0;
  else if (tick_counts) cfe_settle_ = std::min(cfe_settle_ + 1, kSettleTicks);
  if (!tracking(state)) dd_settle_ = 0;
  else if (tick_counts) dd_settle_ = std::min(dd_settle_ + 1, kSettleTicks);

  // orthogonal reload on a rise of the degenerate flag
  const bool rise = in.degenerate && (!degenerate_prev_ || state_prev_ == sup_idle);
  if (idle) ortho_count_ = 0;
  else ortho_count_ = rise ? kOrthoClocks : (ortho_count_ > 0 ? ortho_count_ - 1 : 0);
  next.eq_ortho = ortho_count_ > 0;
  degenerate_prev_ = in.degenerate;
}

// unlock window from the flags and edge tags of this clock
void Sup::unlock_window(SupOut& next) {
  Fade window = out_.llr_unlock;
  const uint8_t clear = static_cast<uint8_t>(~flags_ & kUnlockFlags);
  const uint8_t falling = static_cast<uint8_t>(flags_before_ & clear);
  const uint8_t rising = static_cast<uint8_t>(~flags_before_ & flags_ & kUnlockFlags);
  const bool open = window.active && !window.ended;
  const bool held = window.active && window.ended;
  const uint16_t t = newest_tag_;
  const uint16_t trail = static_cast<uint16_t>(t - 16384);

  bool any_falling = false;
  uint16_t earliest = 0;
  uint16_t latest = window.finish;
  for (unsigned flag = 0; flag < LOCK_FLAGS; ++flag) {
    if ((falling >> flag) & 1u) {
      if (!any_falling || tag_before(edge_[flag], earliest)) earliest = edge_[flag];
      any_falling = true;
    }
    if (((rising >> flag) & 1u) && tag_before(latest, edge_[flag])) latest = edge_[flag];
  }

  // onset kept inside the tag range, trailing the newest tick until the first end
  const uint16_t since = static_cast<uint16_t>(t - window.onset);
  const uint16_t kept = trailing_ || (since >= 24576 && since < 32768) ? trail : window.onset;

  if (state_prev_ == sup_idle) {
    window = Fade{true, trail, false, trail};
    trailing_ = true;
  } else if (clear && open) {
    window.onset = any_falling && tag_before(earliest, window.onset) ? earliest : kept;
    window.finish = tag_before(latest, window.onset) ? window.onset : latest;
  } else if (clear) {
    if (!window.active) {
      if (any_falling) window.onset = window.finish = earliest;
    } else {
      if (any_falling && tag_before(earliest, window.onset)) window.onset = earliest;
      window.finish = window.onset;
    }
    window.active = true;
    window.ended = false;
  } else if (open) {
    window.ended = true;
    window.finish = latest;
    trailing_ = false;
  } else if (held) {
    const uint16_t after = static_cast<uint16_t>(t - window.finish);
    if (after >= hold_ && after < 32768) {
      window.active = window.ended = false;
    } else {
      window.onset = kept;
      if (tag_before(window.finish, kept)) window.finish = kept;
    }
  }
  next.llr_unlock = window;
  flags_before_ = flags_;
}

// settle detector, cleared in the states in which the equalizer does not adapt; a tick of
// clock c is taken in clock c + 3 as for the step timer
void Sup::settle(const SupIn& in) {
  const bool clear = state_ == sup_idle || state_ == sup_agc || state_ == sup_sweep;
  const Tick& tick = timer_ticks_[2];
  const bool taken = tick.valid && tick.active && !frozen_;

  // run of ticks with the frequency and VV flags set
  const uint8_t carrier = (1u << lock_freq) | (1u << lock_vv);
  if (clear || (taken && (flags_ & carrier) != carrier)) carrier_run_ = 0;
  else if (taken) carrier_run_ = std::min(carrier_run_ + 1, kCarrierRunTicks);

  // dispersion block sums, with a verdict that stands only while the CMA flag is set
  if (clear) {
    block_ticks_ = 0;
    block_sum_ = block_prev_ = 0;
    block_prev_valid_ = eq_settled_ = false;
    return;
  }
  const bool cma = flags_ & (1u << lock_cma);
  if (taken && in.dispersion_valid) {
    block_sum_ += in.dispersion;
    if (++block_ticks_ == kSettleBlockTicks) {
      eq_settled_ = block_prev_valid_ && block_sum_ + (block_sum_ >> kSettleShift) >= block_prev_;
      block_prev_ = block_sum_;
      block_prev_valid_ = true;
      block_sum_ = 0;
      block_ticks_ = 0;
    }
  }
  if (!cma) eq_settled_ = false;
}

// front NCO, sweep and handover
void Sup::front_nco(const SupIn& in, SupOut& next) {
  const uint8_t state = state_;
  const bool idle = state == sup_idle;
  next.ddc_freq = in.cfg.nco_freq + sweep_part_ + hand_part_;

  // loads: a run after the flush, then one load every other clock per step until taken
  bool load = false;
  if (out_.ddc_flush && !idle) {
    load = true;
    load_run_ = true;
    load_wait_ = false;
  } else if (load_run_) {
    load_run_ = in.ddc_freq != out_.ddc_freq;
    load = load_run_;
  }
  bool confirmed = false;
  if (load_wait_ && !out_.ddc_freq_load) {
    if (in.ddc_freq == out_.ddc_freq) {
      load_wait_ = false;
      confirmed = true;
    } else {
      load = true;
    }
  }
  if (front_step_new_) {
    load = true;
    load_wait_ = true;
    load_run_ = false;
    next.cfe_front_step = front_step_;
  }
  front_step_new_ = false;
  // the first flush clock still shows the latest step
  if (idle) {
    if (state_prev_ == sup_idle) next.cfe_front_step = 0;
    load = false;
    load_wait_ = false;
  }
  next.ddc_freq_load = load;

  // handover: hold after the confirmed step, a tick of clock t counted in clock t + 3
  const bool flight = hand_flight_;
  if (hand_flight_ && hand_loading_ && confirmed) {
    hand_loading_ = false;
    hand_counting_ = true;
    hand_ticks_ = 0;
  } else if (hand_counting_ && timer_ticks_[2].valid) {
    if (++hand_ticks_ >= kHandHoldTicks) {
      hand_counting_ = false;
      hand_flight_ = false;
    }
  }

  // handover: promotion of the candidate of the clock before
  uint32_t hand_next = hand_part_;
  if (hand_candidate_) {
    hand_candidate_ = false;
    if (state == sup_track && !frozen_) {
      hand_next = hand_up_ ? hand_part_ + hand_size_ : hand_part_ - hand_size_;
      front_step_ = hand_up_ ? hand_size_ : 0u - hand_size_;
      front_step_new_ = true;
      hand_loading_ = true;
    } else {
      hand_flight_ = false;
    }
  }

  // handover: sample of the residual
  if (state == sup_track && out_.cfe_track && !frozen_ && in.freq_valid && !flight) {
    const unsigned n = std::min<unsigned>(in.cfg.dec_log2, 6);
    const uint32_t size = std::min<uint32_t>(in.cfg.hand_step, 1u << (22 - n));
    const uint32_t magnitude = in.cfe_freq < 0 ? 0u - static_cast<uint32_t>(in.cfe_freq) : static_cast<uint32_t>(in.cfe_freq);
    const uint32_t threshold = std::max(in.cfg.hand_thresh, kHandThreshMin);
    if (in.cfg.hand_thresh != 0 && size != 0 && magnitude > threshold) {
      hand_candidate_ = true;
      hand_flight_ = true;
      hand_up_ = in.cfe_freq > 0;
      hand_size_ = size;
    }
  }

  // sweep: a step decided in the clock before moves the sweep part now
  uint32_t sweep_next = sweep_part_;
  if (step_pending_) {
    step_pending_ = false;
    sweep_next = step_target_;
    front_step_ = step_delta_;
    front_step_new_ = true;
  }

  // sweep: lag pipeline, tolerance at c + 2 and evaluation at c + 5
  for (unsigned stage = lag_pipe_.size() - 1; stage > 0; --stage) lag_pipe_[stage] = lag_pipe_[stage - 1];
  lag_pipe_[0] = Lag{in.lag_valid, false, in.lag_im >= 0, in.lag_re, in.lag_im};
  if (lag_pipe_[2].valid) {
    const int64_t re = lag_pipe_[2].re;
    const int64_t im = lag_pipe_[2].im;
    const uint64_t magnitude = im < 0 ? static_cast<uint64_t>(-im) : static_cast<uint64_t>(im);
    lag_pipe_[2].in_range = re > 0 && (magnitude << 16) <= static_cast<uint64_t>(re) * in.cfg.sweep_tol;
  }
  sweep_evaluates_ = false;
  const Lag& lag = lag_pipe_[5];
  const bool evaluate = lag.valid && state == sup_sweep;
  const bool after_step = step_decided_;
  step_decided_ = false;
  const bool faded = in_effect();
  if (evaluate) {
    if (after_step || faded) {
    } else if (sweep_settle_ > 0) {
      --sweep_settle_;
    } else if (lag.in_range) {
      sweep_evaluates_ = true;
    } else {
      // offset, step and span of the evaluation clock
      const int64_t from = static_cast<int32_t>(sweep_part_);
      const int64_t span = static_cast<int32_t>(in.cfg.sweep_span);
      const int64_t step = in.cfg.sweep_step;
      const int64_t to = std::max(-span, std::min(span, lag.positive ? from + step : from - step));
      step_pending_ = true;
      step_decided_ = true;
      step_target_ = static_cast<uint32_t>(to);
      step_delta_ = static_cast<uint32_t>(to - from);
      sweep_settle_ = in.cfg.sweep_settle == 0 ? 1 : in.cfg.sweep_settle;
    }
  }
  if (state != sup_sweep) sweep_settle_ = in.cfg.sweep_settle;
  else if (faded) sweep_settle_ = in.cfg.sweep_settle == 0 ? 1 : in.cfg.sweep_settle;

  // clears
  if (idle) {
    sweep_next = 0;
    hand_flight_ = hand_candidate_ = hand_loading_ = hand_counting_ = false;
    step_pending_ = false;
    front_step_new_ = false;
    front_step_ = 0;
  }
  if (in.cfg.retune || !in.cfg.acq_en) hand_next = 0;
  sweep_part_ = sweep_next;
  hand_part_ = hand_next;
  next.sweep_offset = sweep_part_ + hand_part_;
  next.hand_busy = hand_flight_;
}

// sweep check, blocks of 16 lag estimates after the sweep
void Sup::sweep_check(const SupIn& in) {
  // decision, comparison with the mode and scaling by step_recip of the blocks in flight
  CheckBlock& deciding = check_pipe_[11];
  check_fail_ = deciding.valid && deciding.out;
  if (check_fail_) ++check_counts_.failures;
  CheckBlock& comparing = check_pipe_[10];
  if (comparing.valid) {
    const int64_t distance = comparing.distance;
    const uint64_t magnitude = static_cast<uint64_t>(distance < 0 ? -distance : distance);
    comparing.out = comparing.carrier &&
                    magnitude >= (mode_qpsk(static_cast<Mode>(in.cfg.mode & 3)) ? kCheckAliasQpsk : kCheckAliasBpsk);
    if (!comparing.out) ++check_counts_.passes;
  }
  CheckBlock& scaling = check_pipe_[9];
  if (scaling.valid) {
    // residual modulo one cycle per symbol at 2^-31, doubled against F at 2^-32
    const int64_t residual = scaling.angle * static_cast<int64_t>(in.cfg.step_recip >> 3);
    const uint32_t doubled = static_cast<uint32_t>(static_cast<uint64_t>(residual) << 1);
    scaling.distance = static_cast<int32_t>(doubled - static_cast<uint32_t>(in.cfe_freq));
    scaling.carrier = (flags_ & (1u << lock_freq)) && (flags_ & (1u << lock_vv));
  }
  for (unsigned stage = check_pipe_.size() - 1; stage > 0; --stage) check_pipe_[stage] = check_pipe_[stage - 1];

  // block sums, cleared in every clock in which the check is inactive
  const bool states = state_ >= sup_timing && state_ <= sup_frame;
  const bool active = states && in.cfg.sweep_en && !in_effect();
  CheckBlock block;
  if (!active) {
    if (check_count_ > 0) {
      if (!states) ++check_counts_.cleared_state;
      else if (!in.cfg.sweep_en) ++check_counts_.cleared_sweep_en;
      else ++check_counts_.cleared_fade;
    }
    check_count_ = 0;
    check_re_ = check_im_ = 0;
  } else if (check_lag_.valid) {
    check_re_ += check_lag_.re;
    check_im_ += check_lag_.im;
    if (++check_count_ == kCheckBlock) {
      block.valid = true;
      block.angle = cordic_angle(check_re_, check_im_, 18, 14);
      ++check_counts_.blocks;
      check_count_ = 0;
      check_re_ = check_im_ = 0;
    }
  }
  check_pipe_[0] = block;
  check_lag_ = CheckLag{in.lag_valid, in.lag_re, in.lag_im};
}

// fade detection on the DDC-output beat power
void Sup::fade_detector(const SupIn& in, SupOut& next) {
  next.ev_fade_on = fade_changed_on_;
  next.ev_fade_off = fade_changed_off_;
  fade_changed_on_ = fade_changed_off_ = false;
  const uint32_t onset_sum = (static_cast<uint32_t>(in.cfg.fade_thresh) + in.cfg.fade_hyst) & 0x1ffff;

  // a fade that lasts the step timeout in acquisition re-arms the detector, judged on the
  // holdover timer as it stands before the count of this clock
  const uint32_t timeout = state_ >= sup_sweep ? step_timeout(in.cfg, state_) : 0;
  const bool rearm = in_effect() && timeout != 0 && holdover_start_ >= timeout;
  const bool enabled = state_ >= sup_sweep && !rearm;
  if (!enabled) {
    samples_.clear();
    reference_ = 0;
    reference_init_ = false;
    run_ = 0;
    next.fade = Fade();
    next.sts_fade = false;
    onset_sum_prev_ = onset_sum;
    return;
  }

  Fade fade = out_.fade;
  if (in.beat_valid) {
    // levels of the sample before, with th of this clock and th + hy of the clock before
    if (!samples_.empty()) {
      PowerSample& last = samples_.back();
      const uint64_t scaled = static_cast<uint64_t>(last.power) << 16;
      const uint64_t r = last.reference >> 8;
      last.low = scaled < r * in.cfg.fade_thresh;
      last.high = scaled >= r * onset_sum_prev_;
    }
    PowerSample sample;
    sample.power = in.beat_power & 0xffffff;
    sample.tag = in.beat_tag;
    sample.reference = reference_;
    samples_.push_back(sample);

    if (samples_.size() > 4) {
      const PowerSample decided = samples_.front();
      samples_.pop_front();
      const uint32_t n = std::max<uint32_t>(in.cfg.fade_win, 1);
      const uint16_t t = decided.tag;
      if (!reference_init_) {
        reference_ = decided.power << 8;
        reference_init_ = true;
      } else {
        const bool open = fade.active && !fade.ended;
        bool opened = false;
        bool ended = false;
        if (!open) {
          if (decided.low) {
            if (run_ == 0) run_tag_ = t;
            if (++run_ >= n) {
              if (!(fade.active && fade.ended)) fade.onset = run_tag_;
              fade.active = true;
              fade.ended = false;
              fade_changed_on_ = true;
              ++next.fade_count;
              run_ = 0;
              opened = true;
            }
          } else {
            run_ = 0;
          }
        } else {
          if (decided.high) {
            if (run_ == 0) run_tag_ = t;
            if (++run_ >= n) {
              fade.ended = true;
              fade.finish = run_tag_;
              fade_changed_off_ = true;
              run_ = 0;
              ended = true;
            }
          } else {
            run_ = 0;
          }
        }

        const bool open_after = fade.active && !fade.ended;
        if (!open_after && !decided.low) {
          const unsigned s = in.cfg.fade_ref_shift;
          reference_ = reference_ - (reference_ >> s) + ((decided.power << 8) >> s);
        }

        if (!opened && !ended) {
          if (fade.active) {
            const uint16_t since = static_cast<uint16_t>(t - fade.onset);
            if (since >= 24576 && since < 32768) fade.onset = static_cast<uint16_t>(t - 16384);
          }
          if (fade.ended) {
            const uint32_t hold = 1u << (8 + std::min<unsigned>(in.cfg.dec_log2, 6));
            const uint16_t since = static_cast<uint16_t>(t - fade.finish);
            if (since >= hold && since < 32768) {
              fade.active = false;
              fade.ended = false;
            }
          }
        }
      }
    }
  }
  onset_sum_prev_ = onset_sum;
  next.fade = fade;
  next.sts_fade = fade.active && !fade.ended;
}

// frequency report and the held bit
void Sup::frequency_report(const SupIn& in, SupOut& next) {
  std::pair<bool, Report> entry{false, Report()};
  if (in.freq_valid && (!freq_valid_prev_ || in.cfe_freq != freq_prev_)) {
    const unsigned n = std::min<unsigned>(in.cfg.dec_log2, 6);
    const __int128 product = static_cast<__int128>(in.cfe_freq) * static_cast<__int128>(in.tr_step);
    const __int128 rounded = (product + (static_cast<__int128>(1) << (31 + n))) >> (32 + n);
    entry.first = true;
    entry.second.value = static_cast<uint32_t>(static_cast<uint64_t>(rounded));
    entry.second.clean = !frozen_ && state_ != sup_idle;
  }
  freq_valid_prev_ = in.freq_valid;
  freq_prev_ = in.cfe_freq;
  reports_.push_back(entry);

  bool clears = false;
  if (reports_.size() >= kReportDelay) {
    const auto shown = reports_.front();
    reports_.pop_front();
    if (shown.first) {
      next.freq_report_valid = true;
      next.freq_report = shown.second.value;
      next.sts_freq_report = shown.second.value;
      clears = shown.second.clean;
    }
  }
  if (frozen_ || state_ == sup_idle) next.freq_held = true;
  else if (clears) next.freq_held = false;
}

// frame stamps from the time log
void Sup::stamps(const SupIn& in, SupOut& next) {
  // load of the stamp read in the clock before
  if (stamp_pipe_[2].valid) {
    const StampJob& job = stamp_pipe_[2];
    next.stamp_valid = next.ev_stamp = true;
    next.stamp_frame = next.sts_stamp_frame = job.frame;
    next.stamp_time = next.sts_stamp_time = job.time;
    next.stamp_frac = next.sts_stamp_frac = job.mu;
    next.stamp_sidx = job.sidx;
    next.stamp_time_known = job.known;
  }
  stamp_pipe_[2] = stamp_pipe_[1];
  stamp_pipe_[1] = stamp_pipe_[0];
  stamp_pipe_[0] = StampJob();

  // read two clocks after the frame start clock, before this clock's write
  if (stamp_pipe_[2].valid) {
    stamp_pipe_[2].time = log_[stamp_pipe_[2].didx];
    stamp_pipe_[2].known = log_written_[stamp_pipe_[2].didx];
  }

  if (log_write_) {
    log_[log_addr_] = log_data_;
    log_written_[log_addr_] = true;
  }
  log_write_ = in.beat_valid;
  log_addr_ = in.beat_didx;
  log_data_ = in.time;

  if (in.frame_start && !frame_start_prev_) {
    const uint64_t pos = static_cast<uint64_t>(in.start_sidx) * 65536 + in.start_mu +
                         static_cast<uint64_t>(in.start_lane) * in.cfg.step_recip;
    StampJob job;
    job.valid = true;
    job.didx = static_cast<uint8_t>(in.start_didx + (pos >> 20));
    job.sidx = static_cast<uint8_t>((pos >> 16) & 15);
    job.mu = static_cast<uint16_t>(pos);
    // a detection reports the number of a later beat, which already carries the new frame
    job.frame = in.fnum + (in.start_lane != 0 && !fsy_search_prev_ ? 1 : 0);
    stamp_pipe_[0] = job;
  }
  fsy_search_prev_ = in.fsy_search;
}

// statistics, events of clock c reach the live counters at the end of clock c + 1
void Sup::statistics(const SupIn& in, SupOut& next) {
  std::array<uint64_t, SUP_STATS> sum{};
  for (unsigned stat = 0; stat < SUP_STATS; ++stat) sum[stat] = saturating_add(live_[stat], pending_[stat]);
  if (in.cfg.stats_snapshot) {
    for (unsigned stat = 0; stat < SUP_STATS; ++stat) {
      next.stat[stat] = static_cast<uint32_t>(sum[stat]);
      live_[stat] = 0;
    }
  } else {
    live_ = sum;
  }

  const uint16_t slip_prev = slip_prev_valid_ ? slip_prev_ : 0;
  pending_[stat_frames] = in.frame_start && !frame_start_prev_;
  pending_[stat_erased_frames] = in.erased_frame_count - erased_frames_prev_;
  pending_[stat_erased_symbols] = in.erased_symbol_count - erased_symbols_prev_;
  pending_[stat_cw_drops] = in.drop_count - drop_prev_;
  pending_[stat_cycle_slips] = static_cast<uint16_t>(in.cpe_slip_count - slip_prev);
  pending_[stat_fades] = out_.ev_fade_on;
  pending_[stat_reacqs] = out_.ev_reacq;
  pending_[stat_timeouts] = out_.ev_timeout;
  pending_[stat_gate_drops] = in.tr_slip;
  pending_[stat_reloads] = in.eq_reload;
  next.ev_reload = in.eq_reload;

  slip_prev_ = in.cpe_slip_count;
  slip_prev_valid_ = !out_.cpe_flush;
  erased_frames_prev_ = in.erased_frame_count;
  erased_symbols_prev_ = in.erased_symbol_count;
  drop_prev_ = in.drop_count;
  frame_start_prev_ = in.frame_start;
}

}  // namespace nsy_model

namespace nsy_model {

namespace {

// fields of a packed struct read from the most significant end, in declaration order
class Fields {
 public:
  Fields(const std::vector<uint32_t>& words, unsigned width) : words_(words), pos_(width) {}

  uint64_t take(unsigned width) {
    pos_ -= width;
    uint64_t value = 0;
    for (unsigned bit = 0; bit < width; ++bit) {
      const unsigned index = pos_ + bit;
      if (index / 32 < words_.size() && ((words_[index / 32] >> (index % 32)) & 1u)) value |= uint64_t{1} << bit;
    }
    return value;
  }

  bool done() const { return pos_ == 0; }

 private:
  const std::vector<uint32_t>& words_;
  unsigned pos_;
};

constexpr unsigned kSupCfgBits = 1 + 1 + 6 + 8 + 8 + 6 * 20 + 4 * 16 + 32 + 32 + 16 + 4 + 16 + 16 + 4 + 5 + 24 + 32 + 24;
constexpr unsigned kSupStsBits = 4 + 6 + 1 + 32 + 32 + 1 + 1 + 4 * 32 + 32 + 64 + 4 + 16 + 9 + SUP_STATS * 32;
constexpr std::array<unsigned, 9> kStatusBits{58, 81, 98, 115, 24, 49, 34, 85, 176};
constexpr std::array<unsigned, 9> kControlBits{2, 34, 2, 3, 6, 36, 1, 38, 1 + Fade::WIDTH};

}  // namespace

unsigned sup_cfg_bits() { return kSupCfgBits; }
unsigned sup_sts_bits() { return kSupStsBits; }
std::array<unsigned, 9> sup_status_bits() { return kStatusBits; }
std::array<unsigned, 9> sup_control_bits() { return kControlBits; }

void sup_unpack_inputs(const SupPorts& ports, SupIn& in) {
  Fields cfg(ports.sup_cfg, kSupCfgBits);
  SupCfg& c = in.cfg;
  c.acq_en = cfg.take(1);
  c.sweep_en = cfg.take(1);
  c.loss_mask = cfg.take(6);
  c.lock_dwell = cfg.take(8);
  c.unlock_dwell = cfg.take(8);
  for (uint32_t& timeout : c.timeout) timeout = cfg.take(20);
  c.timing_thresh = cfg.take(16);
  c.cma_thresh = cfg.take(16);
  c.freq_thresh = cfg.take(16);
  c.vv_thresh = cfg.take(16);
  c.sweep_step = cfg.take(32);
  c.sweep_span = cfg.take(32);
  c.sweep_tol = cfg.take(16);
  c.sweep_settle = cfg.take(4);
  c.fade_thresh = cfg.take(16);
  c.fade_hyst = cfg.take(16);
  c.fade_win = cfg.take(4);
  c.fade_ref_shift = cfg.take(5);
  c.holdover_max = cfg.take(24);
  c.hand_thresh = cfg.take(32);
  c.hand_step = cfg.take(24);

  Fields ain(ports.ain_sts, kStatusBits[0]);
  ain.take(1 + 16 + 24 + 16);
  in.agc_locked = ain.take(1);

  Fields ddc(ports.ddc_sts, kStatusBits[1]);
  in.beat_valid = ddc.take(1);
  in.beat_didx = ddc.take(8);
  in.beat_tag = ddc.take(16);
  in.beat_power = ddc.take(24);
  in.ddc_freq = ddc.take(32);

  Fields pol(ports.pol_sts, kStatusBits[2]);
  pol.take(16 + 16 + 1);
  in.lag_valid = pol.take(1);
  in.lag_re = static_cast<int32_t>(pol.take(32));
  in.lag_im = static_cast<int32_t>(pol.take(32));

  Fields tr(ports.tr_sts, kStatusBits[3]);
  in.tr_step = tr.take(32);
  tr.take(32 + 1);
  in.ted_power = tr.take(16);
  in.tr_slip = tr.take(1);

  Fields eq(ports.eq_sts, kStatusBits[4]);
  in.dispersion = eq.take(16);
  in.dispersion_valid = eq.take(1);
  eq.take(1 + 5);
  in.eq_reload = eq.take(1);

  Fields cfe(ports.cfe_sts, kStatusBits[5]);
  in.freq_valid = cfe.take(1);
  in.cfe_freq = static_cast<int32_t>(cfe.take(32));
  in.variance = cfe.take(16);

  Fields cpe(ports.cpe_sts, kStatusBits[6]);
  in.vv_mag = cpe.take(16);
  cpe.take(2);
  in.cpe_slip_count = cpe.take(16);

  Fields fsy(ports.fsy_sts, kStatusBits[7]);
  fsy.take(1);
  in.fsy_search = fsy.take(2) == 0;
  in.fsy_locked = fsy.take(1);
  in.fnum = fsy.take(32);
  in.frame_start = fsy.take(1);
  fsy.take(16);
  in.start_didx = fsy.take(8);
  in.start_sidx = fsy.take(4);
  in.start_mu = fsy.take(16);
  in.start_lane = fsy.take(3);
  in.degenerate = fsy.take(1);

  Fields llr(ports.llr_sts, kStatusBits[8]);
  llr.take(16);
  in.drop_count = llr.take(32);
  llr.take(64);
  in.erased_frame_count = llr.take(32);
  in.erased_symbol_count = llr.take(32);
}

void sup_unpack_outputs(const SupPorts& ports, SupOut& out) {
  Fields fade(ports.fade, Fade::WIDTH);
  out.fade.active = fade.take(1);
  out.fade.onset = fade.take(16);
  out.fade.ended = fade.take(1);
  out.fade.finish = fade.take(16);

  Fields ain(ports.ain_ctl, kControlBits[0]);
  out.ain_flush = ain.take(1);
  out.ain_hold = ain.take(1);
  Fields ddc(ports.ddc_ctl, kControlBits[1]);
  out.ddc_flush = ddc.take(1);
  out.ddc_freq_load = ddc.take(1);
  out.ddc_freq = ddc.take(32);
  Fields pol(ports.pol_ctl, kControlBits[2]);
  out.pol_flush = pol.take(1);
  out.pol_freeze = pol.take(1);
  Fields tr(ports.tr_ctl, kControlBits[3]);
  out.tr_flush = tr.take(1);
  out.tr_track = tr.take(1);
  out.tr_holdover = tr.take(1);
  Fields eq(ports.eq_ctl, kControlBits[4]);
  out.eq_flush = eq.take(1);
  out.eq_cma_en = eq.take(1);
  out.eq_dd_en = eq.take(1);
  out.eq_freeze = eq.take(1);
  out.eq_ortho = eq.take(1);
  out.eq_dd_wait = eq.take(1);
  Fields cfe(ports.cfe_ctl, kControlBits[5]);
  out.cfe_flush = cfe.take(1);
  out.cfe_loop_en = cfe.take(1);
  out.cfe_track = cfe.take(1);
  out.cfe_holdover = cfe.take(1);
  out.cfe_front_step = cfe.take(32);
  Fields cpe(ports.cpe_ctl, kControlBits[6]);
  out.cpe_flush = cpe.take(1);
  Fields fsy(ports.fsy_ctl, kControlBits[7]);
  out.fsy_coast_shift = fsy.take(3);
  out.fsy_coast_rate = fsy.take(32);
  out.fsy_keep = fsy.take(1);
  out.fsy_flush = fsy.take(1);
  out.fsy_hold = fsy.take(1);
  Fields llr(ports.llr_ctl, kControlBits[8]);
  out.llr_flush = llr.take(1);
  out.llr_unlock.active = llr.take(1);
  out.llr_unlock.onset = llr.take(16);
  out.llr_unlock.ended = llr.take(1);
  out.llr_unlock.finish = llr.take(16);

  Fields sts(ports.sts, kSupStsBits);
  out.state = sts.take(4);
  out.locks = sts.take(6);
  out.sts_fade = sts.take(1);
  out.sweep_offset = sts.take(32);
  out.sts_freq_report = sts.take(32);
  out.freq_held = sts.take(1);
  out.hand_busy = sts.take(1);
  out.fade_count = sts.take(32);
  out.relock_count = sts.take(32);
  out.loss_count = sts.take(32);
  out.timeout_count = sts.take(32);
  out.sts_stamp_frame = sts.take(32);
  out.sts_stamp_time = sts.take(64);
  out.stamp_sidx = sts.take(4);
  out.sts_stamp_frac = sts.take(16);
  out.ev_lock = sts.take(1);
  out.ev_loss = sts.take(1);
  out.ev_fade_on = sts.take(1);
  out.ev_fade_off = sts.take(1);
  out.ev_expire = sts.take(1);
  out.ev_timeout = sts.take(1);
  out.ev_stamp = sts.take(1);
  out.ev_reacq = sts.take(1);
  out.ev_reload = sts.take(1);
  for (uint32_t& stat : out.stat) stat = sts.take(32);
}

// The chapter gives the clock of every output except the running counters and the
// report and stamp copies in sup_csr_sts, which may lag the model by up to two clocks.
namespace {

struct FieldAccess {
  SupField field;
  uint64_t (*value)(const SupOut&);
};

#define NSY_SUP_FIELD(name, slack, expr) {{name, slack}, [](const SupOut& o) -> uint64_t { return expr; }}
#define NSY_SUP_STAT(name, index) NSY_SUP_FIELD(name, 0, o.stat[index])

const std::vector<FieldAccess>& field_table() {
  static const std::vector<FieldAccess> table = {
      NSY_SUP_FIELD("sup_dp_fade", 0,
                    (uint64_t{o.fade.active} << 33) | (uint64_t{o.fade.onset} << 17) | (uint64_t{o.fade.ended} << 16) |
                        o.fade.finish),
      NSY_SUP_FIELD("ain.flush", 0, o.ain_flush),
      NSY_SUP_FIELD("ain.hold", 0, o.ain_hold),
      NSY_SUP_FIELD("ddc.flush", 0, o.ddc_flush),
      NSY_SUP_FIELD("ddc.freq_load", 0, o.ddc_freq_load),
      NSY_SUP_FIELD("ddc.freq", 0, o.ddc_freq),
      NSY_SUP_FIELD("pol.flush", 0, o.pol_flush),
      NSY_SUP_FIELD("pol.freeze", 0, o.pol_freeze),
      NSY_SUP_FIELD("tr.flush", 0, o.tr_flush),
      NSY_SUP_FIELD("tr.track", 0, o.tr_track),
      NSY_SUP_FIELD("tr.holdover", 0, o.tr_holdover),
      NSY_SUP_FIELD("eq.flush", 0, o.eq_flush),
      NSY_SUP_FIELD("eq.cma_en", 0, o.eq_cma_en),
      NSY_SUP_FIELD("eq.dd_en", 0, o.eq_dd_en),
      NSY_SUP_FIELD("eq.freeze", 0, o.eq_freeze),
      NSY_SUP_FIELD("eq.ortho", 0, o.eq_ortho),
      NSY_SUP_FIELD("eq.dd_wait", 0, o.eq_dd_wait),
      NSY_SUP_FIELD("cfe.flush", 0, o.cfe_flush),
      NSY_SUP_FIELD("cfe.loop_en", 0, o.cfe_loop_en),
      NSY_SUP_FIELD("cfe.track", 0, o.cfe_track),
      NSY_SUP_FIELD("cfe.holdover", 0, o.cfe_holdover),
      NSY_SUP_FIELD("cfe.front_step", 0, o.cfe_front_step),
      NSY_SUP_FIELD("cpe.flush", 0, o.cpe_flush),
      NSY_SUP_FIELD("fsy.flush", 0, o.fsy_flush),
      NSY_SUP_FIELD("fsy.hold", 0, o.fsy_hold),
      NSY_SUP_FIELD("fsy.keep", 0, o.fsy_keep),
      NSY_SUP_FIELD("fsy.coast_rate", 0, o.fsy_coast_rate),
      NSY_SUP_FIELD("fsy.coast_shift", 0, o.fsy_coast_shift),
      NSY_SUP_FIELD("llr.flush", 0, o.llr_flush),
      NSY_SUP_FIELD("llr.unlock", 0,
                    (uint64_t{o.llr_unlock.active} << 33) | (uint64_t{o.llr_unlock.onset} << 17) |
                        (uint64_t{o.llr_unlock.ended} << 16) | o.llr_unlock.finish),
      NSY_SUP_FIELD("sts.state", 0, o.state),
      NSY_SUP_FIELD("sts.locks", 0, o.locks),
      NSY_SUP_FIELD("sts.fade", 0, o.sts_fade),
      NSY_SUP_FIELD("sts.sweep_offset", 0, o.sweep_offset),
      NSY_SUP_FIELD("sts.freq_report", 2, o.sts_freq_report),
      NSY_SUP_FIELD("sts.freq_held", 0, o.freq_held),
      NSY_SUP_FIELD("sts.hand_busy", 0, o.hand_busy),
      NSY_SUP_FIELD("sts.fade_count", 2, o.fade_count),
      NSY_SUP_FIELD("sts.relock_count", 2, o.relock_count),
      NSY_SUP_FIELD("sts.loss_count", 2, o.loss_count),
      NSY_SUP_FIELD("sts.timeout_count", 2, o.timeout_count),
      NSY_SUP_FIELD("sts.stamp_frame", 2, o.sts_stamp_frame),
      NSY_SUP_FIELD("sts.stamp_time", 2, o.sts_stamp_time),
      NSY_SUP_FIELD("sts.stamp_sidx", 2, o.stamp_sidx),
      NSY_SUP_FIELD("sts.stamp_frac", 2, o.sts_stamp_frac),
      NSY_SUP_FIELD("sts.ev_lock", 0, o.ev_lock),
      NSY_SUP_FIELD("sts.ev_loss", 0, o.ev_loss),
      NSY_SUP_FIELD("sts.ev_fade_on", 0, o.ev_fade_on),
      NSY_SUP_FIELD("sts.ev_fade_off", 0, o.ev_fade_off),
      NSY_SUP_FIELD("sts.ev_expire", 0, o.ev_expire),
      NSY_SUP_FIELD("sts.ev_timeout", 0, o.ev_timeout),
      NSY_SUP_FIELD("sts.ev_stamp", 0, o.ev_stamp),
      NSY_SUP_FIELD("sts.ev_reacq", 0, o.ev_reacq),
      NSY_SUP_FIELD("sts.ev_reload", 0, o.ev_reload),
      NSY_SUP_STAT("sts.stat_frames", stat_frames),
      NSY_SUP_STAT("sts.stat_erased_frames", stat_erased_frames),
      NSY_SUP_STAT("sts.stat_erased_symbols", stat_erased_symbols),
      NSY_SUP_STAT("sts.stat_cw_drops", stat_cw_drops),
      NSY_SUP_STAT("sts.stat_cycle_slips", stat_cycle_slips),
      NSY_SUP_STAT("sts.stat_fades", stat_fades),
      NSY_SUP_STAT("sts.stat_reacqs", stat_reacqs),
      NSY_SUP_STAT("sts.stat_timeouts", stat_timeouts),
      NSY_SUP_STAT("sts.stat_gate_drops", stat_gate_drops),
      NSY_SUP_STAT("sts.stat_reloads", stat_reloads),
      NSY_SUP_FIELD("freq_report_valid", 0, o.freq_report_valid),
      NSY_SUP_FIELD("freq_report", 0, o.freq_report),
      NSY_SUP_FIELD("stamp_valid", 0, o.stamp_valid),
      NSY_SUP_FIELD("stamp_frame", 0, o.stamp_frame),
      NSY_SUP_FIELD("stamp_time", 0, o.stamp_time),
      NSY_SUP_FIELD("stamp_frac", 0, o.stamp_frac)};
  return table;
}

#undef NSY_SUP_STAT
#undef NSY_SUP_FIELD

// stamp times are not compared while the time log entry was never written
bool skipped(const SupOut& expected, unsigned index) {
  static const std::vector<bool> stamp_time = [] {
    std::vector<bool> list;
    for (const FieldAccess& access : field_table())
      list.push_back(std::string(access.field.name) == "sts.stamp_time" || std::string(access.field.name) == "stamp_time");
    return list;
  }();
  return !expected.stamp_time_known && stamp_time[index];
}

}  // namespace

const std::vector<SupField>& sup_fields() {
  static const std::vector<SupField> fields = [] {
    std::vector<SupField> list;
    for (const FieldAccess& access : field_table()) list.push_back(access.field);
    return list;
  }();
  return fields;
}

uint64_t sup_field(const SupOut& out, unsigned index) {
  const auto& table = field_table();
  return index < table.size() ? table[index].value(out) : 0;
}

std::string sup_first_diff(const SupOut& expected, const SupOut& seen) {
  const auto& fields = sup_fields();
  for (unsigned index = 0; index < fields.size(); ++index) {
    if (skipped(expected, index)) continue;
    if (sup_field(expected, index) != sup_field(seen, index)) return fields[index].name;
  }
  return {};
}

void SupScore::compare(uint64_t clock, const SupOut& expected, const SupOut& seen) {
  const auto& fields = sup_fields();
  if (runs_.size() != fields.size()) runs_.assign(fields.size(), 0);
  ++compared_;
  for (unsigned index = 0; index < fields.size(); ++index) {
    if (skipped(expected, index)) {
      runs_[index] = 0;
      continue;
    }
    const uint64_t want = sup_field(expected, index);
    const uint64_t got = sup_field(seen, index);
    if (want == got) {
      runs_[index] = 0;
      continue;
    }
    if (++runs_[index] <= fields[index].slack || !first_.empty()) continue;
    char text[200];
    std::snprintf(text, sizeof(text), "clock %llu: %s expected 0x%llx, seen 0x%llx",
                  static_cast<unsigned long long>(clock), fields[index].name,
                  static_cast<unsigned long long>(want), static_cast<unsigned long long>(got));
    first_ = text;
  }
}

}  // namespace nsy_model
