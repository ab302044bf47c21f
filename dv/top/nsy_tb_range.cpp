#include <algorithm>
#include <chrono>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <map>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "Vnsy_top___024root.h"
#include "nsy_channel.h"
#include "nsy_cmp_util.h"
#include "nsy_model_top.h"
#include "nsy_regs.h"
#include "nsy_tb_bench.h"
#include "nsy_tb_controls.h"
#include "nsy_tb_stamp_check.h"
#include "nsy_tb_sup_watch.h"
#include "nsy_tx.h"

using namespace nsy_model;


namespace {

// diagnosis settings from the environment
bool reset_gains = false;
double linewidth_override = -1.0;
double esn0_override = 0.0;
unsigned frames_override = 0;
double sps_override = 0.0;
uint32_t agc_target = 0x2000;
uint32_t cpe_window = 0;
int tr_shift_delta = 0;
bool stage_snr = false;
bool stage_blocks = false;
bool fixed_pol = false;
bool state_log = false;

constexpr uint32_t kSupTrack = 7;
constexpr unsigned kSupCma = 4;
constexpr unsigned kSupHoldover = 8;
constexpr double kReferenceRate = 2.5e9;

struct RangeSetup {
  bool compare_models = true;
  double symbol_rate = 2.5e9;
  unsigned dec_log2 = 0;
  uint32_t frame_len = 1024;
  bool pilots_on = false;
  uint32_t pilot_spacing = 64;
  uint32_t n_cw = 256;
  double esn0_db = 12.0;
  double ppm = 50.0;
  double carrier_hz = 2.5e9 / 8.0;
  double doppler_hz_per_s = 0.0;
  double nco_hz = 0.0;
  double linewidth_hz = 300e3;
  double density = 0.9;
  double ready = 0.75;
  uint32_t freq_thresh = 0xffff;
  uint32_t vv_thresh = 0x200;
  bool acquisition_gains = true;
  uint64_t seed = 1;
};

int64_t to_signed(uint64_t value, unsigned width) {
  return static_cast<int64_t>(value << (64 - width)) >> (64 - width);
}

double elapsed(std::chrono::steady_clock::time_point start) {
  return std::chrono::duration<double>(std::chrono::steady_clock::now() - start).count();
}

// one transmitter and its settings, from a cold start or a retune to the next retune
struct Epoch {
  RangeSetup setup;
  std::unique_ptr<nsy_env::Transmitter> tx;
  uint64_t start_beats = 0;
  uint64_t start_cycle = 0;
  bool offset_valid = false;
  long frame_offset = 0;
  bool fnum_valid = false;
  uint32_t first_fnum = 0;
  uint32_t current_fnum = 0;
  uint32_t cw_index = 0;
  unsigned frames_complete = 0;
  long codewords = 0;
  long track_errors = 0;
  long track_bits = 0;
  // first frame delivered whole and without a wrong decision, in converter beats from the start
  bool good_frame = false;
  uint64_t good_beats = 0;
  uint64_t good_cycle = 0;
  struct FrameTally {
    uint32_t codewords = 0;
    long errors = 0;
    long zeros = 0;
  };
  std::map<uint32_t, FrameTally> frames;
  // last codeword delivered, for the flush rule at the next retune
  long last_tail_zeros = 0;
  bool last_tail_flagged = true;
  bool last_full = true;
};

class RangeChain {
 public:
  RangeChain(const RangeSetup& setup, Bench& bench)
      : bench_(bench),
        top_(bench.top()),
        rng_(setup.seed ^ 0x5a5a),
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
    start_epoch(setup);
    bench_.set_driver([this] { drive(); });
    bench_.set_monitor([this] { monitor(); });
  }

  // a new transmitter and channel from this cycle on
  void start_epoch(const RangeSetup& setup) {
    auto epoch = std::make_unique<Epoch>();
    epoch->setup = setup;
    nsy_env::TxConfig tx_config;
    tx_config.mode = nsy_env::Mode::SpBpsk;
    tx_config.frame_len = setup.frame_len;
    tx_config.pilots_on = setup.pilots_on;
    tx_config.pilot_spacing = setup.pilot_spacing;
    tx_config.payload_seed = static_cast<uint32_t>(setup.seed + epochs_.size() * 7919) | 1u;
    epoch->tx = std::make_unique<nsy_env::Transmitter>(tx_config);
    epoch->start_beats = adc_beats_;
    epoch->start_cycle = bench_.cycle();
    llr_flushed_ = false;
    llr_released_ = false;
    nsy_env::ChannelConfig config;
    config.symbol_rate = setup.symbol_rate;
    config.clock_ppm = setup.ppm;
    config.carrier_hz = setup.carrier_hz;
    config.doppler_hz_per_s = setup.doppler_hz_per_s;
    config.tx_linewidth_hz = setup.linewidth_hz;
    config.lo_linewidth_hz = setup.linewidth_hz;
    config.random_pol = !fixed_pol;
    config.esn0_db = setup.esn0_db;
    config.seed = setup.seed + epochs_.size();
    channel_ = std::make_unique<nsy_env::Channel>(config, *epoch->tx);
    epochs_.push_back(std::move(epoch));
  }

  // mode registers, pending until the next retune
  bool program_mode(const RangeSetup& setup) {
    const double sps = nsy_env::kConverterRate / setup.symbol_rate;
    const double sps_ddc = sps / static_cast<double>(1u << setup.dec_log2);
    const uint32_t step = static_cast<uint32_t>(std::llround(4294967296.0 / sps_ddc));
    const uint32_t recip = static_cast<uint32_t>(std::llround(281474976710656.0 / step));
    const uint32_t scale = static_cast<uint32_t>(std::llround(sps * 2048.0));
    const int64_t nco = std::llround(setup.nco_hz / nsy_env::kConverterRate * 4294967296.0);
    ApbMaster<Vnsy_top>& apb = bench_.apb();
    bool ok = true;
    ok &= apb.write(NSY_MODE_OFFSET, (0u << NSY_MODE_MODE_SHIFT) | (setup.dec_log2 << NSY_MODE_DEC_LOG2_SHIFT));
    ok &= apb.write(NSY_NCO_FREQ_OFFSET, static_cast<uint32_t>(nco));
    ok &= apb.write(NSY_TR_STEP_OFFSET, step);
    ok &= apb.write(NSY_TR_STEP_RECIP_OFFSET, recip);
    ok &= apb.write(NSY_CFE_FRONT_SCALE_OFFSET, scale);
    ok &= apb.write(NSY_FRAME_LEN_OFFSET, setup.frame_len << NSY_FRAME_LEN_LEN_SHIFT);
    ok &= apb.write(NSY_PILOT_OFFSET, (setup.pilot_spacing << NSY_PILOT_SPACING_SHIFT) |
                                          (setup.pilots_on ? NSY_PILOT_EN_MASK : 0u));
    ok &= apb.write(NSY_LLR_NCW_OFFSET, setup.n_cw << NSY_LLR_NCW_NCW_SHIFT);
    return ok;
  }

  // tunable and supervisor settings
  bool program_rest(const RangeSetup& setup) {
    // the reset sweep step and span are sized for 2.5 GBaud, so both follow the rate
    const double rate_scale = setup.symbol_rate / kReferenceRate;
    const uint32_t sweep_step = static_cast<uint32_t>(std::llround(NSY_SUP_SWEEP_STEP_RESET * rate_scale));
    const uint32_t sweep_span = static_cast<uint32_t>(std::llround(NSY_SUP_SWEEP_SPAN_RESET * rate_scale));
    ApbMaster<Vnsy_top>& apb = bench_.apb();
    bool ok = true;
    // The converter runs about 15 dB below the AGC target, which the reset decay shift
    // cannot close within the reset AGC timeout, so the decay is shortened.
    ok &= apb.write(NSY_AIN_AGC_OFFSET, (1u << NSY_AIN_AGC_EN_SHIFT) | (0xAu << NSY_AIN_AGC_DC_SHIFT_SHIFT) |
                                            (4u << NSY_AIN_AGC_ATTACK_SHIFT) | (7u << NSY_AIN_AGC_DECAY_SHIFT) |
                                            (agc_target << NSY_AIN_AGC_TARGET_SHIFT));
    // The reset carrier thresholds cannot be met in SP-BPSK, as in the chain test.
    ok &= apb.write(NSY_SUP_THR_CARRIER_OFFSET, (setup.freq_thresh << NSY_SUP_THR_CARRIER_FREQ_SHIFT) |
                                                    (setup.vv_thresh << NSY_SUP_THR_CARRIER_VV_SHIFT));
    // The reset carrier tracking gains lose the carrier in SUP_TRACK, a listed issue, so the
    // tracking gains are set to the acquisition gains as in the feature tests.
    const uint32_t cfe = (NSY_CFE_RESET & ~(NSY_CFE_KF_TRK_MASK | NSY_CFE_KR_TRK_MASK)) |
                         (((NSY_CFE_RESET & NSY_CFE_KF_ACQ_MASK) >> NSY_CFE_KF_ACQ_SHIFT) << NSY_CFE_KF_TRK_SHIFT) |
                         (((NSY_CFE_RESET & NSY_CFE_KR_ACQ_MASK) >> NSY_CFE_KR_ACQ_SHIFT) << NSY_CFE_KR_TRK_SHIFT);
    if (setup.acquisition_gains) ok &= apb.write(NSY_CFE_OFFSET, cfe);
    ok &= apb.write(NSY_SUP_SWEEP_STEP_OFFSET, sweep_step);
    ok &= apb.write(NSY_SUP_SWEEP_SPAN_OFFSET, sweep_span);
    ok &= apb.write(NSY_IRQ_ENABLE_OFFSET, NSY_IRQ_ENABLE_LOCK_MASK | NSY_IRQ_ENABLE_LOSS_MASK);
    if (cpe_window) ok &= apb.write(NSY_CPE_OFFSET, (NSY_CPE_RESET & ~NSY_CPE_WIN_LEN_MASK) | cpe_window);
    if (tr_shift_delta) {
      const auto shifted = [](uint32_t reset, uint32_t kp_mask, unsigned kp_shift, uint32_t ki_mask, unsigned ki_shift) {
        const uint32_t kp = ((reset & kp_mask) >> kp_shift) + tr_shift_delta;
        const uint32_t ki = ((reset & ki_mask) >> ki_shift) + tr_shift_delta;
        return (reset & ~(kp_mask | ki_mask)) | ((kp << kp_shift) & kp_mask) | ((ki << ki_shift) & ki_mask);
      };
      ok &= apb.write(NSY_TR_ACQ_OFFSET, shifted(NSY_TR_ACQ_RESET, NSY_TR_ACQ_KP_MASK, NSY_TR_ACQ_KP_SHIFT,
                                                 NSY_TR_ACQ_KI_MASK, NSY_TR_ACQ_KI_SHIFT));
      ok &= apb.write(NSY_TR_TRK_OFFSET, shifted(NSY_TR_TRK_RESET, NSY_TR_TRK_KP_MASK, NSY_TR_TRK_KP_SHIFT,
                                                 NSY_TR_TRK_KI_MASK, NSY_TR_TRK_KI_SHIFT));
    }
    return ok;
  }

  // cold start: reset, registers, retune
  bool cold(const RangeSetup& setup) {
    top_.rst_n = 0;
    for (int cycle = 0; cycle < 8; ++cycle) bench_.tick();
    top_.rst_n = 1;
    epochs_.back()->start_beats = adc_beats_;
    epochs_.back()->start_cycle = bench_.cycle();
    bool ok = program_mode(setup);
    ok &= program_rest(setup);
    ok &= bench_.apb().write(NSY_COMMAND_OFFSET, NSY_COMMAND_RETUNE_MASK);
    return ok;
  }

