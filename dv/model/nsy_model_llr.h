#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <set>
#include <vector>

#include "nsy_model_beats.h"

namespace nsy_model {

struct LlrCfg {
  uint16_t n_cw = 16384;
  uint8_t noise_shift = 5;
  bool pilots_on = false;
  uint16_t pilot_spacing = 64;
  uint32_t frame_len = 1024;
};

struct LlrSts {
  uint16_t snr = 0;
  uint32_t drop_count = 0;
  uint32_t discard_count = 0;
  uint32_t cw_count = 0;
};

using Codeword = std::vector<LlrBeat>;

// what one cycle's placement did to the codeword grid, for the FIFO model
struct LlrEvents {
  struct Beat {
    uint64_t cw;
    unsigned beat;
  };
  struct Last {
    uint64_t cw;
    unsigned beat;
    unsigned zeros;
  };
  std::vector<Beat> reached;
  std::vector<Beat> completed;
  std::vector<Last> last;
  std::vector<uint64_t> cut;
  void clear() {
    reached.clear();
    completed.clear();
    last.clear();
    cut.clear();
  }
};

// LLR path, frame placement and codeword cutting. The reference sequence holds every
// committed codeword, and LlrFifo names the ones a stall drops from it.
class Llr {
 public:
  static constexpr unsigned PLACE_LATENCY = 4;
  static constexpr unsigned GAIN_LATENCY = 12;
  // longest skip filled with erasures, within a frame or over its end
  static constexpr unsigned MAX_SKIP = 16;

  struct Gain {
    bool valid = false;
    uint32_t mantissa = 0;
    unsigned shift = 0;
    uint16_t snr = 0;
  };

  Llr() { reset(); }

  // reset clears the counters as well
  void reset();

  // first cycle of a flush, with the configuration then in force
  void flush(const LlrCfg& cfg);

  // one accepted beat
  void step(const FrmBeat& in, Mode mode, const LlrCfg& cfg, const Fade& unlock = Fade{});

  static Gain estimate(uint64_t sum_abs, uint64_t sum_sq, unsigned log2_count, unsigned noise_shift);
  static int8_t llr(int value, const Gain& gain);

  // loss budget only: a decided rail never rounds to a zero LLR
  void set_float(bool on) { float_form_ = on; }

  std::deque<Codeword>& codewords() { return codewords_; }
  std::deque<uint64_t>& codeword_ids() { return codeword_ids_; }
  const LlrEvents& events() const { return events_; }
  uint64_t committed() const { return committed_; }
  uint32_t discard_count() const { return discard_count_; }
  uint32_t erased_symbol_count() const { return erased_symbol_count_; }
  uint32_t erased_frame_count() const { return erased_frame_count_; }
  uint16_t snr() const { return gain_.snr; }

 private:
  bool float_form_ = false;
  struct Lane {
    SymClass cls;
    uint32_t pos;
    uint32_t fnum;
    unsigned count;
    unsigned streams;
    std::array<int8_t, 4> llr;
    std::array<bool, 4> forced;
  };
  struct Pending {
    std::array<Lane, SYM_PER_BEAT> lanes;
  };
  enum class Track { idle, run, discard };

  void place_lane(const Lane& lane, const LlrCfg& cfg);
  void put(int8_t value, bool erased, const LlrCfg& cfg);
  void close_open(const LlrCfg& cfg);
  void end_frame(bool normal, const LlrCfg& cfg);
  bool payload_position(uint32_t pos, const LlrCfg& cfg) const;
  void count_position(bool erased, unsigned streams);
  void count_frame_end();

  uint64_t beat_ = 0;
  uint64_t sum_abs_ = 0;
  uint64_t sum_sq_ = 0;
  unsigned qualified_ = 0;
  Gain gain_;
  std::deque<std::pair<uint64_t, Gain>> gain_queue_;
  // completed blocks whose gain is formed with a later beat, which supplies noise_shift
  struct Block {
    uint64_t form_beat = 0;
    uint64_t sum_abs = 0;
    uint64_t sum_sq = 0;
    unsigned log2_count = 0;
  };
  std::deque<Block> blocks_;
  std::deque<Pending> pipe_;

  Track track_ = Track::idle;
  uint32_t frame_ = 0;
  uint32_t expected_ = 0;
  uint64_t index_ = 0;
  // llrs of the last frame that ended normally since reset or flush
  uint64_t frame_llrs_ = 0;
  bool frame_llrs_valid_ = false;
  bool preamble_seen_ = false;
  unsigned bits_ = 1;

  std::vector<int8_t> open_llr_;
  std::vector<bool> open_erased_;
  uint32_t open_frame_ = 0;

  std::deque<Codeword> codewords_;
  uint64_t committed_ = 0;
  uint32_t discard_count_ = 0;
  uint32_t erased_symbol_count_ = 0;
  uint32_t erased_frame_count_ = 0;
  uint32_t frame_placed_ = 0;
  uint32_t frame_erased_ = 0;
  std::deque<uint64_t> codeword_ids_;
  uint64_t next_cw_ = 0;
  uint64_t open_cw_ = 0;
  LlrEvents events_;
};

// store-and-forward FIFO at cycle level: write buffer of 8 beats, a writer of up to four beats
// per clock, array of 512 words, reader with up to 3 words in flight or waiting and one output register
class LlrFifo {
 public:
  static constexpr unsigned BUFFER_BEATS = 8;
  static constexpr unsigned WRITES_PER_CLOCK = 4;
  static constexpr unsigned ARRAY_WORDS = 512;
  static constexpr unsigned READ_AHEAD = 3;

  // one clock cycle with this cycle's placement (null when nothing was placed)
  void cycle(const LlrEvents* events, bool ready);

  bool dropped(uint64_t cw) const { return dropped_.count(cw) != 0; }
  uint64_t commits() const { return commits_; }
  bool valid() const { return out_valid_; }

 private:
  struct Entry {
    uint64_t cw;
    unsigned beat;
    bool complete;
    bool last;
    unsigned zeros;
  };
  struct Word {
    uint64_t cw;
    unsigned zeros;
  };

  void forget(uint64_t cw);

  std::deque<Entry> buffer_;
  std::set<uint64_t> dropped_;
  uint64_t writing_cw_ = 0;
  std::vector<Word> writing_;
  std::deque<Word> committed_;
  unsigned held_ = 0;
  std::vector<Word> in_flight_;
  std::deque<Word> waiting_;
  bool out_valid_ = false;
  unsigned zeros_pending_ = 0;
  uint64_t commits_ = 0;
};

}  // namespace nsy_model
