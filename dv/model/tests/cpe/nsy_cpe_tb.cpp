#include <cmath>
#include <cstdio>
#include <deque>
#include <functional>
#include <memory>
#include <string>

#include "Vnsy_cpe_cmp_wrap.h"
#include "nsy_cmp_util.h"
#include "nsy_model_beats.h"
#include "nsy_model_cpe.h"
#include "nsy_tb_context.h"
#include "verilated.h"

using namespace nsy_model;

namespace {

struct Stimulus {
  bool valid = false;
  bool flush = false;
  bool exchange = false;
  bool reload = false;
  SymBeat beat;
  CpeCfg cfg;
  Fade fade;
  FsyCpeAmb amb;
};

struct Case {
  std::string name;
  Mode mode;
  uint64_t seed;
  uint64_t beats;
  double gap;
  std::function<void(uint64_t n, nsy_cmp::Random&, Stimulus&)> drive;
  std::function<std::string(const std::vector<Cpe::Out>&)> sanity;
  // fsy_cpe_ref of the cycle, given whether a beat is on the output and the beats so far
  std::function<FsyCpeRef(bool emitting, const std::vector<Cpe::Out>&, nsy_cmp::Random&)> report = nullptr;
};

int16_t clamp10(double v) {
  long r = std::lround(v);
  return static_cast<int16_t>(r > 511 ? 511 : (r < -512 ? -512 : r));
}

// constellation symbols of modulus 256 under a slowly turning carrier phase
class SymbolSource {
 public:
  SymbolSource(bool qpsk, double phase, double step, double sigma)
      : qpsk_(qpsk), phase_(phase), step_(step), sigma_(sigma) {}

  void jump(double radians) { phase_ += radians; }

  // with pilot set, lane 0 of both streams carries the pilot symbol of sign +1
  void fill(nsy_cmp::Random& random, SymBeat& beat, bool dual, bool pilot = false) {
    for (unsigned k = 0; k < SYM_PER_BEAT; ++k) {
      for (unsigned stream = 0; stream < 2; ++stream) {
        double re = 0.0;
        double im = 0.0;
        if (stream == 0 || dual) {
          if (pilot && k == 0) {
            re = qpsk_ ? 181.02 : 256.0;
            im = qpsk_ ? 181.02 : 0.0;
          } else if (qpsk_) {
            re = (random.bits(1) ? -1.0 : 1.0) * 181.02;
            im = (random.bits(1) ? -1.0 : 1.0) * 181.02;
          } else {
            re = random.bits(1) ? -256.0 : 256.0;
          }
          const double c = std::cos(phase_);
          const double s = std::sin(phase_);
          const double rr = re * c - im * s + sigma_ * random.normal();
          const double ri = re * s + im * c + sigma_ * random.normal();
          re = rr;
          im = ri;
        }
        Cplx& z = stream == 0 ? beat.x[k] : beat.y[k];
        z.re = clamp10(re);
        z.im = clamp10(im);
      }
      phase_ += step_;
    }
  }

