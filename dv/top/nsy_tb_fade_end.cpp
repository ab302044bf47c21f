#include <map>

namespace {

// 1,000 converter beats, the span of the tracking-gear ripple bound of the nsy_ain chapter
constexpr double kRippleSpan = 1000.0 * nsy_env::kSamplesPerBeat / nsy_env::kConverterRate;
constexpr double kTrackingRipple = 0.08;

// peak-to-peak AIN_AGC_STATUS.GAIN over its mean, read back to back until the channel reaches until
double gain_ripple(Chain& chain, double until) {
  double low = 1e9;
  double high = 0.0;
  double sum = 0.0;
  long reads = 0;
  while (chain.channel().time() < until) {
    const double gain = chain.read(NSY_AIN_AGC_STATUS_OFFSET) & NSY_AIN_AGC_STATUS_GAIN_MASK;
    low = std::min(low, gain);
    high = std::max(high, gain);
    sum += gain;
    ++reads;
  }
  return reads > 100 ? (high - low) / (sum / static_cast<double>(reads)) : 1.0;
}

struct FadeEndCase {
  const char* title;
  double esn0_db;
  double carrier_hz;
  uint32_t frame_len;
  double depth_db;
  std::vector<double> lengths;
  // the fade rules of check_fades, or acceptance 2 alone
  bool fade_rules;
};

// Fades in SUP_TRACK with the reset tunables. After each fade the AGC must be back in the
// gear it had before it, SUP_TRACK must hold without a fade once 8,192 symbols and a pilot
// interval have passed, every fade must open exactly one window, and the payload must meet
// acceptance 2 (and with fade_rules every rule of check_fades).
int run_fade_end(uint64_t seed, const FadeEndCase& c) {
  const auto start = std::chrono::steady_clock::now();
  Score score;
  nsy_cmp::Tally tally;
  ChainSetup setup;
  setup.seed = seed;
  setup.esn0_db = c.esn0_db;
  setup.carrier_hz = c.carrier_hz;
  setup.frame_len = c.frame_len;
  setup.pilots_on = true;
  setup.pilot_spacing = 64;
  overrides(setup);
  const double rs = setup.symbol_rate;
  const double recovery = (8192.0 + setup.pilot_spacing) / rs;
  std::printf("     %s: SP-BPSK 2.5 GBaud, %+.0f ppm, carrier %+.1f MHz, Es/N0 %.2f dB, 2 x %.0f kHz, frame %u, "
              "pilots at %u, N_cw %u, reset tunables, %zu fades of %.0f dB in SUP_TRACK\n",
              c.title, setup.ppm, setup.carrier_hz / 1e6, setup.esn0_db, setup.linewidth_hz / 1e3, setup.frame_len,
              setup.pilot_spacing, kCodeword, c.lengths.size(), c.depth_db);
  {
    Bench bench(seed, false);
    Chain chain(setup, bench);
    chain.report_every(20000);
    acquire(chain, bench, score, 80000, 2);
    const uint32_t fades_before = read_reg(chain, NSY_SUP_FADE_COUNT_OFFSET);
    nsy_env::Channel& channel = chain.channel();
    const FadeRules rules(setup);

    // each fade after the ripple span, the recovery span and 8,192 payload symbols
    const double from = channel.time();
    const double gap = kRippleSpan + recovery + 8192.0 / rs;
    std::vector<nsy_env::Fade> fades;
    double at = from + gap;
    for (double length : c.lengths) {
      fades.push_back({at, length, c.depth_db});
      at += length + gap;
    }
    for (const nsy_env::Fade& fade : fades) channel.add_fade(fade);
    const double until = at - kRippleSpan;

    char text[240];
    std::vector<double> resume;
    for (std::size_t i = 0; i < fades.size(); ++i) {
      const double onset = fades[i].start_s;
      const double end = onset + fades[i].length_s;
      run_to_time(chain, onset - kRippleSpan - 2.0 * rules.sample_s);
      const double before = gain_ripple(chain, onset - 2.0 * rules.sample_s);
      run_to_time(chain, end + rules.latency_s);
      const double after = gain_ripple(chain, end + rules.latency_s + kRippleSpan);
      std::snprintf(text, sizeof(text),
                    "fade %zu: AGC gain ripple peak to peak %.1f %% over 1,000 beats from its end decision, %.1f %% "
                    "before it, tracking-gear bound %.0f %%",
                    i + 1, 100.0 * after, 100.0 * before, 100.0 * kTrackingRipple);
      std::printf("     %s\n", text);
      score.check(before < kTrackingRipple && after < kTrackingRipple, text);
      run_to_time(chain, end + recovery);
      const uint32_t state = read_reg(chain, NSY_SUP_STATE_OFFSET);
      std::snprintf(text, sizeof(text),
                    "fade %zu: SUP_STATE 0x%05x 8,192 symbols plus one pilot interval after its end, SUP_TRACK without "
                    "a fade in effect wanted",
                    i + 1, state);
      std::printf("     %s\n", text);
      score.check((state & NSY_SUP_STATE_STATE_MASK) == kSupTrack && !(state & NSY_SUP_STATE_FADE_MASK), text);
      resume.push_back(end + rules.latency_s + (setup.pilot_spacing + 16.0) / rs);
    }
    run_to_time(chain, until + 2e-6);

    if (c.fade_rules) {
      check_fades(score, chain, fades, resume, from, until, true);
    } else {
      for (std::size_t i = 0; i < fades.size(); ++i) {
        const double end = fades[i].start_s + fades[i].length_s;
        const double next = i + 1 < fades.size() ? fades[i + 1].start_s - rules.early_s : until;
        std::snprintf(text, sizeof(text), "fade %zu (%.0f us): from 8,192 symbols plus one pilot interval after its end",
                      i + 1, fades[i].length_s * 1e6);
        check_ber(score, counts_between(chain, end + recovery, next), 1e-2, 4096, text);
      }
    }

    const uint32_t fades_after = read_reg(chain, NSY_SUP_FADE_COUNT_OFFSET);
    std::snprintf(text, sizeof(text), "SUP_FADE_COUNT went from %u to %u, one opening per fade", fades_before,
                  fades_after);
    std::printf("     %s\n", text);
    score.check(fades_after - fades_before == fades.size(), text);
    score.check(chain.tracking(), "in SUP_TRACK after the fades");
    common_finish(score, tally, bench, chain, from);
    std::printf("     %llu cycles, %.1f s\n", static_cast<unsigned long long>(bench.cycle()), elapsed(start));
  }
  return finish(score, tally);
}

}  // namespace

