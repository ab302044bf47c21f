#include <array>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <functional>
#include <memory>
#include <type_traits>
#include <string>
#include <vector>

#include "Vnsy_csr_cmp_wrap.h"
#include "nsy_cmp_util.h"
#include "nsy_model_csr.h"
#include "nsy_tb_context.h"
#include "verilated.h"

using namespace nsy_model;

namespace {

constexpr unsigned NOISE_WORDS = 4096 / 32;

std::string hex(uint64_t value) {
  char text[24];
  std::snprintf(text, sizeof text, "0x%llx", static_cast<unsigned long long>(value));
  return text;
}

struct Transfer {
  bool write = false;
  uint32_t addr = 0;
  uint32_t data = 0;
  unsigned strb = 0xF;
  unsigned prot = 0;
  unsigned gap = 0;
  bool back_to_back = false;
};

std::string transfer_text(const Transfer& transfer) {
  const int index = Csr::decode(transfer.addr);
  const std::string name = index < 0 ? "unmapped"
                           : index >= static_cast<int>(regs::REGISTER_COUNT)
                               ? regs::windows[index - regs::REGISTER_COUNT].name
                               : regs::registers[index].name;
  if (!transfer.write) return "read " + hex(transfer.addr) + " (" + name + ")";
  return "write " + hex(transfer.addr) + " (" + name + ") data " + hex(transfer.data) + " strb " +
         hex(transfer.strb);
}

// status and event stimulus of one clock
struct Sources {
  bool renew = false;
  std::vector<bool> flags;
  unsigned tap_valid = 0;
};

struct Case {
  std::string name;
  uint64_t seed;
  unsigned transfers;
  std::function<Transfer(nsy_cmp::Random&, unsigned)> next_transfer;
  std::function<void(nsy_cmp::Random&, uint64_t, Sources&)> next_sources;
  double reset_chance = 0.0;
  bool capture_goals = false;
};

// capture events seen by the model during one case
struct CaptureCount {
  unsigned done = 0;
  unsigned half_triggers = 0;
  unsigned whole_triggers = 0;
  unsigned flushes_on_half = 0;
  unsigned reserved_arms = 0;
};

class Bench {
 public:
  std::string run(const Case& test) {
    dut_.reset();
    context_ = nsy_tb::make_context();
    context_->fatalOnError(false);
    dut_ = std::make_unique<Vnsy_csr_cmp_wrap>(context_.get());
    nsy_tb::check_initial_state(*dut_, dut_->pwdata, "pwdata");
    nsy_cmp::Random random(test.seed);
    Csr model;
    error_.clear();
    count_ = CaptureCount{};

    noise_.assign(NOISE_WORDS, 0);
    flags_.assign(regs::SOURCE_COUNT, false);
    idle_inputs();
    nsy_tb::power_on_reset(*dut_);
    for (int n = 0; n < 3; ++n) edge();
    dut_->rst_n = 1;
    model.reset();

    unsigned issued = 0;
    uint64_t clock = 0;
    Transfer transfer;
    enum class Phase { idle, setup, access } phase = Phase::idle;
    unsigned gap = 0;
    unsigned reset_clocks = 0;

    while (error_.empty() && (issued < test.transfers || phase != Phase::idle)) {
      // master
      if (phase == Phase::idle && gap == 0 && issued < test.transfers) {
        transfer = test.next_transfer(random, issued);
        ++issued;
        phase = Phase::setup;
      }
      ApbIn in;
      if (phase == Phase::idle) {
        // outside a transfer the bus carries junk
        in.paddr = static_cast<uint32_t>(random.bits(16));
        in.pwrite = random.bits(1);
        in.pwdata = static_cast<uint32_t>(random.bits(32));
        in.pstrb = static_cast<unsigned>(random.bits(4));
        if (gap > 0) --gap;
      } else {
        in.psel = true;
        in.penable = phase == Phase::access;
        in.pwrite = transfer.write;
        in.paddr = transfer.addr;
        in.pwdata = transfer.data;
        in.pstrb = transfer.strb;
        in.pprot = transfer.prot;
      }

      // reset, possibly in the middle of a transfer
      if (reset_clocks == 0 && test.reset_chance > 0.0 && random.uniform() < test.reset_chance)
        reset_clocks = static_cast<unsigned>(random.range(1, 3));
      dut_->rst_n = reset_clocks == 0;
      if (reset_clocks > 0) model.reset();

      Sources sources;
      sources.flags.assign(regs::SOURCE_COUNT, false);
      test.next_sources(random, clock, sources);
      if (sources.renew) {
        for (auto& word : noise_) word = static_cast<uint32_t>(random.bits(32));
      }
      flags_ = sources.flags;
      dut_->tap_valid = sources.tap_valid;

      // nsy_eq side of the tap window: a snapshot table, a load pending now and then, rare flushes
      if (random.uniform() < 0.01) {
        for (unsigned entry = 0; entry < 28; ++entry) snapshot_[entry] = static_cast<int32_t>(random.range(-(1 << 23), (1 << 23) - 1));
      }
      if (random.uniform() < 0.02) eq_pending_ = !eq_pending_;
      const bool eq_flush = random.uniform() < 0.02;
      dut_->eq_flush = eq_flush;
      dut_->eq_load_pending = eq_pending_;

      drive(in);
      dut_->clk = 0;
      dut_->eval();
      CsrEqTapRsp rsp;
      rsp.load_pending = eq_pending_;
      rsp.data_re = read_re_;
      rsp.data_im = read_im_;
      dut_->eq_data_re = static_cast<uint32_t>(rsp.data_re) & 0xFFFFFFu;
      dut_->eq_data_im = static_cast<uint32_t>(rsp.data_im) & 0xFFFFFFu;
      dut_->eval();
      model.set_eq_tap(rsp, eq_flush);
      for (unsigned index = 0; index < regs::SOURCE_COUNT; ++index) model.set_source(index, rtl_source(index));
      for (unsigned tap = 0; tap < 5; ++tap) model.set_tap(tap, rtl_tap(tap, (sources.tap_valid >> tap) & 1));

      const std::string where = "clock " + std::to_string(clock) + " (" + transfer_text(transfer) + ")";
      compare(model, in, where);

      const bool complete = in.psel && in.penable && dut_->pready;
      const unsigned state_before = model.capture_state();
      const bool open_before = model.pairing_open();
      if (reset_clocks == 0) model.clock(in);
      if (reset_clocks == 0) count(model, state_before, open_before, eq_flush);

      // nsy_eq registers the entry of the index it is shown
      read_re_ = snapshot_[dut_->tap_index & 31u];
      read_im_ = -snapshot_[31u - (dut_->tap_index & 31u)];
      edge_high();
      if (context_->gotError()) {
        error_ = where + ": bound checker assertion failed";
        context_->gotError(false);
      }
      if (reset_clocks > 0) {
        --reset_clocks;
      } else if (phase == Phase::setup) {
        phase = Phase::access;
      } else if (complete) {
        phase = Phase::idle;
        gap = transfer.back_to_back ? 0 : transfer.gap;
      }
      ++clock;
    }
    dut_->final();
    if (error_.empty() && test.capture_goals) {
      std::printf("%s: %u done, %u triggers inside a row, %u between rows, %u flushes on a half row, %u arms at tap 5 to 7\n",
                  test.name.c_str(), count_.done, count_.half_triggers, count_.whole_triggers, count_.flushes_on_half,
                  count_.reserved_arms);
      error_ = capture_shortfall();
    }
    return error_;
  }

