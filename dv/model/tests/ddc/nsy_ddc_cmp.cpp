#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <memory>
#include <string>
#include <vector>

#include "Vnsy_ddc_cmp_wrap.h"
#include "nsy_cmp_signal.h"
#include "nsy_cmp_util.h"
#include "nsy_model_ddc.h"
#include "nsy_tb_context.h"
#include "verilated.h"

using namespace nsy_model;
using nsy_cmp::Complex;

namespace {

struct Controls {
  DdcCfg cfg;
  DdcCtl ctl;
  Fade fade;
};

// held carries state a hook keeps from beat to beat
using Hook = std::function<void(long beat, bool valid, nsy_cmp::Random& random, Controls& held,
                                Controls& controls)>;

struct Case {
  std::string name;
  uint64_t seed = 1;
  long beats = 1000;
  double density = 0.7;
  bool waveform = true;
  nsy_cmp::WaveConfig wave;
  Controls controls;
  uint32_t start_freq = 0;
  Hook hook;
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
        gaps_(test.seed ^ 0xddc0, test.density),
        wave_(test.wave, test.seed * 3 + 2) {}

  CycleInput next(long beat) {
    CycleInput input;
    input.controls = test_.controls;
    input.valid = gaps_.next();
    if (test_.hook) test_.hook(beat, input.valid, random_, held_, input.controls);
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
    if (input.valid) tag_ = static_cast<uint16_t>(tag_ + 1);
    in.side.tag = tag_;
    in.side.didx = static_cast<uint8_t>(random_.bits(8));
    in.side.marker = random_.bits(3) == 0;
    in.side.fade = random_.bits(3) == 0;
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

class Bench {
 public:
  Bench() : context_(nsy_tb::make_context()) {
    // bound checker failures are reported as a mismatch instead of aborting
    context_->fatalOnError(false);
    top_ = std::make_unique<Vnsy_ddc_cmp_wrap>(context_.get());
    nsy_tb::check_initial_state(*top_, top_->ain_ddc_beat, "ain_ddc_beat");
    drive(Controls{}, false, SmpBeat{});
    nsy_tb::power_on_reset(*top_);
    for (int cycle = 0; cycle < 4; ++cycle) clock();
    top_->rst_n = 1;
    clock();
  }

  ~Bench() { top_->final(); }

  void drive(const Controls& controls, bool valid, const SmpBeat& beat) {
    top_->cfg_dec_log2 = controls.cfg.dec_log2;
    top_->ctl_flush = controls.ctl.flush;
    top_->ctl_freq_load = controls.ctl.freq_load;
    top_->ctl_freq = controls.ctl.freq;
    to_port(controls.fade, top_->sup_ddc_fade);
    top_->ain_ddc_valid = valid;
    to_port(beat, top_->ain_ddc_beat);
  }

  void run(nsy_cmp::Tally& tally, const Case& test) {
    nsy_cmp::Scoreboard<SmpBeat> board("ddc " + test.name);
    nsy_cmp::FirstError status("ddc " + test.name + " status");
    Stimulus stimulus(test);

    // one idle cycle to let the last output leave, then change the decimation with a flush,
    // load the starting frequency with one beat and flush again. The unit registers the
    // flush, so it acts in the cycle after the port and the load beat waits for its end.
    Controls controls = test.controls;
    controls.cfg = last_cfg_;
    drive(controls, false, SmpBeat{});
    clock();
    controls.cfg = test.controls.cfg;
    last_cfg_ = controls.cfg;
    controls.ctl.flush = true;
    drive(controls, false, SmpBeat{});
    clock();
    controls.ctl.flush = false;
    drive(controls, false, SmpBeat{});
    clock();
    model_.flush();
    controls.ctl.freq_load = true;
    controls.ctl.freq = test.start_freq;
    drive(controls, true, SmpBeat{});
    clock();
    model_.step(SmpBeat{}, controls.cfg, controls.ctl, controls.fade, scratch_);
    controls.ctl.freq_load = false;
    controls.ctl.flush = true;
    drive(controls, false, SmpBeat{});
    clock();
    // the flush of the port above acts in the first cycle below
    bool flush_q = true;

    long beat = 0;
    long cycle = 0;
    long outputs = 0;
    const long latency = 7 + 4 * std::min<long>(test.controls.cfg.dec_log2, 6);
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
      DdcSts sts = model_.idle_status();
      if (flush_q) {
        model_.flush();
        sts = model_.idle_status();
      } else if (input.valid) {
        emitted = model_.step(input.in, controls.cfg, controls.ctl, controls.fade, expected);
        sts = model_.status();
      }
      if (emitted) {
        board.expect(expected);
        ++outputs;
      }

      const bool rtl_valid = top_->ddc_pol_valid;
      if (rtl_valid) board.seen(from_port<SmpBeat>(top_->ddc_pol_beat));
      const std::string where =
          "cycle " + std::to_string(cycle) + " after input beat " + std::to_string(beat);
      if (rtl_valid != emitted) {
        board.error(where + " ddc_pol_valid expected " + std::to_string(emitted) + " seen " +
                    std::to_string(rtl_valid));
      }
      status.compared();
      if (top_->sts_beat_valid != sts.beat_valid) {
        status.error(where + " beat_valid expected " + std::to_string(sts.beat_valid) + " seen " +
                     std::to_string(top_->sts_beat_valid));
      } else if (sts.beat_valid &&
                 (top_->sts_beat_didx != sts.beat_didx || top_->sts_beat_tag != sts.beat_tag ||
                  top_->sts_beat_power != sts.beat_power)) {
        status.error(where + " beat log didx/tag/power expected " + std::to_string(sts.beat_didx) +
                     "/" + std::to_string(sts.beat_tag) + "/" + std::to_string(sts.beat_power) +
                     " seen " + std::to_string(top_->sts_beat_didx) + "/" +
                     std::to_string(top_->sts_beat_tag) + "/" +
                     std::to_string(top_->sts_beat_power));
      }
      if (top_->sts_freq != sts.freq) {
        status.error(where + " freq expected " + std::to_string(sts.freq) + " seen " +
                     std::to_string(top_->sts_freq));
      }
      if (input.valid && !flush_q) ++beat;
      flush_q = controls.ctl.flush;
      ++cycle;
    }
    status.finish(tally);
    board.finish(tally, static_cast<std::size_t>(
                            latency / (1 << std::min<int>(test.controls.cfg.dec_log2, 6)) + 2));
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
  std::unique_ptr<Vnsy_ddc_cmp_wrap> top_;
  Ddc model_;
  SmpBeat scratch_;
  DdcCfg last_cfg_;
};

nsy_cmp::WaveConfig tone_wave(double carrier, double amplitude) {
  nsy_cmp::WaveConfig wave;
  wave.samples_per_symbol = 40.0;
  wave.qpsk = true;
  wave.dual = true;
  wave.amplitude = amplitude;
  wave.noise = 20.0;
  wave.carrier = carrier;
  wave.pol_angle = 0.3;
  return wave;
}

// the reference alone: a tone in the passband survives and its image is rejected
void check_tone(nsy_cmp::Tally& tally) {
  for (unsigned n : {1u, 4u, 6u}) {
    const double rate = 1.0 / (1 << n);
    double power[2] = {0.0, 0.0};
    for (int image = 0; image < 2; ++image) {
      Ddc model;
      DdcCfg cfg;
      cfg.dec_log2 = static_cast<uint8_t>(n);
      SmpBeat in;
      SmpBeat out;
      const double pi = 3.14159265358979323846;
      const double tone = (image ? 0.75 : 0.1) * rate;
      long sample = 0;
      long outputs = 0;
      for (long beat = 0; beat < 40L * (1 << n) + 64; ++beat) {
        for (unsigned s = 0; s < SMP_PER_BEAT; ++s, ++sample) {
          const double angle = 2.0 * pi * tone * static_cast<double>(sample);
          const double amplitude = 300.0 / (1 << (n / 2));
          in.x[s].re = nsy_cmp::quantize(amplitude * std::cos(angle), SMP_W);
          in.x[s].im = nsy_cmp::quantize(amplitude * std::sin(angle), SMP_W);
          in.y[s] = in.x[s];
        }
        if (model.step(in, cfg, DdcCtl{}, Fade{}, out) && ++outputs > 8) {
          for (unsigned s = 0; s < SMP_PER_BEAT; ++s) {
            power[image] += double(out.x[s].re) * out.x[s].re + double(out.x[s].im) * out.x[s].im;
          }
        }
      }
    }
    const double rejection = 10.0 * std::log10(power[0] / std::max(power[1], 1.0));
    std::printf("     tone D=%d: image rejection %.1f dB\n", 1 << n, rejection);
    tally.check(rejection > 40.0, "ddc tone D=" + std::to_string(1 << n) +
                                      " model image rejection " + std::to_string(rejection) +
                                      " dB");
  }
}

}  // namespace

int main(int argc, char** argv) {
  nsy_tb::keep_arguments(argc, argv);
  nsy_cmp::Tally tally;
  check_tone(tally);
  Bench bench;
  std::vector<Case> cases;

  // every decimation on random input with a front nco running
  for (unsigned n = 0; n <= 7; ++n) {
    Case test;
    test.name = "random_D" + std::to_string(1 << std::min(n, 6u)) + (n == 7 ? "_code7" : "");
    test.seed = 200 + n;
    test.beats = std::min<long>(48L * (1L << std::min(n, 6u)) + 60, 2400);
    test.density = 0.6;
    test.waveform = false;
    test.controls.cfg.dec_log2 = static_cast<uint8_t>(n);
    test.start_freq = 0x01234567u * (n + 1);
    cases.push_back(test);
  }

  // a signal through every decimation
  for (unsigned n = 0; n <= 6; ++n) {
    Case test;
    test.name = "signal_D" + std::to_string(1 << n);
    test.seed = 210 + n;
    test.beats = 40L * (1L << n) + 60;
    test.density = 0.8;
    test.wave = tone_wave(0.03 / (1 << n), 250.0 / (1 << (n / 2)));
    test.wave.samples_per_symbol = 3.0 * (1 << n);
    test.controls.cfg.dec_log2 = static_cast<uint8_t>(n);
    test.start_freq = static_cast<uint32_t>(0.03 / (1 << n) * 4294967296.0);
    cases.push_back(test);
  }

  // front nco whose phase wraps twice in one clock
  for (unsigned n : {0u, 3u}) {
    Case test;
    test.name = "nco_wrap_D" + std::to_string(1 << n);
    test.seed = 220 + n;
    test.beats = 600;
    test.wave = tone_wave(0.1640625, 200.0);
    test.controls.cfg.dec_log2 = static_cast<uint8_t>(n);
    test.start_freq = 0x2A000000u;
    cases.push_back(test);
  }
  {
    Case test;
    test.name = "nco_wrap_max";
    test.seed = 223;
    test.beats = 300;
    test.waveform = false;
    test.start_freq = 0xFFFFFFFFu;
    cases.push_back(test);
  }

  // frequency changes under traffic, on beats
  for (unsigned n : {0u, 2u, 5u, 6u}) {
    Case test;
    test.name = "freq_change_D" + std::to_string(1 << n);
    test.seed = 230 + n;
    test.beats = std::max<long>(1200, 30L * (1L << n));
    test.wave = tone_wave(0.01, 220.0);
    test.controls.cfg.dec_log2 = static_cast<uint8_t>(n);
    test.start_freq = 0x10000000u;
    test.hook = [](long, bool valid, nsy_cmp::Random& random, Controls&, Controls& controls) {
      controls.ctl.freq_load = valid && random.bits(5) == 0;
      controls.ctl.freq = static_cast<uint32_t>(random.bits(32));
    };
    cases.push_back(test);
  }

  // a load pulse in a cycle without a beat is not taken
  {
    Case test;
    test.name = "freq_load_idle_cycle";
    test.seed = 240;
    test.beats = 800;
    test.density = 0.5;
    test.wave = tone_wave(0.01, 220.0);
    test.controls.cfg.dec_log2 = 1;
    test.start_freq = 0x08000000u;
    test.hook = [](long, bool valid, nsy_cmp::Random& random, Controls&, Controls& controls) {
      controls.ctl.freq_load = !valid && random.bits(4) == 0;
      controls.ctl.freq = static_cast<uint32_t>(random.bits(32));
    };
    cases.push_back(test);
  }

  // fade window on output tags and flush in mid-stream
  for (unsigned n : {0u, 3u}) {
    Case test;
    test.name = "fade_flush_D" + std::to_string(1 << n);
    test.seed = 250 + n;
    test.beats = 2000;
    test.wave = tone_wave(0.02, 220.0);
    test.controls.cfg.dec_log2 = static_cast<uint8_t>(n);
    test.start_freq = 0x05000000u;
    test.hook = [](long beat, bool valid, nsy_cmp::Random& random, Controls& held,
                   Controls& controls) {
      if (beat % 200 == 0) {
        held.fade.active = random.bits(2) != 0;
        held.fade.onset = static_cast<uint16_t>(beat + random.range(-30, 100));
        held.fade.ended = random.bits(1) != 0;
        held.fade.finish = static_cast<uint16_t>(held.fade.onset + random.range(0, 120));
      }
      controls.fade = held.fade;
      controls.ctl.flush = beat > 300 && random.bits(8) == 0;
      controls.ctl.freq_load = valid && random.bits(6) == 0;
      controls.ctl.freq = static_cast<uint32_t>(random.bits(30));
    };
    cases.push_back(test);
  }

  // NSY_CMP_CASE selects one case by name when debugging
  const char* only = std::getenv("NSY_CMP_CASE");
  for (const Case& test : cases) {
    if (only == nullptr || test.name == only) bench.run(tally, test);
  }
  return tally.finish();
}