// complete losses of 4 us at Es/N0 18 dB and a carrier of +2 MHz
int run_fade_end_loss(uint64_t seed) {
  const FadeEndCase c = {"complete losses", 18.0, 2e6, 1024, kLossDb, std::vector<double>(6, 4e-6), true};
  return run_fade_end(seed, c);
}

// 10 dB fades of 20 and 200 us from 3 dB above the theory BER 1e-3 point of SP-BPSK (6.79 dB),
// carrier at -Rs/8 and frames of 4,096 symbols
int run_fade_end_accept(uint64_t seed) {
  const FadeEndCase c = {"acceptance 2", 9.79, -kSymbolRate / 8.0, 4096, 10.0, {20e-6, 20e-6, 20e-6, 200e-6}, false};
  return run_fade_end(seed, c);
}

// the first two fades of run_fade_end_accept, on a seed where noise breaks the first run of
// low samples of the second fade
int run_fade_end_hidden(uint64_t seed) {
  const FadeEndCase c = {"acceptance 2, a fade hidden by the gain", 9.79, -kSymbolRate / 8.0, 4096, 10.0,
                         {20e-6, 20e-6}, false};
  return run_fade_end(seed, c);
}

namespace {

// The first good frame: delivered whole, every decision right and at most 1 % of its LLRs zero,
// counting only the codewords delivered from a start time on. Called every clock.
class GoodFrame {
 public:
  explicit GoodFrame(Chain& chain) : chain_(chain), per_frame_(chain.tx().codewords_per_frame(kCodeword)) {}

