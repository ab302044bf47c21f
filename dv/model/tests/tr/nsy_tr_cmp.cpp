#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <memory>
#include <string>
#include <vector>

#include "Vnsy_tr_cmp_wrap.h"
#include "nsy_cmp_signal.h"
#include "nsy_cmp_util.h"
#include "nsy_model_tr.h"
#include "nsy_tb_context.h"
#include "verilated.h"

using namespace nsy_model;
using nsy_cmp::Complex;

namespace {

struct Controls {
  Mode mode = Mode::sp_qpsk;
  TrCfg cfg;
  TrCtl ctl;
  Fade fade;
  bool defer = false;
};

// held carries state a hook keeps from beat to beat
using Hook = std::function<void(long beat, nsy_cmp::Random& random, Controls& held,
                                Controls& controls, SmpBeat& in)>;

struct Case {
  std::string name;
  uint64_t seed = 1;
  long beats = 2000;
  double density = 0.7;
  bool waveform = true;
  double sps = 2.0;
  double ppm = 0.0;
  nsy_cmp::WaveConfig wave;
  Controls controls;
  Hook hook;
  // checks of the reference alone
  unsigned expect_max_outputs = 0;
  bool expect_slips = false;
  bool expect_lock = false;
  bool expect_load = false;
  // beats of uncompared traffic ahead of the reset that starts the case
  long prologue = 0;
};

TrCfg config_for(double sps, bool dual) {
  TrCfg cfg;
  cfg.step_nominal = static_cast<uint32_t>(std::llround(4294967296.0 / sps));
  cfg.step_recip = static_cast<uint32_t>(std::llround(281474976710656.0 / cfg.step_nominal));
  const int adjust = (sps > 3.0 ? -1 : 0) + (dual ? 1 : 0);
  cfg.kp_acq = static_cast<uint8_t>(9 + adjust);
  cfg.ki_acq = static_cast<uint8_t>(21 + adjust);
  cfg.kp_trk = static_cast<uint8_t>(12 + adjust);
  cfg.ki_trk = static_cast<uint8_t>(27 + adjust);
  cfg.lw_shift = 10;
  return cfg;
}

struct CycleInput {
  bool valid = false;
  SmpBeat in;
  Controls controls;
};

class Stimulus {
 public:
  explicit Stimulus(const Case& test)
      : test_(test),
        random_(test.seed),
        gaps_(test.seed ^ 0x7e7e, test.density),
        wave_(make_wave(test), test.seed * 13 + 7) {}

  CycleInput next(long beat) {
    CycleInput input;
    input.controls = test_.controls;
    input.valid = gaps_.next();
    SmpBeat& in = input.in;
    for (unsigned s = 0; s < SMP_PER_BEAT; ++s) {
      // the waveform advances only on valid cycles so the unit sees it unbroken
      if (test_.waveform && input.valid) {
        Complex x;
        Complex y;
        wave_.next(x, y);
        in.x[s] = Cplx{nsy_cmp::quantize(x.imag(), SMP_W), nsy_cmp::quantize(x.real(), SMP_W)};
        in.y[s] = Cplx{nsy_cmp::quantize(y.imag(), SMP_W), nsy_cmp::quantize(y.real(), SMP_W)};
      } else {
        in.x[s] = Cplx{static_cast<int16_t>(random_.range(-512, 511)),
                       static_cast<int16_t>(random_.range(-512, 511))};
        in.y[s] = Cplx{static_cast<int16_t>(random_.range(-512, 511)),
                       static_cast<int16_t>(random_.range(-512, 511))};
      }
    }
    if (input.valid) {
      tag_ = static_cast<uint16_t>(tag_ + random_.range(1, 4));
      ++didx_;
    }
    in.side.tag = tag_;
    in.side.didx = didx_;
    in.side.marker = random_.bits(4) == 0;
    in.side.fade = false;
    if (test_.hook) test_.hook(beat, random_, held_, input.controls, in);
    return input;
  }

 private:
  static nsy_cmp::WaveConfig make_wave(const Case& test) {
    nsy_cmp::WaveConfig wave = test.wave;
    wave.samples_per_symbol = test.sps * (1.0 + test.ppm * 1e-6);
    return wave;
  }