  // New settings under traffic. The mode registers are written ahead of the retune command,
  // the transmitter changes with it, and the tunables follow it so that none takes effect at
  // a frame start of the old stream.
  bool retune(const RangeSetup& setup) {
    start_epoch(setup);
    bool ok = program_mode(setup);
    ok &= bench_.apb().write(NSY_COMMAND_OFFSET, NSY_COMMAND_RETUNE_MASK);
    ok &= program_rest(setup);
    return ok;
  }

  // the same with the mode registers already written, so the flush follows within a few clocks
  bool retune_pending(const RangeSetup& setup) {
    start_epoch(setup);
    bool ok = bench_.apb().write(NSY_COMMAND_OFFSET, NSY_COMMAND_RETUNE_MASK);
    ok &= program_rest(setup);
    return ok;
  }

  uint32_t read(uint32_t offset) {
    uint32_t value = 0;
    if (!bench_.apb().read(offset, value)) ++apb_failures_;
    return value;
  }

  template <class Stop>
  void run_until(long max_cycles, Stop stop) {
    const long start = static_cast<long>(bench_.cycle());
    while (static_cast<long>(bench_.cycle()) - start < max_cycles && !stop()) {
      bench_.tick();
      if (report_every_ && bench_.cycle() % report_every_ == 0) status_line();
    }
  }

  void status_line() {
    const Epoch& epoch = *epochs_.back();
    const uint32_t state = read(NSY_SUP_STATE_OFFSET);
    const int32_t front = static_cast<int32_t>(read(NSY_DDC_FREQ_OFFSET));
    const int32_t residual = static_cast<int32_t>(read(NSY_CFE_FREQ_OFFSET));
    std::printf("     cycle %7llu: sup state %u locks 0x%02x, front %.2f MHz, cfe %.2f MHz, codewords %ld, frames %u, "
                "bit errors %ld\n",
                static_cast<unsigned long long>(bench_.cycle()), state & NSY_SUP_STATE_STATE_MASK,
                (state & NSY_SUP_STATE_LOCKS_MASK) >> NSY_SUP_STATE_LOCKS_SHIFT,
                front / 4294967296.0 * nsy_env::kConverterRate / 1e6,
                residual / 4294967296.0 * epoch.setup.symbol_rate / 1e6, epoch.codewords, epoch.frames_complete,
                bit_errors_);
  }

  bool tracking() const { return PROBE(sup_state) == kSupTrack; }

  // every change of the sequencer state, its lock flags, the fade window and the front NCO,
  // with NSY_RANGE_STATE_LOG set
  void log_state() {
    const unsigned state = PROBE(sup_state);
    const unsigned locks = PROBE(sup_locks);
    const Fade window = from_port<Fade>(PROBE(fade));
    const bool fade = window.active && !window.ended;
    const uint32_t freq = PROBE(ddc_freq);
    if (state == logged_state_ && locks == logged_locks_ && fade == logged_fade_ && freq == logged_freq_) return;
    std::printf("     state log cycle %7llu: sup state %u locks 0x%02x%s, front %.2f MHz\n",
                static_cast<unsigned long long>(bench_.cycle()), state, locks, fade ? ", fade" : "",
                static_cast<int32_t>(freq) / 4294967296.0 * nsy_env::kConverterRate / 1e6);
    logged_state_ = state;
    logged_locks_ = locks;
    logged_fade_ = fade;
    logged_freq_ = freq;
  }
  unsigned logged_state_ = ~0u;
  unsigned logged_locks_ = ~0u;
  bool logged_fade_ = false;
  uint32_t logged_freq_ = 0;
  // nsy_llr flushed and released again since the newest epoch started
  bool llr_flushed_ = false;
  bool llr_released_ = false;

  Epoch& epoch() { return *epochs_.back(); }
  Epoch& epoch(std::size_t index) { return *epochs_[index]; }
  std::size_t epochs() const { return epochs_.size(); }
  std::size_t output_epoch() const { return out_epoch_; }

  // frame position of the beat nsy_fsy hands to nsy_llr in this cycle, if any
  bool fsy_pos(uint32_t& pos) const {
    if (!fsy_valid_now_) return false;
    pos = fsy_pos_now_;
    return true;
  }

  // symbols of the current epoch's rate sent since its start, from the converter beats taken
  double symbols_since(const Epoch& epoch, uint64_t beats) const {
    const double sps = nsy_env::kConverterRate / epoch.setup.symbol_rate;
    return static_cast<double>(beats - epoch.start_beats) * nsy_env::kSamplesPerBeat / sps;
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
    if (model_.codewords().size() > 4)
      llr_board_.error(std::to_string(model_.codewords().size()) + " model codewords never delivered at the end");
    llr_board_.finish(tally);
    if (model_.starved()) tally.fail("model chain: " + model_.starved_text());
  }

  void report_every(uint64_t cycles) { report_every_ = cycles; }
  long bit_errors() const { return bit_errors_; }
  long bits_compared() const { return bits_compared_; }
  long track_errors() const { return track_errors_; }
  long track_bits() const { return track_bits_; }
  long track_zeros() const { return track_zeros_; }
  int apb_failures() const { return apb_failures_; }
  long stream_errors() const { return stream_errors_; }
  long frame_errors() const { return frame_errors_; }
  long numbering_errors() const { return numbering_errors_; }
  uint64_t adc_beats() const { return adc_beats_; }
  const std::vector<uint64_t>& slips() const { return slip_beats_; }
  // frame number and position of every nsy_fsy output beat that carries a slip
  struct FsySlip {
    uint32_t fnum;
    uint32_t pos;
    bool tracking;
  };
  const std::vector<FsySlip>& fsy_slips() const { return fsy_slips_; }
  const std::vector<bool>& slips_tracking() const { return slip_tracking_; }
  uint64_t last_axis_cycle() const { return last_axis_cycle_; }
  // transmitted symbol index of every zero LLR delivered in SUP_TRACK, pilots off, one LLR per symbol
  const std::vector<uint64_t>& track_zero_symbols() const { return track_zero_symbols_; }
  uint64_t track_first_symbol() const { return track_first_symbol_; }

  // a frame stamp as the ports gave it, with the DDC-output beat whose log time it carries
  struct Stamp {
    uint32_t frame;
    uint64_t time;
    uint32_t sidx;
    uint32_t frac;
    long beat;
    bool tracking;
    unsigned state;
    bool locked;
    double sample;
    uint64_t cycle;
    uint64_t flushes;
    // the stamp of the nsy_fsy model and the testbench's time log
    StampRecord expected;
  };
  const std::vector<Stamp>& stamps() const { return stamps_; }
  const nsy_env::Channel& channel() const { return *channel_; }

 private:
  void drive() {
    const double density = epochs_.back()->setup.density;
    const bool valid = uniform() < density;
    top_.adc_valid = valid;
    if (valid) {
      ++adc_beats_;
      beat_sample_ = channel_->samples();
      channel_->next_beat(adc_beat_);
      uint32_t words[nsy_env::kAdcWords];
      nsy_env::Channel::pack(adc_beat_, words);
      for (int word = 0; word < nsy_env::kAdcWords; ++word) top_.adc_data[word] = words[word];
    }
    top_.m_axis_tready = uniform() < epochs_.back()->setup.ready;
  }

  double uniform() { return std::uniform_real_distribution<double>(0.0, 1.0)(rng_); }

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
    const bool in_reset = !PROBE(rst_sync_n);
    fsy_valid_now_ = !in_reset && PROBE(fsy_valid);
    FrmBeat frm;
    if (fsy_valid_now_) {
      frm = from_port<FrmBeat>(PROBE(fsy_beat));
      fsy_pos_now_ = frm.frm.pos;
      fsy_fnum_now_ = frm.frm.fnum;
      if (frm.sym.side.slip) fsy_slips_.push_back({frm.frm.fnum, frm.frm.pos, tracking()});
    }
    if (!in_reset && PROBE(tr_valid)) {
      const T2Beat beat = from_port<T2Beat>(PROBE(tr_beat));
      if (beat.side.slip) {
        slip_beats_.push_back(adc_beats_);
        slip_tracking_.push_back(tracking());
      }
    }
    if (!in_reset && PROBE(llr_flush)) llr_flushed_ = true;
    else if (llr_flushed_) llr_released_ = true;
    llr_flush_monitor(in_reset);
    axis_monitor();
    stamp_monitor(in_reset);
    if (state_log && !in_reset) log_state();
    if (stage_snr && !in_reset && tracking()) stage_statistics();
    if (!epochs_.back()->setup.compare_models) return;
    TopControls controls = probe_controls(top_);
    sup_watch_.cycle(bench_.cycle(), in_reset, controls);
    if (in_reset) {
      model_.reset();
      return;
    }

    // rtl unit outputs against the model beats already produced
    seen(ain_board_, model_.ain_expected, PROBE(ain_valid), PROBE(ain_beat));
    seen(ddc_board_, model_.ddc_expected, PROBE(ddc_valid), PROBE(ddc_beat));
    seen(pol_board_, model_.pol_expected, PROBE(pol_valid), PROBE(pol_beat));
    seen(tr_board_, model_.tr_expected, PROBE(tr_valid), PROBE(tr_beat));
    seen(eq_board_, model_.eq_expected, PROBE(eq_valid), PROBE(eq_beat));
    seen(cfe_board_, model_.cfe_expected, PROBE(cfe_valid), PROBE(cfe_beat));
    seen(cpe_board_, model_.cpe_expected, PROBE(cpe_valid), PROBE(cpe_beat));
    seen(fsy_board_, model_.fsy_expected, PROBE(fsy_valid), PROBE(fsy_beat));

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

  // Output beat j of nsy_ddc enters the time log in the clock after its input beat
  // (j + 1) * D - 1 + 9 + 4n is accepted, input beats counted from the flush, so the
  // bench can tell which beat a stamp time belongs to from the input beats alone. nsy_ain
  // and nsy_ddc register their flush, so both counts restart on the port flush of the clock
  // before.
  void stamp_monitor(bool in_reset) {
    const unsigned dec_log2 = PROBE(ddc_dec_log2);
    const uint64_t now = bench_.cycle();
    expect_.cycle(top_, model_.fsy_starts, now);
    const bool ain_flush = ain_flush_q_;
    const bool ddc_flush = ddc_flush_q_;
    ain_flush_q_ = !in_reset && PROBE(ain_flush);
    ddc_flush_q_ = !in_reset && PROBE(ddc_flush);
    if (in_reset || ain_flush) {
      ain_samples_.clear();
    } else if (top_.adc_valid) {
      ain_samples_.push_back(beat_sample_);
    }
    if (in_reset || ddc_flush) {
      if (ddc_inputs_ != 0) ++flushes_;
      ddc_inputs_ = 0;
      log_times_.clear();
    } else if (PROBE(ain_valid)) {
      const uint64_t delay = 9 + 4 * dec_log2;
      const uint64_t count = ++ddc_inputs_;
      const uint64_t dec = 1u << dec_log2;
      if (count >= delay + dec && (count - delay) % dec == 0) log_times_[now + 1] = static_cast<long>((count - delay) / dec - 1);
    }
    if (in_reset || !top_.stamp_valid) return;
    Stamp stamp;
    stamp.frame = top_.stamp_frame;
    stamp.time = top_.stamp_time;
    stamp.sidx = PROBE(stamp_sidx);
    stamp.frac = top_.stamp_frac;
    const auto found = log_times_.find(stamp.time);
    stamp.beat = found == log_times_.end() ? -1 : found->second;
    // DDC-output beat j opens with DDC input beat D j, the converter beat D j after the flush
    stamp.sample = -1.0;
    const std::size_t first = static_cast<std::size_t>(stamp.beat) << dec_log2;
    if (stamp.beat >= 0 && first < ain_samples_.size())
      stamp.sample = static_cast<double>(ain_samples_[first]) + stamp_offset(stamp.sidx, stamp.frac, dec_log2);
    stamp.tracking = tracking();
    stamp.state = PROBE(sup_state);
    stamp.locked = PROBE(fsy_locked);
    stamp.cycle = now;
    stamp.flushes = flushes_;
    expect_.fill(stamp.expected);
    stamps_.push_back(stamp);
  }

