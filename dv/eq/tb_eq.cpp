#include <algorithm>
#include <array>
#include <cmath>
#include <complex>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vnsy_eq.h"
#include "eq_ref.h"
#include "nsy_tb_context.h"
#include "verilated.h"

using eqref::BeatIn;
using eqref::BeatOut;
using eqref::Cplx;
using eqref::Ctl;
using eqref::kStart;
using eqref::kSymMax;
using eqref::kT2;
using eqref::kTaps;
using cd = std::complex<double>;

namespace {

// packed field positions, lsb first
constexpr int kSmpW = 10;
constexpr int kCplxW = 2 * kSmpW;
constexpr int kSideMu = 0;
constexpr int kSideSidx = 16;
constexpr int kSideDidx = 20;
constexpr int kSideTag = 28;
constexpr int kSideErase = 44;
constexpr int kSideSlip = 52;
constexpr int kSideMarker = 53;
constexpr int kSideFade = 54;
constexpr int kSideW = 55;
constexpr int kT2SideLsb = 2 * 16 * kCplxW;
constexpr int kSymSideLsb = 2 * 8 * kCplxW;
constexpr int kStsReload = 0;
constexpr int kStsDdStep = 1;
constexpr int kStsDdActive = 6;
constexpr int kStsDispersionValid = 7;
constexpr int kStsDispersion = 8;
constexpr int kTapIndex = 48;
constexpr int kTapWrite = 53;
constexpr int kTapLoad = 55;
constexpr int kTapSnap = 56;
constexpr int kTapPending = 48;
constexpr int kPulseValid = 32;

template <typename W>
void put(W& words, int lsb, int width, uint64_t value) {
  for (int b = 0; b < width; b++) {
    const int bit = lsb + b;
    uint32_t& word = words[bit / 32];
    const uint32_t mask = 1u << (bit % 32);
    if ((value >> b) & 1) word |= mask;
    else word &= ~mask;
  }
}

template <typename W>
uint64_t get(const W& words, int lsb, int width) {
  uint64_t value = 0;
  for (int b = 0; b < width; b++) {
    const int bit = lsb + b;
    if ((words[bit / 32] >> (bit % 32)) & 1) value |= uint64_t(1) << b;
  }
  return value;
}

int64_t sext(uint64_t v, int width) {
  const uint64_t sign = uint64_t(1) << (width - 1);
  return int64_t((v ^ sign) - sign);
}

struct Config {
  int mode = 3;  // MODE_DP_QPSK
  int cma_step = 6;
  int cma_decim = 0;
  int cma_lane = 0;
  int dd_step = 7;
  int dd_decim = 0;
  bool dd_lms = false;
  bool flush = false;
  bool cma_en = false;
  bool dd_en = false;
  bool freeze = false;
  bool ortho = false;
  bool dd_wait = false;
  eqref::Fade fade;
  bool map_valid = false;
  bool map_swap = false;
  int map_dx = 0;
  int map_dy = 0;
  int snr = 0;
  // tap window request of the cycle
  bool snap = false;
  bool load = false;
  int write = 0;
  int index = 0;
  int64_t data_re = 0;
  int64_t data_im = 0;
};

int64_t tap_word(const eqref::Taps& t, int index, bool im) {
  const Cplx& c = t[index / 7][index % 7];
  return im ? c.im : c.re;
}

struct Result {
  long checks = 0;
  long errors = 0;
  void check(bool ok, const char* what, long beat) {
    checks++;
    if (!ok) {
      if (errors < 10) std::printf("  mismatch: %s at output %ld\n", what, beat);
      errors++;
    }
  }
};

class Bench {
 public:
  explicit Bench(uint32_t seed) : rng_(seed) {
    ctx_ = nsy_tb::make_context();
    top_ = std::make_unique<Vnsy_eq>(ctx_.get());
    nsy_tb::check_initial_state(*top_, top_->tr_eq_beat, "tr_eq_beat");
    top_->clk = 0;
    top_->rst_n = 1;
    top_->tr_eq_valid = 0;
    drive();
    top_->eval();
    top_->rst_n = 0;
    top_->eval();
    for (int i = 0; i < 2; i++) {
      top_->clk = 1;
      top_->eval();
      top_->clk = 0;
      top_->eval();
    }
    top_->rst_n = 1;
    top_->eval();
  }
  ~Bench() { top_->final(); }

  Config cfg;
  Result res;
  eqref::Model model;
  std::vector<BeatOut> outputs;
  long reload_events = 0;
  long reload_marks = 0;
  std::vector<BeatIn> accepted;
  double valid_rate = 0.6;

  // carrier pulses from testbench models of nsy_cfe (locked NCO) and nsy_cpe (causal VV)
  bool pulses = false;
  uint32_t carrier_step = 0;
  uint32_t nco_offset = 0;
  int vv_beats = 4;
  // beats by which the pulses come earlier than with the present nsy_cfe schedule
  int pulse_lead = 0;
  long pulse_jitter_seed = 0;
  eqref::Taps staging{};
  eqref::Taps snapshot{};
  long read_checks = 0;

  uint32_t nco_phase(long window, int lane) const {
    return uint32_t(nco_offset + uint32_t(window * 8 + lane) * carrier_step);
  }

  bool dp() const { return cfg.mode >= 2; }

