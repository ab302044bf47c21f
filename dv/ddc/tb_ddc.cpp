#include <cmath>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vnsy_ddc.h"
#include "ddc_ref.h"
#include "nsy_tb_context.h"
#include "verilated.h"

using ddc_ref::Cplx;
using ddc_ref::Fade;
using ddc_ref::LevelRows;
using ddc_ref::OutBeat;

namespace {

// smp_beat_t: x[s] at 20s, y[s] at 320 + 20s, re low, didx 640, tag 648, marker 664, fade 665
constexpr int kBeatY = 320;
constexpr int kSideDidx = 640;
constexpr int kSideTag = 648;
constexpr int kSideMarker = 664;
constexpr int kSideFade = 665;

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

struct Bench {
  std::unique_ptr<VerilatedContext> ctx;
  std::unique_ptr<Vnsy_ddc> top;
  std::mt19937 rng{20251220u};
  uint32_t dut_freq = 0;
  bool fresh = true;
  int passed = 0;
  int64_t lowest_level = 2048;
  LevelRows level_rows;
  int failed = 0;

  Bench() : ctx(nsy_tb::make_context()), top(new Vnsy_ddc(ctx.get())) {
    nsy_tb::check_initial_state(*top, top->ain_ddc_beat, "ain_ddc_beat");
    top->clk = 0;
    top->rst_n = 1;
    top->ain_ddc_valid = 0;
    top->sup_ddc_ctl = 0;
    top->sup_ddc_fade = 0;
    top->csr_ddc_cfg = 0;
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

  // the unit registers the flush, so it acts from the clock after the port and ends a clock
  // after the port flush falls
  void flush() {
    top->ain_ddc_valid = 0;
    top->sup_ddc_ctl = uint64_t{1} << 33;
    tick();
    tick();
    top->sup_ddc_ctl = 0;
    tick();
  }

  uint64_t status_power() const {
    return get_bits(reinterpret_cast<const uint32_t*>(&top->ddc_sup_sts[0]), 32, 24);
  }

  uint32_t status_freq() const {
    return uint32_t(get_bits(reinterpret_cast<const uint32_t*>(&top->ddc_sup_sts[0]), 0, 32));
  }

  // one input beat of a constant sample with the given tag and controls
  void drive_beat(uint16_t tag, uint64_t ctl) {
    uint32_t words[21] = {0};
    for (int s = 0; s < 16; ++s) {
      put_bits(words, 20 * s, 10, 100);
      put_bits(words, kBeatY + 20 * s, 10, uint64_t(-100));
    }
    put_bits(words, kSideTag, 16, tag);
    for (int w = 0; w < 21; ++w) top->ain_ddc_beat[w] = words[w];
    top->ain_ddc_valid = 1;
    top->sup_ddc_ctl = ctl;
    tick();
    top->ain_ddc_valid = 0;
    top->sup_ddc_ctl = 0;
  }

  struct Input {
    std::vector<Cplx> x, y;  // 16 per beat
    std::vector<int> load;   // freq load flag per beat
    std::vector<uint32_t> freq;
  };

  // drives the input beats, compares every output beat and status entry,
  // returns the output beats seen
  std::vector<OutBeat> run(const std::string& name, unsigned n, const Input& in, const Fade& fade, double gap) {
    // the first case starts from reset, every later one from a flush
    if (!fresh) flush();
    fresh = false;
    top->csr_ddc_cfg = n;
    top->sup_ddc_fade = fade_bits(fade);
    ddc_ref::Model model(n, dut_freq, fade);
    size_t beats = in.load.size();
    std::deque<OutBeat> expect_out, expect_sts;
    std::vector<OutBeat> seen;
    std::bernoulli_distribution idle(gap);
    uint64_t accepted = 0;
    int out_checks = 0, sts_checks = 0;
    uint32_t words[21] = {0};
    for (size_t k = 0; k < beats; ++k) {
      while (idle(rng)) {
        top->ain_ddc_valid = 0;
        tick();
        observe(name, accepted, expect_out, expect_sts, seen, fade, out_checks, sts_checks);
      }
      for (int s = 0; s < 16; ++s) {
        const Cplx& xv = in.x[16 * k + s];
        const Cplx& yv = in.y[16 * k + s];
        put_bits(words, 20 * s, 10, uint64_t(xv.re));
        put_bits(words, 20 * s + 10, 10, uint64_t(xv.im));
        put_bits(words, kBeatY + 20 * s, 10, uint64_t(yv.re));
        put_bits(words, kBeatY + 20 * s + 10, 10, uint64_t(yv.im));
      }
      uint16_t tag = uint16_t(0x7ff0 + k);
      put_bits(words, kSideDidx, 8, 0);
      put_bits(words, kSideTag, 16, tag);
      put_bits(words, kSideMarker, 2, 0);
      for (int w = 0; w < 21; ++w) top->ain_ddc_beat[w] = words[w];
      top->ain_ddc_valid = 1;
      top->sup_ddc_ctl = (uint64_t(in.load[k]) << 32) | in.freq[k];
      model.beat(&in.x[16 * k], &in.y[16 * k], tag, in.load[k], in.freq[k]);
      if (in.load[k]) dut_freq = in.freq[k];
      for (const OutBeat& b : model.take()) {
        expect_out.push_back(b);
        expect_sts.push_back(b);
      }
      tick();
      ++accepted;
      top->ain_ddc_valid = 0;
      top->sup_ddc_ctl = 0;
      observe(name, accepted, expect_out, expect_sts, seen, fade, out_checks, sts_checks);
    }
    check(expect_out.empty() || expect_out.front().present_after >= accepted,
          name + " all due output beats seen");
    check(out_checks > 0 && sts_checks > 0, name + " output beats compared");
    check(get_bits(reinterpret_cast<const uint32_t*>(&top->ddc_sup_sts[0]), 0, 32) == model.freq(),
          name + " frequency status");
    lowest_level = model.lowest_level();
    level_rows = model.level_rows();
    return seen;
  }

  void observe(const std::string& name, uint64_t accepted, std::deque<OutBeat>& expect_out,
               std::deque<OutBeat>& expect_sts, std::vector<OutBeat>& seen, const Fade& fade,
               int& out_checks, int& sts_checks) {
    if (top->ddc_pol_valid) {
      const uint32_t* w = reinterpret_cast<const uint32_t*>(&top->ddc_pol_beat[0]);
      OutBeat got;
      for (int s = 0; s < 16; ++s) {
        got.x[s].re = sext(get_bits(w, 20 * s, 10), 10);
        got.x[s].im = sext(get_bits(w, 20 * s + 10, 10), 10);
        got.y[s].re = sext(get_bits(w, kBeatY + 20 * s, 10), 10);
        got.y[s].im = sext(get_bits(w, kBeatY + 20 * s + 10, 10), 10);
      }
      got.didx = uint8_t(get_bits(w, kSideDidx, 8));
      got.tag = uint16_t(get_bits(w, kSideTag, 16));
      got.marker = get_bits(w, kSideMarker, 1);
      got.fade = get_bits(w, kSideFade, 1);
      seen.push_back(got);
      if (expect_out.empty()) {
        check(false, name + " unexpected output beat");
      } else {
        const OutBeat& e = expect_out.front();
        bool same = true;
        for (int s = 0; s < 16; ++s) {
          same = same && got.x[s].re == e.x[s].re && got.x[s].im == e.x[s].im;
          same = same && got.y[s].re == e.y[s].re && got.y[s].im == e.y[s].im;
        }
        bool side = got.didx == e.didx && got.tag == e.tag && got.marker == e.marker &&
                    got.fade == ddc_ref::tag_in_fade(fade, e.tag);
        bool timing = e.present_after + 1 == accepted;
        char buf[160];
        std::snprintf(buf, sizeof buf, " beat %u tag %04x/%04x marker %d/%d after %llu/%llu", e.didx, got.tag,
                      e.tag, got.marker, e.marker, (unsigned long long)accepted - 1,
                      (unsigned long long)e.present_after);
        check(same, name + " samples" + buf);
        check(side, name + " sideband" + buf);
        check(timing, name + " latency" + buf);
        ++out_checks;
        expect_out.pop_front();
      }
    }
    const uint32_t* sts = reinterpret_cast<const uint32_t*>(&top->ddc_sup_sts[0]);
    if (get_bits(sts, 80, 1)) {
      if (expect_sts.empty()) {
        check(false, name + " unexpected status entry");
      } else {
        const OutBeat& e = expect_sts.front();
        bool ok = get_bits(sts, 72, 8) == e.didx && get_bits(sts, 56, 16) == e.tag &&
                  get_bits(sts, 32, 24) == e.power && e.sts_after + 1 == accepted;
        check(ok, name + " status entry " + std::to_string(e.didx));
        ++sts_checks;
        expect_sts.pop_front();
      }
    }
  }
};

Bench::Input random_input(std::mt19937& rng, size_t beats, int amp) {
  Bench::Input in;
  std::uniform_int_distribution<int> d(-amp, amp);
  for (size_t i = 0; i < 16 * beats; ++i) {
    in.x.push_back(Cplx{d(rng), d(rng)});
    in.y.push_back(Cplx{d(rng), d(rng)});
  }
  in.load.assign(beats, 0);
  in.freq.assign(beats, 0);
  return in;
}

Bench::Input tone_input(size_t beats, double freq, double amp) {
  Bench::Input in;
  for (size_t i = 0; i < 16 * beats; ++i) {
    double ph = 2.0 * M_PI * freq * double(i);
    Cplx v{std::lround(amp * std::cos(ph)), std::lround(amp * std::sin(ph))};
    in.x.push_back(v);
    in.y.push_back(Cplx{-v.im, v.re});
  }
  in.load.assign(beats, 0);
  in.freq.assign(beats, 0);
  in.load[0] = 1;
  return in;
}

// a constant input per stream, x real and y imaginary, whose amplitude steps once
Bench::Input step_input(size_t beats, size_t step, int first, int second) {
  Bench::Input in;
  for (size_t i = 0; i < 16 * beats; ++i) {
    const int amp = i < 16 * step ? first : second;
    in.x.push_back(Cplx{amp, 0});
    in.y.push_back(Cplx{0, amp});
  }
  in.load.assign(beats, 0);
  in.freq.assign(beats, 0);
  in.load[0] = 1;
  return in;
}

uint64_t beat_power(const OutBeat& beat) {
  uint64_t sum = 0;
  for (int s = 0; s < 16; ++s) {
    sum += uint64_t(beat.x[s].re * beat.x[s].re + beat.x[s].im * beat.x[s].im);
    sum += uint64_t(beat.y[s].re * beat.y[s].re + beat.y[s].im * beat.y[s].im);
  }
  return sum;
}

double stream_power(const std::vector<OutBeat>& beats, size_t skip) {
  double sum = 0.0;
  size_t count = 0;
  for (size_t j = skip; j < beats.size(); ++j) {
    for (int s = 0; s < 16; ++s) {
      sum += double(beats[j].x[s].re * beats[j].x[s].re + beats[j].x[s].im * beats[j].x[s].im);
      ++count;
    }
  }
  return count ? sum / double(count) : 0.0;
}

}  // namespace

int main(int argc, char** argv) {
  nsy_tb::keep_arguments(argc, argv);
  Bench bench;
  std::mt19937 rng(7u);

  // every decimation, random data, a frequency change and a fade window
  for (unsigned n = 0; n <= 6; ++n) {
    unsigned dec = 1u << n;
    size_t beats = 20 * dec + 40;
    Bench::Input in = random_input(rng, beats, 300);
    in.load[0] = 1;
    in.freq[0] = uint32_t(rng());
    size_t change = beats / 2 + 3;
    in.load[change] = 1;
    in.freq[change] = uint32_t(rng());
    Fade fade;
    fade.active = true;
    fade.onset = uint16_t(0x7ff0 + beats / 3);
    fade.ended = true;
    fade.finish = uint16_t(0x7ff0 + beats / 2);
    bench.run("D=" + std::to_string(dec), n, in, fade, 0.3);
  }

  // dec_log2 = 7 acts as 6
  {
    Bench::Input in = random_input(rng, 20 * 64 + 40, 200);
    bench.run("dec_log2=7", 7, in, Fade{}, 0.0);
  }

  // phase wraps twice within one clock: 16 * F = 2.625 turns
  {
    const uint32_t freq = 0x2A000000u;
    Bench::Input in;
    size_t beats = 40;
    for (size_t i = 0; i < 16 * beats; ++i) {
      in.x.push_back(Cplx{300, 0});
      in.y.push_back(Cplx{0, 300});
    }
    in.load.assign(beats, 0);
    in.freq.assign(beats, 0);
    in.load[0] = 1;
    in.freq[0] = freq;
    std::vector<OutBeat> out = bench.run("phase wrap", 0, in, Fade{}, 0.2);
    // a DC input comes out as e^(-j theta): check the phase step between samples
    double step = -2.0 * M_PI * double(freq) / 4294967296.0;
    double worst = 0.0;
    for (size_t j = 2; j < out.size(); ++j) {
      for (int s = 1; s < 16; ++s) {
        double a0 = std::atan2(double(out[j].x[s - 1].im), double(out[j].x[s - 1].re));
        double a1 = std::atan2(double(out[j].x[s].im), double(out[j].x[s].re));
        double err = std::remainder(a1 - a0 - step, 2.0 * M_PI);
        worst = std::max(worst, std::fabs(err));
      }
    }
    bench.check(out.size() > 30 && worst < 0.02, "phase wrap step error " + std::to_string(worst));
  }

  // passband and stopband at D = 2 against the stated filter figures
  {
    // below the level limiter target, so the fixed gain alone is measured
    Bench::Input pass = tone_input(400, 0.1, 200.0);
    double p_in = 200.0 * 200.0;
    double p_pass = stream_power(bench.run("tone 0.1", 1, pass, Fade{}, 0.0), 4);
    Bench::Input stop = tone_input(400, 0.42, 200.0);
    double p_stop = stream_power(bench.run("tone 0.42", 1, stop, Fade{}, 0.0), 4);
    double pass_db = 10.0 * std::log10(p_pass / p_in);
    double stop_db = 10.0 * std::log10((p_stop + 1e-3) / p_in);
    std::printf("D=2 tone at 0.1: %+.3f dB, tone at 0.42: %+.1f dB\n", pass_db, stop_db);
    bench.check(std::fabs(pass_db) < 0.1, "passband gain " + std::to_string(pass_db) + " dB");
    bench.check(stop_db < -45.0, "stopband gain " + std::to_string(stop_db) + " dB");
  }

  // level limiter on a clean tone far above its target, with a faded span at D = 64
  for (unsigned n : {4u, 6u}) {
    const size_t beats = 100 * (size_t{1} << n) + 40;
    Bench::Input in = tone_input(beats, 0.1 / double(1u << n), 120.0);
    Fade fade;
    if (n == 6) {
      fade.active = true;
      fade.onset = uint16_t(0x7ff0 + beats / 2);
      fade.ended = true;
      fade.finish = uint16_t(0x7ff0 + beats / 2 + 10 * 64);
    }
    std::vector<OutBeat> out = bench.run("level D=" + std::to_string(1u << n), n, in, fade, 0.2);
    const double first = stream_power(std::vector<OutBeat>(out.begin(), out.begin() + 4), 2);
    const double last = stream_power(out, out.size() - 4);
    std::printf("level D=%u: lowest L %lld, sample power %.0f after 2 beats and %.0f at the end\n", 1u << n,
                static_cast<long long>(bench.lowest_level), first, last);
    bench.check(bench.lowest_level < 1536 && last < first / 2, "level limiter reduces a clean tone at D=" +
                                                                   std::to_string(1u << n));
  }

  // level limiter held exactly on its target, then small decay steps below 512
  {
    // At D = 16 a constant 233 mixes to 1,863 and the limiter settles at L = 563, where every
    // output sample is 256 and the beat power equals T_L. The input of 500 then takes L down to
    // about 260, where the decay steps are one.
    const size_t step = 110 * 16;
    Bench::Input in = step_input(step + 60 * 16, step, 233, 500);
    std::vector<OutBeat> out = bench.run("level on target D=16", 4, in, Fade{}, 0.2);
    const LevelRows rows = bench.level_rows;
    long on_target = 0;
    for (const OutBeat& beat : out) on_target += beat_power(beat) == (uint64_t{1} << 21);
    std::printf("level on target D=16: updates %llu attack, %llu decay (%llu of one), %llu on target, %llu held, "
                "%ld output beats of power 2^21, lowest L %lld\n",
                static_cast<unsigned long long>(rows.attack), static_cast<unsigned long long>(rows.decay),
                static_cast<unsigned long long>(rows.decay_unit), static_cast<unsigned long long>(rows.equal),
                static_cast<unsigned long long>(rows.held), on_target, static_cast<long long>(bench.lowest_level));
    bench.check(rows.equal >= 10 && on_target >= 10, "level limiter held on T_L");
    bench.check(rows.decay_unit > 0 && bench.lowest_level < 512, "level limiter decay steps of one below 512");
  }

  // flush in the middle of a run restarts didx and the decimation phase
  {
    Bench::Input first = random_input(rng, 200, 300);
    bench.run("before flush", 3, first, Fade{}, 0.1);
    Bench::Input second = random_input(rng, 200, 300);
    std::vector<OutBeat> out = bench.run("after flush", 3, second, Fade{}, 0.1);
    bench.check(!out.empty() && out.front().didx == 0, "didx restarts after flush");
  }

  // reset clears the beat power of the status, which a flush keeps
  {
    Bench::Input in = random_input(rng, 200, 300);
    bench.run("power before reset", 1, in, Fade{}, 0.1);
    const uint64_t before = bench.status_power();
    bench.flush();
    bench.check(before != 0 && bench.status_power() == before, "beat power kept by a flush");
    bench.top->rst_n = 0;
    bench.tick();
    bench.check(bench.status_power() == 0, "beat power cleared in reset");
    bench.top->rst_n = 1;
    for (int i = 0; i < 4; ++i) bench.tick();
    bench.check(bench.status_power() == 0, "beat power zero after reset, was " + std::to_string(before));
    bench.dut_freq = 0;
  }

  // one clock of flush latency at D = 1 with a beat in every clock: the beat presented with the
  // first port flush clock is still accepted and its frequency load taken, and the beat of the
  // clock after the port flush falls is dropped, so the first output after the flush carries
  // the tag of the beat after it
  {
    bench.top->csr_ddc_cfg = 0;
    bench.flush();
    const uint64_t flush = uint64_t{1} << 33;
    const uint64_t load = uint64_t{1} << 32;
    const uint32_t freq = 0x12345678u;
    for (uint16_t tag = 0x100; tag < 0x10a; ++tag) bench.drive_beat(tag, 0);
    bench.drive_beat(0x200, flush | load | freq);
    bench.drive_beat(0x201, flush);
    bench.drive_beat(0x202, flush);
    bench.drive_beat(0x203, 0);
    std::vector<uint16_t> tags;
    for (uint16_t tag = 0x204; tag < 0x214; ++tag) {
      bench.drive_beat(tag, 0);
      if (bench.top->ddc_pol_valid) {
        tags.push_back(uint16_t(get_bits(reinterpret_cast<const uint32_t*>(&bench.top->ddc_pol_beat[0]), kSideTag, 16)));
      }
    }
    bench.check(bench.status_freq() == freq, "frequency load with the first port flush clock taken");
    bench.check(!tags.empty() && tags.front() == 0x204,
                "first output after the flush from the second beat after the port flush, tag " +
                    std::to_string(tags.empty() ? 0 : tags.front()));
    bench.dut_freq = freq;
  }

  bench.top->final();
  std::printf("%d passed, %d failed\n", bench.passed, bench.failed);
  return bench.failed == 0 ? 0 : 1;
}
