#include <cmath>
#include <cstdio>
#include <deque>
#include <functional>
#include <memory>
#include <string>

#include "Vnsy_cfe_cmp_wrap.h"
#include "nsy_cmp_util.h"
#include "nsy_model_beats.h"
#include "nsy_model_cfe.h"
#include "nsy_tb_context.h"
#include "verilated.h"

using namespace nsy_model;

namespace {

constexpr unsigned kLatency = Cfe::LATENCY;

struct Stimulus {
  bool valid = false;
  bool flush = false;
  bool exchange = false;
  SymBeat beat;
  CfeCtl ctl;
  CfeCfg cfg;
  Fade fade;
};

// one accepted beat as the model took it, for the estimator checks
struct Record {
  bool first = false;
  bool slip = false;
  bool exchange = false;
  bool excluded = false;
  std::array<Cplx, SYM_PER_BEAT> x{};
  std::array<Cplx, SYM_PER_BEAT> y{};
  Cfe::BeatSums sums;
};

struct Case {
  std::string name;
  Mode mode;
  uint64_t seed;
  uint64_t beats;
  double gap;
  // fills beat n (valid, flush and the rest) for the cycle
  std::function<void(uint64_t n, uint64_t cycle, nsy_cmp::Random&, Stimulus&)> drive;
  // model-side check after the run, empty message when it holds
  std::function<std::string(const std::vector<Cfe::Out>&)> sanity;
  // check of the model's differential sums, empty message when it holds
  std::function<std::string(const std::vector<Record>&, Mode)> estimator = nullptr;
};

int16_t clamp10(double v) {
  long r = std::lround(v);
  return static_cast<int16_t>(r > 511 ? 511 : (r < -512 ? -512 : r));
}

// carrier-rotated constellation symbols of modulus 256
class SymbolSource {
 public:
  SymbolSource(bool qpsk, double freq, double ramp_per_beat, double sigma)
      : qpsk_(qpsk), freq_(freq), ramp_(ramp_per_beat), sigma_(sigma) {}

  // the carrier advances over symbols that a slip drop took out
  void skip(unsigned symbols) {
    phase_ += freq_ * symbols;
    phase_ -= std::floor(phase_);
  }

  void fill(nsy_cmp::Random& random, std::array<Cplx, SYM_PER_BEAT>& x, std::array<Cplx, SYM_PER_BEAT>& y,
            bool dual) {
    for (unsigned k = 0; k < SYM_PER_BEAT; ++k) {
      for (unsigned stream = 0; stream < 2; ++stream) {
        double re = 0.0;
        double im = 0.0;
        if (stream == 0 || dual) {
          if (qpsk_) {
            re = (random.bits(1) ? -1.0 : 1.0) * 181.02;
            im = (random.bits(1) ? -1.0 : 1.0) * 181.02;
          } else {
            re = random.bits(1) ? -256.0 : 256.0;
          }
          const double c = std::cos(2.0 * M_PI * phase_);
          const double s = std::sin(2.0 * M_PI * phase_);
          const double rr = re * c - im * s + sigma_ * random.normal();
          const double ri = re * s + im * c + sigma_ * random.normal();
          re = rr;
          im = ri;
        }
        Cplx& z = stream == 0 ? x[k] : y[k];
        z.re = clamp10(re);
        z.im = clamp10(im);
      }
      phase_ += freq_;
      phase_ -= std::floor(phase_);
    }
    freq_ += ramp_;
  }

  double freq() const { return freq_; }

