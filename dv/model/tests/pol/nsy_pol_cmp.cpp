#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <memory>
#include <string>
#include <vector>

#include "Vnsy_pol_cmp_wrap.h"
#include "nsy_cmp_signal.h"
#include "nsy_cmp_util.h"
#include "nsy_model_pol.h"
#include "nsy_tb_context.h"
#include "verilated.h"

using namespace nsy_model;
using nsy_cmp::Complex;

namespace {

constexpr double PI = 3.14159265358979323846;

struct Controls {
  Mode mode = Mode::sp_qpsk;
  PolCfg cfg;
  PolCtl ctl;
  Fade fade;
  // hook scratch, the fade decision beat
  long decision = 0;
};

// held carries state a hook keeps from beat to beat
using Hook = std::function<void(long beat, nsy_cmp::Random& random, Controls& held,
                                Controls& controls, SmpBeat& in)>;

enum class Source { random, single, dual, tone };

struct Case {
  std::string name;
  uint64_t seed = 1;
  long beats = 1500;
  double density = 0.7;
  Source source = Source::single;
  double alpha = 0.5;
  double phi_deg = 0.0;
  long weak_after = -1;
  double weak_alpha = 0.0;
  double amplitude = 150.0;
  double noise = 4.0;
  double tone = 0.0;
  Controls controls;
  Hook hook;
  // expected alpha and phi of the reference at the end, negative to skip
  double expect_alpha = -1.0;
  double expect_phi_deg = -1.0;
  bool expect_frozen = false;
  bool expect_restores = false;
  double expect_alpha_below = -1.0;
};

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
        gaps_(test.seed ^ 0x9017, test.density),
        wave_(make_wave(test), test.seed * 11 + 5) {}

  CycleInput next(long beat) {
    CycleInput input;
    input.controls = test_.controls;
    input.valid = gaps_.next();
    SmpBeat& in = input.in;
    const Complex rotation = std::polar(1.0, test_.phi_deg * PI / 180.0);
    for (unsigned s = 0; s < SMP_PER_BEAT; ++s) {
      Complex x;
      Complex y;
      // the waveform advances only on valid cycles so the unit sees it unbroken
      switch (input.valid ? test_.source : Source::random) {
        case Source::random:
          x = Complex(random_.range(-512, 511), random_.range(-512, 511));
          y = Complex(random_.range(-512, 511), random_.range(-512, 511));
          break;
        case Source::dual:
          wave_.next(x, y);
          break;
        case Source::single: {
          Complex signal;
          Complex unused;
          wave_.next(signal, unused);
          const double alpha =
              test_.weak_after >= 0 && beat >= test_.weak_after ? test_.weak_alpha : test_.alpha;
          x = std::sqrt(alpha) * signal;
          y = std::sqrt(1.0 - alpha) * rotation * signal;
          x += Complex(random_.normal(), random_.normal()) * test_.noise;
          y += Complex(random_.normal(), random_.normal()) * test_.noise;
          break;
        }
        case Source::tone: {
          const Complex signal = std::polar(test_.amplitude, 2.0 * PI * tone_phase_);
          tone_phase_ += test_.tone;
          tone_phase_ -= std::floor(tone_phase_);
          x = std::sqrt(test_.alpha) * signal;
          y = std::sqrt(1.0 - test_.alpha) * rotation * signal;
          break;
        }
      }
      in.x[s] = Cplx{nsy_cmp::quantize(x.imag(), SMP_W), nsy_cmp::quantize(x.real(), SMP_W)};
      in.y[s] = Cplx{nsy_cmp::quantize(y.imag(), SMP_W), nsy_cmp::quantize(y.real(), SMP_W)};
    }
    if (input.valid) tag_ = static_cast<uint16_t>(tag_ + 1 + random_.bits(1));
    in.side.tag = tag_;
    in.side.didx = static_cast<uint8_t>(random_.bits(8));
    in.side.marker = random_.bits(4) == 0;
    in.side.fade = random_.bits(4) == 0;
    if (test_.hook) test_.hook(beat, random_, held_, input.controls, in);
    return input;
  }

 private:
  static nsy_cmp::WaveConfig make_wave(const Case& test) {
    nsy_cmp::WaveConfig wave;
    wave.samples_per_symbol = 2.88;
    wave.qpsk = true;
    wave.dual = test.source == Source::dual;
    wave.amplitude = test.amplitude;
    wave.noise = test.source == Source::dual ? test.noise : 0.0;
    wave.pol_angle = 0.5;
    return wave;
  }

