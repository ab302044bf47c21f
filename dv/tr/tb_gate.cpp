#include <cstdint>
#include <cstdio>
#include <memory>
#include <random>
#include <vector>

#include "Vnsy_tr_gate.h"
#include "verilated.h"

namespace {

constexpr int kLanes = 16;
constexpr int kInLanes = kLanes + 1;
constexpr int kDepth = 3 * kLanes;
constexpr int kFullFill = 24;
constexpr int kDeferFill = 28;

struct Score {
  long passed = 0;
  long failed = 0;
  int reported = 0;
  void check(bool ok, const char *what, long beat, long long got, long long want) {
    if (ok) {
      passed++;
      return;
    }
    failed++;
    if (reported++ < 20) {
      std::printf("  check failed at beat %ld: %s (got %lld, want %lld)\n", beat, what, got, want);
    }
  }
};

struct Slot {
  uint8_t word;
  bool marker;
  bool slip;
};

// slip gate and repacker fill reference
struct GateRef {
  bool armed = false;
  bool cool = false;
  int remaining = 0;
  int phase = 0;
  bool pend_slip = false;
  bool pend_marker = false;
  uint32_t slip_count = 0;
  int fill = 0;
  int last_m = 0;
  long lo_equals_n = 0;

  void flush() {
    const long seen = lo_equals_n;
    *this = GateRef{};
    lo_equals_n = seen;
  }

  bool full() const { return fill >= kFullFill; }

  std::vector<Slot> step(const std::vector<Slot> &lanes, bool defer, bool &start) {
    const int n = static_cast<int>(lanes.size());
    int lo = 0;
    int cnt = 0;
    bool done = false;
    const bool was_full = full();
    start = false;
    if (remaining > 0) {
      cnt = std::min(remaining, n);
      remaining -= cnt;
      done = remaining == 0;
    } else if (armed && !(defer && fill <= kDeferFill)) {
      lo = (16 - phase) % 16;
      if (lo == n) lo_equals_n++;
      if (lo < n) {
        cnt = std::min(16, n - lo);
        remaining = 16 - cnt;
        start = true;
        armed = false;
        done = remaining == 0;
      }
    }
    if (!armed && remaining == 0 && !start && !done && !cool && was_full) armed = true;
    cool = done;

    std::vector<Slot> out;
    bool dropped_marker = false;
    for (int i = 0; i < n; i++) {
      if (i >= lo && i < lo + cnt) {
        dropped_marker |= lanes[i].marker;
      } else {
        out.push_back({lanes[i].word, lanes[i].marker, false});
      }
    }
    const int m = static_cast<int>(out.size());
    pend_marker |= dropped_marker;
    if (done) pend_slip = true;
    if (pend_slip && m > lo) {
      out[lo].slip = true;
      out[lo].marker |= pend_marker;
      pend_slip = false;
      pend_marker = false;
    }
    phase = (phase + m) % 16;
    if (start) slip_count++;

    // the repacker takes the survivors of the previous beat
    fill += last_m;
    if (fill >= kLanes) fill -= kLanes;
    last_m = m;
    return out;
  }
};

}  // namespace

int main(int argc, char **argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  auto dut = std::make_unique<Vnsy_tr_gate>(context.get());
  Score score;
  GateRef ref;
  std::mt19937 rng(11);
  const long beats = 200000;

  auto tick = [&]() {
    dut->clk = 0;
    dut->eval();
    dut->clk = 1;
    dut->eval();
  };

  dut->rst_n = 0;
  dut->beat_en = 0;
  dut->flush = 0;
  dut->in_live = 0;
  dut->in_count = 0;
  dut->repack_full = 0;
  dut->defer = 0;
  tick();
  dut->rst_n = 1;
  tick();

  // full beats raise the fill to the arming level, the counts of armed beats
  // are drawn at random, and defer comes in bursts so that the gate stays
  // armed over several counts
  int defer_left = 0;
  long beat = 0;
  long max_fill = 0;
  while (beat < beats) {
    dut->flush = 0;
    if (rng() % 5 == 0) {
      dut->beat_en = 0;
      tick();
      continue;
    }
    if (rng() % 20000 == 0) {
      dut->flush = 1;
      dut->beat_en = 1;
      tick();
      ref.flush();
      continue;
    }
    if (defer_left > 0) {
      defer_left--;
    } else if (rng() % 40 == 0) {
      defer_left = 8 + static_cast<int>(rng() % 40);
    }
    const bool defer = defer_left > 0;
    int n = 17;
    if (ref.armed || rng() % 10 == 0) {
      n = static_cast<int>(rng() % (kInLanes + 1));
    }
    const bool live = rng() % 50 != 0;
    const int count = live ? n : 0;

    std::vector<Slot> lanes;
    for (int i = 0; i < kInLanes; i++) {
      const uint8_t word = static_cast<uint8_t>(rng());
      const bool marker = rng() % 8 == 0;
      dut->in_word[i / 4] = (dut->in_word[i / 4] & ~(0xFFu << (8 * (i % 4)))) |
                            (static_cast<uint32_t>(word) << (8 * (i % 4)));
      if (marker) {
        dut->in_marker |= 1u << i;
      } else {
        dut->in_marker &= ~(1u << i);
      }
      if (i < count) lanes.push_back({word, marker, false});
    }
    dut->in_live = live;
    dut->in_count = static_cast<uint8_t>(n);
    dut->defer = defer;
    dut->repack_full = ref.full();
    dut->beat_en = 1;

    bool start = false;
    const std::vector<Slot> want = ref.step(lanes, defer, start);
    tick();
    beat++;

    const int m = static_cast<int>(want.size());
    score.check(dut->out_count == m, "survivor count", beat, dut->out_count, m);
    for (int i = 0; i < m && i < static_cast<int>(dut->out_count); i++) {
      const uint8_t word = static_cast<uint8_t>(dut->out_word[i / 4] >> (8 * (i % 4)));
      const bool marker = (dut->out_marker >> i) & 1u;
      const bool slip = (dut->out_slip >> i) & 1u;
      score.check(word == want[i].word, "survivor word", beat, word, want[i].word);
      score.check(marker == want[i].marker, "survivor marker", beat, marker, want[i].marker);
      score.check(slip == want[i].slip, "survivor slip", beat, slip, want[i].slip);
    }
    score.check(dut->slip_start == start, "slip start", beat, dut->slip_start, start);
    score.check(dut->slip_count == ref.slip_count, "slip count", beat, dut->slip_count, ref.slip_count);
    score.check(ref.fill + m <= kDepth, "repacker room", beat, ref.fill + m, kDepth);
    if (ref.fill > max_fill) max_fill = ref.fill;
  }

  // the run must reach a drop point that falls exactly on the end of a beat
  score.check(ref.lo_equals_n > 0, "armed beats with lo equal to n", beat, ref.lo_equals_n, 1);
  std::printf("%ld beats, %u slips since the last flush, %ld armed beats with lo = n, largest fill %ld\n",
              beat, ref.slip_count, ref.lo_equals_n, max_fill);
  std::printf("%ld passed, %ld failed\n", score.passed, score.failed);
  dut->final();
  return score.failed ? 1 : 0;
}