  const Case& test_;
  nsy_cmp::Random random_;
  nsy_cmp::Gaps gaps_;
  nsy_cmp::Waveform wave_;
  Controls held_;
  uint16_t tag_ = 0;
  uint8_t didx_ = 0;
};

// true per-sample step of the input in nco units
double input_step(const Case& test) { return 4294967296.0 / (test.sps * (1.0 + test.ppm * 1e-6)); }

// the reference alone on the same stimulus
void check_model(nsy_cmp::Tally& tally, const Case& test) {
  Stimulus stimulus(test);
  Tr model;
  T2Beat out;
  long beat = 0;
  long outputs = 0;
  long slipped = 0;
  double centre_power = 0.0;
  double edge_power = 0.0;
  while (beat < test.beats) {
    const CycleInput input = stimulus.next(beat);
    if (input.controls.ctl.flush) {
      model.reset();
      continue;
    }
    if (!input.valid) continue;
    model.set_defer(input.controls.defer);
    if (model.step(input.in, input.controls.mode, input.controls.cfg, input.controls.ctl,
                   input.controls.fade, out)) {
      ++outputs;
      if (out.side.slip) ++slipped;
      if (beat > test.beats * 3 / 4) {
        // eye opening of the centres against the transitions, on the real rail
        for (unsigned index = 0; index < T2_PER_BEAT; ++index) {
          const double value = std::fabs(static_cast<double>(out.x[index].re));
          (index % 2 == 0 ? centre_power : edge_power) += value;
        }
      }
    }
    ++beat;
  }
  const double step = input_step(test);
  const double ppm = (static_cast<double>(static_cast<uint32_t>(test.controls.cfg.step_nominal +
                                                                model.integrator())) /
                          step -
                      1.0) *
                     1e6;
  std::printf(
      "     %s model: %ld outputs, max %u per beat, %ld slips, %ld loads (%ld from r0), step error "
      "%.1f ppm, "
      "centre/edge %.2f\n",
      test.name.c_str(), outputs, model.max_outputs(), model.slips(), model.loads(),
      model.older_loads(), ppm, edge_power > 0.0 ? centre_power / edge_power : 0.0);
  std::string error;
  if (test.expect_max_outputs != 0 && model.max_outputs() != test.expect_max_outputs) {
    error = "max outputs per beat " + std::to_string(model.max_outputs());
  }
  // the drop started last can still be in the repacker when the run ends
  if (test.expect_slips && (model.slips() == 0 || slipped > model.slips() || slipped + 1 < model.slips()))
    error = "slips";
  if (test.expect_lock && std::fabs(ppm) > 8.0)
    error = "step error " + std::to_string(ppm) + " ppm";
  if (test.expect_load && (model.loads() < 2 || model.older_loads() == 0)) {
    error = "holdover loads " + std::to_string(model.loads()) + ", from r0 " +
            std::to_string(model.older_loads());
  }
  const bool checked =
      test.expect_max_outputs != 0 || test.expect_slips || test.expect_lock || test.expect_load;
  if (checked) tally.check(error.empty(), "tr " + test.name + " model: " + error);
}

class Bench {
 public:
  Bench() : context_(nsy_tb::make_context()) {
    // bound checker failures are reported as a mismatch instead of aborting
    context_->fatalOnError(false);
    top_ = std::make_unique<Vnsy_tr_cmp_wrap>(context_.get());
    nsy_tb::check_initial_state(*top_, top_->pol_tr_beat, "pol_tr_beat");
    Controls controls;
    controls.cfg = config_for(2.0, false);
    drive(controls, false, SmpBeat{});
    nsy_tb::power_on_reset(*top_);
    for (int cycle = 0; cycle < 4; ++cycle) clock();
    top_->rst_n = 1;
    clock();
  }

  ~Bench() { top_->final(); }

  void drive(const Controls& controls, bool valid, const SmpBeat& beat) {
    const TrCfg& cfg = controls.cfg;
    top_->mode = static_cast<uint8_t>(controls.mode);
    top_->cfg_step_nominal = cfg.step_nominal;
    top_->cfg_step_recip = cfg.step_recip;
    top_->cfg_kp_acq = cfg.kp_acq;
    top_->cfg_ki_acq = cfg.ki_acq;
    top_->cfg_kp_trk = cfg.kp_trk;
    top_->cfg_ki_trk = cfg.ki_trk;
    top_->cfg_lw_shift = cfg.lw_shift;
    top_->ctl_flush = controls.ctl.flush;
    top_->ctl_track = controls.ctl.track;
    top_->ctl_holdover = controls.ctl.holdover;
    to_port(controls.fade, top_->sup_tr_fade);
    top_->fsy_tr_defer = controls.defer;
    top_->pol_tr_valid = valid;
    to_port(beat, top_->pol_tr_beat);
  }

