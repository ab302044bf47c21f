#include <array>
#include <chrono>
#include <complex>
#include <functional>
#include <limits>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <random>
#include <string>
#include <utility>
#include <vector>

#include "Vnsy_top___024root.h"
#include "nsy_channel.h"
#include "nsy_cmp_util.h"
#include "nsy_model_top.h"
#include "nsy_regs.h"
#include "nsy_tb_bench.h"
#include "nsy_tb_controls.h"
#include "nsy_tb_csr_watch.h"
#include "nsy_tb_stamp_check.h"
#include "nsy_tb_sup_watch.h"
#include "nsy_tx.h"

using namespace nsy_model;


namespace {

constexpr double kSymbolRate = 2.5e9;
constexpr uint32_t kCodeword = 256;
constexpr uint32_t kSupFrame = 6;
constexpr uint32_t kSupTrack = 7;
constexpr uint32_t kSupHoldover = 8;

struct ChainSetup {
  bool compare_models = true;
  nsy_env::Mode mode = nsy_env::Mode::SpBpsk;
  double symbol_rate = kSymbolRate;
  unsigned dec_log2 = 0;
  uint32_t frame_len = 1024;
  uint32_t codeword_len = kCodeword;
  bool pilots_on = false;
  uint32_t pilot_spacing = 64;
  double esn0_db = 12.0;
  double ppm = 50.0;
  double carrier_hz = kSymbolRate / 8.0;
  double doppler_hz_per_s = 0.0;
  double pol_rate = 0.0;
  int y_delay = 0;
  bool set_pol = false;
  std::array<std::complex<double>, 4> pol_matrix{1.0, 0.0, 0.0, 1.0};
  // SUP_FADE and SUP_FADE_WIN, reset values unless set
  uint32_t sup_fade = NSY_SUP_FADE_RESET;
  uint32_t sup_fade_win = NSY_SUP_FADE_WIN_RESET;
  uint32_t cfe = NSY_CFE_RESET;
  uint32_t cpe = NSY_CPE_RESET;
  uint32_t eq = NSY_EQ_RESET;
  uint32_t fsy = NSY_FSY_RESET;
  uint32_t sweep_step = NSY_SUP_SWEEP_STEP_RESET;
  uint32_t sweep_span = NSY_SUP_SWEEP_SPAN_RESET;
  uint32_t sup_sweep = NSY_SUP_SWEEP_RESET;
  uint32_t sweep_timeout = NSY_SUP_TMO_SWEEP_RESET;
  double linewidth_hz = 300e3;
  double density = 0.9;
  double ready = 0.75;
  uint32_t freq_thresh = 0xffff;
  uint32_t vv_thresh = 0x200;
  uint64_t seed = 1;
  // loss budget: decisions taken from the model chain, with one stage in floating point
  bool budget = false;
  FloatStage float_stage = FloatStage::none;
};

int64_t to_signed(uint64_t value, unsigned width) {
  return static_cast<int64_t>(value << (64 - width)) >> (64 - width);
}

unsigned mode_code(nsy_env::Mode mode) { return static_cast<unsigned>(mode); }

// a delivered codeword as the sink took it
struct Delivered {
  uint32_t fnum;
  uint32_t index;
  std::vector<int> llrs;
  uint64_t cycle;
  bool tracking;
  // delivered after the frame numbering broke, so its alignment is unknown
  bool after_break;
};

class Chain {
 public:
  Chain(const ChainSetup& setup, Bench& bench)
      : setup_(setup),
        bench_(bench),
        top_(bench.top()),
        rng_(setup.seed ^ 0x5a5a),
        tx_(tx_config()),
        channel_(channel_config(), tx_),
        ain_board_("nsy_ain"),
        ddc_board_("nsy_ddc"),
        pol_board_("nsy_pol"),
        tr_board_("nsy_tr"),
        eq_board_("nsy_eq"),
        cfe_board_("nsy_cfe"),
        cpe_board_("nsy_cpe"),
        fsy_board_("nsy_fsy"),
        llr_board_("nsy_llr"),
        sup_watch_(bench.top()) {
    bench_.set_driver([this] { drive(); });
    bench_.set_monitor([this] { monitor(); });
    model_.set_float(setup.float_stage);
  }

  // mode and settings through the register map, applied by a retune
  bool program() {
    const double sps = nsy_env::kConverterRate / setup_.symbol_rate;
    const double sps_ddc = sps / static_cast<double>(1u << setup_.dec_log2);
    const uint32_t step = static_cast<uint32_t>(std::llround(4294967296.0 / sps_ddc));
    const uint32_t recip = static_cast<uint32_t>(std::llround(281474976710656.0 / step));
    const uint32_t scale = static_cast<uint32_t>(std::llround(sps * 2048.0));
    ApbMaster<Vnsy_top>& apb = bench_.apb();
    bool ok = true;
    ok &= apb.write(NSY_MODE_OFFSET,
                    (mode_code(setup_.mode) << NSY_MODE_MODE_SHIFT) | (setup_.dec_log2 << NSY_MODE_DEC_LOG2_SHIFT));
    ok &= apb.write(NSY_NCO_FREQ_OFFSET, 0);
    ok &= apb.write(NSY_TR_STEP_OFFSET, step);
    ok &= apb.write(NSY_TR_STEP_RECIP_OFFSET, recip);
    ok &= apb.write(NSY_CFE_FRONT_SCALE_OFFSET, scale);
    ok &= apb.write(NSY_FRAME_LEN_OFFSET, setup_.frame_len << NSY_FRAME_LEN_LEN_SHIFT);
    ok &= apb.write(NSY_PILOT_OFFSET, (setup_.pilots_on ? NSY_PILOT_EN_MASK : 0u) |
                                          (setup_.pilot_spacing << NSY_PILOT_SPACING_SHIFT));
    if (setup_.sup_fade != NSY_SUP_FADE_RESET) ok &= apb.write(NSY_SUP_FADE_OFFSET, setup_.sup_fade);
    if (setup_.sup_fade_win != NSY_SUP_FADE_WIN_RESET) ok &= apb.write(NSY_SUP_FADE_WIN_OFFSET, setup_.sup_fade_win);
    ok &= apb.write(NSY_LLR_NCW_OFFSET, setup_.codeword_len << NSY_LLR_NCW_NCW_SHIFT);
    // The converter runs about 15 dB below the AGC target, which the reset decay shift
    // cannot close within the reset AGC timeout, so the decay is shortened.
    ok &= apb.write(NSY_AIN_AGC_OFFSET, (1u << NSY_AIN_AGC_EN_SHIFT) | (0xAu << NSY_AIN_AGC_DC_SHIFT_SHIFT) |
                                            (4u << NSY_AIN_AGC_ATTACK_SHIFT) | (7u << NSY_AIN_AGC_DECAY_SHIFT) |
                                            (0x2000u << NSY_AIN_AGC_TARGET_SHIFT));
    // The reset carrier thresholds cannot be met in SP-BPSK. An ideal window of 32 symbols
    // at modulus 256 gives vv_mag 1,024, so VV is set to half of that, and the variance
    // criterion is opened fully because its noise floor at 12 dB is far above any usable value.
    ok &= apb.write(NSY_SUP_THR_CARRIER_OFFSET, (setup_.freq_thresh << NSY_SUP_THR_CARRIER_FREQ_SHIFT) |
                                                    (setup_.vv_thresh << NSY_SUP_THR_CARRIER_VV_SHIFT));
    if (setup_.cfe != NSY_CFE_RESET) ok &= apb.write(NSY_CFE_OFFSET, setup_.cfe);
    if (setup_.cpe != NSY_CPE_RESET) ok &= apb.write(NSY_CPE_OFFSET, setup_.cpe);
    if (setup_.eq != NSY_EQ_RESET) ok &= apb.write(NSY_EQ_OFFSET, setup_.eq);
    if (setup_.fsy != NSY_FSY_RESET) ok &= apb.write(NSY_FSY_OFFSET, setup_.fsy);
    if (setup_.sweep_step != NSY_SUP_SWEEP_STEP_RESET) ok &= apb.write(NSY_SUP_SWEEP_STEP_OFFSET, setup_.sweep_step);
    if (setup_.sweep_span != NSY_SUP_SWEEP_SPAN_RESET) ok &= apb.write(NSY_SUP_SWEEP_SPAN_OFFSET, setup_.sweep_span);
    if (setup_.sup_sweep != NSY_SUP_SWEEP_RESET) ok &= apb.write(NSY_SUP_SWEEP_OFFSET, setup_.sup_sweep);
    if (setup_.sweep_timeout != NSY_SUP_TMO_SWEEP_RESET)
      ok &= apb.write(NSY_SUP_TMO_SWEEP_OFFSET, setup_.sweep_timeout);
    ok &= apb.write(NSY_IRQ_ENABLE_OFFSET, NSY_IRQ_ENABLE_LOCK_MASK | NSY_IRQ_ENABLE_LOSS_MASK);
    ok &= apb.write(NSY_COMMAND_OFFSET, NSY_COMMAND_RETUNE_MASK);
    return ok;
  }

  uint32_t read(uint32_t offset) {
    uint32_t value = 0;
    if (!bench_.apb().read(offset, value)) ++apb_failures_;
    return value;
  }

  // runs until enough whole frames have been delivered after the first matched one
  void run(long min_cycles, long max_cycles, unsigned frames_wanted) {
    const long start = static_cast<long>(bench_.cycle());
    while (static_cast<long>(bench_.cycle()) - start < max_cycles &&
           (frames_complete_ < frames_wanted || static_cast<long>(bench_.cycle()) - start < min_cycles) &&
           !(stop_errors_ > 0 && track_errors_ >= stop_errors_) && !(stop_bits_ > 0 && track_bits_ >= stop_bits_)) {
      bench_.tick();
      if (bench_.cycle() % report_every_ == 0) status_line();
    }
  }

  void status_line() {
    const uint32_t state = read(NSY_SUP_STATE_OFFSET);
    const int32_t front = static_cast<int32_t>(read(NSY_DDC_FREQ_OFFSET));
    const int32_t residual = static_cast<int32_t>(read(NSY_CFE_FREQ_OFFSET));
    const uint32_t cfe = read(NSY_CFE_STATUS_OFFSET);
    const uint32_t cpe = read(NSY_CPE_STATUS_OFFSET);
    std::printf("     cycle %6llu: sup state %u locks 0x%02x, front %.1f MHz, cfe %.1f MHz var %u, vv %u%s%s, "
                "codewords %ld, frames %u, bit errors %ld\n",
                static_cast<unsigned long long>(bench_.cycle()), state & NSY_SUP_STATE_STATE_MASK,
                (state & NSY_SUP_STATE_LOCKS_MASK) >> NSY_SUP_STATE_LOCKS_SHIFT,
                front / 4294967296.0 * nsy_env::kConverterRate / 1e6,
                residual / 4294967296.0 * setup_.symbol_rate / 1e6,
                cfe & NSY_CFE_STATUS_VARIANCE_MASK, cpe & NSY_CPE_STATUS_VV_MAG_MASK,
                (cpe & NSY_CPE_STATUS_RESOLVED_MASK) ? " resolved" : "", dd_started() ? ", DD-LMS" : "",
                codewords_, frames_complete_,
                bit_errors_);
  }

  // reset asserted between clock edges with the chain running
  void reset_in_traffic(Score& score) {
    top_.clk = 0;
    top_.rst_n = 0;
    top_.eval();
    bench_.expect_quiet(score);
    for (int cycle = 0; cycle < 6; ++cycle) {
      bench_.tick();
      bench_.expect_quiet(score);
    }

    // a converter word and an APB read from the first cycle after release
    top_.rst_n = 1;
    force_valid_ = 8;
    first_word_taken_ = false;
    uint32_t id = 0;
    const bool ok = bench_.apb().read(NSY_ID_OFFSET, id);
    score.check(ok && id == NSY_BLOCK_ID, "APB read of ID with the first converter word after a reset in traffic");
    score.check(first_word_taken_, "converter word presented in the first cycle after reset release");
    uint32_t n_cw = 0;
    bench_.apb().read(NSY_LLR_NCW_OFFSET, n_cw);
    score.check(n_cw == NSY_LLR_NCW_RESET, "LLR_NCW is back at its reset value after a reset in traffic");
    current_fnum_valid_ = false;
    cw_index_ = 0;
    frame_offset_valid_ = false;
    frames_complete_ = 0;
    partial_.clear();
    early_.clear();
    delivered_.clear();
    numbering_broken_ = false;
    bit_errors_ = 0;
    bits_compared_ = 0;
    erased_ = 0;
    track_errors_ = 0;
    track_bits_ = 0;
    track_zeros_ = 0;
    track_start_valid_ = false;
  }

  void finish(Score& score, unsigned frames_wanted, bool after_reset) {
    const uint32_t fsy = read(NSY_FSY_STATUS_OFFSET);
    const uint32_t state = read(NSY_SUP_STATE_OFFSET);
    const uint32_t irq = read(NSY_IRQ_STATUS_OFFSET);
    char text[200];
    std::snprintf(text, sizeof(text), "%sframe lock: FSY_STATUS 0x%08x, SUP_STATE 0x%08x, IRQ_STATUS 0x%08x",
                  after_reset ? "after reset, " : "", fsy, state, irq);
    std::printf("     %s\n", text);
    score.check((fsy & NSY_FSY_STATUS_LOCKED_MASK) && (state & NSY_SUP_STATE_STATE_MASK) == kSupTrack &&
                    (irq & NSY_IRQ_STATUS_LOCK_MASK),
                text);
    std::snprintf(text, sizeof(text), "%s%u whole frames delivered and matched, %ld codewords", after_reset ? "after reset, " : "",
                  frames_complete_, codewords_);
    std::printf("     %s\n", text);
    score.check(frames_complete_ >= frames_wanted, text);
    std::snprintf(text, sizeof(text), "%sbit errors %ld in %ld hard decisions, %ld zero LLRs",
                  after_reset ? "after reset, " : "", bit_errors_, bits_compared_, erased_);
    std::printf("     %s\n", text);
    std::printf("     of which delivered in SUP_TRACK: %ld bit errors in %ld hard decisions\n", track_errors_, track_bits_);
    score.check(bits_compared_ > 0 && bit_errors_ == 0, text);
  }

  void finish_models(nsy_cmp::Tally& tally) {
    std::printf(
        "     model comparison: each unit model takes the cfg values that nsy_csr presents at its ports, the\n"
        "     ctl and fade values of the nsy_sup model and the cross-unit feedback nets of the block. The nsy_sup\n"
        "     model takes the unit statuses of the block. Data inputs are chained model to model.\n");
    sup_watch_.finish(tally);
    owed(ain_board_, model_.ain_expected, tally);
    owed(ddc_board_, model_.ddc_expected, tally);
    owed(pol_board_, model_.pol_expected, tally);
    owed(tr_board_, model_.tr_expected, tally);
    owed(eq_board_, model_.eq_expected, tally);
    owed(cfe_board_, model_.cfe_expected, tally);
    owed(cpe_board_, model_.cpe_expected, tally);
    owed(fsy_board_, model_.fsy_expected, tally);
    if (model_.codewords().size() > 4) llr_board_.error(std::to_string(model_.codewords().size()) +
                                                        " model codewords never delivered at the end");
    llr_board_.finish(tally);
    if (model_.starved()) tally.fail("model chain: " + model_.starved_text());
  }

  void report_every(uint64_t cycles) { report_every_ = cycles; }

  // model symbols of every nsy_cpe output beat, with the clock the block presents it in
  struct CpeRecord {
    uint64_t clock;
    bool modelled;
    SymBeat beat;
  };
  void record_cpe(bool on) { record_cpe_ = on; }
  const std::vector<CpeRecord>& cpe_record() const { return cpe_record_; }

  // called every cycle before the edge, after the converter word is driven
  void set_cycle_hook(std::function<void()> hook) { cycle_hook_ = std::move(hook); }

  void settle_frames(long frames) { settle_frames_ = frames; }

  // runs until done() holds, checked every 64 cycles, or max_cycles pass
  bool run_until(const std::function<bool()>& done, long max_cycles) {
    const long start = static_cast<long>(bench_.cycle());
    while (static_cast<long>(bench_.cycle()) - start < max_cycles) {
      bench_.tick();
      if (bench_.cycle() % report_every_ == 0) status_line();
      if (bench_.cycle() % 64 == 0 && done()) return true;
    }
    return false;
  }

  nsy_env::Channel& channel() { return channel_; }
  void stall(bool on) { stalled_ = on; }
  long frames_cut() const { return frames_cut_; }
  const nsy_env::Transmitter& tx() const { return tx_; }
  nsy_env::Transmitter& transmitter() { return tx_; }
  const std::vector<Delivered>& delivered() const { return delivered_; }
  bool aligned() const { return frame_offset_valid_; }
  long frame_offset() const { return frame_offset_; }
  unsigned frames_complete() const { return frames_complete_; }
  bool tracking() const { return PROBE(sup_state) == kSupTrack; }
  unsigned sup_state() const { return PROBE(sup_state); }
  uint64_t degenerate_rises() const { return sup_watch_.degenerate_rises(); }
  uint64_t reload_runs() const { return sup_watch_.reloads(); }
  long eq_inputs() const { return eq_inputs_; }
  bool carrier_gear() const { return PROBE(cfe_track); }
  // the DD setting of nsy_eq: EQ.DD_LMS as written and the DD start of nsy_sup
  bool dd_started() const {
    return (setup_.eq & NSY_EQ_DD_LMS_MASK) && PROBE(eq_dd_en) && !PROBE(eq_dd_wait);
  }
  const ChainSetup& setup() const { return setup_; }
  Top& model() { return model_; }

  // counts nsy_fsy output beats received in [from, to) without the fade bit, and beats
  // marked outside that span widened by early on both sides
  void watch_fade(double from, double to, double early) {
    watch_fade_ = true;
    watch_from_ = from;
    watch_to_ = to;
    watch_early_ = early;
  }
  long marks_due() const { return marks_due_; }

  // position steps at the nsy_fsy output, realign reports and stream X pilot reports, each
  // with the receive time of its beat
  struct PositionStep {
    double time;
    int delta;
    uint32_t fnum;
    uint32_t pos;
  };
  struct PilotReport {
    double time;
    int re;
    int im;
  };
  void watch_alignment() { watch_alignment_ = true; }
  const std::vector<PositionStep>& position_steps() const { return position_steps_; }
  const std::vector<double>& realigns() const { return realigns_; }
  const std::vector<PilotReport>& pilot_reports() const { return pilot_reports_; }
  // receive time of the converter beat with this tag, negative if none was seen
  double tag_time(uint16_t tag) const { return tag_time_[tag]; }
  long marks_missed() const { return marks_missed_; }
  long marks_stray() const { return marks_stray_; }

  // transmitted symbol index of every LLR of a codeword of transmitted frame frame
  std::vector<uint64_t> llr_symbols(uint32_t frame, uint32_t index) const {
    if (payload_pos_.empty()) {
      for (uint32_t pos = 0; pos < setup_.frame_len; ++pos)
        if (nsy_env::symbol_class(pos, setup_.pilots_on, setup_.pilot_spacing) == nsy_env::SymClass::Payload)
          payload_pos_.push_back(pos);
    }
    const uint32_t per_symbol = nsy_env::bits_per_symbol_time(setup_.mode);
    std::vector<uint64_t> out(setup_.codeword_len);
    for (uint32_t k = 0; k < setup_.codeword_len; ++k) {
      const uint32_t payload = (index * setup_.codeword_len + k) / per_symbol;
      out[k] = static_cast<uint64_t>(frame) * setup_.frame_len + payload_pos_.at(payload);
    }
    return out;
  }

  std::vector<uint8_t> transmitted(uint32_t frame, uint32_t index) const {
    if (frame >= tx_.frames_started() || index >= tx_.codewords_per_frame(setup_.codeword_len)) return {};
    if (tx_.frame_bits(frame).size() < (index + 1) * static_cast<size_t>(setup_.codeword_len)) return {};
    return tx_.codeword_bits(frame, setup_.codeword_len, index);
  }

  void stop_at(long errors, long bits) {
    stop_errors_ = errors;
    stop_bits_ = bits;
  }

  long bit_errors() const { return bit_errors_; }
  long track_errors() const { return track_errors_; }
  long track_bits() const { return track_bits_; }
  long track_zeros() const { return track_zeros_; }
  long bits_compared() const { return bits_compared_; }
  int apb_failures() const { return apb_failures_; }
  long stream_errors() const { return stream_errors_; }
  long exchange_marks() const { return exchange_marks_; }
  long frame_errors() const { return frame_errors_; }

 private:
  nsy_env::TxConfig tx_config() const {
    nsy_env::TxConfig config;
    config.mode = setup_.mode;
    config.frame_len = setup_.frame_len;
    config.pilots_on = setup_.pilots_on;
    config.pilot_spacing = setup_.pilot_spacing;
    config.payload_seed = static_cast<uint32_t>(setup_.seed) | 1u;
    return config;
  }

  nsy_env::ChannelConfig channel_config() const {
    nsy_env::ChannelConfig config;
    config.symbol_rate = setup_.symbol_rate;
    config.doppler_hz_per_s = setup_.doppler_hz_per_s;
    config.pol_rate = setup_.pol_rate;
    config.y_delay = setup_.y_delay;
    config.set_pol = setup_.set_pol;
    config.pol_matrix = setup_.pol_matrix;
    config.clock_ppm = setup_.ppm;
    config.carrier_hz = setup_.carrier_hz;
    config.tx_linewidth_hz = setup_.linewidth_hz;
    config.lo_linewidth_hz = setup_.linewidth_hz;
    config.random_pol = true;
    config.esn0_db = setup_.esn0_db;
    config.seed = setup_.seed;
    return config;
  }

