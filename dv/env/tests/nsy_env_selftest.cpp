#include <algorithm>
#include <cmath>
#include <complex>
#include <cstdio>
#include <functional>
#include <string>
#include <vector>

#include "nsy_channel.h"
#include "nsy_tx.h"

using namespace nsy_env;
using cplx = std::complex<double>;

namespace {

int passed = 0;
int failed = 0;

void check(bool ok, const std::string& name, const char* fmt = "", double a = 0.0, double b = 0.0) {
  char detail[160];
  std::snprintf(detail, sizeof(detail), fmt, a, b);
  std::printf("%s %s %s\n", ok ? "PASS" : "FAIL", name.c_str(), detail);
  (ok ? passed : failed)++;
}

double db(double x) { return 10.0 * std::log10(x); }

// reference pilot sequence with one array element per stage
std::vector<int> prbs15_reference(uint16_t seed, int count) {
  int stage[16];
  for (int i = 1; i <= 15; ++i) stage[i] = (seed >> (i - 1)) & 1;
  std::vector<int> out;
  for (int n = 0; n < count; ++n) {
    out.push_back(stage[15]);
    int feedback = stage[15] ^ stage[14];
    for (int i = 15; i > 1; --i) stage[i] = stage[i - 1];
    stage[1] = feedback;
  }
  return out;
}

struct Capture {
  std::vector<RxSample> samples;
  std::vector<TxSymbol> symbols;
  double tx_rate;
};

Capture run(const TxConfig& tx_cfg, const ChannelConfig& ch_cfg, size_t beats) {
  Transmitter tx(tx_cfg);
  Channel channel(ch_cfg, tx);
  Capture cap;
  cap.samples.resize(beats * kSamplesPerBeat);
  AdcBeat beat;
  for (size_t b = 0; b < beats; ++b) channel.next_beat(beat, &cap.samples[b * kSamplesPerBeat]);
  cap.tx_rate = ch_cfg.symbol_rate * (1.0 + ch_cfg.clock_ppm * 1e-6);
  Transmitter again(tx_cfg);
  for (uint64_t k = 0; k < tx.symbols_sent(); ++k) cap.symbols.push_back(again.next());
  return cap;
}

// continuous matched filter, evaluated at the centre of symbol k
cplx matched(const Capture& cap, int pol, double start_symbol, int64_t k, double rolloff, bool noisy) {
  double sps = kConverterRate / cap.tx_rate;
  double centre = (static_cast<double>(k) - start_symbol) * sps;
  int64_t lo = static_cast<int64_t>(std::floor(centre - 16.0 * sps));
  int64_t hi = static_cast<int64_t>(std::ceil(centre + 16.0 * sps));
  cplx acc = 0.0;
  for (int64_t n = std::max<int64_t>(lo, 0); n <= hi && n < static_cast<int64_t>(cap.samples.size()); ++n) {
    const RxSample& s = cap.samples[static_cast<size_t>(n)];
    acc += rrc((static_cast<double>(n) - centre) / sps, rolloff) * (noisy ? s.noisy[pol] : s.clean[pol]);
  }
  return acc / sps;
}

void test_frame_format() {
  TxConfig cfg;
  cfg.mode = Mode::DpQpsk;
  cfg.frame_len = 1027;
  cfg.pilots_on = true;
  cfg.pilot_spacing = 16;
  Transmitter tx(cfg);
  std::vector<TxSymbol> syms;
  for (uint32_t k = 0; k < 2 * cfg.frame_len; ++k) syms.push_back(tx.next());

  bool preamble_ok = true;
  double h = std::sqrt(0.5);
  for (int k = 0; k < 64; ++k) {
    double ax = ((kPatternA >> k) & 1) ? -h : h;
    double ay = ((kPatternB >> k) & 1) ? -h : h;
    const TxSymbol& s = syms[k];
    preamble_ok &= s.cls == SymClass::Preamble && std::abs(s.x - cplx(ax, ax)) < 1e-12 &&
                   std::abs(s.y - cplx(ay, ay)) < 1e-12;
  }
  check(preamble_ok, "preamble bits on the diagonal, A on X and B on Y");

  std::vector<int> ref_x = prbs15_reference(kPrbsSeedX, 100);
  std::vector<int> ref_y = prbs15_reference(kPrbsSeedY, 100);
  bool pilots_ok = true;
  int pilot_count = 0;
  for (int frame = 0; frame < 2; ++frame) {
    int n = 0;
    for (uint32_t pos = 64; pos < cfg.frame_len; ++pos) {
      const TxSymbol& s = syms[frame * cfg.frame_len + pos];
      bool want = (pos - 64) % 16 == 0;
      if (want != (s.cls == SymClass::Pilot)) pilots_ok = false;
      if (!want) continue;
      double ax = ref_x[n] ? -h : h;
      double ay = ref_y[n] ? -h : h;
      pilots_ok &= std::abs(s.x - cplx(ax, ax)) < 1e-12 && std::abs(s.y - cplx(ay, ay)) < 1e-12;
      ++n;
    }
    pilot_count = n;
  }
  check(pilots_ok && pilot_count == 61, "pilot positions and PRBS-15 restart per frame", "pilots %.0f", pilot_count);

  int period = 0;
  Prbs15 prbs(kPrbsSeedX);
  do {
    prbs.next();
    ++period;
  } while (prbs.state() != kPrbsSeedX && period < 40000);
  check(period == 32767, "PRBS-15 period", "%.0f", period);

  const std::vector<uint8_t>& bits = tx.frame_bits(0);
  bool payload_ok = bits.size() == static_cast<size_t>(payload_symbols(1027, true, 16)) * 4;
  size_t b = 0;
  for (uint32_t pos = 0; pos < cfg.frame_len && payload_ok; ++pos) {
    const TxSymbol& s = syms[pos];
    if (s.cls != SymClass::Payload) continue;
    cplx want_x(bits[b] ? -h : h, bits[b + 1] ? -h : h);
    cplx want_y(bits[b + 2] ? -h : h, bits[b + 3] ? -h : h);
    payload_ok &= std::abs(s.x - want_x) < 1e-12 && std::abs(s.y - want_y) < 1e-12;
    b += 4;
  }
  check(payload_ok, "payload bit order X I, X Q, Y I, Y Q", "bits %.0f", bits.size());

  // 3,608 payload bits in codewords of 1,024 leave 536 over
  const uint32_t count = tx.codewords_per_frame(1024);
  bool cut_ok = count == 3 && tx.leftover_bits(1024) == 536;
  for (uint32_t c = 0; c < count && cut_ok; ++c) {
    const std::vector<uint8_t> word = tx.codeword_bits(0, 1024, c);
    cut_ok = std::equal(word.begin(), word.end(), bits.begin() + 1024 * c);
  }
  check(cut_ok, "codewords cut from the first payload bit", "%.0f codewords", count);
}

void test_esn0() {
  TxConfig tx_cfg;
  tx_cfg.mode = Mode::SpQpsk;
  tx_cfg.pilots_on = false;
  ChannelConfig ch;
  ch.symbol_rate = 450e6;
  ch.esn0_db = 12.0;
  ch.rms_lsb = 24.0;
  ch.seed = 7;
  Capture cap = run(tx_cfg, ch, 20000);

  double noise = 0.0;
  for (const RxSample& s : cap.samples) noise += std::norm(s.noisy[0] - s.clean[0]);
  noise /= static_cast<double>(cap.samples.size());
  double esn0_samples = db(16.0 / noise);
  check(std::fabs(esn0_samples - 12.0) < 0.1, "Es/N0 from noisy minus noiseless samples", "%.3f dB, set %.1f dB",
        esn0_samples, 12.0);

  double err = 0.0;
  double sig = 0.0;
  int count = 0;
  for (int64_t k = 100; k < 19000; ++k) {
    cplx y = matched(cap, 0, 0.0, k, 0.25, true);
    err += std::norm(y - cap.symbols[static_cast<size_t>(k)].x);
    sig += std::norm(cap.symbols[static_cast<size_t>(k)].x);
    ++count;
  }
  double esn0_mf = db(sig / err);
  check(std::fabs(esn0_mf - 12.0) < 0.15, "Es/N0 after matched filter at symbol centres", "%.3f dB, set %.1f dB",
        esn0_mf, 12.0);

  double lane_power = 0.0;
  for (const RxSample& s : cap.samples)
    for (int lane = 0; lane < kLanes; ++lane) lane_power += static_cast<double>(s.code[lane]) * s.code[lane];
  double rms = std::sqrt(lane_power / static_cast<double>(cap.samples.size() * kLanes));
  check(std::fabs(rms / 24.0 - 1.0) < 0.05, "converter RMS level over four lanes", "%.2f LSB, set %.1f", rms, 24.0);
}

double isi_db(const Capture& cap, double start_symbol, int64_t first, int64_t last) {
  double err = 0.0;
  double sig = 0.0;
  for (int64_t k = first; k < last; ++k) {
    cplx y = matched(cap, 0, start_symbol, k, 0.25, false);
    err += std::norm(y - cap.symbols[static_cast<size_t>(k)].x);
    sig += std::norm(cap.symbols[static_cast<size_t>(k)].x);
  }
  return db(err / sig);
}

void test_rrc() {
  TxConfig tx_cfg;
  tx_cfg.mode = Mode::SpQpsk;
  tx_cfg.pilots_on = false;
  ChannelConfig ch;
  ch.symbol_rate = 450e6;
  Capture cap = run(tx_cfg, ch, 1000);
  double isi = isi_db(cap, 0.0, 40, 900);
  check(isi < -40.0, "zero ISI after matched filter, 16 samples per symbol", "%.1f dB", isi);

  ch.symbol_rate = 2.5e9;
  ch.start_symbol = 0.37;
  cap = run(tx_cfg, ch, 1000);
  isi = isi_db(cap, 0.37, 40, 5000);
  check(isi < -40.0, "zero ISI after matched filter, 2.88 samples per symbol", "%.1f dB", isi);

  double energy = 0.0;
  for (int i = -64000; i <= 64000; ++i) energy += std::pow(rrc(i / 4000.0, 0.25), 2) / 4000.0;
  check(std::fabs(energy - 1.0) < 1e-3, "pulse energy per symbol", "%.5f", energy);
}

void test_carrier() {
  TxConfig tx_cfg;
  tx_cfg.mode = Mode::SpBpsk;
  tx_cfg.pilots_on = false;
  ChannelConfig ch;
  ch.symbol_rate = 450e6;
  ch.carrier_hz = 3e6;
  Capture cap = run(tx_cfg, ch, 8000);

  // squaring strips BPSK, the phase step per symbol is twice the offset
  double rs = 450e6;
  cplx acc = 0.0;
  cplx prev = 0.0;
  for (int64_t k = 40; k < 7900; ++k) {
    cplx y = matched(cap, 0, 0.0, k, 0.25, false);
    cplx sq = y * y;
    if (k > 40) acc += sq * std::conj(prev);
    prev = sq;
  }
  double est = std::arg(acc) / (2.0 * 2.0 * M_PI) * rs;
  check(std::fabs(est / 3e6 - 1.0) < 1e-3, "carrier offset from phase slope", "%.1f Hz, set %.0f Hz", est, 3e6);

  // ramp through zero, fitted as a line in blocks of 256 symbols
  ch.carrier_hz = -2e6;
  ch.doppler_hz_per_s = 1e11;
  cap = run(tx_cfg, ch, 20000);
  std::vector<double> times;
  std::vector<double> freqs;
  const int block = 256;
  for (int64_t start = 40; start + block < 19900; start += block) {
    cplx sum = 0.0;
    cplx last = 0.0;
    for (int64_t k = start; k < start + block; ++k) {
      cplx y = matched(cap, 0, 0.0, k, 0.25, false);
      cplx sq = y * y;
      if (k > start) sum += sq * std::conj(last);
      last = sq;
    }
    times.push_back((start + block / 2.0) / rs);
    freqs.push_back(std::arg(sum) / (4.0 * M_PI) * rs);
  }
  double n = static_cast<double>(times.size());
  double st = 0, sf = 0, stt = 0, stf = 0;
  for (size_t i = 0; i < times.size(); ++i) {
    st += times[i];
    sf += freqs[i];
    stt += times[i] * times[i];
    stf += times[i] * freqs[i];
  }
  double slope = (n * stf - st * sf) / (n * stt - st * st);
  double intercept = (sf - slope * st) / n;
  check(std::fabs(slope / 1e11 - 1.0) < 0.01, "Doppler ramp from frequency slope", "%.4g Hz/s, set %.4g Hz/s", slope,
        1e11);
  check(std::fabs(intercept + 2e6) < 2e4, "Doppler start frequency", "%.1f Hz, set %.0f Hz", intercept, -2e6);
}

void test_clock() {
  TxConfig tx_cfg;
  tx_cfg.mode = Mode::SpQpsk;
  tx_cfg.pilots_on = false;
  ChannelConfig ch;
  ch.symbol_rate = 450e6;
  ch.clock_ppm = 80.0;
  const size_t beats = 65536;
  Transmitter tx(tx_cfg);
  Channel channel(ch, tx);
  AdcBeat beat;
  std::vector<RxSample> samples(kSamplesPerBeat);

  // squared envelope line at the symbol rate, demodulated at the nominal rate
  const size_t block = 4096;
  std::vector<cplx> lines;
  cplx line = 0.0;
  size_t n = 0;
  for (size_t b = 0; b < beats; ++b) {
    channel.next_beat(beat, samples.data());
    for (const RxSample& s : samples) {
      line += std::norm(s.clean[0]) * std::polar(1.0, -2.0 * M_PI * static_cast<double>(n % 16) / 16.0);
      if (++n % block == 0) {
        lines.push_back(line);
        line = 0.0;
      }
    }
  }

  double total_time = static_cast<double>(beats * kSamplesPerBeat) / kConverterRate;
  double expected = total_time * 450e6 * (1.0 + 80e-6) + 16.0;
  double sent = static_cast<double>(tx.symbols_sent());
  check(std::fabs(sent - expected) <= 1.0, "symbol count over 2^20 samples", "%.0f sent, %.1f expected", sent,
        expected);

  double phase = 0.0;
  double prev = std::arg(lines[0]);
  std::vector<double> unwrapped = {prev};
  for (size_t i = 1; i < lines.size(); ++i) {
    double a = std::arg(lines[i]);
    double d = std::remainder(a - prev, 2.0 * M_PI);
    phase += d;
    unwrapped.push_back(unwrapped[0] + phase);
    prev = a;
  }
  double m = static_cast<double>(unwrapped.size());
  double sx = 0, sy = 0, sxx = 0, sxy = 0;
  for (size_t i = 0; i < unwrapped.size(); ++i) {
    double t = static_cast<double>(i * block) / kConverterRate;
    sx += t;
    sy += unwrapped[i];
    sxx += t * t;
    sxy += t * unwrapped[i];
  }
  double slope = (m * sxy - sx * sy) / (m * sxx - sx * sx);
  double ppm = slope / (2.0 * M_PI * 450e6) * 1e6;
  check(std::fabs(ppm - 80.0) < 2.0, "clock offset from symbol-rate line", "%.2f ppm, set %.0f ppm", ppm, 80.0);
}

void test_phase_noise() {
  TxConfig tx_cfg;
  tx_cfg.mode = Mode::SpQpsk;
  ChannelConfig ch;
  ch.symbol_rate = 900e6;
  ch.seed = 3;
  Capture ref = run(tx_cfg, ch, 8192);
  ch.tx_linewidth_hz = 200e3;
  ch.lo_linewidth_hz = 100e3;
  Capture pn = run(tx_cfg, ch, 8192);

  std::vector<double> phase;
  double acc = 0.0;
  double prev = 0.0;
  for (size_t i = 0; i < ref.samples.size(); ++i) {
    if (std::abs(ref.samples[i].clean[0]) < 1e-3) continue;
    double a = std::arg(pn.samples[i].clean[0] / ref.samples[i].clean[0]);
    if (!phase.empty()) acc += std::remainder(a - prev, 2.0 * M_PI);
    phase.push_back(acc);
    prev = a;
  }
  const size_t lag = 64;
  double var = 0.0;
  size_t count = 0;
  for (size_t i = 0; i + lag < phase.size(); i += lag) {
    double d = phase[i + lag] - phase[i];
    var += d * d;
    ++count;
  }
  var /= static_cast<double>(count);
  double expected = 2.0 * M_PI * 300e3 * static_cast<double>(lag) / kConverterRate;
  check(std::fabs(var / expected - 1.0) < 0.12, "Wiener phase variance over 64 samples", "%.4g rad^2, expect %.4g",
        var, expected);
}

void test_polarization_and_fade() {
  TxConfig tx_cfg;
  tx_cfg.mode = Mode::DpQpsk;
  ChannelConfig ch;
  ch.symbol_rate = 2.5e9;
  ch.seed = 11;
  Capture ref = run(tx_cfg, ch, 4096);
  ch.random_pol = true;
  ch.pol_rate = 2e6;
  Capture pol = run(tx_cfg, ch, 4096);

  double worst = 0.0;
  double first_split = 0.0;
  double last_split = 0.0;
  for (size_t i = 0; i < ref.samples.size(); ++i) {
    double p_ref = std::norm(ref.samples[i].clean[0]) + std::norm(ref.samples[i].clean[1]);
    double p_pol = std::norm(pol.samples[i].clean[0]) + std::norm(pol.samples[i].clean[1]);
    worst = std::max(worst, std::fabs(p_ref - p_pol));
  }
  // the X input leaks into Y by an amount that turns with time
  TxConfig sp = tx_cfg;
  sp.mode = Mode::SpBpsk;
  Capture single = run(sp, ch, 4096);
  auto split = [&](size_t from) {
    double px = 0.0;
    double py = 0.0;
    for (size_t i = from; i < from + 4096; ++i) {
      px += std::norm(single.samples[i].clean[0]);
      py += std::norm(single.samples[i].clean[1]);
    }
    return py / (px + py);
  };
  first_split = split(0);
  last_split = split(single.samples.size() - 4096);
  check(worst < 1e-9, "Jones matrix keeps total power", "%.2g", worst);
  check(std::fabs(first_split - last_split) > 0.01 && first_split > 0.0 && first_split < 1.0,
        "polarization state rotates", "Y share %.3f then %.3f", first_split, last_split);

  ch.random_pol = false;
  ch.pol_rate = 0.0;
  ch.fades = {{2e-6, 3e-6, 10.0}};
  ch.esn0_db = 20.0;
  Capture faded = run(tx_cfg, ch, 4096);
  bool ratio_ok = true;
  bool noise_kept = true;
  double noise_in = 0.0;
  size_t count_in = 0;
  for (size_t i = 0; i < faded.samples.size(); ++i) {
    double t = static_cast<double>(i) / kConverterRate;
    bool inside = t >= 2e-6 && t < 5e-6;
    double want = inside ? std::pow(10.0, -0.5) : 1.0;
    cplx r = ref.samples[i].clean[0];
    if (std::abs(r) > 1e-3) ratio_ok &= std::abs(faded.samples[i].clean[0] / r - want) < 1e-9;
    if (inside) {
      noise_in += std::norm(faded.samples[i].noisy[0] - faded.samples[i].clean[0]);
      ++count_in;
    }
  }
  double expect_noise = kConverterRate / 2.5e9 / 100.0;
  noise_kept = std::fabs(noise_in / static_cast<double>(count_in) / expect_noise - 1.0) < 0.05;
  check(ratio_ok, "fade depth 10 dB on the signal inside the window only");
  check(noise_kept, "noise level unchanged inside the fade", "%.4g, expect %.4g",
        noise_in / static_cast<double>(count_in), expect_noise);
}

void test_packing() {
  AdcBeat beat;
  Random rng(5);
  for (int lane = 0; lane < kLanes; ++lane)
    for (int s = 0; s < kSamplesPerBeat; ++s) beat.lane[lane][s] = static_cast<int8_t>(rng.next() & 0xff);
  uint32_t words[kAdcWords];
  Channel::pack(beat, words);
  bool ok = true;
  for (int bit = 0; bit < 512; ++bit) {
    int lane = bit / 128;
    int s = (bit % 128) / 8;
    int want = (static_cast<uint8_t>(beat.lane[lane][s]) >> (bit % 8)) & 1;
    ok &= static_cast<int>((words[bit / 32] >> (bit % 32)) & 1) == want;
  }
  check(ok, "converter word packing, lane L sample s at bit 128L + 8s");

  TxConfig tx_cfg;
  ChannelConfig ch;
  ch.seed = 99;
  ch.random_pol = true;
  ch.carrier_hz = 1e8;
  ch.tx_linewidth_hz = 1e5;
  ch.esn0_db = 8.0;
  Capture a = run(tx_cfg, ch, 512);
  Capture b = run(tx_cfg, ch, 512);
  bool same = true;
  for (size_t i = 0; i < a.samples.size(); ++i)
    for (int lane = 0; lane < kLanes; ++lane) same &= a.samples[i].code[lane] == b.samples[i].code[lane];
  check(same, "same seed gives the same converter words");

  // fade windows and the symbol window seen by the pulse shaper
  ChannelConfig faded;
  faded.fades = {{1e-6, 0.5e-6, 6.0}};
  Transmitter tx(tx_cfg);
  Channel channel(faded, tx);
  const int beats = static_cast<int>(1.2e-6 * kClockRate);
  for (int b = 0; b < beats; ++b) channel.next_beat(beat);
  const double now = static_cast<double>(channel.samples()) / kConverterRate;
  const uint64_t current = static_cast<uint64_t>(now * faded.symbol_rate);
  const TxSymbol* sym = channel.symbol(current);
  check(channel.in_fade(now) && !channel.in_fade(0.9e-6) && !channel.in_fade(1.6e-6) && sym && sym->index == current,
        "fade window by time and symbol lookup at the current sample");
}

void test_phase_jump_and_fixed_pol() {
  TxConfig tx_cfg;
  tx_cfg.mode = Mode::DpQpsk;
  ChannelConfig ch;
  ch.carrier_hz = 2e8;
  ch.tx_linewidth_hz = 1e5;
  Capture plain = run(tx_cfg, ch, 400);
  ChannelConfig jumped = ch;
  const double at = 200.0 * kSamplesPerBeat / kConverterRate;
  jumped.phase_jumps = {{at, M_PI / 2.0}};
  Capture jump = run(tx_cfg, jumped, 400);

  // identical before the jump, a quarter turn after it
  double before = 0.0;
  double after = 0.0;
  for (size_t i = 0; i < plain.samples.size(); ++i) {
    for (int pol = 0; pol < 2; ++pol) {
      const cplx want = plain.samples[i].time >= at ? plain.samples[i].clean[pol] * cplx(0.0, 1.0)
                                                    : plain.samples[i].clean[pol];
      (plain.samples[i].time >= at ? after : before) += std::abs(jump.samples[i].clean[pol] - want);
    }
  }
  check(before < 1e-9 && after < 1e-9, "phase jump of pi/2 from its time on only", "%.2g before, %.2g after", before,
        after);

  // a fixed matrix that swaps the polarizations
  ChannelConfig swapped = ch;
  swapped.set_pol = true;
  swapped.pol_matrix = {0.0, 1.0, 1.0, 0.0};
  Capture swap = run(tx_cfg, swapped, 100);
  double diff = 0.0;
  for (size_t i = 0; i < plain.samples.size() && i < swap.samples.size(); ++i)
    diff += std::abs(swap.samples[i].clean[0] - plain.samples[i].clean[1]) +
            std::abs(swap.samples[i].clean[1] - plain.samples[i].clean[0]);
  check(diff < 1e-9, "fixed Jones matrix swapping X and Y", "%.2g", diff);

  // Y one symbol late: the same field as Y of one symbol period earlier
  ChannelConfig late = ch;
  late.y_delay = 1;
  late.carrier_hz = 0.0;
  late.tx_linewidth_hz = 0.0;
  ChannelConfig on_time = late;
  on_time.y_delay = 0;
  const double sps = kConverterRate / ch.symbol_rate;
  Capture delayed = run(tx_cfg, late, 200);
  Capture reference = run(tx_cfg, on_time, 200);
  double worst = 0.0;
  double x_diff = 0.0;
  for (size_t i = 400; i < delayed.samples.size(); ++i) {
    // 2.88 samples per symbol, so compare at an interpolated earlier time
    const double back = static_cast<double>(i) - sps;
    const size_t lo = static_cast<size_t>(std::floor(back));
    const double frac = back - static_cast<double>(lo);
    const cplx want = reference.samples[lo].clean[1] * (1.0 - frac) + reference.samples[lo + 1].clean[1] * frac;
    worst = std::max(worst, std::abs(delayed.samples[i].clean[1] - want));
    x_diff += std::abs(delayed.samples[i].clean[0] - reference.samples[i].clean[0]);
  }
  check(worst < 0.15 && x_diff < 1e-9, "Y one symbol after X, X unchanged", "%.3f worst Y, %.2g X", worst, x_diff);

  // one inverted pilot, payload and other pilots untouched
  TxConfig piloted;
  piloted.mode = Mode::SpBpsk;
  piloted.frame_len = 1024;
  piloted.pilot_spacing = 64;
  Transmitter plain_tx(piloted);
  Transmitter hit_tx(piloted);
  hit_tx.invert(1024 + 64 + 128);
  int differ = 0;
  bool right_place = true;
  for (int k = 0; k < 3 * 1024; ++k) {
    const TxSymbol a = plain_tx.next();
    const TxSymbol b = hit_tx.next();
    if (std::abs(a.x - b.x) > 1e-12) {
      ++differ;
      right_place &= a.index == 1024 + 64 + 128 && a.cls == SymClass::Pilot && std::abs(a.x + b.x) < 1e-12;
    }
  }
  check(differ == 1 && right_place, "one pilot sent inverted at its index");
}

}  // namespace