  void run(nsy_cmp::Tally& tally, const Case& test) {
    nsy_cmp::Scoreboard<T2Beat> board("tr " + test.name);
    nsy_cmp::FirstError status("tr " + test.name + " status");
    Stimulus stimulus(test);
    Tr model;

    // traffic ahead of the reset, with the loop running
    Controls controls = test.controls;
    nsy_cmp::Random junk(test.seed + 99);
    for (long index = 0; index < test.prologue; ++index) {
      SmpBeat beat;
      for (unsigned s = 0; s < SMP_PER_BEAT; ++s) {
        beat.x[s] = Cplx{static_cast<int16_t>(junk.range(-300, 300)),
                         static_cast<int16_t>(junk.range(-300, 300))};
        beat.y[s] = Cplx{static_cast<int16_t>(junk.range(-300, 300)),
                         static_cast<int16_t>(junk.range(-300, 300))};
      }
      // rising tags, as nsy_pol delivers them
      beat.side.tag = static_cast<uint16_t>(40000 + index);
      beat.side.didx = static_cast<uint8_t>(index);
      drive(controls, true, beat);
      clock();
    }

    // reset, then the configuration is applied while flush is high

    controls.ctl.flush = true;
    drive(controls, false, SmpBeat{});
    top_->rst_n = 0;
    clock();
    clock();
    top_->rst_n = 1;
    clock();
    clock();
    model.reset();
    // the unit registers sup_tr_fade and the flush at its input, so a beat takes the window and
    // the flush of the clock before
    Fade fade_q = controls.fade;
    bool flush_q = controls.ctl.flush;

    long beat = 0;
    long cycle = 0;
    while (beat < test.beats && !board.failed()) {
      const CycleInput input = stimulus.next(beat);
      controls = input.controls;
      drive(controls, input.valid, input.in);
      clock();
      if (asserted_) {
        board.error("cycle " + std::to_string(cycle) + " after input beat " + std::to_string(beat) +
                    " bound checker assertion failed");
        asserted_ = false;
      }

      bool emitted = false;
      T2Beat expected;
      TrSts sts = model.idle_status();
      const bool accepted = input.valid && !flush_q;
      if (flush_q) {
        model.reset();
        sts = model.idle_status();
      } else if (input.valid) {
        model.set_defer(controls.defer);
        emitted = model.step(input.in, controls.mode, controls.cfg, controls.ctl, fade_q, expected);
        sts = model.status();
      }
      if (emitted) board.expect(expected);

      const bool rtl_valid = top_->tr_eq_valid;
      if (rtl_valid) board.seen(from_port<T2Beat>(top_->tr_eq_beat));
      const std::string where =
          "cycle " + std::to_string(cycle) + " after input beat " + std::to_string(beat);
      if (rtl_valid != emitted) {
        board.error(where + " tr_eq_valid expected " + std::to_string(emitted) + " seen " +
                    std::to_string(rtl_valid));
      }

      // status words are compared after every accepted beat
      if (accepted) {
        status.compared();
        const auto field = [&](const char* name, uint64_t expect, uint64_t seen) {
          if (expect != seen) {
            status.error(where + " " + name + " expected " + std::to_string(expect) + " seen " +
                         std::to_string(seen));
          }
        };
        field("step", sts.step, top_->sts_step);
        field("step_long", sts.step_long, top_->sts_step_long);
        field("step_long_valid", sts.step_long_valid, top_->sts_step_long_valid);
        field("ted_power", sts.ted_power, top_->sts_ted_power);
        field("slip", sts.slip, top_->sts_slip);
        field("slip_count", sts.slip_count, top_->sts_slip_count);
        field("full", sts.full, top_->sts_full);
      }
      if (accepted) ++beat;
      fade_q = controls.fade;
      flush_q = controls.ctl.flush;
      ++cycle;
    }
    board.finish(tally, 3);
    status.finish(tally);
  }

 private:
  void clock() {
    nsy_cmp::tick(*top_);
    if (context_->gotError()) {
      asserted_ = true;
      context_->gotError(false);
    }
  }

  bool asserted_ = false;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vnsy_tr_cmp_wrap> top_;
};

nsy_cmp::WaveConfig shaped(bool dual, bool qpsk) {
  nsy_cmp::WaveConfig wave;
  wave.qpsk = qpsk;
  wave.dual = dual;
  wave.rolloff = 0.25;
  wave.amplitude = 180.0;
  wave.noise = 3.0;
  wave.pol_angle = dual ? 0.0 : 0.0;
  return wave;
}

}  // namespace

