#include <cmath>
#include <cstdio>
#include <functional>
#include <memory>
#include <string>

#include "Vnsy_llr_cmp_wrap.h"
#include "nsy_cmp_util.h"
#include "nsy_model_beats.h"
#include "nsy_model_llr.h"
#include "nsy_tb_context.h"
#include "verilated.h"

using namespace nsy_model;

namespace {

int16_t clamp10(double v) {
  long r = std::lround(v);
  return static_cast<int16_t>(r > 511 ? 511 : (r < -512 ? -512 : r));
}

struct SourceConfig {
  Mode mode = Mode::sp_qpsk;
  uint32_t frame_len = 1024;
  bool pilots_on = false;
  uint16_t pilot_spacing = 64;
  double sigma = 60.0;
  unsigned perturb_one_in = 0;
  unsigned erase_one_in = 0;
  // a slip over the frame end on about one in this many beats that would straddle it
  unsigned end_slip_one_in = 0;
  // position of the first beat, in frame 5
  int64_t start_pos = 900;
  // coasts, one every coast_every beats, that catch up a lag drawn from coast_lag_min to
  // coast_lag_max symbols at up to 8 a beat, with every erase bit set, and a slip on
  // about one in coast_slip_one_in of their beats
  uint64_t coast_every = 0;
  unsigned coast_lag_min = 0;
  unsigned coast_lag_max = 0;
  unsigned coast_slip_one_in = 0;
};

// framed beats as nsy_fsy tags them, with position steps, slips, early ends and erasures
class TagSource {
 public:
  explicit TagSource(const SourceConfig& cfg) : cfg_(cfg), pos_(cfg.start_pos) {}

  // converter-beat tag of beat n, a stride that wraps within the longer cases
  static uint16_t tag_of(uint64_t n) { return static_cast<uint16_t>(n * 17); }

  void fill(nsy_cmp::Random& random, FrmBeat& out) {
    out = FrmBeat{};
    out.sym.side.tag = tag_of(filled_++);
    const bool qpsk = mode_qpsk(cfg_.mode);
    const bool dual = mode_dp(cfg_.mode);
    for (unsigned k = 0; k < SYM_PER_BEAT; ++k) {
      const double amp = qpsk ? 181.0 : 256.0;
      Cplx& x = out.sym.x[k];
      x.re = clamp10((random.bits(1) ? -amp : amp) + cfg_.sigma * random.normal());
      if (qpsk) x.im = clamp10((random.bits(1) ? -amp : amp) + cfg_.sigma * random.normal());
      if (dual) {
        Cplx& y = out.sym.y[k];
        y.re = clamp10((random.bits(1) ? -amp : amp) + cfg_.sigma * random.normal());
        if (qpsk) y.im = clamp10((random.bits(1) ? -amp : amp) + cfg_.sigma * random.normal());
      }
    }
    if (cfg_.erase_one_in && random.range(0, cfg_.erase_one_in - 1) == 0)
      out.sym.side.erase = static_cast<uint8_t>(random.bits(8));
    if (cfg_.erase_one_in && random.range(0, 4 * cfg_.erase_one_in - 1) == 0) out.sym.side.fade = true;

    // a coast starts with its lag and runs on for a few beats after the catch-up
    if (cfg_.coast_every && filled_ % cfg_.coast_every == cfg_.coast_every / 2) {
      lag_ = static_cast<unsigned>(random.range(cfg_.coast_lag_min, cfg_.coast_lag_max));
      coast_after_ = static_cast<unsigned>(random.range(0, 30));
      coasting_ = true;
    }
    unsigned catch_up = 0;
    if (coasting_) {
      out.sym.side.erase = 0xff;
      catch_up = lag_ < 8 ? lag_ : 8;
      lag_ -= catch_up;
      if (lag_ == 0 && coast_after_-- == 0) coasting_ = false;
      if (cfg_.coast_slip_one_in && random.range(0, cfg_.coast_slip_one_in - 1) == 0) {
        pos_ += 8;
        out.sym.side.slip = true;
        if (pos_ >= cfg_.frame_len) {
          pos_ -= cfg_.frame_len;
          ++frame_;
        }
      }
    }

    if (idle_ > 0) {
      --idle_;
      out.frm.fnum = frame_;
      if (idle_ == 0) {
        ++frame_;
        pos_ = 64 - static_cast<int64_t>(random.range(1, 7));
      }
      return;
    }

    // a slip that takes the tail of the frame and the start of the next, as nsy_fsy tags it
    if (cfg_.end_slip_one_in && pos_ < cfg_.frame_len && pos_ + 8 > cfg_.frame_len &&
        random.range(0, cfg_.end_slip_one_in - 1) == 0) {
      pos_ = pos_ + 8 - cfg_.frame_len;
      ++frame_;
      out.sym.side.slip = true;
    }

    // position perturbations as the flywheel makes them
    if (cfg_.perturb_one_in && random.range(0, cfg_.perturb_one_in - 1) == 0 && pos_ > 200 &&
        pos_ + 64 < cfg_.frame_len) {
      switch (random.range(0, 4)) {
        case 0:
          pos_ += 1;
          break;
        case 1:
          pos_ -= 1;
          break;
        case 2:
          pos_ += 8;
          out.sym.side.slip = true;
          break;
        case 3:
          pos_ += 24;
          break;
        default:
          idle_ = static_cast<unsigned>(random.range(3, 20));
          out.frm.fnum = frame_;
          return;
      }
    }
    out.frm.pos = static_cast<uint32_t>(pos_);
    out.frm.fnum = frame_;
    for (unsigned i = 0; i < SYM_PER_BEAT; ++i) {
      int64_t q = pos_ + i;
      if (q >= cfg_.frame_len) q -= cfg_.frame_len;
      out.frm.cls[i] = q < 64 ? SymClass::preamble
                              : (cfg_.pilots_on && (q - 64) % cfg_.pilot_spacing == 0 ? SymClass::pilot
                                                                                        : SymClass::payload);
    }
    pos_ += 8 + catch_up;
    if (pos_ >= cfg_.frame_len) {
      pos_ -= cfg_.frame_len;
      ++frame_;
    }
  }