  void drive() {
    const bool valid = force_valid_ > 0 || uniform() < setup_.density;
    if (force_valid_ > 0) --force_valid_;
    top_.adc_valid = valid;
    if (valid) {
      channel_.next_beat(adc_beat_);
      if (dump_codes_) dump_converter_beat();
      uint32_t words[nsy_env::kAdcWords];
      nsy_env::Channel::pack(adc_beat_, words);
      for (int word = 0; word < nsy_env::kAdcWords; ++word) top_.adc_data[word] = words[word];
    }
    top_.m_axis_tready = !stalled_ && uniform() < setup_.ready;
  }

  double uniform() { return std::uniform_real_distribution<double>(0.0, 1.0)(rng_); }

  // one expected beat at a time, so a flush can drop what the block never delivers
  template <class Beat, class Port>
  void seen(nsy_cmp::Scoreboard<Beat>& board, std::deque<Beat>& expected, bool valid, const Port& port) {
    if (!valid) return;
    if (!expected.empty()) {
      board.expect(expected.front());
      expected.pop_front();
    }
    board.seen(from_port<Beat>(port));
  }

  template <class Beat>
  void owed(nsy_cmp::Scoreboard<Beat>& board, const std::deque<Beat>& expected, nsy_cmp::Tally& tally) {
    const std::size_t in_flight = 64;
    if (expected.size() > in_flight)
      board.error(std::to_string(expected.size()) + " model beats never seen from the block at the end");
    board.finish(tally);
  }

  // every cycle before the edge, with the values the units sample at that edge
  void monitor() {
    if (cycle_hook_) cycle_hook_();
    const bool in_reset = !PROBE(rst_sync_n);
    if (!in_reset && top_.adc_valid && !seen_release_) first_word_taken_ = true;
    seen_release_ = !in_reset;
    axis_monitor();
    if (!in_reset && PROBE(tr_valid)) ++eq_inputs_;
    if (!in_reset && PROBE(cfe_valid) && PROBE(cfe_exchange)) ++exchange_marks_;
    if (in_reset) ain_flush_q_ = false;
    else fade_marks();
    if (watch_alignment_ && !in_reset) alignment_marks();
    if (trace_ && !in_reset) trace_beats();
    if (align_trace_ && !in_reset) trace_alignment();
    if (carrier_trace_ && !in_reset) trace_carrier();
    if (dump_beats_ && !in_reset) dump_stage_beats();
    if (!setup_.compare_models) return;
    TopControls controls = probe_controls(top_);
    sup_watch_.cycle(bench_.cycle(), in_reset, controls);
    if (in_reset) {
      model_.reset();
      return;
    }

    // rtl unit outputs against the model beats already produced, except in the loss budget,
    // where a floating-point stage makes the model depart from the block on purpose
    if (setup_.budget) {
      model_cycle(controls);
      return;
    }
    seen(ain_board_, model_.ain_expected, PROBE(ain_valid), PROBE(ain_beat));
    seen(ddc_board_, model_.ddc_expected, PROBE(ddc_valid), PROBE(ddc_beat));
    seen(pol_board_, model_.pol_expected, PROBE(pol_valid), PROBE(pol_beat));
    seen(tr_board_, model_.tr_expected, PROBE(tr_valid), PROBE(tr_beat));
    seen(eq_board_, model_.eq_expected, PROBE(eq_valid), PROBE(eq_beat));
    seen(cfe_board_, model_.cfe_expected, PROBE(cfe_valid), PROBE(cfe_beat));
    if (record_cpe_ && PROBE(cpe_valid))
      cpe_record_.push_back({bench_.cycle(), !model_.cpe_expected.empty(),
                             model_.cpe_expected.empty() ? SymBeat{} : model_.cpe_expected.front()});
    seen(cpe_board_, model_.cpe_expected, PROBE(cpe_valid), PROBE(cpe_beat));
    seen(fsy_board_, model_.fsy_expected, PROBE(fsy_valid), PROBE(fsy_beat));

    model_cycle(controls);
  }

  void model_cycle(const TopControls& controls) {
    std::array<bool, TOP_UNITS> input_valid{};
    input_valid[top_ain] = top_.adc_valid;
    input_valid[top_ddc] = PROBE(ain_valid);
    input_valid[top_pol] = PROBE(ddc_valid);
    input_valid[top_tr] = PROBE(pol_valid);
    input_valid[top_eq] = PROBE(tr_valid);
    input_valid[top_cfe] = PROBE(eq_valid);
    input_valid[top_cpe] = PROBE(cfe_valid);
    input_valid[top_fsy] = PROBE(cpe_valid);
    input_valid[top_llr] = PROBE(fsy_valid);
    AdcBeat adc;
    if (top_.adc_valid) adc = from_port<AdcBeat>(top_.adc_data);
    model_.cycle(controls, input_valid, adc);
  }

  // codewords as the sink takes them
  void axis_monitor() {
    if (!top_.m_axis_tvalid || !top_.m_axis_tready || !PROBE(rst_sync_n)) return;
    LlrBeat beat;
    for (unsigned i = 0; i < LLR_PER_BEAT; ++i) {
      const unsigned bit = LLR_W * i;
      uint32_t raw = 0;
      for (unsigned k = 0; k < LLR_W; ++k) raw |= ((top_.m_axis_tdata[(bit + k) / 32] >> ((bit + k) % 32)) & 1u) << k;
      beat.llr[i] = static_cast<int8_t>(to_signed(raw, LLR_W));
    }
    beat.cw_start = top_.m_axis_tuser & 1u;
    beat.erasure = (top_.m_axis_tuser >> 1) & 1u;
    beat.fnum = static_cast<uint32_t>(top_.m_axis_tuser >> 2);
    beat.last = top_.m_axis_tlast;

    if (partial_.empty() != beat.cw_start) stream_error("codeword start flag out of place");
    if (!partial_.empty() && beat.fnum != partial_.front().fnum) stream_error("frame number changed inside a codeword");
    bool erased = false;
    for (int8_t llr : beat.llr) erased |= llr == 0;
    if (beat.erasure && !erased) stream_error("tuser erasure bit set on a beat without a zero LLR");
    partial_.push_back(beat);
    if (partial_.size() > setup_.codeword_len / LLR_PER_BEAT) stream_error("codeword longer than N_cw without tlast");
    if (!beat.last) return;
    if (partial_.size() != setup_.codeword_len / LLR_PER_BEAT) stream_error("tlast before the end of the codeword");
    codeword(partial_);
    partial_.clear();
  }

  void stream_error(const char* what) {
    if (stream_errors_++ < 5)
      std::printf("FAIL: AXI4-Stream codeword rule at cycle %llu: %s\n", static_cast<unsigned long long>(bench_.cycle()),
                  what);
  }

  void codeword(const Codeword& cw) {
    ++codewords_;
    const uint32_t fnum = cw.front().fnum;

    // Frame numbers continuous, codewords counted within each frame. Once the output FIFO
    // has dropped codewords, gaps are expected and a codeword's index is found by its bits.
    const bool dropped = PROBE(llr_drop_count) != 0;
    if (current_fnum_valid_ && fnum != current_fnum_) {
      if (dropped) {
        if (fnum != current_fnum_ + 1 || cw_index_ != tx_.codewords_per_frame(setup_.codeword_len)) ++frames_cut_;
      } else if (fnum != current_fnum_ + 1) {
        frame_error("frame number jumped from " + std::to_string(current_fnum_) + " to " + std::to_string(fnum));
        numbering_broken_ = true;
      }
      if (frame_offset_valid_ && cw_index_ == tx_.codewords_per_frame(setup_.codeword_len)) ++frames_complete_;
      else if (frame_offset_valid_ && !dropped)
        frame_error("frame " + std::to_string(current_fnum_) + " delivered " + std::to_string(cw_index_) +
                    " codewords");
      cw_index_ = 0;
    }
    current_fnum_ = fnum;
    current_fnum_valid_ = true;
    if (dropped && frame_offset_valid_) cw_index_ = best_index(cw, fnum);
    const uint32_t index = cw_index_++;

    if (setup_.compare_models && !setup_.budget) compare_codeword(cw);

    // hard decisions of the non-erased LLRs against the transmitted bits
    // steady tracking: in SUP_TRACK and at least settle_frames_ frames after the first frame
    // delivered there, so the loops have settled in their tracking gears
    bool tracking = PROBE(sup_state) == kSupTrack;
    if (tracking && !track_start_valid_) {
      track_start_valid_ = true;
      track_start_fnum_ = fnum;
    }
    if (tracking && static_cast<int64_t>(fnum) - static_cast<int64_t>(track_start_fnum_) < settle_frames_)
      tracking = false;
    std::vector<int> llrs;
    for (const LlrBeat& beat : cw)
      for (int8_t llr : beat.llr) llrs.push_back(llr);
    if (setup_.budget && frame_offset_valid_) {
      // the model codeword of the same frame in delivery order stands in for the block's
      if (!model_codeword(fnum, llrs)) return;
      const long frame = static_cast<long>(fnum) + frame_offset_;
      if (frame >= 0) resolve_model(llrs, static_cast<uint32_t>(frame), index);
    }
    delivered_.push_back({fnum, index, llrs, bench_.cycle(), tracking, numbering_broken_});
    if (!frame_offset_valid_) {
      long best_errors = -1;
      long best_offset = 0;
      for (uint32_t frame = 0; frame + 1 < tx_.frames_started(); ++frame) {
        const long errors = count_errors(llrs, frame, index, nullptr);
        if (errors >= 0 && (best_errors < 0 || errors < best_errors)) {
          best_errors = errors;
          best_offset = static_cast<long>(frame) - static_cast<long>(fnum);
        }
      }
      long decided = 0;
      for (int llr : llrs) decided += llr != 0;
      if (best_errors < 0 || decided < static_cast<long>(setup_.codeword_len) / 2 || best_errors > decided / 8) {
        early_.push_back({fnum, index, llrs, tracking});
        return;
      }
      frame_offset_ = best_offset;
      frame_offset_valid_ = true;
      std::printf("     first matched codeword: frame %u index %u is transmitted frame %ld, %zu earlier codewords\n",
                  fnum, index, static_cast<long>(fnum) + frame_offset_, early_.size());
      for (const Early& early : early_) check_bits(early.fnum, early.index, early.llrs, false);
      early_.clear();
    }
    check_bits(fnum, index, llrs, tracking);
  }

  bool model_codeword(uint32_t fnum, std::vector<int>& llrs) {
    std::deque<Codeword>& reference = model_.codewords();
    while (!reference.empty() && reference.front().front().fnum != fnum &&
           static_cast<int32_t>(reference.front().front().fnum - fnum) < 0)
      reference.pop_front();
    if (reference.empty() || reference.front().front().fnum != fnum) {
      ++budget_missing_;
      return false;
    }
    llrs.clear();
    for (const LlrBeat& beat : reference.front())
      for (int8_t llr : beat.llr) llrs.push_back(llr);
    reference.pop_front();
    return true;
  }

  // The quadrant of each stream and the stream order come from the block, through nsy_fsy,
  // and do not follow a model whose carrier phase or polarization settled on another of the
  // equivalent solutions, so the model codeword takes the one with the fewest errors.
  void resolve_model(std::vector<int>& llrs, uint32_t frame, uint32_t index) const {
    if (frame >= tx_.frames_started() || index >= tx_.codewords_per_frame(setup_.codeword_len)) return;
    if (tx_.frame_bits(frame).size() < (index + 1) * static_cast<size_t>(setup_.codeword_len)) return;
    const std::vector<uint8_t> bits = tx_.codeword_bits(frame, setup_.codeword_len, index);
    const bool qpsk = nsy_env::is_qpsk(setup_.mode);
    const unsigned streams = nsy_env::bits_per_symbol_time(setup_.mode) / (qpsk ? 2u : 1u);
    const unsigned rails = qpsk ? 2u : 1u;
    const unsigned group = streams * rails;
    const size_t symbols = std::min(llrs.size(), bits.size()) / group;
    // rails of stream s turned by q quarter turns (a half turn in BPSK)
    const auto turned = [&](const std::vector<int>& source, size_t symbol, unsigned stream, unsigned q,
                            unsigned rail) {
      const size_t base = symbol * group + stream * rails;
      if (!qpsk) return q % 2 ? -source[base] : source[base];
      const int re = source[base];
      const int im = source[base + 1];
      const int values[4][2] = {{re, im}, {-im, re}, {-re, -im}, {im, -re}};
      return values[q % 4][rail];
    };
    const unsigned turns = qpsk ? 4u : 2u;
    std::vector<int> best = llrs;
    long best_errors = -1;
    for (unsigned order = 0; order < streams; ++order) {
      std::vector<int> candidate = llrs;
      for (unsigned stream = 0; stream < streams; ++stream) {
        const unsigned from = (stream + order) % streams;
        long fewest = -1;
        unsigned chosen = 0;
        for (unsigned q = 0; q < turns; ++q) {
          long errors = 0;
          for (size_t symbol = 0; symbol < symbols; ++symbol)
            for (unsigned rail = 0; rail < rails; ++rail) {
              const int llr = turned(llrs, symbol, from, q, rail);
              errors += llr != 0 && (llr < 0) != (bits[symbol * group + stream * rails + rail] != 0);
            }
          if (fewest < 0 || errors < fewest) {
            fewest = errors;
            chosen = q;
          }
        }
        for (size_t symbol = 0; symbol < symbols; ++symbol)
          for (unsigned rail = 0; rail < rails; ++rail)
            candidate[symbol * group + stream * rails + rail] = turned(llrs, symbol, from, chosen, rail);
      }
      long errors = 0;
      for (size_t i = 0; i < symbols * group; ++i)
        errors += candidate[i] != 0 && (candidate[i] < 0) != (bits[i] != 0);
      if (best_errors < 0 || errors < best_errors) {
        best_errors = errors;
        best = candidate;
      }
    }
    llrs = best;
  }

 public:
  long budget_missing() const { return budget_missing_; }

 private:
  long budget_missing_ = 0;

  uint32_t best_index(const Codeword& cw, uint32_t fnum) const {
    std::vector<int> llrs;
    for (const LlrBeat& beat : cw)
      for (int8_t llr : beat.llr) llrs.push_back(llr);
    const long frame = static_cast<long>(fnum) + frame_offset_;
    long best = -1;
    uint32_t best_at = cw_index_;
    for (uint32_t index = 0; frame >= 0 && index < tx_.codewords_per_frame(setup_.codeword_len); ++index) {
      const long errors = count_errors(llrs, static_cast<uint32_t>(frame), index, nullptr);
      if (errors >= 0 && (best < 0 || errors < best)) {
        best = errors;
        best_at = index;
      }
    }
    return best_at;
  }

  void check_bits(uint32_t fnum, uint32_t index, const std::vector<int>& llrs, bool tracking) {
    const long frame = static_cast<long>(fnum) + frame_offset_;
    long compared = 0;
    const long errors = frame >= 0 ? count_errors(llrs, static_cast<uint32_t>(frame), index, &compared) : -1;
    if (errors < 0) {
      frame_error("codeword " + std::to_string(index) + " of frame " + std::to_string(fnum) +
                  " has no transmitted counterpart");
      return;
    }
    if (errors > 0 && error_reports_++ < 5)
      std::printf("     %ld bit errors in codeword %u of frame %u (transmitted frame %ld)\n", errors, index, fnum, frame);
    if (trace_ && errors > 0) trace_codeword(fnum, index, llrs, static_cast<uint32_t>(frame));
    bit_errors_ += errors;
    bits_compared_ += compared;
    if (tracking) {
      track_errors_ += errors;
      track_bits_ += compared;
      track_zeros_ += static_cast<long>(llrs.size()) - compared;
    }
    erased_ += static_cast<long>(llrs.size()) - compared;
  }

  long count_errors(const std::vector<int>& llrs, uint32_t frame, uint32_t index, long* compared) const {
    if (frame >= tx_.frames_started() || index >= tx_.codewords_per_frame(setup_.codeword_len)) return -1;
    if (tx_.frame_bits(frame).size() < (index + 1) * static_cast<size_t>(setup_.codeword_len)) return -1;
    const std::vector<uint8_t> bits = tx_.codeword_bits(frame, setup_.codeword_len, index);
    long errors = 0;
    long count = 0;
    for (size_t i = 0; i < llrs.size() && i < bits.size(); ++i) {
      if (llrs[i] == 0) continue;
      ++count;
      errors += (llrs[i] < 0) != (bits[i] != 0);
    }
    if (compared) *compared = count;
    return errors;
  }

  void frame_error(const std::string& what) {
    if (frame_errors_++ < 5) std::printf("FAIL: %s\n", what.c_str());
  }

  // delivered codewords follow the model's committed codewords, dropped ones skipped
  void compare_codeword(const Codeword& cw) {
    std::deque<Codeword>& reference = model_.codewords();
    if (reference.empty()) {
      llr_board_.error("codeword " + std::to_string(codewords_) + " delivered with none committed by the model");
      return;
    }
    std::size_t skip = 0;
    while (skip < reference.size() && !(reference[skip] == cw)) ++skip;
    if (skip == reference.size()) skip = 0;
    const uint32_t drops = PROBE(llr_drop_count);
    if (skip > 0 && drops_seen_ + skip > drops) llr_board_.error("codewords skipped without a drop at the output FIFO");
    drops_seen_ += static_cast<uint32_t>(skip);
    const Codeword& want = reference[skip];
    for (std::size_t beat = 0; beat < cw.size(); ++beat) {
      if (beat < want.size()) llr_board_.expect(want[beat]);
      llr_board_.seen(cw[beat]);
    }
    reference.erase(reference.begin(), reference.begin() + static_cast<std::ptrdiff_t>(skip) + 1);
  }

  struct Early {
    uint32_t fnum;
    uint32_t index;
    std::vector<int> llrs;
    bool tracking;
  };

  const ChainSetup setup_;
  Bench& bench_;
  Vnsy_top& top_;
  std::mt19937_64 rng_;
  nsy_env::Transmitter tx_;
  nsy_env::Channel channel_;
  nsy_env::AdcBeat adc_beat_{};
  Top model_;
  nsy_cmp::Scoreboard<SmpBeat> ain_board_;
  nsy_cmp::Scoreboard<SmpBeat> ddc_board_;
  nsy_cmp::Scoreboard<SmpBeat> pol_board_;
  nsy_cmp::Scoreboard<T2Beat> tr_board_;
  nsy_cmp::Scoreboard<SymBeat> eq_board_;
  nsy_cmp::Scoreboard<SymBeat> cfe_board_;
  nsy_cmp::Scoreboard<SymBeat> cpe_board_;
  nsy_cmp::Scoreboard<FrmBeat> fsy_board_;
  nsy_cmp::Scoreboard<LlrBeat> llr_board_;
  SupWatch sup_watch_;

  int force_valid_ = 0;
  bool seen_release_ = false;
  bool first_word_taken_ = false;
  Codeword partial_;
  long codewords_ = 0;
  bool current_fnum_valid_ = false;
  uint32_t current_fnum_ = 0;
  uint32_t cw_index_ = 0;
  bool frame_offset_valid_ = false;
  long frame_offset_ = 0;
  unsigned frames_complete_ = 0;
  long bit_errors_ = 0;
  long bits_compared_ = 0;
  long erased_ = 0;
  long stream_errors_ = 0;
  long exchange_marks_ = 0;
  long frame_errors_ = 0;
  uint32_t drops_seen_ = 0;
  uint32_t drops_at_codeword_ = 0;
  long frames_cut_ = 0;
  bool stalled_ = false;
  bool numbering_broken_ = false;
  std::vector<Early> early_;
  std::vector<Delivered> delivered_;
  mutable std::vector<uint32_t> payload_pos_;
  long error_reports_ = 0;
  long track_errors_ = 0;
  long track_bits_ = 0;
  long track_zeros_ = 0;
  int apb_failures_ = 0;
  long stop_errors_ = 0;
  long settle_frames_ = 0;
  bool track_start_valid_ = false;
  uint32_t track_start_fnum_ = 0;
  long stop_bits_ = 0;
  uint64_t report_every_ = 2000;
  long eq_inputs_ = 0;

  // receive time of every converter-beat tag, and the fade marks of the nsy_fsy output beats
  std::vector<double> tag_time_ = std::vector<double>(1u << 16, -1.0);
  uint32_t tag_count_ = 0;
  bool ain_flush_q_ = false;
  bool watch_fade_ = false;
  double watch_from_ = 0.0;
  double watch_to_ = 0.0;
  double watch_early_ = 0.0;
  long marks_due_ = 0;
  long marks_missed_ = 0;
  long marks_stray_ = 0;

  // nsy_ain registers its flush, so its tags restart on the port flush of the clock before
  void fade_marks() {
    const bool ain_flush = ain_flush_q_;
    ain_flush_q_ = PROBE(ain_flush);
    if (ain_flush) {
      tag_count_ = 0;
    } else if (top_.adc_valid) {
      tag_time_[tag_count_ & 0xffffu] = channel_.time() - 16.0 / nsy_env::kConverterRate;
      ++tag_count_;
    }
    if (power_trace_ && PROBE(power_valid) && PROBE(sup_state) >= kSupTrack) {
      const Fade window = from_port<Fade>(PROBE(fade));
      std::printf("     trace power %.3f us: %u, tag 0x%04x, window %d%d 0x%04x 0x%04x\n",
                  tag_time_[PROBE(power_tag)] * 1e6, PROBE(power), PROBE(power_tag), window.active, window.ended,
                  window.onset, window.finish);
    }
    if (!watch_fade_ || !PROBE(fsy_valid)) return;
    const FrmBeat beat = from_port<FrmBeat>(PROBE(fsy_beat));
    const double t = tag_time_[beat.sym.side.tag];
    if (t < 0.0) return;
    if (t >= watch_from_ && t < watch_to_) {
      ++marks_due_;
      if (!beat.sym.side.fade) ++marks_missed_;
    } else if (beat.sym.side.fade && (t < watch_from_ - watch_early_ || t >= watch_to_ + watch_early_)) {
      ++marks_stray_;
    }
  }

  bool watch_alignment_ = false;
  bool alignment_started_ = false;
  uint32_t alignment_pos_ = 0;
  std::vector<PositionStep> position_steps_;
  std::vector<double> realigns_;
  std::vector<PilotReport> pilot_reports_;

