#include <cmath>
#include <cstdint>
#include <cstdio>
#include <cstdlib>
#include <cstring>
#include <memory>
#include <random>
#include <string>
#include <vector>

#include "nsy_regs.h"
#include "nsy_tb_bench.h"
#include "nsy_tb_csr_watch.h"
#include "nsy_tx.h"

int run_chain(uint64_t seed, bool cma_tracking);
int run_ber(int argc, char** argv);
int run_fade(uint64_t seed, bool pilot_resume, double length, double ramp);
int run_fade_slow(uint64_t seed);
int run_fade_shift(uint64_t seed, nsy_env::Mode mode);
int run_jump(uint64_t seed, nsy_env::Mode mode, double radians);
int run_unlock_align(uint64_t seed, bool reset_dwells);
int run_slip_in_fade(uint64_t seed, bool clean);
int run_holdover_expiry(uint64_t seed);
int run_outage_dp_qpsk(uint64_t seed);
int run_outage_dp_qpsk_reset_ncw(uint64_t seed, double symbol_rate);
int run_outage_frame_end(uint64_t seed);
int run_outage_dp_qpsk_short(uint64_t seed);
int run_outage_sink(uint64_t seed, bool stalled);
int run_dual_pair_y(uint64_t seed, bool want_degenerate);
int run_dual(uint64_t seed, nsy_env::Mode mode);
int run_dual_mixed(uint64_t seed);
int run_dual_swap(uint64_t seed, unsigned map_lead);
int run_alpha(uint64_t seed, bool in_y);
int run_pilots(uint64_t seed, uint32_t spacing);
int run_stall(uint64_t seed);
int run_taps(uint64_t seed);
int run_dual_offset(uint64_t seed);
int run_degenerate(uint64_t seed, bool pilots, bool pair_on_y);
int run_dd_start(uint64_t seed, nsy_env::Mode mode);
int run_doppler(uint64_t seed);
int run_nco_handover(uint64_t seed);
int run_sweep_alias(uint64_t seed);
int run_sweep_dropout(uint64_t seed);
int run_noisy_pilot(uint64_t seed);
int run_range(int argc, char** argv);
int run_accept_fade(int argc, char** argv);
int run_stamp(int argc, char** argv);
int run_capture(uint64_t seed);
int run_tunables(uint64_t seed);
int run_capture_symbols(uint64_t seed);
int run_fade_end_loss(uint64_t seed);
int run_fade_end_accept(uint64_t seed);
int run_fade_end_hidden(uint64_t seed);
int run_fade_end_acquire(uint64_t seed);
int run_settle_dp(uint64_t seed);
int run_reset_status(uint64_t seed);
int run_fade_end_restart(uint64_t seed);
int run_return_dp_pair(const std::vector<uint64_t>& seeds);
int run_return_false_lock(const std::vector<uint64_t>& seeds);

