#include <map>

namespace {

// A good frame has every codeword delivered after the signal's return under the frame number
// that names its transmitted frame (the offset of the first acquisition), at most 1 % of its
// LLRs zero, and fewer than 1 % of its non-zero LLRs wrong. Erasures are not errors. It counts
// from the clock in which the sink takes its last codeword.
constexpr double kGoodFrameBer = 1e-2;
constexpr double kGoodFrameZeros = 1e-2;

// probability that a codeword exceeds the noise bound of wrong LLRs
constexpr double kNoiseTail = 1e-6;

const char* state_title(unsigned state) {
  static const char* const titles[] = {"SUP_IDLE", "SUP_AGC",   "SUP_SWEEP", "SUP_TIMING", "SUP_CMA",
                                       "SUP_CARRIER", "SUP_FRAME", "SUP_TRACK", "SUP_HOLDOVER"};
  return state < 9 ? titles[state] : "unknown";
}

// Wrong non-zero LLRs that a codeword may carry from noise alone: the smallest k for which the
// binomial tail P(errors > k) over N_cw LLRs stays below kNoiseTail, at the bit error
// probability of the Es/N0 less the implementation loss target of the mode.
long noise_bound(const ChainSetup& setup, double loss_db, double* probability) {
  const double esn0 = std::pow(10.0, (setup.esn0_db - loss_db) / 10.0);
  const double q = nsy_env::is_qpsk(setup.mode) ? std::sqrt(esn0) : std::sqrt(2.0 * esn0);
  const double p = 0.5 * std::erfc(q / std::sqrt(2.0));
  *probability = p;
  const long n = setup.codeword_len;
  double term = std::pow(1.0 - p, static_cast<double>(n));
  double tail = 1.0 - term;
  long k = 0;
  while (tail >= kNoiseTail && k < n) {
    term *= static_cast<double>(n - k) / static_cast<double>(k + 1) * p / (1.0 - p);
    tail -= term;
    ++k;
  }
  return k;
}

// the channel time at which the sink took each codeword, and the state changes from the loss on
class ReturnWatch {
 public:
  explicit ReturnWatch(double loss_length) : loss_length_(loss_length) {}

  void clock(Chain& chain) {
    const double now = chain.channel().time();
    while (taken_.size() < chain.delivered().size()) taken_.push_back(now);
    if (back_ < 0.0 && chain.channel().in_fade(now)) back_ = now + loss_length_;
    const unsigned state = chain.sup_state();
    if (state != state_ && back_ >= 0.0)
      std::printf("     %s %+.0f clocks from the return\n", state_title(state), (now - back_) * nsy_env::kClockRate);
    state_ = state;
  }

  double taken(std::size_t k) const { return k < taken_.size() ? taken_[k] : 1e9; }

