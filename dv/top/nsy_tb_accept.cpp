#include <algorithm>

namespace {

constexpr double kRecoveryBer = 1e-2;
constexpr double kRecoveryBin = 512.0;
constexpr double kRecoverySpan = 8192.0;

}  // namespace

// acceptance 2, one 10 dB fade at a given Es/N0: accept-fade SEED LENGTH_US ESN0_DB
int run_accept_fade(int argc, char** argv) {
  const auto start = std::chrono::steady_clock::now();
  Score score;
  const uint64_t seed = argc > 2 ? std::strtoull(argv[2], nullptr, 0) : 1;
  const double length = (argc > 3 ? std::atof(argv[3]) : 20.0) * 1e-6;
  ChainSetup setup = fade_setup(seed);
  setup.esn0_db = argc > 4 ? std::atof(argv[4]) : setup.esn0_db;
  setup.compare_models = false;
  if (const char* value = std::getenv("NSY_CHAIN_EQ")) setup.eq = std::strtoul(value, nullptr, 0);
  const double rs = setup.symbol_rate;
  const double pilot = setup.pilots_on ? setup.pilot_spacing : 0.0;
  std::printf("     SP-BPSK 2.5 GBaud, Es/N0 %.2f dB, pilots at %u, one 10 dB fade of %.0f us\n", setup.esn0_db,
              setup.pilot_spacing, length * 1e6);

  Bench bench(seed, false);
  Chain chain(setup, bench);
  chain.report_every(50000);
  acquire(chain, bench, score, 120000, 2);
  const uint32_t eq = chain.read(NSY_EQ_OFFSET);
  std::printf("accept-fade eq 0x%08x dd_lms %u\n", eq, (eq & NSY_EQ_DD_LMS_MASK) >> NSY_EQ_DD_LMS_SHIFT);

  // the fade, then the recovery span and 16,384 symbols after it
  const double from = chain.channel().time();
  const nsy_env::Fade fade{from + 4e-6, length, 10.0};
  chain.channel().add_fade(fade);
  const double fade_end = fade.start_s + fade.length_s;
  const double due = fade_end + (kRecoverySpan + pilot) / rs;
  const double until = due + 16384.0 / rs;
  run_to_time(chain, until + 3e-6);

  // BER in bins of 512 symbols from the end of the fade, a zero LLR as half an error
  const std::size_t bins = static_cast<std::size_t>((until - fade_end) * rs / kRecoveryBin);
  std::vector<Counts> binned(bins);
  Counts after;
  Counts before;
  each_llr(chain, [&](double t, int llr, int bit) {
    if (t >= from && t < fade.start_s) count(before, llr, bit);
    if (t >= due && t < until) count(after, llr, bit);
    if (t < fade_end || t >= until) return;
    const std::size_t bin = static_cast<std::size_t>((t - fade_end) * rs / kRecoveryBin);
    if (bin < bins) count(binned[bin], llr, bit);
  });

  // recovered from the first bin after which no bin with LLRs is above the bound
  long recovered = 0;
  for (std::size_t bin = 0; bin < bins; ++bin)
    if (binned[bin].llrs >= 128 && binned[bin].ber() >= kRecoveryBer) recovered = static_cast<long>(bin) + 1;
  const bool any = std::any_of(binned.begin(), binned.end(), [](const Counts& c) { return c.llrs >= 128; });
  const long recovery = any && recovered < static_cast<long>(bins) ? static_cast<long>(recovered * kRecoveryBin) : -1;
  const long bad = misframed(chain, from);

  std::printf("accept-fade length_us %.1f esn0_db %.2f recovery_symbols %ld ber_after %.3e llrs_after %ld "
              "misframed %ld frame_errors %ld stream_errors %ld ber_before %.3e\n",
              length * 1e6, setup.esn0_db, recovery, after.ber(), after.llrs, bad, chain.frame_errors(),
              chain.stream_errors(), before.ber());
  char text[200];
  std::snprintf(text, sizeof(text), "recovery %ld symbols after the fade, limit %.0f (8,192 plus one pilot interval)",
                recovery, kRecoverySpan + pilot);
  score.check(recovery >= 0 && recovery <= kRecoverySpan + pilot, text);
  check_ber(score, after, kRecoveryBer, 4096, "from 8,192 symbols plus one pilot interval after the fade");
  std::snprintf(text, sizeof(text), "%ld misframed codewords, %ld frame numbering errors", bad, chain.frame_errors());
  score.check(bad == 0 && chain.frame_errors() == 0, text);
  score.check(chain.stream_errors() == 0, "AXI4-Stream codeword start, tlast and length");
  std::printf("     %llu cycles, %.1f s\n", static_cast<unsigned long long>(bench.cycle()), elapsed(start));
  return score.finish();
}