namespace {

// every argument from the seed on up to the simulator's plus arguments
std::vector<uint64_t> seed_list(int argc, char** argv) {
  std::vector<uint64_t> seeds;
  for (int index = 2; index < argc && argv[index][0] != '+'; ++index)
    seeds.push_back(std::strtoull(argv[index], nullptr, 0));
  if (seeds.empty()) seeds.push_back(1);
  return seeds;
}

bool writable(const nsy_reg_info_t& reg) { return reg.access == NSY_ACCESS_RW; }

void check_reset_values(Bench& bench, Score& score, const char* when) {
  for (int index = 0; index < NSY_REG_COUNT; ++index) {
    const nsy_reg_info_t& reg = nsy_reg_table[index];
    if (reg.reg_class == NSY_CLASS_STATUS || reg.access == NSY_ACCESS_WO) continue;
    uint32_t value = 0;
    bool ok = bench.apb().read(reg.offset, value);
    char what[160];
    std::snprintf(what, sizeof(what), "%s: %s reads 0x%08x, reset value 0x%08x", when, reg.name, value,
                  reg.reset);
    score.check(ok && value == reg.reset, what);
  }
}

void hold_reset(Bench& bench, Score& score, int cycles) {
  bench.top().rst_n = 0;
  for (int cycle = 0; cycle < cycles; ++cycle) {
    bench.expect_quiet(score);
    bench.tick();
  }
  bench.expect_quiet(score);
}

// first access after the synchronized reset is released
void first_access(Bench& bench, Score& score) {
  Vnsy_top& top = bench.top();
  top.rst_n = 1;
  top.adc_valid = 1;
  uint32_t id = 0;
  bool ok = bench.apb().read(NSY_ID_OFFSET, id);
  top.adc_valid = 0;
  score.check(ok && id == NSY_BLOCK_ID, "APB read of ID started with the reset release");
  score.check(!bench.apb().timed_out(), "APB read after reset completes");
}

int run_reset(uint64_t seed) {
  Score score;
  Bench bench(seed);
  std::mt19937 rng(static_cast<uint32_t>(seed));

  // cold reset, nothing accepted inside it
  bench.top().psel = 1;
  hold_reset(bench, score, 8);
  bench.apb().idle();
  first_access(bench, score);
  check_reset_values(bench, score, "after power-on reset");

  // unmapped and reserved addresses fail
  uint32_t value = 0;
  score.check(!bench.apb().read(NSY_SHADOW_BASE, value) && value == 0, "read of a reserved address fails");
  value = 0x12345678u;
  score.check(!bench.apb().write(NSY_CAPTURE_RAM_BASE + 4, value), "write to a reserved address fails");
  value = 0;
  score.check(!bench.apb().write(NSY_ID_OFFSET, value), "write to ID fails");

  // every rw register holds what is written, masked to its fields
  uint32_t written[NSY_REG_COUNT] = {};
  for (int index = 0; index < NSY_REG_COUNT; ++index) {
    const nsy_reg_info_t& reg = nsy_reg_table[index];
    if (!writable(reg)) continue;
    written[index] = rng();
    score.check(bench.apb().write(reg.offset, written[index]), reg.name);
  }
  for (int index = 0; index < NSY_REG_COUNT; ++index) {
    const nsy_reg_info_t& reg = nsy_reg_table[index];
    if (!writable(reg)) continue;
    uint32_t read_back = 0;
    bench.apb().read(reg.offset, read_back);
    char what[160];
    std::snprintf(what, sizeof(what), "%s reads 0x%08x after writing 0x%08x", reg.name, read_back, written[index]);
    score.check(read_back == (written[index] & reg.mask), what);
  }

  // restore reset values, then converter traffic with backpressure
  hold_reset(bench, score, 4);
  first_access(bench, score);
  bench.drive_traffic(true);
  for (int cycle = 0; cycle < 4000; ++cycle) bench.tick();

  // reset in the middle of traffic, asserted between clock edges
  bench.top().clk = 0;
  bench.top().rst_n = 0;
  bench.top().eval();
  bench.expect_quiet(score);
  hold_reset(bench, score, 6);
  bench.drive_traffic(false);
  bench.top().m_axis_tready = 1;
  first_access(bench, score);
  check_reset_values(bench, score, "after reset in traffic");
  bench.drive_traffic(true);
  for (int cycle = 0; cycle < 2000; ++cycle) bench.tick();

  score.check(bench.axis_errors() == 0, "AXI4-Stream beats stay stable while stalled");
  score.check(bench.quiet_failures() == 0, "no output is active in reset");
  std::printf("%d passed, %d failed\n", score.passed, score.failed);
  return score.failed ? 1 : 0;
}

// register model from the register table
class RegisterModel {
 public:
  RegisterModel() { reset(); }

  void reset() {
    for (int index = 0; index < NSY_REG_COUNT; ++index) value_[index] = nsy_reg_table[index].reset;
    capture_ = kIdle;
    snapped_ = false;
    before_command_ = kIdle;
    after_command_ = false;
    load_maybe_pending_ = false;
    retune_countdown_ = 0;
    error_known_ = true;
  }