  void restart(double from) {
    from_ = from;
    at_ = -1.0;
    seen_ = 0;
    frames_.clear();
    codewords_.clear();
  }

  void update() {
    if (!chain_.aligned()) return;
    for (; seen_ < chain_.delivered().size(); ++seen_) {
      if (chain_.channel().time() < from_) continue;
      const Delivered& cw = chain_.delivered()[seen_];
      const long frame = static_cast<long>(cw.fnum) + chain_.frame_offset();
      const std::vector<uint8_t> bits =
          frame >= 0 && !cw.after_break ? chain_.transmitted(static_cast<uint32_t>(frame), cw.index)
                                        : std::vector<uint8_t>{};
      if (bits.empty()) continue;
      Counts& counts = frames_[cw.fnum];
      for (std::size_t k = 0; k < cw.llrs.size() && k < bits.size(); ++k) count(counts, cw.llrs[k], bits[k]);
      const bool whole = ++codewords_[cw.fnum] == per_frame_;
      if (whole && counts.errors == 0 && counts.zeros * 100 <= counts.llrs && at_ < 0.0) at_ = chain_.channel().time();
    }
  }

  bool found() const { return at_ >= 0.0; }
  double at() const { return at_; }

 private:
  Chain& chain_;
  const uint32_t per_frame_;
  double from_ = 0.0;
  double at_ = -1.0;
  std::size_t seen_ = 0;
  std::map<uint32_t, Counts> frames_;
  std::map<uint32_t, uint32_t> codewords_;
};

}  // namespace

// Cold acquisitions in a row on a clean link, each from a reset in traffic and the retune of
// the programming, against the limit of acceptance 3 from the end of the retune flush. A good
// frame is delivered whole, with every decision right and at most 1 % of its LLRs zero.
int run_fade_end_acquire(uint64_t seed) {
  const auto start = std::chrono::steady_clock::now();
  Score score;
  nsy_cmp::Tally tally;
  ChainSetup setup;
  setup.seed = seed;
  setup.esn0_db = 14.0;
  setup.ppm = 20.0;
  setup.carrier_hz = 20e6;
  overrides(setup);
  constexpr int kAcquisitions = 10;
  const double rs = setup.symbol_rate;
  const double limit = 2.0 * setup.frame_len + 65536.0;
  std::printf("     SP-BPSK 2.5 GBaud, %+.0f ppm, carrier %+.1f MHz, Es/N0 %.1f dB, 2 x %.0f kHz, frame %u, pilots "
              "off, reset tunables, %d acquisitions, first good frame within %.0f symbols of the end of the retune "
              "flush\n",
              setup.ppm, setup.carrier_hz / 1e6, setup.esn0_db, setup.linewidth_hz / 1e3, setup.frame_len,
              kAcquisitions, limit);
  {
    Bench bench(seed, false);
    Chain chain(setup, bench);
    chain.report_every(1u << 30);
    const Vnsy_top& top_ = bench.top();

    bool armed = false;
    unsigned previous_state = 0;
    double flush_end = -1.0;
    unsigned fade_state = 0;
    GoodFrame good(chain);
    chain.set_cycle_hook([&] {
      const unsigned state = PROBE(sup_state);
      if (armed && previous_state == 0 && state != 0) flush_end = chain.channel().time();
      previous_state = state;
      const Fade window = from_port<Fade>(PROBE(fade));
      if (flush_end >= 0.0 && window.active && !window.ended && !fade_state) fade_state = state;
      good.update();
    });

    char text[240];
    long misses = 0;
    for (int run = 0; run < kAcquisitions; ++run) {
      if (run == 0) {
        bench.top().rst_n = 0;
        for (int cycle = 0; cycle < 8; ++cycle) bench.tick();
        bench.top().rst_n = 1;
      } else {
        chain.reset_in_traffic(score);
      }
      armed = false;
      flush_end = -1.0;
      fade_state = 0;
      good.restart(0.0);
      score.check(chain.program(), "APB programming of mode and settings with the retune");
      armed = true;
      const bool flushed = chain.run_until([&] { return flush_end >= 0.0; }, 2000);
      score.check(flushed, "the retune flush ends");
      chain.run_until([&] { return good.found() || chain.channel().time() > flush_end + limit / rs; }, 200000);
      const uint32_t fades = read_reg(chain, NSY_SUP_FADE_COUNT_OFFSET);
      const uint32_t state = read_reg(chain, NSY_SUP_STATE_OFFSET);
      char opened[80] = "";
      if (fade_state) std::snprintf(opened, sizeof(opened), ", the first in effect in state %u", fade_state);
      if (good.found())
        std::snprintf(text, sizeof(text), "acquisition %d: first good frame %.0f symbols after the flush, limit %.0f, "
                      "%u fades opened%s, SUP_STATE 0x%05x",
                      run + 1, (good.at() - flush_end) * rs, limit, fades, opened, state);
      else
        std::snprintf(text, sizeof(text), "acquisition %d: no good frame within %.0f symbols of the flush, %u fades "
                      "opened%s, SUP_STATE 0x%05x",
                      run + 1, limit, fades, opened, state);
      std::printf("     %s\n", text);
      const bool met = good.found() && (good.at() - flush_end) * rs <= limit;
      misses += !met;
      score.check(met, text);
    }
    std::printf("     %ld of %d acquisitions missed the limit\n", misses, kAcquisitions);
    chain.set_cycle_hook(nullptr);
    chain.finish_models(tally);
    score.check(bench.axis_errors() == 0, "AXI4-Stream beats stay stable while stalled");
    score.check(chain.stream_errors() == 0, "AXI4-Stream codeword start, tlast and length");
    score.check(chain.apb_failures() == 0, "every status read completed");
    score.check(bench.assertion_failures() == 0, "bound checker assertions");
    std::printf("     %llu cycles, %.1f s\n", static_cast<unsigned long long>(bench.cycle()), elapsed(start));
  }
  return finish(score, tally);
}

