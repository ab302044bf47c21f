#include <algorithm>
#include <cstdint>
#include <cstdio>
#include <random>
#include <vector>

#include "nsy_model_ain.h"
#include "nsy_regs.h"
#include "nsy_tb_bench.h"

namespace {

using nsy_model::AdcBeat;
using nsy_model::Ain;
using nsy_model::AinCfg;
using nsy_model::AinCtl;
using nsy_model::Fade;
using nsy_model::SmpBeat;

constexpr int kRows = 512;
constexpr int kRowSamples = 16;
constexpr int kSamples = kRows * kRowSamples;
constexpr uint32_t kPreRows = 40;
constexpr uint32_t kStateArmed = 1;
constexpr uint32_t kStateTriggered = 2;
constexpr uint32_t kStateDone = 3;

// AIN_AGC at its reset value with the AGC off, so the gain stays at unity
constexpr uint32_t kAinAgc = NSY_AIN_AGC_RESET & ~NSY_AIN_AGC_EN_MASK;

struct TapBeat {
  uint64_t clock;
  SmpBeat beat;
};

int32_t rail(uint32_t word, int shift) { return static_cast<int16_t>(static_cast<uint16_t>(word >> shift)); }

void idle(Bench& bench, int cycles) {
  for (int cycle = 0; cycle < cycles; ++cycle) bench.tick();
}

}  // namespace