  int find(uint32_t addr) const {
    for (int index = 0; index < NSY_REG_COUNT; ++index)
      if (nsy_reg_table[index].offset == (addr & ~3u)) return index;
    return -1;
  }

  // expected pslverr, and the bits of the read value that can be known
  bool expect(bool write, uint32_t addr, uint32_t data, uint32_t strb, uint32_t& read, uint32_t& known) {
    known = ~0u;
    read = 0;
    uint32_t bytes = 0;
    for (int byte = 0; byte < 4; ++byte)
      if (strb & (1u << byte)) bytes |= 0xffu << (8 * byte);

    // A capture command acts in the clock after it completes, which is the setup clock of the
    // next transfer, so that transfer still sees the capture state from before the command.
    const Capture seen = after_command_ ? before_command_ : capture_;
    after_command_ = false;
    error_known_ = true;
    if (retune_countdown_ > 0 && --retune_countdown_ == 0) load_maybe_pending_ = false;

    // the capture window, never written, read only while idle or done, never cleared
    if (addr >= NSY_CAPTURE_RAM_BASE && addr < NSY_CAPTURE_RAM_BASE + NSY_CAPTURE_RAM_SIZE) {
      const bool busy = seen == kArmed || seen == kTriggered;
      if (!write && !busy) known = 0;
      return write || busy;
    }
    // The tap snapshot reads zero until the first TAP_SNAP and the start taps of the nsy_eq
    // chapter from then on, because no beat reaches nsy_eq to apply a load or an update.
    if (addr >= NSY_EQ_TAPS_BASE && addr < NSY_EQ_TAPS_BASE + NSY_EQ_TAPS_SIZE) {
      // A load stays pending without beats, so staging writes fail until a retune flush
      // drops it. The flush comes two transfers after the retune command.
      if (write && (strb & 0x7u) != 0x7u) return true;
      if (write) {
        error_known_ = !load_maybe_pending_;
        return load_maybe_pending_;
      }
      const uint32_t entry = (addr - NSY_EQ_TAPS_BASE) / 8;
      const bool imag = addr & 4u;
      const int32_t start[7] = {-47, -18, 172, 295, 172, -18, -47};
      const bool row = entry < 7 || (entry >= 21 && entry < 28);
      read = (snapped_ && !imag && row) ? static_cast<uint32_t>(start[entry % 7] * 4096) : 0;
      return false;
    }
    const int index = find(addr);
    if (index < 0) return true;
    const nsy_reg_info_t& reg = nsy_reg_table[index];
    switch (reg.access) {
      case NSY_ACCESS_RO:
        if (write) return true;
        // identification is constant, and the capture state follows the commands
        // because no tap beat arrives without converter words
        known = 0;
        if (reg.reg_class != NSY_CLASS_STATUS || reg.offset == NSY_ID_OFFSET || reg.offset == NSY_VERSION_OFFSET)
          known = ~0u;
        if (reg.offset == NSY_CAPTURE_STATUS_OFFSET) known = NSY_CAPTURE_STATUS_STATE_MASK;
        read = reg.offset == NSY_CAPTURE_STATUS_OFFSET ? static_cast<uint32_t>(seen) : value_[index];
        return false;
      case NSY_ACCESS_WO:
        if (write && reg.offset == NSY_COMMAND_OFFSET && (strb & 1u)) {
          before_command_ = capture_;
          after_command_ = true;
          if (data & NSY_COMMAND_TAP_SNAP_MASK) snapped_ = true;
          if (data & NSY_COMMAND_TAP_LOAD_MASK) {
            load_maybe_pending_ = true;
            retune_countdown_ = 0;
          }
          if ((data & NSY_COMMAND_RETUNE_MASK) && load_maybe_pending_) retune_countdown_ = 3;
          // an arm at a TAP above 4 returns the capture to idle
          const uint32_t tap = (value_[find(NSY_CAPTURE_CTRL_OFFSET)] & NSY_CAPTURE_CTRL_TAP_MASK) >>
                               NSY_CAPTURE_CTRL_TAP_SHIFT;
          if (data & NSY_COMMAND_ARM_MASK) capture_ = tap > 4 ? kIdle : kArmed;
          else if ((data & NSY_COMMAND_TRIGGER_MASK) && capture_ == kArmed) capture_ = kTriggered;
        }
        return !write;
      case NSY_ACCESS_W1C:
        // no cause can be raised without converter words, so the status stays clear
        if (write) value_[index] &= ~(data & bytes & reg.mask);
        read = value_[index];
        return false;
      default:
        if (write) value_[index] = ((value_[index] & ~bytes) | (data & bytes)) & reg.mask;
        read = value_[index];
        return false;
    }
  }

