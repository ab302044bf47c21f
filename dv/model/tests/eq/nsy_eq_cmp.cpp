#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <memory>
#include <string>
#include <vector>

#include "Vnsy_eq_cmp_wrap.h"
#include "nsy_cmp_signal.h"
#include "nsy_cmp_util.h"
#include "nsy_model_eq.h"
#include "verilated.h"

using namespace nsy_model;
using nsy_cmp::Complex;

namespace {

struct Controls {
  Mode mode = Mode::dp_qpsk;
  EqCfg cfg;
  EqCtl ctl;
  Fade fade;
  EqMap map;
  uint16_t snr = 0;
};

enum class Phases { none, zero, random };

// carrier phase pulses as nsy_cfe and nsy_cpe send them: window k from cfe two cycles
// after beat k+15 is accepted and from cpe three cycles after beat k+33, at most one of
// each per cycle, now and then a few cycles late so that a lookup misses it
class PulseSource {
 public:
  PulseSource(Phases phases, uint64_t seed) : phases_(phases), random_(seed) {}

  void flush() {
    accepted_ = 0;
    cfe_.clear();
    cpe_.clear();
  }

  void accepted(long cycle) {
    const long k = accepted_++;
    if (phases_ == Phases::none) return;
    if (k >= 15) {
      EqPhaseIn pulse;
      pulse.cfe_valid = true;
      pulse.cfe_phase = phases_ == Phases::random ? static_cast<uint16_t>(random_.bits(16)) : 0;
      pulse.cfe_step = phases_ == Phases::random ? static_cast<uint16_t>(random_.bits(16)) : 0;
      cfe_.push_back({later(cfe_, cycle + 2), pulse});
    }
    if (k >= 33) {
      EqPhaseIn pulse;
      pulse.cpe_valid = true;
      if (phases_ == Phases::random)
        pulse.cpe_phase = {static_cast<uint16_t>(random_.bits(16)), static_cast<uint16_t>(random_.bits(16))};
      cpe_.push_back({later(cpe_, cycle + 3), pulse});
    }
  }

  long later(const std::deque<std::pair<long, EqPhaseIn>>& queue, long due) {
    if (random_.range(0, 49) == 0) due += random_.range(1, 6);
    if (!queue.empty() && due <= queue.back().first) due = queue.back().first + 1;
    return due;
  }

  EqPhaseIn at(long cycle) {
    EqPhaseIn in;
    if (!cfe_.empty() && cfe_.front().first == cycle) {
      in.cfe_valid = true;
      in.cfe_phase = cfe_.front().second.cfe_phase;
      in.cfe_step = cfe_.front().second.cfe_step;
      cfe_.pop_front();
    } else if (phases_ == Phases::random) {
      in.cfe_phase = static_cast<uint16_t>(random_.bits(16));
    }
    if (!cpe_.empty() && cpe_.front().first == cycle) {
      in.cpe_valid = true;
      in.cpe_phase = cpe_.front().second.cpe_phase;
      cpe_.pop_front();
    }
    return in;
  }

 private:
  Phases phases_;
  nsy_cmp::Random random_;
  long accepted_ = 0;
  std::deque<std::pair<long, EqPhaseIn>> cfe_;
  std::deque<std::pair<long, EqPhaseIn>> cpe_;
};

// held carries state a hook keeps from beat to beat
using Hook = std::function<void(long beat, nsy_cmp::Random& random, Controls& held,
                                Controls& controls, T2Beat& in)>;

struct Case {
  std::string name;
  uint64_t seed = 1;
  long beats = 1000;
  double density = 0.7;
  bool waveform = true;
  nsy_cmp::WaveConfig wave;
  Controls controls;
  Hook hook;
  double dispersion_bound = -1.0;
  bool expect_saturation = false;
  // a second setting of the controls that the model must follow with identical output beats
  std::function<void(Controls&)> equivalent;
  bool equivalent_status = false;
  Phases phases = Phases::none;
};

struct CycleInput {
  bool valid = false;
  T2Beat in;
  Controls controls;
};

class Stimulus {
 public:
  explicit Stimulus(const Case& test)
      : test_(test),
        random_(test.seed),
        gaps_(test.seed ^ 0x9a95, test.density),
        wave_(test.wave, test.seed * 7 + 3) {
    tag_ = static_cast<uint16_t>(random_.bits(16));
  }