 private:
  bool qpsk_;
  double phase_;
  double step_;
  double sigma_;
};

struct Result {
  std::string beats;
  std::string status;
  std::string causal;
};

std::string sts_text(const CpeSts& sts) {
  return "vv_mag " + std::to_string(sts.vv_mag) + " slip " + std::to_string(sts.slip) + " resolved " +
         std::to_string(sts.resolved) + " slip_count " + std::to_string(sts.slip_count);
}

Result run_case(const Case& test, std::vector<Cpe::Out>& history) {
  auto context = nsy_tb::make_context();
  auto dut = std::make_unique<Vnsy_cpe_cmp_wrap>(context.get());
  nsy_tb::check_initial_state(*dut, dut->cfe_cpe_beat, "cfe_cpe_beat");
  nsy_cmp::Random random(test.seed);
  Cpe model;
  Result result;

  nsy_tb::power_on_reset(*dut);
  dut->cfe_cpe_valid = 0;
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
  uint64_t accepted = 0;
  Stimulus stim;
  // the unit registers csr_cpe_cfg at its input, from zero in reset
  CpeCfg cfg_q;
  cfg_q.win_len = 0;
  cfg_q.pilots_on = false;
  cfg_q.pilot_spacing = 0;
  // and the flush, which acts in the cycle after the port, except on the slip count
  bool flush_q = false;
  while (accepted < test.beats) {
    stim.valid = random.uniform() >= test.gap;
    stim.flush = false;
    stim.exchange = false;
    stim.reload = false;
    stim.amb.valid = false;
    test.drive(accepted, random, stim);

    dut->cfg_mode = static_cast<uint8_t>(test.mode);
    dut->cfg_win_len = stim.cfg.win_len;
    dut->cfg_pilots_on = stim.cfg.pilots_on;
    dut->cfg_pilot_spacing = stim.cfg.pilot_spacing;
    dut->ctl_flush = stim.flush;
    to_port(stim.fade, dut->sup_cpe_fade);
    dut->cfe_cpe_valid = stim.valid;
    to_port(stim.beat, dut->cfe_cpe_beat);
    dut->cfe_cpe_exchange = stim.exchange;
    dut->cfe_cpe_reload = stim.reload;
    dut->amb_valid = stim.amb.valid;
    dut->amb_quadrant_x = stim.amb.quadrant[0];
    dut->amb_quadrant_y = stim.amb.quadrant[1];
    dut->timing_locked = random.bits(1);
    dut->timing_fnum = static_cast<uint32_t>(random.bits(32));
    dut->timing_pos = static_cast<uint32_t>(random.bits(18));
    FsyCpeRef ref;
    if (test.report) ref = test.report(dut->cpe_fsy_valid, history, random);
    // the unit takes the boundary from the exchange mark, and its checker requires a shown
    // boundary to meet a change of lanes, which the random reports would not
    ref.map = false;
    dut->ref_pilot = ref.pilot;
    dut->ref_map = ref.map;
    dut->ref_realign = ref.realign;
    dut->ref_present_x = ref.prod[0].present;
    dut->ref_re_x = static_cast<uint16_t>(ref.prod[0].re) & 0x7ff;
    dut->ref_im_x = static_cast<uint16_t>(ref.prod[0].im) & 0x7ff;
    dut->ref_present_y = ref.prod[1].present;
    dut->ref_re_y = static_cast<uint16_t>(ref.prod[1].re) & 0x7ff;
    dut->ref_im_y = static_cast<uint16_t>(ref.prod[1].im) & 0x7ff;
    dut->eval();

    const bool take = stim.valid && !flush_q;
    model.cycle(stim.amb, ref);
    if (flush_q) model.reset();
    bool out_valid = false;
    bool causal_valid = false;
    Cpe::Out out;
    Cpe::Causal causal;
    if (take) {
      model.step(stim.beat, test.mode, cfg_q, stim.fade, out_valid, out, causal_valid, causal, stim.exchange, stim.reload);
      ++accepted;
    }
    if (stim.flush) model.port_flush(out);
    if (out_valid) history.push_back(out);

    dut->clk = 1;
    dut->eval();
    context->timeInc(1);

    const std::string where = "cycle " + std::to_string(cycle) + " input beat " +
                              std::to_string(model.beats() - 1) + " (counted from reset or flush)";
    if (result.beats.empty() && static_cast<bool>(dut->cpe_fsy_valid) != out_valid) {
      result.beats = where + ": cpe_fsy_valid " + std::to_string(dut->cpe_fsy_valid) + ", expected " +
                     std::to_string(out_valid);
    }
    if (out_valid) {
      const std::string diff = first_diff(out.beat, from_port<SymBeat>(dut->cpe_fsy_beat));
      if (result.beats.empty() && !diff.empty())
        result.beats = where + ", output beat " + std::to_string(model.beats() - 1 - Cpe::LATENCY) + ": " + diff;
      if (result.beats.empty() && static_cast<bool>(dut->cpe_fsy_exchange) != out.exchange)
        result.beats = where + ", output beat " + std::to_string(model.beats() - 1 - Cpe::LATENCY) +
                       ": cpe_fsy_exchange " + std::to_string(dut->cpe_fsy_exchange) + ", expected " +
                       std::to_string(out.exchange);
      if (result.beats.empty() && static_cast<bool>(dut->cpe_fsy_reload) != out.reload)
        result.beats = where + ", output beat " + std::to_string(model.beats() - 1 - Cpe::LATENCY) +
                       ": cpe_fsy_reload " + std::to_string(dut->cpe_fsy_reload) + ", expected " +
                       std::to_string(out.reload);
      CpeSts sts;
      sts.vv_mag = dut->sts_vv_mag;
      sts.slip = dut->sts_slip;
      sts.resolved = dut->sts_resolved;
      sts.slip_count = dut->sts_slip_count;
      if (result.status.empty() && !(sts == out.sts)) {
        result.status = where + ", output beat " + std::to_string(model.beats() - 1 - Cpe::LATENCY) +
                        ": cpe_sup_sts expected " + sts_text(out.sts) + " seen " + sts_text(sts);
      }
    }
    if (result.causal.empty()) {
      if (static_cast<bool>(dut->phase_valid) != causal_valid) {
        result.causal = where + ": cpe_eq_phase.valid " + std::to_string(dut->phase_valid) + ", expected " +
                        std::to_string(causal_valid);
      } else if (causal_valid && (dut->phase_x != causal.phase[0] || dut->phase_y != causal.phase[1])) {
        result.causal = where + ", estimate of beat " + std::to_string(model.beats() - 1 - Cpe::CAUSAL_LATENCY) +
                        ": cpe_eq_phase expected " + std::to_string(causal.phase[0]) + "/" +
                        std::to_string(causal.phase[1]) + " seen " + std::to_string(dut->phase_x) + "/" +
                        std::to_string(dut->phase_y);
      }
    }

    dut->clk = 0;
    dut->eval();
    context->timeInc(1);
    cfg_q = stim.cfg;
    flush_q = stim.flush;
    ++cycle;
  }
  dut->final();
  return result;
}

// hand-over pulses at random cycles, about one in a given number
void random_handover(nsy_cmp::Random& random, Stimulus& stim, unsigned one_in, bool qpsk, bool zero = false) {
  if (random.range(0, one_in - 1) != 0) return;
  stim.amb.valid = true;
  if (zero) return;
  stim.amb.quadrant[0] = static_cast<uint8_t>(qpsk ? random.bits(2) : 2 * random.bits(1));
  stim.amb.quadrant[1] = static_cast<uint8_t>(qpsk ? random.bits(2) : 2 * random.bits(1));
}

// random reports in the cycles with an output beat, junk in the others
FsyCpeRef random_report(bool emitting, nsy_cmp::Random& random, double pilot, double map) {
  FsyCpeRef ref;
  ref.pilot = emitting ? random.uniform() < pilot : random.bits(1);
  ref.map = emitting ? random.uniform() < map : random.bits(1);
  ref.realign = emitting ? random.uniform() < 0.01 : random.bits(1);
  for (PilotProduct& prod : ref.prod) {
    prod.present = random.uniform() < 0.9;
    prod.re = static_cast<int16_t>(random.range(-1024, 1023));
    prod.im = static_cast<int16_t>(random.range(-1024, 1023));
  }
  return ref;
}

// reports as nsy_fsy forms them from lane 0 of the even output beats, which carry
// the pilot symbol of sign +1; the report of beat b comes with output beat b + 9
FsyCpeRef pilot_report(bool emitting, const std::vector<Cpe::Out>& history, bool qpsk) {
  FsyCpeRef ref;
  if (!emitting || history.size() < 10) return ref;
  const size_t b = history.size() - 10;
  if (b % 2 != 0) return ref;
  ref.pilot = true;
  for (unsigned stream = 0; stream < STREAMS; ++stream) {
    const Cplx& z = stream == 0 ? history[b].beat.x[0] : history[b].beat.y[0];
    ref.prod[stream].present = true;
    ref.prod[stream].re = static_cast<int16_t>(qpsk ? z.re + z.im : z.re);
    ref.prod[stream].im = static_cast<int16_t>(qpsk ? z.im - z.re : z.im);
  }
  return ref;
}

// after a phase jump: one slip within the correction delay, pilots back in sector 0
std::string corrected(const std::vector<Cpe::Out>& history, size_t jump, bool qpsk, bool dual) {
  unsigned slips = 0;
  size_t slip_at = 0;
  for (size_t n = 40; n < history.size(); ++n) {
    if (history[n].sts.slip) {
      ++slips;
      slip_at = n;
    }
  }
  if (slips != 1 || slip_at < jump || slip_at > jump + 24)
    return "model slips " + std::to_string(slips) + ", last at beat " + std::to_string(slip_at);
  for (size_t n = slip_at + 2 - slip_at % 2; n < history.size(); n += 2) {
    for (unsigned stream = 0; stream < (dual ? 2u : 1u); ++stream) {
      const Cplx& z = stream == 0 ? history[n].beat.x[0] : history[n].beat.y[0];
      const double angle = std::atan2(z.im, z.re) - (qpsk ? M_PI / 4.0 : 0.0);
      if (std::fabs(std::remainder(angle, 2.0 * M_PI)) > M_PI / 4.0 || !history[n].sts.resolved)
        return "model pilot of beat " + std::to_string(n) + " off by " + std::to_string(angle) + " rad";
    }
  }
  return std::string();
}

// outputs settle near the constellation once resolved, and no slip is flagged
std::string settled(const std::vector<Cpe::Out>& history, bool qpsk, double limit) {
  double error = 0.0;
  size_t count = 0;
  unsigned slips = 0;
  for (size_t n = 20; n < history.size(); ++n) {
    slips += history[n].sts.slip;
    for (const Cplx& z : history[n].beat.x) {
      const double angle = std::atan2(z.im, z.re);
      const double order = qpsk ? 4.0 : 2.0;
      const double offset = qpsk ? M_PI / 4.0 : 0.0;
      double e = std::remainder(angle - offset, 2.0 * M_PI / order);
      error += e * e;
      ++count;
    }
  }
  const double rms = std::sqrt(error / static_cast<double>(count));
  if (slips == 0 && rms < limit) return std::string();
  return "model slips " + std::to_string(slips) + ", rms phase error " + std::to_string(rms) + " rad";
}

}  // namespace

