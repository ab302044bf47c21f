#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <string>
#include <vector>

#include "nsy_channel.h"
#include "nsy_tx.h"

// usage: nsy_accept_channel OUT_PREFIX ESN0_DB SYMBOLS SEED
// writes OUT_PREFIX.codes (int8 XI XQ YI YQ per converter sample) and
// OUT_PREFIX.symbols (int8 transmitted BPSK sign of X, uint8 class, per symbol)
int main(int argc, char** argv) {
  if (argc < 5) {
    std::fprintf(stderr, "usage: %s OUT_PREFIX ESN0_DB SYMBOLS SEED\n", argv[0]);
    return 2;
  }
  const std::string prefix = argv[1];
  const double esn0_db = std::atof(argv[2]);
  const uint64_t symbols = std::strtoull(argv[3], nullptr, 0);
  const uint64_t seed = std::strtoull(argv[4], nullptr, 0);

  // the same transmitter and channel settings as the top-level chain test
  nsy_env::TxConfig tx_config;
  tx_config.mode = nsy_env::Mode::SpBpsk;
  tx_config.frame_len = 1024;
  tx_config.pilots_on = false;
  tx_config.payload_seed = static_cast<uint32_t>(seed) | 1u;
  nsy_env::ChannelConfig channel_config;
  channel_config.symbol_rate = 2.5e9;
  channel_config.clock_ppm = 50.0;
  channel_config.carrier_hz = 2.5e9 / 8.0;
  channel_config.tx_linewidth_hz = 300e3;
  channel_config.lo_linewidth_hz = 300e3;
  channel_config.random_pol = true;
  channel_config.esn0_db = esn0_db;
  channel_config.seed = seed;

  nsy_env::Transmitter tx(tx_config);
  nsy_env::Channel channel(channel_config, tx);
  std::FILE* codes = std::fopen((prefix + ".codes").c_str(), "wb");
  if (!codes) return 1;
  nsy_env::AdcBeat beat;
  std::vector<int8_t> row(nsy_env::kLanes * nsy_env::kSamplesPerBeat);
  while (tx.symbols_sent() < symbols + 64) {
    channel.next_beat(beat);
    for (int s = 0; s < nsy_env::kSamplesPerBeat; ++s)
      for (int lane = 0; lane < nsy_env::kLanes; ++lane) row[s * nsy_env::kLanes + lane] = beat.lane[lane][s];
    std::fwrite(row.data(), 1, row.size(), codes);
  }
  std::fclose(codes);

  std::FILE* out = std::fopen((prefix + ".symbols").c_str(), "wb");
  if (!out) return 1;
  nsy_env::Transmitter again(tx_config);
  for (uint64_t k = 0; k < tx.symbols_sent(); ++k) {
    const nsy_env::TxSymbol sym = again.next();
    const int8_t record[2] = {static_cast<int8_t>(sym.x.real() > 0 ? 1 : -1), static_cast<int8_t>(sym.cls)};
    std::fwrite(record, 1, 2, out);
  }
  std::fclose(out);
  std::printf("%llu symbols, %.6f samples per symbol\n", static_cast<unsigned long long>(tx.symbols_sent()),
              channel.samples_per_symbol());
  return 0;
}