namespace {

// BER bound of a clean link from the implementation loss target, as in run_mode_chain
double loss_bound(const ChainSetup& setup, double loss_db, long llrs) {
  const double esn0 = std::pow(10.0, (setup.esn0_db - loss_db) / 10.0);
  const double q = nsy_env::is_qpsk(setup.mode) ? std::sqrt(esn0) : std::sqrt(2.0 * esn0);
  const double expected = 0.5 * std::erfc(q / std::sqrt(2.0));
  return std::min(1e-2, std::max(3.0 * expected, 10.0 / std::max<long>(llrs, 1)));
}

}  // namespace

// DP-QPSK from cold on a clean link with the reset tunables. Every decision delivered in
// SUP_TRACK must meet the bound of the 1.5 dB loss target, and from the entry to SUP_TRACK
// the lock flags stay set, no slip is counted and the frequency report adds up to the carrier.
int run_settle_dp(uint64_t seed) {
  const auto start = std::chrono::steady_clock::now();
  Score score;
  nsy_cmp::Tally tally;
  ChainSetup setup;
  setup.seed = seed;
  setup.mode = nsy_env::Mode::DpQpsk;
  setup.esn0_db = 25.0;
  setup.carrier_hz = 7e6;
  setup.frame_len = 1039;
  overrides(setup);
  const double rs = setup.symbol_rate;
  const double tolerance = rs / 100.0;
  std::printf("     DP-QPSK 2.5 GBaud from cold, %+.0f ppm, carrier %+.1f MHz, Es/N0 %.1f dB, 2 x %.0f kHz, random "
              "polarization, frame %u, N_cw %u, reset tunables\n",
              setup.ppm, setup.carrier_hz / 1e6, setup.esn0_db, setup.linewidth_hz / 1e3, setup.frame_len, kCodeword);
  {
    Bench bench(seed, false);
    Chain chain(setup, bench);
    chain.report_every(2000);
    bench.top().rst_n = 0;
    for (int cycle = 0; cycle < 8; ++cycle) bench.tick();
    bench.top().rst_n = 1;
    score.check(chain.program(), "APB programming of mode and settings");
    const bool tracking = chain.run_until([&] { return chain.tracking(); }, 80000);
    const uint64_t track_clock = bench.cycle();
    const double track_time = chain.channel().time();
    std::printf("     SUP_TRACK %s at clock %llu\n", tracking ? "reached" : "not reached",
                static_cast<unsigned long long>(track_clock));
    score.check(tracking, "SUP_TRACK reached within 80,000 clocks");

    // status reads every 64 clocks in SUP_TRACK over 40 frames
    const uint32_t slips_at_track = read_reg(chain, NSY_CPE_SLIP_COUNT_OFFSET);
    const uint32_t dispersion_at_track = read_reg(chain, NSY_EQ_STATUS_OFFSET) & NSY_EQ_STATUS_DISPERSION_MASK;
    long reads = 0;
    long unlocked = 0;
    long reports = 0;
    long off = 0;
    double worst = 0.0;
    const double until = track_time + 40.0 * setup.frame_len / rs;
    chain.run_until(
        [&] {
          if (chain.channel().time() >= until) return true;
          const uint32_t state = read_reg(chain, NSY_SUP_STATE_OFFSET);
          if ((state & NSY_SUP_STATE_STATE_MASK) != kSupTrack) return false;
          ++reads;
          unlocked += (state & NSY_SUP_STATE_LOCKS_MASK) != NSY_SUP_STATE_LOCKS_MASK;
          if (state & (NSY_SUP_STATE_FREQ_HELD_MASK | NSY_SUP_STATE_HAND_BUSY_MASK)) return false;
          const uint32_t offset = read_reg(chain, NSY_SUP_SWEEP_OFFSET_OFFSET);
          const uint32_t report = read_reg(chain, NSY_SUP_FREQ_REPORT_OFFSET);
          const double seen = static_cast<int32_t>(offset + report) / 4294967296.0 * nsy_env::kConverterRate;
          ++reports;
          worst = std::max(worst, std::fabs(seen - setup.carrier_hz));
          off += std::fabs(seen - setup.carrier_hz) > tolerance;
          return false;
        },
        200000);
    const uint32_t slips = read_reg(chain, NSY_CPE_SLIP_COUNT_OFFSET);
    const uint32_t dispersion = read_reg(chain, NSY_EQ_STATUS_OFFSET) & NSY_EQ_STATUS_DISPERSION_MASK;

    char text[240];
    std::printf("     SUP_TRACK from clock %llu, EQ_STATUS.DISPERSION 0x%04x a few clocks after the entry, 0x%04x at the "
                "end\n",
                static_cast<unsigned long long>(track_clock), dispersion_at_track, dispersion);
    const long llrs = chain.track_bits() + chain.track_zeros();
    Counts counts;
    counts.llrs = llrs;
    counts.errors = chain.track_errors();
    counts.zeros = chain.track_zeros();
    check_ber(score, counts, loss_bound(setup, 1.5, llrs), 8192, "every decision delivered in SUP_TRACK");
    std::snprintf(text, sizeof(text), "%ld of %ld SUP_STATE reads in SUP_TRACK without all six lock flags", unlocked,
                  reads);
    std::printf("     %s\n", text);
    score.check(reads > 50 && unlocked == 0, text);
    std::snprintf(text, sizeof(text), "CPE_SLIP_COUNT went from %u to %u in SUP_TRACK on a clean link", slips_at_track,
                  slips);
    std::printf("     %s\n", text);
    score.check(slips == slips_at_track, text);
    std::snprintf(text, sizeof(text),
                  "NCO_FREQ plus SUP_SWEEP_OFFSET plus SUP_FREQ_REPORT within %.0f MHz of the carrier in %ld of %ld "
                  "reads with FREQ_HELD and HAND_BUSY clear, worst %.1f MHz",
                  tolerance / 1e6, reports - off, reports, worst / 1e6);
    std::printf("     %s\n", text);
    score.check(reports > 20 && off == 0, text);
    score.check(chain.tracking(), "still in SUP_TRACK");
    common_finish(score, tally, bench, chain, track_time);
    std::printf("     %llu cycles, %.1f s\n", static_cast<unsigned long long>(bench.cycle()), elapsed(start));
  }
  return finish(score, tally);
}

