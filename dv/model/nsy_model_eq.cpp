#include "nsy_model_eq.h"

#include <algorithm>
#include <cmath>

#include "nsy_model_math.h"

namespace nsy_model {

namespace {

int64_t coefficient(int32_t acc) { return shr(acc, Eq::COEF_SHIFT); }

// quadrant table of the nsy_cfe chapter on the 257-entry sine table of amplitude 2047
const std::array<int32_t, 257>& sine() {
  static const std::array<int32_t, 257> table = [] {
    std::array<int32_t, 257> values{};
    for (unsigned i = 0; i <= 256; ++i)
      values[i] = static_cast<int32_t>(std::floor(2047.0 * std::sin(3.14159265358979323846 * i / 512.0) + 0.5));
    return values;
  }();
  return table;
}

void turn(unsigned p, int64_t& c, int64_t& s) {
  const std::array<int32_t, 257>& table = sine();
  const unsigned i = p & 255u;
  switch ((p >> 8) & 3u) {
    case 0:
      c = table[256 - i];
      s = table[i];
      break;
    case 1:
      c = -table[i];
      s = table[256 - i];
      break;
    case 2:
      c = -table[256 - i];
      s = -table[i];
      break;
    default:
      c = table[i];
      s = -table[256 - i];
      break;
  }
}

// step offset from the SNR estimate, 8 fraction bits
unsigned snr_offset(uint16_t snr) {
  if (snr >= 4096) return 0;
  if (snr >= 2048) return 1;
  if (snr >= 1024) return 2;
  if (snr >= 512) return 3;
  return 4;
}

}  // namespace

void Eq::reset() {
  flush();
  request_previous_ = false;
}

void Eq::flush() {
  for (auto& filter : taps_) filter.fill(Acc{});
  taps_[HXX][3].re = UNITY;
  taps_[HYY][3].re = UNITY;
  beat_ = 0;
  for (auto& beat : x_history_) beat.fill(Cplx{});
  for (auto& beat : y_history_) beat.fill(Cplx{});
  flags_.clear();
  updates_.clear();
  samples_.clear();
  windows_.clear();
  a_prev_.fill(Cplx{});
  b_prev_.fill(Cplx{});
  map_ = EqMap{};
  request_pending_ = false;
  request_remaining_ = 0;
  accepted_history_.clear();
  dispersion_ = 0;
  dispersion_count_ = 0;
  hold_ = 0;
  dd_windows_.clear();
  cfe_pulses_.clear();
  cpe_pulses_.clear();
  cfe_count_ = 0;
  cpe_count_ = 0;
  status_events_.clear();
  window_records_.clear();
  adaptations_.clear();
  psi_ = {};
  drift_ = {};
  dd_active_ = false;
  dd_step_ = 0;
}

void Eq::add_status(const StatusEvent& event) {
  auto at = status_events_.end();
  while (at != status_events_.begin() && std::prev(at)->beat > event.beat) --at;
  status_events_.insert(at, event);
}

void Eq::queue_update(const Update& update) {
  auto at = updates_.end();
  while (at != updates_.begin() && std::prev(at)->apply_beat > update.apply_beat) --at;
  updates_.insert(at, update);
}

Eq::Update Eq::gradient_update(long j, bool dp, unsigned lane, unsigned step, const std::array<Cplx, WINDOW>& wx,
                               const std::array<Cplx, WINDOW>& wy, const int64_t (&er)[2],
                               const int64_t (&ei)[2]) const {
  Update update;
  update.apply_beat = j + UPDATE_DELAY;
  update.x_row = true;
  update.y_row = dp;
  for (unsigned filter = 0; filter < FILTERS; ++filter) {
    const unsigned row = filter / 2;
    const bool from_y = (filter % 2) != 0;
    if (!dp && filter != HXX) continue;
    for (unsigned tap = 0; tap < TAPS; ++tap) {
      const Cplx& w = from_y ? wy[2 * lane + tap] : wx[2 * lane + tap];
      const int64_t gr = er[row] * w.re + ei[row] * w.im;
      const int64_t gi = ei[row] * w.re - er[row] * w.im;
      update.delta[filter][tap].re = static_cast<int32_t>(rnd(gr, step));
      update.delta[filter][tap].im = static_cast<int32_t>(rnd(gi, step));
    }
  }
  return update;
}

// decision on y turned back by its carrier phase, error formed in the frame of y
void Eq::finish_dd(DdWindow& window) {
  const bool exists = window.exists && window.cfe_found;
  add_status({window.j + static_cast<long>(STATUS_DELAY), exists, true, static_cast<uint8_t>(window.step)});
  if (!exists) return;
  ++dd_updates_;

  Adaptation adaptation;
  adaptation.beat = window.j + static_cast<long>(STATUS_DELAY);
  adaptation.dp = window.dp;
  adaptation.qpsk = window.qpsk;
  int64_t er[2] = {0, 0};
  int64_t ei[2] = {0, 0};
  for (unsigned row = 0; row < (window.dp ? 2u : 1u); ++row) {
    const uint32_t theta =
        (uint32_t{window.cfe_phase} + (120u + window.position[row]) * uint32_t{window.cfe_step} + (psi_[row] >> 8)) &
        0xffffu;
    const unsigned p = ((theta + 32u) & 0xffffu) >> 6;
    int64_t c = 0;
    int64_t s = 0;
    turn(p, c, s);
    const Cplx& y = window.y[row];
    const int64_t zr = y.re * c + y.im * s;
    const int64_t zi = y.im * c - y.re * s;
    int64_t u = 0;
    int64_t v = 0;
    turn(window.qpsk ? ((p + 128u) & 1023u) : p, u, v);
    const int64_t ar = rnd(u, 3);
    const int64_t ai = rnd(v, 3);
    int64_t pr = ar;
    int64_t pi = ai;
    if (!window.qpsk) {
      if (zr < 0) {
        pr = -ar;
        pi = -ai;
      }
    } else if (zr < 0 && zi >= 0) {
      pr = -ai;
      pi = ar;
    } else if (zr < 0 && zi < 0) {
      pr = -ar;
      pi = -ai;
    } else if (zr >= 0 && zi < 0) {
      pr = ai;
      pi = -ar;
    }
    er[row] = 8 * (pr - y.re);
    ei[row] = 8 * (pi - y.im);
    adaptation.zr[row] = zr;
    adaptation.zi[row] = zi;
  }
  adaptations_.push_back(adaptation);
  queue_update(gradient_update(window.j, window.dp, window.lane, window.step, window.wx, window.wy, er, ei));
}

// residual phase of each row: loaded from the cpe pulse of window j-33 with beat j+4
// outside the DD setting, adapted with beat j+7 from the DD rotation products
void Eq::track_phase() {
  bool loaded = false;
  while (!window_records_.empty() && window_records_.front().j + 4 <= beat_) {
    const WindowRecord record = window_records_.front();
    window_records_.pop_front();
    if (record.j + 4 != beat_ || record.dd || record.j < static_cast<long>(CPE_AGE)) continue;
    for (const Pulse& pulse : cpe_pulses_) {
      if (pulse.index != record.j - static_cast<long>(CPE_AGE)) continue;
      for (unsigned row = 0; row < STREAMS; ++row) {
        psi_[row] = static_cast<uint32_t>(pulse.streams[record.stream[row]]) << 8;
        drift_[row] = 0;
      }
      loaded = true;
    }
  }

  while (!adaptations_.empty() && adaptations_.front().beat <= beat_) {
    const Adaptation adaptation = adaptations_.front();
    adaptations_.pop_front();
    if (adaptation.beat != beat_ || loaded) continue;
    for (unsigned row = 0; row < (adaptation.dp ? 2u : 1u); ++row) {
      const int64_t zr = adaptation.zr[row];
      const int64_t zi = adaptation.zi[row];
      int64_t q = zr >= 0 ? zi : -zi;
      if (adaptation.qpsk) q -= zi >= 0 ? zr : -zr;
      const int64_t u = rnd(q, 1);
      const int64_t drift = drift_[row];
      psi_[row] = static_cast<uint32_t>((int64_t{psi_[row]} + u + drift) & ((int64_t{1} << PHASE_W) - 1));
      drift_[row] = static_cast<int32_t>(wrap(drift + rnd(u, 6), PHASE_W));
    }
  }
}

void Eq::phase_cycle(const EqPhaseIn& phase, bool flushed) {
  if (flushed) return;
  if (phase.cfe_valid) {
    cfe_pulses_.push_back({cfe_count_++, phase.cfe_phase, phase.cfe_step, {}});
    if (cfe_pulses_.size() > PULSES_KEPT) cfe_pulses_.pop_front();
  }
  if (phase.cpe_valid) {
    cpe_pulses_.push_back({cpe_count_++, 0, 0, phase.cpe_phase});
    if (cpe_pulses_.size() > PULSES_KEPT) cpe_pulses_.pop_front();
  }
}

void Eq::apply_updates(const EqCtl& ctl) {
  const std::array<Acc, TAPS> x_before = taps_[HXX];
  const std::array<Acc, TAPS> xy_before = taps_[HXY];

  while (!updates_.empty() && updates_.front().apply_beat <= beat_) {
    const Update update = updates_.front();
    updates_.pop_front();
    if (update.apply_beat != beat_ || ctl.freeze) continue;
    for (unsigned filter = 0; filter < FILTERS; ++filter) {
      const bool x_filter = filter == HXX || filter == HXY;
      if (x_filter ? !update.x_row : !update.y_row) continue;
      if (!x_filter && ctl.ortho) continue;
      for (unsigned tap = 0; tap < TAPS; ++tap) {
        Acc& acc = taps_[filter][tap];
        const int64_t re = int64_t{acc.re} + update.delta[filter][tap].re;
        const int64_t im = int64_t{acc.im} + update.delta[filter][tap].im;
        acc.re = static_cast<int32_t>(sat(re, ACC_W));
        acc.im = static_cast<int32_t>(sat(im, ACC_W));
        if (acc.re != re || acc.im != im) ++saturations_;
      }
    }
  }

  // reload from the x row as it was before this beat
  if (ctl.ortho) {
    for (unsigned tap = 0; tap < TAPS; ++tap) {
      const Acc& xx = x_before[TAPS - 1 - tap];
      const Acc& xy = xy_before[TAPS - 1 - tap];
      taps_[HYY][tap] = Acc{xx.re, -xx.im};
      taps_[HYX][tap] = Acc{-xy.re, xy.im};
    }
  }
}

Eq::Window Eq::compute_window(const std::array<Cplx, WINDOW>& wx,
                              const std::array<Cplx, WINDOW>& wy, bool dp) const {
  Window window;
  window.dp = dp;
  for (unsigned k = 0; k < SYM_PER_BEAT; ++k) {
    int64_t sx_re = 0;
    int64_t sx_im = 0;
    int64_t sy_re = 0;
    int64_t sy_im = 0;
    for (unsigned tap = 0; tap < TAPS; ++tap) {
      const Cplx& x = wx[2 * k + tap];
      const Cplx& y = wy[2 * k + tap];
      const int64_t xx_re = coefficient(taps_[HXX][tap].re);
      const int64_t xx_im = coefficient(taps_[HXX][tap].im);
      sx_re += xx_re * x.re - xx_im * x.im;
      sx_im += xx_re * x.im + xx_im * x.re;
      if (!dp) continue;
      const int64_t xy_re = coefficient(taps_[HXY][tap].re);
      const int64_t xy_im = coefficient(taps_[HXY][tap].im);
      const int64_t yx_re = coefficient(taps_[HYX][tap].re);
      const int64_t yx_im = coefficient(taps_[HYX][tap].im);
      const int64_t yy_re = coefficient(taps_[HYY][tap].re);
      const int64_t yy_im = coefficient(taps_[HYY][tap].im);
      sx_re += xy_re * y.re - xy_im * y.im;
      sx_im += xy_re * y.im + xy_im * y.re;
      sy_re += yx_re * x.re - yx_im * x.im + yy_re * y.re - yy_im * y.im;
      sy_im += yx_re * x.im + yx_im * x.re + yy_re * y.im + yy_im * y.re;
    }
    window.a[k].re = static_cast<int16_t>(sat(rnd(sx_re, SUM_SHIFT), SYM_W));
    window.a[k].im = static_cast<int16_t>(sat(rnd(sx_im, SUM_SHIFT), SYM_W));
    if (dp) {
      window.b[k].re = static_cast<int16_t>(sat(rnd(sy_re, SUM_SHIFT), SYM_W));
      window.b[k].im = static_cast<int16_t>(sat(rnd(sy_im, SUM_SHIFT), SYM_W));
    }
  }
  return window;
}

bool Eq::step(const T2Beat& in, Mode mode, const EqCfg& cfg, const EqCtl& ctl, const Fade& fade,
              SymBeat& out) {
  const bool dp = mode_dp(mode);

  // fade flag and sample history
  Flags flags;
  flags.fade = in.side.fade || tag_in_fade(fade, in.side.tag);
  flags.slip = in.side.slip;
  flags.side = in.side;
  flags_.push_back(flags);
  while (flags_.size() > OUTPUT_LATENCY + 2) flags_.pop_front();

  x_history_[2] = x_history_[1];
  x_history_[1] = x_history_[0];
  x_history_[0] = in.x;
  if (dp) {
    y_history_[2] = y_history_[1];
    y_history_[1] = y_history_[0];
    y_history_[0] = in.y;
  }

  // pending update and orthogonal reload
  apply_updates(ctl);

  // carrier phase lookups, cfe pulse j-15 with beat j+3 and cpe pulse j-33 with beat j+4
  for (DdWindow& window : dd_windows_) {
    if (window.j + 3 != beat_ || window.j < static_cast<long>(CFE_AGE)) continue;
    for (const Pulse& pulse : cfe_pulses_) {
      if (pulse.index != window.j - static_cast<long>(CFE_AGE)) continue;
      window.cfe_found = true;
      window.cfe_phase = pulse.phase;
      window.cfe_step = pulse.step;
    }
  }
  while (!dd_windows_.empty() && dd_windows_.front().j + 4 <= beat_) {
    DdWindow window = dd_windows_.front();
    dd_windows_.pop_front();
    finish_dd(window);
  }
  track_phase();

  // window n-1
  if (beat_ >= 1) {
    const long j = beat_ - 1;
    std::array<Cplx, WINDOW> wx{};
    std::array<Cplx, WINDOW> wy{};
    for (unsigned index = 0; index < 3; ++index) {
      wx[index] = x_history_[2][13 + index];
      wy[index] = y_history_[2][13 + index];
    }
    for (unsigned index = 0; index < 2; ++index) {
      wx[19 + index] = x_history_[0][index];
      wy[19 + index] = y_history_[0][index];
    }
    for (unsigned index = 0; index < T2_PER_BEAT; ++index) {
      wx[3 + index] = x_history_[1][index];
      wy[3 + index] = y_history_[1][index];
    }
    const Window window = compute_window(wx, wy, dp);
    windows_.push_back(window);

    const Flags& beat_j = flags_[flags_.size() - 2];
    const bool clean = !beat_j.fade && !beat_j.slip && !flags.fade && !flags.slip;
    const bool selected = (j & ((1L << (cfg.cma_decim & 15u)) - 1)) == 0;
    const unsigned lane = cfg.cma_lane & 7u;

    // DD hold, loaded by a marker, slip, fade or an applied map change on this beat
    const bool map_now = request_pending_ && request_remaining_ == 1;
    const bool hold_load = in.side.marker || flags.slip || flags.fade || map_now;
    const bool held = hold_ != 0 || hold_load;
    hold_ = hold_load ? HOLD_LOAD : (hold_ > 0 ? hold_ - 1 : 0);

    // acquisition setting wins when both enables are high
    const bool adapt = ctl.cma_en || ctl.dd_en;
    const bool dd = !ctl.cma_en && ctl.dd_en;
    const unsigned step =
        ctl.cma_en ? (cfg.cma_step & 31u) : std::min((cfg.dd_step & 31u) + snr_offset(snr_), 31u);
    const unsigned decim = (ctl.cma_en ? cfg.cma_decim : cfg.dd_decim) & 15u;
    const bool selected_update = (j & ((1L << decim) - 1)) == 0;

    // cma error per row from lane L
    int64_t d_row[2] = {0, 0};
    int64_t er_row[2] = {0, 0};
    int64_t ei_row[2] = {0, 0};
    for (unsigned row = 0; row < (dp ? 2u : 1u); ++row) {
      const Cplx& y = row == 0 ? window.a[lane] : window.b[lane];
      const int64_t d = shr(R2 + 32 - (int64_t{y.re} * y.re + int64_t{y.im} * y.im), 6);
      d_row[row] = d;
      er_row[row] = rnd(y.re * d, 8);
      ei_row[row] = rnd(y.im * d, 8);
    }

    WindowRecord record;
    record.j = j;
    record.dd = dd;
    if (dp) record.stream = {map_.swap ? 1u : 0u, map_.swap ? 0u : 1u};
    window_records_.push_back(record);

    if (selected_update && adapt && !dd) {
      if (clean) queue_update(gradient_update(j, dp, lane, step, wx, wy, er_row, ei_row));
      add_status({j + static_cast<long>(STATUS_DELAY), false, false, 0});
    } else if (selected_update && dd) {
      DdWindow pending;
      pending.j = j;
      pending.dp = dp;
      pending.qpsk = mode_qpsk(mode);
      pending.lane = lane;
      pending.step = step;
      pending.exists = clean && !held;
      pending.y = {window.a[lane], window.b[lane]};
      const unsigned dx = std::min<unsigned>(map_.delay_x, 2);
      const unsigned dy = std::min<unsigned>(map_.delay_y, 2);
      if (dp) {
        pending.stream = {map_.swap ? 1u : 0u, map_.swap ? 0u : 1u};
        pending.position = {lane + (map_.swap ? dy : dx), lane + (map_.swap ? dx : dy)};
      } else {
        pending.stream = {0u, 0u};
        pending.position = {lane, lane};
      }
      pending.wx = wx;
      pending.wy = wy;
      dd_windows_.push_back(pending);
    }

    // dispersion sample for beat j+9
    if (selected && clean) {
      uint32_t p[2];
      for (unsigned row = 0; row < 2; ++row) {
        p[row] = static_cast<uint32_t>(std::min<int64_t>(rnd(d_row[row] * d_row[row], 8), 65535));
      }
      Sample sample;
      sample.apply_beat = j + DISPERSION_DELAY;
      sample.value = dp ? static_cast<uint32_t>(rnd(int64_t{p[0]} + p[1], 1)) : p[0];
      samples_.push_back(sample);
    }
  }

  // dispersion state
  while (!samples_.empty() && samples_.front().apply_beat <= beat_) {
    const Sample sample = samples_.front();
    samples_.pop_front();
    if (sample.apply_beat != beat_) continue;
    const int64_t state = dispersion_;
    dispersion_ = static_cast<uint32_t>(mask_bits(state - rnd(state, 6) + sample.value, 22));
    if (dispersion_count_ < 256) ++dispersion_count_;
  }

  // a pending map request applies from its fifth beat
  if (request_pending_ && --request_remaining_ == 0) {
    map_ = request_;
    request_pending_ = false;
  }

  // stream map on window n-6
  bool emitted = false;
  if (beat_ >= static_cast<long>(OUTPUT_LATENCY)) {
    const Window window = windows_.front();
    windows_.pop_front();
    const Flags& source = flags_[flags_.size() - 1 - OUTPUT_LATENCY];

    std::array<Cplx, SYM_PER_BEAT + 2> ext_a{};
    std::array<Cplx, SYM_PER_BEAT + 2> ext_b{};
    ext_a[0] = a_prev_[0];
    ext_a[1] = a_prev_[1];
    ext_b[0] = b_prev_[0];
    ext_b[1] = b_prev_[1];
    for (unsigned k = 0; k < SYM_PER_BEAT; ++k) {
      ext_a[k + 2] = window.a[k];
      ext_b[k + 2] = window.b[k];
    }

    out = SymBeat{};
    out.side = source.side;
    out.side.fade = source.fade;
    if (window.dp) {
      const unsigned dx = std::min<unsigned>(map_.delay_x, 2);
      const unsigned dy = std::min<unsigned>(map_.delay_y, 2);
      const auto& to_x = map_.swap ? ext_b : ext_a;
      const auto& to_y = map_.swap ? ext_a : ext_b;
      for (unsigned k = 0; k < SYM_PER_BEAT; ++k) {
        out.x[k] = to_x[k + 2 - dx];
        out.y[k] = to_y[k + 2 - dy];
      }
    } else {
      for (unsigned k = 0; k < SYM_PER_BEAT; ++k) out.x[k] = window.a[k];
    }
    a_prev_ = {window.a[6], window.a[7]};
    b_prev_ = {window.b[6], window.b[7]};
    emitted = true;
  }

  // dd status of windows selected for update, with beat j+7
  while (!status_events_.empty() && status_events_.front().beat <= beat_) {
    const StatusEvent event = status_events_.front();
    status_events_.pop_front();
    if (event.beat != beat_) continue;
    dd_active_ = event.active;
    if (event.dd) dd_step_ = event.step;
  }

  ++beat_;
  return emitted;
}

void Eq::map_cycle(const EqMap& request, bool accepted, bool flushed) {
  // a request is a rise of valid, counted from the beats of the three cycles before it
  const bool rise = request.valid && !request_previous_;
  request_previous_ = request.valid;
  if (flushed) {
    accepted_history_.clear();
    return;
  }
  if (rise) {
    unsigned counted = accepted ? 1 : 0;
    for (bool earlier : accepted_history_) counted += earlier ? 1 : 0;
    request_ = request;
    request_.valid = false;
    request_remaining_ = MAP_BEATS - counted;
    request_pending_ = true;
  }
  accepted_history_.push_back(accepted);
  while (accepted_history_.size() > 3) accepted_history_.pop_front();
}

EqSts Eq::status() const {
  EqSts sts;
  sts.dispersion = static_cast<uint16_t>(dispersion_ >> 6);
  sts.dispersion_valid = dispersion_count_ >= 256;
  sts.dd_active = dd_active_;
  sts.dd_step = dd_step_;
  return sts;
}

}  // namespace nsy_model
