namespace {

struct Stamp {
  uint64_t cycle;
  uint32_t frame;
  uint64_t time;
  uint32_t frac;
};

// A stamp names the DDC-output beat of the frame's first symbol by the time_in of its
// log tick, and the symbol within it by sidx and mu. The testbench drives time_in with
// the cycle count and a converter word in every cycle, so the tick names a converter word.
// The tick of output beat j comes the cycle after DDC input beat e_j + 9 + 4n, which
// nsy_ain delivers 7 cycles after its converter word, and output sample m of stage n
// sits at converter sample D * m - 6 * (D - 1) of the DDC input. A stamp half a symbol or
// more from the centre of the frame's first symbol names another symbol.
double stamp_sample(const Stamp& stamp, uint32_t sidx, const std::vector<int64_t>& word_at, unsigned dec_log2) {
  const int64_t dec = int64_t{1} << dec_log2;
  const int64_t tick_word = word_at.at(stamp.time - 8);
  const int64_t last_word = tick_word - 9 - 4 * static_cast<int64_t>(dec_log2);
  const double fine = static_cast<double>(sidx) + static_cast<double>(stamp.frac) / 65536.0;
  return 16.0 * static_cast<double>(last_word - dec + 1) + static_cast<double>(dec) * fine -
         6.0 * static_cast<double>(dec - 1);
}

// Diagnosis when no codeword matches: decisions in SUP_TRACK against the transmitted payload
// moved by a few symbols, for the frame the stamps name and the one before it.
void misplaced_payload(const Chain& chain, long offset) {
  const nsy_env::Transmitter& tx = chain.tx();
  for (long frame_shift = -1; frame_shift <= 0; ++frame_shift) {
    for (int shift = -2; shift <= 2; ++shift) {
      long errors = 0;
      long decided = 0;
      for (const Delivered& cw : chain.delivered()) {
        if (!cw.tracking) continue;
        const long frame = static_cast<long>(cw.fnum) + offset + frame_shift;
        if (frame < 0 || frame >= static_cast<long>(tx.frames_started())) continue;
        const std::vector<uint8_t>& bits = tx.frame_bits(static_cast<uint32_t>(frame));
        for (std::size_t k = 0; k < cw.llrs.size(); ++k) {
          const long index = static_cast<long>(cw.index * kCodeword + k) + shift;
          if (cw.llrs[k] == 0 || index < 0 || index >= static_cast<long>(bits.size())) continue;
          ++decided;
          errors += (cw.llrs[k] < 0) != (bits[static_cast<std::size_t>(index)] != 0);
        }
      }
      if (decided)
        std::printf("     payload moved by %+d symbols, frame %+ld: %ld errors in %ld decisions in SUP_TRACK\n", shift,
                    frame_shift, errors, decided);
    }
  }
}

}  // namespace

