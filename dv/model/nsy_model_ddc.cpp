#include "nsy_model_ddc.h"

#include <algorithm>
#include <cmath>
#include <limits>

#include "nsy_model_math.h"

namespace nsy_model {

namespace {

const std::array<int32_t, 257>& quarter_table() {
  static const std::array<int32_t, 257> table = [] {
    std::array<int32_t, 257> values{};
    const double pi = 3.14159265358979323846;
    for (unsigned index = 0; index <= 256; ++index) {
      values[index] =
          static_cast<int32_t>(std::lround(2047.0 * std::sin(2.0 * pi * index / 1024.0)));
    }
    return values;
  }();
  return table;
}

int32_t halfband_rail(const std::array<int32_t, 15>& x) {
  // x[0] is input 2m-13 and x[14] is input 2m+1, the centre x[7] is input 2m-6
  int64_t sum = int64_t{Ddc::CENTRE} * x[7];
  for (unsigned u = 1; u <= 4; ++u) {
    const unsigned distance = 2 * u - 1;
    sum += int64_t{Ddc::COEF[u - 1]} * (int64_t{x[7 - distance]} + x[7 + distance]);
  }
  return static_cast<int32_t>(sat(rnd(sum, 15), 14));
}

}  // namespace

constexpr std::array<int32_t, 4> Ddc::COEF;

Ddc::Ddc() { reset(); }

int32_t Ddc::sine(unsigned phase) {
  const auto& table = quarter_table();
  const unsigned quadrant = (phase >> 8) & 3;
  const unsigned index = phase & 255;
  switch (quadrant) {
    case 0:
      return table[index];
    case 1:
      return table[256 - index];
    case 2:
      return -table[index];
    default:
      return -table[256 - index];
  }
}

unsigned Ddc::phase_index(uint32_t theta) {
  return static_cast<unsigned>(((uint64_t{theta} + (uint64_t{1} << 21)) >> 22) & 1023);
}

void Ddc::reset() {
  freq_ = 0;
  flush();
}

void Ddc::flush() {
  phase_ = 0;
  beat_ = 0;
  for (Halfband& stage : stages_) stage = Halfband{};
  gear_count_ = 0;
  gear_beat_ = SmpBeat{};
  start_beat_ = 0;
  previous_start_ = -1;
  loads_.clear();
  pending_.clear();
  levels_.clear();
  levels_.push_back({std::numeric_limits<long>::min(), LEVEL_UNITY});
  status_ = DdcSts{};
  status_.freq = freq_;
}

bool Ddc::Halfband::push(const Pair& in, Pair& out) {
  for (unsigned index = 0; index + 1 < HALFBAND_TAPS; ++index) history[index] = history[index + 1];
  history[HALFBAND_TAPS - 1] = in;
  ++count;
  if (count % 2 != 0) return false;
  std::array<int32_t, 15> rail{};
  for (unsigned index = 0; index < HALFBAND_TAPS; ++index) rail[index] = history[index].x_re;
  out.x_re = halfband_rail(rail);
  for (unsigned index = 0; index < HALFBAND_TAPS; ++index) rail[index] = history[index].x_im;
  out.x_im = halfband_rail(rail);
  for (unsigned index = 0; index < HALFBAND_TAPS; ++index) rail[index] = history[index].y_re;
  out.y_re = halfband_rail(rail);
  for (unsigned index = 0; index < HALFBAND_TAPS; ++index) rail[index] = history[index].y_im;
  out.y_im = halfband_rail(rail);
  return true;
}

void Ddc::gearbox(const Pair& sample, unsigned n, uint16_t tag) {
  const unsigned slot = static_cast<unsigned>(gear_count_ % SMP_PER_BEAT);
  if (slot == 0) {
    gear_beat_ = SmpBeat{};
    start_beat_ = beat_;
    gear_beat_.side.tag = tag;
    gear_beat_.side.didx = static_cast<uint8_t>(gear_count_ / SMP_PER_BEAT);
    // a load applying from beat k+1 marks the beat with b(j-1) < k+1 <= b(j)
    bool marker = false;
    while (!loads_.empty() && loads_.front() <= start_beat_) {
      if (loads_.front() > previous_start_) marker = true;
      loads_.pop_front();
    }
    gear_beat_.side.marker = marker;
    previous_start_ = start_beat_;
  }
  gear_raw_[slot] = sample;
  gear_formed_[slot] = beat_;
  ++gear_count_;
  if (slot == SMP_PER_BEAT - 1) {
    Pending pending;
    pending.emit_beat = beat_ + 6 + 4 * static_cast<long>(n);
    pending.status_beat = beat_ + 9 + 4 * static_cast<long>(n);
    pending.last_beat = beat_;
    pending.beat = gear_beat_;
    pending.raw = gear_raw_;
    pending.formed = gear_formed_;
    pending_.push_back(pending);
  }
}

void Ddc::scale(Pending& pending, unsigned n, bool faded) {
  const unsigned shift = 14 - n / 2;

  // gain of each sample from the newest output beat that applies to its input beat
  while (levels_.size() > 1 && levels_[1].from <= pending.formed[0]) levels_.pop_front();
  uint32_t power = 0;
  uint32_t log_power = 0;
  for (unsigned s = 0; s < SMP_PER_BEAT; ++s) {
    uint32_t gain = levels_.front().value;
    for (const Level& level : levels_)
      if (level.from <= pending.formed[s]) gain = level.value;
    const Pair& z = pending.raw[s];
    Cplx& x = pending.beat.x[s];
    Cplx& y = pending.beat.y[s];
    x.re = static_cast<int16_t>(sat(rnd(int64_t{z.x_re} * gain, shift), SMP_W));
    x.im = static_cast<int16_t>(sat(rnd(int64_t{z.x_im} * gain, shift), SMP_W));
    y.re = static_cast<int16_t>(sat(rnd(int64_t{z.y_re} * gain, shift), SMP_W));
    y.im = static_cast<int16_t>(sat(rnd(int64_t{z.y_im} * gain, shift), SMP_W));
    power += static_cast<uint32_t>(x.re * x.re + x.im * x.im + y.re * y.re + y.im * y.im);

    // the beat log reports the power ahead of the limiter
    const unsigned log_shift = 3 - n / 2;
    for (int32_t rail : {z.x_re, z.x_im, z.y_re, z.y_im}) {
      const int64_t value = sat(rnd(rail, log_shift), SMP_W);
      log_power += static_cast<uint32_t>(value * value);
    }
  }
  pending.power = log_power;

  // limiter update from this beat, held at unity without decimation and on faded beats
  if (n == 0) return;
  uint32_t level = levels_.back().value;
  if (!faded && power > LEVEL_TARGET) level = std::max(level - std::max<uint32_t>(1, level >> 6), LEVEL_MIN);
  if (!faded && power < LEVEL_TARGET) level = std::min(level + std::max<uint32_t>(1, level >> 9), LEVEL_UNITY);
  levels_.push_back({pending.last_beat + 6, level});
}

bool Ddc::step(const SmpBeat& in, const DdcCfg& cfg, const DdcCtl& ctl, const Fade& fade,
               SmpBeat& out) {
  const unsigned n = std::min<unsigned>(cfg.dec_log2, 6);
  const uint32_t freq = freq_;

  // mixer and halfband chain, sample by sample
  for (unsigned s = 0; s < SMP_PER_BEAT; ++s) {
    const uint32_t theta = phase_ + s * freq;
    const unsigned p = phase_index(theta);
    const int64_t c = cosine(p);
    const int64_t sn = sine(p);
    Pair mixed;
    if (float_form_) {
      const double angle = 2.0 * M_PI * std::ldexp(static_cast<double>(theta), -32);
      const double cf = 2047.0 * std::cos(angle) / 256.0;
      const double sf = 2047.0 * std::sin(angle) / 256.0;
      const auto mix = [](double value) { return static_cast<int32_t>(sat(std::llround(value), 14)); };
      mixed.x_re = mix(in.x[s].re * cf + in.x[s].im * sf);
      mixed.x_im = mix(in.x[s].im * cf - in.x[s].re * sf);
      mixed.y_re = mix(in.y[s].re * cf + in.y[s].im * sf);
      mixed.y_im = mix(in.y[s].im * cf - in.y[s].re * sf);
    } else {
    mixed.x_re = static_cast<int32_t>(sat(rnd(in.x[s].re * c + in.x[s].im * sn, 8), 14));
    mixed.x_im = static_cast<int32_t>(sat(rnd(in.x[s].im * c - in.x[s].re * sn, 8), 14));
    mixed.y_re = static_cast<int32_t>(sat(rnd(in.y[s].re * c + in.y[s].im * sn, 8), 14));
    mixed.y_im = static_cast<int32_t>(sat(rnd(in.y[s].im * c - in.y[s].re * sn, 8), 14));
    }

    Pair sample = mixed;
    bool present = true;
    for (unsigned stage = 0; stage < n && present; ++stage) {
      Pair next;
      present = stages_[stage].push(sample, next);
      sample = next;
    }
    if (present) gearbox(sample, n, in.side.tag);
  }
  phase_ += SMP_PER_BEAT * freq;

  // a new frequency applies from the next beat
  if (ctl.freq_load) {
    freq_ = ctl.freq;
    loads_.push_back(beat_ + 1);
  }

  bool emitted = false;
  for (Pending& pending : pending_) {
    if (pending.emit_beat == beat_) {
      const bool faded = tag_in_fade(fade, pending.beat.side.tag);
      scale(pending, n, faded);
      out = pending.beat;
      out.side.fade = faded;
      emitted = true;
    }
  }

  status_.beat_valid = false;
  for (const Pending& pending : pending_) {
    if (pending.status_beat == beat_) {
      status_.beat_valid = true;
      status_.beat_didx = pending.beat.side.didx;
      status_.beat_tag = pending.beat.side.tag;
      status_.beat_power = pending.power;
    }
  }
  while (!pending_.empty() && pending_.front().status_beat <= beat_ &&
         pending_.front().emit_beat <= beat_) {
    pending_.pop_front();
  }
  status_.freq = freq_;

  ++beat_;
  return emitted;
}

}  // namespace nsy_model
