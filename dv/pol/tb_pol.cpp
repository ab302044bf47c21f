#include <cmath>
#include <complex>
#include <cstdint>
#include <cstdio>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vnsy_pol.h"
#include "nsy_tb_context.h"
#include "pol_ref.h"
#include "verilated.h"

using pol_ref::Beat;
using pol_ref::Cfg;
using pol_ref::Cplx;
using pol_ref::Fade;
using pol_ref::Sts;

namespace {

constexpr int kBeatY = 320;

void put_bits(uint32_t* words, int lsb, int width, uint64_t value) {
  for (int i = 0; i < width; ++i) {
    int bit = lsb + i;
    uint32_t mask = 1u << (bit % 32);
    if ((value >> i) & 1u) {
      words[bit / 32] |= mask;
    } else {
      words[bit / 32] &= ~mask;
    }
  }
}

uint64_t get_bits(const uint32_t* words, int lsb, int width) {
  uint64_t value = 0;
  for (int i = 0; i < width; ++i) {
    int bit = lsb + i;
    value |= uint64_t((words[bit / 32] >> (bit % 32)) & 1u) << i;
  }
  return value;
}

int64_t sext(uint64_t value, int width) {
  uint64_t sign = uint64_t{1} << (width - 1);
  return int64_t((value ^ sign) - sign);
}

uint64_t fade_bits(const Fade& f) {
  return (uint64_t(f.active) << 33) | (uint64_t(f.onset) << 17) | (uint64_t(f.ended) << 16) | f.finish;
}

struct Stim {
  std::vector<Beat> beats;
  std::vector<int> freeze;
  std::vector<Fade> fade;
};

struct Trace {
  std::vector<Beat> out;  // output beat m
  std::vector<Sts> sts;   // status after accepted beat k
};

struct Bench {
  std::unique_ptr<VerilatedContext> ctx;
  std::unique_ptr<Vnsy_pol> top;
  std::mt19937 rng{424242u};
  bool fresh = true;
  int passed = 0;
  int failed = 0;

  Bench() : ctx(nsy_tb::make_context()), top(new Vnsy_pol(ctx.get())) {
    nsy_tb::check_initial_state(*top, top->ddc_pol_beat, "ddc_pol_beat");
    top->clk = 0;
    top->rst_n = 1;
    top->ddc_pol_valid = 0;
    top->sup_pol_ctl = 0;
    top->sup_pol_fade = 0;
    top->eval();
    top->rst_n = 0;
    top->eval();
    for (int i = 0; i < 4; ++i) tick();
    top->rst_n = 1;
    tick();
  }

  void tick() {
    top->clk = 1;
    top->eval();
    top->clk = 0;
    top->eval();
  }

  void check(bool ok, const std::string& what) {
    if (ok) {
      ++passed;
    } else {
      ++failed;
      if (failed < 20) std::printf("FAIL %s\n", what.c_str());
    }
  }

  int64_t lag_re() const { return sext(get_bits(reinterpret_cast<const uint32_t*>(&top->pol_sup_sts[0]), 32, 32), 32); }
  int64_t lag_im() const { return sext(get_bits(reinterpret_cast<const uint32_t*>(&top->pol_sup_sts[0]), 0, 32), 32); }

  // one input beat with the given tag and controls, and the tag of the output beat of that clock
  int drive_beat(uint16_t tag, uint64_t ctl) {
    uint32_t w[21] = {0};
    for (int s = 0; s < 16; ++s) put_bits(w, 20 * s, 10, uint64_t(s * 7));
    put_bits(w, 648, 16, tag);
    for (int i = 0; i < 21; ++i) top->ddc_pol_beat[i] = w[i];
    top->ddc_pol_valid = 1;
    top->sup_pol_ctl = ctl;
    tick();
    top->ddc_pol_valid = 0;
    top->sup_pol_ctl = 0;
    if (!top->pol_tr_valid) return -1;
    return int(get_bits(reinterpret_cast<const uint32_t*>(&top->pol_tr_beat[0]), 648, 16));
  }