void test_delay_step() {
  TxConfig tx_cfg;
  tx_cfg.mode = Mode::SpQpsk;
  tx_cfg.pilots_on = false;
  ChannelConfig ch;
  ch.start_symbol = 0.37;
  const double rs = ch.symbol_rate;
  const double later = (2000.0 - ch.start_symbol) / rs;
  const double earlier = (4000.0 - ch.start_symbol) / rs;
  ch.delay_steps = {{later, 1}, {earlier, -1}};
  Capture cap = run(tx_cfg, ch, 2000);

  // the matched filter at the sample time of symbol k sees symbol k - delay
  double worst = 0.0;
  for (int64_t k = 40; k < 5500; ++k) {
    if (std::abs(k - 2000) < 20 || std::abs(k - 4000) < 20) continue;
    const int delay = k >= 2000 && k < 4000 ? 1 : 0;
    const cplx y = matched(cap, 0, ch.start_symbol, k, 0.25, false);
    worst = std::max(worst, std::abs(y - cap.symbols[static_cast<size_t>(k - delay)].x));
  }
  check(worst < 0.05, "delay step of one symbol and back, matched filter against the sent symbols", "%.3g", worst);

  // receive times follow the step, the repeated symbol 1999 keeps its first time
  Transmitter tx(tx_cfg);
  Channel channel(ch, tx);
  const double error = std::abs(channel.symbol_time(1000.0) - (1000.0 - ch.start_symbol) / rs) +
                       std::abs(channel.symbol_time(1999.0) - (1999.0 - ch.start_symbol) / rs) +
                       std::abs(channel.symbol_time(2000.0) - (2001.0 - ch.start_symbol) / rs) +
                       std::abs(channel.symbol_time(3000.0) - (3001.0 - ch.start_symbol) / rs) +
                       std::abs(channel.symbol_time(4001.0) - (4001.0 - ch.start_symbol) / rs);
  check(error * rs < 1e-6, "receive times of symbols across the delay steps", "%.2g symbols", error * rs);
}

int main() {
  test_frame_format();
  test_esn0();
  test_rrc();
  test_carrier();
  test_clock();
  test_phase_noise();
  test_polarization_and_fade();
  test_packing();
  test_phase_jump_and_fixed_pol();
  test_delay_step();
  std::printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
