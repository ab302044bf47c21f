#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <memory>
#include <string>
#include <vector>

#include "Vnsy_ain_cmp_wrap.h"
#include "nsy_cmp_signal.h"
#include "nsy_cmp_util.h"
#include "nsy_model_ain.h"
#include "nsy_tb_context.h"
#include "verilated.h"

using namespace nsy_model;
using nsy_cmp::Complex;

namespace {

struct Controls {
  AinCfg cfg;
  AinCtl ctl;
  Fade fade;
  double level = 1.0;
  std::array<double, ADC_LANES> offset{};
  // hook scratch, the fade decision beat
  long decision = 0;
  // converter word valid in this cycle, for the hook
  bool word_valid = false;
  // hook scratch, a window replaced
  bool switched = false;
};

// held carries state a hook keeps from beat to beat
using Hook =
    std::function<void(long beat, nsy_cmp::Random& random, Controls& held, Controls& controls)>;

struct Case {
  std::string name;
  uint64_t seed = 1;
  long beats = 1000;
  double density = 0.7;
  bool waveform = true;
  bool full_scale = false;
  // alternating +-pattern on every lane instead of a waveform, zero when unused
  int pattern = 0;
  nsy_cmp::WaveConfig wave;
  Controls controls;
  Hook hook;
  // check of the reference alone on its gain trace, empty when it behaves
  std::function<std::string(const std::vector<uint32_t>& gains)> expect_gains;
  bool expect_restores = false;
  // exact number of fade restores of the reference, unchecked when 0
  long restore_count = 0;
};

struct CycleInput {
  bool valid = false;
  AdcBeat in;
  Controls controls;
};

class Stimulus {
 public:
  explicit Stimulus(const Case& test)
      : test_(test),
        random_(test.seed),
        gaps_(test.seed ^ 0x41a1, test.density),
        wave_(test.wave, test.seed * 5 + 1) {}

  CycleInput next(long beat) {
    CycleInput input;
    input.controls = test_.controls;
    input.valid = gaps_.next();
    input.controls.word_valid = input.valid;
    if (test_.hook) test_.hook(beat, random_, held_, input.controls);
    const Controls& controls = input.controls;
    for (unsigned s = 0; s < SMP_PER_BEAT; ++s) {
      // the waveform advances only on valid cycles so the unit sees it unbroken
      if (test_.pattern != 0) {
        for (unsigned lane = 0; lane < ADC_LANES; ++lane) {
          input.in.lane[lane][s] = static_cast<int8_t>(s % 2 == 0 ? test_.pattern : -test_.pattern);
        }
      } else if (test_.waveform && input.valid) {
        Complex x;
        Complex y;
        wave_.next(x, y);
        const double rails[ADC_LANES] = {x.real(), x.imag(), y.real(), y.imag()};
        for (unsigned lane = 0; lane < ADC_LANES; ++lane) {
          const double value = rails[lane] * controls.level + controls.offset[lane];
          input.in.lane[lane][s] = static_cast<int8_t>(nsy_cmp::quantize(value, ADC_W));
        }
        if (test_.full_scale && random_.bits(9) == 0) input.in.lane[random_.bits(2)][s] = -128;
      } else {
        for (unsigned lane = 0; lane < ADC_LANES; ++lane) {
          input.in.lane[lane][s] = static_cast<int8_t>(random_.range(-128, 127));
        }
      }
    }
    return input;
  }