  // one clock; returns true if a beat was accepted
  bool cycle(const BeatIn* beat) {
    const bool valid = beat != nullptr;
    // the unit registers the flush, so the port flush of the cycle before acts in this one
    const bool flushed = flush_q_;
    top_->tr_eq_valid = valid;
    if (valid) pack_beat(*beat);
    drive();

    // carrier pulses due in this cycle
    uint64_t cfe_word = 0, cpe_word = 0;
    bool cfe_now = false, cpe_now = false;
    std::pair<uint32_t, uint32_t> cfe_value{}, cpe_value{};
    if (!cfe_due_.empty() && cfe_due_.front().first == cycles_) {
      const long k = cfe_due_.front().second;
      cfe_due_.pop_front();
      const uint32_t theta = nco_phase(k, 0);
      cfe_value = {((theta + 0x8000u) >> 16) & 0xffff, ((carrier_step + 0x8000u) >> 16) & 0xffff};
      cfe_word = (uint64_t(1) << kPulseValid) | (uint64_t(cfe_value.first) << 16) | cfe_value.second;
      cfe_now = true;
    }
    if (!cpe_due_.empty() && cpe_due_.front().first == cycles_) {
      const long k = cpe_due_.front().second;
      cpe_due_.pop_front();
      cpe_value = {vv_estimate(k, false), vv_estimate(k, true)};
      cpe_word = (uint64_t(1) << kPulseValid) | (uint64_t(cpe_value.second) << 16) | cpe_value.first;
      cpe_now = true;
    }
    top_->cfe_eq_phase = cfe_word;
    top_->cpe_eq_phase = cpe_word;

    // tap window request
    uint64_t req = 0;
    req |= uint64_t(cfg.data_re & 0xffffff);
    req |= uint64_t(cfg.data_im & 0xffffff) << 24;
    req |= uint64_t(cfg.index & 31) << kTapIndex;
    req |= uint64_t(cfg.write & 3) << kTapWrite;
    req |= uint64_t(cfg.load) << kTapLoad;
    req |= uint64_t(cfg.snap) << kTapSnap;
    top_->csr_eq_tap = req;
    top_->eval();
    const bool accept = valid && !flushed;

    // read port shows the snapshot entry of the index of the cycle before, from a register
    {
      const uint64_t rsp = top_->eq_csr_tap;
      res.check(sext(rsp & 0xffffff, 24) == read_re_, "snapshot read re", long(outputs.size()));
      res.check(sext((rsp >> 24) & 0xffffff, 24) == read_im_, "snapshot read im", long(outputs.size()));
      res.check(bool((rsp >> kTapPending) & 1) == load_pending_, "load pending", long(outputs.size()));
      read_checks++;
      read_re_ = cfg.index < 28 ? tap_word(snapshot, cfg.index, false) : 0;
      read_im_ = cfg.index < 28 ? tap_word(snapshot, cfg.index, true) : 0;
    }
    if (cfg.snap) snapshot = model.taps();

    top_->clk = 1;
    top_->eval();

    // a map request counts from its rising cycle
    const bool map_rise = cfg.map_valid && !prev_map_valid_;
    prev_map_valid_ = cfg.map_valid;

    std::optional<BeatOut> expect;
    bool load_now = false;
    bool reload_now = false;
    if (flushed) {
      model.flush();
      accept_cycles_.clear();
      cfe_due_.clear();
      cpe_due_.clear();
      cfe_sent_ = 0;
      cpe_sent_ = 0;
      load_pending_ = false;
    } else {
      if (accept && load_pending_) {
        load_now = true;
        load_pending_ = false;
        model.set_staging(staging);
      } else if (cfg.load) {
        load_pending_ = true;
      }
      if (map_rise) {
        long before = 0;
        for (long c : accept_cycles_) before += c <= cycles_ - 4 ? 1 : 0;
        model.map_schedule(before + 4, cfg.map_swap, cfg.map_dx, cfg.map_dy);
      }
      if (accept) {
        Ctl ctl;
        ctl.dp = dp();
        ctl.cma_en = cfg.cma_en;
        ctl.dd_en = cfg.dd_en;
        ctl.freeze = cfg.freeze;
        ctl.ortho = cfg.ortho;
        ctl.dd_wait = cfg.dd_wait;
        ctl.step = cfg.cma_step;
        ctl.decim = cfg.cma_decim;
        ctl.lane = cfg.cma_lane;
        ctl.dd_step = cfg.dd_step;
        ctl.dd_decim = cfg.dd_decim;
        ctl.dd_lms = cfg.dd_lms;
        ctl.fade = cfg.fade;
        ctl.qpsk = cfg.mode == 1 || cfg.mode == 3;
        ctl.snr = cfg.snr;
        ctl.cfe_count = cfe_sent_;
        ctl.cpe_count = cpe_sent_;
        ctl.load = load_now;
        expect = model.step(*beat, ctl);
        reload_now = model.reload_event();
        accepted.push_back(*beat);
        accept_cycles_.push_back(cycles_);
        if (pulses) schedule(long(accepted_since_flush_), cycles_);
        accepted_since_flush_++;
      }
    }
    if (flushed) accepted_since_flush_ = 0;
    if (!flushed) {
      if (cfe_now) {
        model.cfe_pulse(cfe_value.first, cfe_value.second);
        cfe_sent_++;
      }
      if (cpe_now) {
        model.cpe_pulse(cpe_value.first, cpe_value.second);
        cpe_sent_++;
      }
    }
    // staging write of the cycle, after a load of the same cycle
    if (cfg.index < 28) {
      Cplx& t = staging[cfg.index / 7][cfg.index % 7];
      // -2^23 is stored as -(2^23 - 1)
      if (cfg.write & 1) t.re = cfg.data_re == -(int64_t(1) << 23) ? -((int64_t(1) << 23) - 1) : cfg.data_re;
      if (cfg.write & 2) t.im = cfg.data_im == -(int64_t(1) << 23) ? -((int64_t(1) << 23) - 1) : cfg.data_im;
    }

    const long index = long(outputs.size());
    res.check(bool(top_->eq_cfe_valid) == expect.has_value(), "output valid", index);
    if (top_->eq_cfe_valid && expect) {
      BeatOut seen = unpack_out();
      bool same = seen.side == expect->side;
      res.check(same, "output sideband", index);
      for (int k = 0; k < 8; k++) {
        res.check(seen.x[k] == expect->x[k], "output x", index);
        res.check(seen.y[k] == expect->y[k], "output y", index);
      }
      res.check(bool(top_->eq_cfe_reload) == expect->reload, "reload mark", index);
      reload_marks += expect->reload ? 1 : 0;
      outputs.push_back(seen);
    }
    const uint64_t sts = top_->eq_sup_sts;
    res.check(uint32_t((sts >> kStsDispersion) & 0xffff) == model.dispersion(), "dispersion", index);
    res.check(bool((sts >> kStsDispersionValid) & 1) == model.dispersion_valid(), "dispersion valid", index);
    res.check(bool((sts >> kStsDdActive) & 1) == model.dd_active(), "dd active", index);
    res.check(int((sts >> kStsDdStep) & 31) == model.dd_step(), "dd step", index);
    res.check(bool((sts >> kStsReload) & 1) == reload_now, "reload status", index);
    reload_events += reload_now ? 1 : 0;

    top_->clk = 0;
    top_->eval();
    ctx_->timeInc(1);
    cycles_++;
    flush_q_ = cfg.flush;
    return accept;
  }

  // offer a beat with random idle cycles ahead of it
  void send(const BeatIn& beat) {
    while (uniform() > valid_rate) cycle(nullptr);
    cycle(&beat);
  }

  void idle(int n) {
    for (int i = 0; i < n; i++) cycle(nullptr);
  }

  double uniform() { return std::uniform_real_distribution<double>(0.0, 1.0)(rng_); }
  std::mt19937& rng() { return rng_; }
  uint32_t dispersion() const { return uint32_t((top_->eq_sup_sts >> kStsDispersion) & 0xffff); }
  int dd_step_status() const { return int((top_->eq_sup_sts >> kStsDdStep) & 31); }
  bool dispersion_valid() const { return (top_->eq_sup_sts >> kStsDispersionValid) & 1; }
  bool dd_active_status() const { return (top_->eq_sup_sts >> kStsDdActive) & 1; }

 private:
  void drive() {
    top_->csr_eq_mode = cfg.mode;
    uint32_t c = 0;
    c |= uint32_t(cfg.cma_step & 31) << 16;
    c |= uint32_t(cfg.cma_decim & 15) << 12;
    c |= uint32_t(cfg.cma_lane & 7) << 9;
    c |= uint32_t(cfg.dd_step & 31) << 4;
    c |= uint32_t(cfg.dd_decim & 15);
    c |= uint32_t(cfg.dd_lms) << 21;
    top_->csr_eq_cfg = c;
    top_->sup_eq_ctl =
        (cfg.flush << 5) | (cfg.cma_en << 4) | (cfg.dd_en << 3) | (cfg.freeze << 2) | (cfg.ortho << 1) |
        (cfg.dd_wait << 0);
    uint64_t f = 0;
    f |= uint64_t(cfg.fade.active) << 33;
    f |= uint64_t(cfg.fade.onset & 0xffff) << 17;
    f |= uint64_t(cfg.fade.ended) << 16;
    f |= uint64_t(cfg.fade.finish & 0xffff);
    top_->sup_eq_fade = f;
    top_->fsy_eq_map = (cfg.map_valid << 5) | (cfg.map_swap << 4) | ((cfg.map_dx & 3) << 2) | (cfg.map_dy & 3);
    top_->llr_eq_snr = cfg.snr & 0xffff;
  }

  // cfe pulse k two cycles after beat k+15, cpe pulse k three cycles after beat k+33, each
  // one cycle earlier at random, in order and one per cycle, and pulse_lead beats earlier
  // for the five-beat nsy_cfe schedule
  void schedule(long beat, long cycle) {
    const long cfe_k = beat - 15 + pulse_lead;
    const long cpe_k = beat - 33 + pulse_lead;
    if (cfe_k >= 0) {
      long at = cycle + 1 + long(jitter_() % 2);
      if (!cfe_due_.empty()) at = std::max(at, cfe_due_.back().first + 1);
      else at = std::max(at, last_cfe_ + 1);
      last_cfe_ = at;
      cfe_due_.push_back({at, cfe_k});
    }
    if (cpe_k >= 0) {
      long at = cycle + 1 + long(jitter_() % 3);
      if (!cpe_due_.empty()) at = std::max(at, cpe_due_.back().first + 1);
      else at = std::max(at, last_cpe_ + 1);
      last_cpe_ = at;
      cpe_due_.push_back({at, cpe_k});
    }
  }

 public:
  // causal VV estimate of window k on the outputs derotated by the NCO, wrapped to +-pi/M
  uint32_t vv_estimate(long k, bool stream_y, bool centred = false) const {
    const bool qpsk = cfg.mode == 1 || cfg.mode == 3;
    cd sum = 0.0;
    const long last = centred ? k + vv_beats / 2 : k;
    for (long j = last - vv_beats + 1; j <= last; j++) {
      if (j < 0 || j >= long(outputs.size())) continue;
      for (int l = 0; l < 8; l++) {
        const Cplx& c = stream_y ? outputs[j].y[l] : outputs[j].x[l];
        const double phi = 2 * M_PI * double(nco_phase(j, l)) / 4294967296.0;
        const cd z = cd(double(c.re), double(c.im)) * std::polar(1.0, -phi);
        sum += qpsk ? -(z * z * z * z) : z * z;
      }
    }
    const double theta = std::abs(sum) > 0 ? std::arg(sum) / (qpsk ? 4.0 : 2.0) : 0.0;
    return uint32_t(std::lround(theta / (2 * M_PI) * 65536.0)) & 0xffff;
  }

 private:

  void pack_beat(const BeatIn& b) {
    auto& w = top_->tr_eq_beat;
    for (int i = 0; i < 16; i++) {
      put(w, i * kCplxW, kSmpW, uint64_t(b.x[i].re));
      put(w, i * kCplxW + kSmpW, kSmpW, uint64_t(b.x[i].im));
      put(w, (16 + i) * kCplxW, kSmpW, uint64_t(b.y[i].re));
      put(w, (16 + i) * kCplxW + kSmpW, kSmpW, uint64_t(b.y[i].im));
    }
    const int s = kT2SideLsb;
    put(w, s + kSideMu, 16, b.side.mu);
    put(w, s + kSideSidx, 4, b.side.sidx);
    put(w, s + kSideDidx, 8, b.side.didx);
    put(w, s + kSideTag, 16, b.side.tag);
    put(w, s + kSideErase, 8, b.side.erase);
    put(w, s + kSideSlip, 1, b.side.slip);
    put(w, s + kSideMarker, 1, b.side.marker);
    put(w, s + kSideFade, 1, b.side.fade);
  }