 private:
  SourceConfig cfg_;
  int64_t pos_;
  uint32_t frame_ = 5;
  unsigned idle_ = 0;
  uint64_t filled_ = 0;
  bool coasting_ = false;
  unsigned lag_ = 0;
  unsigned coast_after_ = 0;
};

struct Case {
  std::string name;
  uint64_t seed;
  uint64_t beats;
  double gap;
  SourceConfig source;
  LlrCfg cfg;
  std::function<bool(uint64_t cycle, nsy_cmp::Random&)> ready;
  uint64_t flush_cycle = UINT64_MAX;
  // 1 when the flush must meet the frame's leftover, 0 when it must close a whole codeword
  int flush_meets_leftover = -1;
  bool expect_no_drop = false;
  bool expect_drop = false;
  // every frame whole from its preamble and a whole number of codewords
  bool expect_no_discard = false;
  uint64_t stall_from = UINT64_MAX;
  uint64_t stall_to = 0;
  // sup_llr_ctl.unlock for the cycle, given the beats accepted so far
  std::function<Fade(uint64_t produced, nsy_cmp::Random&)> unlock = nullptr;
};

std::string beat_text(const LlrBeat& beat) {
  return "start " + std::to_string(beat.cw_start) + " last " + std::to_string(beat.last) + " erasure " +
         std::to_string(beat.erasure) + " fnum " + std::to_string(beat.fnum);
}

// unlock windows that open, end, reopen and close at random, with edges up to 12 beats
// behind the next beat, as nsy_sup reports them after a dwell. The events draw from their
// own generator and the case stream takes one draw per cycle, so the gaps and the ready
// pattern of the case do not depend on the windows.
std::function<Fade(uint64_t, nsy_cmp::Random&)> random_windows(uint64_t seed) {
  return [window = Fade{}, own = nsy_cmp::Random(seed)](uint64_t produced, nsy_cmp::Random& random) mutable {
    if (random.range(0, 19) != 0) return window;
    const uint16_t recent =
        static_cast<uint16_t>(TagSource::tag_of(produced) - 17 * own.range(0, 12) + own.range(0, 16));
    if (!window.active) {
      window.active = true;
      window.ended = false;
      window.onset = recent;
    } else if (!window.ended) {
      window.ended = true;
      window.finish = recent;
    } else if (own.range(0, 1) == 0) {
      window.ended = false;
    } else {
      window.active = false;
      window.ended = false;
    }
    return window;
  };
}

struct Result {
  std::string stream;
  std::string counts;
  std::string snr;
  std::string fifo;
  std::string fifo_valid;
  std::string counters_by_edge;
  uint64_t delivered = 0;
  uint64_t drops = 0;
  uint64_t kept_in_stall = 0;
  uint16_t model_snr = 0;
  uint64_t flush_discarded = 0;
  uint64_t flush_closed = 0;
};

Result run_case(const Case& test) {
  auto context = nsy_tb::make_context();
  auto dut = std::make_unique<Vnsy_llr_cmp_wrap>(context.get());
  nsy_tb::check_initial_state(*dut, dut->fsy_llr_beat, "fsy_llr_beat");
  nsy_cmp::Random random(test.seed);
  TagSource source(test.source);
  Llr model;
  Result result;

  nsy_tb::power_on_reset(*dut);
  dut->ctl_flush = 0;
  to_port(Fade{}, dut->ctl_unlock);
  dut->fsy_llr_valid = 0;
  dut->m_axis_tready = 0;
  dut->eval();
  for (int i = 0; i < 4; ++i) {
    dut->clk = 1;
    dut->eval();
    dut->clk = 0;
    dut->eval();
  }
  dut->rst_n = 1;
  dut->cfg_mode = static_cast<uint8_t>(test.source.mode);
  dut->cfg_n_cw = test.cfg.n_cw;
  dut->cfg_noise_shift = test.cfg.noise_shift;
  dut->cfg_pilots_on = test.cfg.pilots_on;
  dut->cfg_pilot_spacing = test.cfg.pilot_spacing;
  dut->cfg_frame_len = test.cfg.frame_len;
  dut->eval();

  // the unit registers its mode and configuration, so they reach it one clock before the first beat
  dut->clk = 1;
  dut->eval();
  dut->clk = 0;
  dut->eval();

  uint64_t cycle = 0;
  uint64_t produced = 0;
  uint64_t skipped = 0;
  uint64_t drain = 0;
  bool held = false;
  LlrBeat held_beat;
  Codeword current;
  std::deque<uint64_t> commit_cycle;
  LlrFifo fifo;
  uint64_t model_drops = 0;
  std::vector<uint64_t> drops_after;
  std::vector<uint64_t> discards_after;
  std::vector<std::pair<uint32_t, uint32_t>> erased_after;
  std::vector<uint64_t> commits_after;
  std::deque<uint64_t> exact_ids;
  uint64_t predicted_drops = 0;
  FrmBeat beat;
  bool have_beat = false;
  bool flush_q = false;
  Fade unlock_q;
  const uint64_t drain_cycles = 4000;

  while (drain < drain_cycles) {
    const bool feeding = produced < test.beats;
    const bool valid = feeding && random.uniform() >= test.gap;
    const bool flush = cycle == test.flush_cycle;
    const bool ready = feeding ? test.ready(cycle, random) : true;
    if (!feeding) ++drain;
    if (valid && !have_beat) {
      source.fill(random, beat);
      have_beat = true;
    }
    const Fade unlock = test.unlock ? test.unlock(produced, random) : Fade{};
    dut->ctl_flush = flush;
    to_port(unlock, dut->ctl_unlock);
    dut->fsy_llr_valid = valid;
    to_port(beat, dut->fsy_llr_beat);
    dut->m_axis_tready = ready;
    dut->eval();

    // output side, taken at the coming edge
    LlrBeat seen;
    for (unsigned i = 0; i < LLR_PER_BEAT; ++i) {
      const unsigned bit = 6 * i;
      uint32_t raw = 0;
      for (unsigned k = 0; k < 6; ++k) raw |= ((dut->m_axis_tdata[(bit + k) / 32] >> ((bit + k) % 32)) & 1u) << k;
      seen.llr[i] = static_cast<int8_t>(sign_extend(raw, 6));
    }
    seen.cw_start = dut->m_axis_tuser & 1;
    seen.erasure = (dut->m_axis_tuser >> 1) & 1;
    seen.fnum = static_cast<uint32_t>(dut->m_axis_tuser >> 2);
    seen.last = dut->m_axis_tlast;
    // cw_count moves on the commit edge, drop_count and discard_count two edges after placement
    // the erased counts change on the edge after placement, as discard_count does
    if (result.counters_by_edge.empty() && cycle >= 3 &&
        (dut->sts_erased_symbol_count != erased_after[cycle - 2].first ||
         dut->sts_erased_frame_count != erased_after[cycle - 2].second))
      result.counters_by_edge = "cycle " + std::to_string(cycle) + ": erased symbol/frame counts " +
                                std::to_string(dut->sts_erased_symbol_count) + "/" +
                                std::to_string(dut->sts_erased_frame_count) + ", expected " +
                                std::to_string(erased_after[cycle - 2].first) + "/" +
                                std::to_string(erased_after[cycle - 2].second);
    if (result.counters_by_edge.empty() && cycle >= 3) {
      const uint64_t want_drops = drops_after[cycle - 2];
      const uint64_t want_discards = discards_after[cycle - 2];
      const uint64_t want_commits = commits_after[cycle - 1];
      if (dut->sts_drop_count != want_drops || dut->sts_discard_count != want_discards ||
          dut->sts_cw_count != want_commits)
        result.counters_by_edge = "cycle " + std::to_string(cycle) + ": drop/discard/cw counts " +
                                  std::to_string(dut->sts_drop_count) + "/" + std::to_string(dut->sts_discard_count) +
                                  "/" + std::to_string(dut->sts_cw_count) + ", expected " +
                                  std::to_string(want_drops) + "/" + std::to_string(want_discards) + "/" +
                                  std::to_string(want_commits);
    }
    if (result.fifo_valid.empty() && static_cast<bool>(dut->m_axis_tvalid) != fifo.valid())
      result.fifo_valid = "cycle " + std::to_string(cycle) + ": m_axis_tvalid " +
                          std::to_string(dut->m_axis_tvalid) + ", the FIFO model gives " +
                          std::to_string(fifo.valid());
    if (result.stream.empty() && held && (!dut->m_axis_tvalid || !(seen == held_beat)))
      result.stream = "cycle " + std::to_string(cycle) + ": beat changed or withdrawn while stalled";
    held = dut->m_axis_tvalid && !ready;
    held_beat = seen;
    if (result.stream.empty() && dut->m_axis_tvalid && ready) {
      if (current.empty() != seen.cw_start) {
        result.stream = "cycle " + std::to_string(cycle) + ": codeword start flag out of place, " + beat_text(seen);
      }
      current.push_back(seen);
      if (seen.last && result.stream.empty()) {
        // whole codewords may be missing, the rest must follow the reference in order
        std::deque<Codeword>& reference = model.codewords();
        uint64_t skip = 0;
        while (skip < reference.size() && !(reference[skip] == current)) ++skip;
        // codewords wholly erased within one frame are equal, so among equal ones the one
        // that the FIFO model expects is taken
        while (!exact_ids.empty() && fifo.dropped(exact_ids.front())) {
          exact_ids.pop_front();
          ++predicted_drops;
        }
        if (skip < reference.size() && !exact_ids.empty()) {
          for (uint64_t k = skip + 1; k < reference.size(); ++k) {
            if (model.codeword_ids()[k] != exact_ids.front()) continue;
            if (reference[k] == current) skip = k;
            break;
          }
        }
        if (skip == reference.size()) {
          std::string detail = "no match";
          if (!reference.empty()) {
            const Codeword& want = reference.front();
            detail = "length " + std::to_string(current.size()) + " expected " + std::to_string(want.size());
            for (size_t b = 0; b < std::min(want.size(), current.size()); ++b) {
              const std::string diff = first_diff(want[b], current[b]);
              if (!diff.empty()) {
                detail = "beat " + std::to_string(b) + " " + diff;
                break;
              }
            }
          }
          result.stream = "cycle " + std::to_string(cycle) + ": delivered codeword " +
                          std::to_string(result.delivered) + " matches no pending reference codeword (" +
                          std::to_string(reference.size()) + " pending), against the oldest: " + detail;
        } else {
          skipped += skip;

          // the FIFO model names the codewords a stall drops
          const uint64_t matched = model.codeword_ids()[skip];
          while (!exact_ids.empty() && fifo.dropped(exact_ids.front())) {
            exact_ids.pop_front();
            ++predicted_drops;
          }
          if (result.fifo.empty() && (exact_ids.empty() || exact_ids.front() != matched))
            result.fifo = "cycle " + std::to_string(cycle) + ": delivered codeword " + std::to_string(matched) +
                          " (counted from reset), the FIFO model expects codeword " +
                          (exact_ids.empty() ? std::string("none") : std::to_string(exact_ids.front()));
          while (!exact_ids.empty() && exact_ids.front() <= matched) exact_ids.pop_front();
          if (commit_cycle[skip] >= test.stall_from && commit_cycle[skip] <= test.stall_to) ++result.kept_in_stall;
          for (uint64_t i = 0; i <= skip; ++i) {
            reference.pop_front();
            commit_cycle.pop_front();
            model.codeword_ids().pop_front();
          }
          ++result.delivered;
        }
        current.clear();
      }
    }

    // nsy_llr registers flush and erase at its input, so they act one clock after the port
    const size_t before = model.codewords().size();
    bool placed = false;
    if (flush_q) {
      LlrCfg cfg = test.cfg;
      const uint32_t discarded = model.discard_count();
      const uint64_t committed = model.committed();
      model.flush(cfg);
      result.flush_discarded += model.discard_count() - discarded;
      result.flush_closed += model.committed() - committed;
      placed = true;
    }
    if (valid && !flush_q) {
      model.step(beat, test.source.mode, test.cfg, unlock_q);
      placed = true;
      have_beat = false;
      ++produced;
    }
    fifo.cycle(placed ? &model.events() : nullptr, ready);
    if (placed)
      for (const LlrEvents::Last& last : model.events().last) model_drops += fifo.dropped(last.cw);
    drops_after.push_back(model_drops);
    discards_after.push_back(model.discard_count());
    erased_after.push_back({model.erased_symbol_count(), model.erased_frame_count()});
    commits_after.push_back(fifo.commits());
    for (size_t i = before; i < model.codewords().size(); ++i) exact_ids.push_back(model.codeword_ids()[i]);
    while (commit_cycle.size() < model.codewords().size()) commit_cycle.push_back(cycle);

    dut->clk = 1;
    dut->eval();
    context->timeInc(1);

    // the SNR of the gain that applies to the beat just accepted
    if (result.snr.empty() && valid && !flush_q && (dut->llr_eq_snr != model.snr() || dut->sts_snr != model.snr()))
      result.snr = "cycle " + std::to_string(cycle) + ": llr_eq_snr " + std::to_string(dut->llr_eq_snr) +
                   ", sts.snr " + std::to_string(dut->sts_snr) + ", expected " + std::to_string(model.snr());
    dut->clk = 0;
    dut->eval();
    context->timeInc(1);
    flush_q = flush;
    unlock_q = unlock;
    ++cycle;
  }

  for (uint64_t id : exact_ids) predicted_drops += fifo.dropped(id);
  if (result.fifo.empty() && predicted_drops != dut->sts_drop_count)
    result.fifo = "the FIFO model drops " + std::to_string(predicted_drops) + " codewords, drop_count is " +
                  std::to_string(dut->sts_drop_count);
  const uint64_t pending = model.codewords().size();
  result.drops = skipped + pending;
  std::string counts;
  if (!current.empty()) counts += " a partial codeword of " + std::to_string(current.size()) + " beats was left;";

  // a leftover cut at a normal frame end counts as discarded even when it was dropped
  if (dut->sts_drop_count != result.drops)
    counts += " drop_count " + std::to_string(dut->sts_drop_count) + " but " + std::to_string(result.drops) +
              " codewords missing (" + std::to_string(pending) + " never delivered);";
  if (dut->sts_erased_symbol_count != model.erased_symbol_count() ||
      dut->sts_erased_frame_count != model.erased_frame_count())
    counts += " erased symbol/frame counts " + std::to_string(dut->sts_erased_symbol_count) + "/" +
              std::to_string(dut->sts_erased_frame_count) + " expected " + std::to_string(model.erased_symbol_count()) +
              "/" + std::to_string(model.erased_frame_count()) + ";";
  if (dut->sts_discard_count != model.discard_count())
    counts += " discard_count " + std::to_string(dut->sts_discard_count) + " expected " +
              std::to_string(model.discard_count()) + ";";
  if (dut->sts_cw_count != result.delivered)
    counts += " cw_count " + std::to_string(dut->sts_cw_count) + " but " + std::to_string(result.delivered) +
              " delivered;";
  if (dut->llr_eq_snr != model.snr() || dut->sts_snr != model.snr())
    counts += " snr " + std::to_string(dut->llr_eq_snr) + "/" + std::to_string(dut->sts_snr) + " expected " +
              std::to_string(model.snr()) + ";";
  if (test.expect_no_drop && result.drops != 0) counts += " drops with tready high;";
  if (test.expect_no_discard && dut->sts_discard_count != 0)
    counts += " discard_count " + std::to_string(dut->sts_discard_count) + " with whole codewords in every frame;";
  if (test.expect_drop && result.drops == 0) counts += " no drop in a stall longer than the FIFO;";
  if (model.committed() == 0) counts += " the reference committed no codeword;";

  // a stall keeps what the FIFO holds, 16,384 LLRs, give or take the codeword in flight
  if (test.stall_from != UINT64_MAX) {
    const uint64_t capacity = 16384 / test.cfg.n_cw;
    if (result.kept_in_stall + 1 < capacity || result.kept_in_stall > capacity + 1)
      counts += " " + std::to_string(result.kept_in_stall) + " codewords committed during the stall were delivered, " +
                "the FIFO holds " + std::to_string(capacity) + ";";
  }
  result.counts = counts;
  result.model_snr = model.snr();
  dut->final();
  return result;
}

}  // namespace