  // A report is shown while nsy_fsy accepts the beat 8 after the reported one, so its time
  // is taken from the tag of the nsy_cpe output beat less 8 beats.
  void alignment_marks() {
    if (PROBE(cpe_valid)) {
      const SymBeat cpe = from_port<SymBeat>(PROBE(cpe_beat));
      const double t = tag_time_[cpe.side.tag] - 64.0 / setup_.symbol_rate;
      if (PROBE(cpe_ref_realign)) realigns_.push_back(t);
      if (PROBE(cpe_ref_pilot) && (PROBE(cpe_ref_present) & 1u))
        pilot_reports_.push_back(
            {t, static_cast<int16_t>(PROBE(cpe_ref_x_re)), static_cast<int16_t>(PROBE(cpe_ref_x_im))});
    }
    if (!PROBE(fsy_valid)) return;
    const FrmBeat beat = from_port<FrmBeat>(PROBE(fsy_beat));
    const uint32_t frame = setup_.frame_len;
    const uint32_t offset = (beat.frm.pos + 2 * frame - alignment_pos_ - 8) % frame;
    if (alignment_started_ && offset != 0) {
      const int delta = static_cast<int>(offset) - (offset > frame / 2 ? static_cast<int>(frame) : 0);
      position_steps_.push_back({tag_time_[beat.sym.side.tag], delta, beat.frm.fnum, beat.frm.pos});
    }
    alignment_pos_ = beat.frm.pos;
    alignment_started_ = true;
  }

  bool trace_ = std::getenv("NSY_CHAIN_TRACE") != nullptr;
  bool power_trace_ = std::getenv("NSY_CHAIN_POWER_TRACE") != nullptr;
  bool trace_started_ = false;
  bool trace_fade_ = false;
  bool trace_erase_ = false;
  bool trace_map_ = false;
  uint32_t trace_slips_ = 0;
  std::array<std::complex<double>, 2> trace_power_{};
  int trace_power_beats_ = 0;
  std::array<double, 3> trace_eq_{};
  int trace_reports_ = 0;
  std::array<double, 2> trace_cpe_{};
  uint32_t trace_pos_ = 0;
  uint32_t trace_state_ = 0;

  // errors of a codeword by bit position within a symbol group of four (DP-QPSK: XI, XQ, YI, YQ)
  void trace_codeword(uint32_t fnum, uint32_t index, const std::vector<int>& llrs, uint32_t frame) const {
    const std::vector<uint8_t> bits = tx_.codeword_bits(frame, setup_.codeword_len, index);
    std::array<long, 4> split{};
    for (size_t i = 0; i < llrs.size() && i < bits.size(); ++i)
      if (llrs[i] != 0) split[i % 4] += (llrs[i] < 0) != (bits[i] != 0);
    std::printf("     trace codeword %u of frame %u: errors by bit %ld %ld %ld %ld\n", index, fnum, split[0], split[1],
                split[2], split[3]);
  }

  // diagnostic trace with NSY_CHAIN_TRACE set: state changes, hand-overs, the pilot reports
  // after a holdover, eq and cpe output levels, and position steps and fade and erase edges
  // at the nsy_fsy output
  void trace_beats() {
    const uint32_t state = PROBE(sup_state);
    if (state != trace_state_)
      std::printf("     trace cycle %llu: sup state %u\n", static_cast<unsigned long long>(bench_.cycle()), state);
    if (trace_state_ == kSupHoldover && state == kSupTrack) trace_reports_ = 16;
    trace_state_ = state;
    const EqMap map = from_port<EqMap>(PROBE(eq_map));
    if (map.valid && !trace_map_)
      std::printf("     trace cycle %llu: map request swap %d delay x %u y %u\n",
                  static_cast<unsigned long long>(bench_.cycle()), map.swap, map.delay_x, map.delay_y);
    trace_map_ = map.valid;
    if (PROBE(cpe_slip_count) != trace_slips_) {
      trace_slips_ = PROBE(cpe_slip_count);
      std::printf("     trace cycle %llu: nsy_cpe slip count %u\n", static_cast<unsigned long long>(bench_.cycle()),
                  trace_slips_);
    }
    // fourth-power phase of each stream at the nsy_cpe input over 16 beats, and their difference
    if (PROBE(cfe_valid)) {
      const SymBeat cfe = from_port<SymBeat>(PROBE(cfe_beat));
      for (size_t lane = 0; lane < cfe.x.size(); ++lane) {
        std::complex<double> x(cfe.x[lane].re, cfe.x[lane].im);
        std::complex<double> y(cfe.y[lane].re, cfe.y[lane].im);
        trace_power_[0] += x * x * x * x;
        trace_power_[1] += y * y * y * y;
      }
      if (++trace_power_beats_ == 16) {
        const double px = std::arg(-trace_power_[0]) / 4.0;
        const double py = std::arg(-trace_power_[1]) / 4.0;
        double diff = py - px;
        while (diff >= M_PI / 4.0) diff -= M_PI / 2.0;
        while (diff < -M_PI / 4.0) diff += M_PI / 2.0;
        std::printf("     trace cycle %llu: cpe input phase x %+.3f y %+.3f, y - x %+.3f rad\n",
                    static_cast<unsigned long long>(bench_.cycle()), px, py, diff);
        trace_power_ = {};
        trace_power_beats_ = 0;
      }
    }
    if (PROBE(cfe_valid) && PROBE(cfe_exchange))
      std::printf("     trace cycle %llu: exchange mark at the nsy_cpe input\n",
                  static_cast<unsigned long long>(bench_.cycle()));
    if (PROBE(cpe_ref_map) && PROBE(cpe_valid))
      std::printf("     trace cycle %llu: map boundary shown to nsy_cpe\n", static_cast<unsigned long long>(bench_.cycle()));
    const uint32_t amb = PROBE(cpe_amb);
    if (amb & 0x10u)
      std::printf("     trace cycle %llu: hand-over quadrant x %u y %u\n", static_cast<unsigned long long>(bench_.cycle()),
                  amb & 3u, (amb >> 2) & 3u);
    if (trace_reports_ > 0 && PROBE(cpe_ref_pilot) && (PROBE(cpe_ref_present) & 1u)) {
      --trace_reports_;
      std::printf("     trace cycle %llu: pilot report x %d %+d\n", static_cast<unsigned long long>(bench_.cycle()),
                  static_cast<int16_t>(PROBE(cpe_ref_x_re)), static_cast<int16_t>(PROBE(cpe_ref_x_im)));
    }
    if (PROBE(eq_valid)) {
      const SymBeat eq = from_port<SymBeat>(PROBE(eq_beat));
      for (const Cplx& x : eq.x) {
        const double power = double(x.re) * x.re + double(x.im) * x.im;
        trace_eq_[0] += power;
        trace_eq_[1] += power * power;
        trace_eq_[2] += 1.0;
      }
    }
    if (PROBE(cpe_valid)) {
      const SymBeat cpe = from_port<SymBeat>(PROBE(cpe_beat));
      for (const Cplx& x : cpe.x) {
        trace_cpe_[0] += std::abs(double(x.re));
        trace_cpe_[1] += std::abs(double(x.im));
      }
    }
    if (bench_.cycle() % 256 == 0 && trace_eq_[0] > 0) {
      std::printf("     trace cycle %llu: eq power %.0f dispersion %.3f, cpe |re| %.1f |im| %.1f\n",
                  static_cast<unsigned long long>(bench_.cycle()), trace_eq_[0] / trace_eq_[2],
                  trace_eq_[1] * trace_eq_[2] / (trace_eq_[0] * trace_eq_[0]), trace_cpe_[0] / trace_eq_[2],
                  trace_cpe_[1] / trace_eq_[2]);
      trace_eq_ = {0.0, 0.0, 0.0};
      trace_cpe_ = {0.0, 0.0};
    }
    if (!PROBE(fsy_valid)) return;
    const FrmBeat beat = from_port<FrmBeat>(PROBE(fsy_beat));
    const uint32_t expect = (trace_pos_ + 8) % setup_.frame_len;
    if (trace_started_ && beat.frm.pos != expect && beat.frm.pos != 0)
      std::printf("     trace cycle %llu: fsy pos %u after %u, frame %u, tag 0x%04x\n",
                  static_cast<unsigned long long>(bench_.cycle()), beat.frm.pos, trace_pos_, beat.frm.fnum,
                  beat.sym.side.tag);
    if (beat.sym.side.fade != trace_fade_)
      std::printf("     trace cycle %llu: fsy fade %d, frame %u pos %u, tag 0x%04x, erase 0x%02x\n",
                  static_cast<unsigned long long>(bench_.cycle()), beat.sym.side.fade, beat.frm.fnum, beat.frm.pos,
                  beat.sym.side.tag, beat.sym.side.erase);
    if ((beat.sym.side.erase != 0) != trace_erase_)
      std::printf("     trace cycle %llu: fsy erase 0x%02x, frame %u pos %u, fade %d\n",
                  static_cast<unsigned long long>(bench_.cycle()), beat.sym.side.erase, beat.frm.fnum, beat.frm.pos,
                  beat.sym.side.fade);
    trace_erase_ = beat.sym.side.erase != 0;
    trace_fade_ = beat.sym.side.fade;
    trace_pos_ = beat.frm.pos;
    trace_started_ = true;
  }
  // carrier trace with NSY_CHAIN_CARRIER_TRACE set: from SUP_FRAME on, per 256 beats, the
  // spread of the nsy_cfe frequency, the nsy_cpe slip flags and unresolved beats, and the phase
  // of the stream X pilot reports, with every report more than 45 degrees off
  bool carrier_trace_ = std::getenv("NSY_CHAIN_CARRIER_TRACE") != nullptr;
  std::array<double, 5> carrier_freq_{};
  std::array<long, 5> carrier_cpe_{};
  std::array<double, 2> carrier_pilot_{};

  void trace_carrier() {
    const unsigned long long cycle = static_cast<unsigned long long>(bench_.cycle());
    if (PROBE(cfe_valid) && PROBE(cfe_loop_en) && PROBE(sup_state) >= kSupFrame) {
      const double freq = static_cast<int32_t>(PROBE(cfe_freq)) / 4294967296.0;
      if (carrier_freq_[0] == 0.0) {
        carrier_freq_[3] = freq;
        carrier_freq_[4] = freq;
      }
      carrier_freq_[0] += 1.0;
      carrier_freq_[1] += freq;
      carrier_freq_[2] += freq * freq;
      carrier_freq_[3] = std::min(carrier_freq_[3], freq);
      carrier_freq_[4] = std::max(carrier_freq_[4], freq);
      if (carrier_freq_[0] == 256.0) {
        const double mean = carrier_freq_[1] / 256.0;
        const double spread = std::sqrt(std::max(0.0, carrier_freq_[2] / 256.0 - mean * mean));
        std::printf("     carrier cycle %llu: gear %d, cfe freq mean %+.6f std %.2e span %.2e, cpe slips %ld unresolved %ld, "
                    "pilots %ld rms %.1f deg\n",
                    cycle, PROBE(cfe_track), mean, spread, carrier_freq_[4] - carrier_freq_[3], carrier_cpe_[0], carrier_cpe_[1],
                    static_cast<long>(carrier_pilot_[0]),
                    carrier_pilot_[0] > 0 ? std::sqrt(carrier_pilot_[1] / carrier_pilot_[0]) : 0.0);
        carrier_freq_ = {};
        carrier_cpe_ = {};
        carrier_pilot_ = {};
      }
    }
    if (PROBE(cpe_valid) && PROBE(sup_state) >= kSupFrame) {
      if (PROBE(cpe_slip)) {
        ++carrier_cpe_[0];
        std::printf("     carrier cycle %llu: cpe slip flag\n", cycle);
      }
      if (!PROBE(cpe_resolved)) ++carrier_cpe_[1];
    }
    if (PROBE(cpe_ref_pilot) && (PROBE(cpe_ref_present) & 1u) && PROBE(sup_state) >= kSupFrame) {
      const double re = static_cast<int16_t>(PROBE(cpe_ref_x_re));
      const double im = static_cast<int16_t>(PROBE(cpe_ref_x_im));
      const double degrees = std::atan2(im, re) * 180.0 / M_PI;
      carrier_pilot_[0] += 1.0;
      carrier_pilot_[1] += degrees * degrees;
      if (std::abs(degrees) > 45.0)
        std::printf("     carrier cycle %llu: pilot report at %+.0f deg\n", cycle, degrees);
    }
  }

  // alignment trace with NSY_CHAIN_ALIGN_TRACE set: the channel symbol at the sampling point of lane 0
  // of each nsy_fsy output beat less the symbol that its frame number and position name, printed when
  // it moves by a tenth of a symbol and every 1,024 beats, with the nsy_tr step and its holdover edges.
  // Filter delays make the difference a constant under lock.
  bool align_trace_ = std::getenv("NSY_CHAIN_ALIGN_TRACE") != nullptr;
  double align_printed_ = 0.0;
  long align_beats_ = 0;

  bool align_holdover_ = false;

  // bits [low, low + width) of a wide probe, width at most 32
  template <class Port>
  static uint32_t probe_bits(const Port& port, unsigned low, unsigned width) {
    uint64_t value = port[low / 32];
    if (low % 32 + width > 32) value |= static_cast<uint64_t>(port[low / 32 + 1]) << 32;
    return static_cast<uint32_t>((value >> (low % 32)) & ((uint64_t{1} << width) - 1));
  }

  void trace_alignment() {
    // nsy_tr status at each holdover edge: step (bits 83 to 114), long-window step and its valid bit (50)
    if (PROBE(tr_holdover) != align_holdover_) {
      align_holdover_ = PROBE(tr_holdover);
      const auto& sts = PROBE(sup_tr_sts);
      const double nominal = static_cast<double>(PROBE(tr_step_nominal));
      std::printf("     align cycle %llu: holdover %d, nsy_tr step %+.3f ppm of nominal, long-window step %+.3f ppm, "
                  "valid %u\n",
                  static_cast<unsigned long long>(bench_.cycle()), align_holdover_,
                  (probe_bits(sts, 83, 32) / nominal - 1.0) * 1e6, (probe_bits(sts, 51, 32) / nominal - 1.0) * 1e6,
                  probe_bits(sts, 50, 1));
    }
    if (!PROBE(fsy_valid) || !frame_offset_valid_) return;
    const FrmBeat beat = from_port<FrmBeat>(PROBE(fsy_beat));
    const double t = tag_time_[beat.sym.side.tag];
    if (t < 0.0) return;
    const double dec = static_cast<double>(1u << setup_.dec_log2);
    const double sample = t + dec * (beat.sym.side.sidx + beat.sym.side.mu / 65536.0) / nsy_env::kConverterRate;
    const double symbol = (sample - channel_.symbol_time(0.0)) * channel_.symbol_rate();
    const double named = (static_cast<double>(beat.frm.fnum) + frame_offset_) * setup_.frame_len + beat.frm.pos;
    const double error = symbol - named;
    if (std::fabs(error - align_printed_) < 0.1 && align_beats_++ % 1024 != 0) return;
    const double step = probe_bits(PROBE(sup_tr_sts), 83, 32) / static_cast<double>(PROBE(tr_step_nominal));
    std::printf("     align cycle %llu: frame %u pos %u tag 0x%04x, %+.3f symbols, nsy_tr step %+.3f ppm, sup state %u%s%s\n",
                static_cast<unsigned long long>(bench_.cycle()), beat.frm.fnum, beat.frm.pos, beat.sym.side.tag, error,
                (step - 1.0) * 1e6, PROBE(sup_state), beat.sym.side.fade ? ", fade" : "",
                beat.sym.side.erase ? ", erased" : "");
    align_printed_ = error;
  }

  // stage dump with NSY_CHAIN_DUMP set, read by dv/scripts/nsy_eq_stage_snr.py: PREFIX.codes
  // holds the converter codes (XI XQ YI YQ per sample), PREFIX.beats the stream X samples of
  // every nsy_tr, nsy_eq, nsy_cfe and nsy_fsy output beat and the hxx taps every 64 beats, and
  // PREFIX.symbols the sign and class of every transmitted symbol
  const char* dump_prefix_ = std::getenv("NSY_CHAIN_DUMP");
  std::FILE* dump_codes_ = dump_prefix_ ? std::fopen((std::string(dump_prefix_) + ".codes").c_str(), "wb") : nullptr;
  std::FILE* dump_beats_ = dump_prefix_ ? std::fopen((std::string(dump_prefix_) + ".beats").c_str(), "w") : nullptr;
  long dump_eq_beats_ = 0;

  void dump_converter_beat() {
    std::array<int8_t, nsy_env::kLanes * nsy_env::kSamplesPerBeat> row{};
    for (int sample = 0; sample < nsy_env::kSamplesPerBeat; ++sample)
      for (int lane = 0; lane < nsy_env::kLanes; ++lane)
        row[sample * nsy_env::kLanes + lane] = adc_beat_.lane[lane][sample];
    std::fwrite(row.data(), 1, row.size(), dump_codes_);
  }

  template <std::size_t N>
  void dump_line(const char* stage, uint16_t tag, const std::array<Cplx, N>& samples, const char* extra) {
    std::fprintf(dump_beats_, "%s %llu %u %u %s", stage, static_cast<unsigned long long>(bench_.cycle()),
                 PROBE(sup_state), tag, extra);
    for (const Cplx& x : samples) std::fprintf(dump_beats_, " %d %d", x.re, x.im);
    std::fprintf(dump_beats_, "\n");
  }

  void dump_stage_beats() {
    if (PROBE(tr_valid)) {
      const T2Beat beat = from_port<T2Beat>(PROBE(tr_beat));
      dump_line("tr", beat.side.tag, beat.x, "-");
    }
    if (PROBE(eq_valid)) {
      const SymBeat beat = from_port<SymBeat>(PROBE(eq_beat));
      dump_line("eq", beat.side.tag, beat.x, "-");
      if (dump_eq_beats_++ % 64 == 0 && setup_.compare_models) {
        std::fprintf(dump_beats_, "taps %llu", static_cast<unsigned long long>(bench_.cycle()));
        for (const auto& acc : model_.eq().taps()[Eq::HXX]) std::fprintf(dump_beats_, " %d %d", acc.re, acc.im);
        std::fprintf(dump_beats_, "\n");
      }
    }
    if (PROBE(cfe_valid)) {
      const SymBeat beat = from_port<SymBeat>(PROBE(cfe_beat));
      dump_line("cfe", beat.side.tag, beat.x, "-");
    }
    if (PROBE(fsy_valid)) {
      const FrmBeat beat = from_port<FrmBeat>(PROBE(fsy_beat));
      char extra[64];
      std::snprintf(extra, sizeof(extra), "%u %u %u", beat.frm.fnum, beat.frm.pos, beat.sym.side.erase);
      dump_line("fsy", beat.sym.side.tag, beat.sym.x, extra);
    }
  }

 public:
  // ends the dump with the transmitted symbols and the frame offset found by the codeword match
  void finish_dump() {
    if (!dump_prefix_) return;
    std::fprintf(dump_beats_, "offset %ld\n", frame_offset_valid_ ? frame_offset_ : 0L);
    std::fclose(dump_codes_);
    std::fclose(dump_beats_);
    dump_codes_ = nullptr;
    dump_beats_ = nullptr;
    std::FILE* out = std::fopen((std::string(dump_prefix_) + ".symbols").c_str(), "wb");
    if (!out) return;
    nsy_env::Transmitter again(tx_config());
    for (uint64_t index = 0; index < tx_.symbols_sent(); ++index) {
      const nsy_env::TxSymbol symbol = again.next();
      const int8_t record[2] = {static_cast<int8_t>(symbol.x.real() > 0 ? 1 : -1), static_cast<int8_t>(symbol.cls)};
      std::fwrite(record, 1, 2, out);
    }
    std::fclose(out);
  }

 private:
  std::function<void()> cycle_hook_;
  bool record_cpe_ = false;
  std::vector<CpeRecord> cpe_record_;
};

// the unit model comparisons count with the bench's own checks
int finish(Score& score, const nsy_cmp::Tally& tally) {
  score.passed += tally.passed();
  score.failed += tally.failed();
  return score.finish();
}

// diagnostic overrides of the channel and thresholds, unused in CI
void overrides(ChainSetup& setup) {
  if (const char* value = std::getenv("NSY_CHAIN_CARRIER_HZ")) setup.carrier_hz = std::atof(value);
  if (const char* value = std::getenv("NSY_CHAIN_PPM")) setup.ppm = std::atof(value);
  if (const char* value = std::getenv("NSY_CHAIN_ESN0_DB")) setup.esn0_db = std::atof(value);
  if (const char* value = std::getenv("NSY_CHAIN_LINEWIDTH_HZ")) setup.linewidth_hz = std::atof(value);
  if (const char* value = std::getenv("NSY_CHAIN_FREQ_THRESH")) setup.freq_thresh = std::strtoul(value, nullptr, 0);
  if (const char* value = std::getenv("NSY_CHAIN_VV_THRESH")) setup.vv_thresh = std::strtoul(value, nullptr, 0);
  if (const char* value = std::getenv("NSY_CHAIN_CFE")) setup.cfe = std::strtoul(value, nullptr, 0);
  if (const char* value = std::getenv("NSY_CHAIN_CPE")) setup.cpe = std::strtoul(value, nullptr, 0);
  if (const char* value = std::getenv("NSY_CHAIN_EQ")) setup.eq = std::strtoul(value, nullptr, 0);
  if (const char* value = std::getenv("NSY_CHAIN_SUP_FADE")) setup.sup_fade = std::strtoul(value, nullptr, 0);
  if (const char* value = std::getenv("NSY_CHAIN_PILOTS")) {
    setup.pilot_spacing = std::strtoul(value, nullptr, 0);
    setup.pilots_on = setup.pilot_spacing != 0;
    if (!setup.pilots_on) setup.pilot_spacing = 64;
  }
}

}  // namespace