  BeatOut unpack_out() {
    const auto& w = top_->eq_cfe_beat;
    BeatOut o;
    for (int i = 0; i < 8; i++) {
      o.x[i].re = sext(get(w, i * kCplxW, kSmpW), kSmpW);
      o.x[i].im = sext(get(w, i * kCplxW + kSmpW, kSmpW), kSmpW);
      o.y[i].re = sext(get(w, (8 + i) * kCplxW, kSmpW), kSmpW);
      o.y[i].im = sext(get(w, (8 + i) * kCplxW + kSmpW, kSmpW), kSmpW);
    }
    const int s = kSymSideLsb;
    o.side.mu = uint32_t(get(w, s + kSideMu, 16));
    o.side.sidx = uint32_t(get(w, s + kSideSidx, 4));
    o.side.didx = uint32_t(get(w, s + kSideDidx, 8));
    o.side.tag = uint32_t(get(w, s + kSideTag, 16));
    o.side.erase = uint32_t(get(w, s + kSideErase, 8));
    o.side.slip = get(w, s + kSideSlip, 1);
    o.side.marker = get(w, s + kSideMarker, 1);
    o.side.fade = get(w, s + kSideFade, 1);
    return o;
  }

  std::unique_ptr<VerilatedContext> ctx_;
  std::unique_ptr<Vnsy_eq> top_;
  std::mt19937 rng_;
  long cycles_ = 0;
  bool prev_map_valid_ = false;
  std::vector<long> accept_cycles_;
  std::deque<std::pair<long, long>> cfe_due_, cpe_due_;
  long cfe_sent_ = 0, cpe_sent_ = 0;
  long last_cfe_ = -1, last_cpe_ = -1;
  long accepted_since_flush_ = 0;
  bool flush_q_ = false;
  bool load_pending_ = false;
  int64_t read_re_ = 0;
  int64_t read_im_ = 0;
  std::mt19937 jitter_{12345};
};

// channel: pulse-shaped symbols, Jones matrix, noise, 10-bit samples
struct Channel {
  std::mt19937 rng;
  bool dp = true;
  bool qpsk = true;
  double amplitude = 170.0;
  double noise_rms = 0.0;
  double rolloff = 0.25;
  cd jones[2][2] = {{1.0, 0.0}, {0.0, 1.0}};
  std::vector<cd> sym_x, sym_y;
  std::vector<double> pulse;
  int span = 6;
  long next_beat = 0;
  uint32_t tag = 0;
  bool markers = true;
  uint32_t carrier_step = 0;
  double walk_rms = 0.0;
  double walk = 0.0;

  explicit Channel(uint32_t seed) : rng(seed) {
    for (int i = -2 * span; i <= 2 * span; i++) pulse.push_back(rrc(i * 0.5));
  }

  double rrc(double t) const {
    const double b = rolloff;
    const double pi = M_PI;
    if (std::fabs(t) < 1e-9) return 1.0 - b + 4.0 * b / pi;
    if (std::fabs(std::fabs(t) - 1.0 / (4.0 * b)) < 1e-9) {
      return b / std::sqrt(2.0) * ((1 + 2 / pi) * std::sin(pi / (4 * b)) + (1 - 2 / pi) * std::cos(pi / (4 * b)));
    }
    return (std::sin(pi * t * (1 - b)) + 4 * b * t * std::cos(pi * t * (1 + b))) /
           (pi * t * (1 - (4 * b * t) * (4 * b * t)));
  }

  // a negative theta draws a uniformly distributed state
  void random_jones(double theta_fixed = -1.0) {
    std::uniform_real_distribution<double> u(0.0, 1.0);
    const double theta_drawn = std::acos(std::sqrt(u(rng)));
    const double theta = theta_fixed >= 0.0 ? theta_fixed : theta_drawn;
    const double phi = 2 * M_PI * u(rng);
    const double psi = 2 * M_PI * u(rng);
    const double common = 2 * M_PI * u(rng);
    const cd a = std::polar(std::cos(theta), phi);
    const cd b = std::polar(std::sin(theta), psi);
    const cd g = std::polar(1.0, common);
    jones[0][0] = g * a;
    jones[0][1] = g * b;
    jones[1][0] = -g * std::conj(b);
    jones[1][1] = g * std::conj(a);
  }

  cd symbol() {
    const int bits = int(rng() & 3);
    const double r = (bits & 1) ? 1.0 : -1.0;
    const double i = (bits & 2) ? 1.0 : -1.0;
    if (!qpsk) return {r, 0.0};
    return {r / std::sqrt(2.0), i / std::sqrt(2.0)};
  }

  cd shaped(const std::vector<cd>& syms, long sample) {
    // sample index 2k is the centre of symbol k
    cd acc = 0.0;
    for (int i = -2 * span; i <= 2 * span; i++) {
      const long idx2 = sample - i;
      if (idx2 % 2 != 0) continue;
      const long k = idx2 / 2;
      if (k < 0 || k >= long(syms.size())) continue;
      acc += syms[k] * pulse[i + 2 * span];
    }
    return acc;
  }

  static int64_t quantize(double v) {
    long q = std::lround(v);
    if (q > 511) q = 511;
    if (q < -511) q = -511;
    return q;
  }