namespace {

// every status register read back to back against its reset column
void check_status_reset(Chain& chain, Score& score, const char* when) {
  long wrong = 0;
  long read = 0;
  for (int index = 0; index < NSY_REG_COUNT; ++index) {
    const nsy_reg_info_t& reg = nsy_reg_table[index];
    if (reg.reg_class != NSY_CLASS_STATUS) continue;
    const uint32_t value = chain.read(reg.offset);
    ++read;
    if (value == reg.reset) continue;
    ++wrong;
    char text[200];
    std::snprintf(text, sizeof(text), "%s: %s reads 0x%08x, reset value 0x%08x", when, reg.name, value, reg.reset);
    score.check(false, text);
  }
  const uint32_t state = chain.read(NSY_SUP_STATE_OFFSET);
  char text[200];
  std::snprintf(text, sizeof(text), "%s: %ld status registers read in the start-up flush, %ld at their reset value",
                when, read, read - wrong);
  std::printf("     %s\n", text);
  score.check(read > 0 && (state & NSY_SUP_STATE_STATE_MASK) == 0, text);
}

}  // namespace

// Status registers after the power-on reset and after a reset in traffic, read in the
// start-up flush, where every source still holds its reset value.
int run_reset_status(uint64_t seed) {
  const auto start = std::chrono::steady_clock::now();
  Score score;
  ChainSetup setup = feature_setup(seed);
  setup.compare_models = false;
  overrides(setup);
  std::printf("     every status register in the start-up flush after the power-on reset, and after a reset in "
              "traffic from SP-BPSK tracking\n");
  {
    Bench bench(seed, false);
    Chain chain(setup, bench);
    chain.report_every(1u << 30);
    bench.top().rst_n = 0;
    for (int cycle = 0; cycle < 8; ++cycle) bench.tick();
    bench.top().rst_n = 1;
    check_status_reset(chain, score, "after the power-on reset");

    score.check(chain.program(), "APB programming of mode and settings");
    const bool locked = chain.run_until([&] { return chain.tracking(); }, 60000);
    score.check(locked, "SUP_TRACK reached before the reset");
    const uint32_t moved[4] = {NSY_AIN_POWER_OFFSET, NSY_DDC_POWER_OFFSET, NSY_POL_LAG_RE_OFFSET,
                               NSY_POL_LAG_IM_OFFSET};
    long zero = 0;
    for (uint32_t offset : moved) zero += read_reg(chain, offset) == 0;
    score.check(zero == 0, "AIN_POWER, DDC_POWER, POL_LAG_RE and POL_LAG_IM nonzero before the reset");
    chain.reset_in_traffic(score);
    check_status_reset(chain, score, "after a reset in traffic");
    score.check(chain.apb_failures() == 0, "every status read completed");
    std::printf("     %llu cycles, %.1f s\n", static_cast<unsigned long long>(bench.cycle()), elapsed(start));
  }
  return score.finish();
}

