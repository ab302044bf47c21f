#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <functional>
#include <memory>
#include <string>
#include <vector>

#include "Vnsy_eq_cmp_wrap.h"
#include "nsy_cmp_signal.h"
#include "nsy_cmp_util.h"
#include "nsy_model_eq.h"
#include "nsy_tb_context.h"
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
  EqTapReq tap;
};

// nsy_cfe and nsy_cpe as the chain delivers them, one pulse per output window
struct Carrier {
  // beats from the window to its pulse, 15 and 33 for the 9-beat cfe schedule
  long cfe_lead = 15;
  long cpe_lead = 33;
  uint16_t phase = 0;
  uint16_t step = 0;
  int jitter = 64;
  uint16_t residual = 0;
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
  Carrier carrier;
  // the tracking setting applied at least once, checked on the model
  bool expect_dd = false;
  // the degenerate detector reloads the Y row, and the dp-bpsk rows end separated
  bool expect_reload = false;
  bool expect_separated = false;
};

struct CycleInput {
  bool valid = false;
  T2Beat in;
  Controls controls;
  EqCfePhase cfe;
  EqCpePhase cpe;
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
    pulses(input);
    ++cycle_;
    return input;
  }

 private:
  const Case& test_;
  nsy_cmp::Random random_;
  nsy_cmp::Gaps gaps_;
  nsy_cmp::Waveform wave_;
  Controls held_;
  uint16_t tag_ = 0;

  struct Due {
    long cycle = 0;
    long window = 0;
  };

  // pulse k leaves two (cfe) or three (cpe) cycles after the chain accepted beat k + lead
  void pulses(CycleInput& input) {
    const Carrier& carrier = test_.carrier;
    if (input.controls.ctl.flush) {
      cfe_due_.clear();
      cpe_due_.clear();
      chain_beat_ = 0;
      return;
    }
    if (!cfe_due_.empty() && cfe_due_.front().cycle <= cycle_) {
      const long k = cfe_due_.front().window;
      cfe_due_.pop_front();
      input.cfe.valid = true;
      const int jitter = static_cast<int>(random_.range(-carrier.jitter, carrier.jitter));
      input.cfe.step = static_cast<uint16_t>(carrier.step + random_.range(-2, 2));
      input.cfe.phase = static_cast<uint16_t>(carrier.phase + 8 * k * carrier.step + jitter);
    }
    if (!cpe_due_.empty() && cpe_due_.front().cycle <= cycle_) {
      cpe_due_.pop_front();
      input.cpe.valid = true;
      for (unsigned stream = 0; stream < 2; ++stream) {
        input.cpe.phase[stream] =
            static_cast<uint16_t>(carrier.residual + random_.range(-carrier.jitter, carrier.jitter));
      }
    }
    if (!input.valid) return;
    if (chain_beat_ >= carrier.cfe_lead) {
      const long due = std::max(cycle_ + 2, cfe_due_.empty() ? 0 : cfe_due_.back().cycle + 1);
      cfe_due_.push_back(Due{due, chain_beat_ - carrier.cfe_lead});
    }
    if (chain_beat_ >= carrier.cpe_lead) {
      const long due = std::max(cycle_ + 3, cpe_due_.empty() ? 0 : cpe_due_.back().cycle + 1);
      cpe_due_.push_back(Due{due, chain_beat_ - carrier.cpe_lead});
    }
    ++chain_beat_;
  }

  long cycle_ = 0;
  long chain_beat_ = 0;
  std::deque<Due> cfe_due_;
  std::deque<Due> cpe_due_;
};

// every cycle of the model in the order the unit sees it, flushed when the unit's own flush is
// high, which against the rtl is the port flush of the cycle before
bool model_cycle(Eq& model, const CycleInput& input, bool flushed, SymBeat& out) {
  const Controls& controls = input.controls;
  bool emitted = false;
  model.cycle_begin(controls.tap, controls.snr);
  if (flushed) {
    model.flush();
    model.map_cycle(controls.map, false, true);
  } else {
    if (input.valid) {
      emitted = model.step(input.in, controls.mode, controls.cfg, controls.ctl, controls.fade, out);
    }
    model.map_cycle(controls.map, input.valid, false);
  }
  model.cycle_end(input.cfe, input.cpe, controls.tap, flushed);
  return emitted;
}

