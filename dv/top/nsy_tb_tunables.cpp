namespace {

uint32_t with_field(uint32_t word, uint32_t mask, unsigned shift, uint32_t value) {
  return (word & ~mask) | ((value << shift) & mask);
}

// a tunable write and its distance from the frame start it meets
struct TunableWrite {
  const char* name;
  uint32_t offset;
  uint32_t word;
  int distance;
};

// one register field of csr_all_cfg followed from the completing clock of its write
struct FieldWatch {
  unsigned target;
  uint64_t before;
  uint64_t after;
  uint64_t written;
  long changed = -1;
  uint64_t seen = 0;
};

// the frame starts and the fields of csr_all_cfg as the register model sees them
class ShadowLog {
 public:
  explicit ShadowLog(CsrWatch& watch) : watch_(watch) {
    for (unsigned index = 0; index < nsy_model::regs::SOURCE_COUNT; ++index) {
      const std::string name = nsy_model::regs::sources[index];
      if (name == "fsy_sup_sts.frame_start") start_source_ = index;
      if (name == "fsy_sup_sts.locked") lock_source_ = index;
    }
  }

  void cycle(uint64_t clock) {
    const bool start = watch_.source(start_source_) != 0;
    if (start && !start_before_) rises_.push_back(clock);
    start_before_ = start;
    if (watch_.source(lock_source_) == 0) unlocked_.push_back(clock);
    for (FieldWatch& field : fields_) {
      if (clock <= field.written || field.changed >= 0) continue;
      const uint64_t value = watch_.target(field.target);
      if (value != field.before) {
        field.changed = static_cast<long>(clock);
        field.seen = value;
      }
    }
  }

  // follows every field of the register at offset from the completing clock on
  void follow(uint32_t offset, uint32_t word, uint64_t written) {
    const int reg = nsy_model::Csr::decode(offset);
    const nsy_model::regs::Register& entry = nsy_model::regs::registers[reg];
    for (unsigned f = 0; f < entry.field_count; ++f) {
      const nsy_model::regs::Field& field = nsy_model::regs::fields[entry.first_field + f];
      const uint64_t value = (word >> field.lsb) & ((uint64_t{1} << field.width) - 1);
      for (unsigned t = 0; t < field.target_count; ++t) {
        const unsigned target = field.targets[t];
        const uint64_t before = watch_.target(target);
        if (before != value) fields_.push_back({target, before, value, written});
      }
    }
  }

  const std::vector<uint64_t>& rises() const { return rises_; }
  const std::vector<uint64_t>& unlocked() const { return unlocked_; }
  std::vector<FieldWatch>& fields() { return fields_; }

  // first frame start strictly after the clock, or zero
  uint64_t start_after(uint64_t clock) const {
    for (uint64_t rise : rises_)
      if (rise > clock) return rise;
    return 0;
  }

  // distance of the clock from the nearest frame start
  long distance(uint64_t clock) const {
    long best = 1L << 30;
    for (uint64_t rise : rises_) {
      const long d = static_cast<long>(clock) - static_cast<long>(rise);
      if (std::labs(d) < std::labs(best)) best = d;
    }
    return best;
  }

 private:
  CsrWatch& watch_;
  unsigned start_source_ = 0;
  unsigned lock_source_ = 0;
  bool start_before_ = false;
  std::vector<uint64_t> rises_;
  std::vector<uint64_t> unlocked_;
  std::vector<FieldWatch> fields_;
};

// Waits until the next transfer completes at distance clocks from the predicted frame start,
// and returns false when the frame starts do not yet give a period.
bool wait_for_distance(Chain& chain, Bench& bench, const ShadowLog& log, int distance) {
  for (int attempt = 0; attempt < 4; ++attempt) {
    const std::vector<uint64_t>& rises = log.rises();
    if (rises.size() < 2) {
      chain.run_until([] { return false; }, 64);
      continue;
    }
    const uint64_t period = rises.back() - rises[rises.size() - 2];
    uint64_t next = rises.back() + period;
    // the setup clock is one before the completing clock
    while (static_cast<long>(next) + distance - 1 <= static_cast<long>(bench.cycle())) next += period;
    const uint64_t setup = next + distance - 1;
    while (bench.cycle() < setup) bench.tick();
    return true;
  }
  return false;
}

}  // namespace

