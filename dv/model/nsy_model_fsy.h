#pragma once

#include <array>
#include <cstdint>
#include <optional>
#include <vector>

#include "nsy_model_beats.h"

namespace nsy_model {

enum class FsyState : uint8_t { search = 0, verify = 1, lock = 2, hold = 3 };

struct FsyCfg {
  uint32_t frame_len = 1024;
  uint8_t thresh_mult = 0x60;
  uint8_t verify_win = 2;
  uint64_t pattern_a = PATTERN_A_RESET;
  uint64_t pattern_b = PATTERN_B_RESET;
  bool pilots_on = false;
  uint16_t pilot_spacing = 64;
  uint8_t miss_limit = 4;
  uint8_t map_lead = 48;
};

struct FsyCtl {
  bool flush = false;
  bool hold = false;
  bool keep = false;
  uint32_t coast_rate = 0;
  uint8_t coast_shift = 0;
};

struct FsySts {
  FsyState state = FsyState::search;
  bool locked = false;
  uint32_t fnum = 0xffffffffu;
  bool frame_start = false;
  uint16_t start_tag = 0;
  uint8_t start_didx = 0;
  uint8_t start_sidx = 0;
  uint16_t start_mu = 0;
  uint8_t start_lane = 0;
  bool degenerate = false;
  bool renumbered = false;
};

class Fsy {
 public:
  static constexpr unsigned STEP_LATENCY = 6;
  static constexpr unsigned OUTPUT_LATENCY = 8;
  // the free coast ends in the clock of this step after the flush
  static constexpr unsigned FREE_END_STEP = 0;
  // Q in the first clock of a free coast, four beats of 8 symbols in 2^-28 symbols
  static constexpr uint64_t FREE_LEAD = uint64_t{32} << 28;

  // results of step s, shown after the edge accepting beat s + 6 (output beat s - 1 one beat later)
  struct Step {
    FsySts sts;
    FsyCpeAmb amb;
    EqMap map;
    bool defer = false;
    bool has_output = false;
    FrmBeat out;
    // pilot report of the output beat, shown with it on fsy_cpe_ref
    FsyCpeRef report;
  };

  Fsy() { reset(); }

  void reset();

  // a flush clock; with keep set a numbered count survives it
  void flush(bool keep);

  // One accepted beat. The steps are run as soon as their beat is in, except in a free
  // coast, where they wait for the clock that ends it, after every free step. The steps run
  // are returned in order.
  std::vector<Step> step(const SymBeat& in, Mode mode, const FsyCfg& cfg, const FsyCtl& ctl, const Fade& fade,
                         bool exchange = false, bool reload = false);

  // Every clock, after flush() and step() of that clock, with the registered ain_fsy_valid
  // and controls. Returns the beat of a free step made in this clock, which the unit
  // presents in the next clock.
  std::optional<FrmBeat> clock(bool ain_valid, const FsyCfg& cfg, const FsyCtl& ctl);

  // fsy_sup_sts while a free coast runs, after the edge of a clock with a free step
  FsySts free_status() const;
  bool free_coast() const { return free_coast_; }

  // fsy_cpe_timing after the edge that accepts beat t, from the state after step t - 7
  FsyCpeTiming timing(uint64_t t, const FsyCfg& cfg) const;

  // fsy_cpe_ref after the edge that accepts beat t, the map bit from the exchange mark of beat t - 7
  FsyCpeRef ref(uint64_t t, const FsyCfg& cfg) const;

  // beats accepted since reset or the last flush
  uint64_t beats() const { return accepted_; }

