#include <algorithm>
#include <array>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <functional>
#include <memory>
#include <string>

#include "Vnsy_fsy_cmp_wrap.h"
#include "nsy_cmp_util.h"
#include "nsy_model_beats.h"
#include "nsy_model_fsy.h"
#include "nsy_tb_context.h"
#include "nsy_tx.h"
#include "verilated.h"

using namespace nsy_model;

namespace {

int16_t clamp10(double v) {
  long r = std::lround(v);
  return static_cast<int16_t>(r > 511 ? 511 : (r < -512 ? -512 : r));
}

struct SourceConfig {
  Mode mode = Mode::sp_bpsk;
  uint32_t frame_len = 1024;
  bool pilots_on = false;
  uint16_t pilot_spacing = 64;
  double sigma = 40.0;
  unsigned quadrant = 0;
  bool swap = false;
  unsigned y_delay = 0;
  unsigned x_delay = 0;
  uint64_t skip = 0;
  uint64_t signal_until = UINT64_MAX;
  uint64_t signal_back = UINT64_MAX;
  unsigned slip_one_in = 0;
  // no drop starts within 128 symbols of a preamble, as the slip gate defers them
  bool slip_clear_of_preamble = false;
  uint64_t fade_from = UINT64_MAX;
  uint64_t fade_to = 0;
  int shift_in_fade = 0;
  // quarter turns added to the rotation from this beat on, as nsy_cpe resolving after a fade
  uint64_t turn_from = UINT64_MAX;
  unsigned turn_by = 0;
  // both rows on one polarization from pair_from until the Y row reload: stream X symbols on
  // Y (same_on_y) or stream Y symbols on X (same_on_x)
  bool same_on_y = false;
  bool same_on_x = false;
  uint64_t pair_from = 0;
  // the rows of nsy_eq after the channel, with the swap and delays of the applied map requests,
  // and the preamble of transmitted Y replaced by random symbols in the transmitted frames
  // b_absent_from to b_absent_to - 1
  bool eq_rows = false;
  uint32_t b_absent_from = 0;
  uint32_t b_absent_to = 0;
  // the channel delay of the Y row becomes y_delay_later from this beat on, eq_rows only
  uint64_t y_delay_from = UINT64_MAX;
  unsigned y_delay_later = 0;
  // symbol 0 of every beat on sample 0 of its converter beat, as the gap measure of a kept
  // restart reads it, instead of sample index and mu drawn from the beat number
  bool timed_side = false;
  // with a rate, the sideband carries the time of symbol 0 at coast_rate and coast_shift
  uint32_t rate = 0;
  unsigned shift = 0;
};

// transmitted frames as received symbols, with the frame position of every stream X symbol
class FrameSource {
 public:
  explicit FrameSource(const SourceConfig& cfg) : cfg_(cfg), tx_(make_tx(cfg)) {
    for (uint64_t k = 0; k < cfg.skip; ++k) next_symbol();
  }

  // beats lost ahead of the unit in a restart: their symbols pass and their tags count
  void lose(uint64_t beats, int64_t tag_error) {
    for (uint64_t k = 0; k < 8 * beats; ++k) truth_.push_back(next_symbol());
    lost_ += beats + static_cast<uint64_t>(tag_error);
  }

  void fill(nsy_cmp::Random& random, uint64_t beat, SymBeat& out) {
    out = SymBeat{};
    out.side.tag = static_cast<uint16_t>(beat + lost_);
    out.side.didx = static_cast<uint8_t>(beat * 3);
    out.side.sidx = cfg_.timed_side ? 0 : static_cast<uint8_t>(beat % 16);
    out.side.mu = cfg_.timed_side ? 0 : static_cast<uint16_t>(beat * 4099);
    if (cfg_.rate) {
      // converter samples x 16, taken down to the resolution of the sample index
      const unsigned __int128 scaled = static_cast<unsigned __int128>(sent_) << 36;
      const uint64_t time = static_cast<uint64_t>(scaled / cfg_.rate) + (lost_ << 8);
      const uint32_t within = static_cast<uint32_t>(time & 0xff) >> cfg_.shift;
      out.side.tag = static_cast<uint16_t>(time >> 8);
      out.side.sidx = static_cast<uint8_t>(within >> 4);
      out.side.mu = static_cast<uint16_t>((within & 15) << 12);
    }
    const uint32_t next_pos = truth_.empty() ? 0u : (truth_.back().pos + 1) % cfg_.frame_len;
    const bool near_preamble = next_pos < 128 || next_pos >= cfg_.frame_len - 128;
    if (cfg_.slip_one_in && beat > 200 && random.range(0, cfg_.slip_one_in - 1) == 0 &&
        !(cfg_.slip_clear_of_preamble && near_preamble)) {
      bool pilot = false;
      for (int k = 0; k < 8; ++k) pilot |= next_symbol().cls == nsy_env::SymClass::Pilot;
      out.side.slip = true;
      ++slips_;
      pilot_slips_ += pilot;
    }
    const bool signal = beat < cfg_.signal_until || beat >= cfg_.signal_back;
    const bool faded = beat >= cfg_.fade_from && beat < cfg_.fade_to;
    out.side.fade = faded;

    // timing moves by one symbol inside the fade
    if (faded && beat == cfg_.fade_from + 1) {
      if (cfg_.shift_in_fade > 0) next_symbol();
      if (cfg_.shift_in_fade < 0) repeat_ = true;
    }
    const bool dual = mode_dp(cfg_.mode);
    for (unsigned k = 0; k < SYM_PER_BEAT; ++k) {
      const nsy_env::TxSymbol sym = repeat_ ? truth_.back() : next_symbol();
      repeat_ = false;
      truth_.push_back(sym);
      const bool swap = cfg_.swap != exchanged_;
      const bool pair = beat >= cfg_.pair_from && !reloaded_;
      std::complex<double> x = (pair && cfg_.same_on_x) ? sym.y : (swap ? sym.y : sym.x);
      std::complex<double> y = (pair && cfg_.same_on_y) ? sym.x : (swap ? sym.x : sym.y);
      delay_.push_back(y);
      y = delay_.size() > cfg_.y_delay ? delay_.front() : std::complex<double>(0.0, 0.0);
      if (delay_.size() > cfg_.y_delay) delay_.pop_front();
      delay_x_.push_back(x);
      x = delay_x_.size() > cfg_.x_delay ? delay_x_.front() : std::complex<double>(0.0, 0.0);
      if (delay_x_.size() > cfg_.x_delay) delay_x_.pop_front();

      // rows of nsy_eq, and pattern B removed from transmitted Y
      if (cfg_.eq_rows && beat == cfg_.y_delay_from && k == 0) cfg_.y_delay = cfg_.y_delay_later;
      if (cfg_.eq_rows) {
        std::complex<double> sent_y = sym.y;
        if (sym.cls == nsy_env::SymClass::Preamble && sym.frame >= cfg_.b_absent_from &&
            sym.frame < cfg_.b_absent_to) {
          const bool qpsk = mode_qpsk(cfg_.mode);
          const double scale = qpsk ? M_SQRT1_2 : 1.0;
          const double re = random.uniform() < 0.5 ? -scale : scale;
          const double im = qpsk ? (random.uniform() < 0.5 ? -scale : scale) : 0.0;
          sent_y = std::complex<double>(re, im);
        }
        rows_[0].push_back((pair && cfg_.same_on_x) ? sent_y : (cfg_.swap ? sent_y : sym.x));
        rows_[1].push_back((pair && cfg_.same_on_y) ? sym.x : (cfg_.swap ? sym.x : sent_y));
        x = row_tap(eq_swap_ ? 1 : 0, eq_delay_x_);
        y = row_tap(eq_swap_ ? 0 : 1, eq_delay_y_);
      }
      const unsigned quadrant = cfg_.quadrant + (beat >= cfg_.turn_from ? cfg_.turn_by : 0u);
      const std::complex<double> turn = std::pow(std::complex<double>(0.0, 1.0), quadrant);
      x *= 256.0 * turn;
      y *= 256.0 * turn;
      if (!signal) x = y = 0.0;
      out.x[k].re = clamp10(x.real() + cfg_.sigma * random.normal());
      out.x[k].im = clamp10(x.imag() + cfg_.sigma * random.normal());
      if (dual) {
        out.y[k].re = clamp10(y.real() + cfg_.sigma * random.normal());
        out.y[k].im = clamp10(y.imag() + cfg_.sigma * random.normal());
      }
    }
  }

  const nsy_env::TxSymbol& truth(uint64_t g) const { return truth_[g]; }
  // beats filled or lost so far, the index of the next beat in the truth
  uint64_t filled() const { return truth_.size() / SYM_PER_BEAT; }
  // the streams change places from the next beat filled, as nsy_eq applies a map
  void exchange() { exchanged_ = !exchanged_; }
  // The Y row reloaded orthogonal to the X row from the next beat filled, so the rows carry
  // the polarization of the pair on X and the other one on Y.
  void reload() {
    reloaded_ = true;
    cfg_.swap = cfg_.same_on_x;
  }
  // a map request applied by nsy_eq from the next beat filled, true when the streams change places
  bool apply_map(const EqMap& map) {
    const bool exchange = map.swap != eq_swap_;
    eq_swap_ = map.swap;
    eq_delay_x_ = map.delay_x;
    eq_delay_y_ = map.delay_y;
    return exchange;
  }
  // symbols by which transmitted X reaches the unit late, through the channel and the rows
  unsigned a_delay() const {
    const unsigned row = cfg_.swap ? 1 : 0;
    const unsigned channel = row == 0 ? cfg_.x_delay : cfg_.y_delay;
    if (!cfg_.eq_rows) return channel;
    return channel + ((eq_swap_ ? 1u : 0u) == row ? eq_delay_x_ : eq_delay_y_);
  }
  unsigned slips() const { return slips_; }
  unsigned pilot_slips() const { return pilot_slips_; }

 private:
  std::complex<double> row_tap(unsigned row, unsigned eq_delay) const {
    const size_t delay = (row == 0 ? cfg_.x_delay : cfg_.y_delay) + eq_delay;
    const std::vector<std::complex<double>>& history = rows_[row];
    return history.size() > delay ? history[history.size() - 1 - delay] : std::complex<double>(0.0, 0.0);
  }

