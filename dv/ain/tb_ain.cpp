#include <cmath>
#include <cstdint>
#include <cstdio>
#include <algorithm>
#include <functional>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vnsy_ain.h"
#include "ain_ref.h"
#include "nsy_tb_context.h"
#include "verilated.h"

using ain_ref::Cfg;
using ain_ref::Fade;
using ain_ref::Out;
using ain_ref::Sts;

namespace {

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

// per-beat stimulus: raw samples, hold and fade window arriving with the beat
struct Stim {
  std::vector<std::vector<std::vector<int>>> raw;  // [beat][lane][sample]
  std::vector<int> hold;
  std::vector<Fade> fade;
  // one idle clock with the fade window closed before the beat
  std::vector<int> closed_before;
};

struct Trace {
  std::vector<Out> out;       // output seen after accepted beat k
  std::vector<Sts> sts;       // status after accepted beat k
  std::vector<unsigned> gain; // gain register after accepted beat k
  // from the reference: tracking gear after accepted beat k, gain of the history entry of beat m
  std::vector<bool> tracking;
  std::vector<unsigned> entry_gain;
};

struct Bench {
  std::unique_ptr<VerilatedContext> ctx;
  std::unique_ptr<Vnsy_ain> top;
  std::mt19937 rng{1220u};
  bool fresh = true;
  int passed = 0;
  int failed = 0;

