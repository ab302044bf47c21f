#include "nsy_model_tr.h"

#include <algorithm>
#include <cmath>

#include "nsy_model_math.h"

namespace nsy_model {

namespace {

constexpr uint64_t HALF = uint64_t{1} << 31;
constexpr unsigned GEAR_COUNT_MASK = (1u << 15) - 1;

}  // namespace

void Tr::reset() {
  raw_.clear();
  raw_count_ = 0;
  pending_ = SmpBeat{};
  beat_ = 0;
  inputs_.clear();
  errors_.clear();
  window_faded_.clear();
  integrator_ = 0;
  gear_kp_ = 0;
  gear_ki_ = 0;
  gear_count_ = 0;
  step_integrator_ = 0;
  phase_ = 0;
  advances_.clear();
  for (auto& stream : history_) stream.fill(Cplx{});
  previous_base15_ = false;
  windows_.clear();
  ted_updates_.clear();
  armed_ = false;
  remaining_ = 0;
  cool_ = false;
  gate_phase_ = 0;
  pend_slip_ = false;
  pend_marker_ = false;
  gated_.clear();
  gated_valid_ = false;
  buffer_.clear();
  fill_ = 0;
  full_ = false;
  long_sum_ = 0;
  long_count_ = 0;
  results_.clear();
  r0_ = Long{};
  r1_ = Long{};
  status_ = TrSts{};
  slip_count_ = 0;
}

Tr::Positions Tr::positions(uint32_t phase, uint64_t advance, uint32_t step_recip) {
  Positions pos;
  const uint64_t eta = (HALF - (phase % HALF)) % HALF;
  pos.count = advance > eta
                  ? static_cast<unsigned>(std::min<uint64_t>(17, ((advance - eta - 1) >> 31) + 1))
                  : 0;
  pos.centre0 = ((static_cast<uint32_t>(phase + eta) >> 31) & 1u) == 0;
  const uint64_t etah = eta >> 13;
  const uint64_t q = etah * step_recip;
  for (unsigned k = 0; k < MAX_OUTPUTS; ++k) {
    const uint64_t p =
        std::min<uint64_t>(((q >> 18) + uint64_t{k} * step_recip) >> 1, (1u << 20) - 1);
    pos.base[k] = static_cast<unsigned>(p >> 16);
    pos.mu[k] = static_cast<uint16_t>(p & 0xffff);
  }
  return pos;
}

int16_t Tr::interpolate(int32_t xm, int32_t x0, int32_t x1, int32_t x2, uint16_t mu) {
  const int64_t d3 = -xm + 3 * x0 - 3 * x1 + x2;
  const int64_t d2 = 3 * xm - 6 * x0 + 3 * x1;
  const int64_t d1 = -2 * xm - 3 * x0 + 6 * x1 - x2;
  const int64_t h3 = rnd(d3 * mu, 16);
  const int64_t h2 = rnd((d2 + h3) * mu, 16);
  const int64_t h1 = rnd((d1 + h2) * mu, 16);
  return static_cast<int16_t>(sat(x0 + rnd(h1 * 10923, 16), SMP_W));
}

int16_t Tr::interpolate_float(int32_t xm, int32_t x0, int32_t x1, int32_t x2, uint16_t mu) {
  const double m = std::ldexp(static_cast<double>(mu), -16);
  const double value = -m * (m - 1.0) * (m - 2.0) / 6.0 * xm + (m + 1.0) * (m - 1.0) * (m - 2.0) / 2.0 * x0 -
                       (m + 1.0) * m * (m - 2.0) / 2.0 * x1 + (m + 1.0) * m * (m - 1.0) / 6.0 * x2;
  return static_cast<int16_t>(sat(std::llround(value), SMP_W));
}

void Tr::gate(std::vector<Slot>& slots, std::vector<Slot>& survivors) {
  const unsigned n = static_cast<unsigned>(slots.size());
  unsigned lo = 0;
  unsigned cnt = 0;
  bool start = false;
  bool done = false;
  if (remaining_ > 0) {
    cnt = std::min(remaining_, n);
    remaining_ -= cnt;
    done = remaining_ == 0;
  } else if (armed_) {
    lo = (16 - gate_phase_) % 16;

    // a drop waits while nsy_fsy marks the preamble zone, unless the fill is high
    if (lo < n && !(defer_ && fill_ <= DEFER_FILL)) {
      cnt = std::min(16u, n - lo);
      remaining_ = 16 - cnt;
      start = true;
      armed_ = false;
      done = remaining_ == 0;
    }
  }
  if (!armed_ && remaining_ == 0 && !start && !done && !cool_ && full_) armed_ = true;
  cool_ = done;
  if (start) ++slip_count_;

  survivors.clear();
  for (unsigned lane = 0; lane < lo && lane < n; ++lane) survivors.push_back(slots[lane]);
  for (unsigned lane = lo + cnt; lane < n; ++lane) survivors.push_back(slots[lane]);
  const unsigned m = n - cnt;
  for (unsigned lane = lo; lane < lo + cnt; ++lane)
    pend_marker_ = pend_marker_ || slots[lane].marker;
  if (done) pend_slip_ = true;
  if (pend_slip_ && m > lo) {
    survivors[lo].slip = true;
    survivors[lo].marker = survivors[lo].marker || pend_marker_;
    pend_slip_ = false;
    pend_marker_ = false;
  }
  gate_phase_ = (gate_phase_ + m) % 16;
}

bool Tr::repack(const std::vector<Slot>& slots, const Fade& fade, T2Beat& out) {
  std::vector<Slot> comb = buffer_;
  comb.insert(comb.end(), slots.begin(), slots.end());
  bool emitted = false;
  if (comb.size() >= T2_PER_BEAT) {
    out = T2Beat{};
    const Slot& first = comb[0];
    out.side.didx = first.didx;
    out.side.sidx = first.sidx;
    out.side.mu = first.mu;
    out.side.tag = first.tag;
    out.side.slip = first.slip;
    out.side.erase = 0;
    bool marker = false;
    bool faded = tag_in_fade(fade, first.tag);
    for (unsigned index = 0; index < T2_PER_BEAT; ++index) {
      out.x[index] = comb[index].x;
      out.y[index] = comb[index].y;
      marker = marker || comb[index].marker;
      faded = faded || comb[index].fade;
    }
    out.side.marker = marker;
    out.side.fade = faded;
    buffer_.assign(comb.begin() + T2_PER_BEAT, comb.end());
    emitted = true;
  } else {
    buffer_ = comb;
  }
  fill_ = static_cast<unsigned>(buffer_.size());
  full_ = fill_ >= FULL_LEVEL;
  return emitted;
}

unsigned Tr::aaf_band(uint32_t step_nominal) {
  return (step_nominal <= 1651910498u ? 1u : 0u) + (step_nominal <= 1385473321u ? 1u : 0u) +
         (step_nominal <= 1209849943u ? 1u : 0u);
}

const std::array<std::array<int32_t, Tr::AAF_HALF + 1>, 4>& Tr::aaf_table() {
  static const std::array<std::array<int32_t, AAF_HALF + 1>, 4> table = {{
      {256, 0, 0, 0, 0},
      {162, 69, -26, -3, 7},
      {150, 74, -19, -10, 8},
      {138, 77, -6, -15, 3},
  }};
  return table;
}

// filtered beat of input beat n-1 from input beats n-2 to n, zero before the first
SmpBeat Tr::filter(const TrCfg& cfg) const {
  const auto& coef = aaf_table()[aaf_band(cfg.step_nominal)];
  const std::size_t size = raw_.size();
  const SmpBeat& now = raw_[size - 1];
  const SmpBeat& centre = raw_[size - 2];
  const SmpBeat* before = size >= 3 ? &raw_[size - 3] : nullptr;
  SmpBeat out = centre;
  for (unsigned stream = 0; stream < STREAMS; ++stream) {
    const auto pick = [&](const SmpBeat& beat) -> const std::array<Cplx, SMP_PER_BEAT>& {
      return stream == 0 ? beat.x : beat.y;
    };
    std::array<Cplx, SMP_PER_BEAT + 2 * AAF_HALF> span{};
    for (unsigned i = 0; i < AAF_HALF; ++i) {
      if (before != nullptr) span[i] = pick(*before)[SMP_PER_BEAT - AAF_HALF + i];
      span[SMP_PER_BEAT + AAF_HALF + i] = pick(now)[i];
    }
    for (unsigned i = 0; i < SMP_PER_BEAT; ++i) span[AAF_HALF + i] = pick(centre)[i];
    auto& target = stream == 0 ? out.x : out.y;
    for (unsigned i = 0; i < SMP_PER_BEAT; ++i) {
      int64_t re = int64_t{coef[0]} * span[AAF_HALF + i].re;
      int64_t im = int64_t{coef[0]} * span[AAF_HALF + i].im;
      for (unsigned k = 1; k <= AAF_HALF; ++k) {
        re += int64_t{coef[k]} * (span[AAF_HALF + i - k].re + span[AAF_HALF + i + k].re);
        im += int64_t{coef[k]} * (span[AAF_HALF + i - k].im + span[AAF_HALF + i + k].im);
      }
      target[i].re = static_cast<int16_t>(sat(rnd(re, 8), SMP_W));
      target[i].im = static_cast<int16_t>(sat(rnd(im, 8), SMP_W));
    }
  }
  return out;
}

bool Tr::step(const SmpBeat& in, Mode mode, const TrCfg& cfg, const TrCtl& ctl, const Fade& fade,
              T2Beat& out) {
  // sp modes drop stream y ahead of the filter
  SmpBeat beat = in;
  if (!mode_dp(mode)) beat.y.fill(Cplx{});
  raw_.push_back(beat);
  while (raw_.size() > 3) raw_.pop_front();
  ++raw_count_;

  // the loop takes the beat filtered on the previous input beat
  bool emitted = false;
  if (raw_count_ >= 3) emitted = core(pending_, cfg, ctl, fade, out);
  if (raw_count_ >= 2) pending_ = filter(cfg);
  return emitted;
}

bool Tr::core(const SmpBeat& in, const TrCfg& cfg, const TrCtl& ctl, const Fade& fade,
              T2Beat& out) {
  const long b = beat_;
  const unsigned lw = std::min<unsigned>(std::max<unsigned>(cfg.lw_shift, 10), 20);
  const uint64_t long_preset = uint64_t{1} << (lw + 3);
  if (b == 0) long_sum_ = long_preset;

  // accept the filtered beat
  Input input;
  input.beat = in;
  input.fade = in.side.fade || tag_in_fade(fade, in.side.tag);
  input.hold = ctl.holdover;
  input.track = ctl.track;
  input.kp_acq = cfg.kp_acq;
  input.ki_acq = cfg.ki_acq;
  input.kp_trk = cfg.kp_trk;
  input.ki_trk = cfg.ki_trk;
  inputs_.push_back(input);
  while (inputs_.size() > LOOP_DELAY + 2) inputs_.pop_front();
  auto input_at = [&](long beat) -> const Input& {
    return inputs_[inputs_.size() - 1 - static_cast<std::size_t>(b - beat)];
  };

  // loop filter with the error of window b-20
  const bool hold1 = b >= 1 && input_at(b - 1).hold;
  const bool hold2 = b >= 2 && input_at(b - 2).hold;
  const bool track1 = b >= 1 && input_at(b - 1).track;

  // error of window b-20
  int64_t error = 0;
  bool error_window_faded = false;
  if (b >= static_cast<long>(LOOP_DELAY)) {
    error = errors_.front();
    errors_.pop_front();
    error_window_faded = window_faded_.front();
    window_faded_.pop_front();
  }

  // gear steps with the shifts, track and holdover of beat b-1
  if (b >= 1) {
    const Input& before = input_at(b - 1);
    const int exponent = std::max(static_cast<int>((gear_ki_ + 1) >> 1) - 2, 0);
    const unsigned dwell = 1u << exponent;
    const auto toward = [](unsigned value, unsigned target, unsigned step) {
      if (value < target) return std::min(value + step, target);
      if (value > target) return value - std::min(value - target, step);
      return value;
    };
    const bool at_target = gear_kp_ == before.kp_trk && gear_ki_ == before.ki_trk;
    if (!before.track) {
      gear_kp_ = before.kp_acq;
      gear_ki_ = before.ki_acq;
      gear_count_ = 0;
    } else if (gear_count_ == dwell) {
      gear_kp_ = toward(gear_kp_, before.kp_trk, 1);
      gear_ki_ = toward(gear_ki_, before.ki_trk, 2);
      gear_count_ = gear_kp_ == before.kp_trk && gear_ki_ == before.ki_trk ? 0 : 1;
    } else if (at_target) {
      gear_count_ = 0;
    } else if (!before.hold && !error_window_faded) {
      gear_count_ = (gear_count_ + 1) & GEAR_COUNT_MASK;
    }
  }
  const unsigned kp = gear_kp_;
  const unsigned ki = gear_ki_;
  const int64_t scaled = error * 65536;
  const int64_t delta = rnd(scaled, ki);
  const int64_t proportional = hold1 ? 0 : sat(rnd(scaled, kp), 30);
  if (hold1 && !hold2) {
    // newest usable long result, r1 before r0, otherwise the integrator holds
    const Long* usable = nullptr;
    for (const Long* candidate : {&r1_, &r0_}) {
      if (usable == nullptr && candidate->valid &&
          !(fade.active && tag_after(candidate->tag, fade.onset))) {
        usable = candidate;
      }
    }
    if (usable != nullptr) {
      integrator_ = static_cast<int32_t>(sat(int64_t{usable->value} - cfg.step_nominal, 26));
      ++loads_;
      if (usable == &r0_) ++older_loads_;
    }
  } else if (!hold1) {
    integrator_ = static_cast<int32_t>(sat(int64_t{integrator_} + delta, 26));
  }
  const int64_t advance_raw =
      16 * int64_t{cfg.step_nominal} + 16 * int64_t{integrator_} + proportional;
  const uint64_t advance = static_cast<uint64_t>(
      std::min<int64_t>(std::max<int64_t>(advance_raw, 0), 17 * int64_t{HALF}));
  advances_.push_back({phase_, advance});
  while (advances_.size() > 2) advances_.pop_front();
  phase_ = static_cast<uint32_t>(phase_ + advance);

  // long window on A(b)
  const bool qualifies = track1 && !hold1 && !error_window_faded;
  if (!qualifies) {
    long_sum_ = long_preset;
    long_count_ = 0;
  } else {
    long_sum_ += advance;
    ++long_count_;
    if (long_count_ == (uint64_t{1} << lw)) {
      Result result;
      result.shift_beat = b + 3;
      result.value = static_cast<uint32_t>(long_sum_ >> (lw + 4));
      result.tag = input_at(b - 19).beat.side.tag;
      results_.push_back(result);
      long_sum_ = long_preset;
      long_count_ = 0;
    }
  }
  while (!results_.empty() && results_.front().shift_beat <= b) {
    r0_ = r1_;
    r1_ = Long{true, results_.front().value, results_.front().tag};
    results_.pop_front();
  }

  // window b-1: positions, interpolation, detector
  if (b >= 1) {
    const long w = b - 1;
    const Input& first = input_at(w);
    const Input& second = input_at(w + 1);
    const auto& theta_advance = advances_.front();
    const Positions pos = positions(theta_advance.first, theta_advance.second, cfg.step_recip);
    max_outputs_ = std::max(max_outputs_, pos.count);

    std::array<Cplx, 32> wx{};
    std::array<Cplx, 32> wy{};
    for (unsigned s = 0; s < SMP_PER_BEAT; ++s) {
      wx[s] = first.beat.x[s];
      wy[s] = first.beat.y[s];
      wx[16 + s] = second.beat.x[s];
      wy[16 + s] = second.beat.y[s];
    }

    std::vector<Slot> slots;
    bool base15_seen = false;
    for (unsigned k = 0; k < pos.count; ++k) {
      const unsigned base = pos.base[k];
      const uint16_t mu = pos.mu[k];
      Slot slot;
      slot.x.re = (float_form_ ? interpolate_float : interpolate)(wx[base].re, wx[base + 1].re, wx[base + 2].re,
                                                              wx[base + 3].re, mu);
      slot.x.im = (float_form_ ? interpolate_float : interpolate)(wx[base].im, wx[base + 1].im, wx[base + 2].im,
                                                              wx[base + 3].im, mu);
      slot.y.re = (float_form_ ? interpolate_float : interpolate)(wy[base].re, wy[base + 1].re, wy[base + 2].re,
                                                              wy[base + 3].re, mu);
      slot.y.im = (float_form_ ? interpolate_float : interpolate)(wy[base].im, wy[base + 1].im, wy[base + 2].im,
                                                              wy[base + 3].im, mu);
      slot.centre = pos.centre0 ? (k % 2 == 0) : (k % 2 == 1);
      const Input& holder = base == 15 ? second : first;
      slot.didx = holder.beat.side.didx;
      slot.tag = holder.beat.side.tag;
      slot.sidx = static_cast<uint8_t>((base + 1) % 16);
      slot.mu = mu;
      slot.fade = holder.fade;
      if (k == 0 && base <= 14 && first.beat.side.marker && !previous_base15_) slot.marker = true;
      if (base == 15 && !base15_seen && second.beat.side.marker) slot.marker = true;
      if (base == 15) base15_seen = true;
      slots.push_back(slot);
    }
    previous_base15_ = base15_seen;

    // gardner error over the symbol centres of both streams
    int64_t sum = 0;
    for (unsigned stream = 0; stream < STREAMS; ++stream) {
      std::vector<Cplx> sequence = {history_[stream][1], history_[stream][0]};
      for (const Slot& slot : slots) sequence.push_back(stream == 0 ? slot.x : slot.y);
      for (unsigned k = 0; k < slots.size(); ++k) {
        if (!slots[k].centre) continue;
        const Cplx& now = sequence[k + 2];
        const Cplx& middle = sequence[k + 1];
        const Cplx& before = sequence[k];
        sum +=
            (int64_t{now.re} - before.re) * middle.re + (int64_t{now.im} - before.im) * middle.im;
      }
      history_[stream][0] = sequence[sequence.size() - 1];
      history_[stream][1] = sequence[sequence.size() - 2];
    }
    const bool faded = first.fade || second.fade;
    const int64_t window_error = faded ? 0 : wrap(sum, 27);
    errors_.push_back(window_error);
    window_faded_.push_back(faded);
    if (!faded) ted_updates_.push_back({w + 19, window_error});
    windows_.push_back(slots);
  }

  // slip gate on window b-14 with the fill after the previous beat
  std::vector<Slot> survivors;
  bool survivors_valid = false;
  if (b >= static_cast<long>(GATE_DELAY)) {
    std::vector<Slot> slots = windows_.front();
    windows_.pop_front();
    gate(slots, survivors);
    survivors_valid = true;
  }

  // repacker on the gate output of the previous beat
  bool emitted = false;
  if (gated_valid_) emitted = repack(gated_, fade, out);
  gated_ = survivors;
  gated_valid_ = survivors_valid;

  // status
  while (!ted_updates_.empty() && ted_updates_.front().first <= b) {
    if (ted_updates_.front().first == b) {
      const int64_t magnitude = ted_updates_.front().second < 0 ? -ted_updates_.front().second
                                                                : ted_updates_.front().second;
      const int64_t v = std::min<int64_t>(magnitude >> 10, 65535);
      status_.ted_power = static_cast<uint16_t>(status_.ted_power + rnd(v - status_.ted_power, 4));
    }
    ted_updates_.pop_front();
  }
  // the step register follows the advance register, one beat behind the integrator
  status_.step = static_cast<uint32_t>(cfg.step_nominal + static_cast<uint32_t>(step_integrator_));
  step_integrator_ = integrator_;
  status_.step_long = r1_.value;
  status_.step_long_valid = r1_.valid;
  status_.slip = emitted && out.side.slip;
  status_.slip_count = slip_count_;
  status_.full = full_;

  ++beat_;
  return emitted;
}

}  // namespace nsy_model