  static nsy_env::Transmitter make_tx(const SourceConfig& cfg) {
    nsy_env::TxConfig tx;
    tx.mode = static_cast<nsy_env::Mode>(static_cast<unsigned>(cfg.mode));
    tx.frame_len = cfg.frame_len;
    tx.pilots_on = cfg.pilots_on;
    tx.pilot_spacing = cfg.pilot_spacing;
    tx.payload_seed = 77;
    return nsy_env::Transmitter(tx);
  }

  nsy_env::TxSymbol next_symbol() {
    ++sent_;
    return tx_.next();
  }

  SourceConfig cfg_;
  nsy_env::Transmitter tx_;
  uint64_t sent_ = 0;
  std::deque<std::complex<double>> delay_;
  std::deque<std::complex<double>> delay_x_;
  std::vector<nsy_env::TxSymbol> truth_;
  bool repeat_ = false;
  uint64_t lost_ = 0;
  bool exchanged_ = false;
  bool reloaded_ = false;
  std::array<std::vector<std::complex<double>>, 2> rows_;
  bool eq_swap_ = false;
  unsigned eq_delay_x_ = 0;
  unsigned eq_delay_y_ = 0;
  unsigned slips_ = 0;
  unsigned pilot_slips_ = 0;
};

struct Case {
  std::string name;
  uint64_t seed;
  uint64_t beats;
  double gap;
  SourceConfig source;
  FsyCfg cfg;
  uint64_t flush_at = UINT64_MAX;
  // a flush with keep, after which this many beats are lost ahead of the unit; tags count 8
  // symbols each, and frame numbers must follow the transmitted frames throughout
  bool keep = false;
  uint64_t lost_beats = 0;
  // further kept flushes every this many beats after flush_at, up to flush_count in all
  uint64_t keep_every = 0;
  unsigned flush_count = 1;
  // extra converter beats in the tags of the lost beats, a count error of 8 symbols each
  int64_t tag_error = 0;
  bool want_renumbered = false;
  unsigned hold_one_in = 0;
  Fade fade;
  FsyState want_final = FsyState::lock;
  unsigned want_quadrant = 0;
  bool want_hold = false;
  bool want_reports = false;
  bool want_boundary = false;
  bool want_zone = true;
  // every report with the transmitted sign, and at least this many drops over a pilot
  unsigned want_pilot_slips = 0;
  // run only when NSY_CMP_CASE names it, by its own target
  bool on_request = false;
  // beats from the map request to the beat that nsy_eq marks, 0 leaves the source as it is
  unsigned eq_lead = 0;
  // every framed payload symbol of the unit on both streams carries the transmitted signs
  bool want_streams = false;
  // realign marks expected from the model, -1 when any number will do
  int want_realigns = -1;
  // beats from the rise of the degenerate report to the Y row reload of the source, 0 for none
  unsigned reload_lead = 0;
  // rises of the degenerate report expected from the model, -1 when any number will do
  int want_degenerate = -1;
  // every erase bit of the input beats set until the first hand-over applies, as nsy_cpe
  // erases its streams while unresolved; the stream check then skips erased lanes
  bool erase_until_resolved = false;
  // hand-overs and map requests expected from the model, -1 when any number will do
  int want_handovers = -1;
  int want_maps = -1;
  // the last map request expected from the channel, checked when want_maps is above 0
  EqMap want_map;
  // a Y row reload mark on this beat with the streams left as they are, as the detector of
  // nsy_eq raises one without a degenerate report
  uint64_t reload_mark_at = UINT64_MAX;
  // a second mark, placed near the step of the hand-over that the first one causes
  uint64_t reload_mark_second = UINT64_MAX;
  // converter beats leaving nsy_ain, the fraction of clocks with ain_fsy_valid high
  double ain_density = 0.7;
  uint32_t coast_rate = 1u << 31;
  uint8_t coast_shift = 0;
  // clocks of each flush
  unsigned flush_clocks = 1;
  // Beats made in real time, coast_rate / 2^28 symbols per converter beat, which reach the
  // unit after a pipeline of this many clocks. A flush drops the beats in the pipeline and
  // those made while it lasts, and the pipeline after it is longer by latency_change clocks.
  bool real_time = false;
  unsigned latency = 40;
  int latency_change = 0;
  // one more flush when this many beats have been accepted since the first one ended, with
  // no beat accepted in the clock that raises it
  uint64_t second_at = UINT64_MAX;
  bool second_keep = true;
  unsigned second_clocks = 1;
  // free beats expected from the model
  bool want_free = false;
};

struct Result {
  std::string beats;
  std::string status;
  std::string handover;
  std::string timing;
  std::string ref;
  std::string defer;
  std::string truth;
  FsyState final_state = FsyState::search;
  unsigned handovers = 0;
  unsigned quadrant_seen = 0;
  uint64_t locked_beats = 0;
  uint64_t truth_checked = 0;
  unsigned states_seen = 0;
  uint64_t reports = 0;
  uint64_t reports_right = 0;
  unsigned slips = 0;
  unsigned pilot_slips = 0;
  unsigned boundaries = 0;
  uint64_t defer_beats = 0;
  std::string numbering;
  uint64_t numbering_checked = 0;
  int64_t numbering_offset = 0;
  bool renumbered = false;
  uint64_t coast_beats = 0;
  // largest skip of positions between framed lanes of one frame in consecutive output beats
  int64_t widest_skip = 0;
  std::string widest_at;
  unsigned realigns = 0;
  uint64_t stream_checked = 0;
  uint64_t stream_wrong = 0;
  std::string stream_first;
  unsigned degenerate_rises = 0;
  bool degenerate_final = false;
  uint64_t reports_reloaded = 0;
  uint64_t reports_reloaded_right = 0;
  // first step from the one that tags the marked beat on that hands over, and the model
  // reports of beats from the mark to two before that step, and of beats from that step on
  uint64_t mark_handover = UINT64_MAX;
  uint64_t reports_marked = 0;
  uint64_t reports_resolved = 0;
  uint64_t reports_resolved_right = 0;
  // transmitted frames of the beats tagged in the steps of model hand-overs and map requests
  std::vector<uint32_t> handover_frames;
  std::vector<uint32_t> map_frames;
  EqMap last_map;
  // model reports of beats tagged while the last hit had no pattern B
  uint64_t reports_absent = 0;
  // unit output beats before the first hand-over without every erase bit
  uint64_t unerased_early = 0;
  // first hand-over decided by a step after the one that tags the second mark, and unit
  // output beats of the six from that mark on without every erase bit
  uint64_t second_handover = UINT64_MAX;
  uint64_t second_unerased = 0;
  uint64_t free_beats = 0;
  uint64_t free_in_flush = 0;
};

std::string ref_text(const FsyCpeRef& ref) {
  std::string text = "pilot " + std::to_string(ref.pilot) + " map " + std::to_string(ref.map) + " realign " +
                     std::to_string(ref.realign);
  for (unsigned u = 0; u < STREAMS; ++u)
    text += (u ? " y " : " x ") + std::to_string(ref.prod[u].present) + " " + std::to_string(ref.prod[u].re) +
            " " + std::to_string(ref.prod[u].im);
  return text;
}

int16_t pilot_field(uint32_t value) {
  const uint32_t sign = 1u << (PILOT_W - 1);
  return static_cast<int16_t>(static_cast<int32_t>((value & (2 * sign - 1)) ^ sign) - static_cast<int32_t>(sign));
}

std::string sts_text(const FsySts& sts) {
  return "state " + std::to_string(static_cast<int>(sts.state)) + " locked " + std::to_string(sts.locked) +
         " fnum " + std::to_string(sts.fnum) + " frame_start " + std::to_string(sts.frame_start) + " lane " +
         std::to_string(sts.start_lane) + " tag " + std::to_string(sts.start_tag) + " didx " +
         std::to_string(sts.start_didx) + " sidx " + std::to_string(sts.start_sidx) + " mu " +
         std::to_string(sts.start_mu) + " degenerate " + std::to_string(sts.degenerate) + " renumbered " +
         std::to_string(sts.renumbered);
}

bool sts_equal(const FsySts& a, const FsySts& b) {
  if (a.state != b.state || a.locked != b.locked || a.fnum != b.fnum || a.frame_start != b.frame_start ||
      a.degenerate != b.degenerate || a.renumbered != b.renumbered)
    return false;
  if (!a.frame_start) return true;
  return a.start_tag == b.start_tag && a.start_didx == b.start_didx && a.start_sidx == b.start_sidx &&
         a.start_mu == b.start_mu && a.start_lane == b.start_lane;
}

Result run_case(const Case& test) {
  auto context = nsy_tb::make_context();
  auto dut = std::make_unique<Vnsy_fsy_cmp_wrap>(context.get());
  nsy_tb::check_initial_state(*dut, dut->cpe_fsy_beat, "cpe_fsy_beat");
  nsy_cmp::Random random(test.seed);
  FrameSource source(test.source);
  Fsy model;
  std::vector<Fsy::Step> steps;
  Result result;

  nsy_tb::power_on_reset(*dut);
  dut->cpe_fsy_valid = 0;
  dut->eval();
  for (int i = 0; i < 4; ++i) {
    dut->clk = 1;
    dut->eval();
    dut->clk = 0;
    dut->eval();
  }
  dut->rst_n = 1;
  dut->eval();

  const FsyCfg& cfg = test.cfg;
  dut->cfg_mode = static_cast<uint8_t>(test.source.mode);
  dut->cfg_frame_len = cfg.frame_len;
  dut->cfg_thresh_mult = cfg.thresh_mult;
  dut->cfg_verify_win = cfg.verify_win;
  dut->cfg_pattern_a = cfg.pattern_a;
  dut->cfg_pattern_b = cfg.pattern_b;
  dut->cfg_pilots_on = cfg.pilots_on;
  dut->cfg_pilot_spacing = cfg.pilot_spacing;
  dut->cfg_miss_limit = cfg.miss_limit;
  dut->cfg_map_lead = cfg.map_lead;
  to_port(test.fade, dut->sup_fsy_fade);

  uint64_t cycle = 0;
  uint64_t produced = 0;
  uint64_t first_beat = 0;
  unsigned flushes = 0;
  uint64_t lost_total = 0;
  uint64_t next_flush = test.flush_at;
  SymBeat beat;
  bool have_beat = false;
  bool have_framed = false;
  uint32_t framed_fnum = 0;
  int64_t framed_end = 0;
  bool mark = false;
  bool reload_mark = false;
  uint64_t exchange_at = UINT64_MAX;
  bool swap_requested = false;
  uint64_t reload_at = UINT64_MAX;
  EqMap pending_map;
  uint64_t map_at = UINT64_MAX;
  // input beat from which the first hand-over applies
  uint64_t resolved_at = UINT64_MAX;
  bool degenerate_prev = false;
  // with a reload the streams are checked from the hit after it, where the report falls
  uint64_t stream_from = test.reload_lead ? UINT64_MAX : 0;
  // the unit registers flush, keep, coast fields and ain_fsy_valid, so it acts on those of the cycle before
  bool flush_q = false;
  bool flush_q_prev = false;
  bool keep_q = false;
  bool ain_q = false;
  FsyCtl ctl_q;
  nsy_cmp::Random ain_random(test.seed * 7919 + 1);
  unsigned flush_left = 0;
  bool flush_keep = false;
  bool second_done = false;
  bool renumber = false;
  // real-time beats in the pipeline ahead of the unit
  struct Flight {
    SymBeat beat;
    uint64_t index;
    uint64_t ready;
  };
  std::deque<Flight> pipeline;
  const bool trace = std::getenv("NSY_CMP_TRACE") != nullptr;
  uint64_t credit = 0;
  unsigned latency = test.latency;
  bool first_pending = false;
  while (produced < test.beats) {
    bool valid = random.uniform() >= test.gap;
    const bool ain = ain_random.uniform() < test.ain_density;
    bool hold_back = false;
    if (flush_left == 0 && flushes < test.flush_count && produced == next_flush) {
      ++flushes;
      next_flush = test.keep_every ? produced + test.keep_every : UINT64_MAX;
      flush_left = test.flush_clocks;
      flush_keep = test.keep;
    } else if (flush_left == 0 && flushes > 0 && !second_done && !flush_q && model.beats() == test.second_at) {
      second_done = true;
      flush_left = test.second_clocks;
      flush_keep = test.second_keep;
      hold_back = true;
    }
    const bool flush = flush_left > 0;
    if (flush) --flush_left;
    FsyCtl ctl;
    ctl.flush = flush;
    ctl.keep = flush && flush_keep;
    ctl.coast_rate = test.coast_rate;
    ctl.coast_shift = test.coast_shift;
    ctl.hold = test.hold_one_in && random.range(0, test.hold_one_in - 1) == 0;
    const bool unit_flush = flush_q;
    const bool unit_keep = keep_q;
    // the restart drops the beats in flight, and those made while the flush lasts
    if (test.real_time && flush && !flush_q) {
      pipeline.clear();
      latency = static_cast<unsigned>(static_cast<int>(test.latency) + test.latency_change);
    }
    if (hold_back) valid = false;
    if (!test.real_time && unit_flush && unit_keep && have_beat) {
      // the beat waiting at the input is lost with the others
      have_beat = false;
      ++produced;
    }
    if (!test.real_time && unit_flush && unit_keep && !flush_q_prev) source.lose(test.lost_beats, test.tag_error);
    if (test.real_time) {
      if (ain) {
        credit += test.coast_rate;
        while (credit >= (uint64_t{8} << 28)) {
          credit -= uint64_t{8} << 28;
          Flight flight{SymBeat{}, source.filled(), cycle + latency};
          source.fill(random, flight.index, flight.beat);
          ++produced;
          if (!flush) pipeline.push_back(flight);
        }
      }
      valid = !hold_back && !pipeline.empty() && pipeline.front().ready <= cycle;
      have_beat = valid;
      if (valid) beat = pipeline.front().beat;
    } else if (valid && !have_beat) {
      if (produced == reload_at) source.reload();
      mark = produced == exchange_at;
      if (mark) source.exchange();
      if (produced == map_at) mark = source.apply_map(pending_map);
      reload_mark = produced == test.reload_mark_at || produced == test.reload_mark_second;
      source.fill(random, produced, beat);
      // nsy_cpe erases the streams from a mark on, 16 beats stand for its wait
      for (uint64_t at : {test.reload_mark_at, test.reload_mark_second})
        if (at != UINT64_MAX && produced >= at && produced < at + 16) beat.side.erase = 0xff;
      if (test.erase_until_resolved && produced < resolved_at) beat.side.erase = 0xff;
      have_beat = true;
    }
    dut->ctl_flush = ctl.flush;
    dut->ctl_hold = ctl.hold;
    dut->ctl_keep = ctl.keep;
    dut->ctl_coast_rate = ctl.coast_rate;
    dut->ctl_coast_shift = ctl.coast_shift;
    dut->ain_fsy_valid = ain;
    dut->cpe_fsy_valid = valid;
    dut->cpe_fsy_exchange = mark;
    dut->cpe_fsy_reload = reload_mark;
    to_port(beat, dut->cpe_fsy_beat);
    dut->eval();

    const bool take = valid && !unit_flush;
    if (unit_flush) {
      model.flush(unit_keep);
      steps.clear();
      if (unit_keep && !flush_q_prev) lost_total += test.lost_beats;
      first_beat = produced + lost_total;
      first_pending = true;
      if (!unit_keep) {
        have_framed = false;
        renumber = true;
      }
    }
    if (test.real_time && valid) {
      if (take && first_pending) first_beat = pipeline.front().index;
      pipeline.pop_front();
    }
    if (take) {
      first_pending = false;
      for (const Fsy::Step& step : model.step(beat, test.source.mode, cfg, ctl, test.fade, mark, reload_mark))
        steps.push_back(step);
      have_beat = false;
      if (!test.real_time) ++produced;
    }
    const std::optional<FrmBeat> free = model.clock(ain_q, cfg, ctl_q);

    dut->clk = 1;
    dut->eval();
    context->timeInc(1);

    // skip of the unit's own output tags, which nsy_llr fills only up to 16 symbols
    auto track_skip = [&](const FrmBeat& seen, const std::string& at) {
      int64_t first_framed = -1;
      int64_t last_framed = -1;
      for (unsigned i = 0; i < SYM_PER_BEAT; ++i) {
        if (seen.frm.cls[i] != SymClass::payload && seen.frm.cls[i] != SymClass::pilot) continue;
        if (first_framed < 0) first_framed = seen.frm.pos + i;
        last_framed = seen.frm.pos + i;
      }
      if (first_framed >= 0 && have_framed && seen.frm.fnum == framed_fnum) {
        const int64_t skip = first_framed - framed_end;
        if (skip > result.widest_skip) {
          result.widest_skip = skip;
          result.widest_at = at;
        }
      }
      if (first_framed >= 0) {
        have_framed = true;
        framed_fnum = seen.frm.fnum;
        framed_end = last_framed + 1;
      }
    };

    if (trace && (flush_q || model.free_coast() || free))
      std::printf("trace cycle %llu flush %d/%d ain %d take %d beats %llu model free %d pos %u fnum %u, unit valid %d "
                  "pos %u fnum %u erase %02x\n",
                  static_cast<unsigned long long>(cycle), ctl.flush, flush_q, ain_q, take,
                  static_cast<unsigned long long>(model.beats()), free.has_value(), free ? free->frm.pos : 0u,
                  free ? free->frm.fnum : 0u, dut->fsy_llr_valid, from_port<FrmBeat>(dut->fsy_llr_beat).frm.pos,
                  from_port<FrmBeat>(dut->fsy_llr_beat).frm.fnum, from_port<FrmBeat>(dut->fsy_llr_beat).sym.side.erase);

    // the beat of a free step, presented in the clock after it
    if (free) {
      const std::string where = "cycle " + std::to_string(cycle) + ", free step at position " +
                                std::to_string(free->frm.pos) + " of frame " + std::to_string(free->frm.fnum);
      ++result.free_beats;
      if (flush_q) ++result.free_in_flush;
      const FrmBeat seen = from_port<FrmBeat>(dut->fsy_llr_beat);
      if (result.beats.empty() && !dut->fsy_llr_valid) result.beats = where + ": fsy_llr_valid 0, expected 1";
      const std::string diff = first_diff(*free, seen);
      if (result.beats.empty() && !diff.empty()) result.beats = where + ": " + diff;
      track_skip(seen, where);
      FsySts sts;
      sts.state = static_cast<FsyState>(dut->sts_state);
      sts.locked = dut->sts_locked;
      sts.fnum = dut->sts_fnum;
      sts.frame_start = dut->sts_frame_start;
      sts.degenerate = dut->sts_degenerate;
      sts.renumbered = dut->sts_renumbered;
      if (result.status.empty() && !sts_equal(model.free_status(), sts))
        result.status = where + ": fsy_sup_sts expected " + sts_text(model.free_status()) + " seen " + sts_text(sts);
    }

    if (take) {
      const uint64_t t = model.beats() - 1;
      const std::string where = "input beat " + std::to_string(t) + " (counted from reset or flush)";
      const bool out_due = t >= Fsy::OUTPUT_LATENCY;
      if (result.beats.empty() && static_cast<bool>(dut->fsy_llr_valid) != (out_due || free)) {
        result.beats = where + ": fsy_llr_valid " + std::to_string(dut->fsy_llr_valid) + ", expected " +
                       std::to_string(out_due || free);
      }
      if (out_due && free && result.beats.empty())
        result.beats = where + ": model free step in the output clock of a step";
      if (out_due) {
        const Fsy::Step& step = steps[t - 7];
        const FrmBeat seen = from_port<FrmBeat>(dut->fsy_llr_beat);
        const std::string diff = first_diff(step.out, seen);
        if (result.beats.empty() && !diff.empty())
          result.beats = where + ", output beat " + std::to_string(t - 8) + ": " + diff;
        if (test.reload_mark_second != UINT64_MAX && t - 8 >= test.reload_mark_second &&
            t - 8 < test.reload_mark_second + 6 && seen.sym.side.erase != 0xff)
          ++result.second_unerased;
        if (test.erase_until_resolved && t + 1 < resolved_at && seen.sym.side.erase != 0xff) ++result.unerased_early;
        // the unit's payload against the transmitted streams, also across the exchange
        if (test.want_streams && t >= stream_from) {
          for (unsigned i = 0; i < SYM_PER_BEAT; ++i) {
            if (seen.frm.cls[i] != SymClass::payload) continue;
            if (test.erase_until_resolved && ((seen.sym.side.erase >> i) & 1)) continue;
            // aligned rows carry both streams as late as the later row of the channel
            const uint64_t late = test.source.eq_rows ? std::max(test.source.x_delay, test.source.y_delay) : 0;
            const nsy_env::TxSymbol& sym = source.truth(8 * (t - 8 + first_beat) + i - late);
            ++result.stream_checked;
            // BPSK carries nothing on the imaginary rail
            const bool qpsk = mode_qpsk(test.source.mode);
            const bool x_ok = (seen.sym.x[i].re < 0) == (sym.x.real() < 0) &&
                              (!qpsk || (seen.sym.x[i].im < 0) == (sym.x.imag() < 0));
            const bool y_ok = (seen.sym.y[i].re < 0) == (sym.y.real() < 0) &&
                              (!qpsk || (seen.sym.y[i].im < 0) == (sym.y.imag() < 0));
            if ((!x_ok || !y_ok) && result.stream_wrong++ == 0)
              result.stream_first = "output beat " + std::to_string(t - 8) + " lane " + std::to_string(i) +
                                    (x_ok ? " stream Y" : " stream X");
          }
        }
        track_skip(seen, "output beat " + std::to_string(t - 8));

        // the model's tags against the transmitted frame positions once locked
        const FrmSide& tags = step.out.frm;
        const uint64_t b = t - 8 + first_beat;
        const FsyState state = steps[t - 7].sts.state;
        if (step.out.frm.tentative && step.out.sym.side.erase == 0xff && state == FsyState::search)
          ++result.coast_beats;
        if (result.truth.empty() && test.want_final != FsyState::search &&
            (10 * b >= 7 * test.beats || test.keep) && (state == FsyState::verify || state == FsyState::lock)) {
          // stream A is transmitted X, received on Y when swapped and then delayed
          const uint64_t shift = source.a_delay();
          for (unsigned i = 0; i < SYM_PER_BEAT && result.truth.empty(); ++i) {
            if (tags.cls[i] == SymClass::idle) continue;
            const nsy_env::TxSymbol& sym = source.truth(8 * b + i - shift);
            uint32_t q = tags.pos + i;
            if (q >= cfg.frame_len) q -= cfg.frame_len;
            ++result.truth_checked;
            if (test.keep && result.numbering.empty()) {
              // one frame number offset against the transmitter, over the whole run or from a flush
              // with keep low on
              const uint32_t frame = tags.fnum + (tags.pos + i >= cfg.frame_len ? 1u : 0u);
              const int64_t offset = int64_t{frame} - int64_t{sym.frame};
              if (result.numbering_checked++ == 0 || renumber) {
                renumber = false;
                result.numbering_offset = offset;
              } else if (offset != result.numbering_offset) {
                result.numbering = "output beat " + std::to_string(t - 8) + " lane " + std::to_string(i) +
                                   ": frame " + std::to_string(frame) + " for transmitted frame " +
                                   std::to_string(sym.frame) + ", offset " + std::to_string(offset) +
                                   " where it was " + std::to_string(result.numbering_offset);
              }
            }
            if (q != sym.pos || static_cast<unsigned>(tags.cls[i]) != static_cast<unsigned>(sym.cls)) {
              result.truth = "output beat " + std::to_string(t - 8) + " lane " + std::to_string(i) +
                             ": model position " + std::to_string(q) + " class " +
                             std::to_string(static_cast<int>(tags.cls[i])) + ", transmitted " +
                             std::to_string(sym.pos) + " class " + std::to_string(static_cast<int>(sym.cls));
            }
          }
        }
      }
      if (t >= Fsy::STEP_LATENCY) {
        const Fsy::Step& step = steps[t - Fsy::STEP_LATENCY];
        FsySts sts;
        sts.state = static_cast<FsyState>(dut->sts_state);
        sts.locked = dut->sts_locked;
        sts.fnum = dut->sts_fnum;
        sts.frame_start = dut->sts_frame_start;
        sts.start_tag = dut->sts_start_tag;
        sts.start_didx = dut->sts_start_didx;
        sts.start_sidx = dut->sts_start_sidx;
        sts.start_mu = dut->sts_start_mu;
        sts.start_lane = dut->sts_start_lane;
        sts.degenerate = dut->sts_degenerate;
        sts.renumbered = dut->sts_renumbered;
        // a free step in the clock of step 0 is the latest tagged beat
        const FsySts want_sts = free ? model.free_status() : step.sts;
        if (result.status.empty() && !sts_equal(want_sts, sts))
          result.status = where + ", step " + std::to_string(t - 6) + ": fsy_sup_sts expected " +
                          sts_text(want_sts) + " seen " + sts_text(sts);
        const bool amb_ok = dut->amb_valid == step.amb.valid &&
                            (!step.amb.valid || (dut->amb_quadrant_x == step.amb.quadrant[0] &&
                                                 dut->amb_quadrant_y == step.amb.quadrant[1]));
        const bool map_ok = dut->map_valid == step.map.valid && dut->map_swap == step.map.swap &&
                            dut->map_delay_x == step.map.delay_x && dut->map_delay_y == step.map.delay_y;
        if (result.handover.empty() && (!amb_ok || !map_ok)) {
          result.handover = where + ", step " + std::to_string(t - 6) + ": amb expected " +
                            std::to_string(step.amb.valid) + " q " + std::to_string(step.amb.quadrant[0]) + "/" +
                            std::to_string(step.amb.quadrant[1]) + " seen " + std::to_string(dut->amb_valid) +
                            " q " + std::to_string(dut->amb_quadrant_x) + "/" + std::to_string(dut->amb_quadrant_y) +
                            ", map expected " + std::to_string(step.map.valid) + " " +
                            std::to_string(step.map.swap) + " " + std::to_string(step.map.delay_x) + " " +
                            std::to_string(step.map.delay_y) + " seen " + std::to_string(dut->map_valid) + " " +
                            std::to_string(dut->map_swap) + " " + std::to_string(dut->map_delay_x) + " " +
                            std::to_string(dut->map_delay_y);
        }
        if (test.eq_lead && test.source.eq_rows && step.map.valid) {
          pending_map = step.map;
          map_at = t + test.eq_lead;
        }
        if (step.map.valid) {
          result.map_frames.push_back(source.truth(8 * (t - 7 + first_beat) + 7).frame);
          result.last_map = step.map;
        }
        if (test.eq_lead && !test.source.eq_rows && step.map.valid && step.map.swap != swap_requested) {
          swap_requested = step.map.swap;
          exchange_at = t + test.eq_lead;
        }
        if (step.amb.valid) {
          ++result.handovers;
          if (resolved_at == UINT64_MAX) resolved_at = t + 2;
          result.handover_frames.push_back(source.truth(8 * (t - 7 + first_beat) + 7).frame);
          result.quadrant_seen = step.amb.quadrant[0];
          const uint64_t s = t - Fsy::STEP_LATENCY;
          if (test.reload_mark_at != UINT64_MAX && s > test.reload_mark_at && result.mark_handover == UINT64_MAX)
            result.mark_handover = s;
          if (test.reload_mark_second != UINT64_MAX && s > test.reload_mark_second + 1 &&
              result.second_handover == UINT64_MAX)
            result.second_handover = s;
        }
        if (step.sts.degenerate && !degenerate_prev) {
          ++result.degenerate_rises;
          if (test.reload_lead && reload_at == UINT64_MAX) reload_at = t + test.reload_lead;
        }
        if (!step.sts.degenerate && degenerate_prev && test.reload_lead) stream_from = t;
        degenerate_prev = step.sts.degenerate;
        result.degenerate_final = step.sts.degenerate;
        result.final_state = step.sts.state;
        result.renumbered = step.sts.renumbered;
        result.states_seen |= 1u << static_cast<unsigned>(step.sts.state);
        if (step.sts.locked) ++result.locked_beats;
      }
      const FsyCpeRef want_ref = model.ref(t, cfg);
      FsyCpeRef seen_ref;
      seen_ref.pilot = dut->ref_pilot;
      seen_ref.map = dut->ref_map;
      seen_ref.realign = dut->ref_realign;
      seen_ref.prod[0] = {static_cast<bool>(dut->ref_x_present), pilot_field(dut->ref_x_re), pilot_field(dut->ref_x_im)};
      seen_ref.prod[1] = {static_cast<bool>(dut->ref_y_present), pilot_field(dut->ref_y_re), pilot_field(dut->ref_y_im)};
      if (result.ref.empty() && want_ref != seen_ref)
        result.ref = where + ": fsy_cpe_ref expected " + ref_text(want_ref) + " seen " + ref_text(seen_ref);
      if (want_ref.map) ++result.boundaries;
      if (want_ref.realign) ++result.realigns;

      // model reports against the transmitted pilot, whose sign the product removes
      if (want_ref.pilot && t >= Fsy::OUTPUT_LATENCY) {
        ++result.reports;
        const FsyCpeRef& report = steps[t - 7].report;
        const bool right = report.prod[0].re > 0 && (!report.prod[1].present || report.prod[1].re > 0);
        if (right) ++result.reports_right;
        // beats tagged from the step that decides the hit on the first preamble without B to the
        // step before the one that decides the hit on the first preamble with it: a window closes
        // in a step that tags position 56 + W to 63 + W and is decided three steps later
        const nsy_env::TxSymbol& lane0 = source.truth(8 * (t - 8 + first_beat));
        const uint32_t decided = 80u + cfg.verify_win;
        const bool unpaired = (lane0.frame == test.source.b_absent_from && lane0.pos >= decided + 8) ||
                              (lane0.frame > test.source.b_absent_from && lane0.frame < test.source.b_absent_to) ||
                              (lane0.frame == test.source.b_absent_to && lane0.pos < decided);
        if (test.source.b_absent_to > test.source.b_absent_from && unpaired) ++result.reports_absent;
        // nsy_cpe resolves the reloaded streams from any report after the reload
        if (reload_at != UINT64_MAX && t - 8 >= reload_at) {
          ++result.reports_reloaded;
          if (right) ++result.reports_reloaded_right;
        }
        if (t - 8 >= test.reload_mark_at) {
          if (result.mark_handover == UINT64_MAX || t - 8 + 2 <= result.mark_handover) {
            ++result.reports_marked;
          } else if (t - 8 >= result.mark_handover) {
            ++result.reports_resolved;
            if (right) ++result.reports_resolved_right;
          }
        }
      }

      const bool want_defer = t >= Fsy::STEP_LATENCY && steps[t - Fsy::STEP_LATENCY].defer;
      if (result.defer.empty() && static_cast<bool>(dut->tr_defer) != want_defer)
        result.defer = where + ": fsy_tr_defer expected " + std::to_string(want_defer) + " seen " +
                       std::to_string(dut->tr_defer);
      if (want_defer) ++result.defer_beats;

      const FsyCpeTiming want = model.timing(t, cfg);
      if (result.timing.empty() &&
          (dut->timing_locked != want.locked || dut->timing_fnum != want.fnum || dut->timing_pos != want.pos)) {
        result.timing = where + ": fsy_cpe_timing expected " + std::to_string(want.locked) + " " +
                        std::to_string(want.fnum) + " " + std::to_string(want.pos) + " seen " +
                        std::to_string(dut->timing_locked) + " " + std::to_string(dut->timing_fnum) + " " +
                        std::to_string(dut->timing_pos);
      }
    } else if (result.beats.empty() && dut->fsy_llr_valid && !free) {
      result.beats = "cycle " + std::to_string(cycle) + ": fsy_llr_valid without an accepted beat or a free step";
    }

    dut->clk = 0;
    dut->eval();
    context->timeInc(1);
    flush_q_prev = flush_q;
    flush_q = ctl.flush;
    keep_q = ctl.keep;
    ain_q = ain;
    ctl_q = ctl;
    ++cycle;
  }
  dut->final();
  result.slips = source.slips();
  result.pilot_slips = source.pilot_slips();
  return result;
}

// pilots on both sides at one spacing, 400 symbols skipped, a fade over the given beats
Case pilot_fade_case(const char* name, uint64_t seed, uint64_t beats, Mode mode, double sigma,
                     uint16_t spacing, uint64_t fade_from, uint64_t fade_to) {
  Case c{name, seed, beats, 0.2, {}, {}};
  c.source.mode = mode;
  c.source.sigma = sigma;
  c.source.skip = 400;
  c.source.pilots_on = true;
  c.source.pilot_spacing = spacing;
  c.source.fade_from = fade_from;
  c.source.fade_to = fade_to;
  c.cfg.pilots_on = true;
  c.cfg.pilot_spacing = spacing;
  return c;
}

}  // namespace

