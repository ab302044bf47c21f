namespace {

// A stamp names the DDC-output beat of the frame's first symbol by the time_in of its
// log tick, and the symbol within it by sidx and mu. The testbench drives time_in with
// the cycle count and a converter word in every cycle, so the tick names a converter word.
// The tick of output beat j comes the cycle after DDC input beat e_j + 9 + 4n, which
// nsy_ain delivers 7 cycles after its converter word.
double stamp_sample(const StampRecord& stamp, const std::vector<int64_t>& word_at, unsigned dec_log2) {
  const int64_t dec = int64_t{1} << dec_log2;
  const int64_t tick_word = word_at.at(stamp.time - 8);
  const int64_t last_word = tick_word - 9 - 4 * static_cast<int64_t>(dec_log2);
  return 16.0 * static_cast<double>(last_word - dec + 1) + stamp_offset(stamp.sidx, stamp.mu, dec_log2);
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
// stamp DEC_LOG2 SEED [STAMPS [LINEWIDTH_HZ]]
int run_stamp(int argc, char** argv) {
  const auto start = std::chrono::steady_clock::now();
  Score score;
  const unsigned dec_log2 = argc > 2 ? static_cast<unsigned>(std::atoi(argv[2])) : 0;
  const uint64_t seed = argc > 3 ? std::strtoull(argv[3], nullptr, 0) : 1;
  const unsigned wanted = argc > 4 && argv[4][0] != '+' ? static_cast<unsigned>(std::atoi(argv[4])) : 6;
  ChainSetup setup = feature_setup();
  setup.seed = seed;
  setup.density = 1.0;
  setup.dec_log2 = dec_log2;
  if (argc > 5 && argv[5][0] != '+') setup.linewidth_hz = std::atof(argv[5]);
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
  std::printf("     SP-BPSK %.4g MBaud, D = %u, %+.0f ppm, Es/N0 %.1f dB, frame %u, laser linewidth %.0f Hz each, "
              "a converter word in every cycle, time_in the cycle count\n",
              setup.symbol_rate / 1e6, 1u << dec_log2, setup.ppm, setup.esn0_db, setup.frame_len, setup.linewidth_hz);

  nsy_cmp::Tally tally;
  Bench bench(seed, false);
  Chain chain(setup, bench);
  chain.report_every(dec_log2 ? 50000 : 10000);
  Vnsy_top& top = bench.top();

  // converter word of every cycle, and every stamp pulse with the stamp the models give
  std::vector<int64_t> word_at;
  std::vector<StampRecord> pulses;
  StampExpect expect;
  chain.set_cycle_hook([&] {
    word_at.push_back(top.adc_valid ? static_cast<int64_t>(chain.channel().samples() / 16) - 1 : -1);
    expect.cycle(top, chain.model().fsy_starts, bench.cycle());
    if (!top.stamp_valid || !STAMP_PROBE(rst_sync_n)) return;
    StampRecord stamp;
    stamp.cycle = bench.cycle();
    stamp.frame = top.stamp_frame;
    stamp.time = top.stamp_time;
    stamp.sidx = probe_stamp_sidx(top);
    stamp.mu = top.stamp_frac;
    expect.fill(stamp);
    pulses.push_back(stamp);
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
  std::vector<StampRecord> stamps;
  const double sps = nsy_env::kConverterRate / setup.symbol_rate;
  const double period = setup.frame_len * sps / nsy_env::kSamplesPerBeat;
  const long limit = static_cast<long>(period * (wanted + 2));
  const long begin = static_cast<long>(bench.cycle());
  while (locked && stamps.size() < wanted && static_cast<long>(bench.cycle()) - begin < limit) {
    const std::size_t seen = pulses.size();
    bench.tick();
    if (pulses.size() == seen) continue;
    StampRecord stamp = pulses.back();
    const StampRegisters regs = read_stamp_registers([&](uint32_t offset) { return chain.read(offset); });
    if (pulses.size() != seen + 1) {
      std::printf("     stamp of frame %u followed by another during the register reads\n", stamp.frame);
      continue;
    }
    check_stamp_registers(score, regs, stamp);
    if (stamp.time + 8 > stamp.cycle || stamp.time < 8) {
      std::printf("FAIL: stamp of frame %u at cycle %llu carries time %llu\n", stamp.frame,
                  static_cast<unsigned long long>(stamp.cycle), static_cast<unsigned long long>(stamp.time));
    } else {
      stamp.sample = stamp_sample(stamp, word_at, dec_log2);
    }
    stamps.push_back(stamp);
  }
  std::snprintf(text, sizeof(text), "%zu stamps in SUP_TRACK with their registers read back, %u wanted",
                stamps.size(), wanted);
  score.check(stamps.size() == wanted, text);

  // the stamp of the detection that lock followed, taken before SUP_TRACK
  const uint64_t first_tracked = stamps.empty() ? bench.cycle() : stamps.front().cycle;
  for (auto pulse = pulses.rbegin(); pulse != pulses.rend(); ++pulse) {
    if (pulse->cycle >= first_tracked || !pulse->detection) continue;
    StampRecord stamp = *pulse;
    stamp.judged = false;
    if (stamp.time >= 8 && stamp.time + 8 <= stamp.cycle) stamp.sample = stamp_sample(stamp, word_at, dec_log2);
    stamps.insert(stamps.begin(), stamp);
    break;
  }

  StampRules rules;
  rules.channel = &chain.channel();
  rules.frame_len = setup.frame_len;
  rules.dec_log2 = dec_log2;
  rules.min_stamps = wanted;
  rules.offset_known = chain.aligned();
  rules.frame_offset = chain.frame_offset();
  check_stamps(score, stamps, rules);
  if (!chain.aligned() && !stamps.empty()) {
    const long frame = std::lround(stamps.front().sample / sps / setup.frame_len);
    misplaced_payload(chain, frame - static_cast<long>(stamps.front().frame));
  }
  chain.finish_models(tally);
  score.check(bench.assertion_failures() == 0, "bound checker assertions");
  std::printf("     %llu cycles, %.1f s\n", static_cast<unsigned long long>(bench.cycle()), elapsed(start));
  score.passed += tally.passed();
  score.failed += tally.failed();
  return score.finish();
}