  Bench() : ctx(nsy_tb::make_context()), top(new Vnsy_ain(ctx.get())) {
    nsy_tb::check_initial_state(*top, top->adc_ain_data, "adc_ain_data");
    top->clk = 0;
    top->rst_n = 1;
    top->adc_ain_valid = 0;
    top->sup_ain_ctl = 0;
    top->sup_ain_fade = 0;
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

  void set_cfg(const Cfg& c) {
    uint32_t w[4] = {0, 0, 0, 0};
    put_bits(w, 0, 4, c.agc_decay);
    put_bits(w, 4, 4, c.agc_attack);
    put_bits(w, 8, 16, c.agc_target);
    put_bits(w, 24, 1, c.agc_en);
    for (int p = 0; p < 2; ++p) {
      put_bits(w, 25 + 16 * p, 16, uint16_t(c.iq_phase[p]));
      put_bits(w, 57 + 16 * p, 16, uint16_t(c.iq_gain[p]));
    }
    put_bits(w, 89, 4, c.dc_shift);
    for (int lane = 0; lane < 4; ++lane) put_bits(w, 93 + 6 * lane, 6, c.deskew[lane]);
    for (int i = 0; i < 4; ++i) top->csr_ain_cfg[i] = w[i];
  }

  // the unit registers the flush, so it lasts a clock after the port
  void flush() {
    top->adc_ain_valid = 0;
    top->sup_ain_ctl = 2;
    tick();
    top->sup_ain_ctl = 0;
    tick();
  }

  // drives the beats and compares every output beat, status word and gain
  Trace run(const std::string& name, const Cfg& cfg, const Stim& stim, double gap) {
    set_cfg(cfg);
    // the first case starts from reset, every later one from a flush. The unit registers its
    // configuration, so one clock passes between the setting and the first beat either way.
    if (!fresh) {
      flush();
    } else {
      top->adc_ain_valid = 0;
      tick();
    }
    fresh = false;
    ain_ref::Model model(cfg);
    Trace trace;
    std::bernoulli_distribution idle(gap);
    int out_checks = 0;
    for (size_t k = 0; k < stim.raw.size(); ++k) {
      if (stim.closed_before[k]) {
        top->adc_ain_valid = 0;
        top->sup_ain_fade = 0;
        tick();
      }
      while (idle(rng)) {
        top->adc_ain_valid = 0;
        tick();
        check(!top->ain_ddc_valid, name + " no output without a beat");
      }
      uint32_t words[16] = {0};
      int raw[4][16];
      for (int lane = 0; lane < 4; ++lane) {
        for (int s = 0; s < 16; ++s) {
          raw[lane][s] = stim.raw[k][lane][s];
          put_bits(words, lane * 128 + s * 8, 8, uint8_t(raw[lane][s]));
        }
      }
      for (int i = 0; i < 16; ++i) top->adc_ain_data[i] = words[i];
      top->adc_ain_valid = 1;
      top->sup_ain_ctl = stim.hold[k] ? 1 : 0;
      top->sup_ain_fade = fade_bits(stim.fade[k]);
      Out expect;
      Sts expect_sts;
      model.step(raw, stim.hold[k], stim.fade[k], expect, expect_sts);
      tick();
      top->adc_ain_valid = 0;

      Out got;
      got.valid = top->ain_ddc_valid;
      const uint32_t* b = reinterpret_cast<const uint32_t*>(&top->ain_ddc_beat[0]);
      for (int s = 0; s < 16; ++s) {
        got.smp[0][s] = sext(get_bits(b, 20 * s, 10), 10);
        got.smp[1][s] = sext(get_bits(b, 20 * s + 10, 10), 10);
        got.smp[2][s] = sext(get_bits(b, 320 + 20 * s, 10), 10);
        got.smp[3][s] = sext(get_bits(b, 320 + 20 * s + 10, 10), 10);
      }
      got.tag = uint16_t(get_bits(b, 648, 16));
      got.fade = get_bits(b, 665, 1);
      bool side_zero = get_bits(b, 640, 8) == 0 && get_bits(b, 664, 1) == 0;
      check(got.valid == expect.valid, name + " output valid at beat " + std::to_string(k));
      if (got.valid && expect.valid) {
        bool same = true;
        for (int lane = 0; lane < 4; ++lane)
          for (int s = 0; s < 16; ++s) same = same && got.smp[lane][s] == expect.smp[lane][s];
        check(same, name + " samples of beat " + std::to_string(expect.tag));
        check(got.tag == expect.tag && got.fade == expect.fade && side_zero,
              name + " sideband of beat " + std::to_string(expect.tag));
        ++out_checks;
      }

      uint64_t sts = top->ain_sup_sts;
      Sts got_sts;
      got_sts.locked = sts & 1u;
      got_sts.gain = unsigned((sts >> 1) & 0xffffu);
      got_sts.power = uint32_t((sts >> 17) & 0xffffffu);
      got_sts.power_tag = uint16_t((sts >> 41) & 0xffffu);
      got_sts.power_valid = (sts >> 57) & 1u;
      check(got_sts.gain == expect_sts.gain && got_sts.locked == expect_sts.locked,
            name + " gain " + std::to_string(got_sts.gain) + "/" + std::to_string(expect_sts.gain) +
                " after beat " + std::to_string(k));
      check(got_sts.power_valid == expect_sts.power_valid &&
                (!got_sts.power_valid ||
                 (got_sts.power == expect_sts.power && got_sts.power_tag == expect_sts.power_tag)),
            name + " power status after beat " + std::to_string(k));
      trace.out.push_back(got);
      trace.sts.push_back(got_sts);
      trace.gain.push_back(got_sts.gain);
      trace.tracking.push_back(model.tracking());
    }
    for (int64_t m = 0; m + 5 < model.beats(); ++m) trace.entry_gain.push_back(model.entry_gain_of(m));
    check(out_checks > 0, name + " output beats compared");
    return trace;
  }

  // a reset after a run clears the power status at once, before any beat
  void reset_status(const std::string& name) {
    top->adc_ain_valid = 0;
    top->rst_n = 0;
    top->eval();
    for (int cycle = 0; cycle < 3; ++cycle) {
      uint64_t sts = top->ain_sup_sts;
      check(((sts >> 17) & 0xffffffu) == 0 && ((sts >> 41) & 0xffffu) == 0 && ((sts >> 57) & 1u) == 0,
            name + ": power, power_tag and power_valid read 0 in reset cycle " + std::to_string(cycle));
      tick();
    }
    top->rst_n = 1;
    tick();
    uint64_t sts = top->ain_sup_sts;
    check(((sts >> 17) & 0xffffffu) == 0 && ((sts >> 41) & 0xffffu) == 0,
          name + ": power and power_tag read 0 after reset");
  }
};

Stim noise(std::mt19937& rng, size_t beats, const std::function<double(size_t)>& amp,
           const std::function<int(size_t, int)>& offset) {
  Stim st;
  std::normal_distribution<double> g(0.0, 1.0);
  for (size_t k = 0; k < beats; ++k) {
    std::vector<std::vector<int>> beat(4, std::vector<int>(16));
    for (int lane = 0; lane < 4; ++lane) {
      for (int s = 0; s < 16; ++s) {
        long v = std::lround(amp(k) * g(rng)) + offset(k, lane);
        beat[lane][s] = int(v > 127 ? 127 : (v < -128 ? -128 : v));
      }
    }
    st.raw.push_back(beat);
  }
  st.hold.assign(beats, 0);
  st.fade.assign(beats, Fade{});
  st.closed_before.assign(beats, 0);
  return st;
}

}  // namespace

int main(int argc, char** argv) {
  nsy_tb::keep_arguments(argc, argv);
  Bench bench;
  std::mt19937 rng(99u);
  auto no_offset = [](size_t, int) { return 0; };

  // deskew 0, 17, 32 (and 40, which acts as 32), checked against the raw lanes
  for (int pass = 0; pass < 2; ++pass) {
    Cfg cfg;
    const unsigned skew[2][4] = {{0, 17, 32, 5}, {32, 0, 40, 17}};
    for (int lane = 0; lane < 4; ++lane) cfg.deskew[lane] = skew[pass][lane];
    cfg.dc_shift = 15;
    Stim st = noise(rng, 64, [](size_t) { return 30.0; }, no_offset);
    std::string name = "deskew " + std::to_string(pass);
    Trace tr = bench.run(name, cfg, st, 0.3);
    bool ok = true;
    for (size_t k = 6; k < tr.out.size(); ++k) {
      size_t m = k - 6;
      for (int lane = 0; lane < 4; ++lane) {
        unsigned d = skew[pass][lane] > 32 ? 32 : skew[pass][lane];
        for (int s = 0; s < 16; ++s) {
          long i = long(16 * m + s) - long(d);
          int expect = i < 0 ? 0 : st.raw[i / 16][lane][i % 16];
          ok = ok && tr.out[k].smp[lane][s] == expect;
        }
      }
    }
    bench.check(ok, name + " lanes equal the delayed converter lanes");
  }

  // dc removal with a fast mean, offsets of +20 and -12 LSB
  {
    Cfg cfg;
    cfg.dc_shift = 4;
    Stim st = noise(rng, 400, [](size_t) { return 10.0; },
                    [](size_t, int lane) { return lane == 1 ? 20 : (lane == 2 ? -12 : 0); });
    Trace tr = bench.run("dc removal", cfg, st, 0.2);
    double mean[4] = {0, 0, 0, 0};
    for (size_t k = 300; k < tr.out.size(); ++k)
      for (int lane = 0; lane < 4; ++lane)
        for (int s = 0; s < 16; ++s) mean[lane] += double(tr.out[k].smp[lane][s]);
    bool ok = true;
    for (int lane = 0; lane < 4; ++lane) ok = ok && std::fabs(mean[lane] / (100.0 * 16.0)) < 1.0;
    bench.check(ok, "dc removal leaves less than 1 LSB of mean");
  }

  // i/q gain and coupling
  {
    Cfg cfg;
    cfg.iq_gain[0] = 18000;
    cfg.iq_phase[0] = -2500;
    cfg.iq_gain[1] = 15000;
    cfg.iq_phase[1] = 3000;
    Stim st = noise(rng, 80, [](size_t) { return 40.0; }, no_offset);
    bench.run("iq correction", cfg, st, 0.2);
  }

  // agc attack on a 12 dB rise and decay on a 12 dB fall
  {
    Cfg cfg;
    cfg.agc_en = true;
    cfg.agc_target = 400;  // beat power 102400, rms about 40 per rail
    cfg.agc_attack = 3;
    cfg.agc_decay = 9;
    auto amp = [](size_t k) { return (k >= 600 && k < 1200) ? 48.0 : (k < 600 ? 6.0 : 12.0); };
    Stim st = noise(rng, 1800, amp, no_offset);
    Trace tr = bench.run("agc", cfg, st, 0.2);
    unsigned before = tr.gain[599];
    unsigned attack = tr.gain[600 + 40];
    unsigned settled = tr.gain[1199];
    unsigned decay = tr.gain[1200 + 40];
    unsigned recovered = tr.gain[1799];
    bench.check(attack * 3 < before, "attack: gain falls by more than 3x within 40 beats (" +
                                         std::to_string(before) + " -> " + std::to_string(attack) + ")");
    bench.check(decay < settled * 5 / 4, "decay: gain rises by less than 25% within 40 beats");
    bench.check(recovered > settled * 2, "decay: gain recovers over 600 beats");
    // the register after beat k holds the gain of beat k - 4, which follows the power of beat k - 11
    bench.check(tr.gain[610] > tr.gain[609] && tr.gain[611] < tr.gain[610],
                "loop latency: the first loud beat (600) lowers the gain of beat 607");
  }

  // step response: the gain settles, the loop moves to its tracking gear, and a 12 dB step
  // is answered by the first fast attack on the gain of the stated loop latency
  {
    const int kStatedLatency = 7;  // doc/units/nsy_ain.rst, AGC loop
    const size_t step_at = 2500;
    Cfg cfg;
    cfg.agc_en = true;
    cfg.agc_target = 400;
    cfg.agc_attack = 3;
    cfg.agc_decay = 8;
    auto amp = [&](size_t k) { return k < step_at ? 12.0 : 48.0; };
    Stim st = noise(rng, step_at + 200, amp, no_offset);
    Trace tr = bench.run("agc step response", cfg, st, 0.2);
    // gain of beat m is the register after beat m + 4
    auto gain_of = [&](size_t m) { return double(tr.gain[m + 4]); };
    // ripple over the last 1000 beats before the step, in the tracking gear, against the
    // first 300 beats after the first attack, in the acquisition gear
    size_t first_attack = 0;
    for (size_t m = 1; m + 4 < step_at && !first_attack; ++m)
      if (gain_of(m) < gain_of(m - 1)) first_attack = m;
    auto spread = [&](size_t from, size_t to) {
      double lo = 1e9, hi = 0, sum = 0;
      for (size_t m = from; m < to; ++m) {
        lo = std::min(lo, gain_of(m));
        hi = std::max(hi, gain_of(m));
        sum += gain_of(m);
      }
      return (hi - lo) / (sum / double(to - from));
    };
    const double acq = spread(first_attack, first_attack + 200);
    const double trk = spread(step_at - 1000, step_at);
    char text[160];
    std::snprintf(text, sizeof(text),
                  "agc ripple: peak to peak %.1f %% in tracking against %.1f %% in acquisition", 100 * trk,
                  100 * acq);
    std::printf("     %s\n", text);
    bench.check(first_attack > 0 && trk < acq / 3 && trk < 0.08, text);
    // first beat whose gain is lowered by a fast attack (2^-3, more than 6 %)
    int latency = -1;
    for (size_t m = step_at; m + 4 < tr.gain.size() && latency < 0; ++m)
      if (gain_of(m) < gain_of(m - 1) * 0.94) latency = int(m - step_at);
    std::snprintf(text, sizeof(text), "agc loop latency: %d beats from the power step to the first gain change (stated %d, limit 24)",
                  latency, kStatedLatency);
    std::printf("     %s\n", text);
    bench.check(latency > 0 && latency <= kStatedLatency && latency <= 24, text);
  }

  // symmetric saturation: the gain climbs on a quiet input, then a loud burst clips
  {
    Cfg cfg;
    cfg.agc_en = true;
    cfg.agc_target = 400;
    cfg.agc_attack = 6;
    cfg.agc_decay = 4;
    auto amp = [](size_t k) { return k < 250 ? 2.0 : 90.0; };
    Stim st = noise(rng, 270, amp, no_offset);
    Trace tr = bench.run("saturation", cfg, st, 0.1);
    int high = 0, low = 0;
    for (size_t k = 250; k < tr.out.size(); ++k)
      for (int lane = 0; lane < 4; ++lane)
        for (int s = 0; s < 16; ++s) {
          high += tr.out[k].smp[lane][s] == 511;
          low += tr.out[k].smp[lane][s] == -511;
        }
    bench.check(tr.gain[249] > 8 * 4096 && high > 0 && low > 0,
                "saturation: output clips at +511 and -511 (" + std::to_string(high) + ", " + std::to_string(low) + ")");
  }

  // hold, fade by tag and restore of the pre-onset gain: a typical decision
  // delay, one inside the group of gains not yet in the ram, the oldest entry
  // (delta = 2047)
  const struct {
    size_t onset;
    size_t decide;
  } fades[] = {{700, 716}, {701, 707}, {2197 - 2046, 2202}};
  for (const auto& f : fades) {
    Cfg cfg;
    cfg.agc_en = true;
    cfg.agc_target = 400;
    cfg.agc_attack = 3;
    cfg.agc_decay = 8;
    const size_t onset = f.onset, decide = f.decide, finish = f.decide + 200;
    auto amp = [&](size_t k) { return (k >= onset && k < finish) ? 2.0 : (k < 400 ? 12.0 : 30.0); };
    Stim st = noise(rng, finish + 300, amp, no_offset);
    for (size_t k = decide; k < st.fade.size(); ++k) {
      st.fade[k].active = true;
      st.fade[k].onset = uint16_t(onset);
      st.fade[k].ended = k >= finish + 20;
      st.fade[k].finish = uint16_t(finish);
    }
    for (size_t k = finish + 100; k < finish + 110; ++k) st.hold[k] = 1;
    std::string name = "fade restore " + std::to_string(onset) + "/" + std::to_string(decide);
    Trace tr = bench.run(name, cfg, st, 0.2);
    // the history entry of the beat before the onset holds the gain average of that beat
    unsigned pre_onset = tr.entry_gain[onset - 1];
    bench.check(tr.gain[decide + 1] == pre_onset, name + ": restored gain equals the average of the beat before onset (" +
                                                      std::to_string(tr.gain[decide + 1]) + "/" +
                                                      std::to_string(pre_onset) + ")");
    // pre-onset powers still in the loop may move the gain for a few beats
    size_t hold_from = std::max(decide + 1, onset + 11);
    bool held = true;
    for (size_t k = hold_from; k < finish + 10; ++k) held = held && tr.gain[k] == tr.gain[hold_from];
    bench.check(held, name + ": gain held through the fade");
    bool marked = true;
    for (size_t k = decide + 6; k < finish; ++k) marked = marked && tr.out[k].fade == (k - 6 >= onset);
    bench.check(marked, name + ": fade bits by tag");
  }

  // beat power from the status words of a trace, by tag
  auto powers_of = [](const Trace& tr) {
    std::vector<double> power(tr.sts.size(), -1.0);
    for (const Sts& sts : tr.sts)
      if (sts.power_valid && sts.power_tag < power.size()) power[sts.power_tag] = double(sts.power);
    return power;
  };
  auto mean_of = [](const std::vector<double>& values, size_t from, size_t to) {
    double sum = 0;
    for (size_t m = from; m < to; ++m) sum += values[m];
    return sum / double(to - from);
  };
  // largest one-beat fall of the gain of beats from..to, relative to the gain before it
  auto largest_fall = [](const Trace& tr, size_t from, size_t to) {
    double fall = 0;
    for (size_t m = from; m < to; ++m)
      fall = std::max(fall, 1.0 - double(tr.gain[m + 4]) / double(tr.gain[m + 3]));
    return fall;
  };

  // the gear survives a deep fade: tracking before, a 20 dB fade of 300 beats decided 16
  // beats after the window's onset, and only tracking-size attacks (2^-7, under 1 %) in the
  // 600 beats after it, where an acquisition attack is 2^-3. In the second case the window
  // opens 30 beats after the fade began, as when noise breaks the detector's first run.
  for (size_t late : {size_t{0}, size_t{30}}) {
    Cfg cfg;
    cfg.agc_en = true;
    cfg.agc_target = 400;
    cfg.agc_attack = 3;
    cfg.agc_decay = 8;
    const size_t start = 2000, onset = start + late, decide = onset + 16, finish = 2300;
    auto amp = [&](size_t k) { return (k >= start && k < finish) ? 1.2 : 12.0; };
    Stim st = noise(rng, finish + 700, amp, no_offset);
    for (size_t k = decide; k < st.fade.size(); ++k) {
      st.fade[k].active = true;
      st.fade[k].onset = uint16_t(onset);
      st.fade[k].ended = k >= finish + 20;
      st.fade[k].finish = uint16_t(finish);
    }
    const std::string name = late == 0 ? "gear after a fade" : "gear after a late window";
    Trace tr = bench.run(name, cfg, st, 0.2);
    bench.check(tr.tracking[start - 1], name + ": the reference is in the tracking gear before the fade");
    const double fall = largest_fall(tr, finish + 20, finish + 620);
    char text[160];
    std::snprintf(text, sizeof(text), "%s: largest gain step %.2f %% in the 600 beats after the fade", name.c_str(),
                  100 * fall);
    std::printf("     %s\n", text);
    bench.check(fall < 0.02, text);
  }

  // a window opened in a ripple trough of the acquisition gear on an unfaded signal: the
  // restored gain is the average level, so the power while held reaches the end level of the
  // fade detector (0.6875 of its reference at the reset SUP_FADE). One beat of zeros in 150
  // is an underload that keeps the acquisition gear.
  {
    Cfg cfg;
    cfg.agc_en = true;
    cfg.agc_target = 400;
    cfg.agc_attack = 4;
    cfg.agc_decay = 7;
    const size_t beats = 3200;
    Stim st = noise(rng, beats, [](size_t) { return 12.0; }, no_offset);
    for (size_t k = 150; k < beats; k += 150)
      for (auto& lane : st.raw[k])
        for (int& smp : lane) smp = 0;
    // the gain trace of the reference alone places the onset after the deepest trough
    ain_ref::Model pre(cfg);
    for (size_t k = 0; k < beats; ++k) {
      Out out;
      Sts sts;
      int raw[4][16];
      for (int lane = 0; lane < 4; ++lane)
        for (int smp = 0; smp < 16; ++smp) raw[lane][smp] = st.raw[k][lane][smp];
      pre.step(raw, false, Fade{}, out, sts);
    }
    size_t trough = 1800;
    for (size_t m = 1800; m < 2400; ++m)
      if (pre.gain_of(m) < pre.gain_of(trough)) trough = m;
    const size_t onset = trough + 1, decide = onset + 16, finish = onset + 400;
    for (size_t k = decide; k < beats; ++k) {
      st.fade[k].active = true;
      st.fade[k].onset = uint16_t(onset);
      st.fade[k].ended = k >= finish + 20;
      st.fade[k].finish = uint16_t(finish);
    }
    Trace tr = bench.run("trough fade", cfg, st, 0.2);
    std::vector<double> gain(tr.gain.size() - 4);
    for (size_t m = 0; m < gain.size(); ++m) gain[m] = tr.gain[m + 4];
    const double level = mean_of(gain, onset - 1000, onset);
    const double restored = tr.gain[decide + 1];
    const std::vector<double> power = powers_of(tr);
    const double before = mean_of(power, onset - 1000, onset);
    const double held = mean_of(power, decide + 12, finish);
    bench.check(!tr.tracking[onset - 1] && gain[onset - 1] < 0.9 * level,
                "trough fade: onset after a trough in the acquisition gear (" + std::to_string(gain[onset - 1]) +
                    " against a mean of " + std::to_string(level) + ")");
    char text[200];
    std::snprintf(text, sizeof(text), "trough fade: restored gain %.0f, %.3f of the mean gain before the onset",
                  restored, restored / level);
    std::printf("     %s\n", text);
    bench.check(std::fabs(restored / level - 1.0) < 0.05, text);
    std::snprintf(text, sizeof(text), "trough fade: power while held %.3f of the power before the onset, end level 0.6875",
                  held / before);
    std::printf("     %s\n", text);
    bench.check(held / before >= 0.6875, text);
    // the ripple of the acquisition gear stays below an overload, so the average still smooths it
    double peak = 0;
    for (size_t m = 1000; m < onset; ++m) peak = std::max(peak, power[m]);
    std::snprintf(text, sizeof(text), "trough fade: largest beat power before the onset %.3f of 2T", peak / (2.0 * 400 * 256));
    std::printf("     %s\n", text);
    bench.check(peak <= 2.0 * 400 * 256, text);
  }

  // a window that ends and is reopened by a second fade reloads the state of its first
  // restore and holds it to the end, then the gear is still the tracking gear
  {
    Cfg cfg;
    cfg.agc_en = true;
    cfg.agc_target = 400;
    cfg.agc_attack = 3;
    cfg.agc_decay = 8;
    const size_t onset = 2000, decide = 2016, finish = 2150;
    const size_t second = 2200, reopen = 2216, second_end = 2400;
    auto amp = [&](size_t k) {
      return ((k >= onset && k < finish) || (k >= second && k < second_end)) ? 1.2 : 12.0;
    };
    Stim st = noise(rng, second_end + 700, amp, no_offset);
    for (size_t k = decide; k < st.fade.size(); ++k) {
      st.fade[k].active = true;
      st.fade[k].onset = uint16_t(onset);
      st.fade[k].ended = (k >= finish + 20 && k < reopen) || k >= second_end + 20;
      st.fade[k].finish = uint16_t(k < reopen ? finish : second_end);
    }
    Trace tr = bench.run("reopened fade", cfg, st, 0.2);
    const unsigned first = tr.gain[decide + 1];
    bench.check(tr.gain[reopen + 1] == first, "reopened fade: the reopening reloads the gain of the first restore (" +
                                                  std::to_string(tr.gain[reopen + 1]) + "/" +
                                                  std::to_string(first) + ")");
    bool held = true;
    for (size_t k = reopen + 1; k < second_end + 4; ++k) held = held && tr.gain[k] == first;
    bench.check(held, "reopened fade: gain held to the end of the second fade");
    const double fall = largest_fall(tr, second_end + 20, second_end + 620);
    char text[160];
    std::snprintf(text, sizeof(text), "reopened fade: largest gain step %.2f %% in the 600 beats after the fade",
                  100 * fall);
    std::printf("     %s\n", text);
    bench.check(fall < 0.02, text);
  }

  // a held window closes in a clock without a converter word and a window with a new onset
  // opens with the next beat: it restores the entry of its own onset, not the kept entry of
  // the older fade, after the level has moved by 2.5 dB between the two
  {
    Cfg cfg;
    cfg.agc_en = true;
    cfg.agc_target = 400;
    cfg.agc_attack = 3;
    cfg.agc_decay = 8;
    const size_t onset = 2000, decide = 2016, finish = 2150;
    const size_t second = 3290, opened = 3300, second_end = 3500;
    auto amp = [&](size_t k) {
      if ((k >= onset && k < finish) || (k >= second && k < second_end)) return 1.2;
      return k < onset ? 12.0 : 9.0;
    };
    Stim st = noise(rng, second_end + 300, amp, no_offset);
    for (size_t k = decide; k < st.fade.size(); ++k) {
      const bool first_window = k < opened;
      st.fade[k].active = true;
      st.fade[k].onset = uint16_t(first_window ? onset : second);
      st.fade[k].ended = first_window ? k >= finish + 20 : k >= second_end + 20;
      st.fade[k].finish = uint16_t(first_window ? finish : second_end);
    }
    st.closed_before[opened] = 1;
    Trace tr = bench.run("window after a closed window", cfg, st, 0.2);
    const unsigned first = tr.gain[decide + 1];
    const unsigned own = tr.entry_gain[second - 1];
    const unsigned restored = tr.gain[opened + 1];
    const std::string text = "window after a closed window: restored gain " + std::to_string(restored) +
                             ", entry of its own onset " + std::to_string(own) + ", first restore " +
                             std::to_string(first);
    std::printf("     %s\n", text.c_str());
    bench.check(own != first, "window after a closed window: the level moved between the two fades");
    bench.check(restored == own, text);
  }

  // a signal that returns after the gain sat at its limit is followed by a run of overload
  // attacks, and a fade decided 60 beats after the first attack is restored to the gain the
  // loop has reached, not to the limit
  {
    Cfg cfg;
    cfg.agc_en = true;
    cfg.agc_target = 400;
    cfg.agc_attack = 4;
    cfg.agc_decay = 7;
    const size_t rise = 1500, beats = 2600;
    Stim st = noise(rng, beats, [&](size_t k) { return k < rise ? 1.0 : 12.0; }, no_offset);
    ain_ref::Model pre(cfg);
    for (size_t k = 0; k < beats; ++k) {
      Out out;
      Sts sts;
      int raw[4][16];
      for (int lane = 0; lane < 4; ++lane)
        for (int smp = 0; smp < 16; ++smp) raw[lane][smp] = st.raw[k][lane][smp];
      pre.step(raw, false, Fade{}, out, sts);
    }
    size_t first_attack = rise;
    while (first_attack < beats && pre.gain_of(first_attack) >= pre.gain_of(first_attack - 1)) ++first_attack;
    const size_t onset = first_attack + 60, decide = onset + 16, finish = onset + 300;
    for (size_t k = onset; k < finish; ++k)
      for (auto& lane : st.raw[k])
        for (int& smp : lane) smp = int(std::lround(smp / 10.0));
    for (size_t k = decide; k < beats; ++k) {
      st.fade[k].active = true;
      st.fade[k].onset = uint16_t(onset);
      st.fade[k].ended = k >= finish + 20;
      st.fade[k].finish = uint16_t(finish);
    }
    Trace tr = bench.run("fade after a return", cfg, st, 0.2);
    const double before = tr.gain[onset - 1 + 4];
    const double restored = tr.gain[decide + 1];
    char text[200];
    std::snprintf(text, sizeof(text),
                  "fade after a return: gain %.0f before the limit, %.0f before the onset, restored %.0f (%.2f dB)",
                  double(pre.gain_of(rise - 1)), before, restored, 20 * std::log10(restored / before));
    std::printf("     %s\n", text);
    bench.check(pre.gain_of(rise - 1) == 65535 && first_attack < rise + 20,
                "fade after a return: gain at the limit before the rise and attacked after it");
    bench.check(std::fabs(20 * std::log10(restored / before)) < 2.0, text);
  }

  bench.reset_status("reset after a run");

  bench.top->final();
  std::printf("%d passed, %d failed\n", bench.passed, bench.failed);
  return bench.failed == 0 ? 0 : 1;
}
