#include <chrono>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <random>
#include <string>
#include <vector>

#include "Vnsy_top___024root.h"
#include "nsy_channel.h"
#include "nsy_cmp_util.h"
#include "nsy_model_top.h"
#include "nsy_regs.h"
#include "nsy_tb_bench.h"
#include "nsy_tx.h"

using namespace nsy_model;

#define PROBE(name) (top_.rootp->nsy_top__DOT__u_tb_probe__DOT__probe_##name)

namespace {

constexpr double kSymbolRate = 2.5e9;
constexpr uint32_t kFrameLen = 1024;
constexpr uint32_t kCodeword = 256;
constexpr uint32_t kSupTrack = 7;

struct ChainSetup {
  bool compare_models = true;
  double esn0_db = 12.0;
  double ppm = 50.0;
  double carrier_hz = kSymbolRate / 8.0;
  double linewidth_hz = 300e3;
  double density = 0.9;
  double ready = 0.75;
  uint32_t freq_thresh = 0xffff;
  uint32_t vv_thresh = 0x200;
  uint64_t seed = 1;
};

int64_t to_signed(uint64_t value, unsigned width) {
  return static_cast<int64_t>(value << (64 - width)) >> (64 - width);
}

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
        llr_board_("nsy_llr") {
    bench_.set_driver([this] { drive(); });
    bench_.set_monitor([this] { monitor(); });
  }