int main(int argc, char** argv) {
  nsy_tb::keep_arguments(argc, argv);
  nsy_cmp::Tally tally;
  std::vector<Case> cases;

  {
    Case c{"f1024_sp_bpsk", 501, 2200, 0.2, {}, {}};
    c.source.mode = Mode::sp_bpsk;
    c.source.sigma = 60.0;
    c.source.skip = 300;
    c.source.pilots_on = true;
    c.cfg.pilots_on = true;
    c.cfg.verify_win = 15;
    c.cfg.thresh_mult = 0x50;
    c.want_reports = true;
    cases.push_back(c);
  }
  {
    Case c{"f1027_sp_qpsk_slip_hold", 502, 2600, 0.3, {}, {}};
    c.source.mode = Mode::sp_qpsk;
    c.source.frame_len = 1027;
    c.source.sigma = 40.0;
    c.source.skip = 1000;
    c.source.pilots_on = true;
    c.source.pilot_spacing = 100;
    c.source.slip_one_in = 700;
    c.cfg.frame_len = 1027;
    c.cfg.verify_win = 7;
    c.cfg.pilots_on = true;
    c.cfg.pilot_spacing = 100;
    c.hold_one_in = 500;
    c.want_reports = true;
    cases.push_back(c);
  }
  {
    Case c{"f262144_short", 503, 33800, 0.05, {}, {}};
    c.source.mode = Mode::sp_qpsk;
    c.source.frame_len = 262144;
    c.source.sigma = 40.0;
    c.source.skip = 262144 - 2000;
    c.cfg.frame_len = 262144;
    // lock comes with the second preamble, so the run ends before the zone of the third
    c.want_zone = false;
    cases.push_back(c);
  }
  {
    // one symbol lost inside a fade while locked, found again from the pilots
    Case c = pilot_fade_case("pilot_realign_bpsk", 508, 3200, Mode::sp_bpsk, 50.0, 16, 1000, 1006);
    c.source.shift_in_fade = 1;
    c.want_realigns = 1;
    c.want_reports = true;
    cases.push_back(c);
  }
  {
    // the same fade without a shift, the reports of the check all go through
    Case c = pilot_fade_case("pilot_fade_no_shift", 518, 3200, Mode::sp_bpsk, 50.0, 16, 1000, 1006);
    c.want_reports = true;
    c.want_realigns = 0;
    cases.push_back(c);
  }
  {
    Case c = pilot_fade_case("pilot_realign_qpsk", 509, 3200, Mode::sp_qpsk, 40.0, 32, 1500, 1503);
    c.source.shift_in_fade = -1;
    c.want_realigns = 1;
    c.want_reports = true;
    cases.push_back(c);
  }
  {
    // one symbol lost in a fade at spacing 64 and a half turn between the second and the
    // third pilot of the check
    Case c = pilot_fade_case("pilot_half_turn_bpsk", 530, 2000, Mode::sp_bpsk, 50.0, 64, 990, 996);
    c.source.shift_in_fade = 1;
    c.source.turn_from = 1012;
    c.source.turn_by = 2;
    c.want_realigns = 1;
    cases.push_back(c);
  }
  {
    Case c = pilot_fade_case("pilot_quarter_turn_qpsk", 531, 2000, Mode::sp_qpsk, 40.0, 64, 990, 996);
    c.source.shift_in_fade = -1;
    c.source.turn_from = 1012;
    c.source.turn_by = 1;
    c.want_realigns = 1;
    cases.push_back(c);
  }
  {
    // a turn after a fade that kept the timing must not step
    Case c = pilot_fade_case("pilot_turn_no_shift_qpsk", 532, 2000, Mode::sp_qpsk, 40.0, 64, 990, 996);
    c.source.turn_from = 1012;
    c.source.turn_by = 3;
    c.want_realigns = 0;
    cases.push_back(c);
  }
  {
    // pattern A on both streams, so no map is requested, and a fade window by tag
    Case c{"dp_degenerate_fade", 510, 3000, 0.2, {}, {}};
    c.source.mode = Mode::dp_bpsk;
    c.source.sigma = 50.0;
    c.source.skip = 600;
    c.source.same_on_y = true;
    c.fade.active = true;
    c.fade.onset = 1400;
    c.fade.ended = true;
    c.fade.finish = 1460;
    cases.push_back(c);
  }
  {
    // both rows on polarization Y from cold, so pattern B alone is found; the report is followed
    // by a reload, the hit after it requests the exchange, and the streams are right from there
    Case c{"dp_pair_y_cold", 520, 3000, 0.2, {}, {}};
    c.source.mode = Mode::dp_bpsk;
    c.source.sigma = 40.0;
    c.source.skip = 600;
    c.source.same_on_x = true;
    c.reload_lead = 50;
    c.eq_lead = 48;
    c.want_boundary = true;
    c.want_streams = true;
    c.want_degenerate = 1;
    cases.push_back(c);
  }
  {
    // the same pair formed after lock with pilots, found at the next preamble check; every
    // pilot report after the reload must come from streams in order
    Case c{"dp_pair_y_lock", 521, 3400, 0.2, {}, {}};
    c.source.mode = Mode::dp_qpsk;
    // low noise, so that a wrong sign can only come from the stream order
    c.source.sigma = 20.0;
    c.source.skip = 300;
    c.source.pilots_on = true;
    c.source.pilot_spacing = 16;
    c.cfg.pilots_on = true;
    c.cfg.pilot_spacing = 16;
    c.source.same_on_x = true;
    c.source.pair_from = 1200;
    c.reload_lead = 50;
    c.eq_lead = 48;
    c.want_boundary = true;
    c.want_streams = true;
    c.want_degenerate = 1;
    cases.push_back(c);
  }
  {
    // a pair on Y with the Y row one symbol late and no reload, reported at every hit
    Case c{"dp_pair_y_late", 522, 2600, 0.2, {}, {}};
    c.source.mode = Mode::dp_qpsk;
    c.source.sigma = 40.0;
    c.source.skip = 800;
    c.source.same_on_x = true;
    c.source.y_delay = 1;
    c.want_degenerate = 1;
    cases.push_back(c);
  }
  {
    // a pair on X after lock with the streams crossed by the channel, so the map exchanges
    // them; the rise of the report must take the exchange back
    Case c{"dp_pair_x_crossed_lock", 524, 3400, 0.2, {}, {}};
    c.source.mode = Mode::dp_bpsk;
    c.source.sigma = 40.0;
    c.source.skip = 300;
    c.source.swap = true;
    c.source.pilots_on = true;
    c.source.pilot_spacing = 16;
    c.cfg.pilots_on = true;
    c.cfg.pilot_spacing = 16;
    c.source.same_on_y = true;
    c.source.pair_from = 1200;
    c.reload_lead = 50;
    c.eq_lead = 48;
    c.want_boundary = true;
    c.want_streams = true;
    c.want_degenerate = 1;
    cases.push_back(c);
  }
  {
    // a pair on X two symbols apart after lock, then the reload
    Case c{"dp_pair_x_apart_lock", 523, 3400, 0.2, {}, {}};
    c.source.mode = Mode::dp_bpsk;
    c.source.sigma = 40.0;
    c.source.skip = 300;
    c.source.same_on_y = true;
    c.source.y_delay = 2;
    c.source.pair_from = 1200;
    c.source.eq_rows = true;
    c.eq_lead = 48;
    c.reload_lead = 50;
    c.want_degenerate = 1;
    cases.push_back(c);
  }
  {
    // the pilot at position 64 is among the beats rotated by this unit on cold start
    Case c{"f4096_p4096_rotated", 511, 1700, 0.2, {}, {}};
    c.source.mode = Mode::sp_qpsk;
    c.source.frame_len = 4096;
    c.source.pilots_on = true;
    c.source.pilot_spacing = 4096;
    c.source.quadrant = 2;
    c.source.sigma = 40.0;
    c.source.skip = 3000;
    c.cfg.frame_len = 4096;
    c.cfg.pilots_on = true;
    c.cfg.pilot_spacing = 4096;
    c.want_quadrant = 2;
    cases.push_back(c);
  }
  {
    // pattern B two symbols behind pattern A, no swap
    Case c{"dp_offset2_qpsk", 512, 2500, 0.2, {}, {}};
    c.source.mode = Mode::dp_qpsk;
    c.source.sigma = 40.0;
    c.source.skip = 500;
    c.source.y_delay = 2;
    c.source.eq_rows = true;
    c.eq_lead = 48;
    cases.push_back(c);
  }
  {
    // rows three symbols apart, mapped by the rows of the source 48 beats after each request:
    // stream Y early, stream X early with pilots, and both with the channel crossed
    const struct {
      const char* name;
      uint64_t seed;
      Mode mode;
      bool swap;
      unsigned x_delay;
      unsigned y_delay;
      bool pilots;
      EqMap map;
    } apart[] = {
        {"dp_rows3_y_early_bpsk", 550, Mode::dp_bpsk, false, 3, 0, false, {true, false, 0, 3}},
        {"dp_rows3_x_early_qpsk_pilots", 551, Mode::dp_qpsk, false, 0, 3, true, {true, false, 3, 0}},
        {"dp_rows3_crossed_x_early_bpsk", 552, Mode::dp_bpsk, true, 0, 3, false, {true, true, 0, 3}},
        {"dp_rows3_crossed_y_early_qpsk", 553, Mode::dp_qpsk, true, 3, 0, false, {true, true, 3, 0}},
    };
    for (const auto& entry : apart) {
      Case c{entry.name, entry.seed, 3000, 0.2, {}, {}};
      c.source.mode = entry.mode;
      c.source.sigma = 30.0;
      c.source.skip = 300;
      c.source.swap = entry.swap;
      c.source.x_delay = entry.x_delay;
      c.source.y_delay = entry.y_delay;
      c.source.eq_rows = true;
      c.source.pilots_on = entry.pilots;
      c.source.pilot_spacing = 16;
      c.cfg.pilots_on = entry.pilots;
      c.cfg.pilot_spacing = 16;
      c.eq_lead = 48;
      c.want_boundary = entry.swap;
      c.want_streams = true;
      c.want_reports = entry.pilots;
      c.want_handovers = 1;
      c.want_maps = 1;
      c.want_map = entry.map;
      c.want_degenerate = 0;
      cases.push_back(c);
    }
  }
  {
    // pattern B of transmitted Y replaced by random symbols in the first three frames, so the
    // detection and the hits before it are unpaired, with the streams in order and crossed
    for (bool swap : {false, true}) {
      Case c{swap ? "dp_b_absent_cold_crossed_qpsk" : "dp_b_absent_cold_qpsk", swap ? 555u : 554u, 3000, 0.2, {},
             {}};
      c.source.mode = Mode::dp_qpsk;
      c.source.sigma = 20.0;
      c.source.skip = 300;
      c.source.swap = swap;
      c.source.eq_rows = true;
      c.source.pilots_on = true;
      c.source.pilot_spacing = 16;
      c.source.b_absent_to = 3;
      c.cfg.pilots_on = true;
      c.cfg.pilot_spacing = 16;
      c.eq_lead = 48;
      c.erase_until_resolved = true;
      c.want_boundary = swap;
      c.want_streams = true;
      c.want_reports = true;
      c.want_handovers = 1;
      c.want_maps = swap ? 1 : 0;
      c.want_map = {true, true, 0, 0};
      c.want_degenerate = 0;
      cases.push_back(c);
    }
  }
  {
    // pattern B missed at one hit in lock: that hit keeps the state of nsy_cpe, and the next
    // one hands over
    Case c{"dp_b_absent_lock_bpsk", 556, 3000, 0.2, {}, {}};
    c.source.mode = Mode::dp_bpsk;
    c.source.sigma = 30.0;
    c.source.skip = 300;
    c.source.pilots_on = true;
    c.source.pilot_spacing = 16;
    c.source.eq_rows = true;
    c.source.b_absent_from = 5;
    c.source.b_absent_to = 6;
    c.cfg.pilots_on = true;
    c.cfg.pilot_spacing = 16;
    c.want_streams = true;
    c.want_reports = true;
    c.want_handovers = 2;
    c.want_maps = 0;
    c.want_degenerate = 0;
    cases.push_back(c);
  }
  {
    // the Y row falls three symbols behind in lock, so a hit requests the map and moves the
    // count with it
    Case c{"dp_rows3_y_late_in_lock_qpsk", 561, 3000, 0.2, {}, {}};
    c.source.mode = Mode::dp_qpsk;
    c.source.sigma = 30.0;
    c.source.skip = 300;
    c.source.eq_rows = true;
    c.source.y_delay_from = 1200;
    c.source.y_delay_later = 3;
    c.eq_lead = 48;
    c.want_handovers = 1;
    c.want_maps = 1;
    c.want_map = {true, false, 3, 0};
    c.want_degenerate = 0;
    cases.push_back(c);
  }
  {
    // the Y row falls three symbols behind while the signal is lost, so the detection with a
    // numbered count requests the map and places the frame with it
    Case c{"dp_rows3_reacquire_qpsk", 562, 3400, 0.2, {}, {}};
    c.source.mode = Mode::dp_qpsk;
    c.source.sigma = 30.0;
    c.source.skip = 300;
    c.source.eq_rows = true;
    c.source.signal_until = 800;
    c.source.signal_back = 1600;
    c.source.y_delay_from = 1000;
    c.source.y_delay_later = 3;
    c.eq_lead = 48;
    c.want_handovers = 2;
    c.want_maps = 1;
    c.want_map = {true, false, 3, 0};
    c.want_degenerate = 0;
    cases.push_back(c);
  }
  {
    // stream X three symbols early with a window of 3, so the hit after the request finds the
    // delayed preamble and steps the position
    Case c{"dp_rows3_x_early_qpsk_w3", 559, 3000, 0.2, {}, {}};
    c.source.mode = Mode::dp_qpsk;
    c.source.sigma = 30.0;
    c.source.skip = 300;
    c.source.y_delay = 3;
    c.source.eq_rows = true;
    c.cfg.verify_win = 3;
    c.eq_lead = 48;
    c.want_streams = true;
    c.want_handovers = 1;
    c.want_maps = 1;
    c.want_map = {true, false, 3, 0};
    c.want_degenerate = 0;
    cases.push_back(c);
  }
  {
    // a Y row reload mark in lock and pattern B missed at the next hit: the reload flag outlasts
    // the unpaired hit, and the hit after it hands over
    Case c{"dp_reload_mark_b_absent_qpsk", 560, 3000, 0.2, {}, {}};
    c.source.mode = Mode::dp_qpsk;
    c.source.sigma = 20.0;
    c.source.skip = 300;
    c.source.pilots_on = true;
    c.source.pilot_spacing = 16;
    c.source.eq_rows = true;
    c.source.b_absent_from = 13;
    c.source.b_absent_to = 14;
    c.cfg.pilots_on = true;
    c.cfg.pilot_spacing = 16;
    c.reload_mark_at = 1530;
    c.want_streams = true;
    c.want_reports = true;
    c.want_handovers = 2;
    c.want_maps = 0;
    c.want_degenerate = 0;
    cases.push_back(c);
  }
  {
    // a pair on X three symbols apart after lock, then the reload, and a pair on Y three
    // symbols apart from cold without one
    Case c{"dp_pair_x_apart3_lock", 557, 3400, 0.2, {}, {}};
    c.source.mode = Mode::dp_bpsk;
    c.source.sigma = 40.0;
    c.source.skip = 300;
    c.source.same_on_y = true;
    c.source.y_delay = 3;
    c.source.pair_from = 1200;
    c.source.eq_rows = true;
    c.eq_lead = 48;
    c.reload_lead = 50;
    c.want_degenerate = 1;
    cases.push_back(c);
  }
  {
    Case c{"dp_pair_y_apart3_cold", 558, 2600, 0.2, {}, {}};
    c.source.mode = Mode::dp_qpsk;
    c.source.sigma = 40.0;
    c.source.skip = 800;
    c.source.same_on_x = true;
    c.source.y_delay = 3;
    c.want_degenerate = 1;
    cases.push_back(c);
  }

  {
    // two frames without signal hold the flywheel, which locks again on its return
    Case c{"signal_gap_hold", 513, 3000, 0.2, {}, {}};
    c.source.mode = Mode::sp_bpsk;
    c.source.sigma = 50.0;
    c.source.skip = 800;
    c.source.signal_until = 800;
    c.source.signal_back = 1056;
    c.cfg.miss_limit = 4;
    c.want_hold = true;
    cases.push_back(c);
  }
  {
    // the two halves of the swapped and delayed case on their own
    Case c{"dp_swap_only", 514, 2000, 0.2, {}, {}};
    c.source.mode = Mode::dp_qpsk;
    c.source.sigma = 40.0;
    c.source.skip = 300;
    c.source.swap = true;
    c.want_boundary = true;
    c.eq_lead = 48;
    cases.push_back(c);
  }
  {
    // the exchange ends the correction whatever the register lead
    for (unsigned lead : {16u, 60u}) {
      Case c{"dp_swap_lead" + std::to_string(lead), 517 + lead, 2000, 0.2, {}, {}};
      c.source.mode = Mode::dp_qpsk;
      // low noise, so that a wrong sign can only come from the stream order
      c.source.sigma = 20.0;
      c.source.skip = 300;
      c.source.swap = true;
      c.cfg.map_lead = static_cast<uint8_t>(lead);
      c.want_boundary = true;
      c.eq_lead = 48;
      c.want_streams = true;
      cases.push_back(c);
    }
  }
  {
    // reports on both streams with their own PRBS
    Case c{"dp_qpsk_pilots16", 516, 2400, 0.25, {}, {}};
    c.source.mode = Mode::dp_qpsk;
    c.source.sigma = 40.0;
    c.source.skip = 700;
    c.source.pilots_on = true;
    c.source.pilot_spacing = 16;
    c.cfg.pilots_on = true;
    c.cfg.pilot_spacing = 16;
    c.cfg.verify_win = 4;
    c.want_reports = true;
    cases.push_back(c);
  }
  {
    Case c{"dp_x_late_bpsk", 515, 2000, 0.2, {}, {}};
    c.source.mode = Mode::dp_bpsk;
    c.source.sigma = 40.0;
    c.source.skip = 300;
    c.source.x_delay = 1;
    c.cfg.map_lead = 20;
    cases.push_back(c);
  }
  {
    // drops of 8 symbols at pilot spacing 16, half of them over a pilot; the bits are not
    // trusted after such a drop, so every report must carry the transmitted sign
    Case c{"pilot_slip_trust", 511, 4000, 0.2, {}, {}};
    c.source.mode = Mode::sp_bpsk;
    c.source.sigma = 30.0;
    c.source.skip = 300;
    c.source.pilots_on = true;
    c.source.pilot_spacing = 16;
    c.source.slip_one_in = 25;
    c.source.slip_clear_of_preamble = true;
    c.cfg.pilots_on = true;
    c.cfg.pilot_spacing = 16;
    c.want_reports = true;
    c.want_pilot_slips = 10;
    c.on_request = true;
    cases.push_back(c);
  }
  {
    Case c{"signal_removed", 504, 2600, 0.2, {}, {}};
    c.source.mode = Mode::sp_bpsk;
    c.source.sigma = 50.0;
    c.source.skip = 500;
    c.source.signal_until = 700;
    c.cfg.miss_limit = 0;
    c.want_final = FsyState::search;
    cases.push_back(c);
  }
  {
    Case c{"inverted_bpsk", 505, 1800, 0.2, {}, {}};
    c.source.mode = Mode::sp_bpsk;
    c.source.quadrant = 2;
    c.source.sigma = 50.0;
    c.source.skip = 100;
    c.want_quadrant = 2;
    cases.push_back(c);
  }
  {
    Case c{"rotated_qpsk", 506, 1800, 0.2, {}, {}};
    c.source.mode = Mode::sp_qpsk;
    c.source.quadrant = 1;
    c.source.sigma = 40.0;
    c.source.skip = 700;
    c.want_quadrant = 1;
    cases.push_back(c);
  }
  {
    Case c{"dp_swap_delay_flush", 507, 3000, 0.2, {}, {}};
    c.source.mode = Mode::dp_qpsk;
    c.source.sigma = 40.0;
    c.source.skip = 200;
    c.source.swap = true;
    c.source.y_delay = 1;
    c.source.quadrant = 3;
    c.flush_at = 900;
    c.want_quadrant = 3;
    cases.push_back(c);
  }

  {
    // loss of signal, a restart that keeps the count with 2.3 frames lost ahead of the unit,
    // then signal again: coast beats, and the same frame numbers as the transmitter throughout
    Case c{"keep_restart", 511, 4200, 0.2, {}, {}};
    c.source.mode = Mode::sp_bpsk;
    c.source.sigma = 40.0;
    c.source.skip = 300;
    c.source.pilots_on = true;
    c.source.signal_until = 1200;
    c.source.signal_back = 2000;
    c.cfg.pilots_on = true;
    c.flush_at = 1500;
    c.keep = true;
    c.lost_beats = 300;
    cases.push_back(c);
  }
  {
    // the same with tags that count 40 beats too many: a drift of 320 symbols, beyond F/4,
    // numbered to the nearest frame and flagged
    Case c{"keep_restart_drift", 512, 4200, 0.2, {}, {}};
    c.source.mode = Mode::sp_qpsk;
    c.source.sigma = 40.0;
    c.source.skip = 700;
    c.source.signal_until = 1200;
    c.source.signal_back = 2000;
    c.flush_at = 1500;
    c.keep = true;
    c.lost_beats = 300;
    c.tag_error = 40;
    c.want_renumbered = true;
    cases.push_back(c);
  }

  {
    // tags that count 40 beats too few: the count is 320 symbols behind, the preamble found
    // turns into lag, and the next one is taken with the frame numbers still right
    Case c{"keep_restart_behind", 513, 4600, 0.2, {}, {}};
    c.source.mode = Mode::sp_bpsk;
    c.source.sigma = 40.0;
    c.source.skip = 500;
    c.source.pilots_on = true;
    c.source.pilot_spacing = 32;
    c.source.signal_until = 1200;
    c.source.signal_back = 2000;
    c.cfg.pilots_on = true;
    c.cfg.pilot_spacing = 32;
    c.flush_at = 1500;
    c.keep = true;
    c.lost_beats = 300;
    c.tag_error = -40;
    c.want_renumbered = true;
    cases.push_back(c);
  }

  {
    // 70 kept restarts in one loss, each losing 20 beats: the tags are right, but the restart
    // allowance brings the bound on the drift to F/4, so the numbering is flagged
    Case c{"keep_restart_bound", 514, 5600, 0.2, {}, {}};
    c.source.mode = Mode::sp_bpsk;
    c.source.sigma = 40.0;
    c.source.skip = 300;
    c.source.pilots_on = true;
    c.source.signal_until = 1200;
    c.source.signal_back = 3600;
    c.cfg.pilots_on = true;
    c.flush_at = 1300;
    c.keep = true;
    c.source.timed_side = true;
    c.lost_beats = 20;
    c.keep_every = 30;
    c.flush_count = 70;
    c.want_renumbered = true;
    cases.push_back(c);
  }

  {
    // kept restarts every 30 beats that each lose 40, so the catch-up of 320 symbols is
    // still running at every flush, with slips in the loss
    Case c{"keep_restart_catch_up", 515, 5600, 0.2, {}, {}};
    c.source.mode = Mode::sp_bpsk;
    c.source.sigma = 40.0;
    c.source.skip = 300;
    c.source.pilots_on = true;
    c.source.signal_until = 1200;
    c.source.signal_back = 3000;
    c.source.slip_one_in = 50;
    c.cfg.pilots_on = true;
    c.flush_at = 1300;
    c.keep = true;
    c.source.timed_side = true;
    c.lost_beats = 40;
    c.keep_every = 30;
    c.flush_count = 70;
    c.want_renumbered = true;
    cases.push_back(c);
  }

  {
    // a Y row reload by the detector of nsy_eq after lock, with no degenerate report and the
    // streams left in order: the next hit hands over although every quadrant is zero
    Case c{"dp_reload_mark_bpsk", 540, 3000, 0.2, {}, {}};
    c.source.mode = Mode::dp_bpsk;
    c.source.sigma = 40.0;
    c.source.skip = 600;
    c.reload_mark_at = 1500;
    c.want_streams = true;
    c.want_degenerate = 0;
    cases.push_back(c);
  }
  {
    // the same with pilots at spacing 16, every report from the mark to that hand-over withheld
    Case c{"dp_reload_mark_qpsk_pilots", 541, 3000, 0.2, {}, {}};
    c.source.mode = Mode::dp_qpsk;
    c.source.sigma = 20.0;
    c.source.skip = 300;
    c.source.pilots_on = true;
    c.source.pilot_spacing = 16;
    c.cfg.pilots_on = true;
    c.cfg.pilot_spacing = 16;
    c.reload_mark_at = 1560;
    c.want_streams = true;
    c.want_degenerate = 0;
    c.want_reports = true;
    cases.push_back(c);
  }

  {
    // a second mark on the beat before, two after and eight after the step of the hit that
    // hands over for the first; the next hit must hand over again
    const struct {
      const char* name;
      int offset;
    } near[] = {{"dp_reload_mark_hit_minus1", -1}, {"dp_reload_mark_hit_plus2", 2}, {"dp_reload_mark_hit_plus8", 8}};
    for (const auto& entry : near) {
      Case c{entry.name, 540, 3000, 0.2, {}, {}};
      c.source.mode = Mode::dp_bpsk;
      c.source.sigma = 40.0;
      c.source.skip = 600;
      c.reload_mark_at = 1500;
      // the hand-over step of dp_reload_mark_bpsk, the same seed and stimulus up to there
      c.reload_mark_second = static_cast<uint64_t>(1601 + entry.offset);
      c.want_streams = true;
      c.want_degenerate = 0;
      cases.push_back(c);
    }
  }

  // Kept restarts with the signal on, coasted in real time through a flush of a numbered count:
  // 3.6 and 2.5 GBaud at D = 1, with the pipeline after the restart longer and shorter, and
  // D = 64. The frame numbers must follow the transmitter throughout.
  auto coast_case = [](const char* name, uint64_t seed, Mode mode, uint32_t rate, uint8_t shift, double density) {
    Case c{name, seed, 3600, 0.0, {}, {}};
    c.source.mode = mode;
    c.source.sigma = 40.0;
    c.source.skip = 300;
    c.source.pilots_on = true;
    c.source.rate = rate;
    c.source.shift = shift;
    c.cfg.pilots_on = true;
    c.flush_at = 1500;
    c.keep = true;
    c.real_time = true;
    c.coast_rate = rate;
    c.coast_shift = shift;
    c.ain_density = density;
    c.flush_clocks = 200;
    c.want_free = true;
    return c;
  };
  {
    Case c = coast_case("coast_d1_3g6", 520, Mode::sp_bpsk, 1u << 31, 0, 1.0);
    c.latency_change = 3;
    cases.push_back(c);
  }
  {
    Case c = coast_case("coast_d1_3g6_random", 521, Mode::sp_qpsk, 1u << 31, 0, 0.8);
    c.latency_change = -3;
    cases.push_back(c);
  }
  {
    Case c = coast_case("coast_d1_2g5", 522, Mode::sp_bpsk, 1491308089u, 0, 1.0);
    c.latency_change = 2;
    c.flush_clocks = 300;
    cases.push_back(c);
  }
  {
    Case c = coast_case("coast_d1_2g5_random", 523, Mode::dp_qpsk, 1491308089u, 0, 0.6);
    c.latency_change = -2;
    cases.push_back(c);
  }
  {
    // one beat in 64 clocks, so a free step in 64 clocks
    Case c = coast_case("coast_d64", 524, Mode::sp_bpsk, 1u << 25, 6, 1.0);
    c.beats = 1800;
    c.flush_at = 900;
    c.flush_clocks = 3000;
    c.latency = 200;
    c.latency_change = 64;
    cases.push_back(c);
  }
  {
    // a second kept flush after three beats, in the free coast
    Case c = coast_case("coast_second_keep", 525, Mode::sp_bpsk, 1u << 31, 0, 0.9);
    c.second_at = 3;
    c.second_clocks = 20;
    cases.push_back(c);
  }
  {
    // the same just before step 1, with step 0 made
    Case c = coast_case("coast_keep_before_step1", 526, Mode::sp_bpsk, 1491308089u, 0, 1.0);
    c.second_at = 7;
    c.second_clocks = 5;
    cases.push_back(c);
  }
  {
    // a kept flush in the clock after step 1, which resumes from the free steps before it
    Case c = coast_case("coast_keep_after_step1", 527, Mode::sp_qpsk, 1u << 31, 0, 1.0);
    c.second_at = 8;
    c.second_clocks = 30;
    cases.push_back(c);
  }
  {
    // a flush with keep low in the free coast, after which the count starts again from a detection
    Case c = coast_case("coast_keep_low", 528, Mode::sp_bpsk, 1u << 31, 0, 1.0);
    c.second_at = 4;
    c.second_keep = false;
    c.second_clocks = 10;
    cases.push_back(c);
  }

  // NSY_CMP_CASE selects one case by name when debugging
  const char* only = std::getenv("NSY_CMP_CASE");
  for (const Case& test : cases) {
    if (only ? test.name != only : test.on_request) continue;
    const Result result = run_case(test);
    const std::string label = "nsy_fsy " + test.name + " seed " + std::to_string(test.seed);
    tally.check(result.beats.empty(), label + " beats: " + result.beats);
    tally.check(result.status.empty(), label + " status: " + result.status);
    tally.check(result.handover.empty(), label + " hand-over: " + result.handover);
    tally.check(result.timing.empty(), label + " timing: " + result.timing);
    tally.check(result.ref.empty(), label + " pilot report: " + result.ref);
    tally.check(result.defer.empty(), label + " preamble zone: " + result.defer);
    if (test.keep) {
      std::printf("     %s: %llu coast beats, %llu lanes numbered against the transmitter, renumbered %d\n",
                  test.name.c_str(), static_cast<unsigned long long>(result.coast_beats),
                  static_cast<unsigned long long>(result.numbering_checked), result.renumbered);
      tally.check(result.numbering.empty() && result.numbering_checked > 0,
                  label + " frame numbers against the transmitter: " + result.numbering);
      std::printf("     %s: %llu free beats, %llu of them in a flush\n", test.name.c_str(),
                  static_cast<unsigned long long>(result.free_beats),
                  static_cast<unsigned long long>(result.free_in_flush));
      tally.check(result.coast_beats + result.free_beats > 100,
                  label + " coast beats " + std::to_string(result.coast_beats) + " and free beats " +
                      std::to_string(result.free_beats));
      if (test.want_free)
        tally.check(result.free_in_flush > 0, label + " model free beats in a flush " +
                                                  std::to_string(result.free_in_flush));
      std::printf("     %s: widest skip %lld at %s\n", test.name.c_str(), static_cast<long long>(result.widest_skip),
                  result.widest_at.c_str());
      tally.check(result.widest_skip <= 16,
                  label + " skip of " + std::to_string(result.widest_skip) + " symbols at " + result.widest_at);
      tally.check(result.renumbered == test.want_renumbered,
                  label + " renumbered " + std::to_string(result.renumbered));
    }
    if (!test.cfg.pilots_on)
      tally.check(result.reports == 0, label + " model pilot reports with pilots off: " + std::to_string(result.reports));
    if (test.want_reports)
      tally.check(result.reports > 0 && 10 * result.reports_right >= 9 * result.reports,
                  label + " model pilot reports " + std::to_string(result.reports) + ", " +
                      std::to_string(result.reports_right) + " with the transmitted sign");
    if (test.want_pilot_slips) {
      std::printf("     %s: %u drops, %u over a pilot, %llu reports, %llu with the transmitted sign\n", test.name.c_str(),
                  result.slips, result.pilot_slips, static_cast<unsigned long long>(result.reports),
                  static_cast<unsigned long long>(result.reports_right));
      tally.check(result.pilot_slips >= test.want_pilot_slips && result.reports > 0 &&
                      result.reports_right == result.reports,
                  label + " drops over a pilot " + std::to_string(result.pilot_slips) + ", model pilot reports " +
                      std::to_string(result.reports) + ", " + std::to_string(result.reports_right) +
                      " with the transmitted sign");
    }
    if (test.want_boundary)
      tally.check(result.boundaries > 0, label + " model raised no map boundary");
    if (test.want_realigns >= 0)
      tally.check(static_cast<int>(result.realigns) == test.want_realigns,
                  label + " model realign marks " + std::to_string(result.realigns) + ", expected " +
                      std::to_string(test.want_realigns));
    if (test.want_streams)
      tally.check(result.stream_checked > 0 && result.stream_wrong == 0,
                  label + " unit payload on both streams: " + std::to_string(result.stream_wrong) + " of " +
                      std::to_string(result.stream_checked) + " symbols with a wrong sign, first at " +
                      result.stream_first);
    if (test.want_zone) tally.check(result.defer_beats > 0, label + " model preamble zone never raised");
    if (test.want_degenerate >= 0 && test.reload_lead && test.cfg.pilots_on)
      tally.check(result.reports_reloaded > 0 && result.reports_reloaded_right == result.reports_reloaded,
                  label + " model pilot reports after the reload " + std::to_string(result.reports_reloaded) + ", " +
                      std::to_string(result.reports_reloaded_right) + " with the transmitted sign");
    if (test.want_degenerate >= 0)
      tally.check(static_cast<int>(result.degenerate_rises) == test.want_degenerate &&
                      (!test.reload_lead || !result.degenerate_final),
                  label + " model degenerate reports " + std::to_string(result.degenerate_rises) + ", expected " +
                      std::to_string(test.want_degenerate) + ", set at the end " +
                      std::to_string(result.degenerate_final));
    if (test.reload_mark_at != UINT64_MAX) {
      // the next preamble with pattern B after the mark lies within one frame of it
      const uint64_t frame_beats =
          (test.cfg.frame_len / SYM_PER_BEAT) * (1 + test.source.b_absent_to - test.source.b_absent_from) + 16;
      std::printf("     %s: reload mark at beat %llu, hand-over at step %llu, model reports %llu before it, "
                  "%llu after it with %llu of the transmitted sign\n",
                  test.name.c_str(), static_cast<unsigned long long>(test.reload_mark_at),
                  static_cast<unsigned long long>(result.mark_handover),
                  static_cast<unsigned long long>(result.reports_marked),
                  static_cast<unsigned long long>(result.reports_resolved),
                  static_cast<unsigned long long>(result.reports_resolved_right));
      tally.check(result.mark_handover != UINT64_MAX && result.mark_handover <= test.reload_mark_at + frame_beats,
                  label + " model hand-over at the first hit after the reload mark, step " +
                      std::to_string(result.mark_handover));
      if (test.reload_mark_second != UINT64_MAX) {
        std::printf("     %s: second mark at beat %llu, next hand-over at step %llu, %llu of its six beats unerased\n",
                    test.name.c_str(), static_cast<unsigned long long>(test.reload_mark_second),
                    static_cast<unsigned long long>(result.second_handover),
                    static_cast<unsigned long long>(result.second_unerased));
        tally.check(result.second_handover != UINT64_MAX &&
                        result.second_handover <= test.reload_mark_second + frame_beats,
                    label + " model hand-over at the first hit after the second mark, step " +
                        std::to_string(result.second_handover));
        tally.check(result.second_unerased == 0,
                    label + " unit beats after the second mark without every erase bit: " +
                        std::to_string(result.second_unerased));
      }
      if (test.cfg.pilots_on && test.reload_mark_second == UINT64_MAX)
        tally.check(result.reports_marked == 0 && result.reports_resolved > 0 &&
                        result.reports_resolved_right == result.reports_resolved,
                    label + " model pilot reports from the reload mark to the hand-over " +
                        std::to_string(result.reports_marked) + ", after it " +
                        std::to_string(result.reports_resolved) + " with " +
                        std::to_string(result.reports_resolved_right) + " of the transmitted sign");
    }
    if (test.want_handovers >= 0 || test.want_maps >= 0) {
      std::string frames;
      for (uint32_t frame : result.handover_frames) frames += " " + std::to_string(frame);
      frames += ", map requests in frames";
      for (uint32_t frame : result.map_frames) frames += " " + std::to_string(frame);
      std::printf("     %s: hand-overs in transmitted frames%s, last map %d %u %u\n", test.name.c_str(), frames.c_str(),
                  result.last_map.swap, result.last_map.delay_x, result.last_map.delay_y);
    }
    if (test.want_handovers >= 0)
      tally.check(static_cast<int>(result.handovers) == test.want_handovers,
                  label + " model hand-overs " + std::to_string(result.handovers) + ", expected " +
                      std::to_string(test.want_handovers));
    if (test.want_maps >= 0)
      tally.check(static_cast<int>(result.map_frames.size()) == test.want_maps &&
                      (test.want_maps == 0 || (result.last_map.swap == test.want_map.swap &&
                                               result.last_map.delay_x == test.want_map.delay_x &&
                                               result.last_map.delay_y == test.want_map.delay_y)),
                  label + " model map requests " + std::to_string(result.map_frames.size()) + ", last " +
                      std::to_string(result.last_map.swap) + " " + std::to_string(result.last_map.delay_x) + " " +
                      std::to_string(result.last_map.delay_y) + ", expected " + std::to_string(test.want_maps) +
                      " ending with " + std::to_string(test.want_map.swap) + " " +
                      std::to_string(test.want_map.delay_x) + " " + std::to_string(test.want_map.delay_y));
    if (test.source.b_absent_to > test.source.b_absent_from) {
      // nothing resolved from a preamble without B, and a hand-over at the first one with it
      const uint32_t from = test.source.b_absent_from;
      const uint32_t to = test.source.b_absent_to;
      bool resolved_absent = false;
      for (uint32_t frame : result.handover_frames) resolved_absent |= frame >= from && frame < to;
      for (uint32_t frame : result.map_frames) resolved_absent |= frame >= from && frame < to;
      const bool returned =
          std::find(result.handover_frames.begin(), result.handover_frames.end(), to) != result.handover_frames.end();
      tally.check(!resolved_absent && returned,
                  label + " model hand-over or map request in a frame without pattern B, or none in frame " +
                      std::to_string(to));
      tally.check(result.reports_absent == 0,
                  label + " model pilot reports while the last hit had no pattern B: " +
                      std::to_string(result.reports_absent));
    }
    if (test.erase_until_resolved)
      tally.check(result.handovers > 0 && result.unerased_early == 0,
                  label + " unit beats before the first hand-over without every erase bit: " +
                      std::to_string(result.unerased_early));
    if (test.want_final != FsyState::search)
      tally.check(result.truth.empty() && result.truth_checked > 0,
                  label + " model against the transmitted frame: " +
                      (result.truth_checked ? result.truth : std::string("no lane checked")));
    const bool reached = result.final_state == test.want_final && result.locked_beats > 0;
    tally.check(reached, label + " model final state " + std::to_string(static_cast<int>(result.final_state)) +
                             " after " + std::to_string(result.locked_beats) + " locked steps, expected state " +
                             std::to_string(static_cast<int>(test.want_final)));
    if (test.want_quadrant)
      tally.check(result.handovers > 0 && result.quadrant_seen == test.want_quadrant,
                  label + " model quadrant " + std::to_string(result.quadrant_seen) + ", expected " +
                      std::to_string(test.want_quadrant));
    if (test.want_hold)
      tally.check((result.states_seen >> static_cast<unsigned>(FsyState::hold)) & 1,
                  label + " model never reached FSY_HOLD");
    if (result.beats.empty()) std::printf("PASS %s beats\n", label.c_str());
  }
  return tally.finish();
}