// frame-arrival stamps against the converter word that carried each frame's first symbol:
// stamp DEC_LOG2 SEED [STAMPS]
int run_stamp(int argc, char** argv) {
  const auto start = std::chrono::steady_clock::now();
  Score score;
  const unsigned dec_log2 = argc > 2 ? static_cast<unsigned>(std::atoi(argv[2])) : 0;
  const uint64_t seed = argc > 3 ? std::strtoull(argv[3], nullptr, 0) : 1;
  const unsigned wanted = argc > 4 ? static_cast<unsigned>(std::atoi(argv[4])) : 6;
  ChainSetup setup = feature_setup();
  setup.seed = seed;
  setup.compare_models = false;
  setup.density = 1.0;
  setup.dec_log2 = dec_log2;
  if (dec_log2 == 6) {
    setup.symbol_rate = 28.125e6;
    setup.carrier_hz = setup.symbol_rate / 8.0;
    // the reset sweep step and span are sized for 2.5 GBaud, so both are scaled to the rate
    const double scale = setup.symbol_rate / kSymbolRate;
    setup.sweep_step = static_cast<uint32_t>(std::llround(NSY_SUP_SWEEP_STEP_RESET * scale));
    setup.sweep_span = static_cast<uint32_t>(std::llround(NSY_SUP_SWEEP_SPAN_RESET * scale));
  } else if (dec_log2 != 0) {
    std::printf("stamp runs at D = 1 or D = 64\n0 passed, 1 failed\n");
    return 1;
  }
  const double sps = nsy_env::kConverterRate / setup.symbol_rate;
  std::printf("     SP-BPSK %.4g MBaud, D = %u, %+.0f ppm, Es/N0 %.1f dB, frame %u, a converter word in every cycle, "
              "time_in the cycle count\n",
              setup.symbol_rate / 1e6, 1u << dec_log2, setup.ppm, setup.esn0_db, setup.frame_len);

  Bench bench(seed, false);
  Chain chain(setup, bench);
  chain.report_every(dec_log2 ? 50000 : 10000);
  Vnsy_top& top = bench.top();

  // converter word of every cycle, and every stamp pulse
  std::vector<int64_t> word_at;
  std::vector<Stamp> pulses;
  chain.set_cycle_hook([&] {
    word_at.push_back(top.adc_valid ? static_cast<int64_t>(chain.channel().samples() / 16) - 1 : -1);
    if (top.stamp_valid) pulses.push_back({bench.cycle(), top.stamp_frame, top.stamp_time, top.stamp_frac});
  });

  top.rst_n = 0;
  for (int cycle = 0; cycle < 8; ++cycle) bench.tick();
  top.rst_n = 1;
  score.check(chain.program(), "APB programming of mode and settings");
  const long max_cycles = dec_log2 ? 400000 : 80000;
  const bool locked = chain.run_until([&] { return chain.tracking(); }, max_cycles);
  char text[240];
  std::snprintf(text, sizeof(text), "SUP_TRACK within %ld cycles (cycle %llu)", max_cycles,
                static_cast<unsigned long long>(bench.cycle()));
  std::printf("     %s\n", text);
  score.check(locked, text);

  // each stamp in tracking with the registers read back after it
  struct Checked {
    Stamp stamp;
    uint32_t sidx;
    bool registers;
  };
  std::vector<Checked> stamps;
  long register_errors = 0;
  const double period = setup.frame_len * sps / nsy_env::kSamplesPerBeat;
  const long limit = static_cast<long>(period * (wanted + 2));
  const long begin = static_cast<long>(bench.cycle());
  while (locked && stamps.size() < wanted && static_cast<long>(bench.cycle()) - begin < limit) {
    const std::size_t seen = pulses.size();
    bench.tick();
    if (pulses.size() == seen) continue;
    const Stamp stamp = pulses.back();
    const uint32_t frame = chain.read(NSY_STAMP_FRAME_OFFSET);
    const uint32_t lo = chain.read(NSY_STAMP_TIME_LO_OFFSET);
    const uint32_t hi = chain.read(NSY_STAMP_TIME_HI_OFFSET);
    const uint32_t frac = chain.read(NSY_STAMP_FRAC_OFFSET);
    if (pulses.size() != seen + 1) {
      std::printf("     stamp of frame %u followed by another during the register reads\n", stamp.frame);
      continue;
    }
    const uint64_t time = (static_cast<uint64_t>(hi) << 32) | lo;
    const uint32_t mu = (frac & NSY_STAMP_FRAC_MU_MASK) >> NSY_STAMP_FRAC_MU_SHIFT;
    const bool same = frame == stamp.frame && time == stamp.time && mu == stamp.frac;
    if (!same && register_errors++ < 3)
      std::printf("FAIL: stamp registers FRAME %u TIME 0x%016llx MU 0x%04x, ports %u 0x%016llx 0x%04x\n", frame,
                  static_cast<unsigned long long>(time), mu, stamp.frame, static_cast<unsigned long long>(stamp.time),
                  stamp.frac);
    stamps.push_back({stamp, (frac & NSY_STAMP_FRAC_SIDX_MASK) >> NSY_STAMP_FRAC_SIDX_SHIFT, same});
  }
  std::snprintf(text, sizeof(text), "%zu stamps in SUP_TRACK with their registers read back, %u wanted",
                stamps.size(), wanted);
  score.check(stamps.size() == wanted, text);
  std::snprintf(text, sizeof(text), "STAMP_FRAME, STAMP_TIME and STAMP_FRAC.MU equal the stamp ports: %ld differ",
                register_errors);
  score.check(register_errors == 0, text);

  // each stamp against the nearest transmitted frame start
  nsy_env::Channel& channel = chain.channel();
  const uint32_t frame_len = setup.frame_len;
  double low = 1e30;
  double high = -1e30;
  long far = 0;
  long numbering = 0;
  long spacing = 0;
  bool have_offset = false;
  long offset = 0;
  for (std::size_t i = 0; i < stamps.size(); ++i) {
    const Stamp& stamp = stamps[i].stamp;
    if (stamp.time + 8 > stamp.cycle || stamp.time < 8) {
      ++far;
      std::printf("FAIL: stamp of frame %u at cycle %llu carries time %llu\n", stamp.frame,
                  static_cast<unsigned long long>(stamp.cycle), static_cast<unsigned long long>(stamp.time));
      continue;
    }
    const double sample = stamp_sample(stamp, stamps[i].sidx, word_at, dec_log2);
    const double symbol = sample / sps;
    const long frame = std::lround(symbol / frame_len);
    const double first = channel.symbol_time(static_cast<double>(frame) * frame_len) * nsy_env::kConverterRate;
    const double error = (sample - first) / sps;
    std::printf("     stamp frame %u time %llu sidx %u mu 0x%04x: converter sample %.2f, transmitted frame %ld starts "
                "at %.2f, %+.3f symbols\n",
                stamp.frame, static_cast<unsigned long long>(stamp.time), stamps[i].sidx, stamp.frac, sample, frame,
                first, error);
    low = std::min(low, error);
    high = std::max(high, error);
    if (std::fabs(error) >= 0.5) ++far;
    if (!have_offset) {
      have_offset = true;
      offset = frame - static_cast<long>(stamp.frame);
    } else if (frame - static_cast<long>(stamp.frame) != offset) {
      ++numbering;
    }
    if (i > 0 && stamp.frame != stamps[i - 1].stamp.frame + 1) ++spacing;
  }
  std::snprintf(text, sizeof(text),
                "every stamp on the first symbol of a transmitted frame, within half a symbol of its centre: %ld not, "
                "errors %+.3f to %+.3f symbols",
                far, stamps.empty() ? 0.0 : low, stamps.empty() ? 0.0 : high);
  score.check(!stamps.empty() && far == 0, text);
  std::snprintf(text, sizeof(text), "stamp errors spread over %.3f symbols, at most 0.1", stamps.empty() ? 0.0 : high - low);
  score.check(!stamps.empty() && high - low <= 0.1, text);
  std::snprintf(text, sizeof(text), "one stamp per frame, frame numbers rising by one: %ld gaps", spacing);
  score.check(spacing == 0, text);
  std::snprintf(text, sizeof(text), "transmitted frame minus STAMP_FRAME constant: %ld changes", numbering);
  score.check(have_offset && numbering == 0, text);
  if (chain.aligned()) {
    std::snprintf(text, sizeof(text), "stamped frames %ld ahead of their numbers, delivered codewords %ld ahead",
                  offset, chain.frame_offset());
    score.check(offset == chain.frame_offset(), text);
  } else {
    std::printf("     no delivered codeword matched a transmitted frame, so the stamp numbering is checked for "
                "consistency only\n");
    misplaced_payload(chain, offset);
  }
  score.check(bench.assertion_failures() == 0, "bound checker assertions");
  std::printf("     %llu cycles, %.1f s\n", static_cast<unsigned long long>(bench.cycle()), elapsed(start));
  return score.finish();
}