// the reference alone, so its convergence is checked whatever the rtl does
void check_model(nsy_cmp::Tally& tally, const Case& test) {
  Stimulus stimulus(test);
  Eq model;
  SymBeat out;
  long beat = 0;
  long dd_beats = 0;
  while (beat < test.beats) {
    const CycleInput input = stimulus.next(beat);
    model_cycle(model, input, input.controls.ctl.flush, out);
    if (input.controls.ctl.flush || !input.valid) continue;
    if (model.status().dd_active) ++dd_beats;
    ++beat;
  }
  if (test.expect_dd) {
    tally.check(dd_beats > 0, "eq " + test.name + ": model never gave a dd update");
    std::printf("     %s model: dd_active after %ld beats\n", test.name.c_str(), dd_beats);
  }
  const EqSts sts = model.status();
  std::printf("     %s model: dispersion %u, %ld saturated tap updates\n", test.name.c_str(),
              sts.dispersion, model.saturations());
  if (test.dispersion_bound >= 0.0) {
    tally.check(sts.dispersion_valid && sts.dispersion <= test.dispersion_bound,
                "eq " + test.name + ": model dispersion " + std::to_string(sts.dispersion) +
                    " above bound " + std::to_string(test.dispersion_bound));
  }
  if (test.expect_saturation) {
    tally.check(model.saturations() > 0, "eq " + test.name + ": model taps never saturated");
  }
  if (test.expect_reload) {
    std::printf("     %s model: %ld detector reloads\n", test.name.c_str(), model.detector_reloads());
    tally.check(model.detector_reloads() > 0, "eq " + test.name + ": model detector never reloaded the Y row");
  }
  if (test.expect_separated) {
    // a separated row has a lag-one statistic near 64 R2, a mixed one near zero
    for (unsigned row = 0; row < 2; ++row) {
      std::printf("     %s model: row %u statistic %lld\n", test.name.c_str(), row,
                  static_cast<long long>(model.statistic(row)));
      tally.check(model.statistic(row) >= 16 * Eq::R2,
                  "eq " + test.name + ": model row " + std::to_string(row) + " not separated");
    }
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
    if (model_cycle(model, input, input.controls.ctl.flush, out)) run.beats.push_back(out);
    if (input.controls.ctl.flush || !input.valid) continue;
    run.status.push_back(model.status());
    ++beat;
  }
  return run;
}

// both enables high is the acquisition setting alone, so both runs must agree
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

// both enables written as acquisition alone, cma tracking written as acquisition
void as_acquisition(Controls& controls) {
  if (!controls.ctl.cma_en && controls.ctl.dd_en && (!controls.cfg.dd_lms || controls.ctl.dd_wait)) {
    controls.ctl.cma_en = true;
    controls.cfg.cma_step = controls.cfg.dd_step;
    controls.cfg.cma_decim = controls.cfg.dd_decim;
  }
  if (controls.ctl.cma_en) controls.ctl.dd_en = false;
}

class Bench {
 public:
  Bench() : context_(nsy_tb::make_context()) {
    // bound checker failures are reported as a mismatch instead of aborting
    context_->fatalOnError(false);
    top_ = std::make_unique<Vnsy_eq_cmp_wrap>(context_.get());
    nsy_tb::check_initial_state(*top_, top_->tr_eq_beat, "tr_eq_beat");
    drive(CycleInput{});
    nsy_tb::power_on_reset(*top_);
    for (int cycle = 0; cycle < 4; ++cycle) clock();
    top_->rst_n = 1;
    clock();
    model_.reset();
    flush_q_ = false;
  }

  ~Bench() { top_->final(); }

  void drive(const CycleInput& input) {
    const Controls& controls = input.controls;
    top_->mode = static_cast<uint8_t>(controls.mode);
    top_->cfg_cma_step = controls.cfg.cma_step;
    top_->cfg_cma_decim = controls.cfg.cma_decim;
    top_->cfg_cma_lane = controls.cfg.cma_lane;
    top_->cfg_dd_step = controls.cfg.dd_step;
    top_->cfg_dd_decim = controls.cfg.dd_decim;
    top_->cfg_dd_lms = controls.cfg.dd_lms;
    top_->ctl_flush = controls.ctl.flush;
    top_->ctl_cma_en = controls.ctl.cma_en;
    top_->ctl_dd_en = controls.ctl.dd_en;
    top_->ctl_freeze = controls.ctl.freeze;
    top_->ctl_ortho = controls.ctl.ortho;
    top_->ctl_dd_wait = controls.ctl.dd_wait;
    to_port(controls.fade, top_->sup_eq_fade);
    to_port(controls.map, top_->fsy_eq_map);
    top_->cfe_valid = input.cfe.valid;
    top_->cfe_phase = input.cfe.phase;
    top_->cfe_step = input.cfe.step;
    top_->cpe_valid = input.cpe.valid;
    top_->cpe_phase_x = input.cpe.phase[0];
    top_->cpe_phase_y = input.cpe.phase[1];
    top_->llr_eq_snr = controls.snr;
    top_->tap_snap = controls.tap.snap;
    top_->tap_load = controls.tap.load;
    top_->tap_write = controls.tap.write;
    top_->tap_index = controls.tap.index;
    top_->tap_data_re = static_cast<uint32_t>(controls.tap.data_re) & 0xffffffu;
    top_->tap_data_im = static_cast<uint32_t>(controls.tap.data_im) & 0xffffffu;
    top_->tr_eq_valid = input.valid;
    to_port(input.in, top_->tr_eq_beat);
  }