  // magnitude spread of the X samples of one stage in SUP_TRACK
  struct StageTally {
    double sum = 0.0;
    double sum_sq = 0.0;
    double err_sq = 0.0;
    long count = 0;
    void amplitude(const Cplx& value) {
      const double magnitude = std::hypot(value.re, value.im);
      sum += magnitude;
      sum_sq += magnitude * magnitude;
      ++count;
    }
    void report(const char* name) const {
      if (!count) return;
      const double mean = sum / count;
      const double var = sum_sq / count - mean * mean;
      std::printf("     stage %s: %ld samples, mean magnitude %.1f, magnitude snr %.2f dB", name, count, mean,
                  10.0 * std::log10(mean * mean / var));
      if (err_sq > 0.0) std::printf(", bpsk decision snr %.2f dB", 10.0 * std::log10(mean * mean / (err_sq / count)));
      std::printf("\n");
    }
  };

  // rail values at the saturation limit per stage output
  struct ClipTally {
    long rails = 0;
    long clipped = 0;
    void add(const Cplx& value) {
      rails += 2;
      clipped += (std::abs(value.re) >= 511) + (std::abs(value.im) >= 511);
    }
    void report(const char* name) const {
      if (rails) std::printf("     rails at +-511 at the %s output: %ld of %ld (%.4f %%)\n", name, clipped, rails,
                             100.0 * clipped / rails);
    }
  };

 public:
  void stage_report() const {
    ain_clip_.report("nsy_ain");
    ddc_clip_.report("nsy_ddc");
    pol_clip_.report("nsy_pol");
    tr_clip_.report("nsy_tr");
    tr_stage_.report("nsy_tr centres");
    eq_stage_.report("nsy_eq");
    cfe_stage_.report("nsy_cfe");
    cpe_stage_.report("nsy_cpe");
  }

 private:
  void stage_statistics() {
    if (PROBE(ain_valid)) {
      const SmpBeat beat = from_port<SmpBeat>(PROBE(ain_beat));
      for (unsigned i = 0; i < SMP_PER_BEAT; ++i) {
        ain_clip_.add(beat.x[i]);
        ain_clip_.add(beat.y[i]);
      }
    }
    if (PROBE(ddc_valid)) {
      const SmpBeat beat = from_port<SmpBeat>(PROBE(ddc_beat));
      for (unsigned i = 0; i < SMP_PER_BEAT; ++i) {
        ddc_clip_.add(beat.x[i]);
        ddc_clip_.add(beat.y[i]);
      }
    }
    if (PROBE(pol_valid)) {
      const SmpBeat beat = from_port<SmpBeat>(PROBE(pol_beat));
      for (const Cplx& value : beat.x) pol_clip_.add(value);
    }
    if (PROBE(tr_valid)) {
      const T2Beat beat = from_port<T2Beat>(PROBE(tr_beat));
      for (const Cplx& value : beat.x) tr_clip_.add(value);
      for (unsigned i = 0; i < T2_PER_BEAT; i += 2) {
        tr_stage_.amplitude(beat.x[i]);
        tr_block_.amplitude(beat.x[i]);
      }
      if (stage_blocks && tr_block_.count >= 2048) {
        std::printf("     cycle %llu front 0x%08x mu %u: ", static_cast<unsigned long long>(bench_.cycle()),
                    static_cast<unsigned>(PROBE(ddc_freq)), static_cast<unsigned>(beat.side.mu));
        tr_block_.report("nsy_tr block");
        tr_block_ = StageTally();
      }
    }
    if (PROBE(eq_valid)) {
      const SymBeat beat = from_port<SymBeat>(PROBE(eq_beat));
      for (const Cplx& value : beat.x) eq_stage_.amplitude(value);
    }
    if (PROBE(cfe_valid)) {
      const SymBeat beat = from_port<SymBeat>(PROBE(cfe_beat));
      for (const Cplx& value : beat.x) cfe_stage_.amplitude(value);
    }
    if (PROBE(cpe_valid)) {
      const SymBeat beat = from_port<SymBeat>(PROBE(cpe_beat));
      for (const Cplx& value : beat.x) {
        cpe_stage_.amplitude(value);
        const double target = value.re >= 0 ? cpe_level_ : -cpe_level_;
        cpe_stage_.err_sq += (value.re - target) * (value.re - target) + double(value.im) * value.im;
        // slow estimate of the BPSK level
        cpe_level_ += 0.001 * (std::fabs(double(value.re)) - cpe_level_);
      }
    }
  }

  // codewords as the sink takes them
  void axis_monitor() {
    if (!top_.m_axis_tvalid || !top_.m_axis_tready || !PROBE(rst_sync_n)) return;
    last_axis_cycle_ = bench_.cycle();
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
    if (partial_.empty()) cw_epoch_ = epoch_for(beat.fnum);
    const uint32_t beats_per_cw = epochs_[cw_epoch_]->setup.n_cw / LLR_PER_BEAT;
    if (!partial_.empty() && beat.fnum != partial_.front().fnum) stream_error("frame number changed inside a codeword");
    bool erased = false;
    for (int8_t llr : beat.llr) erased |= llr == 0;
    if (beat.erasure && !erased) stream_error("tuser erasure bit set on a beat without a zero LLR");
    partial_.push_back(beat);
    if (partial_.size() > beats_per_cw) stream_error("codeword longer than N_cw without tlast");
    if (!beat.last) return;
    if (partial_.size() != beats_per_cw) stream_error("tlast before the end of the codeword");
    codeword(partial_, cw_epoch_);
    partial_.clear();
  }

  // The output moves on to the next epoch at the first codeword whose frame number does not
  // continue the current epoch, because the retune flush restarts the numbering, or at the
  // first codeword after nsy_llr left the flush of the retune, since the output FIFO has
  // drained the codewords from before it by then.
  std::size_t epoch_for(uint32_t fnum) {
    Epoch& current = *epochs_[out_epoch_];
    if (out_epoch_ + 1 < epochs_.size() && current.fnum_valid &&
        ((fnum != current.current_fnum && fnum != current.current_fnum + 1) || llr_released_)) {
      const Epoch& next = *epochs_[out_epoch_ + 1];
      cuts_.push_back({current.last_tail_zeros, current.last_tail_flagged, current.last_full,
                       epochs_[out_epoch_]->setup.n_cw, fnum,
                       symbols_since(next, adc_beats_) / static_cast<double>(next.setup.frame_len),
                       current.cw_index == 0 ? 0 : current.cw_index - 1,
                       current.tx->codewords_per_frame(current.setup.n_cw), current.offset_valid, early_.size()});
      if (!early_.empty()) std::printf("     %zu unmatched codewords left at the end of an epoch\n", early_.size());
      early_.clear();
      ++out_epoch_;
    }
    return out_epoch_;
  }

  void stream_error(const char* what) {
    if (stream_errors_++ < 5)
      std::printf("FAIL: AXI4-Stream codeword rule at cycle %llu: %s\n", static_cast<unsigned long long>(bench_.cycle()),
                  what);
  }

  void codeword(const Codeword& cw, std::size_t index) {
    Epoch& e = *epochs_[index];
    ++e.codewords;
    const uint32_t fnum = cw.front().fnum;
    const uint32_t per_frame = e.tx->codewords_per_frame(e.setup.n_cw);

    // frame numbers continuous within an epoch, codewords counted within each frame
    if (!e.fnum_valid) e.first_fnum = fnum;
    if (e.fnum_valid && fnum != e.current_fnum) {
      if (fnum != e.current_fnum + 1) {
        ++numbering_errors_;
        frame_error("frame number jumped from " + std::to_string(e.current_fnum) + " to " + std::to_string(fnum));
      }
      if (e.offset_valid && e.cw_index == per_frame) ++e.frames_complete;
      else if (e.offset_valid) frame_error("frame " + std::to_string(e.current_fnum) + " delivered " +
                                           std::to_string(e.cw_index) + " codewords");
      e.cw_index = 0;
    }
    e.current_fnum = fnum;
    e.fnum_valid = true;
    const uint32_t cw_index = e.cw_index++;

    // trailing erasures, for the flush rule
    std::vector<int> llrs;
    for (const LlrBeat& beat : cw)
      for (int8_t llr : beat.llr) llrs.push_back(llr);
    long tail = 0;
    while (tail < static_cast<long>(llrs.size()) && llrs[llrs.size() - 1 - tail] == 0) ++tail;
    bool flagged = true;
    for (std::size_t beat = 0; beat < cw.size(); ++beat)
      if ((beat + 1) * LLR_PER_BEAT > llrs.size() - tail && !cw[beat].erasure) flagged = false;
    e.last_tail_zeros = tail;
    e.last_tail_flagged = flagged;
    e.last_full = cw.size() == e.setup.n_cw / LLR_PER_BEAT && cw.back().last;

    if (e.setup.compare_models) compare_codeword(cw);

    // hard decisions of the non-erased LLRs against the transmitted bits
    const bool tracking_now = index + 1 < epochs_.size() || PROBE(sup_state) == kSupTrack;
    if (!e.offset_valid) {
      long best_errors = -1;
      long best_offset = 0;
      for (uint32_t frame = 0; frame + 1 < e.tx->frames_started(); ++frame) {
        const long errors = count_errors(e, llrs, frame, cw_index, nullptr);
        if (errors >= 0 && (best_errors < 0 || errors < best_errors)) {
          best_errors = errors;
          best_offset = static_cast<long>(frame) - static_cast<long>(fnum);
        }
      }
      long decided = 0;
      for (int llr : llrs) decided += llr != 0;
      if (best_errors < 0 || decided < static_cast<long>(e.setup.n_cw) / 2 || best_errors > decided / 8) {
        if (unmatched_reports_++ < 4)
          std::printf("     codeword %u of frame %u matches no transmitted codeword: best %ld errors in %ld decisions%s\n",
                      cw_index, fnum, best_errors, decided, tracking_now ? " in SUP_TRACK" : "");
        early_.push_back({fnum, cw_index, llrs, tracking_now});
        return;
      }
      e.frame_offset = best_offset;
      e.offset_valid = true;
      std::printf("     first matched codeword of epoch %zu: frame %u index %u is transmitted frame %ld, "
                  "%zu earlier codewords\n",
                  index, fnum, cw_index, static_cast<long>(fnum) + e.frame_offset, early_.size());
      for (const Early& early : early_) check_bits(e, early.fnum, early.index, early.llrs, early.tracking);
      early_.clear();
    }
    check_bits(e, fnum, cw_index, llrs, tracking_now);
  }