 private:
  bool qpsk_;
  double freq_;
  double ramp_;
  double sigma_;
  double phase_ = 0.0;
};

std::string describe(const Cfe::Out& want, const SymBeat& beat, const CfePhase& phase) {
  std::string diff = first_diff(want.beat, beat);
  if (!diff.empty()) return diff;
  if (!(want.phase == phase)) {
    return "cfe_eq_phase expected valid " + std::to_string(want.phase.valid) + " phase " +
           std::to_string(want.phase.phase) + " step " + std::to_string(want.phase.step) + " seen valid " +
           std::to_string(phase.valid) + " phase " + std::to_string(phase.phase) + " step " +
           std::to_string(phase.step);
  }
  return std::string();
}

std::string describe_sts(const Cfe::Out& want, const CfeSts& sts) {
  if (!(want.sts == sts)) {
    return "cfe_sup_sts expected freq_valid " + std::to_string(want.sts.freq_valid) + " freq " +
           std::to_string(want.sts.freq) + " variance " + std::to_string(want.sts.variance) + " seen freq_valid " +
           std::to_string(sts.freq_valid) + " freq " + std::to_string(sts.freq) + " variance " +
           std::to_string(sts.variance);
  }
  return std::string();
}

struct Result {
  std::string beats;
  std::string status;
  // beats of the open window at each flush, and windows that took the fine angle
  std::vector<uint32_t> flush_fill;
  uint64_t fine_windows = 0;
};

// runs one case from reset, the beat comparison stops at its first mismatch and the
// status comparison keeps its own first mismatch
Result run_case(const Case& test, std::vector<Cfe::Out>& history, std::vector<Record>& records) {
  auto context = nsy_tb::make_context();
  auto dut = std::make_unique<Vnsy_cfe_cmp_wrap>(context.get());
  nsy_tb::check_initial_state(*dut, dut->eq_cfe_beat, "eq_cfe_beat");
  Result result;
  nsy_cmp::Random random(test.seed);
  Cfe model;
  std::deque<Cfe::Out> expected;
  uint64_t accepted = 0;

  nsy_tb::power_on_reset(*dut);
  dut->eq_cfe_valid = 0;
  dut->eval();
  for (int i = 0; i < 4; ++i) {
    dut->clk = 1;
    dut->eval();
    dut->clk = 0;
    dut->eval();
  }
  dut->rst_n = 1;
  dut->eval();

  uint64_t cycle = 0;
  bool flushed = false;
  (void)flushed;
  // the unit registers the flush, so the port flush of a cycle acts in the next
  bool flush_q = false;
  Stimulus stim;
  while (accepted < test.beats) {
    stim.valid = random.uniform() >= test.gap;
    stim.flush = false;
    stim.exchange = false;
    test.drive(accepted, cycle, random, stim);

    dut->cfg_mode = static_cast<uint8_t>(test.mode);
    dut->cfg_win_log2 = stim.cfg.win_log2;
    dut->cfg_lpf_shift = stim.cfg.lpf_shift;
    dut->cfg_kf_acq = stim.cfg.kf_acq;
    dut->cfg_kr_acq = stim.cfg.kr_acq;
    dut->cfg_kf_trk = stim.cfg.kf_trk;
    dut->cfg_kr_trk = stim.cfg.kr_trk;
    dut->cfg_front_scale = stim.cfg.front_scale;
    CfeCtl ctl = stim.ctl;
    ctl.flush = stim.flush;
    dut->ctl_flush = ctl.flush;
    dut->ctl_loop_en = ctl.loop_en;
    dut->ctl_track = ctl.track;
    dut->ctl_holdover = ctl.holdover;
    dut->ctl_front_step = ctl.front_step;
    to_port(stim.fade, dut->sup_cfe_fade);
    dut->eq_cfe_valid = stim.valid;
    to_port(stim.beat, dut->eq_cfe_beat);
    dut->eq_cfe_exchange = stim.exchange;
    dut->eval();

    const bool take = stim.valid && !flush_q;
    if (flush_q) {
      result.flush_fill.push_back(model.window_fill());
      model.reset();
      expected.clear();
      flushed = true;
    }
    if (take) {
      expected.push_back(model.step(stim.beat, test.mode, stim.cfg, ctl, stim.fade, stim.exchange));
      history.push_back(expected.back());
      Record record;
      record.first = model.beats() == 1;
      record.slip = stim.beat.side.slip;
      record.exchange = stim.exchange;
      record.excluded = stim.beat.side.fade || tag_in_fade(stim.fade, stim.beat.side.tag) || ctl.holdover;
      record.x = expected.back().beat.x;
      record.y = expected.back().beat.y;
      record.sums = model.last_sums();
      records.push_back(record);
      ++accepted;
    }

    dut->clk = 1;
    dut->eval();
    context->timeInc(1);

    CfePhase phase;
    phase.valid = dut->phase_valid;
    phase.phase = dut->phase_phase;
    phase.step = dut->phase_step;
    CfeSts sts;
    sts.freq_valid = dut->sts_freq_valid;
    sts.freq = static_cast<int32_t>(dut->sts_freq);
    sts.variance = dut->sts_variance;
    if (result.beats.empty() && phase.valid != static_cast<bool>(dut->cfe_cpe_valid)) {
      result.beats = "cycle " + std::to_string(cycle) + ": cfe_eq_phase.valid differs from cfe_cpe_valid";
    }
    const bool due = take && model.beats() > kLatency;
    if (result.beats.empty() && dut->cfe_cpe_valid != due) {
      result.beats = "cycle " + std::to_string(cycle) + " beat " + std::to_string(model.beats()) +
                     ": cfe_cpe_valid " + std::to_string(dut->cfe_cpe_valid) + ", expected " + std::to_string(due);
    }
    if (due) {
      const Cfe::Out want = expected.front();
      expected.pop_front();
      const uint64_t index = model.beats() - 1 - kLatency;
      std::string diff = describe(want, from_port<SymBeat>(dut->cfe_cpe_beat), phase);
      if (diff.empty() && static_cast<bool>(dut->cfe_cpe_exchange) != want.exchange)
        diff = "cfe_cpe_exchange expected " + std::to_string(want.exchange) + " seen " +
               std::to_string(dut->cfe_cpe_exchange);
      if (result.beats.empty() && !diff.empty())
        result.beats = "output beat " + std::to_string(index) + " (counted from reset or flush): " + diff;
      const std::string sts_diff = describe_sts(want, sts);
      if (result.status.empty() && !sts_diff.empty())
        result.status = "output beat " + std::to_string(index) + " (counted from reset or flush): " + sts_diff;
    }

    dut->clk = 0;
    dut->eval();
    context->timeInc(1);
    flush_q = stim.flush;
    ++cycle;
  }
  dut->final();
  result.fine_windows += model.fine_windows();
  return result;
}

CfeCfg acquisition_cfg() {
  CfeCfg cfg;
  cfg.win_log2 = 5;
  cfg.lpf_shift = 1;
  cfg.kf_acq = 2;
  cfg.kr_acq = 6;
  cfg.kf_trk = 4;
  cfg.kr_trk = 9;
  cfg.front_scale = 4096;
  return cfg;
}

std::string settle_check(const std::vector<Cfe::Out>& history, uint64_t from, double target, double tolerance) {
  double worst = 0.0;
  for (uint64_t n = from; n < history.size(); ++n) {
    double f = history[n].sts.freq / 4294967296.0;
    worst = std::max(worst, std::fabs(f - target));
  }
  if (worst < tolerance) return std::string();
  char text[120];
  std::snprintf(text, sizeof(text), "model frequency error %.3g cycles per symbol after beat %llu", worst,
                static_cast<unsigned long long>(from));
  return text;
}

// M-th power of one derotated symbol, as the estimator section states it
std::array<int64_t, 2> power(const Cplx& z, bool qpsk) {
  const int64_t a = z.re;
  const int64_t b = z.im;
  const int64_t qr = a * a - b * b;
  const int64_t qi = 2 * a * b;
  if (!qpsk) return {rnd(qr, 4), rnd(qi, 4)};
  const int64_t ur = rnd(qr, 7);
  const int64_t ui = rnd(qi, 7);
  return {sat(rnd(ur * ur - ui * ui, 6), 16), sat(rnd(2 * ur * ui, 6), 16)};
}

// B_n and G_n of every beat from the output symbols, with w_prev and v zero for the first
// beat after reset or flush, a beat with a slip or the exchange mark and a beat after an
// excluded one. Beats where the rule zeroes the one-beat products while both beats carry
// signal must occur after a slip and after an excluded beat, and their G_n must be zero.
std::string estimator_check(const std::vector<Record>& records, Mode mode) {
  const bool qpsk = mode_qpsk(mode);
  const unsigned streams = mode_dp(mode) ? 2u : 1u;
  long after_slip = 0;
  long after_excluded = 0;
  long paired = 0;
  for (std::size_t n = 0; n < records.size(); ++n) {
    const Record& beat = records[n];
    const bool cut = beat.first || beat.slip || beat.exchange || (n > 0 && records[n - 1].excluded);
    Cfe::BeatSums want;
    for (unsigned stream = 0; stream < streams; ++stream) {
      const auto& z = stream == 0 ? beat.x : beat.y;
      for (unsigned k = 0; k < SYM_PER_BEAT; ++k) {
        const auto w = power(z[k], qpsk);
        std::array<int64_t, 2> previous{0, 0};
        std::array<int64_t, 2> v{0, 0};
        if (k > 0) previous = power(z[k - 1], qpsk);
        if (!cut) {
          const auto& before = stream == 0 ? records[n - 1].x : records[n - 1].y;
          if (k == 0) previous = power(before[7], qpsk);
          v = power(before[k], qpsk);
        }
        want.symbol_re += rnd(w[0] * previous[0] + w[1] * previous[1], 8);
        want.symbol_im += rnd(w[1] * previous[0] - w[0] * previous[1], 8);
        want.beat_re += rnd(w[0] * v[0] + w[1] * v[1], 8);
        want.beat_im += rnd(w[1] * v[0] - w[0] * v[1], 8);
      }
    }
    const Cfe::BeatSums& got = beat.sums;
    if (got.symbol_re != want.symbol_re || got.symbol_im != want.symbol_im || got.beat_re != want.beat_re ||
        got.beat_im != want.beat_im)
      return "beat " + std::to_string(n) + ": model sums B (" + std::to_string(got.symbol_re) + ", " +
             std::to_string(got.symbol_im) + ") G (" + std::to_string(got.beat_re) + ", " +
             std::to_string(got.beat_im) + "), chapter B (" + std::to_string(want.symbol_re) + ", " +
             std::to_string(want.symbol_im) + ") G (" + std::to_string(want.beat_re) + ", " +
             std::to_string(want.beat_im) + ")";
    if (n == 0 || beat.first) continue;
    const bool previous_excluded = records[n - 1].excluded;
    if (!beat.slip && !beat.exchange && !previous_excluded) {
      paired += want.beat_re != 0 || want.beat_im != 0;
      continue;
    }
    if (got.beat_re != 0 || got.beat_im != 0) return "beat " + std::to_string(n) + ": one-beat products not zero";
    after_slip += beat.slip;
    after_excluded += previous_excluded && !beat.slip;
  }
  if (after_slip == 0 || after_excluded == 0 || paired == 0)
    return "estimator cases not reached: " + std::to_string(after_slip) + " beats with a slip, " +
           std::to_string(after_excluded) + " after an excluded beat, " + std::to_string(paired) + " paired";
  std::printf("     estimator: %ld beats with a slip and %ld after an excluded beat with zero one-beat products, "
              "%ld paired beats\n",
              after_slip, after_excluded, paired);
  return std::string();
}

}  // namespace