 private:
  const double loss_length_;
  std::vector<double> taken_;
  unsigned state_ = 0;
  double back_ = -1.0;
};

// NCO_FREQ, SUP_SWEEP_OFFSET and SUP_FREQ_REPORT added up, against the carrier, in cycles per symbol
double carrier_error(Chain& chain) {
  const uint32_t sum = read_reg(chain, NSY_NCO_FREQ_OFFSET) + read_reg(chain, NSY_SUP_SWEEP_OFFSET_OFFSET) +
                       read_reg(chain, NSY_SUP_FREQ_REPORT_OFFSET);
  const double hz = static_cast<int32_t>(sum) / 4294967296.0 * nsy_env::kConverterRate;
  return (hz - chain.setup().carrier_hz) / chain.setup().symbol_rate;
}

// sequencer and carrier estimate once SUP_FRAME is reached after the return
void at_return(Chain& chain, double back) {
  const double limit_s = acquisition_limit(chain.setup()) / chain.setup().symbol_rate;
  const bool framing =
      chain.run_until([&] { return chain.sup_state() >= kSupFrame || chain.channel().time() > back + limit_s; },
                      400000);
  const uint32_t state = read_reg(chain, NSY_SUP_STATE_OFFSET);
  const uint32_t sweep = read_reg(chain, NSY_SUP_SWEEP_OFFSET_OFFSET);
  std::printf("     %.0f clocks after the return: SUP_STATE 0x%05x, SUP_SWEEP_OFFSET 0x%08x, NCO_FREQ + "
              "SUP_SWEEP_OFFSET + SUP_FREQ_REPORT %+.4f cycles per symbol from the carrier%s\n",
              (chain.channel().time() - back) * nsy_env::kClockRate, state, sweep, carrier_error(chain),
              framing && (state & NSY_SUP_STATE_STATE_MASK) >= kSupFrame ? "" : ", SUP_FRAME not reached");
}

struct StreamFit {
  unsigned source = 0;
  int late = 0;
  unsigned turns = 0;
  long wrong = -1;
  long decided = 0;
};

// the transmitted stream, delay and rotation that explain the LLRs of one output stream of a
// codeword best, over delays of -4 to 4 symbols within the frame; at a delay of d symbols late,
// payload symbol p of the output carries transmitted payload symbol p - d
StreamFit fit_stream(const Chain& chain, const Delivered& cw, uint32_t frame, unsigned stream) {
  const ChainSetup& setup = chain.setup();
  const bool qpsk = nsy_env::is_qpsk(setup.mode);
  const unsigned rails = qpsk ? 2u : 1u;
  const unsigned per_symbol = nsy_env::bits_per_symbol_time(setup.mode);
  const std::vector<uint8_t>& bits = chain.tx().frame_bits(frame);
  const long symbols = static_cast<long>(bits.size() / per_symbol);
  const long first_bit = static_cast<long>(cw.index) * setup.codeword_len;
  StreamFit best;
  for (unsigned source = 0; source < 2; ++source)
    for (int late = -4; late <= 4; ++late)
      for (unsigned turns = 0; turns < (qpsk ? 4u : 2u); ++turns) {
        long wrong = 0;
        long decided = 0;
        for (long k = 0; k + static_cast<long>(rails) <= static_cast<long>(cw.llrs.size()); k += rails) {
          const long bit = first_bit + k;
          if ((bit % per_symbol) / rails != stream) continue;
          const long sent = bit / per_symbol - late;
          if (sent < 0 || sent >= symbols) continue;
          const int re = cw.llrs[k];
          const int im = qpsk ? cw.llrs[k + 1] : 0;
          // undo the rotation: turned LLR pairs as resolve_model takes them
          const int values[4][2] = {{re, im}, {-im, re}, {-re, -im}, {im, -re}};
          const int* turned = values[qpsk ? turns : 2 * turns];
          for (unsigned rail = 0; rail < rails; ++rail) {
            if (turned[rail] == 0) continue;
            ++decided;
            wrong += (turned[rail] < 0) != (bits[sent * per_symbol + source * rails + rail] != 0);
          }
        }
        if (decided > 0 && (best.wrong < 0 || wrong < best.wrong)) best = {source, late, turns, wrong, decided};
      }
  return best;
}

void print_fit(const char* output, const StreamFit& fit, bool qpsk) {
  if (fit.wrong < 0) {
    std::printf("     output stream %s: no decided LLR\n", output);
    return;
  }
  std::printf("     output stream %s fits transmitted stream %c %d symbols %s, turned by %u quarter turns: %ld of %ld "
              "wrong\n",
              output, fit.source ? 'Y' : 'X', std::abs(fit.late), fit.late >= 0 ? "late" : "early",
              qpsk ? fit.turns : 2 * fit.turns, fit.wrong, fit.decided);
}

// peak tap of each branch of the snapshot
void print_tap_peaks(Chain& chain, Bench& bench) {
  TapSet taps{};
  if (!snapshot_taps(chain, bench, taps)) std::printf("     tap snapshot words out of range\n");
  const char* names[4] = {"hxx", "hxy", "hyx", "hyy"};
  std::printf("     tap snapshot peaks:");
  for (unsigned branch = 0; branch < 4; ++branch) {
    unsigned peak = 0;
    double largest = -1.0;
    for (unsigned tap = 0; tap < 7; ++tap) {
      const TapValue& value = taps[branch * 7 + tap];
      const double magnitude = std::hypot(static_cast<double>(value.re), static_cast<double>(value.im));
      if (magnitude > largest) {
        largest = magnitude;
        peak = tap;
      }
    }
    std::printf(" %s tap %u (%.3f)", names[branch], peak, largest / kTapUnity);
  }
  std::printf("\n");
}

// Each stream of every codeword taken in SUP_TRACK after the reacquisition against the bits
// that stream must carry, and the first good frame against the limit of acceptance 3.
void review_return(Chain& chain, Bench& bench, Score& score, const ReturnWatch& watch, double back, double relock,
                   double loss_db) {
  const ChainSetup& setup = chain.setup();
  const bool qpsk = nsy_env::is_qpsk(setup.mode);
  const uint32_t per_frame = chain.tx().codewords_per_frame(setup.codeword_len);
  const std::vector<Delivered>& delivered = chain.delivered();
  double probability = 0.0;
  const long bound = noise_bound(setup, loss_db, &probability);
  char text[240];

  const uint32_t state = read_reg(chain, NSY_SUP_STATE_OFFSET);
  const uint32_t fsy = read_reg(chain, NSY_FSY_STATUS_OFFSET);
  std::printf("     at the end: SUP_STATE 0x%05x, FSY_STATUS 0x%02x, FSY_STATUS.DEGENERATE rose %llu times, %llu runs "
              "of Y row reloads\n",
              state, fsy, static_cast<unsigned long long>(chain.degenerate_rises()),
              static_cast<unsigned long long>(chain.reload_runs()));
  if (nsy_env::is_dual(setup.mode)) print_tap_peaks(chain, bench);

  long scored = 0;
  long bad = 0;
  long unscored = 0;
  long worst = 0;
  for (std::size_t k = 0; k < delivered.size(); ++k) {
    const Delivered& cw = delivered[k];
    if (!cw.tracking || watch.taken(k) < relock) continue;
    const long frame = static_cast<long>(cw.fnum) + chain.frame_offset();
    const std::vector<uint8_t> bits = frame >= 0 && !cw.after_break && chain.aligned()
                                          ? chain.transmitted(static_cast<uint32_t>(frame), cw.index)
                                          : std::vector<uint8_t>{};
    if (bits.empty()) {
      ++unscored;
      continue;
    }
    ++scored;
    long wrong[2] = {0, 0};
    long decided[2] = {0, 0};
    const unsigned per_symbol = nsy_env::bits_per_symbol_time(setup.mode);
    const unsigned rails = qpsk ? 2u : 1u;
    for (std::size_t i = 0; i < cw.llrs.size() && i < bits.size(); ++i) {
      if (cw.llrs[i] == 0) continue;
      const unsigned stream = ((cw.index * setup.codeword_len + i) % per_symbol) / rails;
      ++decided[stream];
      wrong[stream] += (cw.llrs[i] < 0) != (bits[i] != 0);
    }
    worst = std::max(worst, wrong[0] + wrong[1]);
    if (wrong[0] + wrong[1] <= bound) continue;
    if (bad++ < 3) {
      std::printf("     frame %u codeword %u, %.0f clocks after the return: stream X %ld of %ld and stream Y %ld of %ld "
                  "non-zero LLRs wrong\n",
                  cw.fnum, cw.index, (watch.taken(k) - back) * nsy_env::kClockRate, wrong[0], decided[0], wrong[1],
                  decided[1]);
      if (bad == 1) {
        print_fit("X", fit_stream(chain, cw, static_cast<uint32_t>(frame), 0), qpsk);
        print_fit("Y", fit_stream(chain, cw, static_cast<uint32_t>(frame), 1), qpsk);
      }
    }
  }
  std::snprintf(text, sizeof(text),
                "%ld of %ld codewords taken in SUP_TRACK after the reacquisition carry more than %ld wrong non-zero "
                "LLRs (bit error probability %.1e), worst %ld, %ld not scored",
                bad, scored, bound, probability, worst, unscored);
  std::printf("     %s\n", text);
  score.check(scored >= 2 * static_cast<long>(per_frame) && bad == 0 && unscored == 0, text);

  // frames whose codewords were all taken after the return
  const double limit = acquisition_limit(setup);
  std::map<uint32_t, Counts> frames;
  std::map<uint32_t, uint32_t> codewords;
  double good_at = -1.0;
  uint32_t good = 0;
  for (std::size_t k = 0; k < delivered.size() && good_at < 0.0; ++k) {
    const Delivered& cw = delivered[k];
    if (watch.taken(k) < back) continue;
    const long frame = static_cast<long>(cw.fnum) + chain.frame_offset();
    const std::vector<uint8_t> bits = frame >= 0 && !cw.after_break && chain.aligned()
                                          ? chain.transmitted(static_cast<uint32_t>(frame), cw.index)
                                          : std::vector<uint8_t>{};
    if (bits.empty() || cw.index != codewords[cw.fnum]) {
      codewords[cw.fnum] = per_frame + 1;
      continue;
    }
    Counts& counts = frames[cw.fnum];
    for (std::size_t i = 0; i < cw.llrs.size() && i < bits.size(); ++i) count(counts, cw.llrs[i], bits[i]);
    if (++codewords[cw.fnum] != per_frame) continue;
    const long decided = counts.llrs - counts.zeros;
    if (decided > 0 && counts.zeros <= kGoodFrameZeros * counts.llrs && counts.errors < kGoodFrameBer * decided) {
      good_at = watch.taken(k);
      good = cw.fnum;
    }
  }
  const double end = chain.channel().time();
  if (good_at >= 0.0)
    std::snprintf(text, sizeof(text), "first good frame (frame %u) %.0f symbols after the signal returned, limit %.0f",
                  good, (good_at - back) * setup.symbol_rate, limit);
  else
    std::snprintf(text, sizeof(text), "no good frame in the %.0f symbols after the signal returned, limit %.0f",
                  (end - back) * setup.symbol_rate, limit);
  std::printf("     %s\n", text);
  score.check(good_at >= 0.0 && (good_at - back) * setup.symbol_rate <= limit, text);
}

// a complete loss of 50 us in SUP_TRACK with SUP_HOLDOVER.MAX at 20,000 and the reset step
// timeouts, so that the holdover expires inside the loss and the sequence restarts on noise
int run_return(const std::vector<uint64_t>& seeds, const ChainSetup& base, double angle, double loss_db) {
  Score score;
  nsy_cmp::Tally tally;
  for (uint64_t seed : seeds) {
    Outage outage;
    outage.setup = base;
    outage.setup.set_pol = true;
    outage.setup.pol_matrix = unitary_state(angle);
    outage.length_s = 50e-6;
    outage.holdover_ticks = 20000;
    outage.after_return_s = (acquisition_limit(base) + 2.0 * base.frame_len) / base.symbol_rate;
    // A stream may stay erased in SUP_TRACK until it is resolved, so the stream scores of
    // review_return take the place of the BER check, which counts erasures.
    outage.relock_ber = false;
    ReturnWatch watch(outage.length_s);
    outage.each_clock = [&](Chain& chain) { watch.clock(chain); };
    outage.returned = at_return;
    outage.review = [&](Chain& chain, Bench& bench, Score& result, double back, double relock) {
      review_return(chain, bench, result, watch, back, relock, loss_db);
    };
    std::printf("     seed %llu, unitary state of %.3f rad, carrier %+.2f MHz, %+.0f ppm\n",
                static_cast<unsigned long long>(seed), angle, base.carrier_hz / 1e6, base.ppm);
    outage_case(seed, outage, score, tally);
  }
  return finish(score, tally);
}

}  // namespace

// DP-BPSK at 3.6 GBaud, where the rows of nsy_eq can come back from the restart three symbols apart
int run_return_dp_pair(const std::vector<uint64_t>& seeds) {
  ChainSetup setup;
  setup.mode = nsy_env::Mode::DpBpsk;
  setup.symbol_rate = 3.6e9;
  setup.ppm = -50.0;
  setup.carrier_hz = 32.6e6;
  setup.esn0_db = 12.0;
  setup.frame_len = 1151;
  setup.codeword_len = 256;
  return run_return(seeds, setup, 0.803, 1.0);
}

// DP-QPSK at 2.5 GBaud, where the sweep of the restart can end on noise
int run_return_false_lock(const std::vector<uint64_t>& seeds) {
  ChainSetup setup;
  setup.mode = nsy_env::Mode::DpQpsk;
  setup.symbol_rate = 2.5e9;
  setup.ppm = -50.0;
  setup.carrier_hz = 10.65e6;
  setup.esn0_db = 16.0;
  setup.frame_len = 1654;
  setup.codeword_len = 256;
  return run_return(seeds, setup, 1.287, 1.5);
}