 private:
  const Case& test_;
  nsy_cmp::Random random_;
  nsy_cmp::Gaps gaps_;
  nsy_cmp::Waveform wave_;
  Controls held_;
};

// the reference alone, so the loop behaviour is checked whatever the rtl does
void check_model(nsy_cmp::Tally& tally, const Case& test) {
  Stimulus stimulus(test);
  Ain model;
  SmpBeat out;
  std::vector<uint32_t> gains;
  long beat = 0;
  while (beat < test.beats) {
    const CycleInput input = stimulus.next(beat);
    if (input.controls.ctl.flush) {
      model.reset();
      continue;
    }
    if (input.valid) {
      model.step(input.in, input.controls.cfg, input.controls.ctl, input.controls.fade, out);
      gains.push_back(model.gain());
      ++beat;
    }
  }
  std::string error = test.expect_gains ? test.expect_gains(gains) : std::string();
  std::printf("     %s model: %ld fade restores\n", test.name.c_str(), model.restores());
  if (test.expect_restores && model.restores() == 0) error = "no fade restore taken";
  if (test.restore_count > 0 && model.restores() != test.restore_count) {
    error = std::to_string(model.restores()) + " fade restores, " + std::to_string(test.restore_count) +
            " expected";
  }
  if (error.empty()) {
    std::printf("ok   ain %s model\n", test.name.c_str());
    tally.pass();
  } else {
    tally.fail("ain " + test.name + " model: " + error);
  }
}

class Bench {
 public:
  Bench() : context_(nsy_tb::make_context()) {
    // bound checker failures are reported as a mismatch instead of aborting
    context_->fatalOnError(false);
    top_ = std::make_unique<Vnsy_ain_cmp_wrap>(context_.get());
    nsy_tb::check_initial_state(*top_, top_->adc_ain_data, "adc_ain_data");
    drive(Controls{}, false, AdcBeat{});
    nsy_tb::power_on_reset(*top_);
    for (int cycle = 0; cycle < 4; ++cycle) clock();
    top_->rst_n = 1;
    clock();
  }

  ~Bench() { top_->final(); }

  void drive(const Controls& controls, bool valid, const AdcBeat& beat) {
    const AinCfg& cfg = controls.cfg;
    top_->cfg_deskew_0 = cfg.deskew[0];
    top_->cfg_deskew_1 = cfg.deskew[1];
    top_->cfg_deskew_2 = cfg.deskew[2];
    top_->cfg_deskew_3 = cfg.deskew[3];
    top_->cfg_dc_shift = cfg.dc_shift;
    top_->cfg_iq_gain_0 = static_cast<uint16_t>(cfg.iq_gain[0]);
    top_->cfg_iq_gain_1 = static_cast<uint16_t>(cfg.iq_gain[1]);
    top_->cfg_iq_phase_0 = static_cast<uint16_t>(cfg.iq_phase[0]);
    top_->cfg_iq_phase_1 = static_cast<uint16_t>(cfg.iq_phase[1]);
    top_->cfg_agc_en = cfg.agc_en;
    top_->cfg_agc_target = cfg.agc_target;
    top_->cfg_agc_attack = cfg.agc_attack;
    top_->cfg_agc_decay = cfg.agc_decay;
    top_->ctl_flush = controls.ctl.flush;
    top_->ctl_hold = controls.ctl.hold;
    to_port(controls.fade, top_->sup_ain_fade);
    top_->adc_ain_valid = valid;
    to_port(beat, top_->adc_ain_data);
  }