  // mode and settings through the register map, applied by a retune
  bool program() {
    const double sps = nsy_env::kConverterRate / kSymbolRate;
    const uint32_t step = static_cast<uint32_t>(std::llround(4294967296.0 / sps));
    const uint32_t recip = static_cast<uint32_t>(std::llround(281474976710656.0 / step));
    const uint32_t scale = static_cast<uint32_t>(std::llround(sps * 2048.0));
    ApbMaster<Vnsy_top>& apb = bench_.apb();
    bool ok = true;
    ok &= apb.write(NSY_MODE_OFFSET, (0u << NSY_MODE_MODE_SHIFT) | (0u << NSY_MODE_DEC_LOG2_SHIFT));
    ok &= apb.write(NSY_NCO_FREQ_OFFSET, 0);
    ok &= apb.write(NSY_TR_STEP_OFFSET, step);
    ok &= apb.write(NSY_TR_STEP_RECIP_OFFSET, recip);
    ok &= apb.write(NSY_CFE_FRONT_SCALE_OFFSET, scale);
    ok &= apb.write(NSY_FRAME_LEN_OFFSET, kFrameLen << NSY_FRAME_LEN_LEN_SHIFT);
    ok &= apb.write(NSY_PILOT_OFFSET, NSY_PILOT_RESET & ~NSY_PILOT_EN_MASK);
    ok &= apb.write(NSY_LLR_NCW_OFFSET, kCodeword << NSY_LLR_NCW_NCW_SHIFT);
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
      if (bench_.cycle() % report_every_ == 0) {
        const uint32_t state = read(NSY_SUP_STATE_OFFSET);
        const int32_t front = static_cast<int32_t>(read(NSY_DDC_FREQ_OFFSET));
        const int32_t residual = static_cast<int32_t>(read(NSY_CFE_FREQ_OFFSET));
        const uint32_t cfe = read(NSY_CFE_STATUS_OFFSET);
        const uint32_t cpe = read(NSY_CPE_STATUS_OFFSET);
        std::printf("     cycle %6llu: sup state %u locks 0x%02x, front %.1f MHz, cfe %.1f MHz var %u, vv %u%s, "
                    "codewords %ld, frames %u, bit errors %ld\n",
                    static_cast<unsigned long long>(bench_.cycle()), state & NSY_SUP_STATE_STATE_MASK,
                    (state & NSY_SUP_STATE_LOCKS_MASK) >> NSY_SUP_STATE_LOCKS_SHIFT,
                    front / 4294967296.0 * nsy_env::kConverterRate / 1e6, residual / 4294967296.0 * kSymbolRate / 1e6,
                    cfe & NSY_CFE_STATUS_VARIANCE_MASK, cpe & NSY_CPE_STATUS_VV_MAG_MASK,
                    (cpe & NSY_CPE_STATUS_RESOLVED_MASK) ? " resolved" : "", codewords_, frames_complete_,
                    bit_errors_);
      }
    }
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
        "     model comparison: each unit model takes the cfg, ctl and fade values that nsy_csr and nsy_sup\n"
        "     present at its ports and the cross-unit feedback nets of the block, because nsy_sup and nsy_csr\n"
        "     have no bit-accurate model. Data inputs are chained model to model.\n");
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

  void settle_frames(long frames) { settle_frames_ = frames; }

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
  long frame_errors() const { return frame_errors_; }

 private:
  nsy_env::TxConfig tx_config() const {
    nsy_env::TxConfig config;
    config.mode = nsy_env::Mode::SpBpsk;
    config.frame_len = kFrameLen;
    config.pilots_on = false;
    config.payload_seed = static_cast<uint32_t>(setup_.seed) | 1u;
    return config;
  }

  nsy_env::ChannelConfig channel_config() const {
    nsy_env::ChannelConfig config;
    config.symbol_rate = kSymbolRate;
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
      uint32_t words[nsy_env::kAdcWords];
      nsy_env::Channel::pack(adc_beat_, words);
      for (int word = 0; word < nsy_env::kAdcWords; ++word) top_.adc_data[word] = words[word];
    }
    top_.m_axis_tready = uniform() < setup_.ready;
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

  TopControls controls() const {
    TopControls c;
    c.mode = static_cast<Mode>(PROBE(mode));
    c.fade = from_port<Fade>(PROBE(fade));
    for (unsigned lane = 0; lane < ADC_LANES; ++lane) c.ain_cfg.deskew[lane] = PROBE(ain_deskew)[lane];
    c.ain_cfg.dc_shift = PROBE(ain_dc_shift);
    for (unsigned stream = 0; stream < STREAMS; ++stream) {
      c.ain_cfg.iq_gain[stream] = static_cast<int16_t>(PROBE(ain_iq_gain)[stream]);
      c.ain_cfg.iq_phase[stream] = static_cast<int16_t>(PROBE(ain_iq_phase)[stream]);
    }
    c.ain_cfg.agc_en = PROBE(ain_agc_en);
    c.ain_cfg.agc_target = PROBE(ain_agc_target);
    c.ain_cfg.agc_attack = PROBE(ain_agc_attack);
    c.ain_cfg.agc_decay = PROBE(ain_agc_decay);
    c.ain_ctl.flush = PROBE(ain_flush);
    c.ain_ctl.hold = PROBE(ain_hold);

    c.ddc_cfg.dec_log2 = PROBE(ddc_dec_log2);
    c.ddc_ctl.flush = PROBE(ddc_flush);
    c.ddc_ctl.freq_load = PROBE(ddc_freq_load);
    c.ddc_ctl.freq = PROBE(ddc_freq);

    c.pol_cfg.acc_log2 = PROBE(pol_acc_log2);
    c.pol_cfg.acc_stride = PROBE(pol_acc_stride);
    c.pol_cfg.lpf_shift = PROBE(pol_lpf_shift);
    c.pol_cfg.alpha_min = PROBE(pol_alpha_min);
    c.pol_ctl.flush = PROBE(pol_flush);
    c.pol_ctl.freeze = PROBE(pol_freeze);

    c.tr_cfg.step_nominal = PROBE(tr_step_nominal);
    c.tr_cfg.step_recip = PROBE(tr_step_recip);
    c.tr_cfg.kp_acq = PROBE(tr_kp_acq);
    c.tr_cfg.ki_acq = PROBE(tr_ki_acq);
    c.tr_cfg.kp_trk = PROBE(tr_kp_trk);
    c.tr_cfg.ki_trk = PROBE(tr_ki_trk);
    c.tr_cfg.lw_shift = PROBE(tr_lw_shift);
    c.tr_ctl.flush = PROBE(tr_flush);
    c.tr_ctl.track = PROBE(tr_track);
    c.tr_ctl.holdover = PROBE(tr_holdover);

    c.eq_cfg.cma_step = PROBE(eq_cma_step);
    c.eq_cfg.cma_decim = PROBE(eq_cma_decim);
    c.eq_cfg.cma_lane = PROBE(eq_cma_lane);
    c.eq_cfg.dd_step = PROBE(eq_dd_step);
    c.eq_cfg.dd_decim = PROBE(eq_dd_decim);
    c.eq_ctl.flush = PROBE(eq_flush);
    c.eq_ctl.cma_en = PROBE(eq_cma_en);
    c.eq_ctl.dd_en = PROBE(eq_dd_en);
    c.eq_ctl.freeze = PROBE(eq_freeze);
    c.eq_ctl.ortho = PROBE(eq_ortho);
    c.eq_map = from_port<EqMap>(PROBE(eq_map));

    c.cfe_cfg.win_log2 = PROBE(cfe_win_log2);
    c.cfe_cfg.lpf_shift = PROBE(cfe_lpf_shift);
    c.cfe_cfg.kf = PROBE(cfe_kf);
    c.cfe_cfg.kr = PROBE(cfe_kr);
    c.cfe_cfg.front_scale = PROBE(cfe_front_scale);
    c.cfe_ctl.flush = PROBE(cfe_flush);
    c.cfe_ctl.loop_en = PROBE(cfe_loop_en);
    c.cfe_ctl.holdover = PROBE(cfe_holdover);
    c.cfe_ctl.front_step = PROBE(cfe_front_step);

    c.cpe_cfg.win_len = PROBE(cpe_win_len);
    c.cpe_cfg.pilots_on = PROBE(cpe_pilots_on);
    c.cpe_cfg.pilot_spacing = PROBE(cpe_pilot_spacing);
    c.cpe_flush = PROBE(cpe_flush);
    c.cpe_amb = from_port<FsyCpeAmb>(PROBE(cpe_amb));

    c.fsy_cfg.frame_len = PROBE(fsy_frame_len);
    c.fsy_cfg.thresh_mult = PROBE(fsy_thresh_mult);
    c.fsy_cfg.verify_win = PROBE(fsy_verify_win);
    c.fsy_cfg.pattern_a = PROBE(fsy_pattern_a);
    c.fsy_cfg.pattern_b = PROBE(fsy_pattern_b);
    c.fsy_cfg.pilots_on = PROBE(fsy_pilots_on);
    c.fsy_cfg.pilot_spacing = PROBE(fsy_pilot_spacing);
    c.fsy_cfg.miss_limit = PROBE(fsy_miss_limit);
    c.fsy_cfg.map_lead = PROBE(fsy_map_lead);
    c.fsy_ctl.flush = PROBE(fsy_flush);
    c.fsy_ctl.hold = PROBE(fsy_hold);

    c.llr_cfg.n_cw = PROBE(llr_n_cw);
    c.llr_cfg.noise_shift = PROBE(llr_noise_shift);
    c.llr_cfg.pilots_on = PROBE(llr_pilots_on);
    c.llr_cfg.pilot_spacing = PROBE(llr_pilot_spacing);
    c.llr_flush = PROBE(llr_flush);
    return c;
  }

  // every cycle before the edge, with the values the units sample at that edge
  void monitor() {
    const bool in_reset = !PROBE(rst_sync_n);
    if (!in_reset && top_.adc_valid && !seen_release_) first_word_taken_ = true;
    seen_release_ = !in_reset;
    axis_monitor();
    if (!setup_.compare_models) return;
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
    model_.cycle(controls(), input_valid, adc);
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
    if (partial_.size() > kCodeword / LLR_PER_BEAT) stream_error("codeword longer than N_cw without tlast");
    if (!beat.last) return;
    if (partial_.size() != kCodeword / LLR_PER_BEAT) stream_error("tlast before the end of the codeword");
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

    // frame numbers continuous, codewords counted within each frame
    if (current_fnum_valid_ && fnum != current_fnum_) {
      if (fnum != current_fnum_ + 1) frame_error("frame number jumped from " + std::to_string(current_fnum_) + " to " +
                                                 std::to_string(fnum));
      if (frame_offset_valid_ && cw_index_ == tx_.codewords_per_frame(kCodeword)) ++frames_complete_;
      else if (frame_offset_valid_) frame_error("frame " + std::to_string(current_fnum_) + " delivered " +
                                                std::to_string(cw_index_) + " codewords");
      cw_index_ = 0;
    }
    current_fnum_ = fnum;
    current_fnum_valid_ = true;
    const uint32_t index = cw_index_++;

    if (setup_.compare_models) compare_codeword(cw);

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
      if (best_errors < 0 || decided < static_cast<long>(kCodeword) / 2 || best_errors > decided / 8) {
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
    if (frame >= tx_.frames_started() || index >= tx_.codewords_per_frame(kCodeword)) return -1;
    if (tx_.frame_bits(frame).size() < (index + 1) * static_cast<size_t>(kCodeword)) return -1;
    const std::vector<uint8_t> bits = tx_.codeword_bits(frame, kCodeword, index);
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
  long frame_errors_ = 0;
  uint32_t drops_seen_ = 0;
  std::vector<Early> early_;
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
};

// diagnostic overrides of the channel and thresholds, unused in CI
void overrides(ChainSetup& setup) {
  if (const char* value = std::getenv("NSY_CHAIN_CARRIER_HZ")) setup.carrier_hz = std::atof(value);
  if (const char* value = std::getenv("NSY_CHAIN_PPM")) setup.ppm = std::atof(value);
  if (const char* value = std::getenv("NSY_CHAIN_ESN0_DB")) setup.esn0_db = std::atof(value);
  if (const char* value = std::getenv("NSY_CHAIN_LINEWIDTH_HZ")) setup.linewidth_hz = std::atof(value);
  if (const char* value = std::getenv("NSY_CHAIN_FREQ_THRESH")) setup.freq_thresh = std::strtoul(value, nullptr, 0);
  if (const char* value = std::getenv("NSY_CHAIN_VV_THRESH")) setup.vv_thresh = std::strtoul(value, nullptr, 0);
}

}  // namespace