 private:
  void count(const Csr& model, unsigned before, bool open_before, bool eq_flush) {
    const unsigned after = model.capture_state();
    if (before == 2 && after == 3) ++count_.done;
    if (before == 1 && after == 2) ++(model.capture_half() ? count_.half_triggers : count_.whole_triggers);
    if ((before == 1 || before == 2) && after == 0) ++count_.reserved_arms;
    if (open_before && eq_flush) ++count_.flushes_on_half;
  }

  std::string capture_shortfall() const {
    std::string missing;
    if (count_.done < 3) missing += " done " + std::to_string(count_.done) + " of 3;";
    if (count_.half_triggers < 1) missing += " no trigger inside a row;";
    if (count_.whole_triggers < 1) missing += " no trigger between rows;";
    if (count_.flushes_on_half < 1) missing += " no flush with a half row open;";
    if (count_.reserved_arms < 1) missing += " no arm at tap 5 to 7 that ends a capture;";
    if (missing.empty()) return "";
    return "capture events short:" + missing;
  }

  void idle_inputs() {
    dut_->psel = 0;
    dut_->penable = 0;
    dut_->pwrite = 0;
    dut_->paddr = 0;
    dut_->pwdata = 0;
    dut_->pstrb = 0;
    dut_->pprot = 0;
    drive_sources();
  }

  void drive(const ApbIn& in) {
    dut_->psel = in.psel;
    dut_->penable = in.penable;
    dut_->pwrite = in.pwrite;
    dut_->paddr = in.paddr & 0xFFFF;
    dut_->pwdata = in.pwdata;
    dut_->pstrb = in.pstrb;
    dut_->pprot = in.pprot;
    drive_sources();
  }

