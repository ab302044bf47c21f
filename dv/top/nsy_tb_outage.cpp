namespace {

// a complete loss in SUP_TRACK that outlasts holdover_max, then signal again
struct Outage {
  ChainSetup setup;
  double length_s = 30e-6;
  // from the write of holdover_max to the loss, which must hold a frame start
  double lead_s = 4e-6;
  uint32_t holdover_ticks = 2000;
  // SUP_TMO_AGC to SUP_TMO_CARRIER, the reset values when zero
  uint32_t step_timeout = 0;
};

const char* mode_title(nsy_env::Mode mode) {
  switch (mode) {
    case nsy_env::Mode::SpBpsk: return "SP-BPSK";
    case nsy_env::Mode::SpQpsk: return "SP-QPSK";
    case nsy_env::Mode::DpBpsk: return "DP-BPSK";
    default: return "DP-QPSK";
  }
}

}  // namespace

// The restart keeps the frame count, the frames of the outage leave as erasures, and after
// reacquisition the frame numbers still name the channel's frames. With m_axis_tready high in
// every clock no codeword may be dropped, and a frame without a leftover discards nothing.
void outage_case(uint64_t seed, Outage outage, Score& score, nsy_cmp::Tally& tally) {
  const auto start = std::chrono::steady_clock::now();
  ChainSetup& setup = outage.setup;
  setup.seed = seed;
  overrides(setup);
  const bool always_ready = setup.ready >= 1.0;
  std::printf("     %s %.3g GBaud, Es/N0 %.1f dB, pilots %s, frames of %u symbols, N_cw %u, holdover_max %u ticks, "
              "step timeouts %s, m_axis_tready %s, complete loss of %.0f us\n",
              mode_title(setup.mode), setup.symbol_rate * 1e-9, setup.esn0_db, setup.pilots_on ? std::to_string(setup.pilot_spacing).c_str() : "off",
              setup.frame_len, setup.codeword_len, outage.holdover_ticks,
              outage.step_timeout ? std::to_string(outage.step_timeout).c_str() : "at reset",
              always_ready ? "high in every clock" : "random", outage.length_s * 1e6);
  {
    Bench bench(seed, false);
    Chain chain(setup, bench);
    chain.report_every(20000);
    acquire(chain, bench, score, 120000, 2);
    bench.apb().write(NSY_SUP_HOLDOVER_OFFSET, outage.holdover_ticks);
    if (outage.step_timeout) {
      for (uint32_t offset : {NSY_SUP_TMO_AGC_OFFSET, NSY_SUP_TMO_SWEEP_OFFSET, NSY_SUP_TMO_TIMING_OFFSET,
                              NSY_SUP_TMO_CMA_OFFSET, NSY_SUP_TMO_CARRIER_OFFSET})
        bench.apb().write(offset, outage.step_timeout);
    }
    const uint32_t losses_before = read_reg(chain, NSY_SUP_LOSS_COUNT_OFFSET);
    const uint32_t timeouts_before = read_reg(chain, NSY_SUP_TIMEOUT_COUNT_OFFSET);
    const uint32_t drops_before = read_reg(chain, NSY_LLR_DROP_COUNT_OFFSET);
    const uint32_t discards_before = read_reg(chain, NSY_LLR_DISCARD_COUNT_OFFSET);
    bench.apb().write(NSY_IRQ_STATUS_OFFSET, NSY_IRQ_STATUS_MASK);

    // the tunables apply at the next frame start, which comes well before the loss
    nsy_env::Channel& channel = chain.channel();
    const double from = channel.time();
    const nsy_env::Fade loss{from + outage.lead_s, outage.length_s, kLossDb};
    channel.add_fade(loss);
    const double back = loss.start_s + loss.length_s;
    const size_t delivered_before = chain.delivered().size();
    run_to_time(chain, back);
    const bool relocked = chain.run_until([&] { return chain.tracking(); }, 200000);
    const double relock = channel.time();
    char text[200];
    std::snprintf(text, sizeof(text), "SUP_TRACK again %.1f us after the signal returned", (relock - back) * 1e6);
    std::printf("     %s\n", text);
    score.check(relocked, text);
    const double until = relock + 6.0 * setup.frame_len / setup.symbol_rate;
    run_to_time(chain, until);

    const uint32_t losses_after = read_reg(chain, NSY_SUP_LOSS_COUNT_OFFSET);
    const uint32_t timeouts_after = read_reg(chain, NSY_SUP_TIMEOUT_COUNT_OFFSET);
    const uint32_t drops_after = read_reg(chain, NSY_LLR_DROP_COUNT_OFFSET);
    const uint32_t discards_after = read_reg(chain, NSY_LLR_DISCARD_COUNT_OFFSET);
    const uint32_t irq = read_reg(chain, NSY_IRQ_STATUS_OFFSET);
    const uint32_t fsy = read_reg(chain, NSY_FSY_STATUS_OFFSET);
    std::snprintf(text, sizeof(text), "SUP_LOSS_COUNT went from %u to %u, IRQ_STATUS 0x%03x has EXPIRE", losses_before,
                  losses_after, irq);
    score.check(losses_after != losses_before && (irq & NSY_IRQ_STATUS_EXPIRE_MASK), text);
    std::snprintf(text, sizeof(text), "FSY_STATUS 0x%08x, RENUMBERED clear", fsy);
    score.check(!(fsy & NSY_FSY_STATUS_RENUMBERED_MASK), text);
    std::printf("     %u step timeouts, LLR_DROP_COUNT %u to %u, LLR_DISCARD_COUNT %u to %u over the outage\n",
                timeouts_after - timeouts_before, drops_before, drops_after, discards_before, discards_after);
    if (always_ready) {
      std::snprintf(text, sizeof(text),
                    "m_axis_tready high in every clock: LLR_DROP_COUNT %u, IRQ_STATUS 0x%03x without CW_DROP",
                    drops_after, irq);
      score.check(drops_after == 0 && !(irq & NSY_IRQ_STATUS_CW_DROP_MASK), text);
    }
    const uint32_t leftover = chain.tx().leftover_bits(setup.codeword_len);
    if (leftover == 0) {
      std::snprintf(text, sizeof(text), "no leftover in a frame: LLR_DISCARD_COUNT went from %u to %u",
                    discards_before, discards_after);
      score.check(discards_after == discards_before, text);
    }

    // every frame number from the last frame before the loss on, once and in order, each with
    // its whole set of codewords, and the numbers tied to the channel's frames by the offset
    // found before the loss
    const std::vector<Delivered>& delivered = chain.delivered();
    const uint32_t per_frame = chain.tx().codewords_per_frame(setup.codeword_len);
    long order_errors = 0;
    long short_frames = 0;
    long erased_in_loss = 0;
    long codewords_in_loss = 0;
    uint32_t first = 0;
    uint32_t last = 0;
    uint32_t count = 0;
    bool started = false;
    for (size_t k = delivered_before ? delivered_before - 1 : 0; k < delivered.size(); ++k) {
      const Delivered& cw = delivered[k];
      // the walk starts inside the last frame delivered before the loss
      if (!started) {
        started = true;
        first = last = cw.fnum;
        count = cw.index;
      }
      if (cw.fnum != last) {
        if (cw.fnum != last + 1 && order_errors++ < 3)
          std::printf("     frame %u follows frame %u at cycle %llu\n", cw.fnum, last,
                      static_cast<unsigned long long>(cw.cycle));
        if (last != first && count != per_frame && short_frames++ < 3)
          std::printf("     frame %u delivered with %u codewords\n", last, count);
        last = cw.fnum;
        count = 0;
      }
      if (cw.index != count && order_errors++ < 3)
        std::printf("     codeword %u of frame %u delivered as number %u at cycle %llu\n", cw.index, cw.fnum, count,
                    static_cast<unsigned long long>(cw.cycle));
      ++count;
      const long frame = static_cast<long>(cw.fnum) + chain.frame_offset();
      if (frame < 0) continue;
      const std::vector<uint64_t> symbols = chain.llr_symbols(static_cast<uint32_t>(frame), cw.index);
      if (channel.symbol_time(static_cast<double>(symbols.front())) >= loss.start_s &&
          channel.symbol_time(static_cast<double>(symbols.back())) < back) {
        ++codewords_in_loss;
        long zeros = 0;
        for (int llr : cw.llrs) zeros += llr == 0;
        if (zeros == static_cast<long>(cw.llrs.size())) ++erased_in_loss;
      }
    }
    const long frames_in_loss = static_cast<long>(outage.length_s * setup.symbol_rate / setup.frame_len);
    std::snprintf(text, sizeof(text),
                  "frames %u to %u delivered once and in order: %ld order errors, %ld frames without %u codewords",
                  first, last, order_errors, short_frames, per_frame);
    std::printf("     %s\n", text);
    score.check(started && order_errors == 0 && short_frames == 0 &&
                    static_cast<long>(last - first) > frames_in_loss + 6,
                text);
    std::snprintf(text, sizeof(text), "%ld of %ld codewords of the loss (about %ld frames) wholly erased",
                  erased_in_loss, codewords_in_loss, frames_in_loss);
    std::printf("     %s\n", text);
    score.check(codewords_in_loss >= (frames_in_loss - 2) * static_cast<long>(per_frame) &&
                    erased_in_loss == codewords_in_loss,
                text);

    // decisions after reacquisition against the channel frame that the numbering names
    const Counts after = counts_between(chain, relock, until);
    std::printf("     after reacquisition: %ld errors, %ld zero LLRs in %ld\n", after.errors, after.zeros, after.llrs);
    check_ber(score, after, 1e-2, 2048, "frame numbers after reacquisition name the transmitted frames");
    common_finish(score, tally, bench, chain, from, loss.start_s, relock);
    std::printf("     %llu cycles, %.1f s\n", static_cast<unsigned long long>(bench.cycle()), elapsed(start));
  }
}