  void check_bits(Epoch& e, uint32_t fnum, uint32_t index, const std::vector<int>& llrs, bool tracking_now) {
    const long frame = static_cast<long>(fnum) + e.frame_offset;
    long compared = 0;
    const long errors = frame >= 0 ? count_errors(e, llrs, static_cast<uint32_t>(frame), index, &compared) : -1;
    if (errors < 0) {
      frame_error("codeword " + std::to_string(index) + " of frame " + std::to_string(fnum) +
                  " has no transmitted counterpart");
      return;
    }
    if (errors > 0 && error_reports_++ < 5)
      std::printf("     %ld bit errors in codeword %u of frame %u (transmitted frame %ld)%s\n", errors, index, fnum,
                  frame, tracking_now ? " in SUP_TRACK" : "");
    const long zeros = static_cast<long>(llrs.size()) - compared;
    bit_errors_ += errors;
    bits_compared_ += compared;
    if (tracking_now) {
      e.track_errors += errors;
      e.track_bits += compared;
      track_errors_ += errors;
      track_bits_ += compared;
      track_zeros_ += zeros;
      const uint64_t first = static_cast<uint64_t>(frame) * e.setup.frame_len + nsy_env::kPreambleLen +
                             static_cast<uint64_t>(index) * e.setup.n_cw;
      if (!track_first_valid_ || first < track_first_symbol_) track_first_symbol_ = first;
      track_first_valid_ = true;
      for (std::size_t i = 0; i < llrs.size(); ++i)
        if (llrs[i] == 0) track_zero_symbols_.push_back(first + i);
    }

    // first frame delivered whole, every decision right and at most 1 % erased
    Epoch::FrameTally& tally = e.frames[fnum];
    ++tally.codewords;
    tally.errors += errors;
    tally.zeros += zeros;
    const uint32_t per_frame = e.tx->codewords_per_frame(e.setup.n_cw);
    if (!e.good_frame && tally.codewords == per_frame && tally.errors == 0 &&
        tally.zeros * 100 <= static_cast<long>(per_frame * e.setup.n_cw)) {
      e.good_frame = true;
      e.good_beats = adc_beats_;
      e.good_cycle = bench_.cycle();
    }
  }