 private:
  enum Capture { kIdle = 0, kArmed = 1, kTriggered = 2 };
  uint32_t value_[NSY_REG_COUNT];
  Capture capture_ = kIdle;
  bool snapped_ = false;
  Capture before_command_ = kIdle;
  bool after_command_ = false;
  bool load_maybe_pending_ = false;
  int retune_countdown_ = 0;
  bool error_known_ = true;

 public:
  bool error_known() const { return error_known_; }
};

// random APB traffic with a fixed seed against the register model, no converter words
int run_registers(uint64_t seed) {
  Score score;
  Bench bench(seed);
  std::mt19937 rng(static_cast<uint32_t>(seed));
  CsrWatch watch(bench.top());
  bench.set_monitor([&] { watch.cycle(bench.cycle()); });
  hold_reset(bench, score, 8);
  bench.top().rst_n = 1;

  // the access in the first cycle after release is in the reset test
  for (int cycle = 0; cycle < 4; ++cycle) bench.tick();
  RegisterModel model;
  int mismatches = 0;
  int error_mismatches = 0;
  int slow = 0;
  int unknown_errors = 0;
  int counts[4] = {};
  for (int transfer = 0; transfer < 4000; ++transfer) {
    uint32_t addr;
    const uint32_t pick = rng() % 9;
    if (pick < 2) {
      addr = rng() & 0x7fffu;
      if (model.find(addr) >= 0) addr = 0x0300u | (addr & 0xffu);
    } else if (pick == 2) {
      addr = NSY_CAPTURE_RAM_BASE | (rng() & 0x7fffu);
    } else if (pick == 8) {
      addr = NSY_EQ_TAPS_BASE | (rng() & 0xffu);
    } else {
      addr = nsy_reg_table[rng() % NSY_REG_COUNT].offset | (rng() & 3u);
    }
    const bool write = rng() & 1;
    uint32_t data = rng();
    const uint32_t strb = write ? rng() & 0xfu : 0;
    const uint32_t prot = rng() & 7u;
    // a retune flushes and reacquires, which is harmless without converter words
    uint32_t want = 0;
    uint32_t known = ~0u;
    const bool want_error = model.expect(write, addr, data, strb, want, known);
    const bool ok = bench.apb().transfer(write, addr, data, strb, 8, prot);
    ++counts[(write ? 2 : 0) + (want_error ? 1 : 0)];
    // a tap window read takes one wait state, every other transfer none
    const bool tap_read = !write && addr >= NSY_EQ_TAPS_BASE && addr < NSY_EQ_TAPS_BASE + NSY_EQ_TAPS_SIZE;
    if (bench.apb().timed_out() || bench.apb().waits() != (tap_read ? 1 : 0)) {
      if (slow++ < 5)
        std::printf("FAIL: transfer %d, %s 0x%04x, %d wait states%s\n", transfer, write ? "write" : "read", addr,
                    bench.apb().waits(), bench.apb().timed_out() ? ", no pready" : "");
    }
    if (!model.error_known()) ++unknown_errors;
    if (ok == want_error && model.error_known()) {
      if (error_mismatches++ < 5)
        std::printf("FAIL: %s 0x%04x strb 0x%x prot %u: pslverr %d, expected %d\n", write ? "write" : "read", addr, strb,
                    prot, !ok, want_error);
    }
    if (!write && ((data ^ want) & known)) {
      if (mismatches++ < 5)
        std::printf("FAIL: read 0x%04x returned 0x%08x, model 0x%08x\n", addr, data, want);
    }
  }
  std::printf("     4000 transfers: %d good reads, %d failing reads, %d good writes, %d failing writes, "
              "%d tap window writes with a load possibly pending and pslverr not checked\n",
              counts[0], counts[1], counts[2], counts[3], unknown_errors);
  score.check(error_mismatches == 0, "pslverr as the register table gives it, pprot ignored");
  score.check(mismatches == 0, "read values as the register model gives them");
  score.check(slow == 0, "every transfer completes with no wait state");
  score.check(counts[1] > 100 && counts[3] > 100 && counts[0] > 100 && counts[2] > 100, "every kind of transfer drawn");
  char text[200];
  std::snprintf(text, sizeof(text),
                "outputs of nsy_csr equal the register model in %ld clocks with %ld completed reads: %ld differ",
                watch.clocks(), watch.reads(), watch.mismatches());
  std::printf("     %s\n", text);
  score.check(watch.clocks() > 4000 && watch.mismatches() == 0, text);
  score.check(bench.assertion_failures() == 0, "bound checker assertions");
  return score.finish();
}

}  // namespace