int run_chain(uint64_t seed, bool cma_tracking) {
  const auto start = std::chrono::steady_clock::now();
  Score score;
  nsy_cmp::Tally tally;
  ChainSetup setup;
  setup.seed = seed;
  if (cma_tracking) setup.eq = NSY_EQ_RESET & ~NSY_EQ_DD_LMS_MASK;
  overrides(setup);
  std::printf("     equalizer tracking %s, EQ 0x%08x\n", (setup.eq & NSY_EQ_DD_LMS_MASK) ? "DD-LMS" : "CMA", setup.eq);
  std::printf(
      "     SP-BPSK 2.5 GBaud from cold: %+.0f ppm, carrier %.1f MHz (Rs/8 at the default, BPSK estimator range Rs/4), "
      "linewidth %.0f kHz per laser, random polarization, Es/N0 %.1f dB, frame %u, N_cw %u,\n"
      "     AGC decay 7, carrier lock thresholds FREQ 0x%x VV 0x%x\n",
      setup.ppm, setup.carrier_hz / 1e6, setup.linewidth_hz / 1e3, setup.esn0_db, setup.frame_len, kCodeword,
      setup.freq_thresh, setup.vv_thresh);
  {
    Bench bench(seed, false);
    Chain chain(setup, bench);

    // cold reset, then the registers
    bench.top().rst_n = 0;
    for (int cycle = 0; cycle < 8; ++cycle) bench.tick();
    bench.top().rst_n = 1;
    score.check(chain.program(), "APB programming of mode and settings");
    chain.run(20000, 60000, 6);
    chain.finish(score, 6, false);
    chain.finish_dump();

    // reset with the chain running, then acquire again
    chain.reset_in_traffic(score);
    score.check(chain.program(), "APB programming after the reset in traffic");
    chain.run(20000, 60000, 3);
    chain.finish(score, 3, true);

    chain.finish_models(tally);
    score.check(bench.axis_errors() == 0, "AXI4-Stream beats stay stable while stalled");
    score.check(chain.stream_errors() == 0, "AXI4-Stream codeword start, tlast and length");
    score.check(chain.frame_errors() == 0, "frame numbers continuous with whole frames of codewords");
    score.check(chain.apb_failures() == 0, "every status read completed");
    char text[120];
    std::snprintf(text, sizeof(text), "bound checker assertions: %d cycles with a failure", bench.assertion_failures());
    score.check(bench.assertion_failures() == 0, text);
    std::printf("     %llu cycles, %.1f s\n", static_cast<unsigned long long>(bench.cycle()),
                std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count());
  }
  return finish(score, tally);
}

// BER of the hard decisions in steady tracking:
// ber SEED ESN0_DB MIN_ERRORS MAX_BITS MAX_CYCLES SETTLE_FRAMES [dp-qpsk]
// The loss budget counts the decisions of the model chain beside the block instead, with one
// stage in floating point (none, feedback, ddc, interpolator, equalizer, carrier or llr):
// budget SEED ESN0_DB MIN_ERRORS MAX_BITS MAX_CYCLES SETTLE_FRAMES sp-bpsk|dp-qpsk STAGE
int run_ber(int argc, char** argv) {
  Score score;
  ChainSetup setup;
  setup.compare_models = false;
  const bool budget = std::string(argv[1]) == "budget";
  if (budget) {
    setup.compare_models = true;
    setup.budget = true;
    if (argc < 10 || !float_stage_from_name(argv[9], setup.float_stage)) {
      std::printf("FAIL: budget needs a stage: none, feedback, ddc, interpolator, equalizer, carrier or llr\n");
      return 1;
    }
  }
  setup.seed = argc > 2 ? std::strtoull(argv[2], nullptr, 0) : 1;
  overrides(setup);
  setup.esn0_db = argc > 3 ? std::atof(argv[3]) : 7.0;
  const long min_errors = argc > 4 ? std::atol(argv[4]) : 100;
  const long max_bits = argc > 5 ? std::atol(argv[5]) : 2000000;
  const long max_cycles = argc > 6 ? std::atol(argv[6]) : 2000000;
  const long settle = argc > 7 ? std::atol(argv[7]) : 0;
  // DP-QPSK with the carrier at half the QPSK estimator range of Rs/8
  if (argc > 8 && std::string(argv[8]) == "dp-qpsk") {
    setup.mode = nsy_env::Mode::DpQpsk;
    setup.carrier_hz = setup.symbol_rate / 16.0;
  }
  Bench bench(setup.seed, false);
  Chain chain(setup, bench);
  bench.top().rst_n = 0;
  for (int cycle = 0; cycle < 8; ++cycle) bench.tick();
  bench.top().rst_n = 1;
  score.check(chain.program(), "APB programming of mode and settings");
  const uint32_t eq = chain.read(NSY_EQ_OFFSET);
  std::printf("%s eq 0x%08x dd_lms %u\n", argv[1], eq, (eq & NSY_EQ_DD_LMS_MASK) >> NSY_EQ_DD_LMS_SHIFT);
  chain.settle_frames(settle);
  chain.stop_at(min_errors, max_bits);
  chain.report_every(50000);
  uint64_t dd_start = 0;
  chain.set_cycle_hook([&] {
    if (!dd_start && chain.dd_started()) dd_start = bench.cycle();
  });
  chain.run(0, max_cycles, 0xffffffffu);

  // zero when DD-LMS never started or no codeword was counted
  uint64_t counted_from = 0;
  for (const Delivered& codeword : chain.delivered()) {
    if (codeword.tracking) {
      counted_from = codeword.cycle;
      break;
    }
  }
  std::printf("%s dd_start_cycle %llu counted_from_cycle %llu\n", argv[1], static_cast<unsigned long long>(dd_start),
              static_cast<unsigned long long>(counted_from));

  // in steady tracking only, a zero LLR counted as half an error
  const long bits = chain.track_bits() + chain.track_zeros();
  const double errors = static_cast<double>(chain.track_errors()) + 0.5 * static_cast<double>(chain.track_zeros());
  std::printf("%s esn0_db %.3f bits %ld errors %.1f zero_llrs %ld ber %.6e cycles %llu\n", argv[1], setup.esn0_db, bits,
              errors, chain.track_zeros(), bits ? errors / static_cast<double>(bits) : 1.0,
              static_cast<unsigned long long>(bench.cycle()));
  score.check(bits > 0, "hard decisions compared in SUP_TRACK");
  if (budget) {
    char text[160];
    std::snprintf(text, sizeof(text), "model chain: %ld delivered codewords without a model codeword of their frame",
                  chain.budget_missing());
    std::printf("     %s\n", text);
    if (setup.float_stage == FloatStage::none) score.check(chain.budget_missing() == 0, text);
    if (chain.model().starved()) std::printf("     model chain: %s\n", chain.model().starved_text().c_str());
  }
  return score.finish();
}

namespace {

// With the reset tracking gains of the carrier loop (KF_TRK 4, KR_TRK 9) about
// half the decisions in SUP_TRACK are wrong, which test-top-chain shows. These tests
// keep the acquisition gains in tracking so that they reach the feature they test.
ChainSetup feature_setup() {
  ChainSetup setup;
  setup.cfe = (NSY_CFE_RESET & ~(NSY_CFE_KF_TRK_MASK | NSY_CFE_KR_TRK_MASK)) |
              (((NSY_CFE_RESET & NSY_CFE_KF_ACQ_MASK) >> NSY_CFE_KF_ACQ_SHIFT) << NSY_CFE_KF_TRK_SHIFT) |
              (((NSY_CFE_RESET & NSY_CFE_KR_ACQ_MASK) >> NSY_CFE_KR_ACQ_SHIFT) << NSY_CFE_KR_TRK_SHIFT);
  return setup;
}

ChainSetup feature_setup(uint64_t seed) {
  ChainSetup setup = feature_setup();
  setup.seed = seed;
  return setup;
}

constexpr double kLossDb = std::numeric_limits<double>::infinity();
// a single LLR can round to zero, an erased symbol beat gives at least this many in a row
constexpr int kErasedRun = 4;

struct Counts {
  long llrs = 0;
  long zeros = 0;
  long errors = 0;
  // a zero LLR counted as half an error, as in the acceptance runs
  double ber() const { return llrs ? (static_cast<double>(errors) + 0.5 * static_cast<double>(zeros)) / llrs : 1.0; }
};

// every LLR of the aligned codewords with the receive time of its symbol and its transmitted bit
void each_llr(const Chain& chain, const std::function<void(double, int, int)>& visit) {
  if (!chain.aligned()) return;
  const nsy_env::Channel& channel = const_cast<Chain&>(chain).channel();
  for (const Delivered& cw : chain.delivered()) {
    const long frame = static_cast<long>(cw.fnum) + chain.frame_offset();
    if (frame < 0 || cw.after_break) continue;
    const std::vector<uint8_t> bits = chain.transmitted(static_cast<uint32_t>(frame), cw.index);
    if (bits.empty()) continue;
    const std::vector<uint64_t> symbols = chain.llr_symbols(static_cast<uint32_t>(frame), cw.index);
    for (std::size_t k = 0; k < cw.llrs.size() && k < bits.size(); ++k)
      visit(channel.symbol_time(static_cast<double>(symbols[k])), cw.llrs[k], bits[k]);
  }
}

void count(Counts& counts, int llr, int bit) {
  ++counts.llrs;
  if (llr == 0) ++counts.zeros;
  else counts.errors += (llr < 0) != (bit != 0);
}

// LLRs whose transmitted symbols lie in [from, until)
Counts counts_between(const Chain& chain, double from, double until) {
  Counts counts;
  each_llr(chain, [&](double t, int llr, int bit) {
    if (t >= from && t < until) count(counts, llr, bit);
  });
  return counts;
}

using Span = std::pair<double, double>;

// decisions that match neither the transmitted codeword nor its inverse; codewords with a
// symbol in one of the skipped spans are left out, as a slip keeps its rotation until corrected
long misframed(const Chain& chain, double from, const std::vector<Span>& skips) {
  long bad = 0;
  if (!chain.aligned()) return 0;
  const nsy_env::Channel& channel = const_cast<Chain&>(chain).channel();
  for (const Delivered& cw : chain.delivered()) {
    const long frame = static_cast<long>(cw.fnum) + chain.frame_offset();
    if (frame < 0 || cw.after_break) continue;
    const std::vector<uint8_t> bits = chain.transmitted(static_cast<uint32_t>(frame), cw.index);
    if (bits.empty()) continue;
    const std::vector<uint64_t> symbols = chain.llr_symbols(static_cast<uint32_t>(frame), cw.index);
    if (channel.symbol_time(static_cast<double>(symbols.front())) < from) continue;
    bool skipped = false;
    for (const Span& skip : skips)
      skipped |= channel.symbol_time(static_cast<double>(symbols.back())) >= skip.first &&
                 channel.symbol_time(static_cast<double>(symbols.front())) < skip.second;
    if (skipped) continue;
    Counts counts;
    for (std::size_t k = 0; k < cw.llrs.size(); ++k) count(counts, cw.llrs[k], bits[k]);
    const long decided = counts.llrs - counts.zeros;
    if (decided >= 64 && counts.errors > decided / 5 && counts.errors < decided * 4 / 5) {
      if (bad < 3) std::printf("     misframed codeword %u of frame %u, %ld errors in %ld\n", cw.index, cw.fnum,
                               counts.errors, decided);
      ++bad;
    }
  }
  return bad;
}

long misframed(const Chain& chain, double from) { return misframed(chain, from, std::vector<Span>{}); }

// codewords with an error, with the time of their first symbol, for the carrier trace
void codeword_log(const Chain& chain, double from) {
  if (!chain.aligned()) return;
  const nsy_env::Channel& channel = const_cast<Chain&>(chain).channel();
  for (const Delivered& cw : chain.delivered()) {
    const long frame = static_cast<long>(cw.fnum) + chain.frame_offset();
    if (frame < 0 || cw.after_break) continue;
    const std::vector<uint8_t> bits = chain.transmitted(static_cast<uint32_t>(frame), cw.index);
    if (bits.empty()) continue;
    const std::vector<uint64_t> symbols = chain.llr_symbols(static_cast<uint32_t>(frame), cw.index);
    const double t = channel.symbol_time(static_cast<double>(symbols.front()));
    if (t < from) continue;
    Counts counts;
    for (std::size_t k = 0; k < cw.llrs.size() && k < bits.size(); ++k) count(counts, cw.llrs[k], bits[k]);
    if (counts.errors || counts.zeros)
      std::printf("     codeword frame %u index %u at %.3f us, symbol %llu: %ld errors, %ld zero LLRs in %ld\n",
                  cw.fnum, cw.index, t * 1e6, static_cast<unsigned long long>(symbols.front()), counts.errors,
                  counts.zeros, counts.llrs);
  }
}

void acquire(Chain& chain, Bench& bench, Score& score, long max_cycles, unsigned frames) {
  bench.top().rst_n = 0;
  for (int cycle = 0; cycle < 8; ++cycle) bench.tick();
  bench.top().rst_n = 1;
  score.check(chain.program(), "APB programming of mode and settings");
  const bool locked = chain.run_until(
      [&] { return chain.tracking() && chain.aligned() && chain.frames_complete() >= frames; }, max_cycles);
  char text[160];
  std::snprintf(text, sizeof(text), "SUP_TRACK with %u whole frames matched within %ld cycles (cycle %llu)", frames,
                max_cycles, static_cast<unsigned long long>(bench.cycle()));
  std::printf("     %s\n", text);
  score.check(locked, text);
}

void run_to_time(Chain& chain, double until) {
  chain.run_until([&] { return chain.channel().time() >= until; }, 2000000);
}

void common_finish(Score& score, nsy_cmp::Tally& tally, Bench& bench, Chain& chain, double from,
                   const std::vector<Span>& skips) {
  if (chain.setup().compare_models) chain.finish_models(tally);
  score.check(bench.axis_errors() == 0, "AXI4-Stream beats stay stable while stalled");
  score.check(chain.stream_errors() == 0, "AXI4-Stream codeword start, tlast and length");
  score.check(chain.frame_errors() == 0, "frame numbers continuous with whole frames of codewords");
  const long bad = misframed(chain, from, skips);
  char text[120];
  std::snprintf(text, sizeof(text), "%ld misframed codewords", bad);
  score.check(bad == 0, text);
  score.check(chain.apb_failures() == 0, "every status read completed");
  std::snprintf(text, sizeof(text), "bound checker assertions: %d cycles with a failure", bench.assertion_failures());
  score.check(bench.assertion_failures() == 0, text);
}

void common_finish(Score& score, nsy_cmp::Tally& tally, Bench& bench, Chain& chain, double from,
                   double skip_from = 0.0, double skip_to = 0.0) {
  common_finish(score, tally, bench, chain, from, std::vector<Span>{{skip_from, skip_to}});
}

void check_ber(Score& score, const Counts& counts, double bound, long min_llrs, const char* what) {
  char text[200];
  std::snprintf(text, sizeof(text), "%s: BER %.2e (%ld errors, %ld zero LLRs in %ld), bound %.0e", what,
                counts.ber(), counts.errors, counts.zeros, counts.llrs, bound);
  std::printf("     %s\n", text);
  score.check(counts.llrs >= min_llrs && counts.ber() < bound, text);
}

double elapsed(std::chrono::steady_clock::time_point start) {
  return std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();
}

// fade timing from the detector rules: power samples of 16 DDC-output samples,
// decided N + 4 samples after their arrival, and a tag per 8-symbol beat
struct FadeRules {
  double sample_s;
  double latency_s;
  double early_s;
  explicit FadeRules(const ChainSetup& setup) {
    const unsigned window = std::max(1u, setup.sup_fade_win & NSY_SUP_FADE_WIN_WIN_MASK);
    sample_s = 16.0 * static_cast<double>(1u << setup.dec_log2) / nsy_env::kConverterRate;
    const double tag_s = 16.0 / setup.symbol_rate;
    latency_s = (window + 4 + 2) * sample_s + tag_s;
    early_s = 2.0 * sample_s + tag_s;
  }
};

// erasure span and recovery around each fade; resume is where decisions are due again
// Zero runs are allowed up to erased_until when it is given, and up to resume otherwise.
void check_fades(Score& score, Chain& chain, const std::vector<nsy_env::Fade>& fades,
                 const std::vector<double>& resume, double from, double until, bool ber_windows,
                 const std::vector<double>& erased_until = {}) {
  const ChainSetup& setup = chain.setup();
  const FadeRules rules(setup);
  const double rs = setup.symbol_rate;
  const double pilot_s = (setup.pilots_on ? setup.pilot_spacing : 0) / rs;
  std::vector<long> kept(fades.size(), 0);
  std::vector<long> inside(fades.size(), 0);
  std::vector<double> first_zero(fades.size(), 1.0);
  std::vector<double> last_zero(fades.size(), -1.0);
  std::vector<Counts> after(fades.size());
  std::vector<Counts> resumed(fades.size());
  Counts before;
  long stray = 0;
  double stray_time = 0.0;
  int run = 0;
  each_llr(chain, [&](double t, int llr, int bit) {
    run = llr == 0 ? run + 1 : 0;
    if (t < from || t >= until) return;
    bool clean = true;
    for (std::size_t i = 0; i < fades.size(); ++i) {
      const double start = fades[i].start_s;
      const double end = start + fades[i].length_s;
      const double quiet = erased_until.empty() ? resume[i] : erased_until[i];
      if (t >= start - rules.early_s && t < quiet) clean = false;
      const double later = i + 1 < fades.size() ? fades[i + 1].start_s - rules.early_s : until;
      if (t >= start - rules.early_s && t < later && llr == 0) {
        first_zero[i] = std::min(first_zero[i], t - start);
        last_zero[i] = std::max(last_zero[i], t - end);
      }
      if (t >= start + rules.latency_s && t < end) {
        ++inside[i];
        if (llr != 0) ++kept[i];
      }
      const double next = i + 1 < fades.size() ? fades[i + 1].start_s - rules.early_s : until;
      if (t >= end + (8192.0 / rs + pilot_s) && t < next) count(after[i], llr, bit);
      if (t >= resume[i] && t < next) count(resumed[i], llr, bit);
    }
    if (t < fades.front().start_s - rules.early_s) count(before, llr, bit);
    if (clean && run == kErasedRun) {
      if (stray++ == 0) stray_time = t;
    }
  });

  char text[240];
  for (std::size_t i = 0; i < fades.size(); ++i) {
    std::printf("     fade %zu (%.1f dB, %.1f us): zero LLRs from %+.0f symbols of its start to %+.0f symbols of "
                "its end, decisions due %.0f symbols after its end\n",
                i + 1, fades[i].depth_db, fades[i].length_s * 1e6, first_zero[i] * rs, last_zero[i] * rs,
                (resume[i] - fades[i].start_s - fades[i].length_s) * rs);
    std::snprintf(text, sizeof(text),
                  "fade %zu: %ld of %ld LLRs from %.0f symbols after its start to its end are not erased", i + 1,
                  kept[i], inside[i], rules.latency_s * rs);
    score.check(inside[i] > 0 && kept[i] == 0, text);
    std::snprintf(text, sizeof(text), "fade %zu: from the decisions due after it", i + 1);
    check_ber(score, resumed[i], 1e-2, 1024, text);
    if (ber_windows) {
      std::snprintf(text, sizeof(text), "fade %zu: from 8,192 symbols plus one pilot interval after its end",
                    i + 1);
      check_ber(score, after[i], 1e-2, 4096, text);
    }
  }
  std::snprintf(text, sizeof(text),
                "%ld runs of zero LLRs outside the fades and their recovery spans (first %.2f us after the fades were "
                "set)",
                stray, stray ? (stray_time - from) * 1e6 : 0.0);
  score.check(stray == 0, text);
  check_ber(score, before, 1e-2, 4096, "tracking before the first fade");
}

// first payload symbol of the first frame whose preamble starts at or after time
double next_frame_payload(const Chain& chain, double time) {
  const nsy_env::Channel& channel = const_cast<Chain&>(chain).channel();
  const uint32_t frame_len = chain.setup().frame_len;
  uint64_t frame = static_cast<uint64_t>(std::max(0.0, time * channel.symbol_rate()) / frame_len);
  while (channel.symbol_time(static_cast<double>(frame * frame_len)) < time) ++frame;
  return channel.symbol_time(static_cast<double>(frame * frame_len + nsy_env::kPreambleLen) - 0.5);
}

uint32_t read_reg(Chain& chain, uint32_t offset) { return chain.read(offset); }

// fade count, interrupt status and tracking state after a run of two fades
void check_two_fades(Score& score, Chain& chain, uint32_t fades_before) {
  const uint32_t fades_after = read_reg(chain, NSY_SUP_FADE_COUNT_OFFSET);
  const uint32_t irq = read_reg(chain, NSY_IRQ_STATUS_OFFSET);
  char text[160];
  std::snprintf(text, sizeof(text), "SUP_FADE_COUNT went from %u to %u, two fades", fades_before, fades_after);
  score.check(fades_after - fades_before == 2, text);
  std::snprintf(text, sizeof(text), "IRQ_STATUS 0x%03x has FADE_ON and FADE_OFF, no LOSS", irq);
  score.check((irq & NSY_IRQ_STATUS_FADE_ON_MASK) && (irq & NSY_IRQ_STATUS_FADE_OFF_MASK) &&
                  !(irq & NSY_IRQ_STATUS_LOSS_MASK),
              text);
  score.check(chain.tracking(), "back in SUP_TRACK after the fades");
}

ChainSetup fade_setup(uint64_t seed) {
  ChainSetup setup = feature_setup(seed);
  // 3 dB above the BER 1e-3 point of 8.05 dB measured by make accept
  setup.esn0_db = 11.0;
  setup.pilots_on = true;
  setup.pilot_spacing = 64;
  return setup;
}

}  // namespace

