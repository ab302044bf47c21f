#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <vector>

#include "nsy_model_beats.h"
#include "nsy_model_cfe.h"

namespace nsy_model {

struct CpeCfg {
  uint8_t win_len = 64;
  bool pilots_on = false;
  uint16_t pilot_spacing = 64;
};

struct CpeSts {
  uint16_t vv_mag = 0;
  bool slip = false;
  bool resolved = false;
  uint16_t slip_count = 0;
  bool operator==(const CpeSts& other) const {
    return vv_mag == other.vv_mag && slip == other.slip && resolved == other.resolved &&
           slip_count == other.slip_count;
  }
};

class Cpe {
 public:
  // loss budget only: mth powers, angles and the derotation in floating point
  void set_float(bool on) { float_form_ = on; }

  static constexpr unsigned LATENCY = 34;
  static constexpr unsigned CAUSAL_LATENCY = 18;

  struct Out {
    SymBeat beat;
    CpeSts sts;
    // stream exchange mark passed on with the beat, dp modes only
    bool exchange = false;
    // y row reload mark passed on with the beat, dp modes only
    bool reload = false;
  };

  struct Causal {
    std::array<uint16_t, STREAMS> phase{};
  };

  Cpe() { reset(); }

  // state after a flush, the pulse history of fsy_cpe_amb is kept
  void reset();

  // every cycle, ahead of step for a beat accepted in the same cycle
  void cycle(const FsyCpeAmb& amb, const FsyCpeRef& ref = FsyCpeRef());

  // one accepted beat j with its stream exchange and reload marks, fills output beat j - 34
  // and the causal estimate of beat j - 18
  void step(const SymBeat& in, Mode mode, const CpeCfg& cfg, const Fade& fade, bool& out_valid, Out& out,
            bool& causal_valid, Causal& causal, bool exchange = false, bool reload = false);

  // a cycle with the flush high at the port, a cycle ahead of the unit's own flush, after any
  // step of the cycle: the slip count clears, also in the status of a beat formed in it
  void port_flush(Out& out);

  uint64_t beats() const { return beats_.size(); }

 private:
  bool float_form_ = false;
  struct Vector {
    int64_t re = 0;
    int64_t im = 0;
  };

  MPower sum(unsigned stream, int64_t first, int64_t last) const;
  Out finish(uint64_t n, Mode mode, const CpeCfg& cfg);
  void clear_windows();
  void pilot_stage(uint64_t n, const FsyCpeRef& ref, Mode mode, const CpeCfg& cfg, bool faded, bool cleared);

  std::vector<SymBeat> beats_;
  std::vector<bool> faded_;
  // y row reload mark per accepted beat, dp modes only
  std::vector<bool> reloaded_;
  // window length sampled with each accepted beat
  std::vector<unsigned> lengths_;
  // crossing bit per accepted beat, lane 0 holds input stream Y while it is set
  std::vector<bool> crossing_;
  std::array<std::vector<MPower>, STREAMS> prefix_;
  std::array<int64_t, STREAMS> theta_{};
  std::array<uint16_t, STREAMS> phi_{};
  std::array<uint8_t, STREAMS> quadrant_{};
  bool resolved_ = false;
  bool pending_ = false;
  uint64_t pending_beat_ = 0;
  std::array<uint8_t, STREAMS> pending_quadrant_{};
  uint64_t formed_ = 0;
  bool formed_now_ = false;
  bool amb_before_ = false;
  uint16_t slip_count_ = 0;

  // pilot-aided correction
  FsyCpeRef ref_read_;
  std::deque<std::array<uint8_t, STREAMS>> rotations_;
  std::array<std::deque<Vector>, STREAMS> window_;
  std::array<uint8_t, STREAMS> sector_{};
  bool anchored_ = false;
  bool decision_ = false;
  std::array<uint8_t, STREAMS> decision_quadrant_{};
  unsigned since_ = 0;
  bool held_ = false;
  bool held_resolved_ = false;
  std::array<Vector, STREAMS> held_product_{};
};

}  // namespace nsy_model