  void drive_sources() {
    for (unsigned word = 0; word < NOISE_WORDS; ++word) dut_->sts_noise[word] = noise_[word];
    for (unsigned index = 0; index < regs::SOURCE_COUNT; ++index) set_bit(dut_->cmp_flags, index, flags_[index]);
  }

  template <class Port>
  static void set_bit(Port& port, unsigned index, bool value) {
    if constexpr (std::is_integral_v<Port>) {
      if (value) port |= Port{1} << index;
      else port &= ~(Port{1} << index);
    } else {
      if (value) port[index / 32] |= 1u << (index % 32);
      else port[index / 32] &= ~(1u << (index % 32));
    }
  }

  uint64_t rtl_source(unsigned index) const {
    return uint64_t{dut_->cmp_sources[2 * index]} | uint64_t{dut_->cmp_sources[2 * index + 1]} << 32;
  }

  TapBeat rtl_tap(unsigned tap, bool valid) const {
    TapBeat beat;
    beat.valid = valid;
    for (unsigned stream = 0; stream < 2; ++stream) {
      for (unsigned sample = 0; sample < 16; ++sample) {
        const uint32_t word = dut_->cmp_taps[(tap * 2 + stream) * 16 + sample];
        CaptureSample& out = stream == 0 ? beat.x[sample] : beat.y[sample];
        out.re = static_cast<int16_t>(word & 0xFFFF);
        out.im = static_cast<int16_t>(word >> 16);
      }
    }
    return beat;
  }

  uint64_t rtl_target(unsigned index) const {
    return uint64_t{dut_->cmp_targets[2 * index]} | uint64_t{dut_->cmp_targets[2 * index + 1]} << 32;
  }

  void edge() {
    dut_->clk = 0;
    dut_->eval();
    edge_high();
  }

  void edge_high() {
    dut_->clk = 1;
    dut_->eval();
    context_->timeInc(1);
  }