  const Case& test_;
  nsy_cmp::Random random_;
  nsy_cmp::Gaps gaps_;
  nsy_cmp::Waveform wave_;
  Controls held_;
  uint16_t tag_ = 0;
  double tone_phase_ = 0.0;
};

// the reference alone on the same stimulus, its estimate against the channel
void check_model(nsy_cmp::Tally& tally, const Case& test) {
  Stimulus stimulus(test);
  Pol model;
  SmpBeat out;
  long beat = 0;
  while (beat < test.beats) {
    const CycleInput input = stimulus.next(beat);
    if (input.controls.ctl.flush) {
      model.reset();
      continue;
    }
    if (!input.valid) continue;
    model.step(input.in, input.controls.mode, input.controls.cfg, input.controls.ctl,
               input.controls.fade, out);
    ++beat;
  }
  const PolSts sts = model.status();
  const double alpha = sts.alpha / 32768.0;
  const double phi = sts.phi * 360.0 / 65536.0;
  std::printf("     %s model: alpha %.4f phi %.2f deg frozen %d, %ld estimates, %ld restores\n",
              test.name.c_str(), alpha, phi, sts.phi_frozen, model.estimates(), model.restores());
  std::string error;
  if (test.expect_alpha >= 0.0 && std::fabs(alpha - test.expect_alpha) > 0.02) {
    error = "alpha " + std::to_string(alpha) + " expected " + std::to_string(test.expect_alpha);
  }
  double phi_error = std::fmod(std::fabs(phi - test.expect_phi_deg), 360.0);
  phi_error = std::min(phi_error, 360.0 - phi_error);
  if (test.expect_phi_deg >= 0.0 && phi_error > 2.0) {
    error = "phi " + std::to_string(phi) + " expected " + std::to_string(test.expect_phi_deg);
  }
  if (sts.phi_frozen != test.expect_frozen) error = "phi_frozen " + std::to_string(sts.phi_frozen);
  if (test.expect_restores && model.restores() == 0) error = "no restore taken";
  if (test.expect_alpha_below >= 0.0 && alpha >= test.expect_alpha_below) {
    error =
        "alpha " + std::to_string(alpha) + " not below " + std::to_string(test.expect_alpha_below);
  }
  const bool checked = test.expect_alpha >= 0.0 || test.expect_frozen || test.expect_restores ||
                       test.expect_alpha_below >= 0.0;
  if (checked) tally.check(error.empty(), "pol " + test.name + " model: " + error);
}

class Bench {
 public:
  Bench() : context_(nsy_tb::make_context()) {
    // bound checker failures are reported as a mismatch instead of aborting
    context_->fatalOnError(false);
    top_ = std::make_unique<Vnsy_pol_cmp_wrap>(context_.get());
    nsy_tb::check_initial_state(*top_, top_->ddc_pol_beat, "ddc_pol_beat");
    drive(Controls{}, false, SmpBeat{});
    nsy_tb::power_on_reset(*top_);
    for (int cycle = 0; cycle < 4; ++cycle) clock();
    top_->rst_n = 1;
    clock();
  }

  ~Bench() { top_->final(); }

  void drive(const Controls& controls, bool valid, const SmpBeat& beat) {
    top_->mode = static_cast<uint8_t>(controls.mode);
    top_->cfg_acc_log2 = controls.cfg.acc_log2;
    top_->cfg_acc_stride = controls.cfg.acc_stride;
    top_->cfg_lpf_shift = controls.cfg.lpf_shift;
    top_->cfg_alpha_min = controls.cfg.alpha_min;
    top_->ctl_flush = controls.ctl.flush;
    top_->ctl_freeze = controls.ctl.freeze;
    to_port(controls.fade, top_->sup_pol_fade);
    top_->ddc_pol_valid = valid;
    to_port(beat, top_->ddc_pol_beat);
  }