int main(int argc, char** argv) {
  nsy_tb::keep_arguments(argc, argv);
  std::string test = argc > 1 ? argv[1] : "reset";
  uint64_t seed = argc > 2 ? std::strtoull(argv[2], nullptr, 0) : 1;
  if (test == "reset") return run_reset(seed);
  if (test == "chain") return run_chain(seed, false);
  if (test == "chain-cma") return run_chain(seed, true);
  if (test == "ber" || test == "budget") return run_ber(argc, argv);
  if (test == "registers") return run_registers(seed);
  if (test == "fade") return run_fade(seed, false, 20e-6, 0.0);
  if (test == "fade-pilot") return run_fade(seed, true, 20e-6, 0.0);
  if (test == "fade-long") return run_fade(seed, false, 200e-6, 0.0);
  // the largest Doppler rate of the nsy_cfe chapter, 200 MHz/s, at 2.5 GBaud
  if (test == "fade-doppler") return run_fade(seed, true, 20e-6, 200e6 / (2.5e9 * 2.5e9));
  // the largest rate in cycles per symbol squared, that of 28.125 MBaud, at 2.5 GBaud
  if (test == "fade-doppler-steep") return run_fade(seed, true, 20e-6, 2.5e-7);
  if (test == "noisy-pilot") return run_noisy_pilot(seed);
  if (test == "fade-slow") return run_fade_slow(seed);
  if (test == "fade-shift") return run_fade_shift(seed, nsy_env::Mode::SpBpsk);
  if (test == "fade-shift-qpsk") return run_fade_shift(seed, nsy_env::Mode::SpQpsk);
  if (test == "jump-bpsk-pi") return run_jump(seed, nsy_env::Mode::SpBpsk, M_PI);
  if (test == "jump-qpsk-half-pi") return run_jump(seed, nsy_env::Mode::SpQpsk, M_PI / 2.0);
  if (test == "jump-qpsk-pi") return run_jump(seed, nsy_env::Mode::SpQpsk, M_PI);
  if (test == "slip-in-fade") return run_slip_in_fade(seed, false);
  if (test == "slip-in-fade-clean") return run_slip_in_fade(seed, true);
  if (test == "unlock-align") return run_unlock_align(seed, false);
  if (test == "unlock-dwell") return run_unlock_align(seed, true);
  if (test == "holdover-expiry") return run_holdover_expiry(seed);
  if (test == "outage-dp-qpsk") return run_outage_dp_qpsk(seed);
  if (test == "outage-dp-qpsk-reset-ncw") return run_outage_dp_qpsk_reset_ncw(seed, 2.5e9);
  if (test == "outage-dp-qpsk-reset-ncw-fast") return run_outage_dp_qpsk_reset_ncw(seed, 3.6e9);
  if (test == "outage-frame-end") return run_outage_frame_end(seed);
  if (test == "outage-dp-qpsk-short") return run_outage_dp_qpsk_short(seed);
  if (test == "outage-slow-sink") return run_outage_sink(seed, false);
  if (test == "outage-stalled-sink") return run_outage_sink(seed, true);
  if (test == "dp-bpsk-pair-y") return run_dual_pair_y(seed, false);
  if (test == "dp-bpsk-pair-y-fsy") return run_dual_pair_y(seed, true);
  if (test == "dp-degenerate-pair-y") return run_degenerate(seed, true, true);
  if (test == "dp-qpsk") return run_dual(seed, nsy_env::Mode::DpQpsk);
  if (test == "dp-bpsk") return run_dual(seed, nsy_env::Mode::DpBpsk);
  if (test == "dp-bpsk-mixed") return run_dual_mixed(seed);
  if (test == "dp-swap") return run_dual_swap(seed, 48);
  if (test == "dp-swap-lead") return run_dual_swap(seed, 40);
  if (test == "dp-degenerate") return run_degenerate(seed, true, false);
  if (test == "dp-degenerate-pilots-off") return run_degenerate(seed, false, false);
  if (test == "dd-sp-bpsk") return run_dd_start(seed, nsy_env::Mode::SpBpsk);
  if (test == "dd-sp-qpsk") return run_dd_start(seed, nsy_env::Mode::SpQpsk);
  if (test == "dd-dp-bpsk") return run_dd_start(seed, nsy_env::Mode::DpBpsk);
  if (test == "dd-dp-qpsk") return run_dd_start(seed, nsy_env::Mode::DpQpsk);
  if (test == "alpha-x") return run_alpha(seed, false);
  if (test == "alpha-y") return run_alpha(seed, true);
  if (test == "pilots-off") return run_pilots(seed, 0);
  if (test == "pilots-16") return run_pilots(seed, 16);
  if (test == "pilots-4096") return run_pilots(seed, 4096);
  if (test == "stall") return run_stall(seed);
  if (test == "taps") return run_taps(seed);
  if (test == "capture") return run_capture(seed);
  if (test == "tunables") return run_tunables(seed);
  if (test == "capture-symbols") return run_capture_symbols(seed);
  if (test == "fade-end-loss") return run_fade_end_loss(seed);
  if (test == "fade-end-accept") return run_fade_end_accept(seed);
  if (test == "fade-end-hidden") return run_fade_end_hidden(seed);
  if (test == "fade-end-acquire") return run_fade_end_acquire(seed);
  if (test == "settle-dp-qpsk") return run_settle_dp(seed);
  if (test == "reset-status") return run_reset_status(seed);
  if (test == "fade-end-restart") return run_fade_end_restart(seed);
  if (test == "return-dp-pair") return run_return_dp_pair(seed_list(argc, argv));
  if (test == "return-false-lock") return run_return_false_lock(seed_list(argc, argv));
  if (test == "dp-offset") return run_dual_offset(seed);
  if (test == "doppler") return run_doppler(seed);
  if (test == "nco-handover") return run_nco_handover(seed);
  if (test == "sweep-alias") return run_sweep_alias(seed);
  if (test == "sweep-dropout") return run_sweep_dropout(seed);
  if (test.rfind("range-", 0) == 0) return run_range(argc, argv);
  if (test == "accept-fade") return run_accept_fade(argc, argv);
  if (test == "stamp") return run_stamp(argc, argv);
  std::printf("unknown test %s\n0 passed, 1 failed\n", test.c_str());
  return 1;
}
