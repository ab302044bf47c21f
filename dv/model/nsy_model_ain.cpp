#include "nsy_model_ain.h"

#include <algorithm>

#include "nsy_model_math.h"

namespace nsy_model {

void Ain::reset() {
  beat_ = 0;
  for (auto& lane : raw_) lane.fill(0);
  mean_.fill(0);
  for (Stage& stage : stage_) stage = Stage{};
  gain_ = GAIN_UNITY;
  average_ = GAIN_UNITY << AVERAGE_FRAC;
  age_ = AGE_MAX;
  run_ = 0;
  previous_effect_ = false;
  restore_pending_ = false;
  restore_state_ = LoopState{};
  kept_ = LoopState{};
  kept_onset_ = 0;
  kept_valid_ = false;
  states_.clear();
  states_base_ = 0;
  powers_.clear();
  status_ = AinSts{};
}

uint32_t Ain::update_gain(uint32_t power, const AinCfg& cfg, const AinCtl& ctl, const Fade& fade) {
  const long faded_beat = beat_ - static_cast<long>(POWER_LATENCY);
  if (!cfg.agc_en || ctl.hold) return gain_;
  if (tag_in_fade(fade, static_cast<uint16_t>(faded_beat))) return gain_;
  const int64_t gain = gain_;
  const int64_t target = int64_t{cfg.agc_target} * 256;

  // gear from the run of locked updates before this one
  const bool tracking = run_ == RUN_MAX;
  const bool locked = age_ < AGE_MAX && gain_ > GAIN_MIN && gain_ < GAIN_MAX;
  const bool overload = int64_t{power} > 2 * target;
  const bool underload = 4 * int64_t{power} < target;
  run_ = locked && (!underload || tracking) ? std::min(run_ + 1, RUN_MAX) : 0;
  // the average moves with every applied update, from the gain before it, and takes the
  // gain itself while unlocked or on an overload
  const int64_t scaled = gain << AVERAGE_FRAC;
  average_ = static_cast<uint32_t>(locked && !overload ? average_ + rnd(scaled - average_, AVERAGE_FRAC)
                                                       : scaled);
  const unsigned attack = tracking && !overload ? std::min(cfg.agc_attack + 4u, 15u) : cfg.agc_attack;
  const unsigned decay = tracking && !underload ? std::min(cfg.agc_decay + 4u, 15u) : cfg.agc_decay;

  if (power > target) {
    age_ = 0;
    return static_cast<uint32_t>(std::max<int64_t>(gain - std::max<int64_t>(1, rnd(gain, attack)), GAIN_MIN));
  }
  if (age_ < AGE_MAX) ++age_;
  if (power < target) {
    return static_cast<uint32_t>(std::min<int64_t>(gain + std::max<int64_t>(1, rnd(gain, decay)), GAIN_MAX));
  }
  return gain_;
}

bool Ain::step(const AdcBeat& in, const AinCfg& cfg, const AinCtl& ctl, const Fade& fade,
               SmpBeat& out) {
  const long k = beat_;

  // stage 7: fade bit, output and power
  bool emitted = false;
  const Stage& last = stage_[5];
  if (last.valid) {
    out = SmpBeat{};
    const uint16_t tag = static_cast<uint16_t>(last.beat);
    out.side.tag = tag;
    out.side.didx = 0;
    out.side.marker = false;
    out.side.fade = tag_in_fade(fade, tag);
    uint32_t power = 0;
    for (unsigned s = 0; s < SMP_PER_BEAT; ++s) {
      out.x[s].re = static_cast<int16_t>(last.lanes[0][s]);
      out.x[s].im = static_cast<int16_t>(last.lanes[1][s]);
      out.y[s].re = static_cast<int16_t>(last.lanes[2][s]);
      out.y[s].im = static_cast<int16_t>(last.lanes[3][s]);
      for (unsigned lane = 0; lane < ADC_LANES; ++lane) {
        power += static_cast<uint32_t>(last.lanes[lane][s] * last.lanes[lane][s]);
      }
    }
    powers_.push_back(Power{last.beat, power});
    emitted = true;
  }

  // stage 6: gain with the register before this cycle's update, history write
  Stage scaled = stage_[4];
  if (scaled.valid) {
    for (auto& lane : scaled.lanes) {
      for (int32_t& sample : lane) {
        sample = static_cast<int32_t>(sat(rnd(int64_t{sample} * gain_, 14), SMP_W));
      }
    }
    if (states_.empty()) states_base_ = scaled.beat;
    states_.push_back(LoopState{average_ >> AVERAGE_FRAC, run_, age_});
    while (states_.size() > HISTORY + 8) {
      states_.pop_front();
      ++states_base_;
    }
  }

  // stage 5 holds the i/q result of stage 4
  const Stage iq_done = stage_[3];

  // stage 4: i/q correction
  Stage iq = stage_[2];
  if (iq.valid) {
    for (unsigned pol = 0; pol < STREAMS; ++pol) {
      for (unsigned s = 0; s < SMP_PER_BEAT; ++s) {
        const int64_t i_value = iq.lanes[2 * pol][s];
        const int64_t q_value = iq.lanes[2 * pol + 1][s];
        const int64_t sum =
            int64_t{cfg.iq_gain[pol]} * q_value + int64_t{cfg.iq_phase[pol]} * i_value;
        iq.lanes[2 * pol + 1][s] = static_cast<int32_t>(sat(rnd(sum, 14), 12));
      }
    }
  }

  // stage 3: dc removal and mean update, stage 2 only forms the lane sums
  Stage corrected = stage_[1];
  if (corrected.valid) {
    const bool skip = ctl.hold || tag_in_fade(fade, static_cast<uint16_t>(corrected.beat));
    for (unsigned lane = 0; lane < ADC_LANES; ++lane) {
      const int64_t mean = mean_[lane];
      int64_t sum = 0;
      for (unsigned s = 0; s < SMP_PER_BEAT; ++s) {
        sum += corrected.lanes[lane][s];
        corrected.lanes[lane][s] =
            static_cast<int32_t>(4 * corrected.lanes[lane][s] - rnd(mean, 14));
      }
      if (!skip) {
        const int64_t difference = wrap(sum * 4096 - mean, 25);
        mean_[lane] = static_cast<int32_t>(wrap(mean + rnd(difference, cfg.dc_shift), 24));
      }
    }
  }
  const Stage summed = stage_[0];

  // stage 1: deskew against the two previous beats
  Stage deskewed;
  deskewed.valid = true;
  deskewed.beat = k;
  for (unsigned lane = 0; lane < ADC_LANES; ++lane) {
    const unsigned delay = std::min<unsigned>(cfg.deskew[lane], 32);
    for (unsigned s = 0; s < SMP_PER_BEAT; ++s) {
      const int index = static_cast<int>(s) - static_cast<int>(delay);
      deskewed.lanes[lane][s] =
          index >= 0 ? in.lane[lane][index] : raw_[lane][2 * SMP_PER_BEAT + index];
    }
    for (unsigned s = 0; s < SMP_PER_BEAT; ++s) raw_[lane][s] = raw_[lane][s + SMP_PER_BEAT];
    for (unsigned s = 0; s < SMP_PER_BEAT; ++s) raw_[lane][s + SMP_PER_BEAT] = in.lane[lane][s];
  }

  stage_[5] = scaled;
  stage_[4] = iq_done;
  stage_[3] = iq;
  stage_[2] = corrected;
  stage_[1] = summed;
  stage_[0] = deskewed;

  // loop registers, G(k-4) from P(k-11), a pending restore replaces the update
  const bool kept_valid = kept_valid_;
  if (restore_pending_) {
    restore_pending_ = false;
    gain_ = restore_state_.gain;
    average_ = restore_state_.gain << AVERAGE_FRAC;
    run_ = restore_state_.run;
    age_ = restore_state_.age;
    kept_ = restore_state_;
    kept_valid_ = true;
    ++restores_;
  } else if (k >= static_cast<long>(POWER_LATENCY)) {
    const Power& power = powers_.front();
    gain_ = update_gain(power.value, cfg, ctl, fade);
  }
  while (!powers_.empty() && powers_.front().beat <= k - static_cast<long>(POWER_LATENCY)) {
    powers_.pop_front();
  }

  if (!fade.active) kept_valid_ = false;

  // restore request on the rise of a fade in effect, from the kept state for a reopened
  // window with the kept onset and from the history otherwise
  const bool in_effect = fade.active && !fade.ended;
  if (cfg.agc_en && in_effect && !previous_effect_) {
    if (kept_valid && kept_onset_ == fade.onset) {
      restore_pending_ = true;
      restore_state_ = kept_;
    } else if (k >= 6) {
      const uint16_t tag_now = static_cast<uint16_t>(k - 5);
      const long delta = static_cast<uint16_t>(tag_now - fade.onset + 1);
      if (delta >= 1 && delta <= std::min<long>(2047, k - 5)) {
        restore_pending_ = true;
        restore_state_ = states_[static_cast<std::size_t>(k - 5 - delta - states_base_)];
        kept_onset_ = fade.onset;
      }
    }
  }
  previous_effect_ = in_effect;

  // status for the cycle after this beat
  status_.power_valid = false;
  if (k >= 10) {
    for (const Power& power : powers_) {
      if (power.beat == k - 10) {
        status_.power_valid = true;
        status_.power = power.value;
        status_.power_tag = static_cast<uint16_t>(power.beat);
      }
    }
  }
  status_.agc_gain = static_cast<uint16_t>(gain_);
  status_.agc_locked = age_ < AGE_MAX && gain_ > GAIN_MIN && gain_ < GAIN_MAX;

  ++beat_;
  return emitted;
}

}  // namespace nsy_model