  void run(nsy_cmp::Tally& tally, const Case& test) {
    nsy_cmp::Scoreboard<SmpBeat> board("pol " + test.name);
    nsy_cmp::FirstError status("pol " + test.name + " status");
    Stimulus stimulus(test);
    Pol model;

    // one idle cycle with the old settings to let the last output leave, then a flush that
    // carries the new mode and settings
    Controls controls = previous_;
    drive(controls, false, SmpBeat{});
    clock();
    controls = test.controls;
    previous_ = test.controls;
    controls.ctl.flush = true;
    drive(controls, false, SmpBeat{});
    clock();
    model.reset();
    // the unit registers the flush, so each port flush acts in the cycle after it
    bool flush_q = true;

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
      SmpBeat expected;
      PolSts sts = model.idle_status();
      if (flush_q) {
        model.reset();
        sts = model.idle_status();
      } else if (input.valid) {
        emitted = model.step(input.in, controls.mode, controls.cfg, controls.ctl, controls.fade,
                             expected);
        sts = model.status();
      }
      if (emitted) board.expect(expected);

      const bool rtl_valid = top_->pol_tr_valid;
      if (rtl_valid) board.seen(from_port<SmpBeat>(top_->pol_tr_beat));
      const std::string where =
          "cycle " + std::to_string(cycle) + " after input beat " + std::to_string(beat);
      if (rtl_valid != emitted) {
        board.error(where + " pol_tr_valid expected " + std::to_string(emitted) + " seen " +
                    std::to_string(rtl_valid));
      }
      status.compared();
      if (top_->sts_alpha != sts.alpha || top_->sts_phi != sts.phi ||
          top_->sts_phi_frozen != sts.phi_frozen) {
        status.error(where + " alpha/phi/phi_frozen expected " + std::to_string(sts.alpha) + "/" +
                     std::to_string(sts.phi) + "/" + std::to_string(sts.phi_frozen) + " seen " +
                     std::to_string(top_->sts_alpha) + "/" + std::to_string(top_->sts_phi) + "/" +
                     std::to_string(top_->sts_phi_frozen));
      }
      if (top_->sts_lag_valid != sts.lag_valid) {
        status.error(where + " lag_valid expected " + std::to_string(sts.lag_valid) + " seen " +
                     std::to_string(top_->sts_lag_valid));
      } else if (sts.lag_valid && (static_cast<int32_t>(top_->sts_lag_re) != sts.lag_re ||
                                   static_cast<int32_t>(top_->sts_lag_im) != sts.lag_im)) {
        status.error(where + " lag expected " + std::to_string(sts.lag_re) + "/" +
                     std::to_string(sts.lag_im) + " seen " +
                     std::to_string(static_cast<int32_t>(top_->sts_lag_re)) + "/" +
                     std::to_string(static_cast<int32_t>(top_->sts_lag_im)));
      }
      if (input.valid && !flush_q) ++beat;
      flush_q = controls.ctl.flush;
      ++cycle;
    }
    board.finish(tally, Pol::LATENCY - 1);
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
  Controls previous_;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vnsy_pol_cmp_wrap> top_;
};

}  // namespace