// fade ride-through at 2.5 GBaud: 10 dB and then complete loss, on a carrier ramp of
// ramp cycles per symbol squared
int run_fade(uint64_t seed, bool pilot_resume, double length, double ramp) {
  const auto start = std::chrono::steady_clock::now();
  Score score;
  nsy_cmp::Tally tally;
  ChainSetup setup = fade_setup(seed);
  setup.doppler_hz_per_s = ramp * setup.symbol_rate * setup.symbol_rate;
  overrides(setup);
  std::printf("     SP-BPSK 2.5 GBaud, Es/N0 %.1f dB, pilots at %u, carrier ramp %.3g Hz/s, fades of 10 dB and of "
              "complete loss of %.0f us, decisions due %s\n",
              setup.esn0_db, setup.pilot_spacing, setup.doppler_hz_per_s, length * 1e6,
              pilot_resume ? "one pilot interval after each fade" : "from the first preamble after each fade");
  {
    Bench bench(seed, false);
    Chain chain(setup, bench);
    chain.report_every(length > 50e-6 ? 20000 : 2000);
    acquire(chain, bench, score, 80000, 2);
    const uint32_t fades_before = read_reg(chain, NSY_SUP_FADE_COUNT_OFFSET);
    bench.apb().write(NSY_IRQ_STATUS_OFFSET, NSY_IRQ_STATUS_MASK);

    const double from = chain.channel().time();
    std::vector<nsy_env::Fade> fades = {{from + 4e-6, length, 10.0}, {from + 4e-6 + length + 12e-6, length, kLossDb}};
    for (const nsy_env::Fade& fade : fades) chain.channel().add_fade(fade);
    const double until = fades.back().start_s + length + 12e-6;
    run_to_time(chain, until + 2e-6);

    const FadeRules rules(setup);
    std::vector<double> resume;
    for (const nsy_env::Fade& fade : fades) {
      const double end = fade.start_s + fade.length_s + rules.latency_s;
      resume.push_back(pilot_resume ? end + (setup.pilot_spacing + 16.0) / setup.symbol_rate
                                    : next_frame_payload(chain, end));
    }
    check_fades(score, chain, fades, resume, from, until, true);

    check_two_fades(score, chain, fades_before);
    common_finish(score, tally, bench, chain, from);
    std::printf("     %llu cycles, %.1f s\n", static_cast<unsigned long long>(bench.cycle()), elapsed(start));
  }
  return finish(score, tally);
}

// The path delay grows by one symbol in the middle of a 10 dB fade and shrinks by one in the
// middle of the complete loss that follows, so each fade leaves the frame count one symbol off
// and the pilot alignment check of nsy_fsy must step it back.
int run_fade_shift(uint64_t seed, nsy_env::Mode mode) {
  const auto start = std::chrono::steady_clock::now();
  Score score;
  nsy_cmp::Tally tally;
  ChainSetup setup = fade_setup(seed);
  setup.mode = mode;
  const bool qpsk = nsy_env::is_qpsk(mode);
  if (qpsk) {
    // the bit energy of the BPSK runs, and a carrier inside the QPSK estimator range of Rs/8
    setup.esn0_db += 3.0;
    setup.carrier_hz = setup.symbol_rate / 16.0;
  }
  overrides(setup);
  constexpr double kLength = 20e-6;
  const std::array<int, 2> shift = {1, -1};
  std::printf("     %s 2.5 GBaud, Es/N0 %.1f dB, pilots at %u, a 10 dB fade and a complete loss of %.0f us, the "
              "path delay stepped by %+d and %+d symbols in their middles\n",
              qpsk ? "SP-QPSK" : "SP-BPSK", setup.esn0_db, setup.pilot_spacing, kLength * 1e6, shift[0], shift[1]);
  {
    Bench bench(seed, false);
    Chain chain(setup, bench);
    chain.report_every(2000);
    acquire(chain, bench, score, 80000, 2);
    const uint32_t fades_before = read_reg(chain, NSY_SUP_FADE_COUNT_OFFSET);
    bench.apb().write(NSY_IRQ_STATUS_OFFSET, NSY_IRQ_STATUS_MASK);
    chain.watch_alignment();

    // Each fade ends at frame position 96, so the 8 pilots of the check lie between two
    // preambles. A preamble hit inside the check would drop it and make the step itself.
    nsy_env::Channel& channel = chain.channel();
    const double from = channel.time();
    const double frame_s = setup.frame_len / channel.symbol_rate();
    std::vector<nsy_env::Fade> fades;
    double earliest = from + 4e-6 + kLength;
    int delay = 0;
    for (std::size_t i = 0; i < shift.size(); ++i) {
      delay += shift[i];
      const uint64_t frame = static_cast<uint64_t>(std::ceil(earliest / frame_s));
      const double end = channel.symbol_time(static_cast<double>(frame * setup.frame_len) + 96.0) +
                         delay / channel.symbol_rate();
      fades.push_back({end - kLength, kLength, i == 0 ? 10.0 : kLossDb});
      earliest = end + 12e-6 + kLength;
    }
    for (std::size_t i = 0; i < fades.size(); ++i) {
      channel.add_fade(fades[i]);
      channel.add_delay_step({fades[i].start_s + fades[i].length_s / 2.0, shift[i]});
    }
    const double until = fades.back().start_s + kLength + 12e-6;
    run_to_time(chain, until + 2e-6);

    // The check is armed by the first beat after the fade and decides 4 steps after the beat
    // of its 8th pilot. nsy_fsy erases the 9 beats after the realign beat, and nsy_cpe is
    // resolved again by the next report, whose decision applies 12 beats after its beat.
    const FadeRules rules(setup);
    const double rs = setup.symbol_rate;
    const double spacing = setup.pilot_spacing;
    std::vector<double> resume;
    std::vector<double> realign_by;
    std::vector<double> settled;
    std::vector<Span> skips;
    for (const nsy_env::Fade& fade : fades) {
      const double end = fade.start_s + fade.length_s + rules.latency_s;
      resume.push_back(end + (spacing + 16.0) / rs);
      realign_by.push_back(end + (8.0 * spacing + 5.0 * 8.0) / rs);
      settled.push_back(realign_by.back() + (10.0 * 8.0 + spacing + 12.0 * 8.0 + 16.0) / rs);
      skips.push_back({fade.start_s - rules.early_s, settled.back()});
    }
    check_fades(score, chain, fades, resume, from, until, true, settled);

    char text[240];
    for (std::size_t i = 0; i < fades.size(); ++i) {
      const double end = fades[i].start_s + fades[i].length_s;
      const double next = i + 1 < fades.size() ? fades[i + 1].start_s - rules.early_s : until;

      // the first report after the fade resolves nsy_cpe, sector of the nsy_cpe chapter
      const Chain::PilotReport* first = nullptr;
      for (const Chain::PilotReport& report : chain.pilot_reports())
        if (report.time >= end) {
          first = &report;
          break;
        }
      if (first) {
        int sector = first->re < 0 ? 2 : 0;
        if (qpsk) {
          sector = 0;
          if (first->im > std::abs(first->re)) sector = 1;
          else if (-first->re > std::abs(first->im)) sector = 2;
          else if (-first->im > std::abs(first->re)) sector = 3;
        }
        std::printf("     fade %zu: first pilot report %.0f symbols after its end, x (%d, %d), nsy_cpe turns by %d "
                    "quarter turns\n",
                    i + 1, (first->time - end) * rs, first->re, first->im, sector);
      }
      std::snprintf(text, sizeof(text), "fade %zu: a pilot report after its end", i + 1);
      score.check(first != nullptr, text);

      long realigns = 0;
      double realign_at = end;
      for (double t : chain.realigns())
        if (t >= fades[i].start_s && t < next) {
          if (realigns++ == 0) realign_at = t;
        }
      std::snprintf(text, sizeof(text), "fade %zu: %ld realign reports, the first %.0f symbols after its end, "
                    "bound %.0f", i + 1, realigns, (realign_at - end) * rs, (realign_by[i] - end) * rs);
      std::printf("     %s\n", text);
      score.check(realigns == 1 && realign_at >= end && realign_at < realign_by[i], text);

      const Counts between = counts_between(chain, resume[i], settled[i]);
      std::printf("     fade %zu: from the decisions due to the realignment: %ld errors, %ld zero LLRs in %ld\n",
                  i + 1, between.errors, between.zeros, between.llrs);

      long steps = 0;
      int delta = 0;
      double step_at = 0.0;
      for (const Chain::PositionStep& step : chain.position_steps())
        if (step.time >= fades[i].start_s && step.time < next) {
          if (steps++ == 0) {
            delta = step.delta;
            step_at = step.time;
          }
          std::printf("     fade %zu: position step %+d to frame %u position %u, %.0f symbols after its end\n",
                      i + 1, step.delta, step.fnum, step.pos, (step.time - end) * rs);
        }
      std::snprintf(text, sizeof(text), "fade %zu: %ld position steps, the first %+d, the delay moved by %+d symbols",
                    i + 1, steps, delta, shift[i]);
      score.check(steps == 1 && delta == -shift[i] && step_at >= end && step_at < realign_by[i] + 16.0 / rs, text);

      std::snprintf(text, sizeof(text), "fade %zu: from the realignment", i + 1);
      check_ber(score, counts_between(chain, settled[i], next), 1e-2, 1024, text);
    }
    std::snprintf(text, sizeof(text), "%zu position steps in all, two realignments", chain.position_steps().size());
    score.check(chain.position_steps().size() == 2, text);

    check_two_fades(score, chain, fades_before);
    // codewords with a symbol from a fade to its realignment carry the shifted tags
    common_finish(score, tally, bench, chain, from, skips);
    std::printf("     %llu cycles, %.1f s\n", static_cast<unsigned long long>(bench.cycle()), elapsed(start));
  }
  score.passed += tally.passed();
  score.failed += tally.failed();
  return score.finish();
}

// a 10 dB fade of 500 symbols at 28.125 MBaud, D = 64
int run_fade_slow(uint64_t seed) {
  const auto start = std::chrono::steady_clock::now();
  Score score;
  nsy_cmp::Tally tally;
  ChainSetup setup = fade_setup(seed);
  setup.symbol_rate = 28.125e6;
  setup.dec_log2 = 6;
  setup.carrier_hz = setup.symbol_rate / 8.0;
  // the reset sweep step and span are sized for 2.5 GBaud, so both are scaled to the rate
  const double scale = setup.symbol_rate / kSymbolRate;
  setup.sweep_step = static_cast<uint32_t>(std::llround(NSY_SUP_SWEEP_STEP_RESET * scale));
  setup.sweep_span = static_cast<uint32_t>(std::llround(NSY_SUP_SWEEP_SPAN_RESET * scale));
  // 2 x 300 kHz at this rate walks the phase by 1 rad per beat and no frame is matched, so the
  // linewidth is scaled to the ratio it has at 2.5 GBaud, as for acceptance 3 (3,375 Hz per laser)
  setup.linewidth_hz *= scale;
  // fade levels of the nsy_sup chapter for 4 samples per symbol at the DDC output
  setup.sup_fade = 0x2000B000u;
  overrides(setup);
  std::printf("     SP-BPSK 28.125 MBaud, D = 64, Es/N0 %.1f dB, laser linewidth %.0f Hz each, pilots at %u, SUP_FADE "
              "0x%08x, one 10 dB fade of 500 symbols\n",
              setup.esn0_db, setup.linewidth_hz, setup.pilot_spacing, setup.sup_fade);
  {
    Bench bench(seed, false);
    Chain chain(setup, bench);
    chain.report_every(20000);
    acquire(chain, bench, score, 600000, 2);
    const uint32_t fades_before = read_reg(chain, NSY_SUP_FADE_COUNT_OFFSET);
    const double from = chain.channel().time();
    // 6,000 symbols of tracking ahead of the fade and 4,000 after the decisions are due again, for the BER checks
    std::vector<nsy_env::Fade> fades = {{from + 6000.0 / setup.symbol_rate, 500.0 / setup.symbol_rate, 10.0}};
    chain.channel().add_fade(fades.front());
    const FadeRules rules(setup);
    chain.watch_fade(fades.front().start_s + rules.latency_s, fades.front().start_s + fades.front().length_s,
                     rules.latency_s);
    const double end = fades.front().start_s + fades.front().length_s + rules.latency_s;
    std::vector<double> resume = {next_frame_payload(chain, end)};
    const double until = resume.front() + 4000.0 / setup.symbol_rate;
    run_to_time(chain, until + 2000.0 / setup.symbol_rate);
    check_fades(score, chain, fades, resume, from, until, false);
    const uint32_t fades_after = read_reg(chain, NSY_SUP_FADE_COUNT_OFFSET);
    char text[160];
    std::snprintf(text, sizeof(text), "SUP_FADE_COUNT went from %u to %u, one fade", fades_before, fades_after);
    score.check(fades_after - fades_before == 1, text);
    // the detection and marking do not depend on frame alignment
    std::snprintf(text, sizeof(text),
                  "nsy_fsy output beats: %ld of %ld from %.0f symbols after the fade start to its end without the "
                  "fade bit, %ld marked outside it",
                  chain.marks_missed(), chain.marks_due(), rules.latency_s * setup.symbol_rate, chain.marks_stray());
    std::printf("     %s\n", text);
    score.check(chain.marks_due() > 0 && chain.marks_missed() == 0 && chain.marks_stray() == 0, text);
    common_finish(score, tally, bench, chain, from);
    std::printf("     %llu cycles, %.1f s\n", static_cast<unsigned long long>(bench.cycle()), elapsed(start));
  }
  return finish(score, tally);
}

namespace {

uint32_t frame_at(const Chain& chain, double time) {
  const nsy_env::Channel& channel = const_cast<Chain&>(chain).channel();
  return static_cast<uint32_t>(time * channel.symbol_rate() / chain.setup().frame_len);
}

}  // namespace

// a forced carrier phase jump in tracking, corrected from the pilots
int run_jump(uint64_t seed, nsy_env::Mode mode, double radians) {
  const auto start = std::chrono::steady_clock::now();
  Score score;
  nsy_cmp::Tally tally;
  // the reset gains, with the carrier loop in its tracking gear before the jump
  ChainSetup setup;
  setup.seed = seed;
  setup.mode = mode;
  setup.pilots_on = true;
  setup.pilot_spacing = 64;
  // inside the QPSK estimator range of Rs/8, which the jump does not test
  if (nsy_env::is_qpsk(mode)) setup.carrier_hz = setup.symbol_rate / 16.0;
  overrides(setup);
  std::printf("     %s 2.5 GBaud, Es/N0 %.1f dB, pilots at %u, carrier phase jump of %.3f rad in tracking\n",
              nsy_env::is_qpsk(mode) ? "SP-QPSK" : "SP-BPSK", setup.esn0_db, setup.pilot_spacing, radians);
  {
    Bench bench(seed, false);
    Chain chain(setup, bench);
    acquire(chain, bench, score, 80000, 2);
    chain.run_until([&] { return chain.carrier_gear(); }, 40000);
    score.check(chain.carrier_gear() && chain.tracking(), "carrier loop in its tracking gear in SUP_TRACK");
    bench.apb().write(NSY_IRQ_STATUS_OFFSET, NSY_IRQ_STATUS_MASK);
    const uint32_t slips_before = read_reg(chain, NSY_CPE_SLIP_COUNT_OFFSET);

    // the jump at payload position 100 of a frame three frames ahead
    nsy_env::Channel& channel = chain.channel();
    const double from = channel.time();
    const uint32_t frame = frame_at(chain, from) + 3;
    const double rs = setup.symbol_rate;
    const double jump = channel.symbol_time(static_cast<double>(frame) * setup.frame_len + 100.0);
    channel.add_phase_jump({jump, radians});
    const double until = channel.symbol_time(static_cast<double>(frame + 5) * setup.frame_len);
    run_to_time(chain, until + 2e-6);

    // within four pilots, with 8 symbols for the beat that holds the fourth and the 12 beats
    // from a pilot's beat to the beat its decision applies to in nsy_cpe
    const double corrected = jump + (4.0 * setup.pilot_spacing + 8.0 + 12.0 * 8.0) / rs;
    Counts before;
    Counts after;
    Counts between;
    each_llr(chain, [&](double t, int llr, int bit) {
      if (t >= from && t < jump - 16.0 / rs) count(before, llr, bit);
      if (t >= jump && t < corrected) count(between, llr, bit);
      if (t >= corrected && t < until) count(after, llr, bit);
    });
    if (std::getenv("NSY_CHAIN_CARRIER_TRACE")) codeword_log(chain, from);
    std::printf("     between the jump and the fourth pilot: %ld errors, %ld zero LLRs in %ld\n", between.errors,
                between.zeros, between.llrs);
    check_ber(score, before, 1e-3, 1024, "tracking before the jump");
    check_ber(score, after, 1e-2, 1024, "from four pilots after the jump for four frames");
    const uint32_t slips_after = read_reg(chain, NSY_CPE_SLIP_COUNT_OFFSET);
    const uint32_t irq = read_reg(chain, NSY_IRQ_STATUS_OFFSET);
    char text[160];
    std::snprintf(text, sizeof(text), "CPE_SLIP_COUNT went from %u to %u, the corrected slip counted", slips_before,
                  slips_after);
    score.check(((slips_after - slips_before) & 0xffff) >= 1, text);
    std::snprintf(text, sizeof(text), "IRQ_STATUS 0x%03x has SLIP and no LOSS", irq);
    score.check((irq & NSY_IRQ_STATUS_SLIP_MASK) && !(irq & NSY_IRQ_STATUS_LOSS_MASK), text);
    score.check(chain.tracking(), "still in SUP_TRACK");
    // a codeword that holds symbols between the jump and its correction is not a misframe
    common_finish(score, tally, bench, chain, from, jump, corrected);
    std::printf("     %llu cycles, %.1f s\n", static_cast<unsigned long long>(bench.cycle()), elapsed(start));
  }
  return finish(score, tally);
}