  void compare(const Csr& model, const ApbIn& in, const std::string& where) {
    if (!error_.empty()) return;
    const ApbOut out = model.outputs(in);
    auto check = [&](const std::string& name, uint64_t expected, uint64_t seen) {
      if (error_.empty() && expected != seen)
        error_ = where + ": " + name + " expected " + hex(expected) + " seen " + hex(seen);
    };
    check("pready", out.pready, dut_->pready);
    check("pslverr", out.pslverr, dut_->pslverr);
    if (out.known) check("prdata", out.prdata, dut_->prdata);
    check("irq", model.irq(), dut_->irq);
    for (unsigned index = 0; index < regs::TARGET_COUNT; ++index)
      check(std::string("csr_all_cfg.") + regs::targets[index], model.cfg(index), rtl_target(index));
    const CsrEqTapReq tap = model.eq_tap();
    check("csr_eq_tap.snap", tap.snap, dut_->tap_snap);
    check("csr_eq_tap.load", tap.load, dut_->tap_load);
    check("csr_eq_tap.write", tap.write, dut_->tap_write);
    check("csr_eq_tap.index", tap.index, dut_->tap_index);
    if (tap.write != 0) {
      check("csr_eq_tap.data_re", static_cast<uint32_t>(tap.data_re) & 0xFFFFFFu, dut_->tap_data_re);
      check("csr_eq_tap.data_im", static_cast<uint32_t>(tap.data_im) & 0xFFFFFFu, dut_->tap_data_im);
    }
  }

  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vnsy_csr_cmp_wrap> dut_;
  std::vector<uint32_t> noise_;
  std::vector<bool> flags_;
  std::string error_;
  std::array<int32_t, 32> snapshot_{};
  int32_t read_re_ = 0;
  int32_t read_im_ = 0;
  bool eq_pending_ = false;
  CaptureCount count_;
};

int register_named(const char* name) {
  for (unsigned index = 0; index < regs::REGISTER_COUNT; ++index) {
    if (std::string(name) == regs::registers[index].name) return static_cast<int>(index);
  }
  return -1;
}

uint32_t offset_of(const char* name) {
  const int index = register_named(name);
  if (index < 0) {
    std::printf("FAIL register %s is not in the table\n", name);
    std::exit(1);
  }
  return regs::registers[index].offset;
}

uint32_t capture_ram_base() {
  for (unsigned index = 0; index < regs::WINDOW_COUNT; ++index) {
    if (std::string("CAPTURE_RAM") == regs::windows[index].name) return regs::windows[index].base;
  }
  std::printf("FAIL window CAPTURE_RAM is not in the table\n");
  std::exit(1);
}

// address mix: registers of the table, a few favoured ones, reserved areas and anything
uint32_t random_address(nsy_cmp::Random& random, const std::vector<uint32_t>& favoured, double favoured_share) {
  const double pick = random.uniform();
  uint32_t addr;
  if (pick < favoured_share && !favoured.empty()) {
    addr = favoured[random.range(0, static_cast<int64_t>(favoured.size()) - 1)];
  } else if (pick < 0.8) {
    addr = regs::registers[random.range(0, regs::REGISTER_COUNT - 1)].offset;
  } else if (pick < 0.85) {
    // the windows, the tap window and the capture RAM
    const regs::Window& window = regs::windows[random.range(0, regs::WINDOW_COUNT - 1)];
    addr = window.base + static_cast<uint32_t>(random.range(0, window.size - 1));
  } else if (pick < 0.9) {
    const regs::Reserved& area = regs::reserved[random.range(0, regs::RESERVED_COUNT - 1)];
    addr = area.base + static_cast<uint32_t>(random.range(0, area.size - 1));
  } else {
    addr = static_cast<uint32_t>(random.bits(16));
  }
  return (addr & ~3u) | static_cast<uint32_t>(random.bits(2));
}

uint32_t random_data(nsy_cmp::Random& random) {
  switch (random.range(0, 5)) {
    case 0:
      return 0;
    case 1:
      return 0xFFFFFFFFu;
    case 2:
      return random.bits(1) ? 0x00800000u : 0xFF800000u;
    default:
      return static_cast<uint32_t>(random.bits(32));
  }
}

unsigned random_strobe(nsy_cmp::Random& random) {
  switch (random.range(0, 3)) {
    case 0:
      return static_cast<unsigned>(random.bits(4));
    case 1:
      return 1u << random.range(0, 3);
    default:
      return 0xF;
  }
}

Transfer random_transfer(nsy_cmp::Random& random, const std::vector<uint32_t>& favoured, double favoured_share,
                         double back_to_back) {
  Transfer transfer;
  transfer.addr = random_address(random, favoured, favoured_share);
  transfer.write = random.bits(1);
  transfer.data = random_data(random);
  transfer.strb = random_strobe(random);
  transfer.prot = static_cast<unsigned>(random.bits(3));
  transfer.back_to_back = random.uniform() < back_to_back;
  transfer.gap = static_cast<unsigned>(random.range(0, 3));
  return transfer;
}

// wide status renewed now and then, events and frame starts rare, frame lock
// held for long stretches, other flags random
std::function<void(nsy_cmp::Random&, uint64_t, Sources&)> status_drive(double renew, double event) {
  auto locked = std::make_shared<bool>(false);
  // flags added to the table later draw from a stream of their own, so that the stimulus
  // of every case stays as it was drawn
  auto later = std::make_shared<nsy_cmp::Random>(0x52454e55u);
  return [renew, event, locked, later](nsy_cmp::Random& random, uint64_t, Sources& sources) {
    sources.renew = random.uniform() < renew;
    if (random.uniform() < 0.01) *locked = !*locked;
    sources.tap_valid = static_cast<unsigned>(random.bits(5));
    for (unsigned index = 0; index < regs::SOURCE_COUNT; ++index) {
      if (regs::source_wide[index]) continue;
      const std::string name = regs::sources[index];
      const bool is_event = name.find(".ev_") != std::string::npos || name.find(".slip") != std::string::npos ||
                            name == "fsy_sup_sts.frame_start";
      if (name == "fsy_sup_sts.locked") {
        sources.flags[index] = *locked;
      } else if (name == "fsy_sup_sts.renumbered") {
        sources.flags[index] = later->uniform() < 0.5;
      } else {
        sources.flags[index] = random.uniform() < (is_event ? event : 0.5);
      }
    }
  };
}

std::vector<uint32_t> offsets(std::initializer_list<const char*> names) {
  std::vector<uint32_t> list;
  for (const char* name : names) list.push_back(offset_of(name));
  return list;
}

std::vector<uint32_t> mode_offsets() {
  std::vector<uint32_t> list;
  for (unsigned index = 0; index < regs::REGISTER_COUNT; ++index) {
    if (regs::registers[index].reg_class == regs::Class::mode) list.push_back(regs::registers[index].offset);
  }
  return list;
}

// the capture case runs over several seeds, NSY_CMP_SEED picks a single one
std::vector<uint64_t> capture_seeds() {
  const char* text = std::getenv("NSY_CMP_SEED");
  if (text == nullptr) return {61, 62, 63, 64, 65, 66, 67, 68};
  char* end = nullptr;
  const uint64_t seed = std::strtoull(text, &end, 0);
  if (*text == '\0' || *end != '\0') {
    std::printf("FAIL NSY_CMP_SEED %s is not a number\n", text);
    std::exit(1);
  }
  return {seed};
}

uint32_t random_word(int n) { return static_cast<uint32_t>((n * 2654435761u) % 8192) * 4; }

// model alone against the timing sentences of the nsy_csr chapter
void chapter_timing(nsy_cmp::Tally& tally) {
  Csr model;
  const uint32_t irq_status = offset_of("IRQ_STATUS");
  const uint32_t irq_enable = offset_of("IRQ_ENABLE");

  // cause to irq in two clocks, the enabling write to irq in two clocks
  model.write(irq_enable, regs::registers[register_named("IRQ_ENABLE")].mask);
  model.pulse("sup_csr_sts.ev_lock");
  model.idle();
  bool timing = !model.irq();
  model.idle();
  timing = timing && model.irq();
  tally.check(timing, "chapter_timing: irq not two clocks after the cause");

  ApbResult status = model.read(irq_status);
  tally.check(status.data == 1 && !status.pslverr, "chapter_timing: IRQ_STATUS after ev_lock reads " + hex(status.data));

  // write one to clear, a cause in the clearing clock wins
  ApbIn in;
  in.psel = true;
  in.pwrite = true;
  in.paddr = irq_status;
  in.pwdata = 1;
  in.pstrb = 0xF;
  model.clock(in);
  in.penable = true;
  model.pulse("sup_csr_sts.ev_lock");
  model.clock(in);
  tally.check(model.stored(irq_status) == 1, "chapter_timing: a cause in the clearing clock lost");
  model.write(irq_status, 1);
  tally.check(model.stored(irq_status) == 0, "chapter_timing: write one did not clear");

  // mode fields five clocks after the RETUNE write, a write in the copy clock stays pending
  const uint32_t mode = offset_of("MODE");
  model.write(mode, 3);
  tally.check(model.cfg("mode") == 0 && model.read(mode).data == 3, "chapter_timing: a mode write reached csr_all_cfg");
  model.write(offset_of("COMMAND"), 1);
  bool pulse = model.retune();
  model.idle();
  pulse = pulse && !model.retune() && model.cfg("mode") == 0;
  model.write(mode, 1);
  pulse = pulse && model.cfg("mode") == 0;
  model.idle();
  tally.check(pulse && model.cfg("mode") == 3, "chapter_timing: retune pulse or mode copy out of place");
  tally.check(model.read(mode).data == 1 && model.cfg("mode") == 3,
              "chapter_timing: a mode write in the copy clock was not left pending");

  // errors
  tally.check(model.read(offset_of("COMMAND")).pslverr, "chapter_timing: COMMAND read did not fail");
  tally.check(model.write(offset_of("ID"), 0), "chapter_timing: ID write did not fail");
  tally.check(model.read(regs::reserved[0].base).pslverr, "chapter_timing: reserved read did not fail");

  // tunables wait for a frame start under frame lock, and apply two clocks after
  // the write without it
  const uint32_t cpe = offset_of("CPE");
  model.set_source("fsy_sup_sts.locked", 1);
  model.write(cpe, 0x11);
  model.idle(20);
  bool shadow = model.cfg("cpe.win_len") == 0x20 && model.read(cpe).data == 0x11;
  model.pulse("fsy_sup_sts.frame_start");
  model.idle();
  shadow = shadow && model.cfg("cpe.win_len") == 0x11;
  tally.check(shadow, "chapter_timing: tunable not held to the frame start");

  in = ApbIn();
  in.psel = true;
  in.pwrite = true;
  in.paddr = cpe;
  in.pwdata = 0x22;
  in.pstrb = 0xF;
  model.clock(in);
  in.penable = true;
  model.pulse("fsy_sup_sts.frame_start");
  model.clock(in);
  model.idle(3);
  shadow = model.cfg("cpe.win_len") == 0x11;
  model.pulse("fsy_sup_sts.frame_start");
  model.idle();
  tally.check(shadow && model.cfg("cpe.win_len") == 0x22,
              "chapter_timing: a tunable write in the clock of a frame start did not wait for the next");

  model.set_source("fsy_sup_sts.locked", 0);
  model.write(cpe, 0x33);
  shadow = model.cfg("cpe.win_len") == 0x22;
  model.idle();
  tally.check(shadow && model.cfg("cpe.win_len") == 0x33, "chapter_timing: unlocked tunable not two clocks after the write");

  // the snapshot command is high in the completing clock only
  if (model.cfg("stats_snapshot") == 0) {
    in = ApbIn();
    in.psel = true;
    in.pwrite = true;
    in.paddr = offset_of("COMMAND");
    in.pwdata = 2;
    in.pstrb = 0x1;
    model.clock(in);
    in.penable = true;
    const bool during = model.cfg("stats_snapshot") == 1;
    model.clock(in);
    tally.check(during && model.cfg("stats_snapshot") == 0, "chapter_timing: snapshot not in the completing clock alone");
  }

  // STAMP_TIME halves from one stamp
  model.set_source("sup_csr_sts.stamp_time", 0x1111222233334444ull);
  const uint32_t low = model.read(offset_of("STAMP_TIME_LO")).data;
  model.set_source("sup_csr_sts.stamp_time", 0x5555666677778888ull);
  const uint32_t high = model.read(offset_of("STAMP_TIME_HI")).data;
  tally.check(low == 0x33334444u && high == 0x11112222u, "chapter_timing: STAMP_TIME halves not held");
}

TapBeat symbol_beat(unsigned n) {
  TapBeat beat;
  beat.valid = true;
  for (unsigned k = 0; k < 8; ++k) {
    beat.x[k].re = static_cast<int16_t>(static_cast<int>((8 * n + k) % 1000) - 500);
    beat.x[k].im = static_cast<int16_t>(static_cast<int>((5 * n + k) % 1000) - 500);
    beat.y[k].re = static_cast<int16_t>(static_cast<int>((3 * n + k) % 1000) - 500);
    beat.y[k].im = static_cast<int16_t>(static_cast<int>((7 * n + k) % 1000) - 500);
  }
  return beat;
}

uint32_t entry_word(const CaptureSample& sample) {
  return (static_cast<uint32_t>(sample.im) << 16) | (static_cast<uint32_t>(sample.re) & 0xFFFFu);
}

// model alone against the capture rules of the nsy_csr chapter at tap 4
void chapter_capture(nsy_cmp::Tally& tally) {
  Csr model;
  const uint32_t command = offset_of("COMMAND");
  const uint32_t control = offset_of("CAPTURE_CTRL");
  const uint32_t status = offset_of("CAPTURE_STATUS");
  const uint32_t window = capture_ram_base();
  unsigned next_beat = 0;
  auto present = [&](unsigned n, bool flush = false) {
    model.set_tap(4, symbol_beat(n));
    model.set_eq_tap(CsrEqTapRsp{}, flush);
    model.idle();
    model.set_eq_tap(CsrEqTapRsp{}, false);
  };
  auto run_to_done = [&]() {
    for (unsigned n = 0; n < 1100 && model.capture_state() == 2; ++n) present(next_beat++);
    model.idle(2);
  };
  auto entry = [&](uint32_t start, unsigned k) { return model.read(window + 4 * ((start + k) % 8192)).data; };

  // trigger between the two beats of a row
  model.write(control, 4);
  model.write(command, 0x4);
  model.idle();
  const unsigned first = next_beat++;
  present(first);
  model.write(command, 0x8);
  const unsigned at_trigger = next_beat++;
  present(at_trigger);
  run_to_done();
  uint32_t value = model.read(status).data;
  uint32_t start = value >> 16;
  tally.check((value & 7u) == 7u, "chapter_capture: trigger inside a row gives CAPTURE_STATUS " + hex(value));
  tally.check(entry(start, 0) == entry_word(symbol_beat(first).x[0]) &&
                  entry(start, 8) == entry_word(symbol_beat(at_trigger).x[0]),
              "chapter_capture: first symbol at the trigger is not entry 8 with HALF set");

  // a flush restarts the pairing, and a mid-row STREAM change gives a mixed row
  model.write(control, 4 | 1u << 16);
  model.write(command, 0x4);
  model.idle();
  present(next_beat++);
  const unsigned after_flush = next_beat++;
  present(after_flush, true);
  model.write(control, 4 | 1u << 4 | 1u << 16);
  const unsigned upper = next_beat++;
  present(upper);
  model.write(command, 0x8);
  model.idle();
  run_to_done();
  value = model.read(status).data;
  start = value >> 16;
  tally.check((value & 7u) == 3u, "chapter_capture: trigger between rows gives CAPTURE_STATUS " + hex(value));
  tally.check(entry(start, 0) == entry_word(symbol_beat(after_flush).x[0]) &&
                  entry(start, 8) == entry_word(symbol_beat(upper).y[0]),
              "chapter_capture: the row after a flush and a STREAM change is not the flush beat on X and the next on Y");

  // a capture that meets a reserved tap holds until the next arm, which returns it to idle
  model.write(control, 4);
  model.write(command, 0x4);
  model.idle();
  model.write(control, 5);
  model.write(command, 0x8);
  model.idle();
  bool held = model.capture_state() == 1;
  model.write(control, 4);
  model.write(command, 0x8);
  for (unsigned n = 0; n < 1100; ++n) present(next_beat++);
  held = held && model.capture_state() == 1;
  tally.check(held, "chapter_capture: a capture that met TAP 5 left the armed state without an arm");
  model.write(control, 6);
  model.write(command, 0x4);
  model.idle();
  const ApbResult read = model.read(window);
  tally.check(model.capture_state() == 0 && !read.pslverr && (model.read(status).data & 7u) == 0,
              "chapter_capture: an arm at TAP 6 did not return to idle with the window readable");

  // an arm ends a hold in its own clock, so a row presented with it is the oldest kept
  model.write(control, 1 | 1u << 16);
  model.write(command, 0x4);
  model.idle();
  model.write(control, 7);
  model.idle(3);
  model.write(control, 1 | 1u << 16);
  held = model.capture_state() == 1;
  model.write(command, 0x4);
  const unsigned with_arm = next_beat++;
  model.set_tap(1, symbol_beat(with_arm));
  model.idle();
  model.write(command, 0x8);
  const unsigned after_trigger = next_beat;
  for (unsigned n = 0; n < 1100 && model.capture_state() != 3; ++n) {
    model.set_tap(1, symbol_beat(next_beat++));
    model.idle();
  }
  model.idle(2);
  value = model.read(status).data;
  start = value >> 16;
  tally.check(held && (value & 7u) == 3u && entry(start, 0) == entry_word(symbol_beat(with_arm).x[0]) &&
                  entry(start, 16) == entry_word(symbol_beat(after_trigger).x[0]),
              "chapter_capture: after a hold at TAP 7 the row of the arm clock is not the oldest entry");
}

}  // namespace