  void run(nsy_cmp::Tally& tally, const Case& test) {
    nsy_cmp::Scoreboard<SmpBeat> board("ain " + test.name);
    nsy_cmp::FirstError status("ain " + test.name + " status");
    Stimulus stimulus(test);
    Ain model;

    // start every case from a flush
    Controls controls = test.controls;
    controls.ctl.flush = true;
    drive(controls, false, AdcBeat{});
    clock();
    model.reset();
    // the unit registers csr_ain_cfg and the flush at its input, so a beat takes the setting and
    // the flush of the clock before
    AinCfg cfg_q = controls.cfg;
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
      AinSts sts = model.idle_status();
      if (flush_q) {
        model.reset();
        sts = model.idle_status();
      } else if (input.valid) {
        emitted = model.step(input.in, cfg_q, controls.ctl, controls.fade, expected);
        sts = model.status();
      }
      if (emitted) board.expect(expected);

      const bool rtl_valid = top_->ain_ddc_valid;
      if (rtl_valid) board.seen(from_port<SmpBeat>(top_->ain_ddc_beat));
      const std::string where =
          "cycle " + std::to_string(cycle) + " after input beat " + std::to_string(beat);
      if (rtl_valid != emitted) {
        board.error(where + " ain_ddc_valid expected " + std::to_string(emitted) + " seen " +
                    std::to_string(rtl_valid));
      }
      status.compared();
      if (top_->sts_power_valid != sts.power_valid) {
        status.error(where + " power_valid expected " + std::to_string(sts.power_valid) + " seen " +
                     std::to_string(top_->sts_power_valid));
      } else if (sts.power_valid &&
                 (top_->sts_power != sts.power || top_->sts_power_tag != sts.power_tag)) {
        status.error(where + " power/tag expected " + std::to_string(sts.power) + "/" +
                     std::to_string(sts.power_tag) + " seen " + std::to_string(top_->sts_power) +
                     "/" + std::to_string(top_->sts_power_tag));
      }
      if (top_->sts_agc_gain != sts.agc_gain || top_->sts_agc_locked != sts.agc_locked) {
        status.error(where + " agc_gain/locked expected " + std::to_string(sts.agc_gain) + "/" +
                     std::to_string(sts.agc_locked) + " seen " +
                     std::to_string(top_->sts_agc_gain) + "/" +
                     std::to_string(top_->sts_agc_locked));
      }
      if (input.valid && !flush_q) ++beat;
      cfg_q = controls.cfg;
      flush_q = controls.ctl.flush;
      ++cycle;
    }
    board.finish(tally, Ain::LATENCY - 1);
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
  std::unique_ptr<Vnsy_ain_cmp_wrap> top_;
};

nsy_cmp::WaveConfig converter_wave(double amplitude) {
  nsy_cmp::WaveConfig wave;
  wave.samples_per_symbol = 2.88;
  wave.qpsk = true;
  wave.dual = true;
  wave.amplitude = amplitude;
  wave.noise = 1.5;
  wave.carrier = 0.0123;
  wave.pol_angle = 0.4;
  return wave;
}

}  // namespace