 private:
  struct Candidate {
    bool valid = false;
    unsigned lane = 0;
    uint32_t metric = 0;
    uint32_t pos = 0;
    unsigned stream = 0;
    std::array<uint8_t, STREAMS> quadrant{};
    bool b_found = false;
    int d = 0;
    bool degenerate = false;
    bool unpaired = false;
    // symbols by which the requested map delays stream a, and the frame end with it
    unsigned map_step = 0;
  };
  struct Decision {
    uint64_t step;
    bool hit;
    bool blind;
    Candidate best;
  };
  struct Correction {
    uint64_t first;
    uint64_t last;
    bool map;
    std::array<uint8_t, STREAMS> quadrant{};
    bool swap = false;
    int d = 0;
    // beat first of a hit that steps by its map keeps its erase bits
    bool keep_first = false;
  };
  struct PilotCheck {
    bool active = false;
    bool decided = false;
    uint64_t arm_step = 0;
    uint64_t apply_step = 0;
    unsigned count = 0;
    int delta = 0;
    // beat of the first pilot, from whose report nsy_cpe resolves
    uint64_t first_beat = 0;
    // sums before and after the beat where that resolution applies, by offset
    std::array<std::array<int64_t, 3>, 2> sum_re{};
    std::array<std::array<int64_t, 3>, 2> sum_im{};
  };
  struct Flywheel {
    FsyState state = FsyState::search;
    uint32_t pos = 0;
    uint32_t fnum = 0xffffffffu;
    // numbered count: the count of the beat tagged at pos is pos + lag
    bool numbered = false;
    uint32_t lag = 0;
  };
  struct Kept {
    uint32_t last_time = 0;
    int32_t last_advance = 0;
    bool resume = false;
    // symbols of the free steps since the step that set last_time
    uint32_t free_symbols = 0;
  };
  struct Pending {
    SymBeat in;
    Mode mode;
    FsyCfg cfg;
    FsyCtl ctl;
    Fade fade;
    bool exchange;
    bool reload;
  };
  // what a kept flush keeps, after a step; the unit runs step s with beat s + 6, so a
  // flush keeps the state after step n - 7 of the n beats accepted
  struct Snapshot {
    Flywheel fly;
    uint16_t prbs = PRBS_SEED_X;
    uint16_t prbs_y = PRBS_SEED_Y;
    Kept kept;
    bool renumbered = false;
    uint32_t coasted = 0;
    int64_t drift_sum = 0;
    bool drift_pending = false;
    FsySts start;
  };
  Snapshot snapshot() const;
  void restore(const Snapshot& last);

  Step run_step(const SymBeat& in, Mode mode, const FsyCfg& cfg, const FsyCtl& ctl, const Fade& fade, bool exchange,
                bool reload);
  FrmBeat free_step(const FsyCfg& cfg);

  uint32_t corr_metric(unsigned stream, int64_t end, uint64_t pattern, bool qpsk, uint8_t& quadrant) const;
  void advance(uint32_t amount, const FsyCfg& cfg);
  void handover(uint64_t s, const Candidate& cand, bool quadrant_pulse, Mode mode, const FsyCfg& cfg,
                Step& result, bool hit = false);
  FrmBeat output(uint64_t b, const FrmSide& tags, bool erase_all) const;
  const Correction* map_correction(uint64_t b) const;
  void shift_prbs();
  void unshift_prbs();
  int64_t check_metric(int offset, bool qpsk) const;
  FsyCpeRef report(uint64_t b, const FrmSide& tags, int pilot_lane, bool sign_x, bool sign_y, bool trusted,
                   Mode mode, const FsyCfg& cfg) const;

  std::vector<SymBeat> raw_;
  std::vector<bool> faded_;
  // exchange mark per accepted beat, dp modes only
  std::vector<bool> exchanged_;
  // y row reload mark per accepted beat, dp modes only
  std::vector<bool> reloaded_;
  std::array<std::array<std::vector<uint64_t>, 2>, STREAMS> words_;
  std::vector<uint32_t> acc_hist_;
  uint32_t acc_ = 0;
  uint32_t run_ = 0;
  uint32_t clean_steps_ = 0;

  Flywheel fly_;
  std::vector<Flywheel> fly_hist_;
  std::vector<FsyCpeRef> report_hist_;
  unsigned misses_ = 0;
  bool checked_ = false;
  bool window_blind_ = false;
  Candidate window_best_;
  std::vector<Decision> decisions_;
  uint32_t prev_lane0_fnum_ = 0;
  bool prev_tagged_ = false;
  bool prev_raised_ = false;
  bool degenerate_ = false;
  // the last detection or hit found no pattern B and was not degenerate
  bool unpaired_ = false;
  FsySts start_;
  EqMap map_;
  std::vector<Correction> corrections_;
  uint16_t prbs_ = PRBS_SEED_X;
  uint16_t prbs_y_ = PRBS_SEED_Y;
  bool trusted_ = true;
  PilotCheck check_;
  bool faded_since_handover_ = false;
  // reload flag, a marked beat tagged since the last hand-over
  bool reload_since_handover_ = false;
  Kept kept_;
  bool renumbered_ = false;
  // symbols coasted since the count was last confirmed, with an allowance per restart
  uint32_t coasted_ = 0;
  // drift of the count summed over the preambles taken since the last verified one
  int64_t drift_sum_ = 0;
  bool drift_pending_ = false;
  Snapshot epoch_;
  std::array<Snapshot, 8> snapshots_{};
  // beats still to erase after a realign, which nsy_cpe sees 10 beats late
  unsigned realign_left_ = 0;

  uint64_t accepted_ = 0;
  uint64_t accepted_before_clock_ = 0;
  // free coast through a kept flush, its first clock and the accumulator Q in 2^-28 symbols
  bool free_coast_ = false;
  bool free_first_ = false;
  uint64_t free_acc_ = 0;
  std::vector<Pending> pending_;
};

}  // namespace nsy_model