  long count_errors(const Epoch& e, const std::vector<int>& llrs, uint32_t frame, uint32_t index,
                    long* compared) const {
    const uint32_t n_cw = e.setup.n_cw;
    if (frame >= e.tx->frames_started() || index >= e.tx->codewords_per_frame(n_cw)) return -1;
    if (e.tx->frame_bits(frame).size() < (index + 1) * static_cast<size_t>(n_cw)) return -1;
    const std::vector<uint8_t> bits = e.tx->codeword_bits(frame, n_cw, index);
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
      llr_board_.error("codeword delivered with none committed by the model");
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

 public:
  // the last codeword of an epoch as delivered, and the first frame number after it
  struct Cut {
    long tail_zeros;
    bool tail_flagged;
    bool full;
    uint32_t n_cw;
    uint32_t next_fnum;
    double frames_elapsed;
    uint32_t last_index;
    uint32_t per_frame;
    bool offset_valid;
    std::size_t unmatched;
  };
  const std::vector<Cut>& cuts() const { return cuts_; }

  // the mode fields at the nsy_llr port
  struct LlrFields {
    uint32_t frame_len = 0;
    uint32_t n_cw = 0;
    bool pilots_on = false;
    uint32_t pilot_spacing = 0;
    bool matches(const RangeSetup& setup) const {
      return frame_len == setup.frame_len && n_cw == setup.n_cw && pilots_on == setup.pilots_on &&
             pilot_spacing == setup.pilot_spacing;
    }
  };

  struct InputBeat {
    uint32_t fnum;
    uint32_t pos;
  };

  // nsy_llr at the rise of its flush: the mode fields in the first three flush clocks, the
  // discard count before the close and 16 clocks on, and the last input beats it placed
  struct FlushSeen {
    uint64_t cycle = 0;
    LlrFields first;
    LlrFields second;
    LlrFields third;
    uint32_t discard_before = 0;
    uint32_t discard_after = 0;
    bool settled = false;
    std::vector<InputBeat> placed;
  };
  const std::vector<FlushSeen>& flushes_seen() const { return flushes_seen_; }

 private:
  LlrFields llr_fields() const {
    LlrFields fields;
    fields.frame_len = PROBE(llr_frame_len);
    fields.n_cw = PROBE(llr_n_cw);
    fields.pilots_on = PROBE(llr_pilots_on);
    fields.pilot_spacing = PROBE(llr_pilot_spacing);
    return fields;
  }

  // A beat is accepted in a clock whose flush, as nsy_llr registers it at its input, is low,
  // so the beat of the first clock with the flush at the port still counts.
  void llr_flush_monitor(bool in_reset) {
    if (in_reset) {
      accepted_.clear();
      llr_flush_q_ = false;
      return;
    }
    const bool flush = PROBE(llr_flush);
    if (fsy_valid_now_ && !llr_flush_q_) {
      accepted_.push_back({fsy_fnum_now_, fsy_pos_now_});
      if (accepted_.size() > 64) accepted_.pop_front();
    }
    const uint64_t now = bench_.cycle();
    if (flush && !llr_flush_q_) {
      FlushSeen seen;
      seen.cycle = now;
      seen.first = llr_fields();
      seen.discard_before = PROBE(llr_discard_count);
      // the last four beats accepted before a flush are never placed
      if (accepted_.size() > 4) seen.placed.assign(accepted_.begin(), accepted_.end() - 4);
      accepted_.clear();
      flushes_seen_.push_back(seen);
    } else if (!flushes_seen_.empty()) {
      FlushSeen& last = flushes_seen_.back();
      if (now == last.cycle + 1) last.second = llr_fields();
      if (now == last.cycle + 2) last.third = llr_fields();
      if (now == last.cycle + 16) {
        last.discard_after = PROBE(llr_discard_count);
        last.settled = true;
      }
    }
    llr_flush_q_ = flush;
  }

  Bench& bench_;
  Vnsy_top& top_;
  std::mt19937_64 rng_;
  std::vector<std::unique_ptr<Epoch>> epochs_;
  std::unique_ptr<nsy_env::Channel> channel_;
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

  uint64_t adc_beats_ = 0;
  bool fsy_valid_now_ = false;
  uint32_t fsy_pos_now_ = 0;
  uint32_t fsy_fnum_now_ = 0;
  std::deque<InputBeat> accepted_;
  bool llr_flush_q_ = false;
  std::vector<FlushSeen> flushes_seen_;
  std::vector<uint64_t> slip_beats_;
  std::vector<bool> slip_tracking_;
  std::vector<FsySlip> fsy_slips_;
  Codeword partial_;
  std::size_t cw_epoch_ = 0;
  std::size_t out_epoch_ = 0;
  std::vector<Cut> cuts_;
  long bit_errors_ = 0;
  long bits_compared_ = 0;
  long track_errors_ = 0;
  long track_bits_ = 0;
  long track_zeros_ = 0;
  long stream_errors_ = 0;
  long frame_errors_ = 0;
  long numbering_errors_ = 0;
  uint32_t drops_seen_ = 0;
  std::vector<Early> early_;
  long error_reports_ = 0;
  long unmatched_reports_ = 0;
  int apb_failures_ = 0;
  uint64_t report_every_ = 0;
  uint64_t last_axis_cycle_ = 0;
  uint64_t ddc_inputs_ = 0;
  bool ain_flush_q_ = false;
  bool ddc_flush_q_ = false;
  uint64_t beat_sample_ = 0;
  std::vector<uint64_t> ain_samples_;
  std::map<uint64_t, long> log_times_;
  std::vector<Stamp> stamps_;
  StampExpect expect_;
  uint64_t flushes_ = 0;
  ClipTally ain_clip_;
  ClipTally ddc_clip_;
  ClipTally pol_clip_;
  ClipTally tr_clip_;
  StageTally tr_stage_;
  StageTally tr_block_;
  StageTally eq_stage_;
  StageTally cfe_stage_;
  StageTally cpe_stage_;
  double cpe_level_ = 100.0;
  std::vector<uint64_t> track_zero_symbols_;
  bool track_first_valid_ = false;
  uint64_t track_first_symbol_ = 0;
};

unsigned frames_wanted(unsigned otherwise) { return frames_override ? frames_override : otherwise; }

// sps at nsy_tr for the rate of each decimation band, 2 to 4 and none at an exact band edge
constexpr double kBandSps[7] = {4.0, 3.0, 2.5, 3.5, 2.25, 3.75, 4.0};

double band_rate(unsigned dec_log2) {
  const double sps = sps_override > 0.0 ? sps_override : kBandSps[dec_log2];
  return nsy_env::kConverterRate / (static_cast<double>(1u << dec_log2) * sps);
}

// a random clock offset within +-50 ppm and carrier offset within +-Rs/5, from the seed
RangeSetup random_setup(uint64_t seed, double rate, unsigned dec_log2) {
  RangeSetup setup;
  std::mt19937_64 rng(seed * 0x9e3779b97f4a7c15ULL + dec_log2);
  std::uniform_real_distribution<double> unit(-1.0, 1.0);
  setup.seed = seed;
  setup.symbol_rate = rate;
  setup.dec_log2 = dec_log2;
  setup.ppm = 50.0 * unit(rng);
  setup.carrier_hz = rate / 5.0 * unit(rng);
  setup.acquisition_gains = !reset_gains;
  if (linewidth_override >= 0.0) setup.linewidth_hz = linewidth_override;
  if (esn0_override > 0.0) setup.esn0_db = esn0_override;
  return setup;
}

// acquisition limit of the requirements, in symbols
double acquisition_limit(const RangeSetup& setup) { return 2.0 * setup.frame_len + 65536.0; }

// cycles to cover the acquisition limit at the setup's rate and converter word density
long limit_cycles(const RangeSetup& setup) {
  const double sps = nsy_env::kConverterRate / setup.symbol_rate;
  return static_cast<long>(acquisition_limit(setup) * sps / nsy_env::kSamplesPerBeat / setup.density);
}

void describe(const RangeSetup& setup, const char* what) {
  std::printf("     %s: SP-BPSK %.4g MBaud, D = %u (%.3f samples per symbol at nsy_tr), %+.1f ppm, carrier %+.3f MHz "
              "(%+.3f Rs)%s, Es/N0 %.1f dB, frame %u, N_cw %u",
              what, setup.symbol_rate / 1e6, 1u << setup.dec_log2,
              nsy_env::kConverterRate / setup.symbol_rate / (1u << setup.dec_log2), setup.ppm, setup.carrier_hz / 1e6,
              setup.carrier_hz / setup.symbol_rate, setup.doppler_hz_per_s != 0.0 ? " ramping" : "", setup.esn0_db,
              setup.frame_len, setup.n_cw);
  if (setup.pilots_on) std::printf(", pilots at %u", setup.pilot_spacing);
  std::printf("\n");
}

// first good frame of the current epoch against the limit, printed either way
bool acquisition_figure(RangeChain& chain, Score* score) {
  Epoch& e = chain.epoch();
  const double limit = acquisition_limit(e.setup);
  char text[240];
  if (!e.good_frame) {
    std::snprintf(text, sizeof(text),
                  "MISS: no good frame within %.0f symbols of the start (limit %.0f symbols) at %.4g MBaud, D = %u",
                  chain.symbols_since(e, chain.adc_beats()), limit, e.setup.symbol_rate / 1e6, 1u << e.setup.dec_log2);
    std::printf("     %s\n", text);
    if (score) score->check(false, text);
    return false;
  }
  const double symbols = chain.symbols_since(e, e.good_beats);
  const bool met = symbols <= limit;
  std::snprintf(text, sizeof(text),
                "%sfirst good frame %.0f symbols (%.1f us, %llu cycles) after the start at %.4g MBaud, D = %u, "
                "limit %.0f symbols",
                met ? "" : "MISS: ", symbols, symbols / e.setup.symbol_rate * 1e6,
                static_cast<unsigned long long>(e.good_cycle - e.start_cycle), e.setup.symbol_rate / 1e6,
                1u << e.setup.dec_log2, limit);
  std::printf("     %s\n", text);
  if (score) score->check(met, text);
  return met;
}

void check_lock(RangeChain& chain, Score& score, unsigned frames_wanted, const char* when) {
  const uint32_t fsy = chain.read(NSY_FSY_STATUS_OFFSET);
  const uint32_t state = chain.read(NSY_SUP_STATE_OFFSET);
  char text[200];
  std::snprintf(text, sizeof(text), "%s: frame lock, FSY_STATUS 0x%08x, SUP_STATE 0x%08x", when, fsy, state);
  std::printf("     %s\n", text);
  score.check((fsy & NSY_FSY_STATUS_LOCKED_MASK) && (state & NSY_SUP_STATE_STATE_MASK) == kSupTrack, text);
  std::snprintf(text, sizeof(text), "%s: %u whole frames delivered and matched (at least %u), %ld codewords", when,
                chain.epoch().frames_complete, frames_wanted, chain.epoch().codewords);
  std::printf("     %s\n", text);
  score.check(chain.epoch().frames_complete >= frames_wanted, text);
}

// three more frames once SUP_TRACK is reached, because the equalizer settle wait of SUP_FRAME
// can take the whole acquisition run and leave no decision in tracking
void run_tracked_frames(RangeChain& chain, long max_cycles) {
  if (!chain.tracking()) return;
  const unsigned at_track = chain.epoch().frames_complete;
  chain.run_until(max_cycles, [&] { return !chain.tracking() || chain.epoch().frames_complete >= at_track + 3; });
}

void check_decisions(RangeChain& chain, Score& score) {
  char text[200];
  std::snprintf(text, sizeof(text), "bit errors in SUP_TRACK %ld in %ld hard decisions (%ld zero LLRs); %ld in %ld overall",
                chain.track_errors(), chain.track_bits(), chain.track_zeros(), chain.bit_errors(),
                chain.bits_compared());
  std::printf("     %s\n", text);
  score.check(chain.track_bits() > 0 && chain.track_errors() == 0, text);
}

void check_common(RangeChain& chain, Bench& bench, Score& score, nsy_cmp::Tally* tally) {
  if (tally) chain.finish_models(*tally);
  score.check(bench.axis_errors() == 0, "AXI4-Stream beats stay stable while stalled");
  score.check(chain.stream_errors() == 0, "AXI4-Stream codeword start, tlast and length");
  score.check(chain.frame_errors() == 0, "frame numbers continuous with whole frames of codewords");
  score.check(chain.apb_failures() == 0, "every status read completed");
  char text[120];
  std::snprintf(text, sizeof(text), "bound checker assertions: %d cycles with a failure", bench.assertion_failures());
  score.check(bench.assertion_failures() == 0, text);
}

int finish(Score& score, nsy_cmp::Tally& tally, Bench& bench, std::chrono::steady_clock::time_point start) {
  std::printf("     %llu cycles, %.1f s\n", static_cast<unsigned long long>(bench.cycle()), elapsed(start));
  score.passed += tally.passed();
  score.failed += tally.failed();
  return score.finish();
}

// one rate of a decimation band from cold: range-dec LOG2 SEED [MAX_CYCLES [LINEWIDTH_HZ]]
int run_dec(unsigned dec_log2, uint64_t seed, long max_cycles, double linewidth_hz) {
  const auto start = std::chrono::steady_clock::now();
  Score score;
  nsy_cmp::Tally tally;
  RangeSetup setup = random_setup(seed, band_rate(dec_log2), dec_log2);
  if (linewidth_hz >= 0.0) setup.linewidth_hz = linewidth_hz;
  std::printf("     laser linewidth %.0f Hz each, %.2g of the symbol rate for both\n", setup.linewidth_hz,
              2.0 * setup.linewidth_hz / setup.symbol_rate);
  describe(setup, "from cold");
  Bench bench(seed, false);
  RangeChain chain(setup, bench);
  chain.report_every(max_cycles / 20);
  score.check(chain.cold(setup), "APB programming of mode and settings");
  chain.run_until(max_cycles, [&] { return chain.tracking() && chain.epoch().frames_complete >= frames_wanted(3); });
  run_tracked_frames(chain, max_cycles);
  check_lock(chain, score, 3, "after acquisition");
  check_decisions(chain, score);
  acquisition_figure(chain, nullptr);
  chain.stage_report();
  if (stage_snr) {
    const uint32_t tr_status = chain.read(NSY_TR_STATUS_OFFSET);
    const uint32_t agc_status = chain.read(NSY_AIN_AGC_STATUS_OFFSET);
    std::printf("     at the end: TR_STATUS.TED_POWER %u, AIN_AGC_STATUS.GAIN %u\n",
                (tr_status & NSY_TR_STATUS_TED_POWER_MASK) >> NSY_TR_STATUS_TED_POWER_SHIFT,
                (agc_status & NSY_AIN_AGC_STATUS_GAIN_MASK) >> NSY_AIN_AGC_STATUS_GAIN_SHIFT);
  }
  check_common(chain, bench, score, &tally);
  return finish(score, tally, bench, start);
}

// Every drop whose symbols reach a delivered codeword must leave exactly 8 zero LLRs on 8
// consecutive payload positions, and no zero LLR may appear elsewhere in SUP_TRACK. Zero runs
// are joined across positions that deliver no LLR (preamble and the frame's leftover), where a
// run can also be cut short. A run belongs to the drop flagged at the nsy_tr output within
// 1,024 symbols after it, which is far more than the latency from the converter to nsy_tr.
// The first two frames delivered in SUP_TRACK are left out, because symbols that passed
// nsy_llr before every lock flag was set are delivered erased after SUP_TRACK begins.
void check_slip_erasures(RangeChain& chain, Score& score, const std::vector<uint64_t>& tracked) {
  const Epoch& e = chain.epoch();
  const uint32_t frame_len = e.setup.frame_len;
  const uint64_t settled = chain.track_first_symbol() + 2 * uint64_t{frame_len};
  std::vector<uint64_t> drops;
  for (uint64_t beats : tracked)
    if (chain.symbols_since(e, beats) >= static_cast<double>(settled) + 1024.0) drops.push_back(beats);
  const uint64_t delivered_end = nsy_env::kPreambleLen + uint64_t{e.tx->codewords_per_frame(e.setup.n_cw)} * e.setup.n_cw;
  auto delivered = [&](uint64_t symbol) {
    const uint64_t pos = symbol % frame_len;
    return pos >= nsy_env::kPreambleLen && pos < delivered_end;
  };
  std::vector<uint64_t> zeros;
  for (uint64_t symbol : chain.track_zero_symbols())
    if (symbol >= settled) zeros.push_back(symbol);
  std::sort(zeros.begin(), zeros.end());

  struct Run {
    uint64_t first;
    uint64_t last;
    long count;
  };
  std::vector<Run> runs;
  for (uint64_t symbol : zeros) {
    bool joined = false;
    if (!runs.empty() && symbol > runs.back().last) {
      joined = true;
      for (uint64_t between = runs.back().last + 1; between < symbol && joined; ++between)
        joined = !delivered(between);
    }
    if (joined) {
      runs.back().last = symbol;
      ++runs.back().count;
    } else if (runs.empty() || symbol != runs.back().last) {
      runs.push_back({symbol, symbol, 1});
    }
  }

  std::vector<int> runs_of_drop(drops.size(), 0);
  long stray = 0;
  long wrong = 0;
  long full = 0;
  for (const Run& run : runs) {
    const bool cut = !delivered(run.first - 1) || !delivered(run.last + 1);
    std::size_t owner = drops.size();
    for (std::size_t d = 0; d < drops.size(); ++d) {
      const double flagged = chain.symbols_since(e, drops[d]);
      if (static_cast<double>(run.first) <= flagged && static_cast<double>(run.first) >= flagged - 1024.0) owner = d;
    }
    const bool right = cut ? run.count <= 8 : run.count == 8;
    std::printf("     zero LLRs on transmitted symbols %llu to %llu (frame position %llu): %ld%s, ",
                static_cast<unsigned long long>(run.first), static_cast<unsigned long long>(run.last),
                static_cast<unsigned long long>(run.first % frame_len), run.count,
                cut ? " next to positions without LLRs" : "");
    if (owner < drops.size())
      std::printf("drop flagged %.0f symbols later\n", chain.symbols_since(e, drops[owner]) - static_cast<double>(run.first));
    else
      std::printf("at no drop\n");
    if (owner == drops.size()) {
      ++stray;
      continue;
    }
    ++runs_of_drop[owner];
    if (!right) ++wrong;
    if (!cut && run.count == 8) ++full;
  }
  long doubled = 0;
  for (std::size_t d = 0; d < drops.size(); ++d) {
    doubled += runs_of_drop[d] > 1;
    if (runs_of_drop[d] == 0) {
      const double flagged = chain.symbols_since(e, drops[d]);
      std::printf("     drop flagged at transmitted symbol %.0f (frame position %.0f): no zero LLR delivered before it\n",
                  flagged, std::fmod(flagged, static_cast<double>(frame_len)));
    }
  }
  char text[240];
  std::snprintf(text, sizeof(text),
                "slip erasures from symbol %llu: %zu drops, %ld with 8 zero LLRs in the place of the dropped symbols, "
                "%ld runs of another length, %ld drops with two runs, %ld runs at no drop",
                static_cast<unsigned long long>(settled), drops.size(), full, wrong, doubled, stray);
  std::printf("     %s\n", text);
  score.check(wrong == 0 && doubled == 0 && stray == 0 && (drops.size() < 2 || full > 0), text);

  // The beat that carries a slip out of nsy_fsy is tagged 8 positions past the symbols
  // dropped ahead of it, so each drop names its 8 transmitted symbols. Every one of them on
  // a delivered position must have a zero LLR, and a drop that removed delivered symbols
  // without any zero LLR fails.
  const uint32_t per_frame = e.tx->codewords_per_frame(e.setup.n_cw);
  auto whole = [&](long frame) {
    if (frame < e.frame_offset) return false;
    const auto found = e.frames.find(static_cast<uint32_t>(frame - e.frame_offset));
    return found != e.frames.end() && found->second.codewords == per_frame;
  };
  long named = 0;
  long covered = 0;
  long missing = 0;
  long silent = 0;
  for (const RangeChain::FsySlip& slip : chain.fsy_slips()) {
    if (!slip.tracking || !e.offset_valid) continue;
    const long frame = static_cast<long>(slip.fnum) + e.frame_offset;
    const long start = frame * static_cast<long>(frame_len) + static_cast<long>(slip.pos) - 8;
    if (start < static_cast<long>(settled) || !whole(start / frame_len) || !whole((start + 7) / frame_len)) continue;
    ++named;
    long due = 0;
    long erased = 0;
    for (long symbol = start; symbol < start + 8; ++symbol) {
      if (!delivered(static_cast<uint64_t>(symbol))) continue;
      ++due;
      erased += std::binary_search(zeros.begin(), zeros.end(), static_cast<uint64_t>(symbol));
    }
    covered += due > 0 && erased == due;
    missing += erased < due;
    silent += due > 0 && erased == 0;
    if (erased < due)
      std::printf("     drop of transmitted symbols %ld to %ld (frame %u position %u at nsy_fsy): %ld of %ld delivered "
                  "symbols with a zero LLR\n",
                  start, start + 7, slip.fnum, slip.pos, erased, due);
  }
  std::snprintf(text, sizeof(text),
                "%ld drops named by their nsy_fsy beat, %ld with every delivered dropped symbol erased, %ld with a "
                "dropped symbol not erased, %ld with no zero LLR at all",
                named, covered, missing, silent);
  std::printf("     %s\n", text);
  score.check(missing == 0 && silent == 0 && (drops.size() < 2 || named > 0), text);
}

// 3.6 GBaud at +-50 ppm, slip gate drops counted against the rate: range-slip PPM SEED CYCLES
int run_slip(double ppm, uint64_t seed, long cycles) {
  const auto start = std::chrono::steady_clock::now();
  Score score;
  nsy_cmp::Tally tally;
  RangeSetup setup = random_setup(seed, 3.6e9, 0);
  setup.ppm = ppm;
  setup.density = 1.0;
  describe(setup, "slip gate");
  Bench bench(seed, false);
  RangeChain chain(setup, bench);
  chain.report_every(20000);
  score.check(chain.cold(setup), "APB programming of mode and settings");
  chain.run_until(120000, [&] { return chain.tracking() && chain.epoch().frames_complete >= 2; });
  check_lock(chain, score, 2, "after acquisition");
  const uint64_t from_beats = chain.adc_beats();
  const std::size_t from_slips = chain.slips().size();
  chain.run_until(cycles, [] { return false; });
  check_lock(chain, score, 2, "at the end");
  const uint64_t beats = chain.adc_beats() - from_beats;

  // drops flagged at the nsy_tr output and counted in the registers
  const uint32_t slip_count = chain.read(NSY_TR_SLIP_COUNT_OFFSET);
  bench.apb().write(NSY_COMMAND_OFFSET, NSY_COMMAND_SNAPSHOT_MASK);
  const uint32_t gate_drops = chain.read(NSY_STAT_GATE_DROPS_OFFSET);
  const long flagged = static_cast<long>(chain.slips().size());
  const long flagged_after = flagged - static_cast<long>(from_slips);
  char text[240];
  std::snprintf(text, sizeof(text), "slip flags at the nsy_tr output %ld (%ld after lock over %llu converter beats), "
                "TR_SLIP_COUNT %u, STAT_GATE_DROPS %u",
                flagged, flagged_after, static_cast<unsigned long long>(beats), slip_count, gate_drops);
  std::printf("     %s\n", text);

  // one 16-sample drop each time the excess of T/2 outputs reaches 16 slots
  const double excess = 16.0 * ppm * 1e-6;
  if (ppm > 0.0) {
    const double interval = 16.0 / excess;
    const double expected = static_cast<double>(beats) / interval;
    std::printf("     expected one drop in %.0f converter beats, %.2f over the tracking run\n", interval, expected);
    score.check(flagged_after >= std::floor(expected) - 1 && flagged_after <= std::ceil(expected) + 1, text);
    std::vector<uint64_t> tracked;
    for (std::size_t i = 0; i < chain.slips().size(); ++i)
      if (chain.slips_tracking()[i] && chain.slips()[i] >= from_beats) tracked.push_back(chain.slips()[i]);
    if (tracked.size() >= 2) {
      const double mean = static_cast<double>(tracked.back() - tracked.front()) / static_cast<double>(tracked.size() - 1);
      std::snprintf(text, sizeof(text), "mean spacing of %zu drops in SUP_TRACK %.0f converter beats, %.0f +-5 %%",
                    tracked.size(), mean, interval);
      std::printf("     %s\n", text);
      score.check(std::fabs(mean - interval) <= 0.05 * interval, text);
    } else {
      std::snprintf(text, sizeof(text), "%zu drops in SUP_TRACK, at least 2 needed to measure their spacing",
                    tracked.size());
      score.check(false, text);
    }
    std::snprintf(text, sizeof(text), "TR_SLIP_COUNT %u and STAT_GATE_DROPS %u against %ld flags", slip_count,
                  gate_drops, flagged);
    score.check(slip_count >= flagged && slip_count <= flagged + 1 && gate_drops >= flagged &&
                    gate_drops <= flagged + 1,
                text);
    check_slip_erasures(chain, score, tracked);
  } else {
    score.check(flagged == 0 && slip_count == 0 && gate_drops == 0, text);
  }
  check_decisions(chain, score);
  check_common(chain, bench, score, &tally);
  return finish(score, tally, bench, start);
}

template <class Settled>
StampRecord record(const RangeChain::Stamp& stamp, const Settled& settled) {
  StampRecord out;
  out.cycle = stamp.cycle;
  out.frame = stamp.frame;
  out.time = stamp.time;
  out.sidx = stamp.sidx;
  out.mu = stamp.frac;
  out.sample = stamp.sample;
  out.judged = settled(stamp);
  out.flushes = stamp.flushes;
  out.modelled = stamp.expected.modelled;
  out.detection = stamp.expected.detection;
  out.want_frame = stamp.expected.want_frame;
  out.want_time = stamp.expected.want_time;
  out.want_sidx = stamp.expected.want_sidx;
  out.want_mu = stamp.expected.want_mu;
  return out;
}

// frame stamps against the bench's time_in: range-stamps LOG2 SEED CYCLES
int run_stamps(unsigned dec_log2, uint64_t seed, long max_cycles) {
  const auto start = std::chrono::steady_clock::now();
  Score score;
  nsy_cmp::Tally tally;
  RangeSetup setup = random_setup(seed, band_rate(dec_log2), dec_log2);
  describe(setup, "frame stamps");
  Bench bench(seed, false);
  RangeChain chain(setup, bench);
  chain.report_every(max_cycles / 20);
  score.check(chain.cold(setup), "APB programming of mode and settings");
  // Under frame lock the flywheel places the frame starts, and from SUP_CMA on the timing
  // loop runs in its tracking gear.
  const auto settled = [](const RangeChain::Stamp& stamp) {
    return stamp.locked && stamp.state >= kSupCma && stamp.state <= kSupHoldover;
  };
  const auto counted = [&] {
    long count = 0;
    for (const RangeChain::Stamp& stamp : chain.stamps()) count += settled(stamp);
    return count;
  };
  chain.run_until(max_cycles, [&] { return counted() >= 8; });
  char text[240];

  // the registers hold the last stamp, read before the next one arrives
  const std::size_t before = chain.stamps().size();
  chain.run_until(max_cycles, [&] { return chain.stamps().size() > before; });
  const bool fresh = chain.stamps().size() > before;
  const StampRegisters regs = read_stamp_registers([&](uint32_t offset) { return chain.read(offset); });
  const bool unchanged = chain.stamps().size() == before + 1;
  if (fresh && unchanged) {
    check_stamp_registers(score, regs, record(chain.stamps().back(), settled));
  } else {
    score.check(false, "stamp registers read between two stamps");
  }

  // every stamp carries the log time of one nsy_ddc output beat
  long unmatched = 0;
  for (const RangeChain::Stamp& stamp : chain.stamps()) unmatched += stamp.beat < 0;
  std::snprintf(text, sizeof(text), "%ld of %zu stamps carry a time_in at which no nsy_ddc output beat entered the log",
                unmatched, chain.stamps().size());
  std::printf("     %s\n", text);
  score.check(!chain.stamps().empty() && unmatched == 0, text);

  // the stamped points against the channel's own frame starts
  std::vector<StampRecord> records;
  for (const RangeChain::Stamp& stamp : chain.stamps()) {
    std::printf("     stamp at cycle %llu: sup state %u%s, frame %u, time %llu (beat %ld), sidx %u, mu 0x%04x\n",
                static_cast<unsigned long long>(stamp.cycle), stamp.state, stamp.locked ? " frame lock" : "", stamp.frame,
                static_cast<unsigned long long>(stamp.time), stamp.beat, stamp.sidx, stamp.frac);
    records.push_back(record(stamp, settled));
  }
  StampRules rules;
  rules.channel = &chain.channel();
  rules.frame_len = setup.frame_len;
  rules.dec_log2 = dec_log2;
  rules.min_stamps = 5;
  rules.offset_known = chain.epoch().offset_valid;
  rules.frame_offset = chain.epoch().frame_offset;
  rules.offset_required = dec_log2 == 0;
  check_stamps(score, records, rules);
  check_common(chain, bench, score, &tally);
  return finish(score, tally, bench, start);
}

// SP-BPSK at 2.5 GBaud with acquisition gains, the cold start of the retune tests
RangeSetup retune_first(uint64_t seed) {
  RangeSetup first;
  first.seed = seed;
  first.acquisition_gains = !reset_gains;
  first.ppm = 30.0;
  return first;
}

void acquire_cold(RangeChain& chain, Score& score, const RangeSetup& setup) {
  chain.report_every(10000);
  score.check(chain.cold(setup), "APB programming of mode and settings");
  chain.run_until(60000, [&] { return chain.tracking() && chain.epoch().frames_complete >= 3; });
  check_lock(chain, score, 3, "after the cold acquisition");
}

// Runs until nsy_fsy is between lo and hi in the leftover of the first frame that nsy_llr
// places after the last flush, with no frame delivered before it.
bool reach_first_leftover(RangeChain& chain, uint32_t whole, uint32_t lo, uint32_t hi, uint32_t& pos) {
  bool reached = false;
  chain.run_until(60000, [&] {
    const Epoch& epoch = chain.epoch();
    reached = chain.output_epoch() + 1 == chain.epochs() && epoch.fnum_valid &&
              epoch.current_fnum == epoch.first_fnum && epoch.codewords == static_cast<long>(whole) &&
              epoch.cw_index == whole && chain.fsy_pos(pos) && pos >= lo && pos < hi;
    return reached;
  });
  return reached;
}

void retrack(RangeChain& chain, Score& score, const std::string& when) {
  chain.run_until(120000, [&] { return chain.tracking() && chain.epoch().frames_complete >= 2; });
  run_tracked_frames(chain, 120000);
  check_lock(chain, score, 2, when.c_str());
}

void check_flowing(RangeChain& chain, Bench& bench, Score& score, uint64_t retune_cycle, const std::string& what) {
  char text[300];
  std::snprintf(text, sizeof(text), "output flowing after the retune of %s: last beat taken %llu cycles before the end",
                what.c_str(), static_cast<unsigned long long>(bench.cycle() - chain.last_axis_cycle()));
  score.check(chain.last_axis_cycle() > retune_cycle && bench.cycle() - chain.last_axis_cycle() < 2000, text);
}

// the leftover is discarded as at a frame end, so the frame's last whole codeword is the last one out
void check_no_leftover(Score& score, const RangeChain::Cut& cut, const std::string& what) {
  char text[300];
  std::snprintf(text, sizeof(text), "%s: last codeword delivered before the flush is index %u of %u whole codewords "
                "per frame, no leftover delivered", what.c_str(), cut.last_index, cut.per_frame);
  std::printf("     %s\n", text);
  score.check(cut.full && cut.last_index + 1 == cut.per_frame, text);
}

// The flush restarts the numbering at 0, so the first number delivered counts the frames
// that nsy_fsy numbered before nsy_llr left its flush.
void check_restart(Score& score, const RangeChain::Cut& cut, const std::string& what) {
  char text[300];
  std::snprintf(text, sizeof(text), "%s: frame numbering restarted, first number %u with %.1f frames transmitted "
                "since the retune", what.c_str(), cut.next_fnum, cut.frames_elapsed);
  std::printf("     %s\n", text);
  score.check(cut.next_fnum <= cut.frames_elapsed, text);
}

int finish_retune(RangeChain& chain, Bench& bench, Score& score, nsy_cmp::Tally& tally,
                  std::chrono::steady_clock::time_point start) {
  char text[80];
  std::snprintf(text, sizeof(text), "frame number jumps within an epoch: %ld", chain.numbering_errors());
  score.check(chain.numbering_errors() == 0, text);
  check_decisions(chain, score);
  check_common(chain, bench, score, &tally);
  return finish(score, tally, bench, start);
}

// retunes under traffic, each cutting a codeword: range-retune SEED
int run_retune(uint64_t seed) {
  const auto start = std::chrono::steady_clock::now();
  Score score;
  nsy_cmp::Tally tally;
  const RangeSetup first = retune_first(seed);
  RangeSetup format = first;
  format.frame_len = 2048;
  format.n_cw = 512;
  format.carrier_hz = -first.symbol_rate / 6.0;
  RangeSetup rate = format;
  rate.symbol_rate = 2.0e9;
  rate.ppm = -40.0;
  rate.carrier_hz = rate.symbol_rate / 7.0;
  RangeSetup decimation = rate;
  decimation.symbol_rate = band_rate(1);
  decimation.dec_log2 = 1;
  decimation.carrier_hz = -decimation.symbol_rate / 5.5;
  decimation.frame_len = 1024;
  decimation.n_cw = 256;
  RangeSetup back = first;
  back.carrier_hz = first.symbol_rate / 6.5;
  struct Step {
    const char* name;
    RangeSetup setup;
    bool leftover;
  };
  const std::vector<Step> steps = {{"frame length and codeword length", format, false},
                                   {"symbol rate", rate, false},
                                   {"decimation and symbol rate", decimation, false},
                                   {"symbol rate inside a frame's leftover", back, true}};
  describe(first, "from cold");
  Bench bench(seed, false);
  RangeChain chain(first, bench);
  acquire_cold(chain, score, first);

  for (const Step& step : steps) {
    // the retune lands inside the first codeword of a frame, or past the frame's last whole
    // codeword (SP-BPSK, pilots off, one LLR per payload position from 64), with four beats of
    // placement delay and a beat of margin on either side
    const uint32_t n_cw = chain.epoch().setup.n_cw;
    const uint32_t frame_len = chain.epoch().setup.frame_len;
    const uint32_t whole = chain.epoch().tx->codewords_per_frame(n_cw);
    const uint32_t lo = step.leftover ? 64 + whole * n_cw + 48 : 96;
    const uint32_t hi = step.leftover ? frame_len - 24 : 64 + n_cw / 2;
    if (lo >= hi) {
      score.check(false, "the frame has no leftover wide enough for the retune");
      continue;
    }
    uint32_t pos = 0;
    describe(step.setup, "retune to");
    score.check(chain.program_mode(step.setup), "APB programming of the pending mode registers");
    chain.run_until(20000, [&] { return chain.tracking() && chain.fsy_pos(pos) && pos >= lo && pos < hi; });
    std::printf("     retune of the %s with nsy_fsy at frame position %u\n", step.name, pos);
    const std::size_t cuts_before = chain.cuts().size();
    score.check(chain.retune(step.setup), "APB programming of the retune");
    const uint64_t retune_cycle = bench.cycle();
    const std::string what = std::string("the ") + step.name;
    retrack(chain, score, "after the retune of " + what);
    check_flowing(chain, bench, score, retune_cycle, what);
    char text[240];
    if (chain.cuts().size() == cuts_before) {
      std::snprintf(text, sizeof(text), "retune of the %s: the output never moved on to the new frame numbering",
                    step.name);
      score.check(false, text);
      continue;
    }
    const RangeChain::Cut& cut = chain.cuts().back();
    if (step.leftover) {
      check_no_leftover(score, cut, "retune of " + what);
    } else {
      std::snprintf(text, sizeof(text), "retune of the %s: codeword open at the flush delivered with %u LLRs and tlast, "
                    "%ld trailing zero LLRs (at least 32), erasure bit on their beats",
                    step.name, cut.n_cw, cut.tail_zeros);
      std::printf("     %s%s\n", text, cut.full && cut.tail_flagged ? "" : " - not so");
      score.check(cut.full && cut.tail_zeros >= 32 && cut.tail_flagged, text);
    }
    check_restart(score, cut, "retune of " + what);
    std::snprintf(text, sizeof(text), "after the retune of the %s: %ld bit errors in SUP_TRACK in %ld hard decisions",
                  step.name, chain.epoch().track_errors, chain.epoch().track_bits);
    std::printf("     %s\n", text);
    acquisition_figure(chain, nullptr);
  }
  // a retune inside the leftover of the first frame that nsy_llr places after the flush of
  // the retune before, where no frame has ended since that flush
  {
    RangeSetup again = back;
    again.carrier_hz = -first.symbol_rate / 7.0;
    RangeSetup after = back;
    after.carrier_hz = first.symbol_rate / 8.0;
    const uint32_t whole = chain.epoch().tx->codewords_per_frame(again.n_cw);
    const uint32_t lo = 64 + whole * again.n_cw + 48;
    const uint32_t hi = again.frame_len - 24;
    describe(again, "retune to");
    score.check(chain.retune(again), "APB programming of the retune");
    describe(after, "retune to");
    score.check(chain.program_mode(after), "APB programming of the pending mode registers");
    uint32_t pos = 0;
    const bool in_first = reach_first_leftover(chain, whole, lo, hi, pos);
    char text[240];
    std::snprintf(text, sizeof(text), "nsy_fsy at frame position %u, in the leftover of the first frame delivered "
                  "after the retune, with no frame delivered before it", pos);
    std::printf("     %s\n", text);
    score.check(in_first, text);
    const std::size_t cuts_before = chain.cuts().size();
    score.check(chain.retune(after), "APB programming of the retune");
    retrack(chain, score, "after the retune inside the first frame's leftover");
    if (chain.cuts().size() == cuts_before) {
      score.check(false, "retune inside the first frame's leftover: the output never moved on to the new frame numbering");
    } else {
      check_no_leftover(score, chain.cuts().back(), "retune inside the first frame's leftover");
    }
  }

  return finish_retune(chain, bench, score, tally, start);
}

// payload positions of an SP-BPSK frame from 64 up to end, one LLR each
uint32_t payload_before(const RangeSetup& setup, uint32_t end) {
  uint32_t count = 0;
  for (uint32_t pos = nsy_env::kPreambleLen; pos < std::min(end, setup.frame_len); ++pos)
    count += nsy_env::symbol_class(pos, setup.pilots_on, setup.pilot_spacing) == nsy_env::SymClass::Payload;
  return count;
}

// Payload LLRs that nsy_llr placed in its open frame before a flush. The open frame is that of
// the last placed beat with a pilot or payload position, because the preamble lanes of the next
// frame do not end a frame.
long placed_in_open_frame(const RangeSetup& setup, const std::vector<RangeChain::InputBeat>& placed, uint32_t& fnum) {
  auto framed = [&](const RangeChain::InputBeat& beat) {
    return beat.pos + 8 > nsy_env::kPreambleLen && beat.pos < setup.frame_len;
  };
  const auto last = std::find_if(placed.rbegin(), placed.rend(), framed);
  if (last == placed.rend()) return -1;
  fnum = last->fnum;
  uint32_t end = 0;
  for (const RangeChain::InputBeat& beat : placed)
    if (beat.fnum == fnum && framed(beat)) end = std::max(end, beat.pos + 8);
  return payload_before(setup, end);
}

// first frame position past the last whole codeword of a frame
uint32_t leftover_start(const RangeSetup& setup, uint32_t whole) {
  uint32_t pos = nsy_env::kPreambleLen;
  while (pos < setup.frame_len && payload_before(setup, pos) < whole * setup.n_cw) ++pos;
  return pos;
}

// frame length changed at retunes whose flush meets a frame's leftover: range-retune-len SEED
int run_retune_len(uint64_t seed) {
  const auto start = std::chrono::steady_clock::now();
  Score score;
  nsy_cmp::Tally tally;
  const RangeSetup first = retune_first(seed);
  RangeSetup longer = first;
  longer.frame_len = 2048;
  longer.n_cw = 512;
  longer.carrier_hz = -first.symbol_rate / 6.0;
  RangeSetup shorter_pilots = first;
  shorter_pilots.pilots_on = true;
  shorter_pilots.carrier_hz = first.symbol_rate / 6.5;
  RangeSetup longer_pilots = longer;
  longer_pilots.pilots_on = true;
  longer_pilots.carrier_hz = -first.symbol_rate / 7.0;
  RangeSetup shorter = first;
  shorter.carrier_hz = first.symbol_rate / 7.5;
  RangeSetup longer_again = longer;
  longer_again.carrier_hz = -first.symbol_rate / 8.0;
  RangeSetup shorter_pilots_again = shorter_pilots;
  shorter_pilots_again.carrier_hz = first.symbol_rate / 8.5;
  RangeSetup longer_pilots_again = longer_pilots;
  longer_pilots_again.carrier_hz = -first.symbol_rate / 9.0;
  // A step marked first_frame is taken in the leftover of the first frame that nsy_llr places
  // after the flush of the step before, so no frame has ended normally since that flush.
  struct Step {
    const char* name;
    RangeSetup setup;
    bool first_frame;
  };
  const std::vector<Step> steps = {
      {"1,024 to 2,048 symbols", longer, false},
      {"2,048 to 1,024 symbols with pilots at 64", shorter_pilots, false},
      {"1,024 to 2,048 symbols with pilots at 64", longer_pilots, false},
      {"2,048 symbols with pilots to 1,024 without", shorter, false},
      {"1,024 to 2,048 symbols in the first frame after a flush", longer_again, true},
      {"2,048 to 1,024 symbols with pilots at 64", shorter_pilots_again, false},
      {"1,024 to 2,048 symbols with pilots at 64 in the first frame after a flush", longer_pilots_again, true}};
  describe(first, "from cold");
  Bench bench(seed, false);
  RangeChain chain(first, bench);
  acquire_cold(chain, score, first);

  char text[300];
  for (std::size_t index = 0; index < steps.size(); ++index) {
    const Step& step = steps[index];
    const RangeSetup old = chain.epoch().setup;
    const uint32_t whole = chain.epoch().tx->codewords_per_frame(old.n_cw);
    // At least six beats past the last whole codeword, so that four beats of placement delay
    // still leave leftover LLRs placed, and six beats before the frame end for the few clocks
    // from the command to the flush.
    const uint32_t lo = leftover_start(old, whole) + 48;
    const uint32_t hi = old.frame_len - 48;
    describe(step.setup, "retune to");
    score.check(chain.program_mode(step.setup), "APB programming of the pending mode registers");
    uint32_t pos = 0;
    bool reached = false;
    if (step.first_frame) {
      reached = reach_first_leftover(chain, whole, lo, hi, pos);
      std::snprintf(text, sizeof(text), "retune of %s: nsy_fsy at frame position %u, in the leftover of the first "
                    "frame delivered after the flush, with no frame delivered before it", step.name, pos);
    } else {
      chain.run_until(20000, [&] {
        reached = chain.tracking() && chain.fsy_pos(pos) && pos >= lo && pos < hi;
        return reached;
      });
      std::snprintf(text, sizeof(text), "retune of %s: nsy_fsy at frame position %u in SUP_TRACK, in the leftover "
                    "from position %u", step.name, pos, lo - 48);
    }
    std::printf("     %s\n", text);
    score.check(reached, text);

    const std::size_t cuts_before = chain.cuts().size();
    const std::size_t flushes_before = chain.flushes_seen().size();
    score.check(chain.retune_pending(step.setup), "APB programming of the retune");
    const uint64_t retune_cycle = bench.cycle();
    const bool next_first = index + 1 < steps.size() && steps[index + 1].first_frame;
    if (next_first) {
      chain.run_until(60000, [&] { return chain.cuts().size() > cuts_before; });
    } else {
      retrack(chain, score, std::string("after the retune of ") + step.name);
      check_flowing(chain, bench, score, retune_cycle, step.name);
    }

    // the mode fields at nsy_llr change in the third flush clock at its port
    if (chain.flushes_seen().size() == flushes_before) {
      std::snprintf(text, sizeof(text), "retune of %s: no flush seen at nsy_llr", step.name);
      score.check(false, text);
      continue;
    }
    const RangeChain::FlushSeen& flush = chain.flushes_seen()[flushes_before];
    std::snprintf(text, sizeof(text), "retune of %s: nsy_llr sees frame %u, N_cw %u, pilots %u at %u in the first two "
                  "flush clocks and frame %u, N_cw %u, pilots %u at %u in the third", step.name,
                  flush.second.frame_len, flush.second.n_cw, flush.second.pilots_on, flush.second.pilot_spacing,
                  flush.third.frame_len, flush.third.n_cw, flush.third.pilots_on, flush.third.pilot_spacing);
    std::printf("     %s\n", text);
    score.check(flush.first.matches(old) && flush.second.matches(old) && flush.third.matches(step.setup), text);

    // the open codeword is the leftover, discarded into discard_count
    uint32_t open_fnum = 0;
    const long placed = placed_in_open_frame(old, flush.placed, open_fnum);
    const long leftover = placed - static_cast<long>(whole * old.n_cw);
    const long discarded = static_cast<long>(flush.discard_after - flush.discard_before);
    std::snprintf(text, sizeof(text), "retune of %s: %ld payload LLRs of frame %u placed before the flush, %ld past "
                  "its %u whole codewords, discard count up by %ld", step.name, placed, open_fnum, leftover, whole,
                  discarded);
    std::printf("     %s\n", text);
    score.check(placed >= 0 && flush.settled && leftover > 0 && leftover < static_cast<long>(old.n_cw) &&
                    discarded == leftover,
                text);

    // no leftover delivered, the frame's last whole codeword is the last one out
    if (chain.cuts().size() == cuts_before) {
      std::snprintf(text, sizeof(text), "retune of %s: the output never moved on to the new frame numbering",
                    step.name);
      score.check(false, text);
      continue;
    }
    const RangeChain::Cut& cut = chain.cuts()[cuts_before];
    check_no_leftover(score, cut, std::string("retune of ") + step.name);
    // codewords delivered before SUP_TRACK of the first frame can be too noisy to match
    std::snprintf(text, sizeof(text), "retune of %s: every codeword before the flush matched a transmitted "
                  "codeword, %zu unmatched", step.name, cut.unmatched);
    std::printf("     %s%s\n", text, step.first_frame ? " (not bounded in the first frame after a flush)" : "");
    if (!step.first_frame) score.check(cut.offset_valid && cut.unmatched == 0, text);
    check_restart(score, cut, std::string("retune of ") + step.name);
  }

  return finish_retune(chain, bench, score, tally, start);
}

// front NCO above two turns per clock and nsy_tr at 4 samples per symbol: range-wrap SEED
int run_wrap(uint64_t seed) {
  const auto start = std::chrono::steady_clock::now();
  Score score;
  nsy_cmp::Tally tally;
  RangeSetup setup = random_setup(seed, band_rate(0), 0);
  setup.nco_hz = 1.0e9;
  setup.carrier_hz += setup.nco_hz;
  describe(setup, "NCO wrap");
  std::printf("     NCO_FREQ %.1f MHz, %.2f turns of the front NCO per clock, %.1f turns of the nsy_tr NCO per clock\n",
              setup.nco_hz / 1e6, 16.0 * setup.nco_hz / nsy_env::kConverterRate,
              16.0 * setup.symbol_rate / nsy_env::kConverterRate);
  Bench bench(seed, false);
  RangeChain chain(setup, bench);
  chain.report_every(10000);
  score.check(chain.cold(setup), "APB programming of mode and settings");
  chain.run_until(80000, [&] { return chain.tracking() && chain.epoch().frames_complete >= frames_wanted(3); });
  run_tracked_frames(chain, 80000);
  check_lock(chain, score, 3, "after acquisition");
  check_decisions(chain, score);
  acquisition_figure(chain, nullptr);
  check_common(chain, bench, score, &tally);
  return finish(score, tally, bench, start);
}

// a carrier ramp through zero in tracking at 28.125 MBaud, D = 64: range-doppler SEED CROSS_US END_US
int run_doppler(uint64_t seed, double cross_us, double end_us) {
  const auto start = std::chrono::steady_clock::now();
  Score score;
  nsy_cmp::Tally tally;
  RangeSetup setup = random_setup(seed, band_rate(6), 6);
  // 2e-6 cycles per symbol squared, the steepest ramp of the nsy_cfe test plan
  setup.doppler_hz_per_s = 2e-6 * setup.symbol_rate * setup.symbol_rate;
  setup.carrier_hz = -setup.doppler_hz_per_s * cross_us * 1e-6;
  describe(setup, "Doppler ramp");
  std::printf("     ramp %.4g Hz/s through zero at %.0f us, run to %.0f us\n", setup.doppler_hz_per_s, cross_us, end_us);
  Bench bench(seed, false);
  RangeChain chain(setup, bench);
  chain.report_every(50000);
  score.check(chain.cold(setup), "APB programming of mode and settings");
  auto time_us = [&] { return static_cast<double>(chain.adc_beats()) * nsy_env::kSamplesPerBeat / nsy_env::kConverterRate * 1e6; };
  const long cycle_limit = static_cast<long>(end_us * 1e-6 * nsy_env::kConverterRate / nsy_env::kSamplesPerBeat / setup.density) + 1000;
  chain.run_until(cycle_limit, [&] { return chain.tracking() && chain.epoch().frames_complete >= 1; });
  const double lock_us = time_us();
  char text[200];
  std::snprintf(text, sizeof(text), "SUP_TRACK with a whole frame at %.0f us, before the zero crossing at %.0f us", lock_us,
                cross_us);
  std::printf("     %s\n", text);
  score.check(chain.tracking() && lock_us < cross_us, text);
  long untracked = 0;
  chain.run_until(cycle_limit, [&] {
    untracked += !chain.tracking();
    return time_us() >= end_us;
  });
  std::snprintf(text, sizeof(text), "SUP_TRACK held through the crossing: %ld cycles outside it", untracked);
  std::printf("     %s\n", text);
  score.check(untracked == 0, text);
  const double frames_after_lock = (end_us - lock_us) * 1e-6 * setup.symbol_rate / setup.frame_len - 2.0;
  const unsigned frames_wanted = static_cast<unsigned>(std::max(1.0, frames_after_lock));
  check_lock(chain, score, frames_wanted, "at the end");
  check_decisions(chain, score);
  check_common(chain, bench, score, &tally);
  return finish(score, tally, bench, start);
}

// acceptance 3, cold acquisition at every rate point: range-acquire SEED [FIRST LAST [corners]].
// With corners every point runs all four sign pairs of clock and carrier offset, with the
// linewidth of acceptance 1 scaled to the symbol rate.
int run_acquire(uint64_t seed, unsigned first, unsigned last, bool corners) {
  const auto start = std::chrono::steady_clock::now();
  Score score;
  struct Point {
    double rate;
    unsigned dec_log2;
  };
  std::vector<Point> points = {{3.6e9, 0}, {2.5e9, 0}};
  for (unsigned n = 0; n <= 6; ++n) points.push_back({band_rate(n), n});
  long misses = 0;
  std::vector<std::string> missed;
  for (unsigned run = first * 4; run <= last * 4 + 3 && run / 4 < points.size(); ++run) {
    const unsigned index = run / 4;
    const unsigned corner = run % 4;
    if (!corners && corner != 0) continue;
    const auto point_start = std::chrono::steady_clock::now();
    RangeSetup setup = random_setup(seed + index, points[index].rate, points[index].dec_log2);
    if (corners) {
      setup.ppm = corner & 1 ? -50.0 : 50.0;
      setup.carrier_hz = corner & 2 ? -setup.symbol_rate / 5.0 : setup.symbol_rate / 5.0;
      if (linewidth_override < 0.0) setup.linewidth_hz = 300e3 * setup.symbol_rate / 2.5e9;
    } else {
      // the extremes of the range, signs alternating
      setup.ppm = index % 2 ? -50.0 : 50.0;
      setup.carrier_hz = (index / 2) % 2 ? -setup.symbol_rate / 5.0 : setup.symbol_rate / 5.0;
    }
    setup.compare_models = false;
    setup.density = 1.0;
    char label[40];
    std::snprintf(label, sizeof(label), corners ? "point %u corner %u" : "point %u", index, corner);
    describe(setup, label);
    std::printf("     laser linewidth %.0f Hz each\n", setup.linewidth_hz);
    Bench bench(seed + index, false);
    RangeChain chain(setup, bench);
    score.check(chain.cold(setup), "APB programming of mode and settings");
    const long cycles = limit_cycles(setup) * 3 / 2;
    chain.run_until(cycles, [&] { return chain.epoch().good_frame; });
    if (!acquisition_figure(chain, &score)) {
      ++misses;
      missed.push_back(label);
    }
    std::printf("     %llu cycles, %.1f s\n", static_cast<unsigned long long>(bench.cycle()), elapsed(point_start));
  }
  std::printf("     %ld misses, %.1f s\n", misses, elapsed(start));
  for (const std::string& miss : missed) std::printf("     missed: %s\n", miss.c_str());
  return score.finish();
}

}  // namespace

