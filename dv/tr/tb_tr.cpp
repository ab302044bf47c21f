#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vtb_tr_top.h"
#include "verilated.h"

namespace {

constexpr int kLanes = 16;
constexpr int kSmpMax = 511;
constexpr long double kHalfSymbol = 2147483648.0L;

struct Score {
  int passed = 0;
  int failed = 0;
  int reported = 0;
  void check(bool ok, const char *what, long long a = 0, long long b = 0) {
    if (ok) {
      passed++;
      return;
    }
    failed++;
    if (reported++ < 20) std::printf("  check failed: %s (%lld, %lld)\n", what, a, b);
  }
};

uint32_t recip_of(uint32_t step) {
  unsigned __int128 num = ((unsigned __int128)1 << 48) + step / 2;
  return (uint32_t)(num / step);
}

uint32_t step_of(long double sps) { return (uint32_t)std::llround(4294967296.0L / sps); }

int clamp_sample(long double v) {
  long long r = std::llround(v);
  if (r > kSmpMax) r = kSmpMax;
  if (r < -kSmpMax) r = -kSmpMax;
  return (int)r;
}

// the command line, so that +verilator+rand+reset and +verilator+seed reach the context of every harness
int g_argc = 0;
char **g_argv = nullptr;

VerilatedContext *new_context() {
  VerilatedContext *context = new VerilatedContext;
  context->commandArgs(g_argc, g_argv);
  return context;
}

// one rail of the input, indexed by absolute sample
using Signal = std::function<int(int rail, long long s)>;

// input beats that fill the anti-alias filter ahead of the first loop beat
constexpr long long kFill = 2;

struct OutBeat {
  int x_re[kLanes], x_im[kLanes], y_re[kLanes], y_im[kLanes];
  bool fade, marker, slip;
  unsigned erase, tag, didx, sidx, mu;
  uint32_t step;
  bool slip_sts;
  uint64_t in_beat;
};

struct Harness {
  std::unique_ptr<VerilatedContext> ctx;
  std::unique_ptr<Vtb_tr_top> top;
  Signal signal;
  std::vector<OutBeat> outs;
  long long beats = 0;
  int gap = 0;
  std::vector<int> marked;

  ~Harness() { top->final(); }

  Harness() : ctx(new_context()), top(new Vtb_tr_top(ctx.get())) {
    top->clk = 0;
    top->rst_n = 0;
    top->in_valid = 0;
    top->mode = 3;
    top->kp_acq = 9;
    top->ki_acq = 21;
    top->kp_trk = 12;
    top->ki_trk = 27;
    top->lw_shift = 14;
    top->flush = 0;
    top->track = 0;
    top->holdover = 0;
    top->fade_active = 0;
    top->fade_ended = 0;
    top->fade_onset = 0;
    top->fade_finish = 0;
    top->eval();
    clock();
    clock();
    top->rst_n = 1;
    clock();
  }

  void set_step(uint32_t step) {
    top->step_nominal = step;
    top->step_recip = recip_of(step);
  }

  void clock() {
    top->clk = 1;
    top->eval();
    if (top->out_valid) capture();
    top->clk = 0;
    top->eval();
  }

  void capture() {
    OutBeat o;
    for (int i = 0; i < kLanes; i++) {
      o.x_re[i] = (int16_t)(top->out_x_re[i] << 6) >> 6;
      o.x_im[i] = (int16_t)(top->out_x_im[i] << 6) >> 6;
      o.y_re[i] = (int16_t)(top->out_y_re[i] << 6) >> 6;
      o.y_im[i] = (int16_t)(top->out_y_im[i] << 6) >> 6;
    }
    o.fade = top->out_fade;
    o.marker = top->out_marker;
    o.slip = top->out_slip;
    o.erase = top->out_erase;
    o.tag = top->out_tag;
    o.didx = top->out_didx;
    o.sidx = top->out_sidx;
    o.mu = top->out_mu;
    o.step = top->sts_step;
    o.slip_sts = top->sts_slip;
    o.in_beat = beats;
    outs.push_back(o);
  }

  // loop inputs as sampled with each beat, and the step reported after it
  struct LoopSample {
    int64_t error;
    bool faded;
    bool track;
    bool holdover;
    unsigned kp_acq, ki_acq, kp_trk, ki_trk;
    uint32_t step;
  };
  std::vector<LoopSample> loop_log;

