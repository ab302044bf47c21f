#include "nsy_model_fsy.h"

#include <algorithm>

namespace nsy_model {

namespace {

SymClass position_class(uint32_t q, const FsyCfg& cfg) {
  if (q < PREAMBLE_LEN) return SymClass::preamble;
  if (cfg.pilots_on && cfg.pilot_spacing != 0 && (q - PREAMBLE_LEN) % cfg.pilot_spacing == 0)
    return SymClass::pilot;
  return SymClass::payload;
}

int16_t saturate_pilot(int value) {
  constexpr int limit = (1 << (PILOT_W - 1)) - 1;
  return static_cast<int16_t>(value > limit ? limit : (value < -limit ? -limit : value));
}

// time of symbol 0 of a beat in converter samples x 16, modulo 2^24
uint32_t symbol_time(const SymSide& side, unsigned shift) {
  const uint32_t within = ((uint32_t{side.sidx} << 4) | (uint32_t{side.mu} >> 12)) << shift;
  return ((uint32_t{side.tag} << 8) + within) & 0xffffffu;
}

int16_t negate_sat(int16_t value) { return static_cast<int16_t>(value == -512 ? 511 : -value); }

Cplx rotate_back(const Cplx& z, unsigned quadrant) {
  Cplx out = z;
  switch (quadrant & 3) {
    case 1:
      out.re = z.im;
      out.im = negate_sat(z.re);
      break;
    case 2:
      out.re = negate_sat(z.re);
      out.im = negate_sat(z.im);
      break;
    case 3:
      out.re = negate_sat(z.im);
      out.im = z.re;
      break;
    default:
      break;
  }
  return out;
}

}  // namespace

void Fsy::reset() {
  raw_.clear();
  faded_.clear();
  exchanged_.clear();
  reloaded_.clear();
  realign_left_ = 0;
  for (auto& stream : words_)
    for (auto& rail : stream) rail.clear();
  acc_hist_.clear();
  acc_ = 0;
  run_ = 0;
  clean_steps_ = 0;
  fly_ = Flywheel{};
  fly_hist_.clear();
  report_hist_.clear();
  misses_ = 0;
  checked_ = false;
  window_blind_ = false;
  window_best_ = Candidate{};
  decisions_.clear();
  prev_lane0_fnum_ = 0;
  prev_tagged_ = false;
  prev_raised_ = false;
  degenerate_ = false;
  unpaired_ = false;
  start_ = FsySts{};
  map_ = EqMap{};
  corrections_.clear();
  prbs_ = PRBS_SEED_X;
  prbs_y_ = PRBS_SEED_Y;
  trusted_ = true;
  check_ = PilotCheck{};
  faded_since_handover_ = false;
  reload_since_handover_ = false;
  kept_ = Kept{};
  renumbered_ = false;
  coasted_ = 0;
  drift_sum_ = 0;
  drift_pending_ = false;
  epoch_ = Snapshot{};
  accepted_ = 0;
  free_coast_ = false;
  free_first_ = false;
  free_acc_ = 0;
  pending_.clear();
}

Fsy::Snapshot Fsy::snapshot() const {
  Snapshot snap;
  snap.fly = fly_;
  snap.prbs = prbs_;
  snap.prbs_y = prbs_y_;
  snap.kept = kept_;
  snap.renumbered = renumbered_;
  snap.coasted = coasted_;
  snap.drift_sum = drift_sum_;
  snap.drift_pending = drift_pending_;
  snap.start = start_;
  return snap;
}

void Fsy::flush(bool keep) {
  const uint64_t n = accepted_;
  // a kept flush in a free coast keeps the count where the free steps have brought it
  if (keep && free_coast_) {
    const Snapshot live = snapshot();
    const uint64_t free_acc = free_acc_;
    const bool free_first = free_first_;
    reset();
    restore(live);
    free_coast_ = true;
    free_first_ = free_first;
    free_acc_ = free_acc;
    return;
  }
  // the beat tagged in the last step is lost in the flush, so the count resumes from the step before
  const Snapshot last = n >= 8 ? snapshots_[(n - 8) % snapshots_.size()] : epoch_;
  if (!keep || !last.fly.numbered) {
    reset();
    epoch_ = snapshot();
    return;
  }
  reset();
  restore(last);
  free_coast_ = true;
  free_first_ = true;
}

void Fsy::restore(const Snapshot& last) {
  fly_.pos = last.fly.pos;
  fly_.fnum = last.fly.fnum;
  fly_.numbered = true;
  fly_.lag = last.fly.lag;
  prbs_ = last.prbs;
  prbs_y_ = last.prbs_y;
  kept_ = last.kept;
  kept_.resume = true;
  renumbered_ = last.renumbered;
  coasted_ = last.coasted;
  drift_sum_ = last.drift_sum;
  drift_pending_ = last.drift_pending;
  start_ = FsySts{};
  start_.fnum = last.start.fnum;
  start_.renumbered = last.start.renumbered;
  epoch_ = snapshot();
}

std::vector<Fsy::Step> Fsy::step(const SymBeat& in, Mode mode, const FsyCfg& cfg, const FsyCtl& ctl,
                                 const Fade& fade, bool exchange, bool reload) {
  ++accepted_;
  std::vector<Step> steps;
  if (!free_coast_) {
    steps.push_back(run_step(in, mode, cfg, ctl, fade, exchange, reload));
    return steps;
  }
  pending_.push_back({in, mode, cfg, ctl, fade, exchange, reload});
  if (accepted_ < STEP_LATENCY + 1) return steps;
  // the step that ends the free coast, with no free step in its clock
  if (accepted_ >= STEP_LATENCY + 1 + FREE_END_STEP) free_coast_ = false;
  const size_t count = free_coast_ ? 1 : pending_.size();
  for (size_t k = 0; k < count; ++k) {
    const Pending& beat = pending_[k];
    steps.push_back(run_step(beat.in, beat.mode, beat.cfg, beat.ctl, beat.fade, beat.exchange, beat.reload));
    // a kept flush before step 1 resumes from where the free coast has brought the count
    if (raw_.size() == 1) epoch_ = snapshot();
  }
  pending_.erase(pending_.begin(), pending_.begin() + static_cast<std::ptrdiff_t>(count));
  return steps;
}

std::optional<FrmBeat> Fsy::clock(bool ain_valid, const FsyCfg& cfg, const FsyCtl& ctl) {
  // beats accepted before this clock, as the unit's count stands in it
  const uint64_t before = accepted_before_clock_;
  accepted_before_clock_ = accepted_;
  if (!free_coast_) return std::nullopt;
  if (free_first_) {
    free_first_ = false;
    free_acc_ = FREE_LEAD;
    return std::nullopt;
  }
  constexpr uint64_t beat_symbols = uint64_t{8} << 28;
  std::optional<FrmBeat> out;
  // free steps stop once six beats are in, before any step can run
  if (free_acc_ >= beat_symbols && before < STEP_LATENCY) {
    free_acc_ -= beat_symbols;
    out = free_step(cfg);
  }
  if (ain_valid) free_acc_ = (free_acc_ + ctl.coast_rate) & ((uint64_t{1} << 34) - 1);
  return out;
}

FrmBeat Fsy::free_step(const FsyCfg& cfg) {
  FrmBeat out;
  FrmSide& tags = out.frm;
  tags.fnum = fly_.fnum;
  tags.pos = fly_.pos;
  tags.tentative = true;
  for (unsigned i = 0; i < SYM_PER_BEAT; ++i) {
    uint32_t q = fly_.pos + i;
    if (q >= cfg.frame_len) q -= cfg.frame_len;
    tags.cls[i] = position_class(q, cfg);
    if (tags.cls[i] == SymClass::pilot) shift_prbs();
  }
  advance(8, cfg);
  kept_.free_symbols = std::min<uint32_t>(kept_.free_symbols + 8, (1u << 20) - 1);
  start_.fnum = tags.fnum;
  prev_tagged_ = true;
  prev_lane0_fnum_ = tags.fnum;
  prev_raised_ = false;
  out.sym.side.erase = 0xff;
  // the state after step 0 goes on with the free steps up to step 1, whose beat is the first
  // that a flush can lose
  if (!raw_.empty()) snapshots_[0] = snapshot();
  return out;
}

FsySts Fsy::free_status() const {
  FsySts sts;
  sts.fnum = start_.fnum;
  sts.renumbered = renumbered_;
  return sts;
}

uint32_t Fsy::corr_metric(unsigned stream, int64_t end, uint64_t pattern, bool qpsk, uint8_t& quadrant) const {
  const uint64_t word_re = end < 0 ? 0 : words_[stream][0][static_cast<size_t>(end)];
  const uint64_t word_im = end < 0 ? 0 : words_[stream][1][static_cast<size_t>(end)];
  const int cr = 64 - 2 * __builtin_popcountll(word_re ^ pattern);
  const int ci = 64 - 2 * __builtin_popcountll(word_im ^ pattern);
  if (!qpsk) {
    quadrant = cr < 0 ? 2 : 0;
    return static_cast<uint32_t>(cr < 0 ? -cr : cr);
  }
  const bool neg_r = cr < 0;
  const bool neg_i = ci < 0;
  quadrant = !neg_r && !neg_i ? 0 : (neg_r && !neg_i ? 1 : (neg_r && neg_i ? 2 : 3));
  return static_cast<uint32_t>((cr < 0 ? -cr : cr) + (ci < 0 ? -ci : ci));
}

void Fsy::advance(uint32_t amount, const FsyCfg& cfg) {
  fly_.pos += amount;
  if (fly_.pos >= cfg.frame_len) {
    prbs_ = PRBS_SEED_X;
    prbs_y_ = PRBS_SEED_Y;
    trusted_ = true;
    fly_.pos -= cfg.frame_len;
    ++fly_.fnum;
    checked_ = false;
    window_blind_ = false;
    window_best_ = Candidate{};
  }
}

void Fsy::handover(uint64_t s, const Candidate& cand, bool quadrant_pulse, Mode mode, const FsyCfg& cfg,
                   Step& result, bool hit) {
  // an unpaired preamble resolves nothing, so the faded and reload flags stay set
  if (cand.unpaired) return;
  std::array<uint8_t, STREAMS> quadrant = cand.quadrant;
  if (!mode_dp(mode)) quadrant[1] = 0;
  if (quadrant_pulse || quadrant[0] != 0 || quadrant[1] != 0) {
    faded_since_handover_ = false;
    reload_since_handover_ = false;
    result.amb.valid = true;
    result.amb.quadrant = quadrant;
    Correction correction;
    correction.first = s - 1;
    correction.last = s + 7;
    correction.map = false;
    correction.quadrant = quadrant;
    correction.keep_first = hit && cand.map_step != 0;
    corrections_.push_back(correction);
  }
  const bool swap = cand.stream == 1;
  if (mode_dp(mode) && cand.b_found && !cand.degenerate && (swap || cand.d != 0)) {
    const int delay_a = cand.stream == 0 ? map_.delay_x : map_.delay_y;
    const int delay_o = cand.stream == 0 ? map_.delay_y : map_.delay_x;
    int new_x = delay_a + std::max(cand.d, 0);
    int new_y = delay_o + std::max(-cand.d, 0);
    const int smaller = std::min(new_x, new_y);
    new_x = std::min(new_x - smaller, 3);
    new_y = std::min(new_y - smaller, 3);
    map_.swap = map_.swap != swap;
    map_.delay_x = static_cast<uint8_t>(new_x);
    map_.delay_y = static_cast<uint8_t>(new_y);
    map_.valid = true;
    result.map = map_;
    Correction correction;
    correction.first = s - 1;
    // an exchange ends on its mark, s + 68 is the end for the largest lead
    correction.last = swap ? s + 68 : s + 5 + cfg.map_lead;
    correction.map = true;
    correction.swap = swap;
    correction.d = cand.d;
    corrections_.push_back(correction);
  }
}

// magnitudes of the two parts, so that a turn between them leaves the metric
int64_t Fsy::check_metric(int offset, bool qpsk) const {
  int64_t metric = 0;
  for (size_t part = 0; part < 2; ++part) {
    const int64_t re = check_.sum_re[part][static_cast<size_t>(offset + 1)];
    const int64_t im = check_.sum_im[part][static_cast<size_t>(offset + 1)];
    metric += re < 0 ? -re : re;
    if (qpsk) metric += im < 0 ? -im : im;
  }
  return metric;
}

void Fsy::unshift_prbs() {
  for (uint16_t* reg : {&prbs_, &prbs_y_}) {
    const uint16_t oldest = static_cast<uint16_t>((*reg ^ (*reg >> 14)) & 1);
    *reg = static_cast<uint16_t>((*reg >> 1) | (oldest << 14));
  }
}

void Fsy::shift_prbs() {
  for (uint16_t* reg : {&prbs_, &prbs_y_}) {
    const uint16_t feedback = static_cast<uint16_t>(((*reg >> 14) ^ (*reg >> 13)) & 1);
    *reg = static_cast<uint16_t>(((*reg << 1) | feedback) & 0x7fff);
  }
}

const Fsy::Correction* Fsy::map_correction(uint64_t b) const {
  const Correction* map = nullptr;
  for (const Correction& correction : corrections_) {
    if (!correction.map || b < correction.first || b > correction.last) continue;
    bool marked = false;
    if (correction.swap)
      for (uint64_t k = correction.first; k <= b && !marked; ++k) marked = exchanged_[k];
    map = marked ? nullptr : &correction;
  }
  return map;
}

FsyCpeRef Fsy::report(uint64_t b, const FrmSide& tags, int pilot_lane, bool sign_x, bool sign_y, bool trusted,
                      Mode mode, const FsyCfg& cfg) const {
  FsyCpeRef ref;
  if (pilot_lane < 0 || tags.tentative || faded_[b] || !trusted) return ref;
  if (map_correction(b)) return ref;
  const uint32_t p = tags.pos;
  if (p + 72 >= cfg.frame_len || p < 56u + cfg.verify_win) return ref;

  ref.pilot = true;
  const unsigned streams = mode_dp(mode) ? 2 : 1;
  for (unsigned u = 0; u < streams; ++u) {
    const Cplx& z = u == 0 ? raw_[b].x[pilot_lane] : raw_[b].y[pilot_lane];
    const int sigma = (u == 0 ? sign_x : sign_y) ? -1 : 1;
    PilotProduct& prod = ref.prod[u];
    prod.present = true;
    if (mode_qpsk(mode)) {
      prod.re = saturate_pilot(sigma * (z.re + z.im));
      prod.im = saturate_pilot(sigma * (z.im - z.re));
    } else {
      prod.re = saturate_pilot(sigma * z.re);
      prod.im = saturate_pilot(sigma * z.im);
    }
  }
  return ref;
}

FrmBeat Fsy::output(uint64_t b, const FrmSide& tags, bool erase_all) const {
  const Correction* quad = nullptr;
  const Correction* map = map_correction(b);
  for (const Correction& correction : corrections_) {
    if (!correction.map && b >= correction.first && b <= correction.last) quad = &correction;
  }
  FrmBeat out;
  out.frm = tags;
  out.sym = raw_[b];
  out.sym.side.fade = faded_[b];
  uint8_t erase = 0;
  for (unsigned t = 0; t < STREAMS; ++t) {
    for (unsigned i = 0; i < SYM_PER_BEAT; ++i) {
      unsigned u = t;
      int64_t g = static_cast<int64_t>(8 * b + i);
      if (map) {
        u = map->swap ? 1 - t : t;
        g -= t == 0 ? std::max(map->d, 0) : std::max(-map->d, 0);
      }
      const SymBeat& source = raw_[static_cast<size_t>(g / 8)];
      const unsigned lane = static_cast<unsigned>(g % 8);
      Cplx z = u == 0 ? source.x[lane] : source.y[lane];
      if (quad) z = rotate_back(z, quad->quadrant[u]);
      (t == 0 ? out.sym.x[i] : out.sym.y[i]) = z;
      if (!quad && ((source.side.erase >> lane) & 1)) erase |= static_cast<uint8_t>(1u << i);
    }
  }
  // from a marked beat on nsy_cpe erased the streams for the reload, not for the hand-over
  bool marked = false;
  if (quad)
    for (uint64_t k = quad->first; k <= b; ++k) marked = marked || reloaded_[k];
  if (marked) {
    for (unsigned t = 0; t < STREAMS; ++t) {
      for (unsigned i = 0; i < SYM_PER_BEAT; ++i) {
        int64_t g = static_cast<int64_t>(8 * b + i);
        if (map) g -= t == 0 ? std::max(map->d, 0) : std::max(-map->d, 0);
        const SymBeat& source = raw_[static_cast<size_t>(g / 8)];
        if ((source.side.erase >> static_cast<unsigned>(g % 8)) & 1) erase |= static_cast<uint8_t>(1u << i);
      }
    }
  }
  if (erase_all && (!quad || marked)) erase = 0xff;
  if (quad && quad->keep_first && b == quad->first) erase = 0xff;
  out.sym.side.erase = erase;
  return out;
}

Fsy::Step Fsy::run_step(const SymBeat& in, Mode mode, const FsyCfg& cfg, const FsyCtl& ctl, const Fade& fade,
                        bool exchange, bool reload) {
  const uint64_t s = raw_.size();
  const bool qpsk = mode_qpsk(mode);
  const bool dual = mode_dp(mode);
  exchanged_.push_back(dual && exchange);
  reloaded_.push_back(dual && reload);
  const uint32_t frame_len = cfg.frame_len;
  const uint32_t win = cfg.verify_win;
  const unsigned miss_limit = cfg.miss_limit == 0 ? 1u : cfg.miss_limit;

  // beat flags and sign history
  raw_.push_back(in);
  const bool faded = in.side.fade || tag_in_fade(fade, in.side.tag);
  faded_.push_back(faded);
  const bool quiet = faded || in.side.slip || ctl.hold;
  run_ = quiet ? 0 : run_ + 1;
  const bool clean = run_ >= 11;
  if (clean && clean_steps_ < 64) ++clean_steps_;
  const bool warm = clean_steps_ >= 64;
  for (unsigned stream = 0; stream < STREAMS; ++stream) {
    for (unsigned rail = 0; rail < 2; ++rail) {
      std::vector<uint64_t>& words = words_[stream][rail];
      for (unsigned k = 0; k < SYM_PER_BEAT; ++k) {
        const Cplx& z = stream == 0 ? in.x[k] : in.y[k];
        const int value = rail == 0 ? z.re : z.im;
        const uint64_t previous = words.empty() ? 0 : words.back();
        words.push_back((previous >> 1) | (uint64_t{value < 0} << 63));
      }
    }
  }

  Step result;
  result.map = map_;
  result.map.valid = false;
  if (s == 0) {
    acc_hist_.push_back(acc_);
    fly_hist_.push_back(fly_);
    report_hist_.push_back(result.report);
    result.sts = start_;
    result.sts.state = fly_.state;
    result.sts.fnum = fly_.fnum;
    result.sts.frame_start = false;
    result.sts.locked = false;
    result.sts.renumbered = renumbered_;
    snapshots_[s % snapshots_.size()] = snapshot();
    return result;
  }

  // correlations of the windows ending in beat s - 1
  const uint32_t m_min = qpsk ? 64 : 32;
  const uint64_t threshold = uint64_t{s >= 4 ? acc_hist_[s - 4] : 0u} * cfg.thresh_mult;
  auto detects = [&](uint32_t metric) {
    return clean && warm && metric >= m_min && uint64_t{metric} * 2048 > threshold;
  };
  std::array<Candidate, SYM_PER_BEAT> cand{};
  uint32_t sum_x = 0;
  static const int order[7] = {0, -1, 1, -2, 2, -3, 3};
  for (unsigned j = 0; j < SYM_PER_BEAT; ++j) {
    const int64_t e = static_cast<int64_t>(8 * (s - 1) + j);
    std::array<uint8_t, STREAMS> q_a{};
    std::array<uint8_t, STREAMS> q_b{};
    std::array<uint32_t, STREAMS> m_a{};
    std::array<uint32_t, STREAMS> m_b{};
    m_a[0] = corr_metric(0, e, cfg.pattern_a, qpsk, q_a[0]);
    sum_x += m_a[0];
    if (dual) {
      m_a[1] = corr_metric(1, e, cfg.pattern_a, qpsk, q_a[1]);
      m_b[0] = corr_metric(0, e, cfg.pattern_b, qpsk, q_b[0]);
      m_b[1] = corr_metric(1, e, cfg.pattern_b, qpsk, q_b[1]);
    }
    // the stream detects the pattern at one of the ends e - 3 to e + 3
    auto near = [&](unsigned stream, uint64_t pattern) {
      for (int d : order) {
        uint8_t q = 0;
        if (detects(corr_metric(stream, e + d, pattern, qpsk, q))) return true;
      }
      return false;
    };
    Candidate& c = cand[j];
    c.lane = j;
    c.stream = dual && m_a[1] > m_a[0] ? 1 : 0;
    c.metric = m_a[c.stream];
    c.valid = detects(c.metric);
    c.quadrant[c.stream] = q_a[c.stream];
    c.degenerate = dual && near(1 - c.stream, cfg.pattern_a);
    if (dual && !c.valid) {
      // a pair of rows on the polarization of pattern B
      const unsigned stream = m_b[1] > m_b[0] ? 1 : 0;
      if (detects(m_b[stream]) && near(1 - stream, cfg.pattern_b)) {
        c = Candidate{};
        c.lane = j;
        c.stream = stream;
        c.metric = m_b[stream];
        c.valid = true;
        c.quadrant[stream] = q_b[stream];
        c.degenerate = true;
      }
    }
    if (dual) {
      const unsigned other = 1 - c.stream;
      uint32_t best = 0;
      bool first = true;
      uint8_t q_other = 0;
      for (int d : order) {
        uint8_t q = 0;
        const uint32_t m = corr_metric(other, e + d, cfg.pattern_b, qpsk, q);
        if (first || m > best) {
          best = m;
          c.d = d;
          q_other = q;
          first = false;
        }
      }
      c.b_found = best >= m_min;
      c.quadrant[other] = c.b_found ? q_other : 0;
      c.unpaired = !c.degenerate && !c.b_found;
      c.map_step = c.b_found && !c.degenerate && c.d > 0 ? static_cast<unsigned>(c.d) : 0;
    }
  }

  // noise estimate
  if (clean) {
    const int64_t d = 16 * int64_t{sum_x} - acc_;
    acc_ = static_cast<uint32_t>(static_cast<int64_t>(acc_) + ((d + 8) >> 4)) & 0x7fffu;
  }
  acc_hist_.push_back(acc_);

  // tagging of beat b
  const uint64_t b = s - 1;
  bool withheld = false;
  bool realign = false;
  if (faded_[b]) faded_since_handover_ = true;
  FrmSide tags;
  bool coast = false;
  bool raise = false;
  uint64_t start_beat = b;
  unsigned start_lane = 0;
  const FsyState state_start = fly_.state;
  if (state_start == FsyState::search) {
    Candidate best;
    for (const Candidate& c : cand)
      if (c.valid && (!best.valid || c.metric > best.metric)) best = c;
    tags.fnum = fly_.fnum;
    // with a numbered count a preamble counts only once the lag is zero, and one found with
    // the count behind the signal becomes lag, so the coasted frame is placed to its end
    const bool candidate = best.valid && !(fly_.numbered && fly_.lag != 0);
    const int64_t f = frame_len;
    const int64_t drift = candidate ? int64_t{63} - best.lane - best.map_step - fly_.pos : 0;
    const bool behind = candidate && fly_.numbered && 2 * drift <= -f;
    if (candidate && fly_.numbered) {
      // drift summed over the preambles taken since the last verified one, within half a frame
      int64_t total = drift_sum_ + (behind ? drift + f : drift);
      if (2 * total > f) total -= f;
      else if (2 * total <= -f) total += f;
      drift_sum_ = total;
      drift_pending_ = true;
    }
    if (candidate && !behind) {
      const unsigned j = best.lane;
      const unsigned sigma = best.map_step;
      if (!fly_.numbered) ++fly_.fnum;
      const SymClass before = fly_.numbered ? SymClass::preamble : SymClass::idle;
      fly_.numbered = true;
      fly_.lag = 0;
      kept_.last_time = symbol_time(raw_[b].side, ctl.coast_shift);
      kept_.last_advance = 8;
      fly_.state = FsyState::verify;
      misses_ = 0;
      tags.fnum = fly_.fnum;
      tags.pos = 63 - j - sigma;
      tags.tentative = true;
      for (unsigned i = 0; i < SYM_PER_BEAT; ++i)
        tags.cls[i] = i <= j ? before : position_class(63 - j - sigma + i, cfg);
      fly_.pos = 71 - j - sigma;
      prbs_ = PRBS_SEED_X;
      prbs_y_ = PRBS_SEED_Y;
      trusted_ = true;
      for (unsigned i = j + 1; i < SYM_PER_BEAT; ++i)
        if (tags.cls[i] == SymClass::pilot) shift_prbs();
      checked_ = true;
      window_blind_ = false;
      window_best_ = Candidate{};
      decisions_.clear();
      raise = true;
      const unsigned start = j + 1 + sigma;
      start_beat = start < 8 ? b - 8 : b - 7;
      start_lane = start < 8 ? start : start - 8;
      handover(s, best, true, mode, cfg, result);
      degenerate_ = best.degenerate;
      unpaired_ = best.unpaired;
    } else if (fly_.numbered) {
      // coast beat: the count goes on, the positions catch up with it by at most 8 a beat
      coast = true;
      const uint32_t p = fly_.pos;
      tags.pos = p;
      tags.tentative = true;
      for (unsigned i = 0; i < SYM_PER_BEAT; ++i) {
        uint32_t q = p + i;
        if (q >= frame_len) q -= frame_len;
        tags.cls[i] = position_class(q, cfg);
        if (tags.cls[i] == SymClass::pilot) shift_prbs();
      }
      const uint32_t catch_up = std::min<uint32_t>(fly_.lag, 8);
      uint64_t lag = fly_.lag - catch_up;
      uint64_t coasted = uint64_t{coasted_} + (raw_[s].side.slip ? 16 : 8);
      if (kept_.resume) {
        const uint32_t gap = (symbol_time(raw_[b].side, ctl.coast_shift) - kept_.last_time) & 0xffffffu;
        const uint64_t symbols = (uint64_t{gap} * ctl.coast_rate + (uint64_t{1} << 35)) >> 36;
        const int64_t excess = static_cast<int64_t>(symbols) - kept_.last_advance - kept_.free_symbols;
        if (excess > 0) lag += static_cast<uint64_t>(excess);
        coasted += symbols + (4u << 13);
        kept_.resume = false;
      }
      fly_.lag = static_cast<uint32_t>(std::min<uint64_t>(lag, (1u << 20) - 1));
      if (behind) fly_.lag = static_cast<uint32_t>(drift + f);
      coasted_ = static_cast<uint32_t>(std::min<uint64_t>(coasted, 0xffffffffu));
      const uint32_t amount = 8 + (raw_[s].side.slip ? 8 : 0) + catch_up;
      kept_.last_time = symbol_time(raw_[b].side, ctl.coast_shift);
      kept_.last_advance = static_cast<int32_t>(amount - catch_up);
      advance(amount, cfg);
    }
  } else {
    const bool trusted_before = trusted_;
    const uint32_t p = fly_.pos;
    tags.pos = p;
    tags.fnum = fly_.fnum;
    tags.tentative = state_start == FsyState::verify;
    for (unsigned i = 0; i < SYM_PER_BEAT; ++i) {
      uint32_t q = p + i;
      if (q >= frame_len) q -= frame_len;
      tags.cls[i] = position_class(q, cfg);
    }

    // pilot bits, and the alignment check armed when a fade ends
    const bool check_state = state_start == FsyState::lock || state_start == FsyState::hold;
    if (!check_.active && cfg.pilots_on && check_state && b >= 1 && !faded_[b] && faded_[b - 1]) {
      check_ = PilotCheck{};
      check_.active = true;
      check_.arm_step = s;
    }
    if (check_.active && (faded_[b] || raw_[b].side.slip)) check_ = PilotCheck{};
    int pilot_lane = -1;
    bool pilot_bit_x = false;
    bool pilot_bit_y = false;
    for (unsigned i = 0; i < SYM_PER_BEAT; ++i) {
      if (tags.cls[i] != SymClass::pilot) continue;
      const int sign = (prbs_ >> 14) & 1 ? -1 : 1;
      if (pilot_lane < 0) {
        pilot_lane = static_cast<int>(i);
        pilot_bit_x = (prbs_ >> 14) & 1;
        pilot_bit_y = (prbs_y_ >> 14) & 1;
      }
      shift_prbs();
      if (!check_.active || check_.decided) continue;
      if (check_.count == 0) check_.first_beat = b;
      const int64_t g = static_cast<int64_t>(8 * b + i);
      for (int o = -1; o <= 1; ++o) {
        const int64_t index = g + o;
        if (index < 0) continue;
        const Cplx& z = raw_[static_cast<size_t>(index / 8)].x[static_cast<size_t>(index % 8)];
        const size_t part = static_cast<uint64_t>(index / 8) >= check_.first_beat + 12 ? 1 : 0;
        check_.sum_re[part][o + 1] += sign * (z.re >= 0 ? 1 : -1);
        check_.sum_im[part][o + 1] += sign * (z.im >= 0 ? 1 : -1);
      }
      if (++check_.count == 8) {
        // the check stays busy up to step s_p + 4 whether or not it moves the flywheel
        const int o = check_metric(-1, qpsk) >= check_metric(1, qpsk) ? -1 : 1;
        check_.decided = true;
        check_.apply_step = s + 4;
        check_.delta =
            check_metric(o, qpsk) > check_metric(0, qpsk) && check_metric(o, qpsk) >= (qpsk ? 14 : 8) ? -o : 0;
      }
    }

    // frame start events
    if (p + 7 >= frame_len) {
      raise = true;
      start_lane = frame_len - p;
    } else if (prev_tagged_ && fly_.fnum != prev_lane0_fnum_ && !prev_raised_) {
      raise = true;
      start_lane = 0;
    }

    // preamble check window of this frame
    if (!checked_) {
      bool in_window = false;
      for (unsigned i = 0; i < SYM_PER_BEAT; ++i) {
        const uint32_t q = p + i;
        if (q >= frame_len || q + win < 63 || q > 63 + win) continue;
        in_window = true;
        const Candidate& c = cand[i];
        if (c.valid && (!window_best_.valid || c.metric > window_best_.metric)) {
          window_best_ = c;
          window_best_.pos = q;
        }
      }
      if (in_window && !clean) window_blind_ = true;
      if (p + 7 < frame_len && p + 7 >= 63 + win) {
        decisions_.push_back({s + 3, window_best_.valid, window_blind_, window_best_});
        checked_ = true;
        window_blind_ = false;
        window_best_ = Candidate{};
      }
    }

    // decision of a window closed three steps ago
    int64_t delta = 0;
    bool hit_now = false;
    for (auto it = decisions_.begin(); it != decisions_.end();) {
      if (it->step != s) {
        ++it;
        continue;
      }
      if (it->hit) {
        if (fly_.state == FsyState::verify) {
          // a verified preamble judges the drift summed since the last one
          const int64_t magnitude = drift_sum_ < 0 ? -drift_sum_ : drift_sum_;
          const bool uncertain = uint64_t{coasted_} >= (uint64_t{frame_len} << 11);
          if (drift_pending_ && (uncertain || 4 * magnitude > int64_t{frame_len})) renumbered_ = true;
          drift_sum_ = 0;
          drift_pending_ = false;
        }
        hit_now = true;
        fly_.state = FsyState::lock;
        misses_ = 0;
        delta = 63 - static_cast<int64_t>(it->best.pos) - it->best.map_step;
        // after a y row reload, a degenerate report or an unpaired preamble the next hit resolves
        // the streams that nsy_cpe erased
        handover(s, it->best, faded_since_handover_ || reload_since_handover_ || degenerate_ || unpaired_, mode,
                 cfg, result, true);
        degenerate_ = it->best.degenerate;
        unpaired_ = it->best.unpaired;
      } else if (!it->blind) {
        if (fly_.state == FsyState::verify) {
          fly_.state = FsyState::search;
        } else {
          misses_ = fly_.state == FsyState::lock ? 1 : misses_ + 1;
          fly_.state = misses_ >= miss_limit ? FsyState::search : FsyState::hold;
        }
      }
      it = decisions_.erase(it);
    }
    if (fly_.state == FsyState::search) decisions_.clear();

    // a preamble hit or a return to search drops the pilot check
    if (check_.active && (hit_now || fly_.state == FsyState::search)) check_ = PilotCheck{};

    // while the check is busy a report is sent only while no neighbour offset leads
    if (check_.active) {
      withheld = check_metric(-1, qpsk) > check_metric(0, qpsk) || check_metric(1, qpsk) > check_metric(0, qpsk);
    }
    if (check_.active && check_.decided && check_.apply_step == s) {
      delta = check_.delta;
      realign = delta != 0;
      check_ = PilotCheck{};
    }

    // a slip advance or a position step can skip or repeat a pilot, and a wrap in the
    // same advance reloads the registers, so trust is withdrawn ahead of the advance
    const bool slip_advance = raw_[s].side.slip;
    if (slip_advance || (delta != 0 && !realign)) trusted_ = false;
    // the check moves one symbol past a known position, so the registers follow it
    if (realign && delta == 1 && p + 8 < frame_len && position_class(p + 8, cfg) == SymClass::pilot) shift_prbs();
    if (realign && delta == -1 && tags.cls[7] == SymClass::pilot) unshift_prbs();
    kept_.last_time = symbol_time(raw_[b].side, ctl.coast_shift);
    kept_.last_advance = 8 + delta + (slip_advance ? 8 : 0);
    if (state_start == FsyState::lock) coasted_ = 0;
    advance(static_cast<uint32_t>(8 + delta + (slip_advance ? 8 : 0)), cfg);
    result.report = report(b, tags, pilot_lane, pilot_bit_x, pilot_bit_y, trusted_before, mode, cfg);
    // no report while the degenerate report, the unpaired flag or the reload flag is set, a reload
    // can leave the streams out of order
    const bool reload_after = reload_since_handover_ || reloaded_[b];
    if (withheld || realign || degenerate_ || unpaired_ || reload_after) result.report = FsyCpeRef();
    result.report.realign = realign;
  }
  // a mark of the tagged beat waits for the hand-over of a later step
  if (reloaded_[b]) reload_since_handover_ = true;

  if (raise) {
    const SymSide& side = raw_[start_beat].side;
    start_.start_tag = side.tag;
    start_.start_didx = side.didx;
    start_.start_sidx = side.sidx;
    start_.start_mu = side.mu;
    start_.start_lane = static_cast<uint8_t>(start_lane);
  }
  prev_tagged_ = true;
  prev_lane0_fnum_ = tags.fnum;
  prev_raised_ = raise;
  start_.fnum = tags.fnum;
  kept_.free_symbols = 0;

  result.sts = start_;
  result.sts.state = fly_.state;
  result.sts.locked = fly_.state == FsyState::lock || fly_.state == FsyState::hold;
  result.sts.fnum = tags.fnum;
  result.sts.frame_start = raise;
  result.sts.degenerate = degenerate_;
  result.sts.renumbered = renumbered_;
  result.has_output = true;
  // the beats that left nsy_cpe before it saw a realign are erased here
  const bool erase_all = realign_left_ > 0;
  realign_left_ = realign ? 9 : (realign_left_ > 0 ? realign_left_ - 1 : 0);
  result.out = output(b, tags, erase_all);
  if (coast) result.out.sym.side.erase = 0xff;
  fly_hist_.push_back(fly_);
  report_hist_.push_back(result.report);
  snapshots_[s % snapshots_.size()] = snapshot();

  // preamble zone 57 beats ahead
  if (result.sts.locked) {
    uint32_t z = fly_.pos + 456;
    if (z >= frame_len) z -= frame_len;
    result.defer = z + 128 >= frame_len || z < 128;
  }
  return result;
}

FsyCpeTiming Fsy::timing(uint64_t t, const FsyCfg& cfg) const {
  FsyCpeTiming timing;
  if (t < 7 || t - 7 >= fly_hist_.size()) return timing;
  const Flywheel& fly = fly_hist_[t - 7];
  if (fly.state == FsyState::search) return timing;
  timing.locked = true;
  timing.pos = fly.pos;
  timing.fnum = fly.fnum;
  timing.pos += 72;
  if (timing.pos >= cfg.frame_len) {
    timing.pos -= cfg.frame_len;
    ++timing.fnum;
  }
  return timing;
}

FsyCpeRef Fsy::ref(uint64_t t, const FsyCfg&) const {
  FsyCpeRef ref;
  if (t >= 7 && t - 7 < fly_hist_.size()) ref = report_hist_[t - 7];
  // the boundary is shown with the beat ahead of the marked one
  ref.map = t >= 7 && t - 7 < exchanged_.size() && exchanged_[t - 7];
  return ref;
}

}  // namespace nsy_model