// A complete loss of 15 us in SUP_TRACK, 4 us after SUP_HOLDOVER is written with 2,000 ticks.
// The write takes effect at the next frame start, inside the loss, so the holdover timer expires
// there and the sequencer restarts with the frame count kept while the signal is still absent.
// The first good frame after the signal returns must come within two frame periods plus 65,536
// symbols (acceptance 3).
int run_fade_end_restart(uint64_t seed) {
  const auto start = std::chrono::steady_clock::now();
  Score score;
  nsy_cmp::Tally tally;
  ChainSetup setup = fade_setup(seed);
  setup.mode = nsy_env::Mode::DpQpsk;
  setup.symbol_rate = 3.6e9;
  setup.carrier_hz = setup.symbol_rate / 16.0;
  setup.esn0_db = 25.0;
  setup.frame_len = 65536;
  setup.ready = 1.0;
  overrides(setup);
  constexpr uint32_t kHoldoverTicks = 2000;
  constexpr double kLead = 4e-6;
  constexpr double kLength = 15e-6;
  const double rs = setup.symbol_rate;
  const double limit = 2.0 * setup.frame_len + 65536.0;
  std::printf("     DP-QPSK 3.6 GBaud, Es/N0 %.1f dB, carrier Rs/16, pilots at %u, frames of %u symbols, N_cw %u, "
              "m_axis_tready high, complete loss of %.0f us from %.0f us after SUP_HOLDOVER is written with %u "
              "ticks, first good frame within %.0f symbols of the return\n",
              setup.esn0_db, setup.pilot_spacing, setup.frame_len, kCodeword, kLength * 1e6, kLead * 1e6,
              kHoldoverTicks, limit);
  {
    Bench bench(seed, false);
    Chain chain(setup, bench);
    chain.report_every(20000);
    acquire(chain, bench, score, 120000, 2);
    const uint32_t fades_before = read_reg(chain, NSY_SUP_FADE_COUNT_OFFSET);
    const uint32_t losses_before = read_reg(chain, NSY_SUP_LOSS_COUNT_OFFSET);
    score.check(bench.apb().write(NSY_SUP_HOLDOVER_OFFSET, kHoldoverTicks), "SUP_HOLDOVER written");
    nsy_env::Channel& channel = chain.channel();
    const double from = channel.time();
    const nsy_env::Fade loss{from + kLead, kLength, kLossDb};
    channel.add_fade(loss);
    const double back = loss.start_s + loss.length_s;

    // restarts inside the loss, and the states after it
    const Vnsy_top& top_ = bench.top();
    bool restarted = false;
    unsigned previous = PROBE(sup_state);
    GoodFrame good(chain);
    good.restart(back);
    chain.set_cycle_hook([&] {
      const unsigned state = PROBE(sup_state);
      const double now = channel.time();
      if (state == 0 && now >= loss.start_s && now < back) restarted = true;
      if (state != previous && now >= loss.start_s)
        std::printf("     state %u at %+.3f us from the return\n", state, (now - back) * 1e6);
      previous = state;
      good.update();
    });
    run_to_time(chain, back);
    chain.run_until([&] { return good.found() || channel.time() > back + limit / rs; }, 400000);
    chain.set_cycle_hook(nullptr);

    char text[240];
    const uint32_t fades = read_reg(chain, NSY_SUP_FADE_COUNT_OFFSET) - fades_before;
    const uint32_t losses = read_reg(chain, NSY_SUP_LOSS_COUNT_OFFSET) - losses_before;
    std::snprintf(text, sizeof(text), "the holdover expiry restarts the sequencer inside the loss (%u restarts by "
                  "loss or expiry in all)", losses);
    std::printf("     %s\n", text);
    score.check(restarted && losses > 0, text);
    if (good.found())
      std::snprintf(text, sizeof(text), "first good frame %.0f symbols after the signal returned, limit %.0f, %u fades "
                    "opened", (good.at() - back) * rs, limit, fades);
    else
      std::snprintf(text, sizeof(text), "no good frame within %.0f symbols of the signal's return, %u fades opened, "
                    "SUP_STATE 0x%05x", limit, fades, read_reg(chain, NSY_SUP_STATE_OFFSET));
    std::printf("     %s\n", text);
    score.check(good.found() && (good.at() - back) * rs <= limit, text);
    common_finish(score, tally, bench, chain, from, loss.start_s, good.found() ? good.at() : channel.time());
    std::printf("     %llu cycles, %.1f s\n", static_cast<unsigned long long>(bench.cycle()), elapsed(start));
  }
  return finish(score, tally);
}