int main(int argc, char** argv) {
  nsy_tb::keep_arguments(argc, argv);
  nsy_cmp::Tally tally;
  std::vector<Case> cases;

  {
    auto source = std::make_shared<SymbolSource>(true, 0.3, 0.0, 16.0);
    cases.push_back({"win8_fixed_phase", Mode::sp_qpsk, 401, 2500, 0.3,
                     [source](uint64_t n, nsy_cmp::Random& random, Stimulus& stim) {
                       stim.cfg.win_len = 8;
                       random_handover(random, stim, 400, true, true);
                       if (!stim.valid) return;
                       source->fill(random, stim.beat, false);
                       stim.beat.side.tag = static_cast<uint16_t>(n);
                     },
                     [](const std::vector<Cpe::Out>& h) { return settled(h, true, 0.12); }});
  }
  {
    // about three turns over the run
    auto source = std::make_shared<SymbolSource>(true, -1.0, 2.0 * M_PI * 1.5e-4, 10.0);
    cases.push_back({"win128_unwrap_dp", Mode::dp_qpsk, 402, 2600, 0.2,
                     [source](uint64_t n, nsy_cmp::Random& random, Stimulus& stim) {
                       stim.cfg.win_len = 128;
                       random_handover(random, stim, 300, true, true);
                       if (!stim.valid) return;
                       source->fill(random, stim.beat, true);
                       stim.beat.side.tag = static_cast<uint16_t>(n);
                     },
                     [](const std::vector<Cpe::Out>& h) { return settled(h, true, 0.08); }});
  }
  {
    auto source = std::make_shared<SymbolSource>(false, 0.3, -2.0 * M_PI * 1e-4, 20.0);
    cases.push_back({"bpsk_sign", Mode::sp_bpsk, 403, 2000, 0.3,
                     [source](uint64_t n, nsy_cmp::Random& random, Stimulus& stim) {
                       stim.cfg.win_len = 64;
                       random_handover(random, stim, 300, false, true);
                       if (!stim.valid) return;
                       source->fill(random, stim.beat, false);
                       stim.beat.side.tag = static_cast<uint16_t>(n);
                     },
                     [](const std::vector<Cpe::Out>& h) { return settled(h, false, 0.1); }});
  }
  {
    // quadrant hand-overs every few beats, fades and a flush
    struct State {
      Fade fade;
      uint64_t flush_at = 1200;
      bool flushed = false;
      unsigned pulse_left = 0;
      std::array<uint8_t, STREAMS> quadrant{};
    };
    auto state = std::make_shared<State>();
    state->fade.active = true;
    state->fade.onset = 700;
    state->fade.ended = true;
    state->fade.finish = 760;
    auto source = std::make_shared<SymbolSource>(true, 2.0, 2.0 * M_PI * 3e-4, 30.0);
    cases.push_back({"quadrant_fade_flush", Mode::dp_qpsk, 404, 2500, 0.4,
                     [source, state](uint64_t n, nsy_cmp::Random& random, Stimulus& stim) {
                       stim.cfg.win_len = 33;
                       stim.fade = state->fade;
                       // pulses of one to five cycles, the length must not matter
                       if (state->pulse_left > 0) {
                         --state->pulse_left;
                         stim.amb.valid = true;
                         stim.amb.quadrant = state->quadrant;
                       } else {
                         random_handover(random, stim, 20, true);
                         if (stim.amb.valid) {
                           state->pulse_left = static_cast<unsigned>(random.range(0, 4));
                           state->quadrant = stim.amb.quadrant;
                         }
                       }
                       if (!state->flushed && n == state->flush_at) {
                         stim.flush = true;
                         state->flushed = true;
                       }
                       if (!stim.valid) return;
                       source->fill(random, stim.beat, true);
                       stim.beat.side.tag = static_cast<uint16_t>(n);
                       stim.beat.side.fade = random.bits(7) == 0;
                       stim.beat.side.erase = random.bits(3) == 0 ? static_cast<uint8_t>(random.bits(8)) : 0;
                     },
                     nullptr});
  }
  for (int round = 0; round < 6; ++round) {
    const Mode mode = static_cast<Mode>((round + 2) % 4);
    cases.push_back({"random_" + std::to_string(round), mode, 410 + static_cast<uint64_t>(round), 1500, 0.25,
                     [round, mode](uint64_t n, nsy_cmp::Random& random, Stimulus& stim) {
                       stim.cfg.win_len = static_cast<uint8_t>(round == 0 ? 5 : (round == 1 ? 200 : 8 + 24 * round));
                       stim.cfg.pilots_on = random.bits(1);
                       stim.cfg.pilot_spacing = static_cast<uint16_t>(random.bits(13));
                       stim.fade.active = true;
                       stim.fade.onset = 300;
                       stim.fade.ended = false;
                       random_handover(random, stim, 50, mode_qpsk(mode));
                       if (!stim.valid) return;
                       // stream Y carries zeros in SP modes
                       for (unsigned k = 0; k < SYM_PER_BEAT; ++k) {
                         const bool dual = mode_dp(mode);
                         stim.beat.x[k].re = static_cast<int16_t>(random.range(-512, 511));
                         stim.beat.x[k].im = static_cast<int16_t>(random.range(-512, 511));
                         stim.beat.y[k].re = static_cast<int16_t>(dual ? random.range(-512, 511) : 0);
                         stim.beat.y[k].im = static_cast<int16_t>(dual ? random.range(-512, 511) : 0);
                       }
                       stim.beat.side.tag = static_cast<uint16_t>(n % 400 + 100 * round);
                       stim.beat.side.didx = static_cast<uint8_t>(random.bits(8));
                       stim.beat.side.sidx = static_cast<uint8_t>(random.bits(4));
                       stim.beat.side.mu = static_cast<uint16_t>(random.bits(16));
                       stim.beat.side.erase = static_cast<uint8_t>(random.bits(8));
                       stim.beat.side.slip = random.bits(5) == 0;
                       stim.beat.side.marker = random.bits(5) == 0;
                       stim.beat.side.fade = random.bits(6) == 0;
                     },
                     nullptr,
                     [round](bool emitting, const std::vector<Cpe::Out>&, nsy_cmp::Random& random) {
                       return random_report(emitting, random, round % 2 ? 0.9 : 0.5, 0.01);
                     }});
  }

  // random reports on every output beat with pilots on, hand-overs, map boundaries and fades
  for (int round = 0; round < 4; ++round) {
    const Mode mode = static_cast<Mode>(round);
    auto source = std::make_shared<SymbolSource>(mode_qpsk(mode), 0.2 * round, 2.0 * M_PI * 1e-4, 25.0);
    cases.push_back({"pilot_random_" + std::to_string(round), mode, 430 + static_cast<uint64_t>(round), 2000, 0.3,
                     [source, mode](uint64_t n, nsy_cmp::Random& random, Stimulus& stim) {
                       stim.cfg.win_len = 32;
                       stim.cfg.pilots_on = true;
                       random_handover(random, stim, 150, mode_qpsk(mode));
                       if (!stim.valid) return;
                       source->fill(random, stim.beat, mode_dp(mode));
                       stim.beat.side.tag = static_cast<uint16_t>(n);
                       stim.beat.side.fade = random.range(0, 299) == 0;
                     },
                     nullptr,
                     [](bool emitting, const std::vector<Cpe::Out>&, nsy_cmp::Random& random) {
                       FsyCpeRef ref = random_report(emitting, random, 0.6, 0.004);
                       // a run of reports in one sector now and then, so windows confirm
                       if (emitting && ref.pilot && random.bits(1)) {
                         for (PilotProduct& prod : ref.prod) {
                           prod.re = static_cast<int16_t>(-300 - random.range(0, 50));
                           prod.im = static_cast<int16_t>(random.range(-100, 100));
                         }
                       }
                       return ref;
                     }});
  }

  // stream exchange marks, also on idle and flush cycles, with reports, hand-overs and fades
  for (int round = 0; round < 4; ++round) {
    const Mode mode = static_cast<Mode>(round);
    auto source = std::make_shared<SymbolSource>(mode_qpsk(mode), 0.3 + 0.2 * round, 2.0 * M_PI * 1e-4, 25.0);
    cases.push_back({"exchange_random_" + std::to_string(round), mode, 470 + static_cast<uint64_t>(round), 3000, 0.3,
                     [source, mode](uint64_t n, nsy_cmp::Random& random, Stimulus& stim) {
                       stim.cfg.win_len = 64;
                       stim.cfg.pilots_on = true;
                       random_handover(random, stim, 150, mode_qpsk(mode));
                       stim.exchange = random.range(0, 59) == 0;
                       stim.flush = n > 0 && random.range(0, 1999) == 0;
                       if (!stim.valid) return;
                       source->fill(random, stim.beat, mode_dp(mode));
                       stim.beat.side.tag = static_cast<uint16_t>(n);
                       stim.beat.side.fade = random.range(0, 399) == 0;
                     },
                     nullptr,
                     [](bool emitting, const std::vector<Cpe::Out>&, nsy_cmp::Random& random) {
                       return random_report(emitting, random, 0.6, 0.004);
                     }});
  }

  // y row reload marks of nsy_eq, also on idle and flush cycles, with exchanges, reports and
  // hand-overs, in every mode so the mark is also seen ignored in SP modes
  for (int round = 0; round < 4; ++round) {
    const Mode mode = static_cast<Mode>(round);
    auto source = std::make_shared<SymbolSource>(mode_qpsk(mode), 0.4 + 0.1 * round, 2.0 * M_PI * 1e-4, 25.0);
    cases.push_back({"reload_random_" + std::to_string(round), mode, 490 + static_cast<uint64_t>(round), 3000, 0.3,
                     [source, mode](uint64_t n, nsy_cmp::Random& random, Stimulus& stim) {
                       stim.cfg.win_len = 32;
                       stim.cfg.pilots_on = (n / 1000) % 2 == 0;
                       random_handover(random, stim, 200, mode_qpsk(mode));
                       stim.exchange = random.range(0, 99) == 0;
                       stim.reload = random.range(0, 149) == 0;
                       stim.flush = n > 0 && random.range(0, 2499) == 0;
                       if (!stim.valid) return;
                       source->fill(random, stim.beat, mode_dp(mode));
                       stim.beat.side.tag = static_cast<uint16_t>(n);
                     },
                     nullptr,
                     [](bool emitting, const std::vector<Cpe::Out>&, nsy_cmp::Random& random) {
                       return random_report(emitting, random, 0.6, 0.004);
                     }});
  }

  // window length written while beats flow, with reports, hand-overs and fades
  for (int round = 0; round < 2; ++round) {
    const Mode mode = round == 0 ? Mode::sp_bpsk : Mode::dp_qpsk;
    auto source = std::make_shared<SymbolSource>(mode_qpsk(mode), 0.4, 2.0 * M_PI * 1e-4, 25.0);
    auto length = std::make_shared<uint8_t>(64);
    cases.push_back({"win_change_" + std::to_string(round), mode, 480 + static_cast<uint64_t>(round), 3000, 0.3,
                     [source, mode, length](uint64_t n, nsy_cmp::Random& random, Stimulus& stim) {
                       if (random.range(0, 149) == 0) *length = static_cast<uint8_t>(random.range(0, 200));
                       stim.cfg.win_len = *length;
                       stim.cfg.pilots_on = true;
                       random_handover(random, stim, 150, mode_qpsk(mode));
                       if (!stim.valid) return;
                       source->fill(random, stim.beat, mode_dp(mode));
                       stim.beat.side.tag = static_cast<uint16_t>(n);
                       stim.beat.side.fade = random.range(0, 399) == 0;
                     },
                     nullptr,
                     [](bool emitting, const std::vector<Cpe::Out>&, nsy_cmp::Random& random) {
                       FsyCpeRef ref = random_report(emitting, random, 0.6, 0.0);
                       return ref;
                     }});
  }

  // a phase jump that the M-th power cannot see, corrected from the pilots
  struct Jump {
    std::string name;
    Mode mode;
    double radians;
  };
  for (const Jump& jump : {Jump{"pilot_jump_bpsk", Mode::sp_bpsk, M_PI}, Jump{"pilot_jump_qpsk", Mode::sp_qpsk, M_PI / 2},
                           Jump{"pilot_jump_qpsk_pi", Mode::sp_qpsk, M_PI},
                           Jump{"pilot_jump_dp", Mode::dp_qpsk, -M_PI / 2}}) {
    const bool qpsk = mode_qpsk(jump.mode);
    const bool dual = mode_dp(jump.mode);
    auto source = std::make_shared<SymbolSource>(qpsk, 0.4, 0.0, 12.0);
    const uint64_t at = 600;
    const double radians = jump.radians;
    cases.push_back({jump.name, jump.mode, 440, 1200, 0.2,
                     [source, at, radians, dual](uint64_t n, nsy_cmp::Random& random, Stimulus& stim) {
                       stim.cfg.win_len = 32;
                       stim.cfg.pilots_on = true;
                       if (!stim.valid) return;
                       if (n == at) source->jump(radians);
                       source->fill(random, stim.beat, dual, n % 2 == 0);
                       stim.beat.side.tag = static_cast<uint16_t>(n);
                     },
                     [at, qpsk, dual](const std::vector<Cpe::Out>& h) { return corrected(h, at, qpsk, dual); },
                     [qpsk](bool emitting, const std::vector<Cpe::Out>& history, nsy_cmp::Random&) {
                       return pilot_report(emitting, history, qpsk);
                     }});
  }

  for (const Case& test : cases) {
    std::vector<Cpe::Out> history;
    const Result result = run_case(test, history);
    const std::string label = "nsy_cpe " + test.name + " seed " + std::to_string(test.seed);
    tally.check(result.beats.empty(), label + " beats: " + result.beats);
    tally.check(result.status.empty(), label + " status: " + result.status);
    tally.check(result.causal.empty(), label + " causal estimate: " + result.causal);
    if (result.beats.empty()) std::printf("PASS %s, %zu output beats\n", label.c_str(), history.size());
    // the reload marks leave with their beats in DP modes and never in SP modes
    if (test.name.rfind("reload_random_", 0) == 0) {
      size_t marks = 0;
      for (const Cpe::Out& out : history) marks += out.reload ? 1 : 0;
      std::printf("     %s: %zu reload marks passed on\n", test.name.c_str(), marks);
      tally.check(mode_dp(test.mode) ? marks > 0 : marks == 0,
                  label + " reload marks passed on " + std::to_string(marks));
    }
    if (test.sanity) {
      const std::string sanity = test.sanity(history);
      tally.check(sanity.empty(), "nsy_cpe model " + test.name + ": " + sanity);
    }
  }
  return tally.finish();
}