int run_range(int argc, char** argv) {
  std::setvbuf(stdout, nullptr, _IOLBF, 0);
  // diagnosis only, see the verification chapter
  if (std::getenv("NSY_RANGE_RESET_GAINS")) reset_gains = true;
  if (const char* value = std::getenv("NSY_RANGE_LINEWIDTH_HZ")) linewidth_override = std::atof(value);
  if (const char* value = std::getenv("NSY_RANGE_ESN0_DB")) esn0_override = std::atof(value);
  if (const char* value = std::getenv("NSY_RANGE_FRAMES")) frames_override = std::atoi(value);
  if (const char* value = std::getenv("NSY_RANGE_SPS")) sps_override = std::atof(value);
  if (std::getenv("NSY_RANGE_STAGE_SNR")) stage_snr = true;
  if (std::getenv("NSY_RANGE_STAGE_BLOCKS")) stage_blocks = true;
  if (std::getenv("NSY_RANGE_FIXED_POL")) fixed_pol = true;
  if (std::getenv("NSY_RANGE_STATE_LOG")) state_log = true;
  if (const char* value = std::getenv("NSY_RANGE_AGC_TARGET")) agc_target = std::strtoul(value, nullptr, 0);
  if (const char* value = std::getenv("NSY_RANGE_CPE_WINDOW")) cpe_window = std::strtoul(value, nullptr, 0);
  if (const char* value = std::getenv("NSY_RANGE_TR_SHIFT_DELTA")) tr_shift_delta = std::atoi(value);
  const std::string test = argc > 1 ? argv[1] : "";
  auto number = [&](int index, double otherwise) { return argc > index ? std::atof(argv[index]) : otherwise; };
  auto seed_at = [&](int index) { return argc > index ? std::strtoull(argv[index], nullptr, 0) : 1ull; };
  // an optional fifth argument sets the linewidth of each laser, ahead of the simulator's own arguments
  const double linewidth = argc > 5 && argv[5][0] != '+' ? std::atof(argv[5]) : -1.0;
  if (test == "range-dec")
    return run_dec(static_cast<unsigned>(number(2, 6)), seed_at(3), static_cast<long>(number(4, 400000)), linewidth);
  if (test == "range-slip") return run_slip(number(2, 50.0), seed_at(3), static_cast<long>(number(4, 90000)));
  if (test == "range-retune") return run_retune(seed_at(2));
  if (test == "range-retune-len") return run_retune_len(seed_at(2));
  if (test == "range-stamps")
    return run_stamps(static_cast<unsigned>(number(2, 0)), seed_at(3), static_cast<long>(number(4, 200000)));
  if (test == "range-wrap") return run_wrap(seed_at(2));
  if (test == "range-doppler") return run_doppler(seed_at(2), number(3, 600.0), number(4, 900.0));
  if (test == "range-acquire")
    return run_acquire(seed_at(2), static_cast<unsigned>(number(3, 0)), static_cast<unsigned>(number(4, 8)),
                       argc > 5 && std::string(argv[5]) == "corners");
  std::printf("unknown test %s\n0 passed, 1 failed\n", test.c_str());
  return 1;
}