  BeatIn beat() {
    const long first_sym = next_beat * 8;
    while (long(sym_x.size()) < first_sym + 8 + span + 2) {
      sym_x.push_back(symbol());
      sym_y.push_back(dp ? symbol() : cd(0.0));
    }
    std::normal_distribution<double> nd(0.0, noise_rms);
    std::normal_distribution<double> wd(0.0, walk_rms);
    BeatIn b;
    for (int i = 0; i < 16; i++) {
      const long s = next_beat * 16 + i;
      const cd tx = shaped(sym_x, s);
      const cd ty = shaped(sym_y, s);
      // carrier at half a symbol per sample, phase walk once per symbol
      if (walk_rms > 0 && (i & 1) == 0) walk += wd(rng);
      const double turns = double(carrier_step) / 4294967296.0 * (double(s) / 2.0);
      const cd rot = std::polar(1.0, 2 * M_PI * (turns - std::floor(turns)) + walk);
      cd rx = rot * (jones[0][0] * tx + jones[0][1] * ty);
      cd ry = rot * (jones[1][0] * tx + jones[1][1] * ty);
      if (noise_rms > 0) {
        rx += cd(nd(rng), nd(rng));
        ry += cd(nd(rng), nd(rng));
      }
      b.x[i] = {quantize(amplitude * rx.real()), quantize(amplitude * rx.imag())};
      b.y[i] = {quantize(amplitude * ry.real()), quantize(amplitude * ry.imag())};
    }
    b.side.tag = tag & 0xffff;
    b.side.didx = uint32_t(next_beat & 0xff);
    b.side.mu = uint32_t((next_beat * 977) & 0xffff);
    b.side.sidx = uint32_t(next_beat & 0xf);
    b.side.erase = uint32_t((next_beat * 37) & 0xff);
    b.side.marker = markers && (next_beat % 13) == 0;
    tag += 1;
    next_beat++;
    return b;
  }
};

BeatIn random_beat(std::mt19937& rng, int range) {
  std::uniform_int_distribution<int> d(-range, range);
  BeatIn b;
  for (int i = 0; i < 16; i++) {
    b.x[i] = {d(rng), d(rng)};
    b.y[i] = {d(rng), d(rng)};
  }
  b.side.tag = rng() & 0xffff;
  b.side.mu = rng() & 0xffff;
  b.side.didx = rng() & 0xff;
  b.side.erase = rng() & 0xff;
  return b;
}

// normalized correlation of an output stream with a transmit stream at a lag
double correlation(const std::vector<BeatOut>& out, bool stream_y, const std::vector<cd>& tx, long from,
                   int lag) {
  cd cross = 0.0;
  double po = 0.0, pt = 0.0;
  for (long j = from; j < long(out.size()); j++) {
    for (int k = 0; k < 8; k++) {
      const long s = j * 8 + k + lag;
      if (s < 0 || s >= long(tx.size())) continue;
      const Cplx& c = stream_y ? out[j].y[k] : out[j].x[k];
      const cd o(double(c.re), double(c.im));
      cross += o * std::conj(tx[s]);
      po += std::norm(o);
      pt += std::norm(tx[s]);
    }
  }
  if (po <= 0 || pt <= 0) return 0.0;
  return std::abs(cross) / std::sqrt(po * pt);
}

// cases

// start taps on one rail: rnd(sum of s[i] * w[i], 9), saturated to +-511
int64_t start_filter(const std::array<int64_t, kTaps>& window) {
  int64_t sum = 0;
  for (int i = 0; i < kTaps; i++) sum += kStart[i] * window[i];
  return std::clamp<int64_t>((sum + 256) >> 9, -kSymMax, kSymMax);
}

bool case_start(long& checks) {
  bool ok = true;
  for (int mode = 0; mode < 4; mode++) {
    Bench b(11 + mode);
    b.cfg.mode = mode;
    std::mt19937 rng(100 + mode);
    for (int i = 0; i < 400; i++) b.send(random_beat(rng, 511));
    b.idle(3);

    // the start filter on the input samples directly, zero before beat 0
    const auto sample = [&](long at, bool y, bool imag) -> int64_t {
      if (at < 0) return 0;
      const Cplx& c = y ? b.accepted[at / kT2].y[at % kT2] : b.accepted[at / kT2].x[at % kT2];
      return imag ? c.im : c.re;
    };
    for (size_t j = 0; j < b.outputs.size(); j++) {
      for (int k = 0; k < 8; k++) {
        for (int stream = 0; stream < 2; stream++) {
          const bool y = stream == 1;
          Cplx want{};
          if (!y || mode >= 2) {
            std::array<int64_t, kTaps> re{};
            std::array<int64_t, kTaps> im{};
            for (int i = 0; i < kTaps; i++) {
              const long at = long(j) * kT2 + 2 * k + i - 3;
              re[i] = sample(at, y, false);
              im[i] = sample(at, y, true);
            }
            want = {start_filter(re), start_filter(im)};
          }
          const Cplx& got = y ? b.outputs[j].y[k] : b.outputs[j].x[k];
          b.res.check(got == want, y ? "start y" : "start x", long(j));
        }
      }
    }
    b.res.check(b.outputs.size() == 400 - 6, "output count", 0);
    checks += b.res.checks;
    ok = ok && b.res.errors == 0;
  }
  return ok;
}

bool run_adapt_freeze(bool dp, long& checks) {
  Bench b(dp ? 21 : 22);
  Channel ch(dp ? 31 : 32);
  ch.dp = dp;
  ch.random_jones();
  ch.noise_rms = 0.05;
  b.cfg.mode = dp ? 3 : 1;
  b.cfg.cma_en = true;
  b.cfg.cma_step = 6;
  for (int i = 0; i < 2500; i++) b.send(ch.beat());
  b.cfg.freeze = true;
  // repeat one beat while frozen, so every output after the pipeline fills is identical
  const BeatIn still = ch.beat();
  for (int i = 0; i < 1500; i++) b.send(i < 1000 ? ch.beat() : still);
  const size_t last = b.outputs.size() - 1;
  for (size_t j = last - 400; j < last; j++) {
    for (int k = 0; k < 8; k++) {
      b.res.check(b.outputs[j].x[k] == b.outputs[last].x[k], "frozen repeat x", long(j));
      b.res.check(b.outputs[j].y[k] == b.outputs[last].y[k], "frozen repeat y", long(j));
    }
  }
  checks += b.res.checks;
  return b.res.errors == 0;
}

bool case_fir_sp(long& checks) { return run_adapt_freeze(false, checks); }
bool case_fir_dp(long& checks) { return run_adapt_freeze(true, checks); }

constexpr uint32_t kDispersionBound = 100;

bool case_converge(long& checks) {
  bool ok = true;
  // the last state is close to an exchange of X and Y, so CMA pairs them crossed
  const std::vector<std::pair<uint32_t, double>> states = {{101u, -1.0}, {202u, -1.0}, {303u, -1.0}, {404u, 1.35}};
  for (const auto& [seed, theta] : states) {
    Bench b(seed);
    Channel ch(seed + 7);
    ch.random_jones(theta);
    ch.noise_rms = 0.03;
    b.cfg.mode = 3;
    b.cfg.cma_en = true;
    b.cfg.cma_step = 6;
    b.valid_rate = 0.8;
    for (int i = 0; i < 5000; i++) {
      b.cfg.cma_lane = i & 7;
      b.send(ch.beat());
    }
    const uint32_t disp = b.dispersion();
    std::printf("  seed %u: dispersion %u (bound %u)\n", seed, disp, kDispersionBound);
    b.res.check(b.dispersion_valid(), "dispersion valid", 0);
    b.res.check(disp < kDispersionBound, "dispersion bound", 0);
    // each output carries one transmit polarization
    const long from = long(b.outputs.size()) - 1000;
    double best[2][2] = {{0, 0}, {0, 0}};
    for (int o = 0; o < 2; o++) {
      for (int lag = -2; lag <= 2; lag++) {
        best[o][0] = std::max(best[o][0], correlation(b.outputs, o == 1, ch.sym_x, from, lag));
        best[o][1] = std::max(best[o][1], correlation(b.outputs, o == 1, ch.sym_y, from, lag));
      }
    }
    std::printf("  seed %u: |rho| X/x %.3f X/y %.3f Y/x %.3f Y/y %.3f\n", seed, best[0][0], best[0][1], best[1][0],
                best[1][1]);
    const bool straight = best[0][0] > 0.9 && best[1][1] > 0.9;
    const bool crossed = best[0][1] > 0.9 && best[1][0] > 0.9;
    b.res.check(straight || crossed, "polarization separation", 0);
    if (theta >= 0.0) b.res.check(crossed, "crossed pairing", 0);
    checks += b.res.checks;
    ok = ok && b.res.errors == 0;
  }
  return ok;
}

bool case_fade(long& checks) {
  Bench b(41);
  Channel ch(42);
  ch.random_jones();
  b.cfg.mode = 3;
  b.cfg.cma_en = true;
  b.cfg.cma_step = 6;
  std::mt19937 rng(43);
  for (int i = 0; i < 3000; i++) {
    BeatIn beat = ch.beat();
    if (i % 97 == 5) beat.side.slip = true;
    if (i % 211 == 17) beat.side.fade = true;
    if (i == 600) b.cfg.fade = {true, 700, false, 0};
    if (i == 900) b.cfg.fade = {true, 700, true, 800};
    if (i == 2000) b.cfg.fade = {true, 2100, true, 2300};
    b.send(beat);
  }
  b.idle(2);
  // fade flags follow the tags of the window beats
  for (size_t j = 0; j < b.outputs.size(); j++) {
    const uint32_t tag = b.accepted[j].side.tag;
    bool want = b.accepted[j].side.fade;
    want = want || (tag >= 700 && tag < 800) || (tag >= 2100 && tag < 2300);
    b.res.check(!want || b.outputs[j].side.fade, "fade flag", long(j));
  }
  checks += b.res.checks;
  return b.res.errors == 0;
}

bool case_decim_lane(long& checks) {
  Bench b(51);
  Channel ch(52);
  ch.random_jones();
  ch.noise_rms = 0.05;
  b.cfg.mode = 3;
  b.cfg.cma_en = true;
  std::mt19937 rng(53);
  for (int i = 0; i < 3400; i++) {
    if (i % 50 == 0) {
      b.cfg.cma_decim = int(rng() % 4);
      b.cfg.cma_lane = int(rng() % 8);
      // now and then an extreme step, to reach tap saturation and the all-shifted-out case
      const int extreme[] = {0, 1, 24, 25, 26, 31};
      b.cfg.cma_step = (rng() % 4 == 0) ? extreme[rng() % 6] : 3 + int(rng() % 9);
      b.cfg.cma_en = (rng() % 5) != 0;
    }
    if (i == 2000) b.cfg.cma_decim = 15;
    // step 0 is unstable and drives the taps into saturation
    if (i >= 2400) {
      b.cfg.cma_en = true;
      b.cfg.cma_decim = 0;
      b.cfg.cma_step = 0;
    }
    b.send(ch.beat());
  }
  std::printf("  saturating tap updates: %ld\n", b.model.tap_saturations());
  b.res.check(b.model.tap_saturations() > 0, "tap saturation reached", 0);
  checks += b.res.checks;
  return b.res.errors == 0;
}

// acquisition, then tracking with its own step and decimation, then both enables high
// decision errors of one output stream against one transmit stream, best lag and rotation,
// with the outputs derotated by the NCO and the testbench VV estimate
long decision_errors(const Bench& b, bool stream_y, const std::vector<cd>& tx, long from, bool qpsk,
                     bool centred = false) {
  const int turns = qpsk ? 4 : 2;
  long best = -1;
  for (int lag = -2; lag <= 2; lag++) {
    for (int q = 0; q < turns; q++) {
      long errors = 0;
      const cd amb = std::polar(1.0, 2 * M_PI * q / turns);
      // the causal estimate is wrapped to +-pi/M, so it is unwrapped here across windows
      double prev = 0.0;
      for (long j = from; j < long(b.outputs.size()); j++) {
        double vv = 2 * M_PI * double(int16_t(b.vv_estimate(j, stream_y, centred))) / 65536.0;
        if (j > from) {
          const double period = 2 * M_PI / turns;
          vv += period * std::round((prev - vv) / period);
        }
        prev = vv;
        for (int k = 0; k < 8; k++) {
          const long idx = j * 8 + k + lag;
          if (idx < 0 || idx >= long(tx.size())) continue;
          const Cplx& c = stream_y ? b.outputs[j].y[k] : b.outputs[j].x[k];
          const double phi = 2 * M_PI * double(b.nco_phase(j, k)) / 4294967296.0 + vv;
          const cd z = cd(double(c.re), double(c.im)) * std::polar(1.0, -phi) * amb;
          const cd t = tx[idx];
          const bool ok_re = (z.real() >= 0) == (t.real() >= 0);
          const bool ok_im = !qpsk || ((z.imag() >= 0) == (t.imag() >= 0));
          if (!(ok_re && ok_im)) errors++;
        }
      }
      if (best < 0 || errors < best) best = errors;
    }
  }
  return best;
}

// mean squared distance of the derotated outputs to their decisions, relative to 256^2
double decision_mse(const Bench& b, bool stream_y, long from, bool qpsk) {
  double sum = 0.0;
  long count = 0;
  for (long j = from; j < long(b.outputs.size()); j++) {
    const double vv = 2 * M_PI * double(int16_t(b.vv_estimate(j, stream_y))) / 65536.0;
    for (int k = 0; k < 8; k++) {
      const Cplx& c = stream_y ? b.outputs[j].y[k] : b.outputs[j].x[k];
      const double phi = 2 * M_PI * double(b.nco_phase(j, k)) / 4294967296.0 + vv;
      const cd z = cd(double(c.re), double(c.im)) * std::polar(1.0, -phi);
      cd d;
      if (qpsk) d = cd(z.real() >= 0 ? 181.0 : -181.0, z.imag() >= 0 ? 181.0 : -181.0);
      else d = cd(z.real() >= 0 ? 256.0 : -256.0, 0.0);
      sum += std::norm(z - d);
      count++;
    }
  }
  return count ? sum / count / 65536.0 : 1.0;
}

void carrier_setup(Bench& b, Channel& ch, uint32_t step) {
  b.cfg.dd_lms = true;
  ch.markers = false;
  ch.carrier_step = step;
  b.carrier_step = step;
  b.pulses = true;
}

bool case_track(long& checks) {
  bool ok = true;
  for (int dp = 0; dp < 2; dp++) {
    Bench b(111 + dp);
    Channel ch(113 + dp);
    ch.dp = dp == 1;
    ch.random_jones();
    ch.noise_rms = 0.05;
    ch.walk_rms = 0.002;
    carrier_setup(b, ch, 0x01000000u);
    b.pulse_lead = dp ? 4 : 0;
    b.cfg.mode = dp ? 3 : 1;
    b.cfg.cma_en = true;
    b.cfg.cma_step = 5;
    b.cfg.snr = 3000;
    for (int i = 0; i < 1600; i++) b.send(ch.beat());
    const eqref::Taps taps_acq = b.model.taps();

    // the CMA setting is made unusable, so only DD updates keep the taps stable
    std::mt19937 rng(115 + dp);
    b.cfg.cma_en = false;
    b.cfg.dd_en = true;
    b.cfg.cma_step = 0;
    b.cfg.cma_decim = 2;
    for (int i = 0; i < 3000; i++) {
      if (i % 50 == 0 && i < 1500) {
        b.cfg.dd_step = 5 + int(rng() % 4);
        b.cfg.dd_decim = int(rng() % 4);
        b.cfg.cma_lane = int(rng() % 8);
        b.cfg.snr = int(rng() % 6000);
      }
      if (i == 1500) {
        b.cfg.dd_step = 7;
        b.cfg.dd_decim = 0;
        b.cfg.snr = 5000;
      }
      b.send(ch.beat());
    }
    const long dd_updates = b.model.dd_updates();
    const long from = long(b.outputs.size()) - 500;
    const double mse = decision_mse(b, false, from, true);
    std::printf("  %s: %ld DD updates, decision mse %.4f\n", dp ? "dp" : "sp", dd_updates, mse);
    b.res.check(dd_updates > 1000, "DD updates applied", 0);
    b.res.check(!(b.model.taps() == taps_acq), "taps adapt in the DD setting", 0);
    b.res.check(b.model.dd_active(), "dd active", 0);

    // both enables high, the CMA setting applies
    b.cfg.cma_en = true;
    b.cfg.cma_step = 9;
    b.cfg.cma_decim = 1;
    b.cfg.dd_step = 2;
    b.cfg.dd_decim = 3;
    for (int i = 0; i < 600; i++) b.send(ch.beat());
    b.res.check(!b.model.dd_active(), "dd inactive with cma_en", 0);
    b.res.check(b.model.tap_saturations() == 0, "no saturation", 0);
    checks += b.res.checks;
    ok = ok && b.res.errors == 0;
  }
  return ok;
}

// dd_en with dd_lms low keeps the CMA tracking setting
bool case_cma_track(long& checks) {
  bool ok = true;
  for (int dp = 0; dp < 2; dp++) {
    Bench b(111 + dp);
    Channel ch(113 + dp);
    ch.dp = dp == 1;
    ch.random_jones();
    ch.noise_rms = 0.05;
    b.cfg.mode = dp ? 3 : 1;
    b.cfg.cma_en = true;
    b.cfg.cma_step = 5;
    for (int i = 0; i < 1600; i++) b.send(ch.beat());
    const uint32_t disp_acq = b.dispersion();
    const eqref::Taps taps_acq = b.model.taps();

    // the acquisition setting is made unusable, so only the tracking setting keeps the taps stable
    std::mt19937 rng(115 + dp);
    b.cfg.cma_en = false;
    b.cfg.dd_en = true;
    b.cfg.cma_step = 0;
    b.cfg.cma_decim = 2;
    for (int i = 0; i < 3000; i++) {
      if (i % 50 == 0 && i < 1500) {
        b.cfg.dd_step = 6 + int(rng() % 4);
        b.cfg.dd_decim = int(rng() % 4);
        b.cfg.cma_lane = int(rng() % 8);
      }
      if (i == 1500) {
        b.cfg.dd_step = 7;
        b.cfg.dd_decim = 0;
      }
      b.send(ch.beat());
    }
    const uint32_t disp_trk = b.dispersion();
    const eqref::Taps taps_trk = b.model.taps();
    std::printf("  %s: dispersion %u after acquisition, %u after tracking\n", dp ? "dp" : "sp", disp_acq,
                disp_trk);
    b.res.check(!(taps_trk == taps_acq), "taps adapt while tracking", 0);
    b.res.check(disp_trk < disp_acq, "tracking continues convergence", 0);

    // both enables high, the acquisition setting applies
    b.cfg.cma_en = true;
    b.cfg.cma_step = 9;
    b.cfg.cma_decim = 1;
    b.cfg.dd_step = 2;
    b.cfg.dd_decim = 3;
    for (int i = 0; i < 600; i++) b.send(ch.beat());
    b.res.check(b.model.tap_saturations() == 0, "no saturation", 0);
    checks += b.res.checks;
    ok = ok && b.res.errors == 0;
  }
  return ok;
}

bool case_dd_converge(long& checks) {
  bool ok = true;
  for (int dp = 0; dp < 2; dp++) {
    const bool qpsk = dp == 1;
    double mse[2] = {0, 0};
    long errors[2] = {0, 0};
    // run 0 switches to DD, run 1 continues CMA on the same input
    for (int run = 0; run < 2; run++) {
      Bench b(121 + dp);
      Channel ch(123 + dp);
      ch.dp = dp == 1;
      ch.qpsk = qpsk;
      ch.random_jones();
      ch.noise_rms = 0.08;
      ch.walk_rms = 0.002;
      carrier_setup(b, ch, 0x04000000u);
      b.cfg.mode = dp ? 3 : 0;
      b.cfg.cma_en = true;
      b.cfg.cma_step = 6;
      b.cfg.dd_step = 7;
      b.cfg.snr = 4500;
      b.valid_rate = 0.8;
      for (int i = 0; i < 6000; i++) {
        if (i == 2000 && run == 0) {
          b.cfg.cma_en = false;
          b.cfg.dd_en = true;
        }
        b.send(ch.beat());
      }
      const long from = long(b.outputs.size()) - 1000;
      mse[run] = decision_mse(b, false, from, qpsk);
      errors[run] = decision_errors(b, false, ch.sym_x, from, qpsk) + decision_errors(b, false, ch.sym_y, from, qpsk);
      if (dp) {
        mse[run] = 0.5 * (mse[run] + decision_mse(b, true, from, qpsk));
        // one transmit stream per output, so the better pairing counts
        const long straight = decision_errors(b, false, ch.sym_x, from, qpsk) + decision_errors(b, true, ch.sym_y, from, qpsk);
        const long crossed = decision_errors(b, false, ch.sym_y, from, qpsk) + decision_errors(b, true, ch.sym_x, from, qpsk);
        errors[run] = std::min(straight, crossed);
      } else {
        errors[run] = decision_errors(b, false, ch.sym_x, from, qpsk);
      }
      if (run == 0) b.res.check(b.model.dd_updates() > 2000, "DD updates applied", 0);
      checks += b.res.checks;
      ok = ok && b.res.errors == 0;
    }
    std::printf("  %s: decision mse %.4f with DD, %.4f with CMA only, errors %ld and %ld\n",
                qpsk ? "dp-qpsk" : "sp-bpsk", mse[0], mse[1], errors[0], errors[1]);
    checks += 2;
    // in SP-BPSK the DD error also carries the noise across the real axis, so DD only has to
    // stay near CMA tracking there
    const bool near = qpsk ? mse[0] < mse[1] : mse[0] <= 1.05 * mse[1];
    ok = ok && errors[0] == 0 && near;
  }
  return ok;
}

// acceptance linewidth, 2 x 300 kHz at 2.5 GBaud, DP-QPSK at 9.8 dB, scored with a centred
// testbench VV phase so that both runs see the same reference
bool case_dd_linewidth(long& checks) {
  long errors[2] = {0, 0};
  long total = 0;
  for (int run = 0; run < 2; run++) {
    Bench b(171);
    Channel ch(173);
    ch.random_jones();
    ch.noise_rms = 0.229;
    ch.walk_rms = std::sqrt(2 * M_PI * 600e3 / 2.5e9);
    carrier_setup(b, ch, 0x02000000u);
    b.cfg.mode = 3;
    b.cfg.cma_en = true;
    b.cfg.cma_step = 6;
    b.cfg.dd_step = 7;
    b.cfg.snr = 2445;
    b.valid_rate = 0.8;
    for (int i = 0; i < 6000; i++) {
      if (i == 2000 && run == 0) {
        b.cfg.cma_en = false;
        b.cfg.dd_en = true;
      }
      b.send(ch.beat());
    }
    const long from = long(b.outputs.size()) - 3000;
    const long straight = decision_errors(b, false, ch.sym_x, from, true, true) +
                          decision_errors(b, true, ch.sym_y, from, true, true);
    const long crossed = decision_errors(b, false, ch.sym_y, from, true, true) +
                         decision_errors(b, true, ch.sym_x, from, true, true);
    errors[run] = std::min(straight, crossed);
    total = 2 * 8 * 3000;
    if (run == 0) b.res.check(b.model.dd_updates() > 2000, "DD updates applied", 0);
    checks += b.res.checks;
    if (b.res.errors) return false;
  }
  std::printf("  decision errors %ld with DD, %ld with CMA only, of %ld\n", errors[0], errors[1], total);
  // no worse than CMA alone within three standard deviations of the CMA count
  checks++;
  return double(errors[0]) <= double(errors[1]) + 3.0 * std::sqrt(double(errors[1]) + 1.0);
}

bool case_dd_latency(long& checks) {
  bool ok = true;
  // SP-QPSK has the 9-beat loop, DP-BPSK one more error stage
  for (const auto& [mode, expected] : std::vector<std::pair<int, int>>{{1, 9}, {2, 10}}) {
    Bench b(131);
    b.cfg.mode = mode;
    b.pulses = true;
    b.cfg.dd_lms = true;
    b.cfg.dd_en = true;
    b.cfg.dd_step = 0;
    b.cfg.dd_decim = 6;
    b.cfg.snr = 5000;
    b.valid_rate = 0.3;
    BeatIn still;
    for (int i = 0; i < 16; i++) {
      still.x[i] = {100, -40};
      still.y[i] = {-30, 90};
    }
    for (int i = 0; i < 100; i++) b.send(still);
    // window 64 is the first one selected with both phases available
    int first_change = -1;
    for (size_t j = 65; j < b.outputs.size(); j++) {
      if (!(b.outputs[j].x[0] == b.outputs[64].x[0])) {
        first_change = int(j);
        break;
      }
    }
    const int latency = first_change - 64;
    std::printf("  mode %d: DD loop latency %d windows (limit 24)\n", mode, latency);
    b.res.check(b.outputs[64].x[0] == b.outputs[1].x[0], "no update before window 64", 0);
    b.res.check(first_change > 0 && latency <= 24, "dd loop latency within 24", latency);
    b.res.check(latency == expected, "dd loop latency as specified", latency);
    checks += b.res.checks;
    ok = ok && b.res.errors == 0;
  }
  return ok;
}

int snr_offset(int snr) {
  if (snr >= 4096) return 0;
  if (snr >= 2048) return 1;
  if (snr >= 1024) return 2;
  if (snr >= 512) return 3;
  return 4;
}

bool case_snr_step(long& checks) {
  Bench b(141);
  Channel ch(142);
  ch.random_jones();
  ch.noise_rms = 0.05;
  carrier_setup(b, ch, 0);
  b.cfg.mode = 3;
  b.cfg.cma_en = true;
  b.cfg.cma_step = 6;
  for (int i = 0; i < 800; i++) b.send(ch.beat());
  b.cfg.cma_en = false;
  b.cfg.dd_en = true;
  const int snrs[] = {0, 511, 512, 1023, 1024, 2047, 2048, 4095, 4096, 65535, 300};
  for (int base : {7, 0, 30, 28}) {
    b.cfg.dd_step = base;
    for (int snr : snrs) {
      b.cfg.snr = snr;
      for (int i = 0; i < 20; i++) b.send(ch.beat());
      const int want = std::min(base + snr_offset(snr), 31);
      b.res.check(b.dd_step_status() == want, "snr step table", snr);
    }
    b.cfg.dd_step = 7;
    b.cfg.snr = 4500;
    for (int i = 0; i < 100; i++) b.send(ch.beat());
  }
  checks += b.res.checks;
  return b.res.errors == 0;
}

bool case_dd_hold(long& checks) {
  Bench b(151);
  Channel ch(152);
  ch.random_jones();
  ch.noise_rms = 0.05;
  carrier_setup(b, ch, 0x00800000u);
  b.pulse_lead = 4;
  b.cfg.mode = 3;
  b.cfg.cma_en = true;
  b.cfg.cma_step = 6;
  b.cfg.snr = 4500;
  for (int i = 0; i < 1500; i++) b.send(ch.beat());
  b.cfg.cma_en = false;
  b.cfg.dd_en = true;
  const long before = b.model.dd_updates();
  std::mt19937 rng(153);
  long quiet_from = -1;
  for (int i = 0; i < 3000; i++) {
    BeatIn beat = ch.beat();
    if (i % 301 == 40) beat.side.marker = true;
    if (i % 401 == 90) beat.side.slip = true;
    if (i % 503 == 150) beat.side.fade = true;
    if (i == 1200) b.cfg.fade = {true, uint32_t(beat.side.tag + 5), true, uint32_t(beat.side.tag + 60)};
    if (i % 353 == 200) {
      b.cfg.map_valid = true;
      b.cfg.map_swap = rng() & 1;
      b.cfg.map_dx = int(rng() % 3);
      b.cfg.map_dy = int(rng() % 3);
    } else if (i % 353 == 280) {
      // the same map again, which must not hold the DD updates
      b.cfg.map_valid = true;
    } else {
      b.cfg.map_valid = false;
    }
    if (i == 2900) quiet_from = b.model.dd_updates();
    // a run of reloads, which must refresh psi and settle again
    b.cfg.ortho = i % 701 >= 600 && i % 701 < 606;
    b.send(beat);
  }
  b.cfg.ortho = false;
  std::printf("  %ld reload events and %ld reload marks\n", b.reload_events, b.reload_marks);
  b.res.check(b.reload_events == 4 && b.reload_marks == 4, "one report and one mark per reload run", 0);
  const long during = b.model.dd_updates() - before;
  std::printf("  %ld DD updates over 3,000 beats with holds\n", during);
  b.res.check(during > 500 && during < 3000 - 400, "some windows held, others updated", 0);
  b.res.check(quiet_from >= 0, "reached the end", 0);
  checks += b.res.checks;
  return b.res.errors == 0;
}

// the dd wait of nsy_sup switches between the DD and the CMA tracking setting
bool case_dd_wait(long& checks) {
  Bench b(171);
  Channel ch(172);
  ch.random_jones();
  ch.noise_rms = 0.05;
  carrier_setup(b, ch, 0x00800000u);
  b.pulse_lead = 4;
  b.cfg.mode = 3;
  b.cfg.cma_en = true;
  b.cfg.cma_step = 6;
  b.cfg.dd_lms = true;
  b.cfg.snr = 4500;
  for (int i = 0; i < 1500; i++) b.send(ch.beat());
  b.cfg.cma_en = false;
  b.cfg.dd_en = true;
  long waits_idle = 0;
  long runs_active = 0;
  for (int i = 0; i < 3000; i++) {
    b.cfg.dd_wait = (i / 300) % 2 == 0;
    // the last windows of each run show the setting of that run in the status
    if (i % 300 == 299) {
      const bool active = b.dd_active_status();
      if (b.cfg.dd_wait && !active) waits_idle++;
      if (!b.cfg.dd_wait && active) runs_active++;
    }
    b.send(ch.beat());
  }
  b.cfg.dd_wait = false;
  std::printf("  %ld of 5 waits without DD updates, %ld of 5 runs with them, %ld DD updates\n", waits_idle,
              runs_active, b.model.dd_updates());
  b.res.check(waits_idle == 5 && runs_active == 5, "dd_wait selects CMA tracking", 0);
  checks += b.res.checks;
  return b.res.errors == 0;
}

bool case_tap_window(long& checks) {
  Bench b(161);
  Channel ch(162);
  ch.random_jones();
  ch.noise_rms = 0.05;
  carrier_setup(b, ch, 0x00400000u);
  b.pulse_lead = 2;
  b.cfg.mode = 3;
  b.cfg.cma_en = true;
  b.cfg.cma_step = 6;
  b.cfg.snr = 4500;
  std::mt19937 rng(163);
  std::uniform_int_distribution<int> acc(-(1 << 22), (1 << 22));
  long loads = 0;
  for (int i = 0; i < 5000; i++) {
    if (i == 2500) {
      b.cfg.cma_en = false;
      b.cfg.dd_en = true;
    }
    b.cfg.snap = rng() % 7 == 0;
    b.cfg.index = int(rng() % 32);
    b.cfg.write = int(rng() % 4);
    b.cfg.data_re = acc(rng);
    b.cfg.data_im = acc(rng);
    // loads of an identity-like set, so adaptation goes on from sane taps
    if (i % 400 == 399) {
      for (int k = 0; k < 28; k++) {
        b.cfg.index = k;
        b.cfg.write = 3;
        const eqref::Taps& now = b.model.taps();
        b.cfg.data_re = now[k / 7][k % 7].re + (rng() % 64) - 32;
        b.cfg.data_im = now[k / 7][k % 7].im + (rng() % 64) - 32;
        // the most negative word on an outer tap of hxy, which the window clamps
        if (k == 7 && loads == 3) b.cfg.data_re = -(int64_t(1) << 23);
        b.cfg.load = k == 27;
        b.cycle(nullptr);
      }
      b.cfg.load = false;
      b.cfg.write = 0;
      loads++;
    }
    // loads land with beats 400k, together with ortho or with freeze in turn
    b.cfg.ortho = i % 800 == 0;
    b.cfg.freeze = i % 800 == 400 || i % 400 == 1;
    // a pending load dropped by a flush, and a load requested in a flush cycle ignored
    if (i % 1000 == 777) {
      b.cfg.load = true;
      b.cycle(nullptr);
      b.cfg.load = false;
      b.cfg.flush = true;
      b.cycle(nullptr);
      b.cfg.load = true;
      b.cycle(nullptr);
      b.cfg.load = false;
      b.cfg.flush = false;
    }
    b.send(ch.beat());
    b.cfg.write = 0;
  }
  std::printf("  %ld loads, %ld read checks\n", loads, b.read_checks);
  b.res.check(loads >= 12, "loads made", 0);
  checks += b.res.checks;
  return b.res.errors == 0;
}

// correlation of an output stream with a transmit stream, with the channel carrier removed
double correlation_derotated(const std::vector<BeatOut>& out, bool stream_y, const std::vector<cd>& tx, long from,
                             int lag, uint32_t carrier_step) {
  cd cross = 0.0;
  double po = 0.0, pt = 0.0;
  for (long j = from; j < long(out.size()); j++) {
    for (int k = 0; k < 8; k++) {
      const long s = j * 8 + k + lag;
      if (s < 0 || s >= long(tx.size())) continue;
      const Cplx& c = stream_y ? out[j].y[k] : out[j].x[k];
      const double turns = double(carrier_step) / 4294967296.0 * double(s);
      const cd o = cd(double(c.re), double(c.im)) * std::polar(1.0, -2 * M_PI * (turns - std::floor(turns)));
      cross += o * std::conj(tx[s]);
      po += std::norm(o);
      pt += std::norm(tx[s]);
    }
  }
  if (po <= 0 || pt <= 0) return 0.0;
  return std::abs(cross) / std::sqrt(po * pt);
}

// each output must carry a different transmit polarization
bool separated(Bench& b, const Channel& ch, const char* label) {
  const long from = long(b.outputs.size()) - 1000;
  double best[2][2] = {{0, 0}, {0, 0}};
  for (int o = 0; o < 2; o++) {
    for (int lag = -2; lag <= 2; lag++) {
      best[o][0] = std::max(best[o][0], correlation_derotated(b.outputs, o == 1, ch.sym_x, from, lag, ch.carrier_step));
      best[o][1] = std::max(best[o][1], correlation_derotated(b.outputs, o == 1, ch.sym_y, from, lag, ch.carrier_step));
    }
  }
  std::printf("  %s: |rho| X/x %.3f X/y %.3f Y/x %.3f Y/y %.3f\n", label, best[0][0], best[0][1], best[1][0],
              best[1][1]);
  const bool straight = best[0][0] > 0.9 && best[1][1] > 0.9;
  const bool crossed = best[0][1] > 0.9 && best[1][0] > 0.9;
  return straight || crossed;
}

bool case_bpsk_mixed(long& checks) {
  bool ok = true;
  const double h = std::sqrt(0.5);
  // the axis of q is exact only at offsets of a multiple of Rs/8, so Rs/32 and Rs/16 are run too
  const uint32_t steps[5] = {0x20000000u, 0x08000000u, 0x10000000u, 0x08000000u, 0x10000000u};
  for (int state = 0; state < 5; state++) {
    Bench b(801 + state);
    Channel ch(811 + state);
    ch.qpsk = false;
    ch.noise_rms = 0.05;
    ch.carrier_step = steps[state];
    if (state < 3) {
      ch.jones[0][0] = h;
      ch.jones[0][1] = cd(0.0, h);
      ch.jones[1][0] = h;
      ch.jones[1][1] = cd(0.0, -h);
    } else {
      ch.random_jones();
    }
    b.cfg.mode = 2;
    b.cfg.cma_en = true;
    b.cfg.cma_step = 5;
    b.valid_rate = 0.8;
    for (int i = 0; i < 6000; i++) {
      b.cfg.cma_lane = (i / 7) & 7;
      b.send(ch.beat());
    }
    char label[32];
    std::snprintf(label, sizeof(label), "%s state, Rs/%u", state < 3 ? "mixed" : "random",
                  unsigned(0x100000000ull / steps[state]));
    std::printf("  %s: %ld detector reloads\n", label, b.model.degens());
    b.res.check(separated(b, ch, label), "DP-BPSK separation", 0);
    checks += b.res.checks;
    ok = ok && b.res.errors == 0;
  }
  return ok;
}

// saturated DP-BPSK outputs and -512 inputs, where the separation term is largest
bool case_sep_saturate(long& checks) {
  Bench b(831);
  std::mt19937 rng(832);
  b.cfg.mode = 2;
  b.cfg.cma_en = true;
  b.cfg.cma_step = 4;
  // taps of gain 3 on both rows drive the outputs to the rails
  for (int k = 0; k < 28; k++) {
    b.cfg.index = k;
    b.cfg.write = 3;
    const bool centre = k % 7 == 3;
    b.cfg.data_re = centre && (k / 7 == 0 || k / 7 == 3) ? 3 * (1 << 21) : (k / 7 == 1 && centre ? (1 << 21) : 0);
    b.cfg.data_im = k / 7 == 2 && centre ? (1 << 21) : 0;
    b.cfg.load = k == 27;
    b.cycle(nullptr);
  }
  b.cfg.load = false;
  b.cfg.write = 0;
  for (int i = 0; i < 600; i++) {
    BeatIn beat = random_beat(rng, 511);
    for (int k = 0; k < 16; k += 5) {
      beat.x[k] = {-512, -512};
      beat.y[k] = {-512, 511};
    }
    b.send(beat);
  }
  std::printf("  %ld saturated tap updates\n", b.model.tap_saturations());
  checks += b.res.checks;
  return b.res.errors == 0;
}

// loads a tap set through the staging buffer, with the Y row copied from the X row if asked
void load_taps(Bench& b, const eqref::Taps& taps, bool copy_x) {
  for (int k = 0; k < 28; k++) {
    const int branch = k / 7;
    const int source = copy_x ? (branch == 2 ? 0 : (branch == 3 ? 1 : branch)) : branch;
    b.cfg.index = k;
    b.cfg.write = 3;
    b.cfg.data_re = taps[source][k % 7].re;
    b.cfg.data_im = taps[source][k % 7].im;
    b.cfg.load = k == 27;
    b.cycle(nullptr);
  }
  b.cfg.load = false;
  b.cfg.write = 0;
}

// both rows on one polarization after a load, which the detector must undo
bool case_degenerate(long& checks) {
  Bench b(821);
  Channel ch(822);
  ch.random_jones();
  ch.noise_rms = 0.03;
  b.cfg.mode = 3;
  b.cfg.cma_en = true;
  b.cfg.cma_step = 6;
  for (int i = 0; i < 2000; i++) b.send(ch.beat());
  const eqref::Taps now = b.model.taps();
  for (int k = 0; k < 28; k++) {
    const int branch = k / 7;
    // the Y row takes the X row: hyx = hxx, hyy = hxy
    const int source = branch == 2 ? 0 : (branch == 3 ? 1 : branch);
    b.cfg.index = k;
    b.cfg.write = 3;
    b.cfg.data_re = now[source][k % 7].re;
    b.cfg.data_im = now[source][k % 7].im;
    b.cfg.load = k == 27;
    b.cycle(nullptr);
  }
  b.cfg.load = false;
  b.cfg.write = 0;
  const long before = b.model.degens();
  for (int i = 0; i < 4000; i++) b.send(ch.beat());
  const long reloads = b.model.degens() - before;
  std::printf("  %ld detector reloads after the load\n", reloads);
  b.res.check(reloads >= 1, "degenerate rows reloaded", 0);
  std::printf("  %ld reload events and %ld reload marks\n", b.reload_events, b.reload_marks);
  b.res.check(b.reload_events >= 1 && b.reload_marks >= 1, "reload reported and marked", 0);
  b.res.check(separated(b, ch, "after reload"), "polarization separation", 0);

  // degenerate again until the detector is within 10 % of its threshold, then a good load
  // that no reload may overwrite, although the samples in flight would cross it
  const eqref::Taps good = b.model.taps();
  load_taps(b, good, true);
  const long before_copy = b.model.degens();
  while (b.model.degen_level() < (int64_t(1) << 21) * 9 / 10 && b.model.degens() == before_copy) b.send(ch.beat());
  std::printf("  detector level %lld of %lld before the good load\n", static_cast<long long>(b.model.degen_level()),
              static_cast<long long>(int64_t(1) << 21));
  b.res.check(b.model.degens() == before_copy, "threshold not yet met before the good load", 0);
  const long before_good = b.model.degens();
  load_taps(b, good, false);
  for (int i = 0; i < 1500; i++) b.send(ch.beat());
  std::printf("  %ld detector reloads after a good load\n", b.model.degens() - before_good);
  b.res.check(b.model.degens() == before_good, "no reload over a load", 0);
  b.res.check(separated(b, ch, "after the good load"), "polarization separation", 0);
  checks += b.res.checks;
  return b.res.errors == 0;
}

bool case_ortho(long& checks) {
  Bench b(61);
  Channel ch(62);
  ch.random_jones();
  b.cfg.mode = 3;
  b.cfg.cma_en = true;
  b.cfg.cma_step = 6;
  for (int i = 0; i < 3000; i++) {
    b.cfg.ortho = (i == 1500) || (i == 2200) || (i == 2201);
    b.cfg.freeze = (i == 2201);
    b.send(ch.beat());
  }
  checks += b.res.checks;
  return b.res.errors == 0;
}

bool case_map(long& checks) {
  Bench b(71);
  Channel ch(72);
  ch.random_jones();
  b.cfg.mode = 3;
  b.cfg.cma_en = true;
  b.cfg.cma_step = 6;
  std::mt19937 rng(73);
  for (int i = 0; i < 2500; i++) {
    // dense, medium and sparse beats, the switching beat must not depend on the rate
    b.valid_rate = i < 1200 ? 1.0 : (i < 1900 ? 0.6 : 0.15);
    if (i > 500 && rng() % 40 == 0) {
      b.cfg.map_valid = true;
      b.cfg.map_swap = rng() & 1;
      b.cfg.map_dx = int(rng() % 4);
      b.cfg.map_dy = int(rng() % 4);
      // hold the request for one to three cycles, with or without beats
      const int hold = 1 + int(rng() % 3);
      for (int h = 0; h < hold; h++) {
        if (rng() & 1) {
          b.cycle(nullptr);
        } else {
          const BeatIn beat = ch.beat();
          b.cycle(&beat);
        }
      }
      b.cfg.map_valid = false;
      if (rng() & 1) b.cycle(nullptr);
    }
    b.send(ch.beat());
  }
  checks += b.res.checks;
  return b.res.errors == 0;
}

bool case_flush(long& checks) {
  Bench b(81);
  Channel ch(82);
  ch.random_jones();
  b.cfg.mode = 3;
  b.cfg.cma_en = true;
  b.cfg.cma_step = 6;
  for (int round = 0; round < 3; round++) {
    const size_t before = b.outputs.size();
    for (int i = 0; i < 800; i++) {
      b.send(ch.beat());
      if (i < 6) b.res.check(b.outputs.size() == before, "no output before the pipeline fills", long(i));
    }
    // a pending request is dropped by the flush, and one held across it never rises
    b.cfg.map_valid = true;
    b.cfg.map_swap = true;
    b.cycle(nullptr);
    b.cfg.map_valid = round == 1;
    b.cfg.flush = true;
    const BeatIn dropped = ch.beat();
    b.cycle(&dropped);
    b.cycle(nullptr);
    b.cfg.flush = false;
    b.cycle(nullptr);
    b.cfg.map_valid = false;
  }
  checks += b.res.checks;
  return b.res.errors == 0;
}

bool case_loop_latency(long& checks) {
  bool ok = true;
  // SP-QPSK has the 9-beat loop, DP-BPSK one more error stage
  for (const auto& [mode, latency] : std::vector<std::pair<int, int>>{{1, 9}, {2, 10}}) {
    Bench b(91);
    b.cfg.mode = mode;
    b.cfg.cma_en = true;
    b.cfg.cma_step = 0;
    b.cfg.cma_decim = 15;
    b.valid_rate = 0.3;
    BeatIn still;
    for (int i = 0; i < 16; i++) {
      still.x[i] = {100, -40};
      still.y[i] = {-30, 90};
    }
    for (int i = 0; i < 40; i++) b.send(still);
    // only window 0 adapts, windows 1 on see the same samples until the update lands
    int first_change = -1;
    for (size_t j = 2; j < b.outputs.size(); j++) {
      if (!(b.outputs[j].x[0] == b.outputs[1].x[0])) {
        first_change = int(j);
        break;
      }
    }
    std::printf("  mode %d: first window using the update: %d\n", mode, first_change);
    b.res.check(first_change == latency, "cma loop latency", first_change);
    checks += b.res.checks;
    ok = ok && b.res.errors == 0;
  }
  return ok;
}

bool case_sp_gating(long& checks) {
  bool ok = true;
  for (int mode = 0; mode < 2; mode++) {
    Bench b(95 + mode);
    Channel ch(97 + mode);
    ch.dp = true;
    ch.qpsk = mode == 1;
    ch.random_jones();
    b.cfg.mode = mode;
    b.cfg.cma_en = true;
    b.cfg.cma_step = 6;
    for (int i = 0; i < 1500; i++) b.send(ch.beat());
    for (const auto& o : b.outputs) {
      for (int k = 0; k < 8; k++) b.res.check(o.y[k] == Cplx{}, "sp y zero", 0);
    }
    checks += b.res.checks;
    ok = ok && b.res.errors == 0;
  }
  return ok;
}

}  // namespace