int main(int argc, char** argv) {
  nsy_tb::keep_arguments(argc, argv);
  nsy_cmp::Tally tally;
  std::vector<Case> cases;

  {
    Case c{"ncw16384_dp_qpsk_ready", 601, 12500, 0.0, {}, {}, nullptr};
    c.source.mode = Mode::dp_qpsk;
    c.source.frame_len = 32768;
    c.cfg.n_cw = 16384;
    c.ready = [](uint64_t, nsy_cmp::Random&) { return true; };
    c.expect_no_drop = true;
    cases.push_back(c);
  }
  // every mode with short codewords, position steps, slips, early ends and erasures
  for (unsigned round = 0; round < 4; ++round) {
    static const uint16_t lengths[4] = {64, 32, 160, 512};
    Case c{"random_backpressure_" + std::to_string(round), 602 + 10 * round, 9000, 0.2, {}, {}, nullptr};
    c.source.mode = static_cast<Mode>((round + 1) % 4);
    c.source.frame_len = 1027 + 500 * round;
    c.source.pilots_on = round != 2;
    c.source.pilot_spacing = static_cast<uint16_t>(100 + 300 * round);
    c.source.perturb_one_in = 40;
    c.source.erase_one_in = 30;
    c.cfg.n_cw = lengths[round];
    c.cfg.noise_shift = static_cast<uint8_t>(4 + round);
    c.cfg.pilots_on = c.source.pilots_on;
    c.cfg.pilot_spacing = c.source.pilot_spacing;
    const double ready_share = 0.25 + 0.1 * round;
    c.ready = [ready_share](uint64_t, nsy_cmp::Random& random) { return random.uniform() < ready_share; };
    c.unlock = random_windows(c.seed ^ 0x77);
    cases.push_back(c);
  }
  // slips over the frame end, SP-BPSK with F = 1,024 and SP-QPSK with F = 1,027 and pilots
  for (unsigned round = 0; round < 2; ++round) {
    Case c{"end_slip_" + std::to_string(round), 606 + round, 4000, 0.1, {}, {}, nullptr};
    c.source.mode = round == 0 ? Mode::sp_bpsk : Mode::sp_qpsk;
    c.source.frame_len = round == 0 ? 1024 : 1027;
    c.source.pilots_on = round == 1;
    c.source.pilot_spacing = 16;
    c.source.end_slip_one_in = 2;
    c.cfg.n_cw = round == 0 ? 960 : 64;
    c.cfg.pilots_on = c.source.pilots_on;
    c.cfg.pilot_spacing = c.source.pilot_spacing;
    c.ready = [](uint64_t, nsy_cmp::Random&) { return true; };
    c.expect_no_drop = true;
    cases.push_back(c);
  }
  // an unlock window over the start, and one over 15 beats of the third frame that comes
  // 5 beats late and ends 3 beats late
  {
    Case c{"unlock_window", 605, 3000, 0.1, {}, {}, nullptr};
    c.source.mode = Mode::sp_bpsk;
    c.source.frame_len = 1024;
    c.cfg.n_cw = 256;
    c.ready = [](uint64_t, nsy_cmp::Random&) { return true; };
    c.unlock = [](uint64_t produced, nsy_cmp::Random&) {
      Fade window;
      if (produced < 19) {
        window.active = true;
        window.ended = produced >= 16;
        window.finish = TagSource::tag_of(16);
      } else if (produced >= 155 && produced < 200) {
        window.active = true;
        window.onset = TagSource::tag_of(150);
        window.ended = produced >= 168;
        window.finish = TagSource::tag_of(165);
      }
      return window;
    };
    c.expect_no_drop = true;
    cases.push_back(c);
  }
  {
    Case c{"stall_longer_than_fifo", 603, 9000, 0.0, {}, {}, nullptr};
    c.source.mode = Mode::sp_qpsk;
    c.source.frame_len = 4096;
    c.cfg.n_cw = 1024;
    c.cfg.noise_shift = 6;
    c.ready = [](uint64_t cycle, nsy_cmp::Random&) { return cycle < 1500 || cycle > 5500; };
    c.expect_drop = true;
    c.stall_from = 1500;
    c.stall_to = 5500;
    cases.push_back(c);
  }
  {
    Case c{"flush_in_codeword", 604, 5000, 0.1, {}, {}, nullptr};
    c.source.mode = Mode::dp_bpsk;
    c.source.frame_len = 4096;
    c.source.perturb_one_in = 200;
    c.cfg.n_cw = 2048;
    c.ready = [](uint64_t, nsy_cmp::Random& random) { return random.uniform() < 0.9; };
    c.flush_cycle = 2345;
    cases.push_back(c);
  }

  {
    // a flush while the FIFO is full and the output stalled, with early ends and skips
    Case c{"flush_while_stalled", 606, 6000, 0.1, {}, {}, nullptr};
    c.source.mode = Mode::dp_qpsk;
    c.source.frame_len = 3000;
    c.source.perturb_one_in = 60;
    c.source.erase_one_in = 40;
    c.cfg.n_cw = 256;
    c.ready = [](uint64_t cycle, nsy_cmp::Random& random) {
      return (cycle < 2000 || cycle > 3200) && random.uniform() < 0.8;
    };
    c.flush_cycle = 2600;
    c.expect_drop = true;
    cases.push_back(c);
  }
  {
    // shift 15 leaves e at 0, so every LLR is a hard decision of full weight
    Case c{"hard_decisions", 605, 3000, 0.3, {}, {}, nullptr};
    c.source.mode = Mode::dp_bpsk;
    c.source.frame_len = 1500;
    c.source.sigma = 30.0;
    c.source.erase_one_in = 50;
    c.cfg.n_cw = 512;
    c.cfg.noise_shift = 15;
    c.ready = [](uint64_t, nsy_cmp::Random& random) { return random.uniform() < 0.7; };
    cases.push_back(c);
  }

  // SP-BPSK, F = 1,088 and pilots at 64 give K = 1,008. The first whole frame starts at
  // beat 24, and a flush in cycle 147 falls in its fourth codeword of 256, the leftover,
  // and one in cycle 114 in its third.
  for (unsigned round = 0; round < 2; ++round) {
    Case c{round == 0 ? "flush_in_leftover_pilots" : "flush_in_codeword_pilots", 607 + round, 1000, 0.0, {}, {},
           nullptr};
    c.source.mode = Mode::sp_bpsk;
    c.source.frame_len = 1088;
    c.source.pilots_on = true;
    c.source.pilot_spacing = 64;
    c.cfg.n_cw = 256;
    c.cfg.pilots_on = true;
    c.cfg.pilot_spacing = 64;
    c.ready = [](uint64_t, nsy_cmp::Random&) { return true; };
    c.flush_cycle = round == 0 ? 147 : 114;
    c.flush_meets_leftover = round == 0 ? 1 : 0;
    c.expect_no_drop = true;
    cases.push_back(c);
  }

  // coast catch-ups in DP-QPSK with tready high, at 0.69 beats per clock (2.5 GBaud) with lags
  // up to that of a restart, and at one beat per clock with slips on the catch-up beats
  {
    Case c{"coast_catch_up_dp_qpsk", 609, 6000, 0.31, {}, {}, nullptr};
    c.source.mode = Mode::dp_qpsk;
    c.source.frame_len = 1536;
    c.source.coast_every = 1500;
    c.source.coast_lag_min = 1500;
    c.source.coast_lag_max = 2500;
    c.cfg.n_cw = 512;
    c.ready = [](uint64_t, nsy_cmp::Random&) { return true; };
    c.expect_no_drop = true;
    cases.push_back(c);
  }
  {
    Case c{"coast_catch_up_full_rate", 610, 3000, 0.0, {}, {}, nullptr};
    c.source.mode = Mode::dp_qpsk;
    c.source.frame_len = 1100;
    c.source.pilots_on = true;
    c.source.pilot_spacing = 32;
    c.source.coast_every = 2400;
    c.source.coast_lag_min = 2000;
    c.source.coast_lag_max = 2600;
    c.source.coast_slip_one_in = 5;
    c.cfg.n_cw = 256;
    c.cfg.pilots_on = true;
    c.cfg.pilot_spacing = 32;
    c.ready = [](uint64_t, nsy_cmp::Random&) { return true; };
    c.expect_no_drop = true;
    cases.push_back(c);
  }
  // coasts over frame ends, the payload a whole number of codewords
  for (unsigned round = 0; round < 2; ++round) {
    Case c{"coast_frame_ends_" + std::to_string(round), 611 + round, 8000, 0.1, {}, {}, nullptr};
    c.source.mode = round == 0 ? Mode::sp_bpsk : Mode::sp_qpsk;
    c.source.frame_len = round == 0 ? 1024 : 1088;
    c.source.pilots_on = round == 1;
    c.source.pilot_spacing = 64;
    c.source.start_pos = 56;
    c.source.coast_every = 900;
    c.source.coast_lag_min = 1000;
    c.source.coast_lag_max = 6000;
    c.cfg.n_cw = round == 0 ? 192 : 224;
    c.cfg.pilots_on = c.source.pilots_on;
    c.cfg.pilot_spacing = c.source.pilot_spacing;
    c.ready = [](uint64_t, nsy_cmp::Random&) { return true; };
    c.expect_no_drop = true;
    c.expect_no_discard = true;
    cases.push_back(c);
  }

  // the unit takes the frame length of the tagged source, as nsy_fsy would
  for (Case& test : cases) test.cfg.frame_len = test.source.frame_len;
  for (const Case& test : cases) {
    const Result result = run_case(test);
    const std::string label = "nsy_llr " + test.name + " seed " + std::to_string(test.seed);
    tally.check(result.stream.empty(), label + " stream: " + result.stream);
    tally.check(result.counts.empty(), label + " counters:" + result.counts);
    tally.check(result.snr.empty(), label + " snr: " + result.snr);
    tally.check(result.fifo_valid.empty(), label + " FIFO cycle model, output timing: " + result.fifo_valid);
    tally.check(result.fifo.empty(), label + " FIFO cycle model, dropped codewords: " + result.fifo);
    tally.check(result.counters_by_edge.empty(), label + " FIFO cycle model, counters: " + result.counters_by_edge);
    if (test.flush_meets_leftover == 1)
      tally.check(result.flush_discarded > 0 && result.flush_closed == 0,
                  label + " flush: the model did not discard a leftover (discarded " +
                      std::to_string(result.flush_discarded) + ", closed " + std::to_string(result.flush_closed) + ")");
    if (test.flush_meets_leftover == 0)
      tally.check(result.flush_discarded == 0 && result.flush_closed == 1,
                  label + " flush: the model did not close a codeword (discarded " +
                      std::to_string(result.flush_discarded) + ", closed " + std::to_string(result.flush_closed) + ")");
    if (test.source.sigma > 0.0) {
      // the estimate against the stimulus, A^2 / sigma^2 with 8 fraction bits
      const double amp = mode_qpsk(test.source.mode) ? 181.0 : 256.0;
      const double want = amp * amp / (test.source.sigma * test.source.sigma) * 256.0;
      tally.check(std::fabs(result.model_snr / want - 1.0) < 0.15,
                  "nsy_llr model " + test.name + ": snr " + std::to_string(result.model_snr) + ", stimulus gives " +
                      std::to_string(want));
    }
    std::printf("%s: %llu codewords delivered, %llu dropped\n", label.c_str(),
                static_cast<unsigned long long>(result.delivered), static_cast<unsigned long long>(result.drops));
    if (test.stall_from != UINT64_MAX)
      std::printf("%s: %llu codewords committed during the stall were delivered\n", label.c_str(),
                  static_cast<unsigned long long>(result.kept_in_stall));
  }
  return tally.finish();
}