// tunable writes under frame lock at chosen distances from a frame start: tunables SEED
int run_tunables(uint64_t seed) {
  const auto start = std::chrono::steady_clock::now();
  Score score;
  nsy_cmp::Tally tally;
  ChainSetup setup = feature_setup(seed);
  // a converter word in every cycle keeps the frame period steady enough to aim at a clock
  setup.density = 1.0;
  std::printf("     SP-BPSK 2.5 GBaud, Es/N0 %.1f dB, a converter word in every cycle, tunables written in SUP_TRACK\n",
              setup.esn0_db);
  {
    Bench bench(seed, false);
    Chain chain(setup, bench);
    CsrWatch watch(bench.top());
    ShadowLog log(watch);
    chain.set_cycle_hook([&] {
      watch.cycle(bench.cycle());
      log.cycle(bench.cycle());
    });
    acquire(chain, bench, score, 80000, 2);
    chain.report_every(1u << 30);
    const uint64_t writes_from = bench.cycle();

    // current words, then two settings for every tunable
    const uint32_t cpe = chain.read(NSY_CPE_OFFSET);
    const uint32_t cfe = chain.read(NSY_CFE_OFFSET);
    const uint32_t pol = chain.read(NSY_POL_OFFSET);
    const uint32_t tr_acq = chain.read(NSY_TR_ACQ_OFFSET);
    const uint32_t tr_trk = chain.read(NSY_TR_TRK_OFFSET);
    const uint32_t eq = chain.read(NSY_EQ_OFFSET);
    const uint32_t fsy = chain.read(NSY_FSY_OFFSET);
    const uint32_t llr = chain.read(NSY_LLR_OFFSET);
    const uint32_t iq_gain = chain.read(NSY_AIN_IQ_GAIN_OFFSET);
    const uint32_t lock = chain.read(NSY_SUP_LOCK_OFFSET);
    const uint32_t thr_loop = chain.read(NSY_SUP_THR_LOOP_OFFSET);
    const uint32_t thr_carrier = chain.read(NSY_SUP_THR_CARRIER_OFFSET);
    const uint32_t fade = chain.read(NSY_SUP_FADE_OFFSET);
    const uint32_t fade_win = chain.read(NSY_SUP_FADE_WIN_OFFSET);
    const uint32_t holdover = chain.read(NSY_SUP_HOLDOVER_OFFSET);

    const uint32_t cpe_new = with_field(cpe, NSY_CPE_WIN_LEN_MASK, NSY_CPE_WIN_LEN_SHIFT, 0x40);
    uint32_t cfe_new = cfe;
    cfe_new = with_field(cfe_new, NSY_CFE_KF_ACQ_MASK, NSY_CFE_KF_ACQ_SHIFT,
                         ((cfe & NSY_CFE_KF_ACQ_MASK) >> NSY_CFE_KF_ACQ_SHIFT) + 1);
    cfe_new = with_field(cfe_new, NSY_CFE_KR_ACQ_MASK, NSY_CFE_KR_ACQ_SHIFT,
                         ((cfe & NSY_CFE_KR_ACQ_MASK) >> NSY_CFE_KR_ACQ_SHIFT) + 1);
    cfe_new = with_field(cfe_new, NSY_CFE_KF_TRK_MASK, NSY_CFE_KF_TRK_SHIFT,
                         ((cfe & NSY_CFE_KF_TRK_MASK) >> NSY_CFE_KF_TRK_SHIFT) + 1);
    cfe_new = with_field(cfe_new, NSY_CFE_KR_TRK_MASK, NSY_CFE_KR_TRK_SHIFT,
                         ((cfe & NSY_CFE_KR_TRK_MASK) >> NSY_CFE_KR_TRK_SHIFT) + 1);
    const uint32_t cfe_window = with_field(cfe, NSY_CFE_WIN_LOG2_MASK, NSY_CFE_WIN_LOG2_SHIFT,
                                           ((cfe & NSY_CFE_WIN_LOG2_MASK) >> NSY_CFE_WIN_LOG2_SHIFT) + 1);
    const uint32_t pol_new = with_field(pol, NSY_POL_ACC_LOG2_MASK, NSY_POL_ACC_LOG2_SHIFT,
                                        ((pol & NSY_POL_ACC_LOG2_MASK) >> NSY_POL_ACC_LOG2_SHIFT) + 1);
    const uint32_t tr_acq_new = tr_acq + (1u << NSY_TR_ACQ_KP_SHIFT) + (1u << NSY_TR_ACQ_KI_SHIFT);
    const uint32_t tr_trk_new = tr_trk + (1u << NSY_TR_TRK_KP_SHIFT) + (1u << NSY_TR_TRK_KI_SHIFT);
    const uint32_t eq_new = eq + (1u << NSY_EQ_CMA_STEP_SHIFT);
    const uint32_t fsy_new = with_field(fsy, NSY_FSY_THRESH_MULT_MASK, NSY_FSY_THRESH_MULT_SHIFT,
                                        ((fsy & NSY_FSY_THRESH_MULT_MASK) >> NSY_FSY_THRESH_MULT_SHIFT) - 0x10);
    const uint32_t llr_new = llr + (1u << NSY_LLR_NOISE_SHIFT_SHIFT);
    const uint32_t iq_gain_new = iq_gain + (0x10u << NSY_AIN_IQ_GAIN_X_SHIFT) + (0x10u << NSY_AIN_IQ_GAIN_Y_SHIFT);
    const uint32_t lock_new = lock + (2u << NSY_SUP_LOCK_LOCK_DWELL_SHIFT);
    const uint32_t thr_loop_new = thr_loop + (0x800u << NSY_SUP_THR_LOOP_TIMING_SHIFT) + (0x100u << NSY_SUP_THR_LOOP_CMA_SHIFT);
    const uint32_t thr_carrier_new = thr_carrier - (0x40u << NSY_SUP_THR_CARRIER_VV_SHIFT);
    const uint32_t fade_new = fade - (0x800u << NSY_SUP_FADE_THRESH_SHIFT);
    const uint32_t fade_win_new = fade_win + (1u << NSY_SUP_FADE_WIN_REF_SHIFT_SHIFT);
    const uint32_t holdover_new = holdover - 0x10000u;

    std::vector<TunableWrite> writes = {
        {"CPE window", NSY_CPE_OFFSET, cpe_new, 0},
        {"CFE gains of both gears", NSY_CFE_OFFSET, cfe_new, -1},
        {"TR_TRK gains", NSY_TR_TRK_OFFSET, tr_trk_new, 1},
        {"TR_ACQ gains", NSY_TR_ACQ_OFFSET, tr_acq_new, -2},
        {"FSY threshold", NSY_FSY_OFFSET, fsy_new, 2},
        {"SUP_THR_LOOP thresholds", NSY_SUP_THR_LOOP_OFFSET, thr_loop_new, 0},
        {"SUP_THR_CARRIER VV threshold", NSY_SUP_THR_CARRIER_OFFSET, thr_carrier_new, -3},
        {"SUP_FADE threshold", NSY_SUP_FADE_OFFSET, fade_new, 0},
        {"POL window", NSY_POL_OFFSET, pol_new, -1},
        {"EQ step", NSY_EQ_OFFSET, eq_new, 1},
        {"LLR noise shift", NSY_LLR_OFFSET, llr_new, 0},
        {"AIN_IQ_GAIN", NSY_AIN_IQ_GAIN_OFFSET, iq_gain_new, -1},
        {"SUP_LOCK dwell", NSY_SUP_LOCK_OFFSET, lock_new, 3},
        {"SUP_FADE_WIN reference", NSY_SUP_FADE_WIN_OFFSET, fade_win_new, 0},
        {"SUP_HOLDOVER", NSY_SUP_HOLDOVER_OFFSET, holdover_new, -2},
        {"CFE window", NSY_CFE_OFFSET, cfe_window, 0},
        {"CFE back", NSY_CFE_OFFSET, cfe, 1},
        {"CPE back", NSY_CPE_OFFSET, cpe, -1},
        {"TR_TRK back", NSY_TR_TRK_OFFSET, tr_trk, 0},
        {"POL back", NSY_POL_OFFSET, pol, 90},
    };
    // every step timeout, the last one in the same clock as a frame start
    const uint32_t timeouts[] = {NSY_SUP_TMO_AGC_OFFSET,    NSY_SUP_TMO_SWEEP_OFFSET,   NSY_SUP_TMO_TIMING_OFFSET,
                                 NSY_SUP_TMO_CMA_OFFSET,    NSY_SUP_TMO_CARRIER_OFFSET, NSY_SUP_TMO_FRAME_OFFSET};
    int timeout_distance = -4;
    for (uint32_t offset : timeouts) {
      const uint32_t word = chain.read(offset);
      writes.push_back({"SUP_TMO step timeout", offset, word + 0x123u, timeout_distance});
      timeout_distance = timeout_distance == -4 ? 0 : timeout_distance + 1;
    }

    // single writes aimed at a clock around a frame start
    char text[240];
    long aimed = 0;
    long failed_writes = 0;
    std::array<long, 9> hits{};
    for (const TunableWrite& write : writes) {
      if (!wait_for_distance(chain, bench, log, write.distance)) break;
      const uint64_t completing = bench.cycle() + 1;
      log.follow(write.offset, write.word, completing);
      failed_writes += !bench.apb().write(write.offset, write.word);
      ++aimed;
      chain.run_until([] { return false; }, 400);
      const long seen = log.distance(completing);
      if (std::labs(seen) <= 4) ++hits[static_cast<std::size_t>(seen + 4)];
      std::printf("     %-30s 0x%08x, completing clock %llu, %+ld clocks from a frame start (aimed %+d)\n", write.name,
                  write.word, static_cast<unsigned long long>(completing), seen, write.distance);
    }

    // a burst of writes between two frame starts lands in one clock
    wait_for_distance(chain, bench, log, -40);
    const uint64_t burst_from = bench.cycle() + 1;
    const uint32_t burst[][2] = {{NSY_CPE_OFFSET, cpe_new},
                                 {NSY_TR_TRK_OFFSET, tr_trk_new},
                                 {NSY_SUP_THR_LOOP_OFFSET, thr_loop},
                                 {NSY_FSY_OFFSET, fsy},
                                 {NSY_LLR_OFFSET, llr},
                                 {NSY_SUP_FADE_OFFSET, fade}};
    for (const auto& entry : burst) {
      log.follow(entry[0], entry[1], bench.cycle() + 1);
      failed_writes += !bench.apb().write(entry[0], entry[1]);
    }
    const uint64_t burst_to = bench.cycle() - 1;
    chain.run_until([] { return false; }, 600);

    // each field changes in the clock after the first frame start that follows its write
    long early = 0;
    long late = 0;
    long wrong = 0;
    long burst_fields = 0;
    long burst_apart = 0;
    uint64_t burst_clock = 0;
    for (const FieldWatch& field : log.fields()) {
      const uint64_t frame = log.start_after(field.written);
      const long due = frame ? static_cast<long>(frame) + 1 : -1;
      const char* name = nsy_model::regs::targets[field.target];
      if (field.changed < 0 || due < 0 || field.changed > due) {
        ++late;
        if (late <= 4)
          std::printf("FAIL: %s written in clock %llu changed in clock %ld, due in clock %ld\n", name,
                      static_cast<unsigned long long>(field.written), field.changed, due);
      } else if (field.changed < due) {
        ++early;
        if (early <= 4)
          std::printf("FAIL: %s written in clock %llu changed in clock %ld, before clock %ld\n", name,
                      static_cast<unsigned long long>(field.written), field.changed, due);
      } else if (field.seen != field.after) {
        ++wrong;
        if (wrong <= 4)
          std::printf("FAIL: %s became 0x%llx, written 0x%llx\n", name, static_cast<unsigned long long>(field.seen),
                      static_cast<unsigned long long>(field.after));
      }
      if (field.written >= burst_from && field.written <= burst_to) {
        ++burst_fields;
        if (burst_clock == 0) burst_clock = static_cast<uint64_t>(field.changed);
        burst_apart += static_cast<uint64_t>(field.changed) != burst_clock;
      }
    }
    long unlocked_in_writes = 0;
    for (uint64_t clock : log.unlocked()) unlocked_in_writes += clock >= writes_from;

    std::snprintf(text, sizeof(text), "%ld tunable writes aimed at frame starts completed without pslverr", aimed);
    score.check(aimed == static_cast<long>(writes.size()) && failed_writes == 0, text);
    std::snprintf(text, sizeof(text),
                  "writes completing 4 clocks before to 4 after a frame start: %ld %ld %ld %ld [%ld] %ld %ld %ld %ld, "
                  "each of -1, 0 and +1 at least twice",
                  hits[0], hits[1], hits[2], hits[3], hits[4], hits[5], hits[6], hits[7], hits[8]);
    std::printf("     %s\n", text);
    score.check(hits[3] >= 2 && hits[4] >= 2 && hits[5] >= 2, text);
    std::snprintf(text, sizeof(text),
                  "%zu register fields changed by the writes: %ld before the clock after the next frame start, %ld later, "
                  "%ld with another value",
                  log.fields().size(), early, late, wrong);
    std::printf("     %s\n", text);
    score.check(log.fields().size() >= 30 && early == 0 && late == 0 && wrong == 0, text);
    std::snprintf(text, sizeof(text), "%ld fields of a burst of six writes changed in one clock: %ld apart",
                  burst_fields, burst_apart);
    std::printf("     %s\n", text);
    score.check(burst_fields >= 6 && burst_apart == 0, text);
    std::snprintf(text, sizeof(text), "frame lock held through the writes: %ld clocks without", unlocked_in_writes);
    score.check(unlocked_in_writes == 0 && chain.tracking(), text);
    std::snprintf(text, sizeof(text),
                  "outputs of nsy_csr equal the register model in %ld clocks with %ld completed reads: %ld differ",
                  watch.clocks(), watch.reads(), watch.mismatches());
    std::printf("     %s\n", text);
    score.check(watch.clocks() > 0 && watch.mismatches() == 0, text);

    // the chain after the changes
    const double from = chain.channel().time();
    chain.run_until([&] { return chain.channel().time() > from + 8.0 * setup.frame_len / setup.symbol_rate; }, 40000);
    const double until = chain.channel().time() - 2.0 * setup.frame_len / setup.symbol_rate;
    check_ber(score, counts_between(chain, from, until), 1e-3, 4096, "after the writes");
    score.check(chain.tracking(), "still in SUP_TRACK");
    common_finish(score, tally, bench, chain, from);
    std::printf("     %llu cycles, %.1f s\n", static_cast<unsigned long long>(bench.cycle()), elapsed(start));
  }
  return finish(score, tally);
}