int main(int argc, char** argv) {
  nsy_tb::keep_arguments(argc, argv);
  nsy_cmp::Tally tally;
  std::vector<Case> cases;

  // half the QPSK range, Es/N0 about 20 dB
  {
    auto source = std::make_shared<SymbolSource>(true, 1.0 / 16.0, 0.0, 18.0);
    cases.push_back({"offset_qpsk", Mode::sp_qpsk, 101, 4000, 0.3,
                     [source](uint64_t n, uint64_t, nsy_cmp::Random& random, Stimulus& stim) {
                       stim.cfg = acquisition_cfg();
                       stim.ctl.loop_en = true;
                       if (!stim.valid) return;
                       source->fill(random, stim.beat.x, stim.beat.y, false);
                       stim.beat.side.tag = static_cast<uint16_t>(n);
                     },
                     [](const std::vector<Cfe::Out>& h) { return settle_check(h, 3000, 1.0 / 16.0, 2e-4); }});
  }

  // half the BPSK range, negative
  {
    auto source = std::make_shared<SymbolSource>(false, -1.0 / 8.0, 0.0, 18.0);
    cases.push_back({"offset_bpsk", Mode::sp_bpsk, 102, 4000, 0.2,
                     [source](uint64_t n, uint64_t, nsy_cmp::Random& random, Stimulus& stim) {
                       stim.cfg = acquisition_cfg();
                       stim.ctl.loop_en = true;
                       if (!stim.valid) return;
                       source->fill(random, stim.beat.x, stim.beat.y, false);
                       stim.beat.side.tag = static_cast<uint16_t>(n);
                     },
                     [](const std::vector<Cfe::Out>& h) { return settle_check(h, 3000, -1.0 / 8.0, 2e-4); }});
  }

  // DP-QPSK ramp from -0.02 to +0.02 cycles per symbol through zero
  {
    const double ramp = 3e-6;
    auto source = std::make_shared<SymbolSource>(true, -0.02, ramp, 12.0);
    cases.push_back({"doppler_ramp", Mode::dp_qpsk, 103, 13334, 0.1,
                     [source](uint64_t n, uint64_t, nsy_cmp::Random& random, Stimulus& stim) {
                       stim.cfg = acquisition_cfg();
                       stim.ctl.loop_en = true;
                       if (!stim.valid) return;
                       source->fill(random, stim.beat.x, stim.beat.y, true);
                       stim.beat.side.tag = static_cast<uint16_t>(n);
                     },
                     [ramp](const std::vector<Cfe::Out>& h) {
                       double worst = 0.0;
                       for (uint64_t n = 3000; n < h.size(); ++n) {
                         // f_n corrects the symbols of beat n, whose carrier advanced n ramp steps
                         double truth = -0.02 + ramp * static_cast<double>(n);
                         worst = std::max(worst, std::fabs(h[n].sts.freq / 4294967296.0 - truth));
                       }
                       if (worst < 5e-4) return std::string();
                       return "model ramp tracking error " + std::to_string(worst);
                     }});
  }

  // a ramp in the tracking gear until the held rate is complete, then two fades, the second
  // while the quiet count still runs, so F follows h through both
  {
    auto source = std::make_shared<SymbolSource>(false, 0.01, 1e-6, 18.0);
    cases.push_back({"fade_held_rate", Mode::sp_bpsk, 105, 11500, 0.2,
                     [source](uint64_t n, uint64_t, nsy_cmp::Random& random, Stimulus& stim) {
                       stim.cfg = acquisition_cfg();
                       stim.ctl.loop_en = true;
                       stim.ctl.track = n >= 1500;
                       if (!stim.valid) return;
                       source->fill(random, stim.beat.x, stim.beat.y, false);
                       stim.beat.side.tag = static_cast<uint16_t>(n);
                       stim.beat.side.fade = (n >= 10000 && n < 10300) || (n >= 10800 && n < 10830);
                     },
                     nullptr});
  }

  // window length written while the loop runs, at random beats and also within a window
  {
    auto source = std::make_shared<SymbolSource>(true, 0.02, 0.0, 18.0);
    auto length = std::make_shared<uint8_t>(5);
    cases.push_back({"window_tunable", Mode::sp_qpsk, 106, 6000, 0.25,
                     [source, length](uint64_t n, uint64_t, nsy_cmp::Random& random, Stimulus& stim) {
                       if (random.range(0, 199) == 0) *length = static_cast<uint8_t>(random.range(0, 11));
                       stim.cfg = acquisition_cfg();
                       stim.cfg.win_log2 = *length;
                       stim.ctl.loop_en = true;
                       stim.ctl.track = n >= 2000;
                       if (!stim.valid) return;
                       source->fill(random, stim.beat.x, stim.beat.y, false);
                       stim.beat.side.tag = static_cast<uint16_t>(n);
                       stim.beat.side.fade = n >= 4000 && n < 4100;
                     },
                     nullptr});
  }

  // acquisition gains, then the tracking gains from beat 1500 on, whose jitter
  // is below the 2.5e-4 that the acquisition gains leave at this offset
  {
    auto source = std::make_shared<SymbolSource>(true, 1.0 / 32.0, 0.0, 18.0);
    cases.push_back({"gear_shift", Mode::sp_qpsk, 104, 6000, 0.3,
                     [source](uint64_t n, uint64_t, nsy_cmp::Random& random, Stimulus& stim) {
                       stim.cfg = acquisition_cfg();
                       stim.ctl.loop_en = true;
                       stim.ctl.track = n >= 1500;
                       if (!stim.valid) return;
                       source->fill(random, stim.beat.x, stim.beat.y, false);
                       stim.beat.side.tag = static_cast<uint16_t>(n);
                     },
                     [](const std::vector<Cfe::Out>& h) { return settle_check(h, 4500, 1.0 / 32.0, 2e-4); }});
  }

  // random settings, markers, fades, holdover, loop enable and a flush
  for (int round = 0; round < 8; ++round) {
    struct State {
      CfeCfg cfg;
      Fade fade;
      uint64_t flush_at;
      bool flushed = false;
      uint64_t flush_cycle = 0;
    };
    auto state = std::make_shared<State>();
    nsy_cmp::Random setup(200 + round);
    state->cfg.win_log2 = static_cast<uint8_t>(setup.bits(4));
    state->cfg.lpf_shift = static_cast<uint8_t>(setup.bits(4));
    state->cfg.kf_acq = static_cast<uint8_t>(setup.range(0, 31));
    state->cfg.kr_acq = static_cast<uint8_t>(round % 3 == 0 ? 31 : setup.range(0, 30));
    state->cfg.kf_trk = static_cast<uint8_t>(setup.range(0, 31));
    state->cfg.kr_trk = static_cast<uint8_t>(round % 3 == 1 ? 31 : setup.range(0, 30));
    state->cfg.front_scale = static_cast<uint32_t>(setup.bits(20));
    state->fade.active = true;
    state->fade.onset = static_cast<uint16_t>(setup.range(500, 900));
    state->fade.ended = true;
    state->fade.finish = static_cast<uint16_t>(state->fade.onset + setup.range(10, 200));
    state->flush_at = static_cast<uint64_t>(setup.range(1500, 2000));
    Mode mode = static_cast<Mode>((round + 3) % 4);
    cases.push_back({"random_" + std::to_string(round), mode, 300 + static_cast<uint64_t>(round), 3000, 0.25,
                     [state](uint64_t n, uint64_t cycle, nsy_cmp::Random& random, Stimulus& stim) {
                       stim.cfg = state->cfg;
                       stim.fade = state->fade;
                       if (!state->flushed && n == state->flush_at) {
                         stim.flush = true;
                         state->flushed = true;
                         state->flush_cycle = cycle;
                       }
                       if (random.bits(6) == 0) stim.ctl.loop_en = !stim.ctl.loop_en;
                       if (random.bits(7) == 0) stim.ctl.holdover = !stim.ctl.holdover;
                       // nsy_sup raises track at random here, and lowers it only after a flush has
                       // cleared the frequency register
                       if (random.bits(6) == 0) stim.ctl.track = true;
                       if (state->flushed && cycle == state->flush_cycle + 1) stim.ctl.track = false;
                       stim.ctl.front_step = static_cast<uint32_t>(random.bits(32));
                       if ((n & 63) == 0 && random.bits(2) == 0) {
                         stim.cfg.kf_acq = static_cast<uint8_t>(random.range(0, 31));
                         stim.cfg.kr_trk = static_cast<uint8_t>(random.range(0, 31));
                         stim.cfg.lpf_shift = static_cast<uint8_t>(random.bits(4));
                         state->cfg = stim.cfg;
                       }
                       if (!stim.valid) return;
                       for (unsigned k = 0; k < SYM_PER_BEAT; ++k) {
                         stim.beat.x[k].re = static_cast<int16_t>(random.range(-512, 511));
                         stim.beat.x[k].im = static_cast<int16_t>(random.range(-512, 511));
                         stim.beat.y[k].re = static_cast<int16_t>(random.range(-512, 511));
                         stim.beat.y[k].im = static_cast<int16_t>(random.range(-512, 511));
                       }
                       stim.beat.side.tag = static_cast<uint16_t>(n);
                       stim.beat.side.didx = static_cast<uint8_t>(random.bits(8));
                       stim.beat.side.sidx = static_cast<uint8_t>(random.bits(4));
                       stim.beat.side.mu = static_cast<uint16_t>(random.bits(16));
                       stim.beat.side.erase = static_cast<uint8_t>(random.bits(8));
                       stim.beat.side.slip = random.bits(5) == 0;
                       stim.beat.side.fade = random.bits(6) == 0;
                       stim.beat.side.marker = random.bits(4) == 0;
                     },
                     nullptr});
  }

  // exchange marks, also on idle cycles, with slips, markers and a flush
  for (int round = 0; round < 4; ++round) {
    auto source = std::make_shared<SymbolSource>(round % 2 == 1, 0.002 * (round + 1), 0.0, 20.0);
    const Mode mode = static_cast<Mode>(round);
    cases.push_back({"exchange_" + std::to_string(round), mode, 340 + static_cast<uint64_t>(round), 3000, 0.25,
                     [source, mode](uint64_t n, uint64_t, nsy_cmp::Random& random, Stimulus& stim) {
                       stim.cfg = acquisition_cfg();
                       stim.ctl.loop_en = true;
                       stim.exchange = random.bits(4) == 0;
                       stim.flush = n == 1700 && random.bits(1) == 0;
                       if (!stim.valid) return;
                       source->fill(random, stim.beat.x, stim.beat.y, mode_dp(mode));
                       stim.beat.side.tag = static_cast<uint16_t>(n);
                       stim.beat.side.slip = random.bits(5) == 0;
                       stim.beat.side.marker = random.bits(5) == 0;
                     },
                     nullptr});
  }

  // a carrier that the fine angle follows, with slips that drop 8 symbols, faded beats of
  // noise, holdover, markers and a flush inside a window, in every mode
  for (int round = 0; round < 4; ++round) {
    const Mode mode = static_cast<Mode>(round);
    const bool qpsk = mode_qpsk(mode);
    struct State {
      std::shared_ptr<SymbolSource> source;
      uint64_t fade_left = 0;
      uint64_t flush_at = 0;
      bool flushed = false;
      bool holdover = false;
    };
    auto state = std::make_shared<State>();
    state->source = std::make_shared<SymbolSource>(qpsk, (qpsk ? 0.011 : 0.023) * (round % 2 ? -1.0 : 1.0), 0.0, 8.0);
    state->flush_at = 1702 + 2 * static_cast<uint64_t>(round);
    cases.push_back({"estimator_" + std::to_string(round), mode, 360 + static_cast<uint64_t>(round), 3000, 0.25,
                     [state, mode](uint64_t n, uint64_t, nsy_cmp::Random& random, Stimulus& stim) {
                       stim.cfg = acquisition_cfg();
                       stim.cfg.win_log2 = n < 1000 ? 4 : 3;
                       stim.ctl.loop_en = true;
                       stim.ctl.track = false;
                       stim.ctl.front_step = static_cast<uint32_t>(random.range(-2000, 2000));
                       if (random.bits(7) == 0) state->holdover = !state->holdover;
                       stim.ctl.holdover = state->holdover && random.bits(1);
                       if (!state->flushed && n == state->flush_at) {
                         stim.flush = true;
                         state->flushed = true;
                       }
                       if (!stim.valid) return;
                       stim.beat.side.slip = random.bits(5) == 0;
                       if (stim.beat.side.slip) state->source->skip(8);
                       if (state->fade_left == 0 && random.bits(6) == 0) state->fade_left = random.range(1, 3);
                       stim.beat.side.fade = state->fade_left > 0;
                       state->source->fill(random, stim.beat.x, stim.beat.y, mode_dp(mode));
                       if (state->fade_left > 0) {
                         --state->fade_left;
                         for (unsigned k = 0; k < SYM_PER_BEAT; ++k) {
                           stim.beat.x[k] = {static_cast<int16_t>(random.range(-40, 40)), static_cast<int16_t>(random.range(-40, 40))};
                           stim.beat.y[k] = {static_cast<int16_t>(random.range(-40, 40)), static_cast<int16_t>(random.range(-40, 40))};
                         }
                       }
                       stim.beat.side.tag = static_cast<uint16_t>(n);
                       stim.beat.side.marker = random.bits(5) == 0;
                     },
                     nullptr, estimator_check});
  }

  for (const Case& test : cases) {
    std::vector<Cfe::Out> history;
    std::vector<Record> records;
    const Result result = run_case(test, history, records);
    const std::string label = "nsy_cfe " + test.name + " seed " + std::to_string(test.seed);
    tally.check(result.beats.empty(), label + " beats: " + result.beats);
    tally.check(result.status.empty(), label + " status: " + result.status);
    if (result.beats.empty()) std::printf("PASS %s, %zu beats\n", label.c_str(), history.size());
    if (test.sanity) {
      const std::string sanity = test.sanity(history);
      tally.check(sanity.empty(), "nsy_cfe model " + test.name + ": " + sanity);
    }
    if (test.estimator) {
      std::string estimator = test.estimator(records, test.mode);
      bool inside = false;
      for (uint32_t fill : result.flush_fill) inside |= fill > 0;
      std::printf("     %llu windows took the fine angle, flush with %u beats in the open window\n",
                  static_cast<unsigned long long>(result.fine_windows), result.flush_fill.empty() ? 0u : result.flush_fill[0]);
      if (estimator.empty() && (!inside || result.fine_windows == 0))
        estimator = "no flush inside a window or no window on the fine angle";
      tally.check(estimator.empty(), "nsy_cfe model " + test.name + " estimator: " + estimator);
    }
  }
  return tally.finish();
}
