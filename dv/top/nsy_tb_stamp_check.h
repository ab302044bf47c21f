#pragma once

#include <algorithm>
#include <cmath>
#include <cstdint>
#include <cstdio>
#include <deque>
#include <functional>
#include <vector>

#include "Vnsy_top.h"
#include "Vnsy_top___024root.h"
#include "nsy_channel.h"
#include "nsy_model_fsy.h"
#include "nsy_model_top.h"
#include "nsy_regs.h"
#include "nsy_tb_bench.h"

// a frame stamp as the ports gave it, placed on the converter samples of the testbench's channel
struct StampRecord {
  uint64_t cycle = 0;
  uint32_t frame = 0;
  uint64_t time = 0;
  uint32_t sidx = 0;
  uint32_t mu = 0;
  // converter sample of the stamped point, negative when the testbench cannot place it
  double sample = -1.0;
  // taken under frame lock with the timing loop in its tracking gear
  bool judged = true;
  uint64_t flushes = 0;
  // the frame start came from a detection in search, as the nsy_fsy model made it
  bool detection = false;
  // the stamp that the nsy_fsy model's frame start and the testbench's time log give
  bool modelled = false;
  uint32_t want_frame = 0;
  uint64_t want_time = 0;
  uint32_t want_sidx = 0;
  uint32_t want_mu = 0;
};

#define STAMP_PROBE(name) (top.rootp->nsy_top__DOT__u_tb_probe__DOT__probe_##name)

// Expected stamps from the nsy_fsy model and a time log kept by the testbench. Output
// beat j of nsy_ddc enters the log in the clock after its input beat (j + 1) D - 1 + 9 + 4n,
// input beats counted from the flush, at log address j mod 256, with the time_in of that clock.
// nsy_ddc and nsy_fsy register their flush, so the count and the pending frame starts restart
// on the port flush of the clock before.
class StampExpect {
 public:
  // every cycle before the edge, with the frame starts the model has reported so far
  void cycle(const Vnsy_top& top, std::deque<nsy_model::Top::FsyStart>& starts, uint64_t now) {
    const bool reset = !STAMP_PROBE(rst_sync_n);
    const bool ddc_flush = ddc_flush_q_;
    ddc_flush_q_ = !reset && STAMP_PROBE(ddc_flush);
    if (reset || ddc_flush) {
      inputs_ = 0;
      times_.clear();
    } else if (STAMP_PROBE(ain_valid)) {
      const unsigned dec_log2 = STAMP_PROBE(ddc_dec_log2);
      const uint64_t delay = 9 + 4 * dec_log2;
      const uint64_t dec = uint64_t{1} << dec_log2;
      const uint64_t count = ++inputs_;
      if (count >= delay + dec && (count - delay) % dec == 0) times_.push_back(now + 1);
    }
    const bool fsy_flush = fsy_flush_q_;
    fsy_flush_q_ = !reset && STAMP_PROBE(fsy_flush);
    if (reset || fsy_flush) pending_.clear();
    while (!starts.empty()) {
      pending_.push_back(starts.front());
      starts.pop_front();
    }
    step_recip_ = STAMP_PROBE(tr_step_recip);
  }

  // The nsy_sup chapter moves the start sideband of lane 0 by L symbols of step_recip
  // and reads the log at the resulting beat.
  void fill(StampRecord& stamp) {
    if (pending_.empty()) return;
    const nsy_model::FsySts sts = pending_.front().sts;
    stamp.detection = pending_.front().detection;
    pending_.pop_front();
    const uint32_t pos = (static_cast<uint32_t>(sts.start_sidx) << 16) + sts.start_mu + sts.start_lane * step_recip_;
    const unsigned didx = (sts.start_didx + (pos >> 20)) & 0xFFu;
    stamp.want_sidx = (pos >> 16) & 0xFu;
    stamp.want_mu = pos & 0xFFFFu;
    // at a detection fnum is that of a later beat, which already carries the detected frame
    stamp.want_frame = sts.fnum + (sts.start_lane != 0 && !stamp.detection ? 1u : 0u);
    if (times_.empty()) return;
    const std::size_t last = times_.size() - 1;
    const std::size_t back = (last - didx) & 0xFFu;
    if (back > last) return;
    stamp.want_time = times_[last - back];
    stamp.modelled = true;
  }