  CycleInput next(long beat) {
    CycleInput input;
    input.controls = test_.controls;
    input.valid = gaps_.next();
    T2Beat& in = input.in;
    if (input.valid) {
      for (unsigned index = 0; index < T2_PER_BEAT; ++index) {
        if (test_.waveform) {
          Complex x;
          Complex y;
          wave_.next(x, y);
          in.x[index] =
              Cplx{nsy_cmp::quantize(x.imag(), SYM_W), nsy_cmp::quantize(x.real(), SYM_W)};
          in.y[index] =
              Cplx{nsy_cmp::quantize(y.imag(), SYM_W), nsy_cmp::quantize(y.real(), SYM_W)};
        } else {
          in.x[index] = Cplx{static_cast<int16_t>(random_.range(-512, 511)),
                             static_cast<int16_t>(random_.range(-512, 511))};
          in.y[index] = Cplx{static_cast<int16_t>(random_.range(-512, 511)),
                             static_cast<int16_t>(random_.range(-512, 511))};
        }
      }
      tag_ = static_cast<uint16_t>(tag_ + random_.range(0, 3));
      in.side.tag = tag_;
      in.side.didx = static_cast<uint8_t>(random_.bits(8));
      in.side.sidx = static_cast<uint8_t>(random_.bits(4));
      in.side.mu = static_cast<uint16_t>(random_.bits(16));
      in.side.erase = static_cast<uint8_t>(random_.bits(3) == 0 ? random_.bits(8) : 0);
      in.side.marker = random_.bits(5) == 0;
    } else {
      // idle cycles carry junk that must be ignored
      for (unsigned index = 0; index < T2_PER_BEAT; ++index) {
        in.x[index].re = static_cast<int16_t>(random_.range(-511, 511));
      }
    }
    if (test_.hook) test_.hook(beat, random_, held_, input.controls, in);
    return input;
  }