int main(int argc, char** argv) {
  nsy_tb::keep_arguments(argc, argv);
  nsy_cmp::Tally tally;
  const char* only = std::getenv("NSY_CMP_CASE");

  const std::vector<uint32_t> interrupt = offsets({"IRQ_STATUS", "IRQ_ENABLE"});
  const std::vector<uint32_t> stamp = offsets({"STAMP_TIME_LO", "STAMP_TIME_HI", "STAMP_FRAME"});
  std::vector<uint32_t> retune = mode_offsets();
  for (int n = 0; n < 4; ++n) retune.push_back(offset_of("COMMAND"));

  std::vector<Case> cases;
  cases.push_back({"reset_values", 1, regs::REGISTER_COUNT,
                   [](nsy_cmp::Random&, unsigned n) {
                     Transfer transfer;
                     transfer.addr = regs::registers[n].offset;
                     return transfer;
                   },
                   [](nsy_cmp::Random&, uint64_t, Sources&) {}});
  for (uint64_t seed : {11, 12, 13}) {
    cases.push_back({"random_traffic_" + std::to_string(seed), seed, 3000,
                     [](nsy_cmp::Random& random, unsigned) { return random_transfer(random, {}, 0.0, 0.5); },
                     status_drive(0.1, 0.01)});
  }
  cases.push_back({"interrupts", 21, 3000,
                   [interrupt](nsy_cmp::Random& random, unsigned) {
                     Transfer transfer = random_transfer(random, interrupt, 0.7, 0.7);
                     if (random.bits(1)) transfer.data = static_cast<uint32_t>(random.bits(32)) & 0x1FFu;
                     return transfer;
                   },
                   status_drive(0.2, 0.05)});
  cases.push_back({"retune", 31, 3000,
                   [retune](nsy_cmp::Random& random, unsigned) {
                     Transfer transfer = random_transfer(random, retune, 0.8, 0.8);
                     if (transfer.write && random.bits(1)) transfer.data |= 1;
                     return transfer;
                   },
                   status_drive(0.05, 0.01)});
  cases.push_back({"status_every_clock", 41, 2000,
                   [stamp](nsy_cmp::Random& random, unsigned) {
                     Transfer transfer = random_transfer(random, stamp, 0.5, 0.9);
                     transfer.write = random.uniform() < 0.1;
                     return transfer;
                   },
                   status_drive(1.0, 0.02)});
  for (uint64_t seed : capture_seeds()) {
    std::vector<uint32_t> capture = offsets({"COMMAND", "CAPTURE_CTRL", "CAPTURE_STATUS", "IRQ_STATUS"});
    for (int n = 0; n < 4; ++n) capture.push_back(capture_ram_base() + static_cast<uint32_t>(random_word(n)));
    cases.push_back({"capture_" + std::to_string(seed), seed, 4000,
                     [capture](nsy_cmp::Random& random, unsigned) {
                       Transfer transfer = random_transfer(random, capture, 0.7, 0.5);
                       if (Csr::decode(transfer.addr) >= static_cast<int>(regs::REGISTER_COUNT))
                         transfer.addr = capture_ram_base() + static_cast<uint32_t>(random.range(0, 8191)) * 4;
                       if (transfer.write && transfer.addr == offset_of("COMMAND"))
                         transfer.data = random.bits(3) == 0 ? 0x4 : (random.bits(2) == 0 ? 0x8 : transfer.data & ~0xCu);
                       if (transfer.write && transfer.addr == offset_of("CAPTURE_CTRL"))
                         transfer.data = static_cast<uint32_t>(random.bits(32)) & 0x01F0FFFFu;
                       return transfer;
                     },
                     status_drive(0.05, 0.002)});
  }
  {
    // mostly tap 4, with stream changes, arms at tap 5 and triggers inside a row
    const uint32_t command = offset_of("COMMAND");
    const uint32_t control = offset_of("CAPTURE_CTRL");
    const uint32_t status = offset_of("CAPTURE_STATUS");
    const uint32_t irq_status = offset_of("IRQ_STATUS");
    auto reserved_tap = std::make_shared<bool>(false);
    cases.push_back({"capture_symbols", 71, 20000,
                     [=](nsy_cmp::Random& random, unsigned) {
                       Transfer transfer;
                       transfer.gap = static_cast<unsigned>(random.range(0, 3));
                       transfer.back_to_back = random.uniform() < 0.3;
                       const double pick = random.uniform();
                       if (pick < 0.02 && *reserved_tap) {
                         // leave a reserved tap by an arm only, so a held capture does not meet a live tap
                         transfer.write = true;
                         transfer.addr = command;
                         transfer.data = 0x4;
                         *reserved_tap = false;
                       } else if (pick < 0.02) {
                         const unsigned pick_tap = static_cast<unsigned>(random.bits(3));
                         const uint32_t tap = pick_tap == 0   ? static_cast<uint32_t>(random.range(5, 7))
                                              : pick_tap == 1 ? static_cast<uint32_t>(random.range(0, 3))
                                                              : 4u;
                         *reserved_tap = tap > 4;
                         transfer.write = true;
                         transfer.addr = control;
                         transfer.data = tap | static_cast<uint32_t>(random.bits(1)) << 4 |
                                         static_cast<uint32_t>(random.bits(2)) << 8 |
                                         static_cast<uint32_t>(random.bits(1) ? random.range(0, 511) : random.range(400, 511)) << 16;
                       } else if (pick < 0.035) {
                         transfer.write = true;
                         transfer.addr = command;
                         // every command after a switch to a reserved tap is an arm
                         transfer.data = random.bits(3) == 0 || *reserved_tap ? 0x4 : 0x8;
                       } else if (pick < 0.04) {
                         transfer.write = true;
                         transfer.addr = capture_ram_base() + static_cast<uint32_t>(random.range(0, 8191)) * 4;
                         transfer.data = static_cast<uint32_t>(random.bits(32));
                       } else if (pick < 0.45) {
                         transfer.addr = status;
                       } else if (pick < 0.5) {
                         transfer.write = random.bits(1);
                         transfer.addr = irq_status;
                         transfer.data = static_cast<uint32_t>(random.bits(32));
                       } else {
                         transfer.addr = capture_ram_base() + static_cast<uint32_t>(random.range(0, 8191)) * 4;
                       }
                       return transfer;
                     },
                     status_drive(0.3, 0.0005), 0.0, true});
  }
  cases.push_back({"reset_in_transfer", 51, 3000,
                   [](nsy_cmp::Random& random, unsigned) { return random_transfer(random, {}, 0.0, 0.6); },
                   status_drive(0.1, 0.02), 0.01});

  Bench bench;
  for (const Case& test : cases) {
    if (only && test.name != only) continue;
    const std::string error = bench.run(test);
    if (error.empty()) {
      std::printf("PASS %s\n", test.name.c_str());
      tally.pass();
    } else {
      tally.fail(test.name + ": " + error);
    }
  }
  if (!only || std::string(only) == "chapter_timing") chapter_timing(tally);
  if (!only || std::string(only) == "chapter_capture") chapter_capture(tally);
  return tally.finish();
}