  Trace run(const std::string& name, const Cfg& cfg, const Stim& st, double gap, size_t shift_beat = SIZE_MAX,
            unsigned shift_to = 0) {
    top->csr_pol_mode = cfg.sp ? 1 : 3;
    top->csr_pol_cfg = (cfg.acc_log2 << 22) | (cfg.acc_stride << 20) | (cfg.lpf_shift << 16) | cfg.alpha_min;
    // the first case starts from reset, every later one from a flush, which the unit registers,
    // so it lasts a clock after the port
    top->ddc_pol_valid = 0;
    if (!fresh) {
      top->sup_pol_ctl = 2;
      tick();
      top->sup_pol_ctl = 0;
      tick();
    }
    fresh = false;
    pol_ref::Model model(cfg);
    Trace trace;
    std::bernoulli_distribution idle(gap);
    int mismatch = 0, compared = 0, lag_checks = 0, sts_bad = 0;
    for (size_t k = 0; k < st.beats.size(); ++k) {
      while (idle(rng)) {
        top->ddc_pol_valid = 0;
        tick();
        check(!top->pol_tr_valid, name + " no output without a beat");
      }
      const Beat& b = st.beats[k];
      uint32_t w[21] = {0};
      for (int s = 0; s < 16; ++s) {
        put_bits(w, 20 * s, 10, uint64_t(b.x[s].re));
        put_bits(w, 20 * s + 10, 10, uint64_t(b.x[s].im));
        put_bits(w, kBeatY + 20 * s, 10, uint64_t(b.y[s].re));
        put_bits(w, kBeatY + 20 * s + 10, 10, uint64_t(b.y[s].im));
      }
      put_bits(w, 640, 8, b.didx);
      put_bits(w, 648, 16, b.tag);
      put_bits(w, 664, 1, b.marker);
      put_bits(w, 665, 1, 0);
      for (int i = 0; i < 21; ++i) top->ddc_pol_beat[i] = w[i];
      if (k == shift_beat) {
        top->csr_pol_cfg = (cfg.acc_log2 << 22) | (cfg.acc_stride << 20) | (shift_to << 16) | cfg.alpha_min;
        model.set_lpf_shift(shift_to);
      }
      top->ddc_pol_valid = 1;
      top->sup_pol_ctl = st.freeze[k] ? 1 : 0;
      top->sup_pol_fade = fade_bits(st.fade[k]);
      Beat expect;
      Sts expect_sts;
      bool expect_valid = model.step(b, st.freeze[k], st.fade[k], expect, expect_sts);
      tick();
      top->ddc_pol_valid = 0;
      top->sup_pol_ctl = 0;

      check(bool(top->pol_tr_valid) == expect_valid, name + " output valid after beat " + std::to_string(k));
      if (top->pol_tr_valid) {
        const uint32_t* o = reinterpret_cast<const uint32_t*>(&top->pol_tr_beat[0]);
        Beat got;
        for (int s = 0; s < 16; ++s) {
          got.x[s].re = sext(get_bits(o, 20 * s, 10), 10);
          got.x[s].im = sext(get_bits(o, 20 * s + 10, 10), 10);
          got.y[s].re = sext(get_bits(o, kBeatY + 20 * s, 10), 10);
          got.y[s].im = sext(get_bits(o, kBeatY + 20 * s + 10, 10), 10);
        }
        got.didx = uint8_t(get_bits(o, 640, 8));
        got.tag = uint16_t(get_bits(o, 648, 16));
        got.marker = get_bits(o, 664, 1);
        got.fade = get_bits(o, 665, 1);
        bool same = got.tag == expect.tag && got.didx == expect.didx && got.marker == expect.marker &&
                    got.fade == expect.fade;
        for (int s = 0; s < 16; ++s) {
          same = same && got.x[s].re == expect.x[s].re && got.x[s].im == expect.x[s].im;
          same = same && got.y[s].re == expect.y[s].re && got.y[s].im == expect.y[s].im;
        }
        if (!same && mismatch++ < 3) std::printf("  %s output beat %zu differs\n", name.c_str(), k - 2);
        ++compared;
        trace.out.push_back(got);
      }
      const uint32_t* sw = reinterpret_cast<const uint32_t*>(&top->pol_sup_sts[0]);
      Sts got;
      got.lag_im = sext(get_bits(sw, 0, 32), 32);
      got.lag_re = sext(get_bits(sw, 32, 32), 32);
      got.lag_valid = get_bits(sw, 64, 1);
      got.phi_frozen = get_bits(sw, 65, 1);
      got.phi = unsigned(get_bits(sw, 66, 16));
      got.alpha = unsigned(get_bits(sw, 82, 16));
      bool sts_ok = got.alpha == expect_sts.alpha && got.phi == expect_sts.phi &&
                    got.phi_frozen == expect_sts.phi_frozen && got.lag_valid == expect_sts.lag_valid;
      if (got.lag_valid && expect_sts.lag_valid) {
        sts_ok = sts_ok && got.lag_re == expect_sts.lag_re && got.lag_im == expect_sts.lag_im;
        ++lag_checks;
      }
      if (!sts_ok && sts_bad++ < 3)
        std::printf("  %s status after beat %zu: alpha %u/%u phi %u/%u frozen %d/%d lag %d/%d\n", name.c_str(), k,
                    got.alpha, expect_sts.alpha, got.phi, expect_sts.phi, got.phi_frozen, expect_sts.phi_frozen,
                    got.lag_valid, expect_sts.lag_valid);
      trace.sts.push_back(got);
    }
    check(compared > 0 && mismatch == 0, name + " output beats equal the model (" + std::to_string(mismatch) +
                                             " of " + std::to_string(compared) + " differ)");
    check(sts_bad == 0 && lag_checks > 0, name + " status equals the model");
    return trace;
  }
};

long clamp10(double v) {
  long r = std::lround(v);
  return r > 511 ? 511 : (r < -511 ? -511 : r);
}

// sp signal: x = sqrt(a) s + nx, y = sqrt(1 - a) e^(j phi) s + ny, s QPSK or BPSK
Stim sp_signal(std::mt19937& rng, size_t beats, const std::function<double(size_t)>& alpha,
               const std::function<double(size_t)>& phi_deg, double amp, double noise, bool bpsk,
               std::vector<std::complex<double>>* symbols = nullptr) {
  Stim st;
  std::uniform_int_distribution<int> bit(0, 1);
  std::normal_distribution<double> g(0.0, noise);
  for (size_t k = 0; k < beats; ++k) {
    Beat b;
    double a = alpha(k);
    std::complex<double> rot = std::polar(1.0, phi_deg(k) * M_PI / 180.0);
    for (int s = 0; s < 16; ++s) {
      std::complex<double> sym(bit(rng) ? amp : -amp, bpsk ? 0.0 : (bit(rng) ? amp : -amp));
      if (symbols) symbols->push_back(sym);
      std::complex<double> x = std::sqrt(a) * sym + std::complex<double>(g(rng), g(rng));
      std::complex<double> y = std::sqrt(1.0 - a) * rot * sym + std::complex<double>(g(rng), g(rng));
      b.x[s] = Cplx{clamp10(x.real()), clamp10(x.imag())};
      b.y[s] = Cplx{clamp10(y.real()), clamp10(y.imag())};
    }
    b.tag = uint16_t(0x1000 + 4 * k);
    b.didx = uint8_t(k);
    b.marker = (k % 97) == 5;
    st.beats.push_back(b);
  }
  st.freeze.assign(beats, 0);
  st.fade.assign(beats, Fade{});
  return st;
}

double out_power(const std::vector<Beat>& out, size_t from) {
  double sum = 0.0;
  size_t n = 0;
  for (size_t m = from; m < out.size(); ++m) {
    for (int s = 0; s < 16; ++s) {
      sum += double(out[m].x[s].re * out[m].x[s].re + out[m].x[s].im * out[m].x[s].im);
      ++n;
    }
  }
  return sum / double(n);
}

}  // namespace