  void run(nsy_cmp::Tally& tally, const Case& test) {
    nsy_cmp::Scoreboard<SymBeat> board("eq " + test.name);
    nsy_cmp::FirstError status("eq " + test.name + " status");
    nsy_cmp::FirstError window("eq " + test.name + " tap window");
    nsy_cmp::FirstError marks("eq " + test.name + " exchange mark");
    std::deque<bool> expected_marks;
    std::deque<bool> expected_reloads;
    long reload_marks = 0;
    long reload_events = 0;
    Stimulus stimulus(test);

    // start every case from a flush, the staging buffer carries over
    CycleInput start;
    start.controls = test.controls;
    start.controls.ctl.flush = true;
    start.controls.map = EqMap{};
    start.controls.tap = EqTapReq{};
    SymBeat unused;
    for (int cycle = 0; cycle < 2; ++cycle) {
      drive(start);
      clock();
      model_cycle(model_, start, flush_q_, unused);
      flush_q_ = true;
    }

    // a flush cycle of the unit after the first snaps the start taps, so a case that stopped
    // early leaves no trace
    start.controls.tap.snap = true;
    drive(start);
    clock();
    model_cycle(model_, start, flush_q_, unused);

    long beat = 0;
    long cycle = 0;
    while (beat < test.beats && !board.failed()) {
      const CycleInput input = stimulus.next(beat);
      const Controls& controls = input.controls;
      const std::string where =
          "cycle " + std::to_string(cycle) + " after input beat " + std::to_string(beat);
      drive(input);

      // the read port shows the entry registered at the last edge
      top_->clk = 0;
      top_->eval();
      const EqTapRsp rsp = model_.tap_response();
      window.compared();
      const int64_t read_re = sign_extend(top_->tap_read_re, 24);
      const int64_t read_im = sign_extend(top_->tap_read_im, 24);
      // the flush that nsy_csr is shown is the unit's own, the port flush of the cycle before
      if (static_cast<bool>(top_->tap_flush) != flush_q_) {
        window.error(where + " eq_csr_flush expected " + std::to_string(flush_q_) + " seen " +
                     std::to_string(top_->tap_flush));
      } else if (top_->tap_load_pending != rsp.load_pending || read_re != rsp.data_re ||
                 read_im != rsp.data_im) {
        window.error(where + " index " + std::to_string(controls.tap.index) + " expected " +
                     std::to_string(rsp.data_re) + "/" + std::to_string(rsp.data_im) +
                     " pending " + std::to_string(rsp.load_pending) + " seen " +
                     std::to_string(read_re) + "/" + std::to_string(read_im) + " pending " +
                     std::to_string(top_->tap_load_pending));
      }

      clock();
      if (asserted_) {
        board.error(where + " bound checker assertion failed");
        asserted_ = false;
      }

      SymBeat expected;
      const bool emitted = model_cycle(model_, input, flush_q_, expected);
      if (emitted) {
        board.expect(expected);
        expected_marks.push_back(model_.exchange());
        expected_reloads.push_back(model_.reload_mark());
      }

      const bool rtl_valid = top_->eq_cfe_valid;
      if (rtl_valid) board.seen(from_port<SymBeat>(top_->eq_cfe_beat));
      if (rtl_valid && !expected_marks.empty()) {
        marks.compared();
        if (static_cast<bool>(top_->eq_cfe_exchange) != expected_marks.front())
          marks.error(where + " eq_cfe_exchange expected " + std::to_string(expected_marks.front()) + " seen " +
                      std::to_string(top_->eq_cfe_exchange));
        expected_marks.pop_front();
        if (static_cast<bool>(top_->eq_cfe_reload) != expected_reloads.front())
          marks.error(where + " eq_cfe_reload expected " + std::to_string(expected_reloads.front()) + " seen " +
                      std::to_string(top_->eq_cfe_reload));
        reload_marks += expected_reloads.front() ? 1 : 0;
        expected_reloads.pop_front();
      }
      if (rtl_valid != emitted) {
        board.error(where + " eq_cfe_valid expected " + std::to_string(emitted) + " seen " +
                    std::to_string(rtl_valid));
      }
      const EqSts sts = model_.status();
      status.compared();
      if (top_->sts_dispersion != sts.dispersion ||
          top_->sts_dispersion_valid != sts.dispersion_valid ||
          top_->sts_dd_active != sts.dd_active || top_->sts_dd_step != sts.dd_step ||
          top_->sts_reload != sts.reload) {
        status.error(where + " dispersion/valid/dd_active/dd_step expected " +
                     std::to_string(sts.dispersion) + "/" + std::to_string(sts.dispersion_valid) +
                     "/" + std::to_string(sts.dd_active) + "/" + std::to_string(sts.dd_step) +
                     " seen " + std::to_string(top_->sts_dispersion) + "/" +
                     std::to_string(top_->sts_dispersion_valid) + "/" +
                     std::to_string(top_->sts_dd_active) + "/" +
                     std::to_string(top_->sts_dd_step) + " reload " + std::to_string(sts.reload) + "/" +
                     std::to_string(top_->sts_reload));
      }
      reload_events += sts.reload ? 1 : 0;
      if (input.valid && !flush_q_) ++beat;
      flush_q_ = controls.ctl.flush;
      ++cycle;
    }
    board.finish(tally, Eq::OUTPUT_LATENCY);
    status.finish(tally);
    window.finish(tally);
    marks.finish(tally);
    std::printf("     eq %s: %ld reload events, %ld reload marks\n", test.name.c_str(), reload_events, reload_marks);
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
  // the port flush of the last cycle driven, which the unit registers
  bool flush_q_ = false;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vnsy_eq_cmp_wrap> top_;
  Eq model_;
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
  nsy_tb::keep_arguments(argc, argv);
  nsy_cmp::Tally tally;
  Bench bench;

  std::vector<Case> cases;

  // start taps on raw samples
  for (Mode mode : {Mode::sp_bpsk, Mode::sp_qpsk, Mode::dp_bpsk, Mode::dp_qpsk}) {
    Case test;
    test.name = "start_mode" + std::to_string(static_cast<int>(mode));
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

  // dp-bpsk in the mixed state (x + jy)/sqrt2, (x - jy)/sqrt2, left only by the separation term
  {
    Case test;
    test.name = "cma_dp_bpsk_mixed";
    test.seed = 37;
    test.beats = 4000;
    test.wave = dp_wave(3.14159265 / 4.0, 3.14159265 / 2.0, 0.0);
    test.wave.qpsk = false;
    test.wave.isi = {Complex(1.0, 0.0)};
    test.controls.mode = Mode::dp_bpsk;
    test.controls.cfg.cma_step = 5;
    test.controls.cfg.cma_lane = 3;
    test.controls.ctl.cma_en = true;
    test.hook = [](long beat, nsy_cmp::Random&, Controls&, Controls& controls, T2Beat&) {
      controls.ctl.dd_en = beat >= 3000;
      controls.ctl.cma_en = beat < 3000 || beat >= 3500;
    };
    test.expect_separated = true;
    cases.push_back(test);
  }

  // both inputs carry one polarization, so both rows converge on it and the detector reloads Y
  {
    Case test;
    test.name = "cma_dp_degenerate";
    test.seed = 38;
    test.beats = 3000;
    test.wave = dp_wave(0.3, 0.7, 0.1);
    test.controls.mode = Mode::dp_qpsk;
    test.controls.cfg.cma_step = 6;
    test.controls.ctl.cma_en = true;
    test.hook = [](long beat, nsy_cmp::Random& random, Controls&, Controls& controls, T2Beat& in) {
      if (beat < 2000) in.y = in.x;
      controls.cfg.cma_lane = static_cast<uint8_t>((beat / 53) % 8);
      controls.cfg.cma_decim = beat >= 1500 ? static_cast<uint8_t>(random.range(0, 2)) : 0;
    };
    test.expect_reload = true;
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
    test.seed = 95 + index;
    test.beats = 1500;
    test.density = 0.5 + 0.5 * pick.uniform();
    test.wave = dp_wave(pick.uniform() * 3.14159, pick.uniform() * 6.28318, pick.uniform() - 0.5);
    test.wave.qpsk = pick.bits(1) != 0;
    test.wave.amplitude = 60.0 + 300.0 * pick.uniform();
    test.controls.mode = static_cast<Mode>(pick.bits(2));
    test.carrier.phase = static_cast<uint16_t>(pick.bits(16));
    test.carrier.step = static_cast<uint16_t>(pick.bits(16));
    test.carrier.residual = static_cast<uint16_t>(pick.bits(16));
    test.carrier.jitter = 4000;
    test.hook = [](long beat, nsy_cmp::Random& random, Controls& held, Controls& controls,
                   T2Beat& in) {
      if (beat % 53 == 0) {
        held.cfg.cma_step = static_cast<uint8_t>(random.bits(5));
        held.cfg.cma_decim = static_cast<uint8_t>(random.bits(4));
        held.cfg.cma_lane = static_cast<uint8_t>(random.bits(3));
        held.cfg.dd_step = static_cast<uint8_t>(random.bits(5));
        held.cfg.dd_decim = static_cast<uint8_t>(random.bits(4));
        held.cfg.dd_lms = random.bits(2) != 0;
        held.ctl.cma_en = random.bits(2) != 0;
        held.ctl.dd_en = random.bits(1) != 0;
        held.ctl.dd_wait = random.bits(2) == 0;
        held.fade.active = random.bits(2) == 0;
        held.fade.onset = static_cast<uint16_t>(in.side.tag + random.range(-50, 50));
        held.fade.ended = random.bits(1) != 0;
        held.fade.finish = static_cast<uint16_t>(held.fade.onset + random.range(0, 100));
      }
      controls.cfg = held.cfg;
      controls.ctl.cma_en = held.ctl.cma_en;
      controls.ctl.dd_en = held.ctl.dd_en;
      controls.ctl.dd_wait = held.ctl.dd_wait;
      controls.ctl.freeze = random.bits(4) == 0;
      controls.ctl.ortho = random.bits(6) == 0;
      controls.fade = held.fade;
      in.side.slip = random.bits(7) == 0;
      in.side.fade = random.bits(7) == 0;
      in.side.marker = random.bits(7) == 0;
      controls.snr = static_cast<uint16_t>(random.bits(13));
      controls.tap.index = static_cast<uint8_t>(random.bits(5));
      controls.tap.snap = random.bits(3) == 0;
      controls.tap.load = random.bits(7) == 0;
      controls.tap.write = static_cast<uint8_t>(random.bits(2));
      controls.tap.data_re = static_cast<int32_t>(random.range(-(1 << 22), 1 << 22));
      controls.tap.data_im = static_cast<int32_t>(random.range(-(1 << 22), 1 << 22));
      if (random.bits(5) == 0) {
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
    uint16_t snr;
  };
  for (const Track& track : {Track{"track_sp", 111, Mode::sp_qpsk, 7, 0, 3000},
                             Track{"track_dp", 112, Mode::dp_qpsk, 7, 0, 1500},
                             Track{"track_dp_slow", 113, Mode::dp_qpsk, 10, 2, 600},
                             Track{"track_dp_fast", 114, Mode::dp_qpsk, 5, 1, 5000},
                             Track{"track_sp_bpsk", 115, Mode::sp_bpsk, 7, 0, 2000},
                             Track{"track_dp_bpsk", 116, Mode::dp_bpsk, 8, 1, 9000}}) {
    Case test;
    test.name = track.name;
    test.controls.cfg.dd_lms = true;
    test.seed = track.seed;
    test.beats = 3500;
    test.wave = mode_dp(track.mode) ? dp_wave(1.3, 0.8, 0.15) : dp_wave(0.2, 0.0, 0.0);
    test.wave.dual = mode_dp(track.mode);
    test.wave.qpsk = mode_qpsk(track.mode);
    test.controls.mode = track.mode;
    test.controls.cfg.cma_step = 5;
    test.controls.cfg.dd_step = track.dd_step;
    test.controls.cfg.dd_decim = track.dd_decim;
    test.controls.ctl.cma_en = true;
    test.controls.snr = track.snr;
    test.carrier.step = static_cast<uint16_t>(track.seed * 37);
    test.carrier.residual = static_cast<uint16_t>(track.seed * 1111);
    // in tracking the acquisition fields take values that would diverge if they were used
    test.hook = [](long beat, nsy_cmp::Random&, Controls&, Controls& controls, T2Beat& in) {
      controls.cfg.cma_lane = static_cast<uint8_t>((beat / 89) % 8);
      in.side.marker = beat % 640 == 0;
      if (beat < 1500) return;
      controls.ctl.cma_en = false;
      controls.ctl.dd_en = true;
      controls.cfg.cma_step = 0;
      controls.cfg.cma_decim = 3;
    };
    test.expect_dd = true;
    cases.push_back(test);
  }

  // tracking step, decimation and snr changed under traffic, acquisition fields differing
  for (Mode mode : {Mode::sp_qpsk, Mode::dp_qpsk}) {
    Case test;
    test.name = std::string("track_settings_") + (mode_dp(mode) ? "dp" : "sp");
    test.controls.cfg.dd_lms = true;
    test.seed = 121 + static_cast<int>(mode);
    test.beats = 3500;
    test.density = 0.6;
    test.wave = mode_dp(mode) ? dp_wave(0.4, 2.5, -0.2) : dp_wave(0.1, 0.0, 0.0);
    test.wave.dual = mode_dp(mode);
    test.controls.mode = mode;
    test.controls.cfg.cma_step = 5;
    test.controls.ctl.cma_en = true;
    test.carrier.step = 2000;
    test.carrier.residual = 40000;
    test.hook = [](long beat, nsy_cmp::Random& random, Controls& held, Controls& controls,
                   T2Beat& in) {
      controls.cfg.cma_lane = static_cast<uint8_t>((beat / 71) % 8);
      in.side.marker = beat % 500 == 0;
      if (beat < 1200) return;
      if (beat % 50 == 0) {
        held.cfg.dd_step = static_cast<uint8_t>(random.range(4, 11));
        held.cfg.dd_decim = static_cast<uint8_t>(random.range(0, 4));
        held.cfg.cma_step = static_cast<uint8_t>(random.range(0, 3));
        held.cfg.cma_decim = static_cast<uint8_t>(random.range(0, 15));
        held.snr = static_cast<uint16_t>(random.range(0, 6000));
      }
      controls.cfg.dd_step = held.cfg.dd_step;
      controls.cfg.dd_decim = held.cfg.dd_decim;
      controls.cfg.cma_step = held.cfg.cma_step;
      controls.cfg.cma_decim = held.cfg.cma_decim;
      controls.snr = held.snr;
      controls.ctl.cma_en = false;
      controls.ctl.dd_en = true;
    };
    test.expect_dd = true;
    cases.push_back(test);
  }

  // acquisition, tracking, both and neither, switched every few beats in any cycle
  {
    Case test;
    test.name = "track_switch";
    test.controls.cfg.dd_lms = true;
    test.seed = 131;
    test.beats = 3000;
    test.density = 0.5;
    test.wave = dp_wave(2.1, 0.5, 0.25);
    test.controls.mode = Mode::dp_qpsk;
    test.controls.cfg.cma_step = 5;
    test.controls.ctl.cma_en = true;
    test.controls.snr = 2500;
    test.hook = [](long beat, nsy_cmp::Random& random, Controls& held, Controls& controls,
                   T2Beat& in) {
      in.side.marker = beat % 700 == 0;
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
      // long runs in tracking so the settle counter expires
      if (beat >= 2000 && beat < 2400) {
        held.ctl.cma_en = false;
        held.ctl.dd_en = true;
      }
      controls.cfg = held.cfg;
      controls.cfg.dd_lms = true;
      controls.ctl.cma_en = held.ctl.cma_en;
      controls.ctl.dd_en = held.ctl.dd_en;
      controls.ctl.freeze = beat % 400 < 20;
      // the dd wait of nsy_sup in runs of 150 beats before the long tracking run
      controls.ctl.dd_wait = beat < 2000 && (beat / 150) % 3 == 1;
    };
    test.expect_dd = true;
    cases.push_back(test);
  }

  // markers, slips, fades and map changes during dd updates
  for (int index = 0; index < 2; ++index) {
    Case test;
    test.name = "dd_hold" + std::to_string(index);
    test.controls.cfg.dd_lms = true;
    test.seed = 151 + index;
    test.beats = 3000;
    test.density = index == 0 ? 1.0 : 0.55;
    test.wave = dp_wave(0.5, 0.9, 0.1);
    test.controls.mode = Mode::dp_qpsk;
    test.controls.cfg.cma_step = 5;
    test.controls.cfg.dd_step = 7;
    test.controls.ctl.cma_en = true;
    test.controls.snr = 1800;
    test.carrier.step = 300;
    test.carrier.residual = 9000;
    test.hook = [](long beat, nsy_cmp::Random& random, Controls& held, Controls& controls,
                   T2Beat& in) {
      in.side.marker = random.bits(9) == 0;
      if (beat < 1000) return;
      controls.ctl.cma_en = false;
      controls.ctl.dd_en = true;
      in.side.slip = random.bits(9) == 0;
      in.side.fade = random.bits(9) == 0;
      if (beat % 300 == 0) {
        held.fade.active = random.bits(1) != 0;
        held.fade.onset = static_cast<uint16_t>(in.side.tag + random.range(0, 40));
        held.fade.ended = true;
        held.fade.finish = static_cast<uint16_t>(held.fade.onset + random.range(0, 30));
      }
      controls.fade = held.fade;
      // repeated requests often leave the map as it is
      if (random.bits(8) == 0) {
        controls.map.valid = true;
        controls.map.swap = random.bits(1) != 0;
        controls.map.delay_x = static_cast<uint8_t>(random.bits(2) == 0 ? random.bits(2) : 0);
        controls.map.delay_y = static_cast<uint8_t>(random.bits(2) == 0 ? random.bits(2) : 0);
      }
      controls.ctl.freeze = beat % 500 < 15;
      // a run of ortho reloads, then the refresh and settle
      controls.ctl.ortho = beat % 700 >= 640 && beat % 700 < 650;
    };
    test.expect_dd = true;
    cases.push_back(test);
  }

  // snr across every boundary of the table with small, usual and large base steps
  for (uint8_t dd_step : {uint8_t{0}, uint8_t{7}, uint8_t{30}}) {
    Case test;
    test.name = "snr_step" + std::to_string(dd_step);
    test.controls.cfg.dd_lms = true;
    test.seed = 161 + dd_step;
    test.beats = 2200;
    test.wave = dp_wave(0.2, 0.3, 0.0);
    test.controls.mode = Mode::dp_qpsk;
    test.controls.cfg.cma_step = 6;
    test.controls.cfg.dd_step = dd_step;
    test.controls.cfg.dd_decim = dd_step == 0 ? 3 : 0;
    test.controls.ctl.cma_en = true;
    test.hook = [](long beat, nsy_cmp::Random& random, Controls&, Controls& controls,
                   T2Beat& in) {
      static const uint16_t edges[] = {0, 1, 511, 512, 1023, 1024, 2047, 2048, 4095, 4096, 65535};
      in.side.marker = false;
      if (beat < 800) return;
      controls.ctl.cma_en = false;
      controls.ctl.dd_en = true;
      controls.snr = edges[(beat / 40) % 11];
      if (random.bits(3) == 0) controls.snr = static_cast<uint16_t>(random.bits(16));
    };
    test.expect_dd = true;
    cases.push_back(test);
  }

  // carrier pulses on the 5-beat nsy_cfe schedule, four beats early
  for (int index = 0; index < 2; ++index) {
    Case test;
    test.name = "dd_early_pulses" + std::to_string(index);
    test.controls.cfg.dd_lms = true;
    test.seed = 171 + index;
    test.beats = 2500;
    test.density = index == 0 ? 1.0 : 0.35;
    test.wave = dp_wave(0.8, 0.1, -0.1);
    test.controls.mode = Mode::dp_qpsk;
    test.controls.cfg.cma_step = 5;
    test.controls.cfg.dd_step = 6;
    test.controls.ctl.cma_en = true;
    test.controls.snr = 3000;
    test.carrier.cfe_lead = 11;
    test.carrier.cpe_lead = 29;
    test.carrier.step = 65000;
    test.carrier.residual = 20000;
    test.hook = [](long beat, nsy_cmp::Random&, Controls&, Controls& controls, T2Beat& in) {
      in.side.marker = beat % 450 == 0;
      controls.cfg.cma_lane = static_cast<uint8_t>((beat / 37) % 8);
      if (beat < 1000) return;
      controls.ctl.cma_en = false;
      controls.ctl.dd_en = true;
    };
    test.expect_dd = true;
    cases.push_back(test);
  }

  // snapshot, staging writes and loads during cma and dd, with ortho, freeze and flush
  for (int index = 0; index < 3; ++index) {
    Case test;
    test.name = "tap_window" + std::to_string(index);
    test.controls.cfg.dd_lms = true;
    test.seed = 181 + index;
    test.beats = 2500;
    test.density = 0.4 + 0.3 * index;
    test.wave = dp_wave(0.3 + index, 0.7, 0.05);
    test.controls.mode = index == 1 ? Mode::sp_qpsk : Mode::dp_qpsk;
    test.wave.dual = index != 1;
    test.controls.cfg.cma_step = 6;
    test.controls.cfg.dd_step = 7;
    test.controls.ctl.cma_en = true;
    test.controls.snr = 2200;
    test.hook = [index](long beat, nsy_cmp::Random& random, Controls&, Controls& controls,
                        T2Beat& in) {
      in.side.marker = beat % 600 == 0;
      EqTapReq& tap = controls.tap;
      tap.index = static_cast<uint8_t>(random.bits(5));
      tap.snap = random.bits(4) == 0;
      tap.write = static_cast<uint8_t>(random.bits(2) == 0 ? random.bits(2) : 0);
      // near unity on the centre taps, small elsewhere, sometimes the full range
      const bool centre = tap.index % 7 == 3 && (tap.index / 7 == 0 || tap.index / 7 == 3);
      if (random.bits(4) == 0) {
        tap.data_re = static_cast<int32_t>(random.range(-(1 << 23) + 1, (1 << 23) - 1));
        tap.data_im = static_cast<int32_t>(random.range(-(1 << 23) + 1, (1 << 23) - 1));
      } else {
        tap.data_re = static_cast<int32_t>((centre ? (1 << 21) : 0) + random.range(-40000, 40000));
        tap.data_im = static_cast<int32_t>(random.range(-40000, 40000));
      }
      tap.load = random.bits(6) == 0;
      controls.ctl.ortho = random.bits(6) == 0;
      controls.ctl.freeze = random.bits(4) == 0;
      if (index == 2) controls.ctl.flush = beat > 200 && random.bits(7) == 0;
      if (beat >= 1200) {
        controls.ctl.cma_en = false;
        controls.ctl.dd_en = true;
      }
    };
    cases.push_back(test);
  }

  // cma tracking at the tracking step, acquisition fields set to values that would diverge
  for (Mode mode : {Mode::sp_qpsk, Mode::dp_qpsk}) {
    Case test;
    test.name = std::string("cma_track_") + (mode_dp(mode) ? "dp" : "sp");
    test.seed = 191 + static_cast<int>(mode);
    test.beats = 3500;
    test.density = 0.7;
    test.wave = mode_dp(mode) ? dp_wave(1.1, 0.4, 0.1) : dp_wave(0.3, 0.0, 0.0);
    test.wave.dual = mode_dp(mode);
    test.controls.mode = mode;
    test.controls.cfg.cma_step = 5;
    test.controls.ctl.cma_en = true;
    test.controls.snr = 700;
    test.hook = [](long beat, nsy_cmp::Random& random, Controls& held, Controls& controls,
                   T2Beat&) {
      if (beat < 1600) return;
      if (beat % 50 == 0) {
        held.cfg.dd_step = static_cast<uint8_t>(random.range(5, 9));
        held.cfg.dd_decim = static_cast<uint8_t>(random.range(0, 3));
        held.cfg.cma_lane = static_cast<uint8_t>(random.range(0, 7));
      }
      controls.cfg.dd_step = held.cfg.dd_step;
      controls.cfg.dd_decim = held.cfg.dd_decim;
      controls.cfg.cma_lane = held.cfg.cma_lane;
      controls.cfg.cma_step = 0;
      controls.cfg.cma_decim = 2;
      controls.ctl.cma_en = false;
      controls.ctl.dd_en = true;
    };
    test.dispersion_bound = 700;
    test.equivalent = as_acquisition;
    cases.push_back(test);
  }

  // dd_lms switched while tracking, per beat or also in idle cycles around the beat
  for (int index = 0; index < 2; ++index) {
    Case test;
    test.name = index == 0 ? "dd_lms_switch" : "dd_lms_idle";
    test.seed = 195;
    test.beats = 3500;
    test.density = 0.6;
    test.wave = dp_wave(0.6, 1.9, 0.0);
    test.controls.mode = Mode::dp_qpsk;
    test.controls.cfg.cma_step = 5;
    test.controls.cfg.dd_step = 7;
    test.controls.ctl.cma_en = true;
    test.controls.snr = 2600;
    auto last = std::make_shared<long>(-1);
    test.hook = [index, last](long beat, nsy_cmp::Random& random, Controls& held,
                              Controls& controls, T2Beat& in) {
      in.side.marker = random.bits(8) == 0;
      controls.tap.snap = random.bits(1) != 0;
      controls.tap.index = static_cast<uint8_t>(random.bits(5));
      if (beat < 1000) return;
      if (beat == 1000) held.cfg.dd_lms = true;
      if (beat >= 1500 && beat % 150 == 0 && (index == 1 || *last != beat)) {
        held.cfg.dd_lms = random.bits(2) != 0;
        *last = beat;
      }
      controls.cfg.dd_lms = held.cfg.dd_lms;
      controls.ctl.cma_en = beat % 1000 < 40;
      controls.ctl.dd_en = true;
    };
    test.expect_dd = true;
    cases.push_back(test);
  }

  // cma tracking before the dd setting, the settle counter at the switch
  {
    Case test;
    test.name = "dd_lms_settle";
    test.seed = 196;
    test.beats = 2500;
    test.wave = dp_wave(1.6, 0.2, -0.05);
    test.controls.mode = Mode::dp_qpsk;
    test.controls.cfg.cma_step = 5;
    test.controls.cfg.dd_step = 7;
    test.controls.ctl.cma_en = true;
    test.controls.snr = 2600;
    test.hook = [](long beat, nsy_cmp::Random&, Controls&, Controls& controls, T2Beat& in) {
      in.side.marker = beat % 800 == 0;
      if (beat < 1000) return;
      controls.ctl.cma_en = false;
      controls.ctl.dd_en = true;
      controls.cfg.dd_lms = beat >= 1030;
    };
    test.expect_dd = true;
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
    if (test.dispersion_bound >= 0.0 || test.expect_saturation || test.expect_dd || test.expect_reload ||
        test.expect_separated) {
      check_model(tally, test);
    }
    if (test.equivalent) check_equivalent(tally, test);
    bench.run(tally, test);
  }
  return tally.finish();
}
