#include "nsy_model_eq.h"

#include <algorithm>
#include <cmath>
#include <complex>
#include <cstdlib>

#include "nsy_model_math.h"

namespace nsy_model {

namespace {

int64_t coefficient(int32_t acc) { return shr(acc, Eq::COEF_SHIFT); }

const std::array<int32_t, 257>& sine() {
  static const std::array<int32_t, 257> table = [] {
    std::array<int32_t, 257> values{};
    for (unsigned i = 0; i <= 256; ++i) {
      values[i] = static_cast<int32_t>(std::floor(2047.0 * std::sin(M_PI * i / 512.0) + 0.5));
    }
    return values;
  }();
  return table;
}

// quadrant lookup on a 10-bit phase
void rotation(unsigned phase, int64_t& c, int64_t& s) {
  const auto& table = sine();
  const unsigned offset = phase & 255u;
  switch ((phase >> 8) & 3u) {
    case 0:
      c = table[256 - offset];
      s = table[offset];
      break;
    case 1:
      c = -table[offset];
      s = table[256 - offset];
      break;
    case 2:
      c = -table[256 - offset];
      s = -table[offset];
      break;
    default:
      c = table[offset];
      s = -table[256 - offset];
      break;
  }
}

unsigned snr_shift(uint16_t snr) {
  if (snr >= 4096) return 0;
  if (snr >= 2048) return 1;
  if (snr >= 1024) return 2;
  if (snr >= 512) return 3;
  return 4;
}

bool same_map(const EqMap& a, const EqMap& b) {
  return a.swap == b.swap && a.delay_x == b.delay_x && a.delay_y == b.delay_y;
}

}  // namespace

void Eq::reset() {
  flush();
  request_previous_ = false;
  snapshot_.fill(Acc{});
  read_ = Acc{};
  staging_.fill(Acc{});
  pending_at_start_ = false;
}

void Eq::flush() {
  for (auto& filter : taps_) filter.fill(Acc{});
  for (unsigned tap = 0; tap < TAPS; ++tap) {
    taps_[HXX][tap].re = START[tap] * (1 << COEF_SHIFT);
    taps_[HYY][tap].re = START[tap] * (1 << COEF_SHIFT);
  }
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
  swap_before_ = false;
  exchange_ = false;
  request_pending_ = false;
  request_remaining_ = 0;
  accepted_history_.clear();
  dispersion_ = 0;
  dispersion_count_ = 0;
  adapts_.clear();
  psi_.fill(0);
  nu_.fill(0);
  hold_ = 0;
  settle_ = SETTLE_BEATS;
  dd_active_ = false;
  dd_step_ = 0;
  cfe_pulses_.clear();
  cpe_pulses_.clear();
  cfe_count_ = 0;
  cpe_count_ = 0;
  load_pending_ = false;
  load_beats_.clear();
  last_symbol_.fill(Cplx{});
  for (Rails& rails : stat_) rails.fill(0);
  stat_samples_.clear();
  separations_.clear();
  for (Rails& rails : detect_) rails.fill(0);
  detect_samples_.clear();
  reload_noted_ = false;
  reload_last_ = false;
  reload_event_ = false;
  reload_mark_ = false;
  reload_windows_.clear();
}

void Eq::cycle_begin(const EqTapReq& tap, uint16_t snr) {
  snr_ = snr;
  reload_event_ = false;
  pending_at_start_ = load_pending_;
  read_ = tap.index < ENTRIES ? snapshot_[tap.index] : Acc{};
  if (tap.snap) {
    for (unsigned index = 0; index < ENTRIES; ++index) {
      snapshot_[index] = taps_[index / TAPS][index % TAPS];
    }
  }
}

void Eq::cycle_end(const EqCfePhase& cfe, const EqCpePhase& cpe, const EqTapReq& tap,
                   bool flushed) {
  // staging writes land after a load of the same cycle took the entries
  if (tap.index < ENTRIES) {
    // the most negative value is stored one up, so a load stays inside the accumulator range
    auto stored = [](int32_t data) { return static_cast<int32_t>(sat(wrap(data, ACC_W), ACC_W)); };
    if (tap.write & 1u) staging_[tap.index].re = stored(tap.data_re);
    if (tap.write & 2u) staging_[tap.index].im = stored(tap.data_im);
  }
  if (flushed) return;
  if (tap.load && !pending_at_start_) load_pending_ = true;

  if (cfe.valid) {
    cfe_pulses_.push_back(Pulse{cfe_count_++, cfe, EqCpePhase{}});
    while (cfe_pulses_.size() > PULSES_KEPT) cfe_pulses_.pop_front();
  }
  if (cpe.valid) {
    cpe_pulses_.push_back(Pulse{cpe_count_++, EqCfePhase{}, cpe});
    while (cpe_pulses_.size() > PULSES_KEPT) cpe_pulses_.pop_front();
  }
}

// dd updates are queued three beats after cma ones, so the queue is kept in apply order
void Eq::queue_update(const Update& update) {
  auto place = updates_.end();
  while (place != updates_.begin() && std::prev(place)->apply_beat > update.apply_beat) --place;
  updates_.insert(place, update);
}

bool Eq::load_between(long first, long last) const {
  for (long beat : load_beats_) {
    if (beat >= first && beat <= last) return true;
  }
  return false;
}

// every condition of an update except loads from beat j+7 on and freeze
bool Eq::has_update(const Adapt& adapt) const {
  if (!adapt.selected_update || !adapt.enabled || !adapt.clean) return false;
  if (adapt.dd && (adapt.held || adapt.settling || !adapt.cfe_available)) return false;
  return !load_between(adapt.window + 2, adapt.window + 6);
}

void Eq::apply_updates(const EqCtl& ctl, bool reload) {
  const std::array<Acc, TAPS> x_before = taps_[HXX];
  const std::array<Acc, TAPS> xy_before = taps_[HXY];

  // a mode change without a flush can make a dp-bpsk update meet a shorter one, and the dp-bpsk one wins
  bool dp_bpsk_due = false;
  for (const Update& update : updates_) {
    if (update.apply_beat > beat_) break;
    dp_bpsk_due |= update.apply_beat == beat_ && update.dp_bpsk;
  }

  while (!updates_.empty() && updates_.front().apply_beat <= beat_) {
    const Update update = updates_.front();
    updates_.pop_front();
    if (update.apply_beat != beat_ || ctl.freeze) continue;
    if (dp_bpsk_due && !update.dp_bpsk) continue;
    if (load_between(update.window + 2, update.apply_beat)) continue;
    for (unsigned filter = 0; filter < FILTERS; ++filter) {
      const bool x_filter = filter == HXX || filter == HXY;
      if (x_filter ? !update.x_row : !update.y_row) continue;
      if (!x_filter && reload) continue;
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
  if (reload) {
    for (unsigned tap = 0; tap < TAPS; ++tap) {
      const Acc& xx = x_before[TAPS - 1 - tap];
      const Acc& xy = xy_before[TAPS - 1 - tap];
      taps_[HYY][tap] = Acc{xx.re, -xx.im};
      taps_[HYX][tap] = Acc{-xy.re, xy.im};
    }
  }
}

Eq::Update Eq::make_update(const Adapt& adapt, const std::array<int64_t, 2>& er,
                           const std::array<int64_t, 2>& ei) const {
  Update update;
  update.window = adapt.window;
  update.apply_beat = adapt.window + (adapt.dp && adapt.bpsk ? BPSK_DP_UPDATE_DELAY : UPDATE_DELAY);
  update.x_row = true;
  update.y_row = adapt.dp;
  update.dp_bpsk = adapt.dp && adapt.bpsk;
  for (unsigned filter = 0; filter < FILTERS; ++filter) {
    const unsigned row = filter / 2;
    const bool from_y = (filter % 2) != 0;
    if (!adapt.dp && filter != HXX) continue;
    for (unsigned tap = 0; tap < TAPS; ++tap) {
      const Cplx& w = from_y ? adapt.wy[tap] : adapt.wx[tap];
      const int64_t gr = er[row] * w.re + ei[row] * w.im;
      const int64_t gi = ei[row] * w.re - er[row] * w.im;
      update.delta[filter][tap].re = static_cast<int32_t>(rnd(gr, adapt.step));
      update.delta[filter][tap].im = static_cast<int32_t>(rnd(gi, adapt.step));
    }
  }
  return update;
}

// decision on y derotated by its row phase, error in the frame of y
void Eq::complete_dd(Adapt& adapt) {
  std::array<int64_t, 2> er{};
  std::array<int64_t, 2> ei{};
  for (unsigned row = 0; row < (adapt.dp ? 2u : 1u); ++row) {
    const uint32_t theta = (uint32_t{adapt.cfe_phase} +
                            (120u + adapt.position[row]) * uint32_t{adapt.cfe_step} +
                            (psi_[row] >> 8)) & 0xffffu;
    const unsigned phase = ((theta + 32u) & 0xffffu) >> 6;
    int64_t c = 0;
    int64_t s = 0;
    rotation(phase, c, s);
    const Cplx& y = adapt.y[row];
    const int64_t zr = y.re * c + y.im * s;
    const int64_t zi = y.im * c - y.re * s;
    adapt.zr[row] = zr;
    adapt.zi[row] = zi;

    int64_t u = 0;
    int64_t v = 0;
    rotation(adapt.bpsk ? phase : (phase + 128u) & 1023u, u, v);
    const int64_t ar = rnd(u, 3);
    const int64_t ai = rnd(v, 3);
    int64_t pr = ar;
    int64_t pi = ai;
    if (adapt.bpsk) {
      if (zr < 0) {
        pr = -ar;
        pi = -ai;
      }
    } else if (zr < 0 && zi >= 0) {
      pr = -ai;
      pi = ar;
    } else if (zr < 0) {
      pr = -ar;
      pi = -ai;
    } else if (zi < 0) {
      pr = ai;
      pi = -ar;
    }
    er[row] = 8 * (pr - y.re);
    ei[row] = 8 * (pi - y.im);
  }
  adapt.dd_done = true;
  // loads are checked when the update is applied
  if (adapt.selected_update && adapt.enabled && adapt.clean && !adapt.held && !adapt.settling &&
      adapt.cfe_available) {
    queue_update(make_update(adapt, er, ei));
  }
}

std::array<double, 4> Eq::exact_sums(const std::array<Cplx, WINDOW>& wx, const std::array<Cplx, WINDOW>& wy,
                                     unsigned k, bool dp) const {
  const double scale = std::ldexp(1.0, -static_cast<int>(COEF_SHIFT + SUM_SHIFT));
  std::complex<double> a;
  std::complex<double> b;
  for (unsigned tap = 0; tap < TAPS; ++tap) {
    const std::complex<double> x(wx[2 * k + tap].re, wx[2 * k + tap].im);
    const std::complex<double> y(wy[2 * k + tap].re, wy[2 * k + tap].im);
    const auto h = [&](unsigned filter) {
      return std::complex<double>(taps_[filter][tap].re, taps_[filter][tap].im) * scale;
    };
    a += h(HXX) * x;
    if (!dp) continue;
    a += h(HXY) * y;
    b += h(HYX) * x + h(HYY) * y;
  }
  return {a.real(), a.imag(), b.real(), b.imag()};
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
    if (float_form_) {
      const std::array<double, 4> sums = exact_sums(wx, wy, k, dp);
      window.a[k].re = static_cast<int16_t>(sat(std::llround(sums[0]), SYM_W));
      window.a[k].im = static_cast<int16_t>(sat(std::llround(sums[1]), SYM_W));
      if (dp) {
        window.b[k].re = static_cast<int16_t>(sat(std::llround(sums[2]), SYM_W));
        window.b[k].im = static_cast<int16_t>(sat(std::llround(sums[3]), SYM_W));
      }
      continue;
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

  // status and tracker steps from window n-7
  while (!adapts_.empty() && adapts_.front().window < beat_ - 7) adapts_.pop_front();
  bool tracker = false;
  Adapt tracked;
  if (!adapts_.empty() && adapts_.front().window == beat_ - 7) {
    tracked = adapts_.front();
    adapts_.pop_front();
    const bool update = has_update(tracked);
    if (tracked.selected_update && tracked.enabled) {
      dd_active_ = tracked.dd && update;
      if (tracked.dd) dd_step_ = static_cast<uint8_t>(tracked.step);
    }
    const bool settled = tracked.dd && tracked.selected_update && !tracked.held &&
                         tracked.settling && tracked.cfe_available &&
                         !load_between(tracked.window + 2, tracked.window + 6);
    tracker = tracked.dd && tracked.dd_done && (update || settled);
  }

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

  // pending update and orthogonal reload, or a load of the staging buffer
  const bool reload = ctl.ortho || (reload_noted_ && ctl.cma_en);
  reload_noted_ = false;
  const bool loaded = load_pending_;
  if (load_pending_) {
    load_pending_ = false;
    load_beats_.push_back(beat_);
    while (load_beats_.size() > 16) load_beats_.pop_front();
    while (!updates_.empty() && updates_.front().apply_beat <= beat_) updates_.pop_front();
    for (unsigned index = 0; index < ENTRIES; ++index) {
      taps_[index / TAPS][index % TAPS] = staging_[index];
    }
    for (Rails& rails : stat_) rails.fill(0);
    stat_samples_.clear();
    detect_samples_.clear();
  } else {
    apply_updates(ctl, reload);
  }

  // a run of reloading beats is reported once, and its first output beat is marked
  const bool reloaded = reload && !loaded;
  reload_event_ = reloaded && !reload_last_;
  if (reload_event_ && beat_ >= 1) reload_windows_.push_back(beat_ - 1);
  reload_last_ = reloaded;

  // degenerate detector, tested before the sample of window n-7 is added
  bool detected = false;
  for (const Rails& rails : detect_)
    detected |= std::abs(rails[0]) + std::abs(rails[1]) >= DETECT_LIMIT;
  if (!ctl.cma_en || loaded || detected) {
    for (Rails& rails : detect_) rails.fill(0);
    reload_noted_ = ctl.cma_en && !loaded && detected;
    if (reload_noted_) ++detector_reloads_;
  }
  while (!detect_samples_.empty() && detect_samples_.front().apply_beat <= beat_) {
    const DetectSample sample = detect_samples_.front();
    detect_samples_.pop_front();
    if (sample.apply_beat != beat_ || !ctl.cma_en || loaded || detected) continue;
    for (unsigned lag = 0; lag < 3; ++lag)
      for (unsigned rail = 0; rail < 2; ++rail)
        detect_[lag][rail] = wrap(detect_[lag][rail] - rnd(detect_[lag][rail], 6) + sample.cross[lag][rail], DETECT_W);
  }

  // only a request that changes the map loads the hold counter, one that repeats it does not
  const bool map_change =
      request_pending_ && request_remaining_ == 1 && !same_map(request_, map_);
  const bool hold_load = in.side.marker || flags.slip || flags.fade || map_change || reloaded;
  const bool held = hold_ != 0 || hold_load;
  const bool settle_nonzero = settle_ != 0;
  const bool hold_running = hold_ != 0;
  hold_ = hold_load ? HOLD_BEATS : (hold_ == 0 ? 0 : hold_ - 1);
  // reloaded outside the dd setting, cma tracking included, so a dd start always settles, and
  // after a fade or a reload the settle waits for the hold to run out
  const bool dd_setting = !ctl.cma_en && ctl.dd_en && cfg.dd_lms && !ctl.dd_wait;
  if (!dd_setting || flags.fade || reloaded) {
    settle_ = SETTLE_BEATS;
  } else if (settle_ != 0 && !hold_load && !hold_running) {
    --settle_;
  }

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

    // acquisition setting wins when both enables are high
    Adapt adapt;
    adapt.window = j;
    adapt.dp = dp;
    adapt.bpsk = !mode_qpsk(mode);
    adapt.enabled = ctl.cma_en || ctl.dd_en;
    adapt.dd = dd_setting;
    const unsigned decim = (ctl.cma_en ? cfg.cma_decim : cfg.dd_decim) & 15u;
    adapt.selected_update = (j & ((1L << decim) - 1)) == 0;
    adapt.clean = clean;
    adapt.held = held;
    adapt.settling = adapt.dd && adapt.selected_update && !held && settle_nonzero;
    adapt.refresh = adapt.dd && held && settle_nonzero;
    adapt.lane = lane;
    if (ctl.cma_en) {
      adapt.step = cfg.cma_step & 31u;
    } else if (cfg.dd_lms && !ctl.dd_wait) {
      adapt.step = std::min(31u, (cfg.dd_step & 31u) + snr_shift(snr_));
    } else {
      adapt.step = cfg.dd_step & 31u;
    }
    const unsigned dx = map_.delay_x;
    const unsigned dy = map_.delay_y;
    adapt.position[0] = dp ? lane + (map_.swap ? dy : dx) : lane;
    adapt.position[1] = dp ? lane + (map_.swap ? dx : dy) : lane;
    adapt.stream[0] = dp && map_.swap ? 1 : 0;
    adapt.stream[1] = dp && !map_.swap ? 1 : 0;
    for (unsigned tap = 0; tap < TAPS; ++tap) {
      adapt.wx[tap] = wx[2 * lane + tap];
      adapt.wy[tap] = wy[2 * lane + tap];
    }
    adapt.y[0] = window.a[lane];
    adapt.y[1] = window.b[lane];

    // cma error per row from lane L
    std::array<int64_t, 2> d_row{};
    std::array<int64_t, 2> er_row{};
    std::array<int64_t, 2> ei_row{};
    for (unsigned row = 0; row < (dp ? 2u : 1u); ++row) {
      const Cplx& y = adapt.y[row];
      const int64_t d = shr(R2 + 32 - (int64_t{y.re} * y.re + int64_t{y.im} * y.im), 6);
      d_row[row] = d;
      er_row[row] = rnd(y.re * d, 8);
      ei_row[row] = rnd(y.im * d, 8);
    }

    // lag-one products of the rows, the symbol before lane 0 is the last of the previous window
    std::array<Cplx, 2> before{};
    for (unsigned row = 0; row < 2; ++row) {
      const auto& symbols = row == 0 ? window.a : window.b;
      before[row] = lane == 0 ? last_symbol_[row] : symbols[lane - 1];
    }
    last_symbol_ = {window.a[SYM_PER_BEAT - 1], window.b[SYM_PER_BEAT - 1]};
    auto square = [](const Cplx& u) {
      return Rails{rnd(int64_t{u.re} * u.re - int64_t{u.im} * u.im, 8), rnd(2 * int64_t{u.re} * u.im, 8)};
    };
    auto times_conj = [](const Rails& a, const Rails& b) {
      return Rails{a[0] * b[0] + a[1] * b[1], a[1] * b[0] - a[0] * b[1]};
    };
    auto cplx = [](const Cplx& u) { return Rails{u.re, u.im}; };
    const bool separating = dp && adapt.bpsk;
    std::array<Rails, 2> lag{};
    for (unsigned row = 0; row < 2 && separating; ++row)
      lag[row] = times_conj(square(adapt.y[row]), square(before[row]));

    // the separation term joins the cma setting only, cma tracking adapts by cma alone
    if (adapt.enabled && !adapt.dd && adapt.selected_update && clean) {
      if (separating && ctl.cma_en) {
        Separation pending;
        pending.form_beat = j + 6;
        pending.adapt = adapt;
        pending.er = er_row;
        pending.ei = ei_row;
        pending.lag = lag;
        separations_.push_back(pending);
      } else {
        queue_update(make_update(adapt, er_row, ei_row));
      }
    }
    adapts_.push_back(adapt);

    if (separating && selected && clean) {
      StatSample sample;
      sample.apply_beat = j + STAT_DELAY;
      sample.lag = lag;
      stat_samples_.push_back(sample);
    }
    if (dp && ctl.cma_en && selected && clean) {
      DetectSample sample;
      sample.apply_beat = j + DETECT_DELAY;
      sample.cross[0] = times_conj(cplx(adapt.y[0]), cplx(adapt.y[1]));
      sample.cross[1] = times_conj(cplx(adapt.y[0]), cplx(before[1]));
      sample.cross[2] = times_conj(cplx(before[0]), cplx(adapt.y[1]));
      detect_samples_.push_back(sample);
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

  // cfe lookup for window n-3, dd completion and psi for window n-4
  for (Adapt& adapt : adapts_) {
    if (adapt.window == beat_ - 3) {
      const long pulse = adapt.window - CFE_AGE;
      for (const Pulse& kept : cfe_pulses_) {
        if (pulse >= 0 && kept.index == pulse) {
          adapt.cfe_available = true;
          adapt.cfe_phase = kept.cfe.phase;
          adapt.cfe_step = kept.cfe.step;
        }
      }
    }
    if (adapt.window != beat_ - 4) continue;
    if (adapt.dd && adapt.cfe_available) complete_dd(adapt);

    const long pulse = adapt.window - CPE_AGE;
    const Pulse* source = nullptr;
    for (const Pulse& kept : cpe_pulses_) {
      if (pulse >= 0 && kept.index == pulse) source = &kept;
    }
    if ((!adapt.dd || adapt.refresh) && source != nullptr) {
      for (unsigned row = 0; row < 2; ++row) {
        psi_[row] = static_cast<uint32_t>(source->cpe.phase[adapt.stream[row]]) << 8;
        nu_[row] = 0;
      }
      tracker = false;
    }
  }

  // residual phase tracker from window n-7
  if (tracker) {
    for (unsigned row = 0; row < (tracked.dp ? 2u : 1u); ++row) {
      const int64_t zr = tracked.zr[row];
      const int64_t zi = tracked.zi[row];
      int64_t q = zr >= 0 ? zi : -zi;
      if (!tracked.bpsk) q -= zi >= 0 ? zr : -zr;
      const int64_t u = rnd(q, 1);
      psi_[row] = static_cast<uint32_t>(mask_bits(int64_t{psi_[row]} + u + nu_[row], 24));
      nu_[row] = static_cast<int32_t>(wrap(int64_t{nu_[row]} + rnd(u, 6), 24));
    }
  }

  // separation term of window n-6 from the statistic as it stands before this beat's sample
  while (!separations_.empty() && separations_.front().form_beat <= beat_) {
    Separation pending = separations_.front();
    separations_.pop_front();
    if (pending.form_beat != beat_) continue;
    std::array<int64_t, 2> er{};
    std::array<int64_t, 2> ei{};
    for (unsigned row = 0; row < 2; ++row) {
      const Rails& qs = stat_[row];
      const int64_t mr = rnd(qs[0], 6);
      const int64_t mi = rnd(qs[1], 6);

      // a row whose mean has reached half the separated value is left to cma, unsaturated
      const int64_t larger = std::max(std::abs(mr), std::abs(mi));
      const int64_t smaller = std::min(std::abs(mr), std::abs(mi));
      if (larger + (smaller >> 1) >= SEPARATION_LIMIT) {
        er[row] = pending.er[row];
        ei[row] = pending.ei[row];
        continue;
      }

      const int64_t dr = pending.lag[row][0] - mr;
      const int64_t di = pending.lag[row][1] - mi;
      int64_t projected = 0;
      if (qs[0] >= std::abs(qs[1])) {
        projected = di;
      } else if (-qs[0] > std::abs(qs[1])) {
        projected = -di;
      } else if (qs[1] > std::abs(qs[0])) {
        projected = -dr;
      } else {
        projected = dr;
      }
      const int64_t v = rnd(projected, 8);
      const Cplx& y = pending.adapt.y[row];
      er[row] = sat(pending.er[row] + rnd(y.im * v, 4), ERROR_W);
      ei[row] = sat(pending.ei[row] + rnd(-y.re * v, 4), ERROR_W);
    }
    queue_update(make_update(pending.adapt, er, ei));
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

  // dp-bpsk statistic of each row
  while (!stat_samples_.empty() && stat_samples_.front().apply_beat <= beat_) {
    const StatSample sample = stat_samples_.front();
    stat_samples_.pop_front();
    if (sample.apply_beat != beat_) continue;
    for (unsigned row = 0; row < 2; ++row)
      for (unsigned rail = 0; rail < 2; ++rail)
        stat_[row][rail] = wrap(stat_[row][rail] - rnd(stat_[row][rail], 6) + sample.lag[row][rail], STAT_W);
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

    std::array<Cplx, SYM_PER_BEAT + 3> ext_a{};
    std::array<Cplx, SYM_PER_BEAT + 3> ext_b{};
    for (unsigned k = 0; k < 3; ++k) {
      ext_a[k] = a_prev_[k];
      ext_b[k] = b_prev_[k];
    }
    for (unsigned k = 0; k < SYM_PER_BEAT; ++k) {
      ext_a[k + 3] = window.a[k];
      ext_b[k + 3] = window.b[k];
    }

    out = SymBeat{};
    out.side = source.side;
    out.side.fade = source.fade;
    if (window.dp) {
      const unsigned dx = map_.delay_x;
      const unsigned dy = map_.delay_y;
      const auto& to_x = map_.swap ? ext_b : ext_a;
      const auto& to_y = map_.swap ? ext_a : ext_b;
      for (unsigned k = 0; k < SYM_PER_BEAT; ++k) {
        out.x[k] = to_x[k + 3 - dx];
        out.y[k] = to_y[k + 3 - dy];
      }
    } else {
      for (unsigned k = 0; k < SYM_PER_BEAT; ++k) out.x[k] = window.a[k];
    }
    a_prev_ = {window.a[5], window.a[6], window.a[7]};
    b_prev_ = {window.b[5], window.b[6], window.b[7]};

    // an SP window counts as swap clear
    const bool swap = window.dp && map_.swap;
    exchange_ = window.dp && swap != swap_before_;
    swap_before_ = swap;
    const long emitted_window = beat_ - static_cast<long>(OUTPUT_LATENCY);
    while (!reload_windows_.empty() && reload_windows_.front() < emitted_window) reload_windows_.pop_front();
    reload_mark_ = window.dp && !reload_windows_.empty() && reload_windows_.front() == emitted_window;
    emitted = true;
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
  sts.reload = reload_event_;
  return sts;
}

EqTapRsp Eq::tap_response() const {
  EqTapRsp rsp;
  rsp.load_pending = load_pending_;
  rsp.data_re = read_.re;
  rsp.data_im = read_.im;
  return rsp;
}

EqTapRsp Eq::snapshot_entry(unsigned index) const {
  EqTapRsp rsp;
  rsp.load_pending = load_pending_;
  if (index < ENTRIES) {
    rsp.data_re = snapshot_[index].re;
    rsp.data_im = snapshot_[index].im;
  }
  return rsp;
}

}  // namespace nsy_model