// A carrier frequency burst of Rs/16 in tracking turns the squared symbols of each VV window
// by four full turns, so the VV flag clears. Each span in which the flag is clear gives a
// window from the tags of the first ticks of its two dwell runs less the VV age of the nsy_sup
// chapter, and the erased LLRs must be the symbols that the channel sent in those converter
// beats, moved by the misses that the chapter gives for the dwells. The burst adds whole
// turns and leaves no phase step. Dwells of 4 ticks and a burst of 256 symbols leave no miss,
// the reset dwells need a burst of 640 symbols to clear the flag.
int run_unlock_align(uint64_t seed, bool reset_dwells) {
  const auto start = std::chrono::steady_clock::now();
  Score score;
  nsy_cmp::Tally tally;
  // the reset gains, with the carrier loop in its tracking gear before the burst
  ChainSetup setup;
  setup.seed = seed;
  setup.pilots_on = true;
  setup.pilot_spacing = 64;
  overrides(setup);
  const double rs = setup.symbol_rate;
  const double sps = nsy_env::kConverterRate / rs / static_cast<double>(1u << setup.dec_log2);
  // edge bound of the nsy_sup chapter, one symbol beat, one tick and two ticks of lag
  const double bound = 8.0 + 48.0 / sps;
  const unsigned lock_dwell = reset_dwells ? (NSY_SUP_LOCK_RESET & NSY_SUP_LOCK_LOCK_DWELL_MASK) : 4;
  const unsigned unlock_dwell =
      reset_dwells ? (NSY_SUP_LOCK_RESET & NSY_SUP_LOCK_UNLOCK_DWELL_MASK) >> NSY_SUP_LOCK_UNLOCK_DWELL_SHIFT : 4;
  const double span = reset_dwells ? 640.0 : 256.0;
  // misses of the nsy_sup chapter in symbols, the decision d - 1 ticks and up to 5 clocks after
  // the edge against the margin of 4 S ticks to nsy_llr
  const double tick = 16.0 / sps;
  const double margin_ticks = 4.0 * sps;
  const double onset_miss_low = std::max(0.0, unlock_dwell - 1.0 - margin_ticks) * tick;
  const double onset_miss_high = std::max(0.0, unlock_dwell + 4.0 - margin_ticks) * tick;
  const double end_miss_low = std::max(0.0, lock_dwell - 1.0 - margin_ticks) * tick;
  const double end_miss_high = std::max(0.0, lock_dwell + 4.0 - margin_ticks) * tick;
  // VV age of the nsy_sup chapter from TR_STEP_RECIP as program() writes it
  const uint64_t step = static_cast<uint64_t>(std::llround(4294967296.0 / sps));
  const uint64_t recip = static_cast<uint64_t>(std::llround(281474976710656.0 / static_cast<double>(step)));
  const unsigned age = 22 + static_cast<unsigned>((49 * recip + (1u << 16)) >> 17);
  const uint16_t age_tags = static_cast<uint16_t>(age << setup.dec_log2);
  std::printf("     SP-BPSK 2.5 GBaud, Es/N0 %.1f dB, pilots at %u, carrier burst of Rs/16 over %.0f symbols in "
              "tracking, lock dwell %u and unlock dwell %u ticks, VV age %u ticks, edge bound %.1f symbols, "
              "misses %.1f to %.1f symbols at the onset and %.1f to %.1f at the end\n",
              setup.esn0_db, setup.pilot_spacing, span, lock_dwell, unlock_dwell, age, bound, onset_miss_low,
              onset_miss_high, end_miss_low, end_miss_high);
  {
    Bench bench(seed, false);
    Chain chain(setup, bench);
    acquire(chain, bench, score, 80000, 2);
    chain.run_until([&] { return chain.carrier_gear(); }, 40000);
    score.check(chain.carrier_gear() && chain.tracking(), "carrier loop in its tracking gear in SUP_TRACK");
    if (!reset_dwells) {
      const uint32_t lock = (lock_dwell << NSY_SUP_LOCK_LOCK_DWELL_SHIFT) |
                            (unlock_dwell << NSY_SUP_LOCK_UNLOCK_DWELL_SHIFT) |
                            (NSY_SUP_LOCK_RESET & NSY_SUP_LOCK_LOSS_MASK_MASK);
      score.check(bench.apb().write(NSY_SUP_LOCK_OFFSET, lock), "SUP_LOCK written with dwells of 4 ticks");
    }
    bench.apb().write(NSY_IRQ_STATUS_OFFSET, NSY_IRQ_STATUS_MASK);

    // Ticks with their clocks, and the spans of a clear VV flag as tag pairs. The flag that
    // sup_csr_sts shows in clock k was decided by the tick of clock k - 4, which closed a
    // run of dwell ticks, so the run began dwell - 1 ticks before it. The lag of the nsy_cpe
    // output beat behind the newest tick is reported as the pipeline age of the VV status.
    struct Tick {
      uint64_t clock;
      uint16_t tag;
    };
    std::vector<Tick> ticks;
    std::vector<std::pair<uint16_t, uint16_t>> spans;
    bool vv_set = true;
    bool open = false;
    bool lost_tick = false;
    uint16_t onset = 0;
    double lag_sum = 0.0;
    long lag_count = 0;
    long lag_min = 1 << 16;
    long lag_max = 0;
    Vnsy_top& top_ = bench.top();
    chain.set_cycle_hook([&] {
      const uint64_t clock = bench.cycle();
      if (PROBE(power_valid)) ticks.push_back({clock, static_cast<uint16_t>(PROBE(power_tag))});
      if (PROBE(cpe_valid) && !ticks.empty()) {
        const SymBeat beat = from_port<SymBeat>(PROBE(cpe_beat));
        const long lag = static_cast<uint16_t>(ticks.back().tag - beat.side.tag) >> setup.dec_log2;
        lag_sum += lag;
        ++lag_count;
        lag_min = std::min(lag_min, lag);
        lag_max = std::max(lag_max, lag);
      }
      const bool now = PROBE(sup_locks) & 0x10u;
      if (now == vv_set) return;
      vv_set = now;
      std::size_t decided = ticks.size();
      while (decided > 0 && ticks[decided - 1].clock > clock - 4) --decided;
      if (decided == 0 || ticks[decided - 1].clock != clock - 4) {
        lost_tick = true;
        return;
      }
      const unsigned dwell = now ? lock_dwell : unlock_dwell;
      if (decided < dwell) {
        lost_tick = true;
        return;
      }
      const uint16_t edge = static_cast<uint16_t>(ticks[decided - dwell].tag - age_tags);
      if (!now) {
        onset = edge;
        open = true;
      } else if (open) {
        spans.push_back({onset, edge});
        open = false;
      }
    });

    // the burst from payload position 300 of the frame three frames ahead
    nsy_env::Channel& channel = chain.channel();
    const double from = channel.time();
    const uint32_t frame = frame_at(chain, from) + 3;
    const double length = span / rs;
    const double burst = channel.symbol_time(static_cast<double>(frame) * setup.frame_len + 300.0 - 0.5);
    channel.add_freq_burst({burst, length, rs / 16.0});
    const double until = channel.symbol_time(static_cast<double>(frame + 5) * setup.frame_len);
    run_to_time(chain, until + 2e-6);
    if (open) spans.push_back({onset, onset});

    // the windows in channel time, from the receive times of their converter beats
    struct Window {
      double from;
      double to;
    };
    std::vector<Window> windows;
    bool unseen = false;
    for (const auto& pair : spans) {
      const double on = chain.tag_time(pair.first);
      const double off = pair.second == pair.first ? until : chain.tag_time(pair.second);
      if (on < 0.0 || off < 0.0) unseen = true;
      else windows.push_back({on, off});
    }
    char text[200];
    std::printf("     nsy_cpe output beat %.1f ticks (%ld to %ld) behind the newest tick over %ld beats\n",
                lag_count ? lag_sum / lag_count : 0.0, lag_min, lag_max, lag_count);
    for (const Window& window : windows)
      std::printf("     VV flag clear over symbols %+.1f to %+.1f of the burst start\n", (window.from - burst) * rs,
                  (window.to - burst) * rs);
    score.check(!lost_tick && !unseen, "every VV flag change traced to its tick and its tags to the channel");
    score.check(!windows.empty(), "the VV flag cleared during the burst");

    // LLRs inside a window moved by the misses, by more than the bound, must be zero, runs of
    // zero LLRs must lie within the window moved by the misses and widened by the bound, and the
    // first window must open and end at the burst
    const double margin = bound / rs;
    const double erased_from = (onset_miss_high + bound) / rs;
    const double erased_to = (end_miss_low - bound) / rs;
    const double zero_from = (onset_miss_low - bound) / rs;
    const double zero_to = (end_miss_high + bound) / rs;
    long inside = 0;
    long kept = 0;
    long stray = 0;
    double stray_at = 0.0;
    int run = 0;
    Counts before;
    std::vector<double> first_zero(windows.size(), 1e9);
    std::vector<double> last_zero(windows.size(), -1e9);
    each_llr(chain, [&](double t, int llr, int bit) {
      if (t < from || t >= until) return;
      run = llr == 0 ? run + 1 : 0;
      bool near = false;
      for (std::size_t i = 0; i < windows.size(); ++i) {
        if (t >= windows[i].from + erased_from && t < windows[i].to + erased_to) {
          ++inside;
          if (llr != 0) ++kept;
        }
        if (t >= windows[i].from + zero_from && t < windows[i].to + zero_to) {
          near = true;
          if (llr == 0) {
            first_zero[i] = std::min(first_zero[i], t);
            last_zero[i] = std::max(last_zero[i], t);
          }
        }
      }
      if (!near && run == kErasedRun) {
        if (stray++ == 0) stray_at = t;
      }
      if (t < burst - margin && !near) count(before, llr, bit);
    });
    // the payload past a frame's last whole codeword and the preamble give no LLRs
    for (std::size_t i = 0; i < windows.size(); ++i) {
      if (first_zero[i] > last_zero[i])
        std::printf("     window %zu: no zero LLR delivered near it\n", i + 1);
      else
        std::printf("     window %zu: zero LLRs from %+.1f symbols of its onset to %+.1f symbols of its end\n", i + 1,
                    (first_zero[i] - windows[i].from) * rs, (last_zero[i] + 1.0 / rs - windows[i].to) * rs);
    }
    std::snprintf(text, sizeof(text), "%ld of %ld LLRs inside the windows, moved by the misses and %.1f symbols in "
                  "from each edge, not erased", kept, inside, bound);
    score.check(inside > 0 && kept == 0, text);
    std::snprintf(text, sizeof(text), "%ld runs of zero LLRs outside the windows moved by the misses and widened by "
                  "%.1f symbols (first %+.0f symbols from the burst start)", stray, bound, (stray_at - burst) * rs);
    score.check(stray == 0, text);
    if (!windows.empty()) {
      std::snprintf(text, sizeof(text), "first window opens %+.1f symbols from the burst start, bound %.1f",
                    (windows.front().from - burst) * rs, bound);
      score.check(std::abs(windows.front().from - burst) * rs <= bound, text);
      std::snprintf(text, sizeof(text), "first window ends %+.1f symbols from the burst end, bound %.1f",
                    (windows.front().to - burst - length) * rs, bound);
      score.check(std::abs(windows.front().to - burst - length) * rs <= bound, text);
    }
    check_ber(score, before, 1e-3, 1024, "tracking before the burst");
    const uint32_t irq = read_reg(chain, NSY_IRQ_STATUS_OFFSET);
    std::snprintf(text, sizeof(text), "IRQ_STATUS 0x%03x has no LOSS", irq);
    score.check(!(irq & NSY_IRQ_STATUS_LOSS_MASK), text);
    score.check(chain.tracking(), "still in SUP_TRACK");
    // the carrier loop recovers from the burst over about a frame, and its decisions there are
    // left out of the misframe check
    common_finish(score, tally, bench, chain, from, burst, burst + (span + 2.0 * setup.frame_len) / rs);
    std::printf("     %llu cycles, %.1f s\n", static_cast<unsigned long long>(bench.cycle()), elapsed(start));
  }
  return finish(score, tally);
}

// a phase jump of pi inside a complete loss, found from the inverted preamble after it; the
// clean form also checks the quadrant of the first hand-over after the loss
int run_slip_in_fade(uint64_t seed, bool clean) {
  const auto start = std::chrono::steady_clock::now();
  Score score;
  nsy_cmp::Tally tally;
  ChainSetup setup = fade_setup(seed);
  setup.esn0_db = 12.0;
  setup.pilots_on = false;
  // The rotation after a loss is the jump plus the phase walk over it, rounded to a multiple
  // of pi. The clean form runs the lasers without phase noise over a short loss, because
  // 2 x 300 kHz over 4 us walks about 3.9 rad rms and leaves the rotation to chance.
  if (clean) setup.linewidth_hz = 0.0;
  overrides(setup);
  const double loss = clean ? 0.4e-6 : 4e-6;
  std::printf("     SP-BPSK 2.5 GBaud, Es/N0 %.1f dB, pilots off, lasers %.0f kHz, phase jump of pi inside a %.1f us "
              "loss of signal\n",
              setup.esn0_db, setup.linewidth_hz / 1e3, loss * 1e6);
  {
    Bench bench(seed, false);
    Chain chain(setup, bench);
    acquire(chain, bench, score, 80000, 2);
    nsy_env::Channel& channel = chain.channel();
    const double from = channel.time();
    std::vector<nsy_env::Fade> fades = {{from + 3e-6, loss, kLossDb}};
    channel.add_fade(fades.front());
    channel.add_phase_jump({from + 3e-6 + loss / 2.0, M_PI});

    // quadrants of the first hand-over after the holdover
    const Vnsy_top& top_ = bench.top();
    bool held = false;
    int handed = -1;
    chain.set_cycle_hook([&] {
      held = held || PROBE(sup_state) == kSupHoldover;
      const uint32_t amb = PROBE(cpe_amb);
      if (held && handed < 0 && (amb & 0x10u)) handed = static_cast<int>(amb & 0xfu);
    });

    const FadeRules rules(setup);
    std::vector<double> resume = {next_frame_payload(chain, from + 3e-6 + loss + rules.latency_s)};
    const double until = from + 3e-6 + loss + 8192.0 / setup.symbol_rate + 4e-6;
    run_to_time(chain, until + 2e-6);
    chain.set_cycle_hook(nullptr);
    check_fades(score, chain, fades, resume, from, until, true);
    score.check(chain.tracking(), "back in SUP_TRACK after the fade");
    if (clean) {
      char text[120];
      if (handed < 0) {
        std::snprintf(text, sizeof(text), "no hand-over after the fade, quadrant x 2 wanted");
      } else {
        std::snprintf(text, sizeof(text), "first hand-over after the fade: quadrant x %d y %d, x 2 wanted",
                      handed & 3, handed >> 2);
      }
      score.check(handed == 2, text);
    }
    common_finish(score, tally, bench, chain, from);
    std::printf("     %llu cycles, %.1f s\n", static_cast<unsigned long long>(bench.cycle()), elapsed(start));
  }
  return finish(score, tally);
}

namespace {

// acquisition limit of acceptance 3 in symbols
double acquisition_limit(const ChainSetup& setup) { return 2.0 * setup.frame_len + 65536.0; }

// Acceptance 3: the first frame delivered whole, with no wrong decision and at most 1 % of its
// LLRs zero, within the limit from the release of reset. Each codeword is timed by the channel
// when the sink took it.
void check_first_good_frame(Score& score, const Chain& chain, double released, const std::vector<double>& taken,
                            unsigned state_at_limit) {
  const ChainSetup& setup = chain.setup();
  const double limit = acquisition_limit(setup);
  const uint32_t per_frame = chain.tx().codewords_per_frame(setup.codeword_len);
  const std::vector<Delivered>& delivered = chain.delivered();
  double symbols = -1.0;
  uint32_t good = 0;
  uint32_t count = 0;
  long errors = 0;
  long zeros = 0;
  for (size_t k = 0; chain.aligned() && k < delivered.size() && k < taken.size() && symbols < 0.0; ++k) {
    const Delivered& cw = delivered[k];
    if (k == 0 || cw.fnum != delivered[k - 1].fnum) {
      count = 0;
      errors = 0;
      zeros = 0;
    }
    const long frame = static_cast<long>(cw.fnum) + chain.frame_offset();
    const std::vector<uint8_t> bits =
        frame >= 0 && !cw.after_break ? chain.transmitted(static_cast<uint32_t>(frame), cw.index) : std::vector<uint8_t>{};
    if (bits.empty() || cw.index != count) {
      count = per_frame + 1;
      continue;
    }
    ++count;
    for (size_t i = 0; i < cw.llrs.size() && i < bits.size(); ++i) {
      if (cw.llrs[i] == 0) ++zeros;
      else errors += (cw.llrs[i] < 0) != (bits[i] != 0);
    }
    if (count == per_frame && errors == 0 && zeros * 100 <= static_cast<long>(per_frame * setup.codeword_len)) {
      symbols = (taken[k] - released) * setup.symbol_rate;
      good = cw.fnum;
    }
  }
  char text[200];
  if (symbols < 0.0) {
    std::snprintf(text, sizeof(text), "no good frame in the run, limit %.0f symbols (sequencer state %u at the limit)",
                  limit, state_at_limit);
  } else {
    std::snprintf(text, sizeof(text),
                  "first good frame (frame %u) %.0f symbols after the release of reset, limit %.0f symbols "
                  "(sequencer state %u at the limit)",
                  good, symbols, limit, state_at_limit);
  }
  std::printf("     %s\n", text);
  score.check(symbols >= 0.0 && symbols <= limit, text);
}

}  // namespace

// chain from cold with a given mode, polarization and pilots; BER bound from the loss target,
// and with acquisition_figure the first good frame against the limit of acceptance 3
int run_mode_chain(uint64_t seed, const ChainSetup& base, const char* title, double loss_db,
                   bool want_exchange = false, bool acquisition_figure = false, bool want_degenerate = false) {
  const auto start = std::chrono::steady_clock::now();
  Score score;
  nsy_cmp::Tally tally;
  ChainSetup setup = base;
  setup.seed = seed;
  overrides(setup);
  std::printf("     %s: %+.0f ppm, carrier %.1f MHz, Es/N0 %.1f dB, pilots %s, frame %u\n", title, setup.ppm,
              setup.carrier_hz / 1e6, setup.esn0_db, setup.pilots_on ? std::to_string(setup.pilot_spacing).c_str() : "off",
              setup.frame_len);
  {
    Bench bench(seed, false);
    Chain chain(setup, bench);
    double released = -1.0;
    std::vector<double> taken;
    unsigned state_at_limit = 0;
    if (acquisition_figure) {
      const double limit_s = acquisition_limit(setup) / setup.symbol_rate;
      chain.set_cycle_hook([&] {
        const double now = chain.channel().time();
        if (released < 0.0 && bench.top().rst_n) released = now;
        while (taken.size() < chain.delivered().size()) taken.push_back(now);
        if (released >= 0.0 && now - released <= limit_s) state_at_limit = chain.sup_state();
      });
    }
    acquire(chain, bench, score, 120000, 2);
    const double from = chain.channel().time();
    const double until = from + 6.0 * setup.frame_len / setup.symbol_rate;
    run_to_time(chain, until + 2e-6);
    if (acquisition_figure) {
      run_to_time(chain, released + acquisition_limit(setup) / setup.symbol_rate + 2e-6);
      check_first_good_frame(score, chain, released, taken, state_at_limit);
    }
    chain.set_cycle_hook(nullptr);
    Counts counts;
    long erased = 0;
    int run = 0;
    each_llr(chain, [&](double t, int llr, int bit) {
      run = llr == 0 ? run + 1 : 0;
      if (t < from || t >= until) return;
      count(counts, llr, bit);
      erased += run == kErasedRun;
    });

    // bit error probability at the Es/N0 less the loss target, with room for the count
    const double esn0 = std::pow(10.0, (setup.esn0_db - loss_db) / 10.0);
    const double q = nsy_env::is_qpsk(setup.mode) ? std::sqrt(esn0) : std::sqrt(2.0 * esn0);
    const double expected = 0.5 * std::erfc(q / std::sqrt(2.0));
    const double bound = std::min(1e-2, std::max(3.0 * expected, 10.0 / std::max<long>(counts.llrs, 1)));
    if (std::getenv("NSY_CHAIN_CARRIER_TRACE")) codeword_log(chain, from);
    check_ber(score, counts, bound, 4096, "six frames in tracking");
    char text[120];
    std::snprintf(text, sizeof(text), "%ld runs of %d or more zero LLRs in tracking", erased, kErasedRun);
    score.check(erased == 0, text);
    score.check(chain.tracking(), "still in SUP_TRACK");
    if (nsy_env::is_dual(setup.mode))
      std::printf("     FSY_STATUS.DEGENERATE rose %llu times, nsy_eq reported %llu runs of Y row reloads\n",
                  static_cast<unsigned long long>(chain.degenerate_rises()),
                  static_cast<unsigned long long>(chain.reload_runs()));
    if (want_degenerate) {
      std::snprintf(text, sizeof(text), "FSY_STATUS.DEGENERATE rose %llu times, at least once expected",
                    static_cast<unsigned long long>(chain.degenerate_rises()));
      score.check(chain.degenerate_rises() > 0, text);
    }
    if (want_exchange) {
      std::snprintf(text, sizeof(text), "%ld stream exchange marks at the nsy_cpe input", chain.exchange_marks());
      score.check(chain.exchange_marks() > 0, text);
    }
    common_finish(score, tally, bench, chain, from);
    std::printf("     %llu cycles, %.1f s\n", static_cast<unsigned long long>(bench.cycle()), elapsed(start));
  }
  return finish(score, tally);
}

int run_dual(uint64_t seed, nsy_env::Mode mode) {
  ChainSetup setup = feature_setup();
  setup.mode = mode;
  setup.pol_rate = 2.0 * M_PI * 20e3;
  const bool qpsk = nsy_env::is_qpsk(mode);
  return run_mode_chain(seed, setup, qpsk ? "DP-QPSK 2.5 GBaud from cold, random rotating polarization"
                                          : "DP-BPSK 2.5 GBaud from cold, random rotating polarization",
                        qpsk ? 1.5 : 1.0);
}

// DP-BPSK received as (x + jy)/sqrt2 and (x - jy)/sqrt2
int run_dual_mixed(uint64_t seed) {
  ChainSetup setup = feature_setup();
  setup.mode = nsy_env::Mode::DpBpsk;
  setup.set_pol = true;
  const double h = M_SQRT1_2;
  setup.pol_matrix = {std::complex<double>(h, 0.0), std::complex<double>(0.0, h), std::complex<double>(h, 0.0),
                      std::complex<double>(0.0, -h)};
  return run_mode_chain(seed, setup, "DP-BPSK 2.5 GBaud, unitary state (x + jy)/sqrt2, (x - jy)/sqrt2", 1.0);
}

// DP-QPSK with X and Y swapped by the channel
int run_dual_swap(uint64_t seed, unsigned map_lead) {
  ChainSetup setup = feature_setup();
  setup.mode = nsy_env::Mode::DpQpsk;
  setup.set_pol = true;
  setup.pol_matrix = {0.0, 1.0, 1.0, 0.0};
  setup.fsy = (NSY_FSY_RESET & ~NSY_FSY_MAP_LEAD_MASK) | (map_lead << NSY_FSY_MAP_LEAD_SHIFT);
  const std::string title = "DP-QPSK 2.5 GBaud, streams swapped, FSY.MAP_LEAD " + std::to_string(map_lead);
  return run_mode_chain(seed, setup, title.c_str(), 1.5, map_lead != 48);
}

// SP-BPSK with nearly all the signal in X (alpha near 1) or in Y (alpha near 0)
int run_alpha(uint64_t seed, bool in_y) {
  ChainSetup setup = feature_setup();
  setup.set_pol = true;
  const double angle = in_y ? M_PI / 2.0 - 0.05 : 0.05;
  setup.pol_matrix = {std::cos(angle), -std::sin(angle), std::sin(angle), std::cos(angle)};
  return run_mode_chain(seed, setup, in_y ? "SP-BPSK 2.5 GBaud, signal in Y (alpha near 0)"
                                          : "SP-BPSK 2.5 GBaud, signal in X (alpha near 1)",
                        1.0);
}

// SP-BPSK with pilots at a given spacing
int run_pilots(uint64_t seed, uint32_t spacing) {
  ChainSetup setup = feature_setup();
  setup.pilots_on = spacing != 0;
  setup.pilot_spacing = spacing ? spacing : 64;
  setup.frame_len = spacing > 1024 ? 8192 : 1024;
  return run_mode_chain(seed, setup, "SP-BPSK 2.5 GBaud from cold", 1.0);
}