int run_capture(uint64_t seed) {
  Bench bench(seed);
  Score score;
  std::mt19937_64 rng(seed * 7919 + 13);
  Vnsy_top& top = bench.top();

  // converter words, recorded with the clock they were accepted in
  bool driving = false;
  std::vector<uint64_t> accept_clocks;
  std::vector<AdcBeat> accepted;
  bench.set_driver([&] {
    top.m_axis_tready = 1;
    top.adc_valid = driving && (rng() % 4) != 0;
    AdcBeat beat;
    for (int lane = 0; lane < 4; ++lane) {
      for (int sample = 0; sample < 16; ++sample) beat.lane[lane][sample] = static_cast<int8_t>(rng() % 201 - 100);
    }
    for (int word = 0; word < 16; ++word) {
      uint32_t value = 0;
      for (int byte = 0; byte < 4; ++byte) {
        int lane = word / 4;
        int sample = (word % 4) * 4 + byte;
        value |= static_cast<uint32_t>(static_cast<uint8_t>(beat.lane[lane][sample])) << (8 * byte);
      }
      top.adc_data[word] = value;
    }
    if (top.adc_valid && top.rst_n) {
      accept_clocks.push_back(bench.cycle());
      accepted.push_back(beat);
    }
  });

  idle(bench, 4);
  top.rst_n = 1;
  idle(bench, 4);

  // no acquisition timeout inside the run, and a fixed unity gain in nsy_ain
  ApbMaster<Vnsy_top>& apb = bench.apb();
  bool setup = apb.write(NSY_AIN_AGC_OFFSET, kAinAgc);
  for (uint32_t offset = NSY_SUP_TMO_AGC_OFFSET; offset <= NSY_SUP_TMO_FRAME_OFFSET; offset += 4)
    setup = apb.write(offset, NSY_SUP_TMO_AGC_MASK) && setup;
  setup = apb.write(NSY_IRQ_ENABLE_OFFSET, NSY_IRQ_ENABLE_CAPTURE_MASK) && setup;
  setup = apb.write(NSY_CAPTURE_CTRL_OFFSET, kPreRows << NSY_CAPTURE_CTRL_PRE_SHIFT) && setup;
  score.check(setup, "capture, interrupt, AGC and timeout setup writes complete");

  // the sequencer flush after reset ends before the first converter word
  idle(bench, 400);
  driving = true;
  idle(bench, 40);

  // arm
  uint32_t data = 0;
  apb.write(NSY_COMMAND_OFFSET, NSY_COMMAND_ARM_MASK);
  const uint64_t arm_clock = bench.cycle();
  idle(bench, 4);
  data = 0xdeadbeef;
  bool ok = apb.read(NSY_CAPTURE_RAM_BASE + 4 * 100, data);
  score.check(!ok && !apb.timed_out() && data == 0, "a window read while armed fails with pslverr and returns zero");
  apb.read(NSY_CAPTURE_STATUS_OFFSET, data);
  score.check((data & NSY_CAPTURE_STATUS_STATE_MASK) == kStateArmed, "CAPTURE_STATUS reads armed after the arm");
  idle(bench, 60);

  // trigger from software
  apb.write(NSY_COMMAND_OFFSET, NSY_COMMAND_TRIGGER_MASK);
  const uint64_t trigger_clock = bench.cycle();
  idle(bench, 4);
  data = 0xdeadbeef;
  ok = apb.read(NSY_CAPTURE_RAM_BASE + 4 * 8191, data);
  score.check(!ok && !apb.timed_out() && data == 0, "a window read while triggered fails with pslverr and returns zero");
  apb.read(NSY_CAPTURE_STATUS_OFFSET, data);
  score.check((data & NSY_CAPTURE_STATUS_STATE_MASK) == kStateTriggered, "CAPTURE_STATUS reads triggered after the trigger");
  top.eval();
  score.check(!top.irq, "irq low while the capture runs");

  // wait for done
  uint32_t status = 0;
  for (int poll = 0; poll < 2000; ++poll) {
    apb.read(NSY_CAPTURE_STATUS_OFFSET, status);
    if ((status & NSY_CAPTURE_STATUS_STATE_MASK) == kStateDone) break;
  }
  driving = false;
  score.check((status & NSY_CAPTURE_STATUS_STATE_MASK) == kStateDone, "the capture reaches done");
  const uint32_t start = (status & NSY_CAPTURE_STATUS_START_MASK) >> NSY_CAPTURE_STATUS_START_SHIFT;

  // interrupt raised, then cleared by a write of one
  uint32_t irq_status = 0;
  apb.read(NSY_IRQ_STATUS_OFFSET, irq_status);
  top.eval();
  score.check((irq_status & NSY_IRQ_STATUS_CAPTURE_MASK) != 0, "IRQ_STATUS.CAPTURE set at done");
  score.check(top.irq, "irq high with CAPTURE enabled");
  apb.write(NSY_IRQ_STATUS_OFFSET, NSY_IRQ_STATUS_CAPTURE_MASK);
  idle(bench, 2);
  apb.read(NSY_IRQ_STATUS_OFFSET, irq_status);
  top.eval();
  score.check((irq_status & NSY_IRQ_STATUS_CAPTURE_MASK) == 0, "IRQ_STATUS.CAPTURE cleared by writing one");
  score.check(!top.irq, "irq low after the clear");

  // expected tap beats, output n presented in the clock after beat n + 6 is accepted
  Ain ain;
  AinCfg cfg;
  cfg.dc_shift = (kAinAgc & NSY_AIN_AGC_DC_SHIFT_MASK) >> NSY_AIN_AGC_DC_SHIFT_SHIFT;
  cfg.agc_en = false;
  cfg.agc_attack = (kAinAgc & NSY_AIN_AGC_ATTACK_MASK) >> NSY_AIN_AGC_ATTACK_SHIFT;
  cfg.agc_decay = (kAinAgc & NSY_AIN_AGC_DECAY_MASK) >> NSY_AIN_AGC_DECAY_SHIFT;
  cfg.agc_target = (kAinAgc & NSY_AIN_AGC_TARGET_MASK) >> NSY_AIN_AGC_TARGET_SHIFT;
  std::vector<TapBeat> taps;
  for (size_t index = 0; index < accepted.size(); ++index) {
    SmpBeat out;
    if (ain.step(accepted[index], cfg, AinCtl{}, Fade{}, out)) taps.push_back({accept_clocks[index] + 1, out});
  }

  // rows of clocks A to T - 1 are the pre-trigger rows, the newest PRE of them kept
  const uint64_t armed_from = arm_clock;
  const uint64_t triggered_at = trigger_clock;
  std::vector<const SmpBeat*> pre;
  std::vector<const SmpBeat*> rows;
  for (const TapBeat& tap : taps) {
    if (tap.clock >= armed_from && tap.clock < triggered_at) pre.push_back(&tap.beat);
  }
  const size_t kept = std::min<size_t>(kPreRows, pre.size());
  rows.assign(pre.end() - kept, pre.end());
  for (const TapBeat& tap : taps) {
    if (tap.clock >= triggered_at && rows.size() < kRows) rows.push_back(&tap.beat);
  }
  std::printf("     %zu converter words, %zu pre-trigger rows of which %zu kept, START %u\n", accepted.size(),
              pre.size(), kept, start);
  score.check(rows.size() == kRows, "the harness drove enough words for a whole capture");
  score.check(pre.size() > kPreRows, "more pre-trigger rows written than PRE");

  // the ring starts at row 0 after reset
  const uint32_t start_expected = kRowSamples * ((pre.size() - kept) % kRows);
  char what[200];
  std::snprintf(what, sizeof(what), "CAPTURE_STATUS.START is 0x%x, expected 0x%x", start, start_expected);
  score.check(start == start_expected, what);

  // read back
  int mismatches = 0;
  int failed_reads = 0;
  for (int sample = 0; sample < kSamples && rows.size() == kRows; ++sample) {
    uint32_t address = NSY_CAPTURE_RAM_BASE + 4 * ((start + sample) % kSamples);
    uint32_t word = 0;
    if (!apb.read(address, word)) {
      ++failed_reads;
      continue;
    }
    const nsy_model::Cplx& want = rows[sample / kRowSamples]->x[sample % kRowSamples];
    if (rail(word, 0) != want.re || rail(word, 16) != want.im) {
      if (mismatches++ < 5)
        std::printf("FAIL: capture sample %d (word 0x%04x) reads 0x%08x, expected re %d im %d\n", sample,
                    address, word, want.re, want.im);
    }
  }
  std::snprintf(what, sizeof(what), "%d of %d captured samples differ from the converter words", mismatches,
                kSamples);
  score.check(rows.size() == kRows && mismatches == 0, what);
  score.check(failed_reads == 0, "every window read while done completes without pslverr");
  score.check(bench.assertion_failures() == 0, "bound checker assertions");
  return score.finish();
}