int main(int argc, char** argv) {
  nsy_tb::keep_arguments(argc, argv);
  const std::string only = argc > 1 && argv[1][0] != '+' ? argv[1] : "";
  struct Case {
    const char* name;
    std::function<bool(long&)> run;
  };
  const std::vector<Case> cases = {
      {"start", case_start},         {"fir_sp", case_fir_sp},         {"fir_dp", case_fir_dp},
      {"converge", case_converge},   {"fade", case_fade},             {"decim_lane", case_decim_lane},
      {"track", case_track},         {"ortho", case_ortho},         {"map", case_map},               {"flush", case_flush},
      {"loop_latency", case_loop_latency}, {"sp_gating", case_sp_gating},
      {"dd_converge", case_dd_converge}, {"dd_latency", case_dd_latency}, {"snr_step", case_snr_step},
      {"dd_hold", case_dd_hold},         {"tap_window", case_tap_window},
      {"dd_linewidth", case_dd_linewidth}, {"cma_track", case_cma_track},
      {"bpsk_mixed", case_bpsk_mixed}, {"degenerate", case_degenerate}, {"dd_wait", case_dd_wait}, {"sep_saturate", case_sep_saturate},
  };
  int passed = 0, failed = 0;
  for (const auto& c : cases) {
    if (!only.empty() && only != c.name) continue;
    long checks = 0;
    const bool ok = c.run(checks);
    std::printf("%-14s %s (%ld checks)\n", c.name, ok ? "pass" : "FAIL", checks);
    if (ok && checks > 0) passed++;
    else failed++;
  }
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed == 0 ? 0 : 1;
}