 private:
  const Case& test_;
  nsy_cmp::Random random_;
  nsy_cmp::Gaps gaps_;
  nsy_cmp::Waveform wave_;
  Controls held_;
  uint16_t tag_ = 0;
};

// the reference alone, so its convergence is checked whatever the rtl does
void check_model(nsy_cmp::Tally& tally, const Case& test) {
  Stimulus stimulus(test);
  PulseSource pulses(test.phases, test.seed ^ 0x5eed);
  Eq model;
  SymBeat out;
  long beat = 0;
  long cycle = 0;
  while (beat < test.beats) {
    const CycleInput input = stimulus.next(beat);
    const EqPhaseIn phase = pulses.at(cycle);
    if (input.controls.ctl.flush) {
      model.flush();
      pulses.flush();
      ++cycle;
      continue;
    }
    model.set_snr(input.controls.snr);
    if (input.valid) {
      model.step(input.in, input.controls.mode, input.controls.cfg, input.controls.ctl,
                 input.controls.fade, out);
      pulses.accepted(cycle);
      ++beat;
    }
    model.phase_cycle(phase, false);
    ++cycle;
  }
  const EqSts sts = model.status();
  std::printf("     %s model: dispersion %u, %ld saturated tap updates, %ld DD updates\n", test.name.c_str(),
              sts.dispersion, model.saturations(), model.dd_updates());
  if (test.dispersion_bound >= 0.0) {
    tally.check(sts.dispersion_valid && sts.dispersion <= test.dispersion_bound,
                "eq " + test.name + ": model dispersion " + std::to_string(sts.dispersion) +
                    " above bound " + std::to_string(test.dispersion_bound));
  }
  if (test.expect_saturation) {
    tally.check(model.saturations() > 0, "eq " + test.name + ": model taps never saturated");
  }
}

// output beats and status after every beat
struct ModelRun {
  std::vector<SymBeat> beats;
  std::vector<EqSts> status;
};

ModelRun run_model(const Case& test, const std::function<void(Controls&)>& transform) {
  Stimulus stimulus(test);
  Eq model;
  ModelRun run;
  SymBeat out;
  long beat = 0;
  while (beat < test.beats) {
    CycleInput input = stimulus.next(beat);
    if (transform) transform(input.controls);
    if (input.controls.ctl.flush) {
      model.flush();
      continue;
    }
    if (input.valid) {
      if (model.step(input.in, input.controls.mode, input.controls.cfg, input.controls.ctl,
                     input.controls.fade, out)) {
        run.beats.push_back(out);
      }
      run.status.push_back(model.status());
      ++beat;
    }
  }
  return run;
}

// the tracking setting is the acquisition update with the dd fields, so both runs must agree
void check_equivalent(nsy_cmp::Tally& tally, const Case& test) {
  const ModelRun given = run_model(test, nullptr);
  const ModelRun other = run_model(test, test.equivalent);
  std::string error;
  if (given.beats.size() != other.beats.size()) error = "beat counts differ";
  for (std::size_t index = 0; index < given.beats.size() && error.empty(); ++index) {
    const std::string diff = first_diff(given.beats[index], other.beats[index]);
    if (!diff.empty()) error = "beat " + std::to_string(index) + " field " + diff;
  }
  for (std::size_t index = 0; test.equivalent_status && index < given.status.size() && error.empty();
       ++index) {
    if (given.status[index].dispersion != other.status[index].dispersion ||
        given.status[index].dispersion_valid != other.status[index].dispersion_valid) {
      error = "dispersion after beat " + std::to_string(index) + " " +
              std::to_string(given.status[index].dispersion) + " against " +
              std::to_string(other.status[index].dispersion);
    }
  }
  if (error.empty()) {
    std::printf("ok   eq %s model equivalence: %zu beats\n", test.name.c_str(),
                given.beats.size());
    tally.pass();
  } else {
    tally.fail("eq " + test.name + " model equivalence: " + error);
  }
}

// both enables written as acquisition alone
void as_acquisition(Controls& controls) {
  if (controls.ctl.cma_en) controls.ctl.dd_en = false;
}

class Bench {
 public:
  Bench() : context_(std::make_unique<VerilatedContext>()) {
    // bound checker failures are reported as a mismatch instead of aborting
    context_->fatalOnError(false);
    top_ = std::make_unique<Vnsy_eq_cmp_wrap>(context_.get());
    drive(Controls{}, false, T2Beat{});
    top_->rst_n = 0;
    for (int cycle = 0; cycle < 4; ++cycle) clock();
    top_->rst_n = 1;
    clock();
  }

  ~Bench() { top_->final(); }

  void drive(const Controls& controls, bool valid, const T2Beat& beat) {
    top_->mode = static_cast<uint8_t>(controls.mode);
    top_->cfg_cma_step = controls.cfg.cma_step;
    top_->cfg_cma_decim = controls.cfg.cma_decim;
    top_->cfg_cma_lane = controls.cfg.cma_lane;
    top_->cfg_dd_step = controls.cfg.dd_step;
    top_->cfg_dd_decim = controls.cfg.dd_decim;
    top_->ctl_flush = controls.ctl.flush;
    top_->ctl_cma_en = controls.ctl.cma_en;
    top_->ctl_dd_en = controls.ctl.dd_en;
    top_->ctl_freeze = controls.ctl.freeze;
    top_->ctl_ortho = controls.ctl.ortho;
    to_port(controls.fade, top_->sup_eq_fade);
    to_port(controls.map, top_->fsy_eq_map);
    top_->llr_eq_snr = controls.snr;
    top_->tr_eq_valid = valid;
    to_port(beat, top_->tr_eq_beat);
  }

  void drive_phase(const EqPhaseIn& phase) {
    top_->cfe_valid = phase.cfe_valid;
    top_->cfe_phase = phase.cfe_phase;
    top_->cfe_step = phase.cfe_step;
    top_->cpe_valid = phase.cpe_valid;
    top_->cpe_phase_x = phase.cpe_phase[0];
    top_->cpe_phase_y = phase.cpe_phase[1];
  }