int main(int argc, char** argv) {
  nsy_tb::keep_arguments(argc, argv);
  nsy_cmp::Tally tally;
  std::vector<Case> cases;

  // closed loop at 2, 2.88 and 4 samples per symbol, +-100 ppm, gear shift to tracking
  int seed = 400;
  for (double sps : {2.0, 2.88, 4.0}) {
    for (double ppm : {100.0, -100.0}) {
      Case test;
      test.name =
          "loop_sps" + std::to_string(static_cast<int>(sps * 100)) + (ppm > 0 ? "_p100" : "_m100");
      test.seed = seed++;
      test.beats = 3000;
      test.sps = sps;
      test.ppm = ppm;
      test.wave = shaped(false, true);
      test.controls.mode = Mode::sp_qpsk;
      test.controls.cfg = config_for(sps, false);
      test.hook = [](long beat, nsy_cmp::Random&, Controls&, Controls& controls, SmpBeat&) {
        controls.ctl.track = beat >= 2000;
      };
      test.expect_lock = true;
      cases.push_back(test);
    }
  }

  // dp closed loop
  {
    Case test;
    test.name = "loop_dp_sps288";
    test.seed = 410;
    test.beats = 2500;
    test.sps = 2.88;
    test.ppm = 60.0;
    test.wave = shaped(true, true);
    test.controls.mode = Mode::dp_qpsk;
    test.controls.cfg = config_for(2.88, true);
    test.expect_lock = true;
    cases.push_back(test);
  }

  // as above with a preamble zone of 32 beats in every 150, so drops wait for its end
  {
    Case test;
    test.name = "open_slip_defer";
    test.seed = 421;
    test.beats = 1500;
    test.density = 1.0;
    test.sps = 1.88;
    test.wave = shaped(true, false);
    test.controls.mode = Mode::dp_bpsk;
    test.controls.cfg = config_for(1.88, true);
    test.controls.ctl.holdover = true;
    test.expect_max_outputs = 17;
    test.expect_slips = true;
    test.hook = [](long beat, nsy_cmp::Random&, Controls&, Controls& controls, SmpBeat&) {
      controls.defer = beat % 150 < 32;
    };
    cases.push_back(test);
  }

  // open loop, 17 outputs in every beat and slips at 1.88 samples per symbol
  {
    Case test;
    test.name = "open_17_outputs_slip";
    test.seed = 420;
    test.beats = 1500;
    test.density = 1.0;
    test.sps = 1.88;
    test.wave = shaped(true, false);
    test.controls.mode = Mode::dp_bpsk;
    test.controls.cfg = config_for(1.88, true);
    test.controls.ctl.holdover = true;
    test.expect_max_outputs = 17;
    test.expect_slips = true;
    cases.push_back(test);
  }
  {
    Case test;
    test.name = "open_sps2_m100";
    test.seed = 421;
    test.beats = 1200;
    test.sps = 2.0;
    test.ppm = -100.0;
    test.wave = shaped(false, true);
    test.controls.mode = Mode::sp_qpsk;
    test.controls.cfg = config_for(2.0, false);
    test.controls.cfg.step_nominal =
        static_cast<uint32_t>(std::llround(4294967296.0 / 2.0 * 1.0001));
    test.controls.cfg.step_recip =
        static_cast<uint32_t>(std::llround(281474976710656.0 / test.controls.cfg.step_nominal));
    test.controls.ctl.holdover = true;
    test.expect_max_outputs = 17;
    cases.push_back(test);
  }

  // random samples, random markers and a fade window, sp with junk on stream y
  {
    Case test;
    test.name = "random_fade_marker";
    test.seed = 430;
    test.beats = 1500;
    test.waveform = false;
    test.sps = 2.5;
    test.controls.mode = Mode::sp_bpsk;
    test.controls.cfg = config_for(2.5, false);
    test.hook = [](long beat, nsy_cmp::Random& random, Controls& held, Controls& controls,
                   SmpBeat& in) {
      if (beat % 300 == 0) {
        held.fade.active = random.bits(1) != 0;
        held.fade.onset = static_cast<uint16_t>(in.side.tag + random.range(0, 200));
        held.fade.ended = random.bits(1) != 0;
        held.fade.finish = static_cast<uint16_t>(held.fade.onset + random.range(0, 300));
      }
      controls.fade = held.fade;
      in.side.fade = random.bits(5) == 0;
    };
    cases.push_back(test);
  }

  // long window results and holdover loads, with a fade on the newest result
  {
    Case test;
    test.name = "long_window_holdover";
    test.seed = 440;
    test.beats = 6500;
    test.density = 0.9;
    test.sps = 2.88;
    test.ppm = 80.0;
    test.wave = shaped(false, true);
    test.controls.mode = Mode::sp_qpsk;
    test.controls.cfg = config_for(2.88, false);
    test.hook = [](long beat, nsy_cmp::Random&, Controls&, Controls& controls, SmpBeat& in) {
      controls.ctl.track = beat >= 800;
      controls.ctl.holdover = (beat >= 3400 && beat < 3700) || (beat >= 5800 && beat < 6000);
      // a short fade restarts the long window once
      in.side.fade = (beat >= 5790 && beat < 5800) || (beat >= 1500 && beat < 1503);
      controls.fade.active = beat >= 5800;
      controls.fade.onset = static_cast<uint16_t>(in.side.tag - 200);
    };
    test.expect_load = true;
    cases.push_back(test);
  }

  // reset after traffic must clear the loop and detector pipelines
  {
    Case test;
    test.name = "reset_after_traffic";
    test.seed = 445;
    test.beats = 600;
    test.sps = 2.0;
    test.ppm = -100.0;
    test.wave = shaped(false, true);
    test.controls.mode = Mode::sp_qpsk;
    test.controls.cfg = config_for(2.0, false);
    test.prologue = 400;
    cases.push_back(test);
  }

  // flush in mid-stream
  {
    Case test;
    test.name = "flush";
    test.seed = 450;
    test.beats = 1500;
    test.sps = 3.3;
    test.wave = shaped(true, true);
    test.controls.mode = Mode::dp_qpsk;
    test.controls.cfg = config_for(3.3, true);
    test.hook = [](long beat, nsy_cmp::Random& random, Controls&, Controls& controls, SmpBeat&) {
      controls.ctl.flush = beat > 100 && random.bits(8) == 0;
    };
    cases.push_back(test);
  }

  // random settings, including extreme gains that drive the advance into its clamp
  for (int index = 0; index < 4; ++index) {
    nsy_cmp::Random pick(460 + index);
    Case test;
    test.name = "random_cfg" + std::to_string(index);
    test.seed = 470 + index;
    test.beats = 1500;
    test.density = 0.5 + 0.5 * pick.uniform();
    test.sps = 1.9 + 2.2 * pick.uniform();
    test.ppm = pick.range(-300, 300);
    const bool dual = pick.bits(1) != 0;
    test.wave = shaped(dual, pick.bits(1) != 0);
    test.controls.mode = static_cast<Mode>(pick.bits(2));
    test.controls.cfg = config_for(2.0 + 2.0 * pick.uniform(), dual);
    test.controls.cfg.kp_acq = static_cast<uint8_t>(pick.bits(5));
    test.controls.cfg.ki_acq = static_cast<uint8_t>(pick.bits(5));
    test.controls.cfg.kp_trk = static_cast<uint8_t>(pick.bits(5));
    test.controls.cfg.ki_trk = static_cast<uint8_t>(pick.bits(5));
    test.controls.cfg.lw_shift = static_cast<uint8_t>(pick.bits(5));
    test.hook = [](long beat, nsy_cmp::Random& random, Controls& held, Controls& controls,
                   SmpBeat& in) {
      if (beat % 97 == 0) {
        held.ctl.track = random.bits(1) != 0;
        held.ctl.holdover = random.bits(2) == 0;
        held.fade.active = random.bits(1) != 0;
        held.fade.onset = static_cast<uint16_t>(in.side.tag + random.range(-100, 100));
        held.fade.ended = random.bits(1) != 0;
        held.fade.finish = static_cast<uint16_t>(held.fade.onset + random.range(0, 200));
      }
      controls.ctl.track = held.ctl.track;
      controls.ctl.holdover = held.ctl.holdover;
      controls.fade = held.fade;
      in.side.fade = random.bits(6) == 0;
    };
    cases.push_back(test);
  }

  // NSY_CMP_CASE selects one case by name when debugging
  const char* only = std::getenv("NSY_CMP_CASE");
  for (const Case& test : cases) {
    if (only == nullptr || test.name == only) check_model(tally, test);
  }
  // a fresh instance per case, so a fault in clearing old state shows in the cases made for it
  for (const Case& test : cases) {
    if (only != nullptr && test.name != only) continue;
    Bench bench;
    bench.run(tally, test);
  }
  return tally.finish();
}