 private:
  uint64_t inputs_ = 0;
  bool ddc_flush_q_ = false;
  bool fsy_flush_q_ = false;
  std::vector<uint64_t> times_;
  std::deque<nsy_model::Top::FsyStart> pending_;
  uint32_t step_recip_ = 0;
};

inline uint32_t probe_stamp_sidx(const Vnsy_top& top) {
  return top.rootp->nsy_top__DOT__u_tb_probe__DOT__probe_stamp_sidx;
}

// Output sample m of nsy_ddc at decimation D = 2^n lies at DDC input sample D m - 6 (D - 1).
// The offset is counted from the first sample of the DDC input beat D j that opens output beat j.
inline double stamp_offset(uint32_t sidx, uint32_t mu, unsigned dec_log2) {
  const double dec = static_cast<double>(1u << dec_log2);
  return dec * (static_cast<double>(sidx) + static_cast<double>(mu) / 65536.0) - 6.0 * (dec - 1.0);
}

struct StampRegisters {
  uint32_t frame = 0;
  uint64_t time = 0;
  uint32_t frac = 0;
};

// read right after a stamp, before the next one can arrive
inline StampRegisters read_stamp_registers(const std::function<uint32_t(uint32_t)>& read) {
  StampRegisters regs;
  regs.frame = read(NSY_STAMP_FRAME_OFFSET);
  const uint32_t low = read(NSY_STAMP_TIME_LO_OFFSET);
  const uint32_t high = read(NSY_STAMP_TIME_HI_OFFSET);
  regs.time = (static_cast<uint64_t>(high) << 32) | low;
  regs.frac = read(NSY_STAMP_FRAC_OFFSET);
  return regs;
}

inline bool check_stamp_registers(Score& score, const StampRegisters& regs, const StampRecord& stamp) {
  const uint32_t want = (stamp.sidx << NSY_STAMP_FRAC_SIDX_SHIFT) | (stamp.mu << NSY_STAMP_FRAC_MU_SHIFT);
  const bool same = regs.frame == stamp.frame && regs.time == stamp.time && regs.frac == want;
  char text[240];
  std::snprintf(text, sizeof(text),
                "stamp registers: frame %u time %llu frac 0x%05x, ports frame %u time %llu sidx %u mu 0x%04x",
                regs.frame, static_cast<unsigned long long>(regs.time), regs.frac, stamp.frame,
                static_cast<unsigned long long>(stamp.time), stamp.sidx, stamp.mu);
  std::printf("     %s\n", text);
  score.check(same, text);
  return same;
}

struct StampRules {
  const nsy_env::Channel* channel = nullptr;
  uint32_t frame_len = 0;
  unsigned dec_log2 = 0;
  std::size_t min_stamps = 4;
  // transmitted frame minus frame number, from codewords matched to the transmitter
  bool offset_known = false;
  long frame_offset = 0;
  bool offset_required = false;
};