int main(int argc, char** argv) {
  nsy_tb::keep_arguments(argc, argv);
  Bench bench;
  std::mt19937 rng(2718u);

  // alpha 0.5 at phi 0, 45, 90 and 180 degrees, and alpha near 0 and 1:
  // noise-free output power within 0.25 dB of the MRC power |s|^2
  const double amp = 150.0;
  const struct {
    double alpha;
    double phi;
  } combos[] = {{0.5, 0.0}, {0.5, 45.0}, {0.5, 90.0}, {0.5, 180.0}, {0.03, 120.0}, {0.97, -60.0}};
  for (const auto& c : combos) {
    Cfg cfg;
    cfg.acc_log2 = 5;
    cfg.lpf_shift = 1;
    Stim st = sp_signal(rng, 600, [&](size_t) { return c.alpha; }, [&](size_t) { return c.phi; }, amp, 0.0, false);
    std::string name = "alpha " + std::to_string(c.alpha) + " phi " + std::to_string(int(c.phi));
    Trace tr = bench.run(name, cfg, st, 0.2);
    double ideal = 2.0 * amp * amp;
    double db = 10.0 * std::log10(out_power(tr.out, 400) / ideal);
    std::printf("%s: output power %+.3f dB from ideal MRC, alpha %.4f\n", name.c_str(), db,
                tr.sts.back().alpha / 32768.0);
    bench.check(std::fabs(db) < 0.25, name + ": output power " + std::to_string(db) + " dB from ideal MRC");
    double alpha = tr.sts.back().alpha / 32768.0;
    bench.check(std::fabs(alpha - c.alpha) < 0.01, name + ": alpha " + std::to_string(alpha));
  }

  // noise bias: all signal in Y, noise 0.604 of the signal power per polarization
  {
    Cfg cfg;
    cfg.acc_log2 = 6;
    cfg.lpf_shift = 3;
    double sig = 150.0;  // bpsk, |s|^2 = sig^2
    double sigma = std::sqrt(0.604 / 2.0) * sig;
    Stim st = sp_signal(rng, 1500, [](size_t) { return 0.0; }, [](size_t) { return 0.0; }, sig, sigma, true);
    Trace tr = bench.run("noise bias", cfg, st, 0.1);
    double alpha = tr.sts.back().alpha / 32768.0;
    std::printf("noise bias: alpha %.5f\n", alpha);
    bench.check(alpha < 0.02, "noise bias: alpha " + std::to_string(alpha) + " near 0 (naive ratio 0.27)");
  }

  // weak-polarization freeze: phi stays at its reset value when alpha is near 0
  {
    Cfg cfg;
    cfg.acc_log2 = 5;
    cfg.lpf_shift = 2;
    cfg.alpha_min = 1638;  // 0.05
    Stim st = sp_signal(rng, 500, [](size_t) { return 0.01; }, [](size_t) { return 100.0; }, amp, 20.0, false);
    Trace tr = bench.run("freeze weak", cfg, st, 0.1);
    bench.check(tr.sts.back().phi_frozen && tr.sts.back().phi == 0, "freeze: phi held while min(alpha, 1-alpha) low");
    Stim strong = sp_signal(rng, 300, [](size_t) { return 0.5; }, [](size_t) { return 100.0; }, amp, 20.0, false);
    Trace tr2 = bench.run("freeze strong", cfg, strong, 0.1);
    double phi_deg = tr2.sts.back().phi * 360.0 / 65536.0;
    bench.check(!tr2.sts.back().phi_frozen && std::fabs(phi_deg - 100.0) < 2.0,
                "freeze: phi follows when both polarizations are strong (" + std::to_string(phi_deg) + ")");
  }

  // dp pass-through
  {
    Cfg cfg;
    cfg.sp = false;
    Stim st = sp_signal(rng, 120, [](size_t) { return 0.4; }, [](size_t) { return 30.0; }, amp, 30.0, false);
    Trace tr = bench.run("dp", cfg, st, 0.3);
    bool same = tr.out.size() == st.beats.size() - 2;
    for (size_t m = 0; same && m < tr.out.size(); ++m)
      for (int s = 0; s < 16; ++s)
        same = same && tr.out[m].x[s].re == st.beats[m].x[s].re && tr.out[m].y[s].im == st.beats[m].y[s].im &&
               tr.out[m].x[s].im == st.beats[m].x[s].im && tr.out[m].y[s].re == st.beats[m].y[s].re;
    bench.check(same, "dp: output equals input three beats later");
  }

  // lag-one correlation of a tone at 0.01 cycles per sample
  {
    Cfg cfg;
    cfg.acc_log2 = 5;
    Stim st;
    const double freq = 0.01;
    for (size_t k = 0; k < 200; ++k) {
      Beat b;
      for (int s = 0; s < 16; ++s) {
        double ph = 2.0 * M_PI * freq * double(16 * k + s);
        b.x[s] = Cplx{clamp10(200.0 * std::cos(ph)), clamp10(200.0 * std::sin(ph))};
      }
      b.tag = uint16_t(k);
      st.beats.push_back(b);
    }
    st.freeze.assign(st.beats.size(), 0);
    st.fade.assign(st.beats.size(), Fade{});
    Trace tr = bench.run("lag tone", cfg, st, 0.1);
    const Sts* last = nullptr;
    for (const Sts& s : tr.sts)
      if (s.lag_valid) last = &s;
    double angle = last ? std::atan2(double(last->lag_im), double(last->lag_re)) : 0.0;
    bench.check(last && std::fabs(angle - 2.0 * M_PI * freq) < 0.01,
                "lag: angle " + std::to_string(angle) + " for 2*pi*0.01");
  }

  // fade: state changes at the onset, the decision comes 15 beats later and the
  // estimate from before the onset is restored
  {
    Cfg cfg;
    cfg.acc_log2 = 6;
    cfg.lpf_shift = 1;
    const size_t onset = 1000, decide = 1015, finish = 1400;
    Stim st = sp_signal(
        rng, 2100, [&](size_t k) { return k < onset ? 0.3 : 0.9; }, [&](size_t k) { return k < onset ? 60.0 : -45.0; },
        amp, 10.0, false);
    for (size_t k = decide; k < st.beats.size(); ++k) {
      st.fade[k].active = true;
      st.fade[k].onset = st.beats[onset].tag;
      st.fade[k].ended = k >= finish + 20;
      st.fade[k].finish = st.beats[finish].tag;
    }
    Trace tr = bench.run("fade restore", cfg, st, 0.1);
    long lags_in_fade = 0, lags_after = 0;
    for (size_t k = decide + 32; k < finish; ++k) lags_in_fade += tr.sts[k].lag_valid;
    for (size_t k = finish + 100; k < st.beats.size(); ++k) lags_after += tr.sts[k].lag_valid;
    bench.check(lags_in_fade == 0 && lags_after > 0,
                "fade: no lag-one status from windows with faded beats (" + std::to_string(lags_in_fade) +
                    "), some after the fade (" + std::to_string(lags_after) + ")");
    bench.check(tr.sts[decide + 2].phi == tr.sts[990].phi && tr.sts[decide + 4].alpha == tr.sts[990].alpha,
                "fade: phi and alpha restored to the pre-onset estimate");
    bool held = true;
    for (size_t k = decide + 4; k < finish; ++k) held = held && tr.sts[k].phi == tr.sts[990].phi;
    bench.check(held, "fade: estimate held through the fade");
    double phi_end = tr.sts.back().phi * 360.0 / 65536.0 - 360.0;
    bench.check(std::fabs(phi_end + 45.0) < 2.0, "fade: estimate follows after the fade (" +
                                                     std::to_string(phi_end) + ")");
  }

  // a late decision: an estimate that includes faded beats was applied before
  // the decision and the restore takes the weights back to the pre-onset state
  {
    Cfg cfg;
    cfg.acc_log2 = 5;
    cfg.lpf_shift = 0;
    const size_t onset = 1000, decide = 1060;
    Stim st = sp_signal(
        rng, 1200, [&](size_t k) { return k < onset ? 0.3 : 0.9; }, [&](size_t k) { return k < onset ? 60.0 : -45.0; },
        amp, 10.0, false);
    for (size_t k = decide; k < st.beats.size(); ++k) {
      st.fade[k].active = true;
      st.fade[k].onset = st.beats[onset].tag;
    }
    Trace tr = bench.run("late fade decision", cfg, st, 0.1);
    // window 960..991 is applied after beat 1021, window 992..1023 after beat 1053
    bench.check(tr.sts[1058].phi != tr.sts[1030].phi, "late fade: the estimate of window 992..1023 was applied");
    bench.check(tr.sts[decide + 1].phi == tr.sts[1030].phi && tr.sts[decide + 3].alpha == tr.sts[1030].alpha,
                "late fade: phi and alpha restored from the last window before the onset");
  }

  // freeze from nsy_sup and a stride of 4 samples
  {
    Cfg cfg;
    cfg.acc_log2 = 5;
    cfg.acc_stride = 2;
    cfg.lpf_shift = 0;
    Stim st = sp_signal(rng, 700, [](size_t k) { return k < 300 ? 0.4 : 0.7; },
                        [](size_t k) { return k < 300 ? 30.0 : -90.0; }, amp, 15.0, false);
    for (size_t k = 280; k < 500; ++k) st.freeze[k] = 1;
    Trace tr = bench.run("freeze and stride", cfg, st, 0.2);
    bool held = true;
    for (size_t k = 290; k < 500; ++k) held = held && tr.sts[k].phi == tr.sts[285].phi;
    double phi_end = tr.sts.back().phi * 360.0 / 65536.0 - 360.0;
    bench.check(held, "freeze: phi held while freeze is set");
    bench.check(std::fabs(phi_end + 90.0) < 2.0, "freeze: phi follows after freeze (" + std::to_string(phi_end) + ")");
  }

  // a fade decided before any estimate exists restores nothing
  {
    Cfg cfg;
    cfg.acc_log2 = 5;
    cfg.lpf_shift = 1;
    Stim st = sp_signal(rng, 300, [](size_t) { return 0.6; }, [](size_t) { return 10.0; }, amp, 15.0, false);
    // tags above those of the earlier cases, whose history the flush must have cleared
    for (size_t k = 0; k < st.beats.size(); ++k) st.beats[k].tag = uint16_t(0x6000 + 4 * k);
    for (size_t k = 20; k < st.beats.size(); ++k) {
      st.fade[k].active = true;
      st.fade[k].onset = st.beats[8].tag;
      st.fade[k].ended = k >= 60;
      st.fade[k].finish = st.beats[40].tag;
    }
    Trace tr = bench.run("early fade", cfg, st, 0.2);
    bench.check(tr.sts[30].phi == 0 && tr.sts.back().phi != 0, "early fade: no entry to restore, estimate starts after");
  }

  // lpf_shift written from 4 to 5 with beat e + 5, e + 6 or e + 7 of window 1 (e = 63),
  // whose input differs from that of window 0 so that the filter gain shows in phi
  for (size_t beat = 68; beat <= 70; ++beat) {
    Cfg cfg;
    cfg.acc_log2 = 5;
    cfg.lpf_shift = 4;
    Stim st = sp_signal(rng, 240, [](size_t k) { return k < 32 ? 0.3 : 0.7; },
                        [](size_t k) { return k < 32 ? -135.0 : 100.0; }, amp, 10.0, false);
    bench.run("lpf_shift written with beat " + std::to_string(beat), cfg, st, 0.2, beat, 5);
  }

  // the largest shift, with both cross-correlation states negative
  {
    Cfg cfg;
    cfg.acc_log2 = 5;
    cfg.lpf_shift = 15;
    Stim st = sp_signal(rng, 240, [](size_t) { return 0.5; }, [](size_t) { return -135.0; }, amp, 10.0, false);
    bench.run("lpf_shift 15", cfg, st, 0.2);
  }

  // one clock of flush latency, DP pass-through with a beat in every clock: the beat of the
  // clock after the port flush falls is dropped, so the first output after the flush is the
  // beat after it
  {
    bench.top->csr_pol_mode = 3;
    for (uint16_t tag = 0x100; tag < 0x10a; ++tag) bench.drive_beat(tag, 0);
    for (uint16_t tag = 0x200; tag < 0x203; ++tag) bench.drive_beat(tag, 2);
    int first = bench.drive_beat(0x203, 0);
    for (uint16_t tag = 0x204; tag < 0x20c && first < 0; ++tag) first = bench.drive_beat(tag, 0);
    bench.check(first == 0x204, "first output after the flush from the second beat after the port flush, tag " +
                                    std::to_string(first));
    bench.top->sup_pol_ctl = 2;
    bench.tick();
    bench.top->sup_pol_ctl = 0;
    bench.tick();
  }

  // reset clears lag_re and lag_im, which a flush keeps
  {
    Cfg cfg;
    cfg.acc_log2 = 5;
    Stim st;
    for (size_t k = 0; k < 120; ++k) {
      Beat b;
      for (int s = 0; s < 16; ++s) {
        double ph = 2.0 * M_PI * 0.01 * double(16 * k + s);
        b.x[s] = Cplx{clamp10(200.0 * std::cos(ph)), clamp10(200.0 * std::sin(ph))};
      }
      b.tag = uint16_t(k);
      st.beats.push_back(b);
    }
    st.freeze.assign(st.beats.size(), 0);
    st.fade.assign(st.beats.size(), Fade{});
    bench.run("lag before reset", cfg, st, 0.1);
    const int64_t re = bench.lag_re(), im = bench.lag_im();
    bench.top->sup_pol_ctl = 2;
    bench.tick();
    bench.top->sup_pol_ctl = 0;
    bench.tick();
    bench.check(re != 0 && im != 0 && bench.lag_re() == re && bench.lag_im() == im, "lag kept by a flush");
    bench.top->rst_n = 0;
    bench.tick();
    bench.check(bench.lag_re() == 0 && bench.lag_im() == 0, "lag cleared in reset");
    bench.top->rst_n = 1;
    for (int i = 0; i < 4; ++i) bench.tick();
    bench.check(bench.lag_re() == 0 && bench.lag_im() == 0,
                "lag zero after reset, was " + std::to_string(re) + "/" + std::to_string(im));
  }

  bench.top->final();
  std::printf("%d passed, %d failed\n", bench.passed, bench.failed);
  return bench.failed == 0 ? 0 : 1;
}