int main(int argc, char** argv) {
  nsy_tb::keep_arguments(argc, argv);
  nsy_cmp::Tally tally;
  std::vector<Case> cases;

  // alpha 0.5 at four phases
  for (double phi : {0.0, 45.0, 90.0, 180.0}) {
    Case test;
    test.name = "alpha_half_phi" + std::to_string(static_cast<int>(phi));
    test.seed = 300 + static_cast<int>(phi);
    test.alpha = 0.5;
    test.phi_deg = phi;
    test.controls.mode = Mode::sp_qpsk;
    test.controls.cfg.acc_log2 = 5;
    test.controls.cfg.lpf_shift = 2;
    test.controls.cfg.alpha_min = 328;
    test.expect_alpha = 0.5;
    test.expect_phi_deg = phi;
    cases.push_back(test);
  }

  // lpf_shift written at random beats, inside windows, up to 15
  {
    Case test;
    test.name = "lpf_shift_changes";
    test.seed = 305;
    test.alpha = 0.3;
    test.phi_deg = 60.0;
    test.controls.mode = Mode::sp_qpsk;
    test.controls.cfg.acc_log2 = 4;
    test.controls.cfg.lpf_shift = 2;
    test.controls.cfg.alpha_min = 328;
    test.hook = [](long, nsy_cmp::Random& random, Controls& held, Controls& controls, SmpBeat&) {
      if (random.range(0, 12) == 0) held.cfg.lpf_shift = static_cast<uint8_t>(random.range(0, 15));
      controls.cfg.lpf_shift = held.cfg.lpf_shift;
    };
    cases.push_back(test);
  }

  // alpha near 0 and near 1, strided sums and longer windows
  {
    Case test;
    test.name = "alpha_low";
    test.seed = 310;
    test.alpha = 0.04;
    test.phi_deg = 130.0;
    test.controls.mode = Mode::sp_bpsk;
    test.controls.cfg.acc_log2 = 6;
    test.controls.cfg.acc_stride = 1;
    test.controls.cfg.lpf_shift = 1;
    test.controls.cfg.alpha_min = 328;
    test.expect_alpha = 0.04;
    test.expect_phi_deg = 130.0;
    cases.push_back(test);
  }
  {
    Case test;
    test.name = "alpha_high";
    test.seed = 311;
    test.alpha = 0.96;
    test.phi_deg = 300.0;
    test.controls.mode = Mode::sp_qpsk;
    test.controls.cfg.acc_log2 = 5;
    test.controls.cfg.acc_stride = 2;
    test.controls.cfg.lpf_shift = 0;
    test.controls.cfg.alpha_min = 328;
    test.expect_alpha = 0.96;
    test.expect_phi_deg = 300.0;
    cases.push_back(test);
  }

  // all signal in y with noise of 0.604 times the signal power in each polarization
  {
    Case test;
    test.name = "noise_bias";
    test.seed = 315;
    test.beats = 2000;
    test.alpha = 0.0;
    test.phi_deg = 10.0;
    test.amplitude = 150.0;
    test.noise = 150.0 * std::sqrt(0.604 / 2.0);
    test.controls.mode = Mode::sp_bpsk;
    test.controls.cfg.acc_log2 = 7;
    test.controls.cfg.lpf_shift = 3;
    test.controls.cfg.alpha_min = 328;
    test.expect_alpha_below = 0.02;
    test.expect_frozen = true;
    cases.push_back(test);
  }

  // weak polarization, phi held from the earlier strong state
  {
    Case test;
    test.name = "weak_freeze";
    test.seed = 320;
    test.beats = 2500;
    test.alpha = 0.5;
    test.weak_after = 1200;
    test.weak_alpha = 0.998;
    test.phi_deg = 200.0;
    test.noise = 1.0;
    test.controls.mode = Mode::sp_qpsk;
    test.controls.cfg.acc_log2 = 5;
    test.controls.cfg.lpf_shift = 1;
    test.controls.cfg.alpha_min = 1638;
    test.expect_alpha = 0.998;
    test.expect_phi_deg = 200.0;
    test.expect_frozen = true;
    cases.push_back(test);
  }

  // freeze control and flush in mid-stream
  {
    Case test;
    test.name = "freeze_flush";
    test.seed = 330;
    test.beats = 2500;
    test.alpha = 0.3;
    test.phi_deg = 77.0;
    test.controls.mode = Mode::sp_qpsk;
    test.controls.cfg.acc_log2 = 5;
    test.controls.cfg.lpf_shift = 3;
    test.hook = [](long beat, nsy_cmp::Random& random, Controls&, Controls& controls, SmpBeat&) {
      controls.ctl.freeze = (beat / 100) % 3 == 1;
      controls.ctl.flush = beat > 200 && random.bits(8) == 0;
    };
    cases.push_back(test);
  }

  // fade windows, masking and restore from the history
  {
    Case test;
    test.name = "fade_restore";
    test.seed = 340;
    test.beats = 4000;
    test.alpha = 0.6;
    test.phi_deg = 20.0;
    test.controls.mode = Mode::sp_qpsk;
    test.controls.cfg.acc_log2 = 5;
    test.controls.cfg.lpf_shift = 2;
    test.expect_restores = true;
    test.hook = [](long beat, nsy_cmp::Random& random, Controls& held, Controls& controls,
                   SmpBeat& in) {
      const long phase = beat % 500;
      if (phase == 0) {
        held.fade = Fade{};
        held.decision = random.range(20, 300);
      }
      // onset up to 120 beats back at the decision, ended after a while
      if (phase == held.decision) {
        held.fade.active = true;
        held.fade.onset = static_cast<uint16_t>(in.side.tag - random.range(0, 120));
      }
      if (phase == 420) {
        held.fade.ended = true;
        held.fade.finish = static_cast<uint16_t>(in.side.tag - 30);
      }
      controls.fade = held.fade;
      in.side.fade = false;
    };
    cases.push_back(test);
  }

  // dp pass-through with the estimator running
  for (Mode mode : {Mode::dp_bpsk, Mode::dp_qpsk}) {
    Case test;
    test.name = std::string("dp_pass_") + (mode == Mode::dp_bpsk ? "bpsk" : "qpsk");
    test.seed = 350 + static_cast<int>(mode);
    test.source = Source::dual;
    test.controls.mode = mode;
    test.controls.cfg.acc_log2 = 5;
    test.controls.cfg.lpf_shift = 2;
    cases.push_back(test);
  }

  // random input, every stride and a long window
  for (unsigned stride = 0; stride < 4; ++stride) {
    Case test;
    test.name = "random_stride" + std::to_string(stride);
    test.seed = 360 + stride;
    test.beats = stride == 3 ? 2200 : 1200;
    test.source = Source::random;
    test.controls.mode = Mode::sp_qpsk;
    test.controls.cfg.acc_log2 = static_cast<uint8_t>(stride == 3 ? 9 : 5 + stride);
    test.controls.cfg.acc_stride = static_cast<uint8_t>(stride);
    test.controls.cfg.lpf_shift = static_cast<uint8_t>(stride * 2);
    test.controls.cfg.alpha_min = 1000;
    cases.push_back(test);
  }

  // lag-one correlation of a tone
  {
    Case test;
    test.name = "lag_tone";
    test.seed = 370;
    test.source = Source::tone;
    test.tone = 0.013;
    test.alpha = 0.7;
    test.phi_deg = 33.0;
    test.amplitude = 300.0;
    test.controls.mode = Mode::sp_qpsk;
    test.controls.cfg.acc_log2 = 5;
    test.controls.cfg.lpf_shift = 1;
    test.expect_alpha = 0.7;
    test.expect_phi_deg = 33.0;
    cases.push_back(test);
  }

  // a steady tone, with alpha_min set to exactly the weaker weight the estimate settles on, so
  // the freeze compare meets its boundary
  {
    Case test;
    test.name = "freeze_boundary";
    test.seed = 375;
    test.source = Source::tone;
    test.tone = 0.02;
    test.alpha = 0.3;
    test.phi_deg = 250.0;
    test.amplitude = 250.0;
    test.controls.mode = Mode::sp_qpsk;
    test.controls.cfg.acc_log2 = 5;
    test.controls.cfg.lpf_shift = 0;
    Stimulus stimulus(test);
    Pol probe;
    SmpBeat out;
    for (long beat = 0; beat < test.beats;) {
      const CycleInput input = stimulus.next(beat);
      if (!input.valid) continue;
      probe.step(input.in, test.controls.mode, test.controls.cfg, test.controls.ctl, Fade{}, out);
      ++beat;
    }
    test.controls.cfg.alpha_min = probe.last_weaker();
    std::printf("     freeze_boundary: alpha_min %u\n", test.controls.cfg.alpha_min);
    test.expect_alpha = 0.3;
    test.expect_phi_deg = 250.0;
    cases.push_back(test);
  }

  // random settings and controls
  for (int index = 0; index < 4; ++index) {
    nsy_cmp::Random pick(380 + index);
    Case test;
    test.name = "random_cfg" + std::to_string(index);
    test.seed = 385 + index;
    test.beats = 1500;
    test.density = 0.5 + 0.5 * pick.uniform();
    test.alpha = pick.uniform();
    test.phi_deg = 360.0 * pick.uniform();
    test.amplitude = 50.0 + 250.0 * pick.uniform();
    test.noise = 20.0 * pick.uniform();
    test.controls.mode = static_cast<Mode>(pick.bits(2));
    test.controls.cfg.acc_log2 = static_cast<uint8_t>(pick.range(0, 7));
    test.controls.cfg.acc_stride = static_cast<uint8_t>(pick.bits(2));
    test.controls.cfg.lpf_shift = static_cast<uint8_t>(pick.bits(4));
    test.controls.cfg.alpha_min = static_cast<uint16_t>(pick.bits(13));
    test.hook = [](long beat, nsy_cmp::Random& random, Controls& held, Controls& controls,
                   SmpBeat& in) {
      if (beat % 71 == 0) {
        held.fade.active = random.bits(1) != 0;
        held.fade.onset = static_cast<uint16_t>(in.side.tag - random.range(0, 150));
        held.fade.ended = random.bits(1) != 0;
        held.fade.finish = static_cast<uint16_t>(held.fade.onset + random.range(0, 100));
      }
      controls.fade = held.fade;
      controls.ctl.freeze = random.bits(5) == 0;
    };
    cases.push_back(test);
  }

  // NSY_CMP_CASE selects one case by name when debugging
  const char* only = std::getenv("NSY_CMP_CASE");
  for (const Case& test : cases) {
    if (only == nullptr || test.name == only) check_model(tally, test);
  }
  Bench bench;
  for (const Case& test : cases) {
    if (only == nullptr || test.name == only) bench.run(tally, test);
  }
  return tally.finish();
}