// Every stamp must equal the model stamp. Against the channel each judged stamp must name the
// first symbol of a transmitted frame within a quarter symbol, lie within half a DDC-output sample
// of its centre with mu within a quarter sample of the centre's fraction, and consecutive stamps
// must be one frame apart. The stamp of the detection ahead of the judged stamps must lie within
// half a symbol of a frame's first symbol and carry the numbering of the judged stamps.
inline void check_stamps(Score& score, const std::vector<StampRecord>& stamps, const StampRules& rules) {
  const nsy_env::Channel& channel = *rules.channel;
  const double dec = static_cast<double>(1u << rules.dec_log2);
  const double sps = channel.samples_per_symbol();
  const double period = (channel.symbol_time(rules.frame_len) - channel.symbol_time(0)) * nsy_env::kConverterRate;
  char text[280];

  // exactly the stamp of the chapter, every stamp
  long modelled = 0;
  long differ = 0;
  for (const StampRecord& stamp : stamps) {
    if (!stamp.modelled) continue;
    ++modelled;
    const bool same = stamp.frame == stamp.want_frame && stamp.time == stamp.want_time && stamp.sidx == stamp.want_sidx &&
                      stamp.mu == stamp.want_mu;
    if (!same && differ++ < 4)
      std::printf("FAIL: stamp frame %u time %llu sidx %u mu 0x%04x, model frame %u time %llu sidx %u mu 0x%04x\n",
                  stamp.frame, static_cast<unsigned long long>(stamp.time), stamp.sidx, stamp.mu, stamp.want_frame,
                  static_cast<unsigned long long>(stamp.want_time), stamp.want_sidx, stamp.want_mu);
  }
  std::snprintf(text, sizeof(text),
                "%ld of %zu stamps paired with a frame start of the nsy_fsy model and the testbench's time log, "
                "%ld differ in frame, time, sidx or mu",
                modelled, stamps.size(), differ);
  std::printf("     %s\n", text);
  score.check(modelled >= static_cast<long>(rules.min_stamps) && modelled == static_cast<long>(stamps.size()) &&
                  differ == 0,
              text);

  std::size_t placed = 0;
  long off_symbol = 0;
  long off_sample = 0;
  long off_mu = 0;
  long numbering = 0;
  double low = 1e30;
  double high = -1e30;
  double worst_mu = 0.0;
  bool have_offset = false;
  long offset = 0;
  for (const StampRecord& stamp : stamps) {
    if (!stamp.judged || stamp.sample < 0.0) continue;
    ++placed;
    const long frame = std::lround(stamp.sample / sps / rules.frame_len);
    const double centre = channel.symbol_time(static_cast<double>(frame) * rules.frame_len) * nsy_env::kConverterRate;
    const double error = stamp.sample - centre;
    const double error_ddc = error / dec;
    const double error_mu = error_ddc - std::round(error_ddc);
    std::printf("     stamp frame %u time %llu sidx %u mu 0x%04x: converter sample %.2f, transmitted frame %ld starts at "
                "%.2f, %+.3f symbols, %+.3f DDC-output samples, mu %+.3f\n",
                stamp.frame, static_cast<unsigned long long>(stamp.time), stamp.sidx, stamp.mu, stamp.sample, frame,
                centre, error / sps, error_ddc, error_mu);
    low = std::min(low, error / sps);
    high = std::max(high, error / sps);
    worst_mu = std::max(worst_mu, std::fabs(error_mu));
    off_symbol += std::fabs(error / sps) >= 0.5;
    off_sample += std::fabs(error_ddc) > 0.5;
    off_mu += std::fabs(error_mu) > 0.25;
    if (!have_offset) {
      have_offset = true;
      offset = frame - static_cast<long>(stamp.frame);
    } else if (frame - static_cast<long>(stamp.frame) != offset) {
      ++numbering;
    }
  }
  // the detection that each run of judged stamps follows: on the first symbol of a transmitted frame
  // and numbered like the stamps that follow it
  long detections = 0;
  long detections_wrong = 0;
  for (std::size_t i = 0; i < stamps.size(); ++i) {
    const StampRecord& stamp = stamps[i];
    if (!stamp.detection) continue;
    bool leads = false;
    for (std::size_t k = i + 1; k < stamps.size() && !stamps[k].detection && stamps[k].flushes == stamp.flushes; ++k)
      leads |= stamps[k].judged && stamps[k].sample >= 0.0;
    if (!leads) continue;
    ++detections;
    if (stamp.sample < 0.0 || !have_offset) {
      ++detections_wrong;
      std::printf("FAIL: stamp of the detection of frame %u cannot be placed on the channel\n", stamp.frame);
      continue;
    }
    const long frame = std::lround(stamp.sample / sps / rules.frame_len);
    const double centre = channel.symbol_time(static_cast<double>(frame) * rules.frame_len) * nsy_env::kConverterRate;
    const double error = (stamp.sample - centre) / sps;
    const bool right = std::fabs(error) < 0.5 && frame - static_cast<long>(stamp.frame) == offset;
    detections_wrong += !right;
    std::printf("     %sstamp of the detection: frame %u, transmitted frame %ld, %+.3f symbols from its start, "
                "numbered %ld ahead where the judged stamps are %ld ahead\n",
                right ? "" : "FAIL: ", stamp.frame, frame, error, frame - static_cast<long>(stamp.frame), offset);
  }
  std::snprintf(text, sizeof(text),
                "%ld detection stamps ahead of the judged stamps, %ld off the first symbol of a transmitted frame or "
                "numbered unlike the judged stamps",
                detections, detections_wrong);
  std::printf("     %s\n", text);
  score.check(detections > 0 && detections_wrong == 0, text);

  std::snprintf(text, sizeof(text), "%zu stamps under frame lock placed on the channel's converter samples, at least %zu",
                placed, rules.min_stamps);
  std::printf("     %s\n", text);
  score.check(placed >= rules.min_stamps, text);
  if (placed == 0) low = high = 0.0;
  std::snprintf(text, sizeof(text),
                "every stamp on the first symbol of a transmitted frame, within half a symbol of its centre: %ld not, "
                "errors %+.3f to %+.3f symbols",
                off_symbol, low, high);
  score.check(placed > 0 && off_symbol == 0, text);
  std::snprintf(text, sizeof(text),
                "timing error of the stamped symbol against the channel %+.3f to %+.3f symbols, bound a quarter symbol",
                low, high);
  std::printf("     %s\n", text);
  score.check(placed > 0 && low >= -0.25 && high <= 0.25, text);
  std::snprintf(text, sizeof(text), "stamp errors spread over %.3f symbols, at most 0.1", high - low);
  score.check(placed > 0 && high - low <= 0.1, text);
  std::snprintf(text, sizeof(text),
                "stamped point within 0.5 DDC-output samples (%g converter samples) of the symbol centre: %ld not",
                0.5 * dec, off_sample);
  std::printf("     %s\n", text);
  score.check(placed > 0 && off_sample == 0, text);
  std::snprintf(text, sizeof(text),
                "stamp mu within 0.25 DDC-output samples of the fraction of the symbol centre: %ld not, worst %.3f",
                off_mu, worst_mu);
  std::printf("     %s\n", text);
  score.check(placed > 0 && off_mu == 0, text);
  std::snprintf(text, sizeof(text), "transmitted frame minus stamp_frame constant: %ld changes", numbering);
  score.check(have_offset && numbering == 0, text);
  if (rules.offset_known) {
    std::snprintf(text, sizeof(text), "stamped frames %ld ahead of their numbers, delivered codewords %ld ahead", offset,
                  rules.frame_offset);
    score.check(have_offset && offset == rules.frame_offset, text);
  } else if (rules.offset_required) {
    score.check(false, "no codeword aligned, so the stamp numbers cannot be compared with the transmitted frames");
  } else {
    std::printf("     no delivered codeword matched a transmitted frame, so the stamp numbering is checked for "
                "consistency only\n");
  }

  // consecutive stamps, in DDC-output samples
  long pairs = 0;
  long breaks = 0;
  double worst = 0.0;
  for (std::size_t i = 1; i < stamps.size(); ++i) {
    const StampRecord& a = stamps[i - 1];
    const StampRecord& b = stamps[i];
    if (!a.judged || !b.judged || a.flushes != b.flushes || a.sample < 0.0 || b.sample < 0.0) continue;
    if (b.frame != a.frame + 1) {
      ++breaks;
      continue;
    }
    worst = std::max(worst, std::fabs(b.sample - a.sample - period) / dec);
    ++pairs;
  }
  std::snprintf(text, sizeof(text),
                "%ld pairs of consecutive stamps, spacing %.3f DDC-output samples, worst error %.3f (bound 0.25), "
                "%ld frame number breaks",
                pairs, period / dec, worst, breaks);
  std::printf("     %s\n", text);
  score.check(pairs + 1 >= static_cast<long>(rules.min_stamps) && worst <= 0.25 && breaks == 0, text);
}
