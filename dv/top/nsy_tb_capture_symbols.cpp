namespace {

constexpr int kSymbolRows = 512;
constexpr int kSymbolsPerRow = 16;
constexpr int kSymbolEntries = kSymbolRows * kSymbolsPerRow;
constexpr uint32_t kSymbolTap = 4;
constexpr uint32_t kSymbolPreRows = 64;
constexpr uint32_t kCaptureDone = 3;

struct SymbolRow {
  uint64_t clock;
  bool modelled;
  std::array<Cplx, kSymbolsPerRow> entry;
};

int32_t window_rail(uint32_t word, int shift) {
  return static_cast<int16_t>(static_cast<uint16_t>(word >> shift));
}

}  // namespace

int run_capture_symbols(uint64_t seed) {
  const auto start = std::chrono::steady_clock::now();
  Score score;
  nsy_cmp::Tally tally;
  ChainSetup setup = feature_setup(seed);
  overrides(setup);
  std::printf("     SP-BPSK 2.5 GBaud, Es/N0 %.1f dB, symbol tap of stream X captured in SUP_TRACK\n",
              setup.esn0_db);
  {
    Bench bench(seed, false);
    Chain chain(setup, bench);
    chain.report_every(20000);
    acquire(chain, bench, score, 80000, 2);
    const double from = chain.channel().time();
    ApbMaster<Vnsy_top>& apb = bench.apb();
    char text[200];

    // select the symbol tap, then arm
    bool ok = apb.write(NSY_CAPTURE_CTRL_OFFSET,
                        (kSymbolTap << NSY_CAPTURE_CTRL_TAP_SHIFT) | (kSymbolPreRows << NSY_CAPTURE_CTRL_PRE_SHIFT));
    chain.record_cpe(true);
    ok = apb.write(NSY_COMMAND_OFFSET, NSY_COMMAND_ARM_MASK) && ok;
    const uint64_t arm_clock = bench.cycle();
    chain.run_until([] { return false; }, 1500);

    // trigger from software and wait for done
    ok = apb.write(NSY_COMMAND_OFFSET, NSY_COMMAND_TRIGGER_MASK) && ok;
    const uint64_t trigger_clock = bench.cycle();
    score.check(ok, "CAPTURE_CTRL, arm and trigger writes complete");
    uint32_t status = 0;
    for (int poll = 0; poll < 8000; ++poll) {
      status = chain.read(NSY_CAPTURE_STATUS_OFFSET);
      if ((status & NSY_CAPTURE_STATUS_STATE_MASK) == kCaptureDone) break;
    }
    chain.record_cpe(false);
    score.check((status & NSY_CAPTURE_STATUS_STATE_MASK) == kCaptureDone, "the symbol capture reaches done");
    score.check(chain.tracking(), "still in SUP_TRACK when the capture is done");
    const uint32_t start_index = (status & NSY_CAPTURE_STATUS_START_MASK) >> NSY_CAPTURE_STATUS_START_SHIFT;

    // model beats paired into rows from the first beat presented in the arm clock or later
    std::vector<SymbolRow> pairs;
    bool half = false;
    const std::vector<Chain::CpeRecord>& record = chain.cpe_record();
    std::size_t index = 0;
    while (index < record.size() && record[index].clock < arm_clock) ++index;
    for (; index + 1 < record.size(); index += 2) {
      SymbolRow row;
      row.clock = record[index + 1].clock;
      half = half || (record[index].clock < trigger_clock && row.clock >= trigger_clock);
      row.modelled = record[index].modelled && record[index + 1].modelled;
      for (unsigned symbol = 0; symbol < SYM_PER_BEAT; ++symbol) {
        row.entry[symbol] = record[index].beat.x[symbol];
        row.entry[SYM_PER_BEAT + symbol] = record[index + 1].beat.x[symbol];
      }
      pairs.push_back(row);
    }

    // the newest PRE rows before the trigger, then the rows from the trigger on
    std::size_t pre_rows = 0;
    while (pre_rows < pairs.size() && pairs[pre_rows].clock < trigger_clock) ++pre_rows;
    const std::size_t kept = std::min<std::size_t>(kSymbolPreRows, pre_rows);
    std::vector<const SymbolRow*> rows;
    for (std::size_t row = pre_rows - kept; row < pairs.size() && rows.size() < kSymbolRows; ++row)
      rows.push_back(&pairs[row]);
    std::printf("     %zu nsy_cpe beats recorded, %zu pre-trigger rows of which %zu kept, START %u\n", record.size(),
                pre_rows, kept, start_index);
    score.check(rows.size() == kSymbolRows, "enough symbol beats for a whole capture");
    score.check(pre_rows > kSymbolPreRows, "more pre-trigger rows written than PRE");
    bool modelled = true;
    for (const SymbolRow* row : rows) modelled = modelled && row->modelled;
    score.check(modelled, "the model had a symbol beat for every captured nsy_cpe beat");

    const bool half_read = (status & NSY_CAPTURE_STATUS_HALF_MASK) != 0;
    std::snprintf(text, sizeof(text), "CAPTURE_STATUS.HALF is %d, expected %d", half_read, half);
    score.check(half_read == half, text);

    // the ring starts at row 0 after reset
    const uint32_t start_expected = kSymbolsPerRow * ((pre_rows - kept) % kSymbolRows);
    std::snprintf(text, sizeof(text), "CAPTURE_STATUS.START is 0x%x, expected 0x%x", start_index, start_expected);
    score.check(start_index == start_expected, text);

    // read back the window against the model symbols
    int mismatches = 0;
    int failed_reads = 0;
    for (int entry = 0; entry < kSymbolEntries && rows.size() == kSymbolRows; ++entry) {
      const uint32_t address = NSY_CAPTURE_RAM_BASE + 4 * ((start_index + entry) % kSymbolEntries);
      uint32_t word = 0;
      if (!apb.read(address, word)) {
        ++failed_reads;
        continue;
      }
      const Cplx& want = rows[entry / kSymbolsPerRow]->entry[entry % kSymbolsPerRow];
      if (window_rail(word, 0) != want.re || window_rail(word, 16) != want.im) {
        if (mismatches++ < 5)
          std::printf("FAIL: captured symbol %d (word 0x%04x) reads 0x%08x, model re %d im %d\n", entry, address,
                      word, want.re, want.im);
      }
    }
    std::snprintf(text, sizeof(text), "%d of %d captured symbols differ from the nsy_cpe model", mismatches,
                  kSymbolEntries);
    std::printf("     %s\n", text);
    score.check(rows.size() == kSymbolRows && mismatches == 0, text);
    score.check(failed_reads == 0, "every window read while done completes without pslverr");

    common_finish(score, tally, bench, chain, from);
  }
  std::printf("     %.1f s\n", elapsed(start));
  return finish(score, tally);
}