  void send_beat(bool marker = false, bool fade = false) {
    // configuration is written ahead of the first beat, as software does
    if (beats == 0) clock();
    for (int i = 0; i < kLanes; i++) {
      long long s = beats * kLanes + i;
      top->in_x_re[i] = signal(0, s) & 0x3ff;
      top->in_x_im[i] = signal(1, s) & 0x3ff;
      top->in_y_re[i] = signal(2, s) & 0x3ff;
      top->in_y_im[i] = signal(3, s) & 0x3ff;
    }
    top->in_tag = beats & 0xffff;
    top->in_didx = beats & 0xff;
    top->in_marker = marker;
    top->in_fade = fade;
    top->in_valid = 1;
    top->eval();
    LoopSample sample;
    sample.error = (int64_t)((int32_t)(top->ted_error << 5) >> 5);
    sample.faded = top->ted_fade;
    sample.track = top->track;
    sample.holdover = top->holdover;
    sample.kp_acq = top->kp_acq;
    sample.ki_acq = top->ki_acq;
    sample.kp_trk = top->kp_trk;
    sample.ki_trk = top->ki_trk;
    clock();
    sample.step = top->sts_step;
    loop_log.push_back(sample);
    top->in_valid = 0;
    beats++;
    for (int g = 0; g < gap; g++) clock();
  }
};

// anti-alias filter of the chapter, centre tap first, zero ahead of sample 0
Signal anti_alias(const Signal &sig, uint32_t step) {
  static const int kCoef[4][5] = {
      {256, 0, 0, 0, 0}, {162, 69, -26, -3, 7}, {150, 74, -19, -10, 8}, {138, 77, -6, -15, 3}};
  const int band = (step <= 1651910498u) + (step <= 1385473321u) + (step <= 1209849943u);
  const int *coef = kCoef[band];
  return [sig, coef](int rail, long long s) {
    auto at = [&](long long n) { return n < 0 ? 0LL : (long long)sig(rail, n); };
    long long sum = coef[0] * at(s);
    for (int k = 1; k <= 4; k++) sum += coef[k] * (at(s - k) + at(s + k));
    long long v = (sum + 128) >> 8;
    return (int)std::clamp<long long>(v, -kSmpMax, kSmpMax);
  };
}

// cubic Lagrange at an exact position, evaluated directly
long double lagrange(const Signal &sig, int rail, long double t) {
  long long base = (long long)std::floor(t);
  long double mu = t - base;
  long double xm = sig(rail, base - 1), x0 = sig(rail, base), x1 = sig(rail, base + 1),
              x2 = sig(rail, base + 2);
  long double lm = -mu * (mu - 1) * (mu - 2) / 6;
  long double l0 = (mu + 1) * (mu - 1) * (mu - 2) / 2;
  long double l1 = -(mu + 1) * mu * (mu - 2) / 2;
  long double l2 = (mu + 1) * mu * (mu - 1) / 6;
  long double y = xm * lm + x0 * l0 + x1 * l1 + x2 * l2;
  if (y > kSmpMax) y = kSmpMax;
  if (y < -kSmpMax) y = -kSmpMax;
  return y;
}

Signal tones(unsigned seed) {
  std::mt19937 rng(seed);
  std::uniform_real_distribution<double> freq(0.01, 0.2), phase(0, 2 * M_PI);
  struct Tone {
    double f, p, a;
  };
  auto table = std::make_shared<std::vector<std::vector<Tone>>>(4);
  for (int r = 0; r < 4; r++) {
    for (int k = 0; k < 3; k++) (*table)[r].push_back({freq(rng), phase(rng), 150.0});
  }
  return [table](int rail, long long s) {
    double v = 0;
    for (auto &t : (*table)[rail]) v += t.a * std::sin(2 * M_PI * t.f * s + t.p);
    return clamp_sample(v);
  };
}

// output m of an open-loop run sits at 1 + m * 2^31 / step samples
long double crossing(uint32_t step, long long m) { return 1.0L + (long double)m * kHalfSymbol / step; }

// checks every sample and the symbol 0 timing of the open-loop output
void check_open_loop(Harness &h, uint32_t step, Score &sc, int tol, bool allow_slip,
                     long long *two_in_one = nullptr) {
  const Signal filtered = anti_alias(h.signal, step);
  long long expect_m0 = 0;
  for (size_t j = 0; j < h.outs.size(); j++) {
    const OutBeat &o = h.outs[j];
    long double pos = o.tag * 16.0L + o.sidx + o.mu / 65536.0L;
    long long m0 = std::llround((pos - 1.0L) * step / kHalfSymbol);
    long long want = expect_m0 + (o.slip ? 16 : 0);
    sc.check(m0 == want, "symbol 0 index", m0, want);
    if (!allow_slip) sc.check(!o.slip, "unexpected slip");
    sc.check((m0 & 1) == 0, "symbol 0 on a centre", m0);
    long double t0 = crossing(step, m0);
    long double err = (pos - t0) * 65536.0L;
    sc.check(std::fabs((double)err) <= 4.0, "symbol 0 position", (long long)std::llround(err * 100), 0);
    sc.check(o.erase == 0, "erase clear");
    sc.check(o.didx == (o.tag & 0xff), "didx of symbol 0", o.didx, o.tag & 0xff);
    for (int i = 0; i < kLanes; i++) {
      long double t = crossing(step, m0 + i);
      const int got[4] = {o.x_re[i], o.x_im[i], o.y_re[i], o.y_im[i]};
      for (int r = 0; r < 4; r++) {
        long double want_v = lagrange(filtered, r, t);
        long long diff = std::llround(std::fabs((double)(got[r] - want_v)) * 100);
        sc.check(diff <= tol * 100, "sample value", got[r], std::llround(want_v));
      }
      if (two_in_one && i > 0) {
        if (std::floor(crossing(step, m0 + i - 1)) == std::floor(t)) (*two_in_one)++;
      }
    }
    expect_m0 = m0 + 16;
  }
}

int run_open(const char *name, long double sps, long double ppm, int beats, int gap, Signal sig,
             int tol, Score &sc, long long *two_in_one = nullptr) {
  Harness h;
  uint32_t step = step_of(sps * (1.0L + ppm * 1e-6L));
  h.set_step(step);
  h.signal = sig;
  h.gap = gap;
  h.top->holdover = 1;
  int full_beats = 0;
  for (int b = 0; b < beats; b++) {
    h.send_beat();
    full_beats += h.top->sts_full;
  }
  sc.check(full_beats == 0, "repacker never full at or below 16 outputs per beat", full_beats, 0);
  long long expected_beats = (long long)((beats - 16) * 16.0L * 2 / sps / 16) - 2;
  sc.check((long long)h.outs.size() >= expected_beats, "output beat count", h.outs.size(),
           expected_beats);
  check_open_loop(h, step, sc, tol, false, two_in_one);
  std::printf("  %s: step %u, %zu output beats\n", name, step, h.outs.size());
  return 0;
}

int case_positions(Score &sc) {
  run_open("2 sps", 2.0L, 0, 400, 0, tones(1), 2, sc);
  run_open("2.88 sps", 2.88L, 0, 400, 1, tones(2), 2, sc);
  run_open("4 sps", 4.0L, 0, 400, 3, tones(3), 2, sc);
  return 0;
}

// at exactly 4 sps every output sits on a filtered sample with mu = 0
int case_filter(Score &sc) {
  Signal noise = [](int rail, long long s) {
    uint64_t v = (uint64_t)(s * 4 + rail + 1) * 0x9e3779b97f4a7c15ull;
    v ^= v >> 29;
    v *= 0xbf58476d1ce4e5b9ull;
    v ^= v >> 32;
    return (int)(v % 1023) - 511;
  };
  run_open("4 sps, full-scale noise", 4.0L, 0, 400, 0, noise, 0, sc);
  run_open("3.3 sps", 3.3L, 0, 400, 1, tones(16), 2, sc);
  return 0;
}

int case_ppm(Score &sc) {
  run_open("2 sps +100 ppm", 2.0L, 100, 600, 0, tones(4), 2, sc);
  run_open("2 sps -100 ppm", 2.0L, -100, 600, 0, tones(5), 2, sc);
  run_open("4 sps +100 ppm", 4.0L, 100, 600, 0, tones(6), 2, sc);
  run_open("4 sps -100 ppm", 4.0L, -100, 600, 0, tones(7), 2, sc);
  return 0;
}

int case_seventeen(Score &sc) {
  long long two = 0;
  run_open("2 sps -100 ppm long", 2.0L, -100, 2000, 0, tones(8), 2, sc, &two);
  sc.check(two > 0, "two outputs in one sample interval", two, 0);
  return 0;
}

int case_poly(Score &sc) {
  // one cubic per 128-sample segment, checked away from the seams
  auto cubic = [](int rail, long double u) {
    long double c = (rail + 1) * 0.37L;
    long double v = 1.2e-4L * c * (u - 64) * (u - 64) * (u - 64) / 2.0L - 0.02L * (u - 64) * (u - 64) +
                    3.0L * c * (u - 64) + 40 * rail - 60;
    return v;
  };
  Signal sig = [cubic](int rail, long long s) {
    long long seg = ((s % 128) + 128) % 128;
    return clamp_sample(cubic(rail, (long double)seg));
  };
  Harness h;
  uint32_t step = step_of(2.5L);
  h.set_step(step);
  h.signal = sig;
  h.top->holdover = 1;
  for (int b = 0; b < 300; b++) h.send_beat();
  long long checked = 0;
  for (size_t j = 0; j < h.outs.size(); j++) {
    const OutBeat &o = h.outs[j];
    long long m0 = 16 * (long long)j;
    for (int i = 0; i < kLanes; i++) {
      long double t = crossing(step, m0 + i);
      long long base = (long long)std::floor(t);
      long long seg = ((base % 128) + 128) % 128;
      if (seg < 2 || seg > 124) continue;
      const int got[4] = {o.x_re[i], o.x_im[i], o.y_re[i], o.y_im[i]};
      for (int r = 0; r < 4; r++) {
        long double want = lagrange(sig, r, t);
        long double smooth = cubic(r, (long double)seg + (t - base));
        sc.check(std::fabs((double)(got[r] - want)) <= 1.0, "cubic reproduced", got[r],
                 std::llround(want));
        // rounding of the input spreads by at most 1.25 LSB through the interpolator
        sc.check(std::fabs((double)(got[r] - smooth)) <= 2.0, "cubic near the polynomial", got[r],
                 std::llround(smooth));
        checked++;
      }
    }
  }
  sc.check(checked > 10000, "cubic samples checked", checked, 0);
  std::printf("  cubic: %lld samples checked\n", checked);
  return 0;
}

// counting pattern with slips, every beat yields 17 outputs
int case_slip(Score &sc) {
  Harness h;
  uint32_t step = 17u << 27;
  h.set_step(step);
  Signal ramp = [](int rail, long long s) {
    long long period = 240 + 16 * rail;
    long long v = ((s % period) + period) % period;
    return (int)(v * 3 - 430 + rail);
  };
  h.signal = ramp;
  h.top->holdover = 1;
  const int beats = 600;
  int full_beats = 0;
  for (int b = 0; b < beats; b++) {
    h.send_beat();
    full_beats += h.top->sts_full;
  }
  sc.check(full_beats > 0, "repacker full seen", full_beats, 0);
  long long slips = 0;
  for (auto &o : h.outs) slips += o.slip;
  check_open_loop(h, step, sc, 2, true);
  // 17 in, 16 out per beat, so one slip per 16 beats in steady state
  sc.check(slips >= (beats - 60) / 17 && slips <= beats / 16 + 1, "slip rate", slips, beats / 16);
  sc.check((long long)h.top->sts_slip_count >= slips && (long long)h.top->sts_slip_count <= slips + 1,
           "slip count", h.top->sts_slip_count, slips);
  long long sts_slips = 0;
  for (auto &o : h.outs) sts_slips += o.slip_sts;
  sc.check(sts_slips == slips, "slip status pulses", sts_slips, slips);
  std::printf("  1.88 sps: %zu output beats, %lld slips\n", h.outs.size(), slips);
  return 0;
}

// markers go to the first output based in the marked beat, fade bits to every beat touching it
int case_sideband(Score &sc) {
  Harness h;
  uint32_t step = step_of(2.88L);
  h.set_step(step);
  h.signal = tones(15);
  h.top->holdover = 1;
  const std::vector<int> marks = {40, 41, 97, 150, 151, 152, 233};
  const int fade_from = 300, fade_to = 305;
  for (int b = 0; b < 420; b++) {
    bool mark = std::find(marks.begin(), marks.end(), b) != marks.end();
    h.send_beat(mark, b >= fade_from && b <= fade_to);
  }
  std::vector<int> want_marker(h.outs.size(), 0), want_fade(h.outs.size(), 0);
  for (int beat : marks) {
    long long m = (long long)std::ceil(((long double)beat * 16 - 1) * step / kHalfSymbol);
    while (std::floor(crossing(step, m)) < beat * 16) m++;
    if ((size_t)(m / 16) < want_marker.size()) want_marker[m / 16] = 1;
  }
  for (size_t j = 0; j < h.outs.size(); j++) {
    for (int i = 0; i < kLanes; i++) {
      long long beat = (long long)std::floor(crossing(step, 16 * (long long)j + i)) / 16;
      if (beat >= fade_from && beat <= fade_to) want_fade[j] = 1;
    }
  }
  int markers = 0;
  for (size_t j = 0; j < h.outs.size(); j++) {
    sc.check(h.outs[j].marker == (bool)want_marker[j], "marker", (long long)j, want_marker[j]);
    sc.check(h.outs[j].fade == (bool)want_fade[j], "fade", (long long)j, want_fade[j]);
    markers += h.outs[j].marker;
  }
  std::printf("  %d marked output beats for %zu marked input beats\n", markers, marks.size());
  return 0;
}

// flush or reset in the middle restarts the unit exactly, loop open and closed
int case_flush(Score &sc) {
  for (int variant = 0; variant < 4; variant++) {
    bool closed = variant & 1, by_reset = variant & 2;
    Harness a, b;
    uint32_t step = step_of(2.88L);
    for (Harness *h : {&a, &b}) {
      h->set_step(step);
      h->signal = tones(9);
      h->top->holdover = !closed;
    }
    std::vector<uint32_t> steps_a, steps_b;
    for (int i = 0; i < 200; i++) {
      a.send_beat();
      steps_a.push_back(a.top->sts_step);
    }
    for (int i = 0; i < 77; i++) b.send_beat();
    if (by_reset) {
      b.top->rst_n = 0;
      b.clock();
      b.top->rst_n = 1;
    } else {
      b.top->flush = 1;
      b.clock();
      b.clock();
      b.top->flush = 0;
    }
    b.outs.clear();
    b.beats = 0;
    for (int i = 0; i < 200; i++) {
      b.send_beat();
      steps_b.push_back(b.top->sts_step);
    }
    sc.check(a.outs.size() == b.outs.size(), "beats after restart", a.outs.size(), b.outs.size());
    sc.check(steps_a == steps_b, "step after restart", variant, 0);
    size_t n = std::min(a.outs.size(), b.outs.size());
    for (size_t j = 0; j < n; j++) {
      const OutBeat &x = a.outs[j], &y = b.outs[j];
      bool same = std::memcmp(x.x_re, y.x_re, sizeof(x.x_re)) == 0 &&
                  std::memcmp(x.x_im, y.x_im, sizeof(x.x_im)) == 0 &&
                  std::memcmp(x.y_re, y.y_re, sizeof(x.y_re)) == 0 &&
                  std::memcmp(x.y_im, y.y_im, sizeof(x.y_im)) == 0 && x.mu == y.mu &&
                  x.sidx == y.sidx && x.tag == y.tag;
      sc.check(same, "output after restart", (long long)j, variant);
    }
  }
  return 0;
}

// shaped QPSK with a clock offset
struct Channel {
  std::vector<int> sym_re, sym_im;
  long double sps;
  std::vector<double> pulse;
  int span = 8;
  int over = 64;
  double scale;
  static constexpr long double kDelay = 0.37L;
  Channel(long double sps_true, unsigned seed, int symbols) : sps(sps_true) {
    std::mt19937 rng(seed);
    for (int i = 0; i < symbols; i++) {
      sym_re.push_back((rng() & 1) ? 1 : -1);
      sym_im.push_back((rng() & 1) ? 1 : -1);
    }
    const double a = 0.25;
    for (int i = -span * over; i <= span * over; i++) {
      double x = (double)i / over, v;
      if (i == 0)
        v = 1 - a + 4 * a / M_PI;
      else if (std::fabs(std::fabs(x) - 1 / (4 * a)) < 1e-9)
        v = a / std::sqrt(2) *
            ((1 + 2 / M_PI) * std::sin(M_PI / (4 * a)) + (1 - 2 / M_PI) * std::cos(M_PI / (4 * a)));
      else
        v = (std::sin(M_PI * x * (1 - a)) + 4 * a * x * std::cos(M_PI * x * (1 + a))) /
            (M_PI * x * (1 - (4 * a * x) * (4 * a * x)));
      pulse.push_back(v);
    }
    scale = 128.0;
  }
  int value(int rail, long long s) const {
    long double t = (long double)s / sps + kDelay;
    long long k0 = (long long)std::floor(t);
    double v = 0;
    for (long long k = k0 - span + 1; k <= k0 + span; k++) {
      if (k < 0 || k >= (long long)sym_re.size()) continue;
      double d = (double)(t - k);
      int idx = (int)std::lround(d * over) + span * over;
      if (idx < 0 || idx >= (int)pulse.size()) continue;
      v += pulse[idx] * ((rail & 1) ? sym_im[k] : sym_re[k]);
    }
    return clamp_sample(v * scale * 0.95);
  }
};

// shifts one lower at 4 sps and one higher in DP modes
int run_loop(const char *name, long double sps, long double ppm, int shift, bool dual, Score &sc,
             int settle = 4000) {
  Harness h;
  uint32_t nominal = step_of(sps);
  long double sps_true = sps * (1.0L + ppm * 1e-6L);
  long double step_true = 4294967296.0L / sps_true;
  h.set_step(nominal);
  h.top->mode = dual ? 3 : 1;
  h.top->kp_acq = 9 + shift;
  h.top->ki_acq = 21 + shift;
  h.top->kp_trk = 12 + shift;
  h.top->ki_trk = 27 + shift;
  const int acquire = 3000, measure = 1000;
  int symbols = (int)((acquire + settle + measure + 100) * 16 / sps) + 100;
  auto ch = std::make_shared<Channel>(sps_true, 11, symbols);
  auto other = std::make_shared<Channel>(sps_true, 21, symbols);
  h.signal = [ch, other, dual](int rail, long long s) {
    if (rail < 2) return ch->value(rail, s);
    return dual ? other->value(rail, s) : 0;
  };
  for (int b = 0; b < acquire; b++) h.send_beat();
  h.top->track = 1;
  for (int b = 0; b < settle; b++) h.send_beat();
  size_t from = h.outs.size();
  long double step_sum = 0;
  for (int b = 0; b < measure; b++) {
    h.send_beat();
    step_sum += h.top->sts_step;
  }
  long double mean = step_sum / measure;
  long double err_ppm = (mean / step_true - 1.0L) * 1e6L;
  sc.check(std::fabs((double)err_ppm) < 2.0, "tracked frequency within 2 ppm",
           std::llround(err_ppm * 1000), 0);
  long long open = 0, total = 0;
  for (size_t j = from; j < h.outs.size(); j++) {
    for (int i = 0; i < kLanes; i += 2) {
      total += 2;
      open += std::abs(h.outs[j].x_re[i]) > 60;
      open += std::abs(h.outs[j].x_im[i]) > 60;
      if (dual) {
        total += 2;
        open += std::abs(h.outs[j].y_re[i]) > 60;
        open += std::abs(h.outs[j].y_im[i]) > 60;
      }
    }
  }
  sc.check(total > 0 && open * 1000 >= total * 995, "centre samples open", open, total);
  long long slips = 0;
  for (auto &o : h.outs) slips += o.slip;
  if (sps * (1.0L + ppm * 1e-6L) < 2.0L) sc.check(slips > 0, "slips above the chain capacity", slips, 0);
  std::printf("  %s: frequency error %.3f ppm, %lld of %lld centres open, %lld slips, ted_power %u\n",
              name, (double)err_ppm, open, total, slips, h.top->sts_ted_power);
  return 0;
}

int case_loop(Score &sc) {
  run_loop("2.88 sps +100 ppm", 2.88L, 100, 0, false, sc);
  run_loop("2.88 sps -100 ppm", 2.88L, -100, 0, false, sc);
  run_loop("2 sps +100 ppm", 2.0L, 100, 0, false, sc);
  run_loop("4 sps -100 ppm", 4.0L, -100, -1, false, sc);
  run_loop("DP 2.88 sps +100 ppm", 2.88L, 100, 1, true, sc);
  run_loop("2 sps -100 ppm", 2.0L, -100, 0, false, sc, 12000);
  return 0;
}

// beat index of an output's symbol 0, unwrapping the 16-bit tag
long long full_beat(const OutBeat &o) {
  return (long long)o.in_beat - (long long)((o.in_beat - o.tag) & 0xffff);
}

// symbol 0 of each beat against the transmitted symbol grid, in symbols
long double grid_offset(const Harness &h, size_t from, size_t to, long double sps_true) {
  long double sum = 0;
  for (size_t j = from; j < to; j++) {
    const OutBeat &o = h.outs[j];
    long double pos = full_beat(o) * 16.0L + o.sidx + o.mu / 65536.0L;
    long double t = pos / sps_true + Channel::kDelay;
    sum += t - std::llround(t);
  }
  return sum / (long double)(to - from);
}

// lock at +50 ppm, long window of 2^15 beats, then a 200 us fade at 2.5 GBaud
int case_holdover(Score &sc) {
  Harness h;
  long double sps = 2.88L, ppm = 50;
  uint32_t nominal = step_of(sps);
  long double sps_true = sps * (1.0L + ppm * 1e-6L);
  long double step_true = 4294967296.0L / sps_true;
  h.set_step(nominal);
  h.top->mode = 1;
  h.top->lw_shift = 15;
  auto ch = std::make_shared<Channel>(sps_true, 12, 260000);
  h.signal = [ch](int rail, long long s) { return rail < 2 ? ch->value(rail, s) : 0; };
  for (int b = 0; b < 2000; b++) h.send_beat();
  h.top->track = 1;
  int waited = 0;
  while (!h.top->sts_step_long_valid && waited < 40000) {
    h.send_beat();
    waited++;
  }
  sc.check(h.top->sts_step_long_valid, "long window result", waited, 0);
  for (int b = 0; b < 200; b++) h.send_beat();
  uint32_t held = h.top->sts_step_long;
  long double err_ppm = ((long double)held / step_true - 1.0L) * 1e6L;
  sc.check(std::fabs((double)err_ppm) < 0.5, "long window within 0.5 ppm",
           std::llround(err_ppm * 1000), 0);
  long double before = grid_offset(h, h.outs.size() - 100, h.outs.size(), sps_true);

  // fade known by tag from the next beat on, holdover a little later
  long long onset_beat = h.beats;
  unsigned onset = onset_beat & 0xffff;
  h.top->fade_active = 1;
  h.top->fade_onset = onset;
  h.signal = [](int, long long) { return 0; };
  for (int b = 0; b < 12; b++) h.send_beat();
  h.top->holdover = 1;
  for (int b = 0; b < 30; b++) h.send_beat();
  sc.check(h.top->sts_step == held, "integrator loaded with the long window", h.top->sts_step, held);
  size_t from = h.outs.size();
  for (int b = 0; b < 3000; b++) h.send_beat();
  long long faded = 0, late = 0;
  for (size_t j = from; j < h.outs.size(); j++) {
    if (full_beat(h.outs[j]) >= onset_beat) {
      late++;
      faded += h.outs[j].fade;
    }
  }
  sc.check(late > 0 && faded == late, "faded beats flagged", faded, late);

  // 200 us at 2.5 GBaud is 500,000 symbols
  long long fade_beats = (long long)std::ceil(500000.0L * sps_true / 16);
  for (long long b = 3042; b < fade_beats; b++) h.send_beat();
  sc.check(h.top->sts_step == held, "step held through the fade", h.top->sts_step, held);
  long double after = grid_offset(h, h.outs.size() - 10, h.outs.size(), sps_true);
  long double drift = after - before;
  sc.check(std::fabs((double)drift) < 0.25, "drift under a quarter symbol",
           std::llround(drift * 1e6), 0);
  std::printf("  holdover: long window %.4f ppm after %d beats, drift %.5f symbol over %lld beats\n",
              (double)err_ppm, waited, (double)drift, fade_beats);
  return 0;
}

// the newest result measured before the onset is loaded
int case_history(Score &sc) {
  for (int early : {0, 1}) {
    Harness h;
    long double sps = 2.88L;
    uint32_t nominal = step_of(sps);
    long double sps_true = sps * (1.0L - 30e-6L);
    h.set_step(nominal);
    h.top->mode = 1;
    h.top->lw_shift = 10;
    auto ch = std::make_shared<Channel>(sps_true, 14, 40000);
    h.signal = [ch](int rail, long long s) { return rail < 2 ? ch->value(rail, s) : 0; };
    for (int b = 0; b < 1500; b++) h.send_beat();
    h.top->track = 1;
    std::vector<std::pair<long long, uint32_t>> results;
    bool last_valid = false;
    uint32_t last = 0;
    while (results.size() < 3 && h.beats < 10000) {
      h.send_beat();
      if (h.top->sts_step_long_valid && (!last_valid || h.top->sts_step_long != last)) {
        results.push_back({h.beats - 1, h.top->sts_step_long});
        last = h.top->sts_step_long;
        last_valid = true;
      }
    }
    sc.check(results.size() == 3 && results[1].second != results[2].second, "three long results",
             results.size(), 0);
    if (results.size() < 3) continue;
    // a result that appeared after beat x ends with the error of the window whose newest beat
    // is x-22; an onset 10 beats before that makes it unusable
    long long appeared = results[2].first;
    long long onset = early ? appeared - 22 - 10 : appeared - 22 + 10;
    uint32_t want = early ? results[1].second : results[2].second;
    h.top->fade_active = 1;
    h.top->fade_onset = onset & 0xffff;
    h.top->holdover = 1;
    for (int b = 0; b < 8; b++) h.send_beat();
    sc.check(h.top->sts_step == want, early ? "older result loaded" : "newest result loaded",
             h.top->sts_step, want);
  }
  return 0;
}

// a quiet input gives a zero error, so the first step change shows the loop delay
int case_latency(Score &sc) {
  for (int start : {40, 57}) {
    Harness h;
    uint32_t nominal = step_of(2.88L);
    h.set_step(nominal);
    Signal tone = tones(13);
    h.signal = [tone, start](int rail, long long s) { return s < 16LL * start ? 0 : tone(rail, s); };
    long long changed = -1;
    for (int b = 0; b < start + 40; b++) {
      h.send_beat();
      if (changed < 0 && b >= kFill && h.top->sts_step != nominal) changed = b;
    }
    // the error of window start-1 first moves I(start+19), reported after beat start+20, and
    // the filter delays the loop beats by two input beats
    sc.check(changed >= start + 22 && changed <= start + 23, "loop latency", changed, start + 22);
    std::printf("  signal from beat %d, step first moved after beat %lld\n", start, changed);
  }
  return 0;
}

int64_t round_shift(int64_t value, unsigned shift) {
  if (shift == 0) return value;
  return (value + (int64_t{1} << (shift - 1))) >> shift;
}

unsigned toward(unsigned value, unsigned target, unsigned stride) {
  if (value < target) return target - value <= stride ? target : value + stride;
  if (value > target) return value - target <= stride ? target : value - stride;
  return value;
}

// the integrator rebuilt from the detector output with the gear steps of the chapter,
// against the reported step in every beat
int check_gears(const Harness &h, uint32_t nominal, Score &sc, const char *name) {
  const int64_t limit = (int64_t{1} << 25) - 1;
  unsigned kp = 0, ki = 0;
  uint32_t dwell = 0;
  int64_t integrator = 0;
  std::vector<int64_t> integrators{0};
  long steps = 0, last_step = -1;
  for (size_t index = kFill; index < h.loop_log.size(); index++) {
    const Harness::LoopSample &s = h.loop_log[index];
    const int exponent = (int)((ki + 1) >> 1) - 2;
    const uint32_t end = 1u << std::max(exponent, 0);
    const unsigned kp_before = kp, ki_before = ki;
    if (!s.track) {
      kp = s.kp_acq;
      ki = s.ki_acq;
      dwell = 0;
    } else if (dwell == end) {
      kp = toward(kp, s.kp_trk, 1);
      ki = toward(ki, s.ki_trk, 2);
      dwell = (kp == s.kp_trk && ki == s.ki_trk) ? 0 : 1;
    } else if (kp == s.kp_trk && ki == s.ki_trk) {
      dwell = 0;
    } else if (!s.holdover && !s.faded) {
      dwell++;
    }
    if (s.track && (kp != kp_before || ki != ki_before)) {
      steps++;
      last_step = (long)integrators.size();
    }
    integrator = std::clamp<int64_t>(integrator + round_shift(s.error * 65536, ki), -limit, limit);
    integrators.push_back(integrator);
  }
  long mismatches = 0, first = -1;
  for (size_t j = kFill + 1; j < h.loop_log.size(); j++) {
    const uint32_t want = nominal + (uint32_t)integrators[j - kFill - 1];
    if (h.loop_log[j].step != want) {
      if (first < 0) first = (long)j;
      mismatches++;
    }
  }
  sc.check(mismatches == 0, "reported step against the rebuilt integrator", mismatches, first);
  std::printf("  %s: %zu beats, %ld gear steps while tracking, the last for beat %ld, %ld step mismatches\n",
              name, h.loop_log.size(), steps, last_step, mismatches);
  return (int)steps;
}

// closed loop through acquisition, the gear steps, a tracking gain write under lock and a
// drop and rise of track
int case_gear(Score &sc) {
  Harness h;
  const long double sps = 2.88L, ppm = 100;
  uint32_t nominal = step_of(sps);
  h.set_step(nominal);
  h.top->mode = 1;
  auto ch = std::make_shared<Channel>(sps * (1.0L + ppm * 1e-6L), 11, 60000);
  h.signal = [ch](int rail, long long s) { return rail < 2 ? ch->value(rail, s) : 0; };
  for (int b = 0; b < 1000; b++) h.send_beat();
  h.top->track = 1;
  for (int b = 0; b < 13000; b++) h.send_beat();
  h.top->kp_trk = 13;
  h.top->ki_trk = 28;
  for (int b = 0; b < 4200; b++) h.send_beat();
  h.top->ki_trk = 26;
  for (int b = 0; b < 4200; b++) h.send_beat();
  h.top->track = 0;
  for (int b = 0; b < 50; b++) h.send_beat();
  h.top->track = 1;
  for (int b = 0; b < 2000; b++) h.send_beat();
  int steps = check_gears(h, nominal, sc, "2.88 sps +100 ppm");
  // (10,23) (11,25) (12,27), then (13,28) and (13,26), then (10,23) and (11,25) after the rise
  sc.check(steps == 7, "gear steps while tracking", steps, 7);
  return 0;
}

struct Case {
  const char *name;
  int (*run)(Score &);
};

const Case kCases[] = {
    {"positions", case_positions}, {"filter", case_filter}, {"ppm", case_ppm},
    {"seventeen", case_seventeen},
    {"poly", case_poly},           {"slip", case_slip}, {"sideband", case_sideband},
    {"flush", case_flush},
    {"loop", case_loop},           {"holdover", case_holdover}, {"history", case_history},
    {"latency", case_latency},     {"gear", case_gear},
};

}  // namespace

int main(int argc, char **argv) {
  Verilated::commandArgs(argc, argv);
  g_argc = argc;
  g_argv = argv;
  std::string want = argc > 1 ? argv[1] : "all";
  Score total;
  int ran = 0;
  for (const Case &c : kCases) {
    if (want != "all" && want != c.name) continue;
    Score sc;
    std::printf("case %s\n", c.name);
    c.run(sc);
    bool ok = sc.failed == 0 && sc.passed > 0;
    std::printf("  %s: %d checks passed, %d failed\n", ok ? "PASS" : "FAIL", sc.passed, sc.failed);
    total.passed += ok;
    total.failed += !ok;
    ran++;
  }
  if (ran == 0) {
    std::printf("unknown case %s\n", want.c_str());
    total.failed++;
  }
  std::printf("%d passed, %d failed\n", total.passed, total.failed);
  return total.failed ? 1 : 0;
}