int run_outage(uint64_t seed, Outage outage) {
  Score score;
  nsy_cmp::Tally tally;
  outage_case(seed, outage, score, tally);
  return finish(score, tally);
}

// SP-BPSK with the fade test's channel, pilots at 64, F 1,024 and N_cw 256, a loss of 30 us
int run_holdover_expiry(uint64_t seed) {
  Outage outage;
  outage.setup = fade_setup(seed);
  return run_outage(seed, outage);
}

// DP-QPSK at 25 dB, where a coast beat with a catch-up step places 64 LLRs into the output FIFO
int run_outage_dp_qpsk(uint64_t seed) {
  Outage outage;
  outage.setup = fade_setup(seed);
  outage.setup.mode = nsy_env::Mode::DpQpsk;
  outage.setup.carrier_hz = outage.setup.symbol_rate / 16.0;
  outage.setup.esn0_db = 25.0;
  outage.setup.codeword_len = 512;
  outage.setup.ready = 1.0;
  outage.length_s = 15e-6;
  return run_outage(seed, outage);
}

// DP-QPSK at the reset N_cw of 16,384 with F 65,536, where the open codeword alone can fill the
// FIFO array while the catch-up of the restart places 64 LLRs a beat
int run_outage_dp_qpsk_reset_ncw(uint64_t seed, double symbol_rate) {
  Outage outage;
  outage.setup = fade_setup(seed);
  outage.setup.mode = nsy_env::Mode::DpQpsk;
  outage.setup.symbol_rate = symbol_rate;
  outage.setup.carrier_hz = symbol_rate / 16.0;
  outage.setup.esn0_db = 25.0;
  outage.setup.frame_len = 65536;
  outage.setup.codeword_len = 16384;
  outage.setup.ready = 1.0;
  outage.length_s = 15e-6;
  outage.lead_s = 4e-6 + outage.setup.frame_len / symbol_rate;
  return run_outage(seed, outage);
}