int main(int argc, char** argv) {
  nsy_tb::keep_arguments(argc, argv);
  nsy_cmp::Tally tally;
  Bench bench;
  std::vector<Case> cases;

  // deskew settings
  for (unsigned delay : {0u, 17u, 32u}) {
    Case test;
    test.name = "deskew_" + std::to_string(delay);
    test.seed = 100 + delay;
    test.beats = 400;
    test.waveform = false;
    test.controls.cfg.deskew = {static_cast<uint8_t>(delay), 0, static_cast<uint8_t>(delay), 5};
    cases.push_back(test);
  }
  {
    Case test;
    test.name = "deskew_changes";
    test.seed = 104;
    test.beats = 600;
    test.waveform = false;
    test.hook = [](long beat, nsy_cmp::Random& random, Controls& held, Controls& controls) {
      if (beat % 50 == 0) {
        for (uint8_t& delay : held.cfg.deskew) delay = static_cast<uint8_t>(random.range(0, 63));
      }
      controls.cfg.deskew = held.cfg.deskew;
    };
    cases.push_back(test);
  }

  // dc removal with hold and a fade window
  for (unsigned shift : {0u, 3u, 9u}) {
    Case test;
    test.name = "dc_shift_" + std::to_string(shift);
    test.seed = 110 + shift;
    test.beats = 1500;
    test.wave = converter_wave(30.0);
    test.controls.cfg.dc_shift = static_cast<uint8_t>(shift);
    test.controls.offset = {11.3, -7.6, 3.2, -20.0};
    test.hook = [](long beat, nsy_cmp::Random&, Controls&, Controls& controls) {
      controls.ctl.hold = beat >= 700 && beat < 760;
      controls.fade.active = beat >= 900;
      controls.fade.onset = 950;
      controls.fade.ended = beat >= 1100;
      controls.fade.finish = 1010;
    };
    cases.push_back(test);
  }

  // i/q correction
  {
    Case test;
    test.name = "iq_correction";
    test.seed = 120;
    test.beats = 800;
    test.wave = converter_wave(70.0);
    test.full_scale = true;
    test.controls.cfg.dc_shift = 5;
    test.controls.cfg.iq_gain = {static_cast<int16_t>(17711), static_cast<int16_t>(14000)};
    test.controls.cfg.iq_phase = {static_cast<int16_t>(-1900), static_cast<int16_t>(2600)};
    cases.push_back(test);
  }
  {
    Case test;
    test.name = "iq_saturation";
    test.seed = 121;
    test.beats = 400;
    test.waveform = false;
    test.controls.cfg.iq_gain = {static_cast<int16_t>(32767), static_cast<int16_t>(-32768)};
    test.controls.cfg.iq_phase = {static_cast<int16_t>(32767), static_cast<int16_t>(-32768)};
    test.controls.cfg.agc_en = true;
    test.controls.cfg.agc_target = 65535;
    test.controls.cfg.agc_attack = 0;
    test.controls.cfg.agc_decay = 0;
    cases.push_back(test);
  }

  // agc attack after a 12 dB step up and decay after a 12 dB step down
  {
    Case test;
    test.name = "agc_attack";
    test.seed = 130;
    test.beats = 3000;
    test.wave = converter_wave(8.0);
    test.controls.cfg.dc_shift = 6;
    test.controls.cfg.agc_en = true;
    test.controls.cfg.agc_target = 160;
    test.controls.cfg.agc_attack = 2;
    test.controls.cfg.agc_decay = 7;
    test.hook = [](long beat, nsy_cmp::Random&, Controls&, Controls& controls) {
      controls.level = beat < 1500 ? 1.0 : 4.0;
    };
    test.expect_gains = [](const std::vector<uint32_t>& gains) -> std::string {
      // settled gain, then about a quarter of it within 100 beats of the step
      const uint32_t before = gains[1490];
      const uint32_t after = gains[1600];
      std::printf("     gain %u before the step, %u after 100 beats, %u at the end\n", before,
                  after, gains.back());
      if (before < 4096 * 3 / 2) return "gain did not rise on the weak signal";
      if (after * 3 > before) return "gain did not fall by 12 dB within 100 beats";
      return "";
    };
    cases.push_back(test);
  }
  {
    Case test;
    test.name = "agc_decay";
    test.seed = 131;
    test.beats = 4000;
    test.wave = converter_wave(32.0);
    test.controls.cfg.dc_shift = 6;
    test.controls.cfg.agc_en = true;
    test.controls.cfg.agc_target = 160;
    test.controls.cfg.agc_attack = 2;
    test.controls.cfg.agc_decay = 8;
    test.hook = [](long beat, nsy_cmp::Random&, Controls&, Controls& controls) {
      controls.level = beat < 1000 ? 1.0 : 0.25;
    };
    test.expect_gains = [](const std::vector<uint32_t>& gains) -> std::string {
      // at most (1 + 2^-8)^110 over beats 990 to 1100, at least 6 dB by the end
      const uint32_t before = gains[990];
      const uint32_t early = gains[1100];
      const uint32_t late = gains.back();
      std::printf("     gain %u before the drop, %u after 100 beats, %u at the end\n", before,
                  early, late);
      if (early * 100 > before * 160) return "gain rose faster than the decay shift allows";
      if (late < before * 2) return "gain did not recover 6 dB";
      return "";
    };
    cases.push_back(test);
  }

  // a beat power exactly at the target leaves the gain alone, above and below it moves
  for (int target : {64, 63, 65}) {
    Case test;
    test.name = "agc_power_at_target_" + std::to_string(target);
    test.seed = 135;
    test.beats = 300;
    test.pattern = 16;
    test.controls.cfg.agc_en = true;
    test.controls.cfg.agc_target = static_cast<uint16_t>(target);
    test.controls.cfg.agc_attack = 2;
    test.controls.cfg.agc_decay = 4;
    test.expect_gains = [target](const std::vector<uint32_t>& gains) -> std::string {
      // every beat has power 64 * 16^2 = 16384 = 64 * 256 at unity gain, so the first update
      // holds, attacks or decays
      uint32_t first = 4096;
      for (uint32_t gain : gains) {
        if (gain != 4096) {
          first = gain;
          break;
        }
      }
      if (target == 64 && first != 4096) return "gain moved at the target";
      if (target == 63 && first >= 4096) return "gain did not attack first";
      if (target == 65 && first <= 4096) return "gain did not decay first";
      return "";
    };
    cases.push_back(test);
  }

  // gain held on faded beats and restored at the fade decision
  {
    Case test;
    test.name = "agc_hold_restore";
    test.seed = 140;
    test.beats = 10400;
    test.wave = converter_wave(24.0);
    test.controls.cfg.dc_shift = 6;
    test.controls.cfg.agc_en = true;
    test.controls.cfg.agc_target = 150;
    test.controls.cfg.agc_attack = 2;
    test.controls.cfg.agc_decay = 6;
    test.hook = [](long beat, nsy_cmp::Random& random, Controls& held, Controls& controls) {
      // a fade of 300 beats in every period, decided before or up to 2200 beats after onset
      const long period = 2600;
      const long phase = beat % period;
      const long onset = beat - phase + 200;
      if (phase == 0) {
        held.fade = Fade{};
        held.decision = random.range(150, 2400);
      }
      controls.level = (phase >= 200 && phase < 500) ? 0.05 : 1.0;
      if (phase == held.decision) {
        held.fade.active = true;
        held.fade.onset = static_cast<uint16_t>(onset);
      }
      if (phase == 2450) {
        held.fade.ended = true;
        held.fade.finish = static_cast<uint16_t>(onset + 300);
      }
      controls.fade = held.fade;
      controls.ctl.hold = phase >= 1000 && phase < 1020;
    };
    test.expect_restores = true;
    cases.push_back(test);
  }

  // a window that ends and is reopened by a second fade with its first onset, four times,
  // the last with an onset older than the history, so neither fade restores
  {
    Case test;
    test.name = "agc_reopen";
    test.seed = 145;
    test.beats = 12000;
    test.wave = converter_wave(24.0);
    test.controls.cfg.dc_shift = 6;
    test.controls.cfg.agc_en = true;
    test.controls.cfg.agc_target = 150;
    test.controls.cfg.agc_attack = 3;
    test.controls.cfg.agc_decay = 7;
    test.hook = [](long beat, nsy_cmp::Random& random, Controls& held, Controls& controls) {
      const long period = 3000;
      const long phase = beat % period;
      const long base = beat - phase;
      const long cycle = beat / period;
      const long second = 830 + 60 * cycle;
      if (phase == 0) {
        held.fade = Fade{};
        held.decision = random.range(5, 40);
      }
      const bool low = (phase >= 600 && phase < 800) || (phase >= second && phase < second + 150);
      controls.level = low ? 0.05 : 1.0;
      if (phase == 600 + held.decision) {
        held.fade.active = true;
        held.fade.onset = static_cast<uint16_t>(base + (cycle == 3 ? 600 - 2100 : 600));
      }
      if (phase == 820) {
        held.fade.ended = true;
        held.fade.finish = static_cast<uint16_t>(base + 800);
      }
      if (phase == second + held.decision) held.fade.ended = false;
      if (phase == second + 170) {
        held.fade.ended = true;
        held.fade.finish = static_cast<uint16_t>(base + second + 150);
      }
      if (phase == 2600) held.fade = Fade{};
      controls.fade = held.fade;
    };
    test.expect_restores = true;
    test.restore_count = 6;
    cases.push_back(test);
  }

  // a held window closes in a clock without a converter word and a window with a new onset
  // opens in the next clock, after the level has moved between the two fades
  {
    Case test;
    test.name = "agc_closed_window";
    test.seed = 147;
    test.beats = 12000;
    test.wave = converter_wave(24.0);
    test.controls.cfg.dc_shift = 6;
    test.controls.cfg.agc_en = true;
    test.controls.cfg.agc_target = 150;
    test.controls.cfg.agc_attack = 3;
    test.controls.cfg.agc_decay = 7;
    test.hook = [](long beat, nsy_cmp::Random& random, Controls& held, Controls& controls) {
      const long period = 4000;
      const long phase = beat % period;
      const long base = beat - phase;
      if (phase == 0) {
        held.fade = Fade{};
        held.decision = random.range(5, 40);
        held.switched = false;
      }
      const bool low = (phase >= 600 && phase < 800) || (phase >= 1800 && phase < 2000);
      controls.level = low ? 0.05 : (phase < 600 ? 1.0 : 0.6);
      if (phase == 600 + held.decision) {
        held.fade.active = true;
        held.fade.onset = static_cast<uint16_t>(base + 600);
      }
      if (phase == 820) {
        held.fade.ended = true;
        held.fade.finish = static_cast<uint16_t>(base + 800);
      }
      // the closed state shows in one clock only, and that clock has no converter word
      if (!held.switched && phase >= 1800 + held.decision && !controls.word_valid) {
        held.switched = true;
        held.fade = Fade{};
        held.fade.active = true;
        held.fade.onset = static_cast<uint16_t>(base + 1800);
        controls.fade = Fade{};
        return;
      }
      if (phase == 2020) {
        held.fade.ended = true;
        held.fade.finish = static_cast<uint16_t>(base + 2000);
      }
      if (phase == 3600) held.fade = Fade{};
      controls.fade = held.fade;
    };
    test.expect_restores = true;
    test.restore_count = 6;
    cases.push_back(test);
  }

  // a signal returns after the gain sat at its limit, and a fade is decided 80 beats later,
  // while the overload attacks have brought the gain down by more than 10 dB
  {
    Case test;
    test.name = "agc_return_fade";
    test.seed = 148;
    test.beats = 3000;
    test.wave = converter_wave(24.0);
    test.controls.cfg.dc_shift = 6;
    test.controls.cfg.agc_en = true;
    test.controls.cfg.agc_target = 150;
    test.controls.cfg.agc_attack = 4;
    test.controls.cfg.agc_decay = 7;
    test.hook = [](long beat, nsy_cmp::Random&, Controls&, Controls& controls) {
      const long onset = 1580, decision = onset + 16, finish = onset + 300;
      controls.level = beat < 1500 ? 0.05 : ((beat >= onset && beat < finish) ? 0.1 : 1.0);
      if (beat >= decision) {
        controls.fade.active = true;
        controls.fade.onset = static_cast<uint16_t>(onset);
        controls.fade.ended = beat >= finish + 20;
        controls.fade.finish = static_cast<uint16_t>(finish);
      }
    };
    test.expect_gains = [](const std::vector<uint32_t>& gains) -> std::string {
      // gains[k] is the register after beat k, the gain of beat k-4
      const double limit = gains[1490];
      const double before = gains[1579 + 4];
      const double restored = gains[1597];
      std::printf("     gain %.0f before the return, %.0f before the onset, %.0f restored\n", limit,
                  before, restored);
      if (limit != 65535) return "gain not at its limit before the return";
      if (before > limit / 4) return "gain not brought down by the return";
      if (std::fabs(20 * std::log10(restored / before)) >= 2.0) return "restored gain more than 2 dB off";
      return "";
    };
    test.expect_restores = true;
    test.restore_count = 1;
    cases.push_back(test);
  }

  // tag wrap, fade bits by tag window across the wrap
  {
    Case test;
    test.name = "tag_wrap";
    test.seed = 150;
    test.beats = 66000;
    test.density = 1.0;
    test.waveform = false;
    test.controls.cfg.agc_en = true;
    test.controls.cfg.agc_target = 1000;
    test.controls.cfg.agc_attack = 3;
    test.controls.cfg.agc_decay = 3;
    test.hook = [](long beat, nsy_cmp::Random&, Controls&, Controls& controls) {
      controls.fade.active = beat > 65000;
      controls.fade.onset = 65520;
      controls.fade.ended = true;
      controls.fade.finish = 30;
    };
    cases.push_back(test);
  }

  // flush in mid-stream
  {
    Case test;
    test.name = "flush";
    test.seed = 160;
    test.beats = 1500;
    test.wave = converter_wave(20.0);
    test.controls.cfg.deskew = {3, 17, 32, 0};
    test.controls.cfg.dc_shift = 4;
    test.controls.cfg.agc_en = true;
    test.controls.cfg.agc_target = 100;
    test.controls.cfg.agc_attack = 2;
    test.controls.cfg.agc_decay = 5;
    test.controls.offset = {5.0, -5.0, 9.0, 0.0};
    test.hook = [](long beat, nsy_cmp::Random& random, Controls&, Controls& controls) {
      controls.ctl.flush = beat > 50 && random.bits(7) == 0;
      controls.fade.active = true;
      controls.fade.onset = 30;
      controls.fade.ended = true;
      controls.fade.finish = 40;
    };
    cases.push_back(test);
  }

  // random settings and controls, including the extreme shifts and gains
  for (int index = 0; index < 4; ++index) {
    nsy_cmp::Random pick(170 + index);
    Case test;
    test.name = "random_cfg" + std::to_string(index);
    test.seed = 175 + index;
    test.beats = 1500;
    test.density = 0.5 + 0.5 * pick.uniform();
    test.full_scale = true;
    test.wave = converter_wave(10.0 + 80.0 * pick.uniform());
    for (uint8_t& delay : test.controls.cfg.deskew) delay = static_cast<uint8_t>(pick.bits(6));
    test.controls.cfg.dc_shift = static_cast<uint8_t>(pick.bits(4));
    for (int16_t& gain : test.controls.cfg.iq_gain) gain = static_cast<int16_t>(pick.bits(16));
    for (int16_t& phase : test.controls.cfg.iq_phase) phase = static_cast<int16_t>(pick.bits(16));
    test.controls.cfg.agc_en = index != 3;
    test.controls.cfg.agc_target = static_cast<uint16_t>(pick.bits(16));
    test.controls.cfg.agc_attack = static_cast<uint8_t>(pick.bits(4));
    test.controls.cfg.agc_decay = static_cast<uint8_t>(pick.bits(4));
    test.controls.offset = {pick.uniform() * 40 - 20, pick.uniform() * 40 - 20,
                            pick.uniform() * 40 - 20, pick.uniform() * 40 - 20};
    test.hook = [](long beat, nsy_cmp::Random& random, Controls& held, Controls& controls) {
      if (beat % 83 == 0) {
        held.fade = Fade{};
        held.fade.active = random.bits(1) != 0;
        held.fade.onset = static_cast<uint16_t>(beat - random.range(-20, 300));
        held.fade.ended = random.bits(1) != 0;
        held.fade.finish = static_cast<uint16_t>(held.fade.onset + random.range(0, 200));
        held.level = 0.1 + 2.0 * random.uniform();
      }
      controls.fade = held.fade;
      controls.level = held.level;
      controls.ctl.hold = random.bits(4) == 0;
    };
    cases.push_back(test);
  }

  // NSY_CMP_CASE selects one case by name when debugging
  const char* only = std::getenv("NSY_CMP_CASE");
  for (const Case& test : cases) {
    if (only != nullptr && test.name != only) continue;
    if (test.expect_gains || test.expect_restores) check_model(tally, test);
    bench.run(tally, test);
  }
  return tally.finish();
}