// a sink stall longer than the output FIFO, then the stream again; interrupts raised and cleared
int run_stall(uint64_t seed) {
  const auto start = std::chrono::steady_clock::now();
  Score score;
  nsy_cmp::Tally tally;
  ChainSetup setup = feature_setup(seed);
  overrides(setup);
  std::printf("     SP-BPSK 2.5 GBaud, Es/N0 %.1f dB, m_axis_tready low for 20,000 cycles in tracking\n", setup.esn0_db);
  {
    Bench bench(seed, false);
    Chain chain(setup, bench);
    Vnsy_top& top = bench.top();
    acquire(chain, bench, score, 80000, 2);

    // LOCK is enabled by the programming, a write without strobes leaves it set
    char text[160];
    uint32_t irq = read_reg(chain, NSY_IRQ_STATUS_OFFSET);
    std::snprintf(text, sizeof(text), "IRQ_STATUS 0x%03x has LOCK and irq is high", irq);
    score.check((irq & NSY_IRQ_STATUS_LOCK_MASK) && top.irq, text);
    bench.apb().write(NSY_IRQ_STATUS_OFFSET, NSY_IRQ_STATUS_LOCK_MASK, 0x0);
    irq = read_reg(chain, NSY_IRQ_STATUS_OFFSET);
    score.check(irq & NSY_IRQ_STATUS_LOCK_MASK, "IRQ_STATUS.LOCK kept by a write with no byte strobe");
    bench.apb().write(NSY_IRQ_STATUS_OFFSET, NSY_IRQ_STATUS_MASK, 0x3);
    bench.tick();
    bench.tick();
    irq = read_reg(chain, NSY_IRQ_STATUS_OFFSET);
    const uint32_t enable = read_reg(chain, NSY_IRQ_ENABLE_OFFSET);
    std::snprintf(text, sizeof(text), "IRQ_STATUS 0x%03x cleared by a write of ones, irq %d with IRQ_ENABLE 0x%03x", irq,
                  top.irq, enable);
    score.check((irq & enable) == 0 && !top.irq, text);
    bench.apb().write(NSY_IRQ_ENABLE_OFFSET, enable | NSY_IRQ_ENABLE_CW_DROP_MASK);

    // stall, then release
    const uint32_t drops_before = read_reg(chain, NSY_LLR_DROP_COUNT_OFFSET);
    chain.stall(true);
    chain.run_until([] { return false; }, 20000);
    const bool high_in_stall = top.irq;
    chain.stall(false);
    const uint64_t released = bench.cycle();
    const double from = chain.channel().time();
    const double until = from + 8.0 * setup.frame_len / setup.symbol_rate;
    run_to_time(chain, until + 2e-6);
    const uint32_t drops_after = read_reg(chain, NSY_LLR_DROP_COUNT_OFFSET);
    irq = read_reg(chain, NSY_IRQ_STATUS_OFFSET);
    std::snprintf(text, sizeof(text), "LLR_DROP_COUNT went from %u to %u in the stall", drops_before, drops_after);
    std::printf("     %s\n", text);
    score.check(drops_after > drops_before, text);
    std::snprintf(text, sizeof(text), "IRQ_STATUS 0x%03x has CW_DROP and irq rose in the stall", irq);
    score.check((irq & NSY_IRQ_STATUS_CW_DROP_MASK) && high_in_stall, text);
    bench.apb().write(NSY_IRQ_STATUS_OFFSET, NSY_IRQ_STATUS_CW_DROP_MASK);
    irq = read_reg(chain, NSY_IRQ_STATUS_OFFSET);
    score.check(!(irq & NSY_IRQ_STATUS_CW_DROP_MASK), "IRQ_STATUS.CW_DROP cleared by a write of one");

    // the stream resumes with whole codewords that match the transmitted bits
    long after_release = 0;
    for (const Delivered& cw : chain.delivered()) after_release += cw.cycle > released;
    std::snprintf(text, sizeof(text), "%ld codewords delivered after the stall, %ld frames cut by drops", after_release,
                  chain.frames_cut());
    std::printf("     %s\n", text);
    score.check(after_release >= 8 * 3, text);
    const Counts counts = counts_between(chain, from, until);
    check_ber(score, counts, 1e-3, 4096, "after the stall");
    score.check(chain.tracking(), "still in SUP_TRACK");
    common_finish(score, tally, bench, chain, from);
    std::printf("     %llu cycles, %.1f s\n", static_cast<unsigned long long>(bench.cycle()), elapsed(start));
  }
  return finish(score, tally);
}

namespace {

constexpr unsigned kSupSweep = 2;
constexpr unsigned kTapEntries = 28;
constexpr unsigned kTapWindowEntries = 32;
constexpr int32_t kTapUnity = 1 << 21;

struct TapValue {
  int32_t re = 0;
  int32_t im = 0;
};

using TapSet = std::array<TapValue, kTapEntries>;

// unity centre taps of hxx and hyy
TapSet identity_taps() {
  TapSet taps{};
  taps[0 * 7 + 3].re = kTapUnity;
  taps[3 * 7 + 3].re = kTapUnity;
  return taps;
}

// reset and flush value: the start set of the nsy_eq chapter in hxx and hyy
TapSet start_taps() {
  const int32_t coefficients[7] = {-47, -18, 172, 295, 172, -18, -47};
  TapSet taps{};
  for (unsigned tap = 0; tap < 7; ++tap) {
    taps[0 * 7 + tap].re = coefficients[tap] * 4096;
    taps[3 * 7 + tap].re = coefficients[tap] * 4096;
  }
  return taps;
}

uint32_t tap_offset(unsigned index, bool imag) { return NSY_EQ_TAPS_BASE + 8u * index + (imag ? 4u : 0u); }

bool write_taps(Chain& chain, Bench& bench, const TapSet& taps) {
  bool ok = true;
  for (unsigned index = 0; index < kTapEntries; ++index) {
    ok &= bench.apb().write(tap_offset(index, false), static_cast<uint32_t>(taps[index].re));
    ok &= bench.apb().write(tap_offset(index, true), static_cast<uint32_t>(taps[index].im));
  }
  (void)chain;
  return ok;
}

// snapshot command, then every word of the window; false if a word is not sign-extended or
// an unused entry is not zero
bool snapshot_taps(Chain& chain, Bench& bench, TapSet& taps) {
  bool ok = bench.apb().write(NSY_COMMAND_OFFSET, NSY_COMMAND_TAP_SNAP_MASK);
  for (unsigned index = 0; index < kTapWindowEntries; ++index) {
    for (int rail = 0; rail < 2; ++rail) {
      const uint32_t word = read_reg(chain, tap_offset(index, rail != 0));
      const int32_t value = static_cast<int32_t>(word);
      if (index >= kTapEntries) {
        ok &= word == 0;
        continue;
      }
      ok &= value >= -(1 << 23) && value < (1 << 23);
      (rail ? taps[index].im : taps[index].re) = value;
    }
  }
  return ok;
}

int tap_differences(const TapSet& a, const TapSet& b, char* text, std::size_t size) {
  int differ = 0;
  for (unsigned index = 0; index < kTapEntries; ++index) {
    if (a[index].re == b[index].re && a[index].im == b[index].im) continue;
    if (differ++ == 0)
      std::snprintf(text, size, "entry %u reads (%d, %d), expected (%d, %d)", index, a[index].re, a[index].im,
                    b[index].re, b[index].im);
  }
  return differ;
}

// the snapshot register of the nsy_eq model, as the last snapshot command left it
TapSet model_taps(Chain& chain) {
  TapSet taps{};
  for (unsigned index = 0; index < kTapEntries; ++index) {
    const EqTapRsp rsp = chain.model().eq().snapshot_entry(index);
    taps[index].re = rsp.data_re;
    taps[index].im = rsp.data_im;
  }
  return taps;
}

// load command, then LOAD_PENDING from the read set up right after it until it clears
bool load_taps(Chain& chain, Bench& bench, Score& score, const char* when) {
  const long beats_before = chain.eq_inputs();
  bool ok = bench.apb().write(NSY_COMMAND_OFFSET, NSY_COMMAND_TAP_LOAD_MASK);
  const bool pending_first = read_reg(chain, NSY_EQ_TAP_STATUS_OFFSET) & NSY_EQ_TAP_STATUS_LOAD_PENDING_MASK;
  bool cleared = false;
  for (int poll = 0; poll < 256 && !cleared; ++poll)
    cleared = !(read_reg(chain, NSY_EQ_TAP_STATUS_OFFSET) & NSY_EQ_TAP_STATUS_LOAD_PENDING_MASK);
  const bool dropped = read_reg(chain, NSY_EQ_TAP_STATUS_OFFSET) & NSY_EQ_TAP_STATUS_LOAD_DROPPED_MASK;
  char text[200];
  std::snprintf(text, sizeof(text),
                "%s: LOAD_PENDING read %d right after TAP_LOAD and cleared %s, LOAD_DROPPED %d, %ld beats into nsy_eq",
                when, pending_first, cleared ? "within 256 reads" : "never", dropped, chain.eq_inputs() - beats_before);
  std::printf("     %s\n", text);
  score.check(ok && pending_first && cleared && !dropped && chain.eq_inputs() > beats_before, text);
  return ok;
}

}  // namespace

// equalizer tap window under traffic: a load and a snapshot while the sequencer is held in the
// sweep step, where nsy_eq takes beats with adaptation off, then acquisition and a load of the
// adapted taps in tracking, with every unit model compared throughout
int run_taps(uint64_t seed) {
  const auto start = std::chrono::steady_clock::now();
  Score score;
  nsy_cmp::Tally tally;
  ChainSetup setup = feature_setup(seed);
  overrides(setup);
  // a zero tolerance with the timeout off keeps the sweep from ever finding the carrier
  setup.sup_sweep = NSY_SUP_SWEEP_RESET & ~NSY_SUP_SWEEP_TOL_MASK;
  setup.sweep_timeout = 0;
  std::printf("     SP-BPSK 2.5 GBaud, Es/N0 %.1f dB, tap load and snapshot held in SUP_SWEEP, then in tracking\n",
              setup.esn0_db);
  {
    Bench bench(seed, false);
    Chain chain(setup, bench);
    std::mt19937 rng(static_cast<uint32_t>(seed) ^ 0x7a9u);
    char text[240];
    bench.top().rst_n = 0;
    for (int cycle = 0; cycle < 8; ++cycle) bench.tick();
    bench.top().rst_n = 1;
    score.check(chain.program(), "APB programming of mode and settings");

    // held in the sweep step with beats flowing
    const bool held = chain.run_until([&] { return chain.sup_state() == kSupSweep; }, 40000);
    const long beats_held = chain.eq_inputs();
    chain.run_until([] { return false; }, 3000);
    std::snprintf(text, sizeof(text), "SUP_SWEEP reached and held, %ld beats into nsy_eq in 3,000 cycles",
                  chain.eq_inputs() - beats_held);
    std::printf("     %s\n", text);
    score.check(held && chain.sup_state() == kSupSweep && chain.eq_inputs() - beats_held > 1000, text);

    // the flush of the retune left the start taps
    TapSet read{};
    bool ok = snapshot_taps(chain, bench, read);
    int differ = tap_differences(read, start_taps(), text, sizeof(text));
    score.check(ok && differ == 0, differ ? text : "snapshot before any load holds the start taps");

    // a load of the identity with small random offsets, one failing write in between
    TapSet loaded = identity_taps();
    std::uniform_int_distribution<int32_t> offset(-(1 << 14), 1 << 14);
    for (TapValue& tap : loaded) {
      tap.re += offset(rng);
      tap.im += offset(rng);
    }
    score.check(write_taps(chain, bench, loaded), "staging writes of all 28 taps");
    score.check(!bench.apb().write(tap_offset(5, false), 0x00123456u, 0x3), "a tap write without pstrb[2] fails");
    load_taps(chain, bench, score, "in SUP_SWEEP");
    ok = snapshot_taps(chain, bench, read);
    differ = tap_differences(read, loaded, text, sizeof(text));
    score.check(ok && differ == 0, differ ? text : "snapshot after the load holds the loaded taps");
    score.check(chain.sup_state() == kSupSweep, "still in SUP_SWEEP, so no update touched the taps");

    // acquisition, which may restart and flush the loaded taps
    bench.apb().write(NSY_SUP_SWEEP_OFFSET, NSY_SUP_SWEEP_RESET);
    bench.apb().write(NSY_SUP_TMO_SWEEP_OFFSET, NSY_SUP_TMO_SWEEP_RESET);
    const bool locked = chain.run_until(
        [&] { return chain.tracking() && chain.aligned() && chain.frames_complete() >= 2; }, 100000);
    std::snprintf(text, sizeof(text), "SUP_TRACK with 2 whole frames matched after the load (cycle %llu)",
                  static_cast<unsigned long long>(bench.cycle()));
    std::printf("     %s\n", text);
    score.check(locked, text);

    // the adapted taps read back and loaded again while DD adaptation runs
    ok = snapshot_taps(chain, bench, read);
    differ = tap_differences(read, loaded, text, sizeof(text));
    std::printf("     snapshot in tracking: %d of 28 entries moved from the loaded values\n", differ);
    score.check(ok && differ > 0, "snapshot in tracking shows the adapted taps");
    differ = tap_differences(read, model_taps(chain), text, sizeof(text));
    std::printf("     snapshot in tracking against the nsy_eq model: %d of 28 entries differ\n", differ);
    score.check(differ == 0, differ ? text : "snapshot in tracking equals the snapshot of the nsy_eq model");
    score.check(write_taps(chain, bench, read), "staging writes of the adapted taps");
    const double from = chain.channel().time();
    load_taps(chain, bench, score, "in SUP_TRACK");
    const double until = from + 8.0 * setup.frame_len / setup.symbol_rate;
    run_to_time(chain, until + 2e-6);
    const Counts counts = counts_between(chain, from, until);
    check_ber(score, counts, 1e-3, 4096, "after the load in tracking");
    score.check(chain.tracking(), "still in SUP_TRACK");
    common_finish(score, tally, bench, chain, from);
    std::printf("     %llu cycles, %.1f s\n", static_cast<unsigned long long>(bench.cycle()), elapsed(start));
  }
  return finish(score, tally);
}

// DP-QPSK with the Y row of the equalizer loaded as a copy of the X row in tracking, so both
// rows carry one polarization: nsy_fsy reports the degenerate equalizer at the next preamble,
// nsy_sup reloads the Y row, the reload is reported in the status, the statistics and the
// interrupt status, and nsy_cpe erases the streams until a pilot or, with pilots off, the
// hand-over at the next preamble hit resolves them again. With pair_on_y the X row is loaded
// as a copy of the Y row instead, so both rows carry polarization Y.
int run_degenerate(uint64_t seed, bool pilots, bool pair_on_y) {
  const auto start = std::chrono::steady_clock::now();
  Score score;
  nsy_cmp::Tally tally;
  ChainSetup setup = feature_setup(seed);
  setup.mode = nsy_env::Mode::DpQpsk;
  setup.carrier_hz = setup.symbol_rate / 16.0;
  setup.pilots_on = pilots;
  setup.pilot_spacing = 64;
  overrides(setup);
  std::printf("     DP-QPSK 2.5 GBaud, Es/N0 %.1f dB, pilots %s, %s in tracking\n", setup.esn0_db,
              pilots ? "at 64" : "off",
              pair_on_y ? "X row loaded as a copy of the Y row" : "Y row loaded as a copy of the X row");
  {
    Bench bench(seed, false);
    Chain chain(setup, bench);
    char text[240];
    acquire(chain, bench, score, 120000, 2);
    const bool started = chain.run_until([&] { return chain.dd_started(); }, 60000);
    std::snprintf(text, sizeof(text), "DD-LMS started in SUP_TRACK (cycle %llu)",
                  static_cast<unsigned long long>(bench.cycle()));
    std::printf("     %s\n", text);
    score.check(started && chain.tracking(), text);
    run_to_time(chain, chain.channel().time() + 2.0 * setup.frame_len / setup.symbol_rate);

    // statistics and interrupt status from here on
    bench.apb().write(NSY_COMMAND_OFFSET, NSY_COMMAND_SNAPSHOT_MASK);
    bench.apb().write(NSY_IRQ_STATUS_OFFSET, NSY_IRQ_STATUS_MASK);
    score.check(!(read_reg(chain, NSY_IRQ_STATUS_OFFSET) & NSY_IRQ_STATUS_RELOAD_MASK), "no reload before the load");

    // hyx takes hxx and hyy takes hxy, or for a pair on Y hxx takes hyx and hxy takes hyy
    TapSet taps{};
    score.check(snapshot_taps(chain, bench, taps), "snapshot of the adapted taps");
    TapSet copied = taps;
    const unsigned from_row = pair_on_y ? 2 : 0;
    const unsigned to_row = pair_on_y ? 0 : 2;
    for (unsigned tap = 0; tap < 7; ++tap) {
      copied[to_row * 7 + tap] = taps[from_row * 7 + tap];
      copied[(to_row + 1) * 7 + tap] = taps[(from_row + 1) * 7 + tap];
    }
    score.check(write_taps(chain, bench, copied), "staging writes of the degenerate taps");
    const double loaded_at = chain.channel().time();
    load_taps(chain, bench, score, "degenerate rows in SUP_TRACK");

    // the reload follows the next preamble hit
    double reload_at = 0.0;
    const bool reported = chain.run_until(
        [&] {
          if (!(read_reg(chain, NSY_IRQ_STATUS_OFFSET) & NSY_IRQ_STATUS_RELOAD_MASK)) return false;
          reload_at = chain.channel().time();
          return true;
        },
        4 * setup.frame_len);
    if (reported)
      std::snprintf(text, sizeof(text), "IRQ_STATUS.RELOAD set %.2f us after the load", (reload_at - loaded_at) * 1e6);
    else
      std::snprintf(text, sizeof(text), "IRQ_STATUS.RELOAD not set within %u cycles of the load", 4 * setup.frame_len);
    std::printf("     %s\n", text);
    score.check(reported, text);
    bench.apb().write(NSY_COMMAND_OFFSET, NSY_COMMAND_SNAPSHOT_MASK);
    const uint32_t reloads = read_reg(chain, NSY_STAT_RELOADS_OFFSET);
    std::snprintf(text, sizeof(text), "STAT_RELOADS %u after the load", reloads);
    std::printf("     %s\n", text);
    score.check(reloads == 1, text);

    // The symbols erased by nsy_cpe were received before the reload reached the interrupt
    // status, so the erasures are counted from the load, the errors from the reload.
    const double frame = setup.frame_len / setup.symbol_rate;
    const double settled = reload_at + 2.0 * frame;
    const double until = settled + 8.0 * frame;
    run_to_time(chain, until + 2e-6);
    const Counts degenerate = counts_between(chain, loaded_at, reload_at);
    const Counts recovery = counts_between(chain, loaded_at, settled);
    std::printf("     between the load and the reload: %ld errors, %ld zero LLRs in %ld\n", degenerate.errors,
                degenerate.zeros, degenerate.llrs);
    std::snprintf(text, sizeof(text), "%ld zero LLRs from the load to two frames after the reload", recovery.zeros);
    std::printf("     %s\n", text);
    score.check(recovery.zeros >= 64, text);

    // bound as in the other DP-QPSK chain tests, three times the BER 1.5 dB below Es/N0
    auto bound = [&](const Counts& counts) {
      const double esn0 = std::pow(10.0, (setup.esn0_db - 1.5) / 10.0);
      const double expected = 0.5 * std::erfc(std::sqrt(esn0) / std::sqrt(2.0));
      return std::min(1e-2, std::max(3.0 * expected, 10.0 / std::max<long>(counts.llrs, 1)));
    };
    // wrong decisions among the LLRs that were not erased
    Counts after = counts_between(chain, reload_at, settled);
    after.llrs -= after.zeros;
    after.zeros = 0;
    check_ber(score, after, bound(after), 2048, "two frames after the reload, LLRs not erased");
    const Counts steady = counts_between(chain, settled, until);
    check_ber(score, steady, bound(steady), 4096, "eight frames after them");
    score.check(chain.tracking(), "still in SUP_TRACK");
    bench.apb().write(NSY_COMMAND_OFFSET, NSY_COMMAND_SNAPSHOT_MASK);
    std::snprintf(text, sizeof(text), "STAT_RELOADS %u over the recovery", read_reg(chain, NSY_STAT_RELOADS_OFFSET));
    std::printf("     %s\n", text);
    common_finish(score, tally, bench, chain, settled);
    std::printf("     %llu cycles, %.1f s\n", static_cast<unsigned long long>(bench.cycle()), elapsed(start));
  }
  return finish(score, tally);
}

// every format from cold with the reset EQ: the equalizer tracks by CMA from carrier lock,
// nsy_sup starts DD-LMS, and eight frames after the DD start are counted
int run_dd_start(uint64_t seed, nsy_env::Mode mode) {
  const auto start = std::chrono::steady_clock::now();
  Score score;
  nsy_cmp::Tally tally;
  ChainSetup setup = feature_setup();
  setup.mode = mode;
  const bool qpsk = nsy_env::is_qpsk(mode);
  // inside the QPSK estimator range of Rs/8
  if (qpsk) setup.carrier_hz = setup.symbol_rate / 16.0;
  setup.seed = seed;
  overrides(setup);
  static const char* const names[] = {"SP-BPSK", "SP-QPSK", "DP-BPSK", "DP-QPSK"};
  std::printf("     %s 2.5 GBaud from cold, reset EQ 0x%08x, Es/N0 %.1f dB, carrier %.1f MHz\n",
              names[static_cast<unsigned>(mode)], setup.eq, setup.esn0_db, setup.carrier_hz / 1e6);
  {
    Bench bench(seed, false);
    Chain chain(setup, bench);
    char text[200];
    acquire(chain, bench, score, 120000, 2);
    const bool started = chain.run_until([&] { return chain.dd_started(); }, 60000);
    std::snprintf(text, sizeof(text), "DD-LMS started in SUP_TRACK (cycle %llu)",
                  static_cast<unsigned long long>(bench.cycle()));
    std::printf("     %s\n", text);
    score.check(started && chain.tracking(), text);

    // the settle of nsy_eq and one frame, then eight frames in DD-LMS
    const double frame = setup.frame_len / setup.symbol_rate;
    const double from = chain.channel().time() + frame;
    const double until = from + 8.0 * frame;
    run_to_time(chain, until + 2e-6);
    const Counts counts = counts_between(chain, from, until);
    const double esn0 = std::pow(10.0, (setup.esn0_db - (qpsk ? 1.5 : 1.0)) / 10.0);
    const double q = qpsk ? std::sqrt(esn0) : std::sqrt(2.0 * esn0);
    const double expected = 0.5 * std::erfc(q / std::sqrt(2.0));
    const double bound = std::min(1e-2, std::max(3.0 * expected, 10.0 / std::max<long>(counts.llrs, 1)));
    check_ber(score, counts, bound, 4096, "eight frames in DD-LMS");
    score.check(chain.tracking() && chain.dd_started(), "still in SUP_TRACK with DD-LMS");
    common_finish(score, tally, bench, chain, from);
    std::printf("     %llu cycles, %.1f s\n", static_cast<unsigned long long>(bench.cycle()), elapsed(start));
  }
  return finish(score, tally);
}

// DP-QPSK with Y one symbol behind X
int run_dual_offset(uint64_t seed) {
  ChainSetup setup = feature_setup();
  setup.mode = nsy_env::Mode::DpQpsk;
  setup.y_delay = 1;
  return run_mode_chain(seed, setup, "DP-QPSK 2.5 GBaud, Y one symbol after X", 1.5);
}