int run_chain(uint64_t seed) {
  const auto start = std::chrono::steady_clock::now();
  Score score;
  nsy_cmp::Tally tally;
  ChainSetup setup;
  setup.seed = seed;
  overrides(setup);
  std::printf(
      "     SP-BPSK 2.5 GBaud from cold: %+.0f ppm, carrier %.1f MHz (Rs/8 at the default, BPSK estimator range Rs/4), "
      "linewidth %.0f kHz per laser, random polarization, Es/N0 %.1f dB, frame %u, N_cw %u,\n"
      "     AGC decay 7, carrier lock thresholds FREQ 0x%x VV 0x%x\n",
      setup.ppm, setup.carrier_hz / 1e6, setup.linewidth_hz / 1e3, setup.esn0_db, kFrameLen, kCodeword,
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
  score.passed += tally.passed();
  score.failed += tally.failed();
  return score.finish();
}

// BER of the hard decisions in steady tracking:
// ber SEED ESN0_DB MIN_ERRORS MAX_BITS MAX_CYCLES SETTLE_FRAMES
int run_ber(int argc, char** argv) {
  Score score;
  ChainSetup setup;
  setup.compare_models = false;
  setup.seed = argc > 2 ? std::strtoull(argv[2], nullptr, 0) : 1;
  overrides(setup);
  setup.esn0_db = argc > 3 ? std::atof(argv[3]) : 7.0;
  const long min_errors = argc > 4 ? std::atol(argv[4]) : 100;
  const long max_bits = argc > 5 ? std::atol(argv[5]) : 2000000;
  const long max_cycles = argc > 6 ? std::atol(argv[6]) : 2000000;
  const long settle = argc > 7 ? std::atol(argv[7]) : 0;
  Bench bench(setup.seed, false);
  Chain chain(setup, bench);
  bench.top().rst_n = 0;
  for (int cycle = 0; cycle < 8; ++cycle) bench.tick();
  bench.top().rst_n = 1;
  score.check(chain.program(), "APB programming of mode and settings");
  chain.settle_frames(settle);
  chain.stop_at(min_errors, max_bits);
  chain.report_every(50000);
  chain.run(0, max_cycles, 0xffffffffu);

  // in steady tracking only, a zero LLR counted as half an error
  const long bits = chain.track_bits() + chain.track_zeros();
  const double errors = static_cast<double>(chain.track_errors()) + 0.5 * static_cast<double>(chain.track_zeros());
  std::printf("ber esn0_db %.3f bits %ld errors %.1f zero_llrs %ld ber %.6e cycles %llu\n", setup.esn0_db, bits, errors,
              chain.track_zeros(), bits ? errors / static_cast<double>(bits) : 1.0,
              static_cast<unsigned long long>(bench.cycle()));
  score.check(bits > 0, "hard decisions compared in SUP_TRACK");
  return score.finish();
}