  void run(nsy_cmp::Tally& tally, const Case& test) {
    nsy_cmp::Scoreboard<SymBeat> board("eq " + test.name);
    nsy_cmp::FirstError status("eq " + test.name + " status");
    Stimulus stimulus(test);
    PulseSource pulses(test.phases, test.seed ^ 0x5eed);
    Eq model;

    // start every case from a flush
    Controls controls = test.controls;
    controls.ctl.flush = true;
    drive(controls, false, T2Beat{});
    clock();
    model.reset();

    long beat = 0;
    long cycle = 0;
    while (beat < test.beats && !board.failed()) {
      const CycleInput input = stimulus.next(beat);
      const bool valid = input.valid;
      const T2Beat& in = input.in;
      controls = input.controls;
      const EqPhaseIn phase = pulses.at(cycle);
      drive(controls, valid, in);
      drive_phase(phase);
      clock();
      if (asserted_) {
        board.error("cycle " + std::to_string(cycle) + " after input beat " + std::to_string(beat) +
                    " bound checker assertion failed");
        asserted_ = false;
      }

      bool emitted = false;
      SymBeat expected;
      if (controls.ctl.flush) {
        model.flush();
        model.map_cycle(controls.map, false, true);
        model.phase_cycle(phase, true);
        pulses.flush();
      } else {
        model.set_snr(controls.snr);
        if (valid) {
          emitted =
              model.step(in, controls.mode, controls.cfg, controls.ctl, controls.fade, expected);
          pulses.accepted(cycle);
        }
        model.map_cycle(controls.map, valid, false);
        model.phase_cycle(phase, false);
      }
      if (emitted) board.expect(expected);

      const bool rtl_valid = top_->eq_cfe_valid;
      if (rtl_valid) board.seen(from_port<SymBeat>(top_->eq_cfe_beat));
      if (rtl_valid != emitted) {
        board.error("cycle " + std::to_string(cycle) + " after input beat " + std::to_string(beat) +
                    " eq_cfe_valid expected " + std::to_string(emitted) + " seen " +
                    std::to_string(rtl_valid));
      }
      const EqSts sts = model.status();
      status.compared();
      if (top_->sts_dispersion != sts.dispersion ||
          top_->sts_dispersion_valid != sts.dispersion_valid) {
        status.error("cycle " + std::to_string(cycle) + " after input beat " +
                     std::to_string(beat) + " dispersion expected " +
                     std::to_string(sts.dispersion) + "/" + std::to_string(sts.dispersion_valid) +
                     " seen " + std::to_string(top_->sts_dispersion) + "/" +
                     std::to_string(top_->sts_dispersion_valid));
      } else if (top_->sts_dd_active != sts.dd_active || top_->sts_dd_step != sts.dd_step) {
        status.error("cycle " + std::to_string(cycle) + " after input beat " + std::to_string(beat) +
                     " dd_active/dd_step expected " + std::to_string(sts.dd_active) + "/" +
                     std::to_string(sts.dd_step) + " seen " + std::to_string(top_->sts_dd_active) + "/" +
                     std::to_string(top_->sts_dd_step));
      }
      if (valid && !controls.ctl.flush) ++beat;
      ++cycle;
    }
    std::printf("     %s: %ld DD updates in the model\n", test.name.c_str(), model.dd_updates());
    board.finish(tally, Eq::OUTPUT_LATENCY);
    status.finish(tally);
  }

  void clock() {
    nsy_cmp::tick(*top_);
    if (context_->gotError()) {
      asserted_ = true;
      context_->gotError(false);
    }
  }

 private:
  bool asserted_ = false;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vnsy_eq_cmp_wrap> top_;
};

nsy_cmp::WaveConfig dp_wave(double angle, double phase, double ellipticity) {
  nsy_cmp::WaveConfig wave;
  wave.samples_per_symbol = 2.0;
  wave.qpsk = true;
  wave.dual = true;
  wave.amplitude = 170.0;
  wave.noise = 2.0;
  wave.pol_angle = angle;
  wave.pol_phase = phase;
  wave.ellipticity = ellipticity;
  wave.isi = {Complex(0.95, 0.0), Complex(0.18, 0.08), Complex(-0.06, 0.03)};
  return wave;
}

}  // namespace