// a carrier ramp through zero in tracking, with the reported residual following it
int run_doppler(uint64_t seed) {
  const auto start = std::chrono::steady_clock::now();
  Score score;
  nsy_cmp::Tally tally;
  ChainSetup setup = feature_setup(seed);
  // 2e-6 cycles per symbol squared, the steepest ramp of the nsy_cfe test plan,
  // through zero 15 us after the start
  setup.doppler_hz_per_s = 2e-6 * setup.symbol_rate * setup.symbol_rate;
  setup.carrier_hz = -setup.doppler_hz_per_s * 15e-6;
  overrides(setup);
  std::printf("     SP-BPSK 2.5 GBaud, carrier %.1f MHz ramping at %.3g Hz/s, Es/N0 %.1f dB\n", setup.carrier_hz / 1e6,
              setup.doppler_hz_per_s, setup.esn0_db);
  {
    Bench bench(seed, false);
    Chain chain(setup, bench);
    acquire(chain, bench, score, 80000, 2);
    const double from = chain.channel().time();
    const double until = 30e-6;
    long reports = 0;
    long off = 0;
    double worst = 0.0;
    bool crossed_low = false;
    bool crossed_high = false;
    // the report lags the carrier by the chain latency, well under 1 us
    const double lag = 0.5e-6;
    const double tolerance = setup.symbol_rate / 100.0;
    chain.run_until(
        [&] {
          const double now = chain.channel().time();
          if (now >= until) return true;
          if (!chain.tracking()) return false;
          const int32_t report = static_cast<int32_t>(read_reg(chain, NSY_SUP_FREQ_REPORT_OFFSET));
          const int32_t front = static_cast<int32_t>(read_reg(chain, NSY_DDC_FREQ_OFFSET));
          const double seen = (static_cast<double>(report) + front) / 4294967296.0 * nsy_env::kConverterRate;
          const double want = setup.carrier_hz + setup.doppler_hz_per_s * (now - lag);
          ++reports;
          worst = std::max(worst, std::fabs(seen - want));
          off += std::fabs(seen - want) > tolerance;
          crossed_low |= want < -tolerance;
          crossed_high |= want > tolerance;
          return false;
        },
        200000);
    char text[200];
    std::snprintf(text, sizeof(text),
                  "SUP_FREQ_REPORT plus DDC_FREQ within %.0f MHz of the carrier in %ld of %ld reads, worst %.1f MHz",
                  tolerance / 1e6, reports - off, reports, worst / 1e6);
    std::printf("     %s\n", text);
    score.check(reports > 20 && off == 0, text);
    score.check(crossed_low && crossed_high, "the reads span the carrier from below to above zero");
    const Counts counts = counts_between(chain, from, until);
    check_ber(score, counts, 1e-2, 4096, "across the ramp");
    score.check(chain.tracking(), "still in SUP_TRACK");
    common_finish(score, tally, bench, chain, from);
    std::printf("     %llu cycles, %.1f s\n", static_cast<unsigned long long>(bench.cycle()), elapsed(start));
  }
  return finish(score, tally);
}

// a Doppler ramp that carries the residual past the handover threshold in tracking, with a
// fade on the ramp
int run_nco_handover(uint64_t seed) {
  const auto start = std::chrono::steady_clock::now();
  Score score;
  nsy_cmp::Tally tally;
  ChainSetup setup = feature_setup(seed);
  const double rs = setup.symbol_rate;
  // 1e-6 cycles per symbol squared, half the steepest ramp of the nsy_cfe test plan, through
  // zero 15 us after the start, so the carrier moves more than Rs/4 from the front NCO of the
  // first lock, past the BPSK estimator range
  setup.doppler_hz_per_s = 1e-6 * rs * rs;
  setup.carrier_hz = -setup.doppler_hz_per_s * 15e-6;
  overrides(setup);
  const double until = 135e-6;
  const nsy_env::Fade fade{60e-6, 1e-6, 10.0};
  std::printf("     SP-BPSK 2.5 GBaud, carrier %.1f MHz ramping at %.3g Hz/s to %.1f MHz, 10 dB fade of 1 us at 60 us\n",
              setup.carrier_hz / 1e6, setup.doppler_hz_per_s,
              (setup.carrier_hz + setup.doppler_hz_per_s * until) / 1e6);
  {
    Bench bench(seed, false);
    Chain chain(setup, bench);
    chain.channel().add_fade(fade);
    const Vnsy_top& top_ = bench.top();

    // every front NCO load under lock, and the markers it leaves at the DDC output and at nsy_cfe
    const double step_limit = rs / 256.0 / nsy_env::kConverterRate * 4294967296.0;
    long steps = 0;
    long steps_large = 0;
    long loads_repeated = 0;
    long steps_in_fade = 0;
    long ddc_markers = 0;
    long cfe_markers = 0;
    long cfe_markers_wrong = 0;
    long markers_stray = 0;
    bool front_valid = false;
    uint32_t front = 0;
    int32_t step_now = 0;
    bool ddc_due = false;
    bool cfe_due = false;
    // nsy_cfe takes a beat on the flush it registered from the clock before
    bool cfe_flush_q = false;
    double largest = 0.0;
    chain.set_cycle_hook([&] {
      const unsigned state = PROBE(sup_state);
      const bool locked = state == kSupTrack || state == kSupHoldover;
      if (PROBE(ddc_flush)) front_valid = false;
      if (PROBE(ddc_freq_load)) {
        const uint32_t freq = PROBE(ddc_freq);
        if (locked && front_valid && freq != front) {
          ++steps;
          step_now = static_cast<int32_t>(freq - front);
          largest = std::max(largest, std::fabs(static_cast<double>(step_now)));
          steps_large += std::fabs(static_cast<double>(step_now)) > step_limit;
          const Fade window = from_port<Fade>(PROBE(fade));
          const double now = chain.channel().time();
          steps_in_fade += (window.active && !window.ended) ||
                           (now > fade.start_s + 0.1e-6 && now < fade.start_s + fade.length_s);
          ddc_due = true;
          cfe_due = true;
        } else if (locked && front_valid) {
          ++loads_repeated;
        }
        front = freq;
        front_valid = true;
      }
      if (PROBE(ddc_valid) && from_port<SmpBeat>(PROBE(ddc_beat)).side.marker) {
        if (locked && ddc_due) ++ddc_markers;
        else if (locked) ++markers_stray;
        ddc_due = false;
      }
      const bool cfe_flush = cfe_flush_q;
      cfe_flush_q = PROBE(cfe_flush);
      if (PROBE(eq_valid) && !cfe_flush && from_port<SymBeat>(PROBE(eq_beat)).side.marker) {
        if (locked && cfe_due) {
          ++cfe_markers;
          cfe_markers_wrong += static_cast<int32_t>(PROBE(cfe_front_step)) != step_now;
        } else if (locked) {
          ++markers_stray;
        }
        cfe_due = false;
      }
    });

    acquire(chain, bench, score, 80000, 2);
    const double from = chain.channel().time();
    const uint32_t front_at_lock = read_reg(chain, NSY_DDC_FREQ_OFFSET);

    // the report follows the carrier within the tolerance of test-top-doppler plus one
    // step in flight, and the residual stays within the threshold plus Rs/64
    const double lag = 0.5e-6;
    const double residual_bound = static_cast<double>(NSY_SUP_HAND_THRESH_RESET) / 4294967296.0 + 1.0 / 64.0;
    long busy_reads = 0;
    const double tolerance = rs / 100.0 + rs / 256.0;
    long reads = 0;
    long off = 0;
    long held_reads = 0;
    long held_outside = 0;
    double worst = 0.0;
    double widest = 0.0;
    chain.run_until(
        [&] {
          const double now = chain.channel().time();
          if (now >= until) return true;
          const unsigned seq = chain.sup_state();
          if ((seq != kSupTrack && seq != kSupHoldover) || !chain.carrier_gear()) return false;
          const uint32_t state = read_reg(chain, NSY_SUP_STATE_OFFSET);
          busy_reads += (state & NSY_SUP_STATE_HAND_BUSY_MASK) != 0;
          const int32_t report = static_cast<int32_t>(read_reg(chain, NSY_SUP_FREQ_REPORT_OFFSET));
          const int32_t nco = static_cast<int32_t>(read_reg(chain, NSY_DDC_FREQ_OFFSET));
          const int32_t residual = static_cast<int32_t>(read_reg(chain, NSY_CFE_FREQ_OFFSET));
          if (steps > 0) widest = std::max(widest, std::fabs(static_cast<double>(residual)) / 4294967296.0);
          const bool fading = now > fade.start_s && now < fade.start_s + fade.length_s + 2e-6;
          if (state & NSY_SUP_STATE_FREQ_HELD_MASK) {
            ++held_reads;
            held_outside += !fading;
            return false;
          }
          const double seen = (static_cast<double>(report) + nco) / 4294967296.0 * nsy_env::kConverterRate;
          const double want = setup.carrier_hz + setup.doppler_hz_per_s * (now - lag);
          ++reads;
          worst = std::max(worst, std::fabs(seen - want));
          off += std::fabs(seen - want) > tolerance;
          return false;
        },
        400000);
    char text[240];
    const double moved = static_cast<int32_t>(read_reg(chain, NSY_DDC_FREQ_OFFSET) - front_at_lock) /
                         4294967296.0 * nsy_env::kConverterRate;
    std::snprintf(text, sizeof(text), "front NCO moved %.1f MHz (%.3f Rs) under lock in %ld steps, largest %.0f (limit %.0f)",
                  moved / 1e6, moved / rs, steps, largest, step_limit);
    std::printf("     %s\n", text);
    score.check(moved > rs / 4.0 && steps_large == 0, text);
    std::snprintf(text, sizeof(text),
                  "every step marked once: %ld at the DDC output and %ld at nsy_cfe for %ld steps, %ld stray markers, "
                  "%ld with another front_step, %ld repeated loads",
                  ddc_markers, cfe_markers, steps, markers_stray, cfe_markers_wrong, loads_repeated);
    std::printf("     %s\n", text);
    score.check(ddc_markers == steps && cfe_markers == steps && markers_stray == 0 && cfe_markers_wrong == 0, text);
    std::snprintf(text, sizeof(text), "%ld steps in the fade", steps_in_fade);
    score.check(steps_in_fade == 0, text);
    std::snprintf(text, sizeof(text),
                  "SUP_FREQ_REPORT plus DDC_FREQ within %.1f MHz of the carrier in %ld of %ld measured reads, worst %.1f MHz, "
                  "HAND_BUSY in %ld",
                  tolerance / 1e6, reads - off, reads, worst / 1e6, busy_reads);
    std::printf("     %s\n", text);
    score.check(reads > 100 && off == 0, text);
    std::snprintf(text, sizeof(text), "FREQ_HELD in %ld reads, %ld of them outside the fade and the 2 us after it",
                  held_reads, held_outside);
    std::printf("     %s\n", text);
    score.check(held_reads > 0 && held_outside == 0, text);
    std::snprintf(text, sizeof(text), "nsy_cfe frequency after the first step within %.4f cycles per symbol, bound %.4f",
                  widest, residual_bound);
    std::printf("     %s\n", text);
    score.check(widest < residual_bound, text);

    // decisions outside the fade and its recovery, against the BPSK loss target
    run_to_time(chain, until + 2e-6);
    Counts counts;
    each_llr(chain, [&](double t, int llr, int bit) {
      if (t < from || t >= until) return;
      if (t > fade.start_s - 0.1e-6 && t < fade.start_s + fade.length_s + 2e-6) return;
      count(counts, llr, bit);
    });
    const double q = std::sqrt(std::pow(10.0, (setup.esn0_db - 1.0) / 10.0));
    const double expected = 0.5 * std::erfc(q / std::sqrt(2.0));
    const double bound = std::min(1e-2, std::max(3.0 * expected, 10.0 / std::max<long>(counts.llrs, 1)));
    check_ber(score, counts, bound, 65536, "ramp in tracking outside the fade");
    score.check(chain.tracking(), "still in SUP_TRACK");
    common_finish(score, tally, bench, chain, from, fade.start_s - 0.1e-6, fade.start_s + fade.length_s + 2e-6);
    std::printf("     %llu cycles, %.1f s\n", static_cast<unsigned long long>(bench.cycle()), elapsed(start));
  }
  return finish(score, tally);
}

// SP-QPSK with a carrier near Rs/5, outside the ±Rs/8 range of the fourth-power estimator
int run_sweep_alias(uint64_t seed) {
  const auto start = std::chrono::steady_clock::now();
  Score score;
  nsy_cmp::Tally tally;
  ChainSetup setup = feature_setup(seed);
  setup.mode = nsy_env::Mode::SpQpsk;
  setup.carrier_hz = setup.symbol_rate / 5.0;
  overrides(setup);
  std::printf("     SP-QPSK 2.5 GBaud from cold, carrier %.1f MHz (Rs/5), Es/N0 %.1f dB\n", setup.carrier_hz / 1e6,
              setup.esn0_db);
  {
    Bench bench(seed, false);
    Chain chain(setup, bench);
    acquire(chain, bench, score, 120000, 2);
    const double from = chain.channel().time();
    const double until = from + 6.0 * setup.frame_len / setup.symbol_rate;
    char text[200];

    // the sweep must leave a residual inside the range of the carrier loop
    const int32_t offset = static_cast<int32_t>(read_reg(chain, NSY_SUP_SWEEP_OFFSET_OFFSET));
    const int32_t front = static_cast<int32_t>(read_reg(chain, NSY_DDC_FREQ_OFFSET));
    const double left = setup.carrier_hz - static_cast<double>(front) / 4294967296.0 * nsy_env::kConverterRate;
    std::snprintf(text, sizeof(text),
                  "sweep offset %.1f MHz, front NCO leaves %.1f MHz, inside the carrier loop range of %.1f MHz",
                  static_cast<double>(offset) / 4294967296.0 * nsy_env::kConverterRate / 1e6, left / 1e6,
                  setup.symbol_rate / 8e6);
    std::printf("     %s\n", text);
    score.check(std::fabs(left) < setup.symbol_rate / 8.0, text);

    // an Rs/4 alias would put the estimate 625 MHz away
    long reports = 0;
    long off = 0;
    double worst = 0.0;
    const double tolerance = setup.symbol_rate / 100.0;
    chain.run_until(
        [&] {
          if (chain.channel().time() >= until) return true;
          if (!chain.tracking()) return false;
          const int32_t report = static_cast<int32_t>(read_reg(chain, NSY_SUP_FREQ_REPORT_OFFSET));
          const int32_t front = static_cast<int32_t>(read_reg(chain, NSY_DDC_FREQ_OFFSET));
          const double seen = (static_cast<double>(report) + front) / 4294967296.0 * nsy_env::kConverterRate;
          ++reports;
          worst = std::max(worst, std::fabs(seen - setup.carrier_hz));
          off += std::fabs(seen - setup.carrier_hz) > tolerance;
          return false;
        },
        200000);
    std::snprintf(text, sizeof(text),
                  "SUP_FREQ_REPORT plus DDC_FREQ within %.0f MHz of the carrier in %ld of %ld reads, worst %.1f MHz",
                  tolerance / 1e6, reports - off, reports, worst / 1e6);
    std::printf("     %s\n", text);
    score.check(reports >= 10 && off == 0, text);
    run_to_time(chain, until + 2e-6);

    // bit error probability at the Es/N0 less the 1.5 dB loss target
    const Counts counts = counts_between(chain, from, until);
    const double q = std::sqrt(std::pow(10.0, (setup.esn0_db - 1.5) / 10.0));
    const double expected = 0.5 * std::erfc(q / std::sqrt(2.0));
    const double bound = std::min(1e-2, std::max(3.0 * expected, 10.0 / std::max<long>(counts.llrs, 1)));
    if (std::getenv("NSY_CHAIN_CARRIER_TRACE")) codeword_log(chain, from);
    check_ber(score, counts, bound, 4096, "six frames in tracking");
    score.check(chain.tracking(), "still in SUP_TRACK");
    common_finish(score, tally, bench, chain, from);
    std::printf("     %llu cycles, %.1f s\n", static_cast<unsigned long long>(bench.cycle()), elapsed(start));
  }
  return finish(score, tally);
}

// one pilot received with the wrong sign in tracking
int run_noisy_pilot(uint64_t seed) {
  const auto start = std::chrono::steady_clock::now();
  Score score;
  nsy_cmp::Tally tally;
  ChainSetup setup = feature_setup(seed);
  setup.pilots_on = true;
  setup.pilot_spacing = 64;
  overrides(setup);
  std::printf("     SP-BPSK 2.5 GBaud, Es/N0 %.1f dB, pilots at %u, one pilot inverted in tracking\n", setup.esn0_db,
              setup.pilot_spacing);
  {
    Bench bench(seed, false);
    Chain chain(setup, bench);
    acquire(chain, bench, score, 80000, 2);
    nsy_env::Channel& channel = chain.channel();
    const double from = channel.time();
    const uint32_t frame = frame_at(chain, from) + 2;
    const double pilot = static_cast<double>(frame) * setup.frame_len + nsy_env::kPreambleLen + 4.0 * setup.pilot_spacing;
    chain.transmitter().invert(static_cast<uint64_t>(pilot));
    const double rs = setup.symbol_rate;
    const double until = channel.symbol_time(static_cast<double>(frame + 6) * setup.frame_len);
    run_to_time(chain, until + 2e-6);
    Counts interval;
    Counts all;
    each_llr(chain, [&](double t, int llr, int bit) {
      if (t < from || t >= until) return;
      count(all, llr, bit);
      const double symbols = (t - channel.symbol_time(pilot)) * rs;
      if (symbols > 0.0 && symbols < 2.0 * setup.pilot_spacing) count(interval, llr, bit);
    });
    check_ber(score, interval, 1e-2, 64, "two pilot intervals after the inverted pilot");
    check_ber(score, all, 1e-3, 4096, "six frames around it");
    score.check(chain.tracking(), "still in SUP_TRACK");
    common_finish(score, tally, bench, chain, from);
    std::printf("     %llu cycles, %.1f s\n", static_cast<unsigned long long>(bench.cycle()), elapsed(start));
  }
  return finish(score, tally);
}

// acceptance 2 and frame stamps, built on the chain bench above
#include "nsy_tb_accept.cpp"
#include "nsy_tb_stamp.cpp"
#include "nsy_tb_tunables.cpp"
#include "nsy_tb_capture_symbols.cpp"
#include "nsy_tb_outage.cpp"

// a complete loss of signal in the front-NCO sweep, which must neither end the sweep nor step it
int run_sweep_dropout(uint64_t seed) {
  const auto start = std::chrono::steady_clock::now();
  Score score;
  nsy_cmp::Tally tally;
  ChainSetup setup = feature_setup(seed);
  setup.carrier_hz = setup.symbol_rate / 5.0;
  overrides(setup);
  std::printf("     SP-BPSK 2.5 GBaud from cold, carrier %.1f MHz (Rs/5), Es/N0 %.1f dB, loss of signal of 2 us from "
              "0.15 us after SUP_SWEEP is entered\n",
              setup.carrier_hz / 1e6, setup.esn0_db);
  {
    Bench bench(seed, false);
    Chain chain(setup, bench);
    const Vnsy_top& top_ = bench.top();
    double loss_start = -1.0;
    const double loss_length = 2e-6;
    bool fade_in_sweep = false;
    long exits_in_loss = 0;
    long loads_in_loss = 0;
    unsigned previous_state = 0;
    uint32_t previous_freq = 0;
    chain.set_cycle_hook([&] {
      const unsigned state = PROBE(sup_state);
      const double now = chain.channel().time();
      if (state == kSupSweep && loss_start < 0.0) {
        loss_start = now + 0.15e-6;
        chain.channel().add_fade(nsy_env::Fade{loss_start, loss_length, kLossDb});
      }
      const Fade window = from_port<Fade>(PROBE(fade));
      const bool in_effect = window.active && !window.ended;
      if (state == kSupSweep && in_effect) fade_in_sweep = true;
      if (in_effect && previous_state == kSupSweep && state != kSupSweep) ++exits_in_loss;
      // a step decided before the fade can still be repeated into it, so new frequencies are counted
      const uint32_t freq = PROBE(ddc_freq);
      if (in_effect && state == kSupSweep && freq != previous_freq) ++loads_in_loss;
      previous_freq = freq;
      previous_state = state;
    });
    acquire(chain, bench, score, 160000, 2);
    chain.set_cycle_hook(nullptr);
    const double from = chain.channel().time();
    char text[200];
    std::snprintf(text, sizeof(text), "loss of signal at %.2f us, fade in effect in SUP_SWEEP", loss_start * 1e6);
    score.check(loss_start > 0.0 && fade_in_sweep, text);
    std::snprintf(text, sizeof(text), "%ld sweep exits and %ld front-NCO steps in SUP_SWEEP while the fade was in effect",
                  exits_in_loss, loads_in_loss);
    std::printf("     %s\n", text);
    score.check(exits_in_loss == 0 && loads_in_loss == 0, text);

    const int32_t front = static_cast<int32_t>(read_reg(chain, NSY_DDC_FREQ_OFFSET));
    const double left = setup.carrier_hz - static_cast<double>(front) / 4294967296.0 * nsy_env::kConverterRate;
    std::snprintf(text, sizeof(text), "front NCO leaves %.1f MHz, inside the carrier loop range of %.1f MHz",
                  left / 1e6, setup.symbol_rate / 4e6);
    std::printf("     %s\n", text);
    score.check(std::fabs(left) < setup.symbol_rate / 4.0, text);

    const double until = from + 8.0 * setup.frame_len / setup.symbol_rate;
    run_to_time(chain, until + 2e-6);
    check_ber(score, counts_between(chain, from, until), 1e-2, 4096, "eight frames in tracking");
    common_finish(score, tally, bench, chain, from);
    std::printf("     %llu cycles, %.1f s\n", static_cast<unsigned long long>(bench.cycle()), elapsed(start));
  }
  return finish(score, tally);
}

// fade ends, the equalizer settle and status reset values, built on the chain bench above
#include "nsy_tb_fade_end.cpp"
#include "nsy_tb_return.cpp"