// frame length of the short-frame outage runs, drawn from the seed
uint32_t short_frame_len(uint64_t seed) {
  std::mt19937_64 draw(seed ^ 0x6f757461ull);
  return std::uniform_int_distribution<uint32_t>(4599, 4969)(draw);
}

// DP-QPSK at the reset N_cw of 16,384 with frames of 4,599 to 4,969 symbols, one codeword and
// a leftover to a frame, carrier +5 MHz and the sink always ready. Four seeds from seed run
// in turn, each with its own frame length, and their checks add up to one result.
int run_outage_dp_qpsk_short(uint64_t seed) {
  Score score;
  nsy_cmp::Tally tally;
  for (uint64_t run = seed; run < seed + 4; ++run) {
    Outage outage;
    outage.setup = fade_setup(run);
    outage.setup.mode = nsy_env::Mode::DpQpsk;
    outage.setup.carrier_hz = 5e6;
    outage.setup.esn0_db = 25.0;
    outage.setup.frame_len = short_frame_len(run);
    outage.setup.codeword_len = 16384;
    outage.setup.ready = 1.0;
    outage.length_s = 15e-6;
    std::printf("     seed %llu\n", static_cast<unsigned long long>(run));
    outage_case(run, outage, score, tally);
  }
  return finish(score, tally);
}

// SP-BPSK with F 7,168 and N_cw 192, 37 codewords to a frame and no leftover, and step timeouts
// of 407 ticks, so that the loss holds many restarts and their catch-up skips cross frame ends
int run_outage_frame_end(uint64_t seed) {
  Outage outage;
  outage.setup = fade_setup(seed);
  outage.setup.pilots_on = false;
  outage.setup.frame_len = 7168;
  outage.setup.codeword_len = 192;
  outage.setup.ready = 1.0;
  outage.step_timeout = 407;
  outage.length_s = 67e-6;
  return run_outage(seed, outage);
}

// DP-BPSK from cold received as cos(a) x + j sin(a) y and sin(a) x - j cos(a) y, the state of
// test-top-dp-bpsk-mixed turned from a = pi/4 to 0.824 rad. Without a clock offset both rows of
// nsy_eq can converge on polarization Y in acquisition. With want_degenerate the run must also
// see nsy_fsy report the pair.
int run_dual_pair_y(uint64_t seed, bool want_degenerate) {
  ChainSetup setup = feature_setup();
  setup.mode = nsy_env::Mode::DpBpsk;
  setup.esn0_db = 25.0;
  setup.ppm = 0.0;
  setup.carrier_hz = 5e6;
  setup.frame_len = 1937;
  setup.codeword_len = 512;
  setup.set_pol = true;
  const double angle = 0.824;
  const std::complex<double> j(0.0, 1.0);
  setup.pol_matrix = {std::cos(angle), j * std::sin(angle), std::sin(angle), -j * std::cos(angle)};
  return run_mode_chain(seed, setup, "DP-BPSK 2.5 GBaud from cold, unitary state of 0.824 rad", 1.0, false, true,
                        want_degenerate);
}