int main(int argc, char** argv) {
  Verilated::commandArgs(argc, argv);
  nsy_cmp::Tally tally;
  Bench bench;

  std::vector<Case> cases;

  // identity taps on raw samples
  for (Mode mode : {Mode::sp_bpsk, Mode::sp_qpsk, Mode::dp_bpsk, Mode::dp_qpsk}) {
    Case test;
    test.name = "identity_mode" + std::to_string(static_cast<int>(mode));
    test.seed = 11 + static_cast<int>(mode);
    test.beats = 300;
    test.waveform = false;
    test.controls.mode = mode;
    cases.push_back(test);
  }

  // sp with cma adapting, then frozen
  {
    Case test;
    test.name = "cma_sp_qpsk";
    test.seed = 21;
    test.beats = 2500;
    test.wave = dp_wave(0.0, 0.0, 0.0);
    test.wave.dual = false;
    test.controls.mode = Mode::sp_qpsk;
    test.controls.cfg.cma_step = 6;
    test.controls.ctl.cma_en = true;
    test.hook = [](long beat, nsy_cmp::Random&, Controls&, Controls& controls, T2Beat&) {
      controls.ctl.freeze = beat >= 1800 && beat < 2100;
      controls.cfg.cma_lane = static_cast<uint8_t>((beat / 97) % 8);
    };
    test.dispersion_bound = 600;
    cases.push_back(test);
  }

  // dp from random polarization states
  for (int seed = 0; seed < 3; ++seed) {
    nsy_cmp::Random pick(100 + seed);
    Case test;
    test.name = "cma_dp_pol" + std::to_string(seed);
    test.seed = 31 + seed;
    test.beats = 4000;
    test.wave = dp_wave(pick.uniform() * 3.14159, pick.uniform() * 6.28318, pick.uniform() - 0.5);
    test.controls.mode = Mode::dp_qpsk;
    test.controls.cfg.cma_step = static_cast<uint8_t>(4 + seed);
    test.controls.cfg.cma_lane = static_cast<uint8_t>(2 * seed + 1);
    test.controls.ctl.cma_en = true;
    test.dispersion_bound = 700;
    cases.push_back(test);
  }

  // decimation, lane, step and enable changing under traffic
  {
    Case test;
    test.name = "decim_lane";
    test.seed = 41;
    test.beats = 3000;
    test.wave = dp_wave(0.6, 1.1, 0.2);
    test.controls.mode = Mode::dp_qpsk;
    test.hook = [](long beat, nsy_cmp::Random& random, Controls& held, Controls& controls,
                   T2Beat&) {
      if (beat % 61 == 0) {
        held.cfg.cma_decim = static_cast<uint8_t>(random.range(0, 4));
        held.cfg.cma_lane = static_cast<uint8_t>(random.range(0, 7));
        held.cfg.cma_step = static_cast<uint8_t>(random.range(5, 10));
        held.ctl.cma_en = random.bits(2) != 0;
      }
      controls.cfg = held.cfg;
      controls.ctl.cma_en = held.ctl.cma_en;
    };
    cases.push_back(test);
  }

  // fades, sideband fade bits and slips
  {
    Case test;
    test.name = "fade_slip";
    test.seed = 51;
    test.beats = 2000;
    test.wave = dp_wave(0.3, 0.4, 0.1);
    test.controls.mode = Mode::dp_bpsk;
    test.wave.qpsk = false;
    test.controls.cfg.cma_step = 7;
    test.controls.ctl.cma_en = true;
    test.hook = [](long beat, nsy_cmp::Random& random, Controls& held, Controls& controls,
                   T2Beat& in) {
      Fade& fade = held.fade;
      if (beat % 150 == 0) {
        fade.active = random.bits(2) != 0;
        fade.onset = static_cast<uint16_t>(in.side.tag + random.range(-20, 60));
        fade.ended = random.bits(1) != 0;
        fade.finish = static_cast<uint16_t>(fade.onset + random.range(0, 80));
      }
      controls.fade = fade;
      in.side.fade = random.bits(6) == 0;
      in.side.slip = random.bits(5) == 0;
    };
    cases.push_back(test);
  }

  // orthogonal reload from an adapting x row
  {
    Case test;
    test.name = "ortho";
    test.seed = 61;
    test.beats = 2500;
    test.wave = dp_wave(1.0, 2.0, -0.3);
    test.controls.mode = Mode::dp_qpsk;
    test.controls.cfg.cma_step = 6;
    test.controls.ctl.cma_en = true;
    test.hook = [](long beat, nsy_cmp::Random& random, Controls&, Controls& controls, T2Beat&) {
      controls.ctl.ortho = (beat > 300 && random.bits(6) == 0) || beat == 1000;
      controls.ctl.freeze = beat >= 1200 && beat < 1260 && (beat % 3) == 0;
    };
    cases.push_back(test);
  }

  // stream map requests in any cycle
  {
    Case test;
    test.name = "map";
    test.seed = 71;
    test.beats = 1500;
    test.density = 0.5;
    test.wave = dp_wave(0.2, 0.0, 0.0);
    test.controls.mode = Mode::dp_qpsk;
    test.controls.cfg.cma_step = 8;
    test.controls.ctl.cma_en = true;
    test.hook = [](long, nsy_cmp::Random& random, Controls&, Controls& controls, T2Beat&) {
      if (random.bits(4) == 0) {
        controls.map.valid = true;
        controls.map.swap = random.bits(1) != 0;
        controls.map.delay_x = static_cast<uint8_t>(random.bits(2));
        controls.map.delay_y = static_cast<uint8_t>(random.bits(2));
      }
    };
    cases.push_back(test);
  }

  // flush in mid-stream, sp and dp
  for (Mode mode : {Mode::sp_qpsk, Mode::dp_qpsk}) {
    Case test;
    test.name = std::string("flush_") + (mode_dp(mode) ? "dp" : "sp");
    test.seed = 81 + static_cast<int>(mode);
    test.beats = 1500;
    test.wave = dp_wave(0.7, 0.3, 0.0);
    test.controls.mode = mode;
    test.controls.cfg.cma_step = 6;
    test.controls.ctl.cma_en = true;
    test.hook = [](long beat, nsy_cmp::Random& random, Controls&, Controls& controls, T2Beat&) {
      controls.ctl.flush = beat > 100 && random.bits(7) == 0;
      // every flush cycle also carries a map request, which the flush must override
      if (controls.ctl.flush || random.bits(5) == 0) {
        controls.map.valid = true;
        controls.map.swap = true;
        controls.map.delay_x = 1;
      }
    };
    cases.push_back(test);
  }

  // step 0 is unstable and drives tap updates into saturation
  {
    Case test;
    test.name = "unstable_step0";
    test.seed = 88;
    test.beats = 1000;
    test.wave = dp_wave(0.9, 0.2, 0.1);
    test.controls.mode = Mode::dp_qpsk;
    test.controls.cfg.cma_step = 0;
    test.controls.ctl.cma_en = true;
    test.expect_saturation = true;
    cases.push_back(test);
  }

  // random settings and controls, every step size and decimation
  for (int index = 0; index < 4; ++index) {
    nsy_cmp::Random pick(90 + index);
    Case test;
    test.name = "random_cfg" + std::to_string(index);
    test.phases = Phases::random;
    test.seed = 95 + index;
    test.beats = 1500;
    test.density = 0.5 + 0.5 * pick.uniform();
    test.wave = dp_wave(pick.uniform() * 3.14159, pick.uniform() * 6.28318, pick.uniform() - 0.5);
    test.wave.qpsk = pick.bits(1) != 0;
    test.wave.amplitude = 60.0 + 300.0 * pick.uniform();
    test.controls.mode = static_cast<Mode>(pick.bits(2));
    test.hook = [](long beat, nsy_cmp::Random& random, Controls& held, Controls& controls,
                   T2Beat& in) {
      if (beat % 53 == 0) {
        held.cfg.cma_step = static_cast<uint8_t>(random.bits(5));
        held.cfg.cma_decim = static_cast<uint8_t>(random.bits(4));
        held.cfg.cma_lane = static_cast<uint8_t>(random.bits(3));
        held.cfg.dd_step = static_cast<uint8_t>(random.bits(5));
        held.cfg.dd_decim = static_cast<uint8_t>(random.bits(4));
        held.ctl.cma_en = random.bits(2) != 0;
        held.ctl.dd_en = random.bits(1) != 0;
        held.fade.active = random.bits(3) == 0;
        held.fade.onset = static_cast<uint16_t>(in.side.tag + random.range(-50, 50));
        held.fade.ended = random.bits(1) != 0;
        held.fade.finish = static_cast<uint16_t>(held.fade.onset + random.range(0, 100));
      }
      controls.cfg = held.cfg;
      controls.ctl.cma_en = held.ctl.cma_en;
      controls.ctl.dd_en = held.ctl.dd_en;
      controls.ctl.freeze = random.bits(4) == 0;
      controls.ctl.ortho = random.bits(6) == 0;
      controls.fade = held.fade;
      controls.snr = static_cast<uint16_t>(random.bits(13));
      in.side.slip = random.bits(9) == 0;
      in.side.fade = random.bits(9) == 0;
      in.side.marker = random.bits(8) == 0;
      if (random.bits(8) == 0) {
        controls.map.valid = true;
        controls.map.swap = random.bits(1) != 0;
        controls.map.delay_x = static_cast<uint8_t>(random.bits(2));
        controls.map.delay_y = static_cast<uint8_t>(random.bits(2));
      }
    };
    cases.push_back(test);
  }

  // acquisition, then tracking with one setting
  struct Track {
    const char* name;
    uint64_t seed;
    Mode mode;
    uint8_t dd_step;
    uint8_t dd_decim;
  };
  for (const Track& track : {Track{"track_sp", 111, Mode::sp_qpsk, 7, 0},
                             Track{"track_dp", 112, Mode::dp_qpsk, 7, 0},
                             Track{"track_dp_slow", 113, Mode::dp_qpsk, 10, 2},
                             Track{"track_dp_fast", 114, Mode::dp_qpsk, 5, 1}}) {
    Case test;
    test.name = track.name;
    test.seed = track.seed;
    test.beats = 3500;
    test.wave = mode_dp(track.mode) ? dp_wave(1.3, 0.8, 0.15) : dp_wave(0.2, 0.0, 0.0);
    test.wave.dual = mode_dp(track.mode);
    test.controls.mode = track.mode;
    test.controls.cfg.cma_step = 5;
    test.controls.cfg.dd_step = track.dd_step;
    test.controls.cfg.dd_decim = track.dd_decim;
    test.controls.ctl.cma_en = true;
    // in tracking the acquisition fields take values that would diverge if they were used
    test.hook = [](long beat, nsy_cmp::Random& random, Controls&, Controls& controls, T2Beat& in) {
      in.side.marker = random.bits(10) == 0;
      controls.cfg.cma_lane = static_cast<uint8_t>((beat / 89) % 8);
      if (beat < 1500) return;
      controls.ctl.cma_en = false;
      controls.ctl.dd_en = true;
      controls.cfg.cma_step = 0;
      controls.cfg.cma_decim = 3;
    };
    test.dispersion_bound = mode_dp(track.mode) ? 700 : 600;
    test.phases = Phases::zero;
    test.controls.snr = 4096;
    cases.push_back(test);
  }

  // tracking step and decimation changed under traffic, acquisition fields differing
  for (Mode mode : {Mode::sp_qpsk, Mode::dp_qpsk}) {
    Case test;
    test.name = std::string("track_settings_") + (mode_dp(mode) ? "dp" : "sp");
    test.seed = 121 + static_cast<int>(mode);
    test.beats = 3500;
    test.density = 0.6;
    test.wave = mode_dp(mode) ? dp_wave(0.4, 2.5, -0.2) : dp_wave(0.1, 0.0, 0.0);
    test.wave.dual = mode_dp(mode);
    test.controls.mode = mode;
    test.controls.cfg.cma_step = 5;
    test.controls.ctl.cma_en = true;
    test.hook = [](long beat, nsy_cmp::Random& random, Controls& held, Controls& controls,
                   T2Beat& in) {
      in.side.marker = random.bits(10) == 0;
      controls.cfg.cma_lane = static_cast<uint8_t>((beat / 71) % 8);
      if (beat < 1200) return;
      if (beat % 50 == 0) {
        held.cfg.dd_step = static_cast<uint8_t>(random.range(6, 11));
        held.cfg.dd_decim = static_cast<uint8_t>(random.range(0, 4));
        held.cfg.cma_step = static_cast<uint8_t>(random.range(0, 3));
        held.cfg.cma_decim = static_cast<uint8_t>(random.range(0, 15));
      }
      controls.cfg.dd_step = held.cfg.dd_step;
      controls.cfg.dd_decim = held.cfg.dd_decim;
      controls.cfg.cma_step = held.cfg.cma_step;
      controls.cfg.cma_decim = held.cfg.cma_decim;
      controls.ctl.cma_en = false;
      controls.ctl.dd_en = true;
    };
    test.dispersion_bound = 700;
    test.phases = Phases::zero;
    test.controls.snr = 2500;
    cases.push_back(test);
  }

  // acquisition, tracking, both and neither, switched every few beats in any cycle
  {
    Case test;
    test.name = "track_switch";
    test.seed = 131;
    test.beats = 3000;
    test.density = 0.5;
    test.wave = dp_wave(2.1, 0.5, 0.25);
    test.controls.mode = Mode::dp_qpsk;
    test.controls.cfg.cma_step = 5;
    test.controls.ctl.cma_en = true;
    test.hook = [](long beat, nsy_cmp::Random& random, Controls& held, Controls& controls,
                   T2Beat& in) {
      in.side.marker = random.bits(10) == 0;
      if (beat < 800) return;
      if ((beat - 800) % 7 == 0) {
        const uint64_t setting = random.bits(3);
        held.ctl.cma_en = setting == 0 || setting == 1 || setting == 6;
        held.ctl.dd_en = setting >= 2 && setting != 7;
      }
      if ((beat - 800) % 61 == 0) {
        held.cfg.cma_step = static_cast<uint8_t>(random.range(5, 8));
        held.cfg.cma_decim = static_cast<uint8_t>(random.range(0, 2));
        held.cfg.cma_lane = static_cast<uint8_t>(random.range(0, 7));
        held.cfg.dd_step = static_cast<uint8_t>(random.range(6, 9));
        held.cfg.dd_decim = static_cast<uint8_t>(random.range(0, 3));
      }
      controls.cfg = held.cfg;
      controls.ctl.cma_en = held.ctl.cma_en;
      controls.ctl.dd_en = held.ctl.dd_en;
      controls.ctl.freeze = beat % 400 < 20;
      controls.snr = static_cast<uint16_t>(random.bits(13));
    };
    test.dispersion_bound = 700;
    test.phases = Phases::zero;
    cases.push_back(test);
  }

  // both enables high, the acquisition setting applies
  {
    Case test;
    test.name = "track_both";
    test.seed = 141;
    test.beats = 3000;
    test.wave = dp_wave(0.9, 1.7, 0.05);
    test.controls.mode = Mode::dp_qpsk;
    test.controls.cfg.cma_step = 5;
    test.controls.cfg.dd_step = 1;
    test.controls.cfg.dd_decim = 3;
    test.controls.ctl.cma_en = true;
    test.controls.ctl.dd_en = true;
    test.hook = [](long beat, nsy_cmp::Random&, Controls&, Controls& controls, T2Beat&) {
      if (beat < 1200) return;
      controls.cfg.cma_step = 8;
      controls.cfg.cma_decim = 1;
      controls.cfg.cma_lane = 5;
      controls.cfg.dd_step = 2;
      controls.cfg.dd_decim = 0;
    };
    test.dispersion_bound = 700;
    test.equivalent = as_acquisition;
    test.equivalent_status = true;
    cases.push_back(test);
  }

  // NSY_CMP_CASE selects one case by name when debugging
  const char* only = std::getenv("NSY_CMP_CASE");
  for (const Case& test : cases) {
    if (only != nullptr && test.name != only) continue;
    if (test.dispersion_bound >= 0.0 || test.expect_saturation) check_model(tally, test);
    if (test.equivalent) check_equivalent(tally, test);
    bench.run(tally, test);
  }
  return tally.finish();
}
