#pragma once

#include <array>
#include <cstdint>
#include <string>
#include <type_traits>
#include <utility>
#include <vector>

namespace nsy_model {

// package widths
constexpr unsigned ADC_LANES = 4;
constexpr unsigned ADC_W = 8;
constexpr unsigned SMP_PER_BEAT = 16;
constexpr unsigned ADC_DATA_W = ADC_LANES * SMP_PER_BEAT * ADC_W;
constexpr unsigned SMP_W = 10;
constexpr unsigned TAG_W = 16;
constexpr unsigned DIDX_W = 8;
constexpr unsigned DEC_LOG2_W = 3;
constexpr unsigned DEC_LOG2_MAX = 6;
constexpr unsigned T2_PER_BEAT = 16;
constexpr unsigned SYM_PER_BEAT = 8;
constexpr unsigned SYM_W = 10;
constexpr unsigned STREAMS = 2;
constexpr unsigned SIDX_W = 4;
constexpr unsigned MU_W = 16;
constexpr unsigned PHASE_W = 16;
constexpr unsigned NCO_W = 32;
constexpr unsigned PREAMBLE_LEN = 64;
constexpr unsigned FRAME_LEN_MIN = 1024;
constexpr unsigned FRAME_LEN_MAX = 262144;
constexpr unsigned FLEN_W = 19;
constexpr unsigned POS_W = 18;
constexpr unsigned FNUM_W = 32;
constexpr unsigned PSPC_W = 13;
constexpr unsigned PRBS_W = 15;
constexpr unsigned PILOT_W = SYM_W + 1;
constexpr uint64_t PATTERN_A_RESET = 0x9e1a6a80fd1238deull;
constexpr uint64_t PATTERN_B_RESET = 0xb245ce6858454075ull;
constexpr uint16_t PRBS_SEED_X = 0x0001;
constexpr uint16_t PRBS_SEED_Y = 0x5555;
constexpr unsigned LLR_W = 6;
constexpr unsigned LLR_PER_BEAT = 32;
constexpr unsigned AXIS_DATA_W = LLR_W * LLR_PER_BEAT;
constexpr unsigned AXIS_USER_W = 2 + FNUM_W;
constexpr unsigned TIME_W = 64;

enum class Mode : uint8_t { sp_bpsk = 0, sp_qpsk = 1, dp_bpsk = 2, dp_qpsk = 3 };
enum class SymClass : uint8_t { idle = 0, preamble = 1, pilot = 2, payload = 3 };

inline bool mode_dp(Mode mode) { return (static_cast<unsigned>(mode) & 2u) != 0; }
inline bool mode_qpsk(Mode mode) { return (static_cast<unsigned>(mode) & 1u) != 0; }

inline int64_t sign_extend(uint64_t value, unsigned width) {
  const uint64_t sign = uint64_t{1} << (width - 1);
  const uint64_t masked = width >= 64 ? value : (value & ((uint64_t{1} << width) - 1));
  return static_cast<int64_t>(masked ^ sign) - static_cast<int64_t>(sign);
}

// bit cursors over 32-bit words, bit 0 of word 0 is the struct lsb
struct BitWriter {
  uint32_t* words;
  unsigned pos = 0;

  void put(unsigned width, uint64_t value) {
    for (unsigned bit = 0; bit < width; ++bit, ++pos) {
      const uint32_t mask = uint32_t{1} << (pos % 32);
      if ((value >> bit) & 1u) {
        words[pos / 32] |= mask;
      } else {
        words[pos / 32] &= ~mask;
      }
    }
  }
};

struct BitReader {
  const uint32_t* words;
  unsigned pos = 0;

  uint64_t get(unsigned width) {
    uint64_t value = 0;
    for (unsigned bit = 0; bit < width; ++bit, ++pos) {
      value |= uint64_t{(words[pos / 32] >> (pos % 32)) & 1u} << bit;
    }
    return value;
  }

  int64_t get_signed(unsigned width) { return sign_extend(get(width), width); }
};

// field dump used for first-mismatch reports
using FieldList = std::vector<std::pair<std::string, int64_t>>;

// beat structs, members in declaration order of nsy_pkg
struct Cplx {
  static constexpr unsigned WIDTH = 2 * SMP_W;
  int16_t im = 0;
  int16_t re = 0;
  bool operator==(const Cplx& other) const { return im == other.im && re == other.re; }
  bool operator!=(const Cplx& other) const { return !(*this == other); }
};

struct SmpSide {
  static constexpr unsigned WIDTH = 2 + TAG_W + DIDX_W;
  bool fade = false;
  bool marker = false;
  uint16_t tag = 0;
  uint8_t didx = 0;
  bool operator==(const SmpSide& other) const {
    return fade == other.fade && marker == other.marker && tag == other.tag && didx == other.didx;
  }
  bool operator!=(const SmpSide& other) const { return !(*this == other); }
};

struct SmpBeat {
  static constexpr unsigned WIDTH = SmpSide::WIDTH + 2 * SMP_PER_BEAT * Cplx::WIDTH;
  SmpSide side;
  std::array<Cplx, SMP_PER_BEAT> y{};
  std::array<Cplx, SMP_PER_BEAT> x{};
  bool operator==(const SmpBeat& other) const {
    return side == other.side && y == other.y && x == other.x;
  }
  bool operator!=(const SmpBeat& other) const { return !(*this == other); }
};

struct SymSide {
  static constexpr unsigned WIDTH = 3 + SYM_PER_BEAT + TAG_W + DIDX_W + SIDX_W + MU_W;
  bool fade = false;
  bool marker = false;
  bool slip = false;
  uint8_t erase = 0;
  uint16_t tag = 0;
  uint8_t didx = 0;
  uint8_t sidx = 0;
  uint16_t mu = 0;
  bool operator==(const SymSide& other) const {
    return fade == other.fade && marker == other.marker && slip == other.slip &&
           erase == other.erase && tag == other.tag && didx == other.didx && sidx == other.sidx &&
           mu == other.mu;
  }
  bool operator!=(const SymSide& other) const { return !(*this == other); }
};

struct T2Beat {
  static constexpr unsigned WIDTH = SymSide::WIDTH + 2 * T2_PER_BEAT * Cplx::WIDTH;
  SymSide side;
  std::array<Cplx, T2_PER_BEAT> y{};
  std::array<Cplx, T2_PER_BEAT> x{};
  bool operator==(const T2Beat& other) const {
    return side == other.side && y == other.y && x == other.x;
  }
  bool operator!=(const T2Beat& other) const { return !(*this == other); }
};

struct SymBeat {
  static constexpr unsigned WIDTH = SymSide::WIDTH + 2 * SYM_PER_BEAT * Cplx::WIDTH;
  SymSide side;
  std::array<Cplx, SYM_PER_BEAT> y{};
  std::array<Cplx, SYM_PER_BEAT> x{};
  bool operator==(const SymBeat& other) const {
    return side == other.side && y == other.y && x == other.x;
  }
  bool operator!=(const SymBeat& other) const { return !(*this == other); }
};

struct FrmSide {
  static constexpr unsigned WIDTH = 1 + FNUM_W + POS_W + 2 * SYM_PER_BEAT;
  bool tentative = false;
  uint32_t fnum = 0;
  uint32_t pos = 0;
  std::array<SymClass, SYM_PER_BEAT> cls{};
  bool operator==(const FrmSide& other) const {
    return tentative == other.tentative && fnum == other.fnum && pos == other.pos &&
           cls == other.cls;
  }
  bool operator!=(const FrmSide& other) const { return !(*this == other); }
};

struct FrmBeat {
  static constexpr unsigned WIDTH = FrmSide::WIDTH + SymBeat::WIDTH;
  FrmSide frm;
  SymBeat sym;
  bool operator==(const FrmBeat& other) const { return frm == other.frm && sym == other.sym; }
  bool operator!=(const FrmBeat& other) const { return !(*this == other); }
};

struct LlrBeat {
  static constexpr unsigned WIDTH = 3 + FNUM_W + LLR_PER_BEAT * LLR_W;
  bool last = false;
  uint32_t fnum = 0;
  bool erasure = false;
  bool cw_start = false;
  std::array<int8_t, LLR_PER_BEAT> llr{};
  bool operator==(const LlrBeat& other) const {
    return last == other.last && fnum == other.fnum && erasure == other.erasure &&
           cw_start == other.cw_start && llr == other.llr;
  }
  bool operator!=(const LlrBeat& other) const { return !(*this == other); }
};

struct Fade {
  static constexpr unsigned WIDTH = 2 + 2 * TAG_W;
  bool active = false;
  uint16_t onset = 0;
  bool ended = false;
  uint16_t finish = 0;
  bool operator==(const Fade& other) const {
    return active == other.active && onset == other.onset && ended == other.ended &&
           finish == other.finish;
  }
  bool operator!=(const Fade& other) const { return !(*this == other); }
};

inline bool tag_after(uint16_t tag, uint16_t ref_tag) {
  const uint16_t diff = static_cast<uint16_t>(tag - ref_tag);
  return (diff & 0x8000u) == 0;
}

inline bool tag_in_fade(const Fade& fade, uint16_t tag) {
  return fade.active && tag_after(tag, fade.onset) && !(fade.ended && tag_after(tag, fade.finish));
}

// unit-to-unit side structs
struct EqMap {
  static constexpr unsigned WIDTH = 6;
  bool valid = false;
  bool swap = false;
  uint8_t delay_x = 0;
  uint8_t delay_y = 0;
  bool operator==(const EqMap& other) const {
    return valid == other.valid && swap == other.swap && delay_x == other.delay_x &&
           delay_y == other.delay_y;
  }
  bool operator!=(const EqMap& other) const { return !(*this == other); }
};

struct CfeEqPhase {
  static constexpr unsigned WIDTH = 1 + 2 * PHASE_W;
  bool valid = false;
  uint16_t phase = 0;
  uint16_t step = 0;
  bool operator==(const CfeEqPhase& other) const {
    return valid == other.valid && phase == other.phase && step == other.step;
  }
  bool operator!=(const CfeEqPhase& other) const { return !(*this == other); }
};

struct CpeEqPhase {
  static constexpr unsigned WIDTH = 1 + STREAMS * PHASE_W;
  bool valid = false;
  std::array<uint16_t, STREAMS> phase{};
  bool operator==(const CpeEqPhase& other) const {
    return valid == other.valid && phase == other.phase;
  }
  bool operator!=(const CpeEqPhase& other) const { return !(*this == other); }
};

struct FsyCpeAmb {
  static constexpr unsigned WIDTH = 1 + 2 * STREAMS;
  bool valid = false;
  std::array<uint8_t, STREAMS> quadrant{};
  bool operator==(const FsyCpeAmb& other) const {
    return valid == other.valid && quadrant == other.quadrant;
  }
  bool operator!=(const FsyCpeAmb& other) const { return !(*this == other); }
};

// pilot times conjugate reference of one stream, PILOT_W-bit values
struct PilotProduct {
  bool present = false;
  int16_t re = 0;
  int16_t im = 0;
};

// fsy_cpe_ref_t, a pilot report and the stream-map boundary
struct FsyCpeRef {
  bool pilot = false;
  bool map = false;
  bool realign = false;
  std::array<PilotProduct, STREAMS> prod{};
  bool operator==(const FsyCpeRef& other) const {
    if (pilot != other.pilot || map != other.map || realign != other.realign) return false;
    for (unsigned u = 0; u < STREAMS; ++u) {
      const PilotProduct& a = prod[u];
      const PilotProduct& b = other.prod[u];
      if (a.present != b.present || a.re != b.re || a.im != b.im) return false;
    }
    return true;
  }
  bool operator!=(const FsyCpeRef& other) const { return !(*this == other); }
};

struct FsyCpeTiming {
  static constexpr unsigned WIDTH = 1 + FNUM_W + POS_W;
  bool locked = false;
  uint32_t fnum = 0;
  uint32_t pos = 0;
  bool operator==(const FsyCpeTiming& other) const {
    return locked == other.locked && fnum == other.fnum && pos == other.pos;
  }
  bool operator!=(const FsyCpeTiming& other) const { return !(*this == other); }
};

// writers, the last-declared member and element 0 of a packed array sit lowest
inline void write(BitWriter& out, const Cplx& value) {
  out.put(SMP_W, static_cast<uint64_t>(value.re));
  out.put(SMP_W, static_cast<uint64_t>(value.im));
}

template <std::size_t N>
inline void write(BitWriter& out, const std::array<Cplx, N>& values) {
  for (const Cplx& value : values) write(out, value);
}

inline void write(BitWriter& out, const SmpSide& value) {
  out.put(DIDX_W, value.didx);
  out.put(TAG_W, value.tag);
  out.put(1, value.marker);
  out.put(1, value.fade);
}

inline void write(BitWriter& out, const SmpBeat& value) {
  write(out, value.x);
  write(out, value.y);
  write(out, value.side);
}

inline void write(BitWriter& out, const SymSide& value) {
  out.put(MU_W, value.mu);
  out.put(SIDX_W, value.sidx);
  out.put(DIDX_W, value.didx);
  out.put(TAG_W, value.tag);
  out.put(SYM_PER_BEAT, value.erase);
  out.put(1, value.slip);
  out.put(1, value.marker);
  out.put(1, value.fade);
}

inline void write(BitWriter& out, const T2Beat& value) {
  write(out, value.x);
  write(out, value.y);
  write(out, value.side);
}

inline void write(BitWriter& out, const SymBeat& value) {
  write(out, value.x);
  write(out, value.y);
  write(out, value.side);
}

inline void write(BitWriter& out, const FrmSide& value) {
  for (SymClass cls : value.cls) out.put(2, static_cast<uint64_t>(cls));
  out.put(POS_W, value.pos);
  out.put(FNUM_W, value.fnum);
  out.put(1, value.tentative);
}

inline void write(BitWriter& out, const FrmBeat& value) {
  write(out, value.sym);
  write(out, value.frm);
}

inline void write(BitWriter& out, const LlrBeat& value) {
  for (int8_t llr : value.llr) out.put(LLR_W, static_cast<uint64_t>(llr));
  out.put(1, value.cw_start);
  out.put(1, value.erasure);
  out.put(FNUM_W, value.fnum);
  out.put(1, value.last);
}

inline void write(BitWriter& out, const Fade& value) {
  out.put(TAG_W, value.finish);
  out.put(1, value.ended);
  out.put(TAG_W, value.onset);
  out.put(1, value.active);
}

inline void write(BitWriter& out, const EqMap& value) {
  out.put(2, value.delay_y);
  out.put(2, value.delay_x);
  out.put(1, value.swap);
  out.put(1, value.valid);
}

inline void write(BitWriter& out, const CfeEqPhase& value) {
  out.put(PHASE_W, value.step);
  out.put(PHASE_W, value.phase);
  out.put(1, value.valid);
}

inline void write(BitWriter& out, const CpeEqPhase& value) {
  for (uint16_t phase : value.phase) out.put(PHASE_W, phase);
  out.put(1, value.valid);
}

inline void write(BitWriter& out, const FsyCpeAmb& value) {
  for (uint8_t quadrant : value.quadrant) out.put(2, quadrant);
  out.put(1, value.valid);
}

inline void write(BitWriter& out, const FsyCpeTiming& value) {
  out.put(POS_W, value.pos);
  out.put(FNUM_W, value.fnum);
  out.put(1, value.locked);
}

// readers
inline void read(BitReader& in, Cplx& value) {
  value.re = static_cast<int16_t>(in.get_signed(SMP_W));
  value.im = static_cast<int16_t>(in.get_signed(SMP_W));
}

template <std::size_t N>
inline void read(BitReader& in, std::array<Cplx, N>& values) {
  for (Cplx& value : values) read(in, value);
}

inline void read(BitReader& in, SmpSide& value) {
  value.didx = static_cast<uint8_t>(in.get(DIDX_W));
  value.tag = static_cast<uint16_t>(in.get(TAG_W));
  value.marker = in.get(1) != 0;
  value.fade = in.get(1) != 0;
}

inline void read(BitReader& in, SmpBeat& value) {
  read(in, value.x);
  read(in, value.y);
  read(in, value.side);
}

inline void read(BitReader& in, SymSide& value) {
  value.mu = static_cast<uint16_t>(in.get(MU_W));
  value.sidx = static_cast<uint8_t>(in.get(SIDX_W));
  value.didx = static_cast<uint8_t>(in.get(DIDX_W));
  value.tag = static_cast<uint16_t>(in.get(TAG_W));
  value.erase = static_cast<uint8_t>(in.get(SYM_PER_BEAT));
  value.slip = in.get(1) != 0;
  value.marker = in.get(1) != 0;
  value.fade = in.get(1) != 0;
}

inline void read(BitReader& in, T2Beat& value) {
  read(in, value.x);
  read(in, value.y);
  read(in, value.side);
}

inline void read(BitReader& in, SymBeat& value) {
  read(in, value.x);
  read(in, value.y);
  read(in, value.side);
}

inline void read(BitReader& in, FrmSide& value) {
  for (SymClass& cls : value.cls) cls = static_cast<SymClass>(in.get(2));
  value.pos = static_cast<uint32_t>(in.get(POS_W));
  value.fnum = static_cast<uint32_t>(in.get(FNUM_W));
  value.tentative = in.get(1) != 0;
}

inline void read(BitReader& in, FrmBeat& value) {
  read(in, value.sym);
  read(in, value.frm);
}

inline void read(BitReader& in, LlrBeat& value) {
  for (int8_t& llr : value.llr) llr = static_cast<int8_t>(in.get_signed(LLR_W));
  value.cw_start = in.get(1) != 0;
  value.erasure = in.get(1) != 0;
  value.fnum = static_cast<uint32_t>(in.get(FNUM_W));
  value.last = in.get(1) != 0;
}

inline void read(BitReader& in, Fade& value) {
  value.finish = static_cast<uint16_t>(in.get(TAG_W));
  value.ended = in.get(1) != 0;
  value.onset = static_cast<uint16_t>(in.get(TAG_W));
  value.active = in.get(1) != 0;
}

inline void read(BitReader& in, EqMap& value) {
  value.delay_y = static_cast<uint8_t>(in.get(2));
  value.delay_x = static_cast<uint8_t>(in.get(2));
  value.swap = in.get(1) != 0;
  value.valid = in.get(1) != 0;
}

inline void read(BitReader& in, CfeEqPhase& value) {
  value.step = static_cast<uint16_t>(in.get(PHASE_W));
  value.phase = static_cast<uint16_t>(in.get(PHASE_W));
  value.valid = in.get(1) != 0;
}

inline void read(BitReader& in, CpeEqPhase& value) {
  for (uint16_t& phase : value.phase) phase = static_cast<uint16_t>(in.get(PHASE_W));
  value.valid = in.get(1) != 0;
}

inline void read(BitReader& in, FsyCpeAmb& value) {
  for (uint8_t& quadrant : value.quadrant) quadrant = static_cast<uint8_t>(in.get(2));
  value.valid = in.get(1) != 0;
}

inline void read(BitReader& in, FsyCpeTiming& value) {
  value.pos = static_cast<uint32_t>(in.get(POS_W));
  value.fnum = static_cast<uint32_t>(in.get(FNUM_W));
  value.locked = in.get(1) != 0;
}

// whole-struct packing to word arrays and Verilator ports
template <class T>
using Words = std::array<uint32_t, (T::WIDTH + 31) / 32>;

template <class T>
inline Words<T> pack(const T& value) {
  Words<T> words{};
  BitWriter out{words.data()};
  write(out, value);
  return words;
}

template <class T>
inline T unpack(const uint32_t* words) {
  T value;
  BitReader in{words};
  read(in, value);
  return value;
}

// a port is a VlWide (indexed 32-bit words) or a plain integer up to 64 bits
template <class T, class Port>
inline void to_port(const T& value, Port& port) {
  const Words<T> words = pack(value);
  if constexpr (std::is_integral_v<Port>) {
    static_assert(T::WIDTH <= 8 * sizeof(Port), "port narrower than struct");
    uint64_t wide = words[0];
    if constexpr (std::tuple_size<Words<T>>::value > 1) wide |= uint64_t{words[1]} << 32;
    port = static_cast<Port>(wide);
  } else {
    for (std::size_t index = 0; index < words.size(); ++index) port[index] = words[index];
  }
}

template <class T, class Port>
inline void from_port(const Port& port, T& value) {
  Words<T> words{};
  if constexpr (std::is_integral_v<Port>) {
    const uint64_t wide = static_cast<uint64_t>(port);
    words[0] = static_cast<uint32_t>(wide);
    if constexpr (std::tuple_size<Words<T>>::value > 1)
      words[1] = static_cast<uint32_t>(wide >> 32);
  } else {
    for (std::size_t index = 0; index < words.size(); ++index) words[index] = port[index];
  }
  value = unpack<T>(words.data());
}

template <class T, class Port>
inline T from_port(const Port& port) {
  T value;
  from_port(port, value);
  return value;
}

// field dumps
inline void fields(FieldList& list, const std::string& name, const Cplx& value) {
  list.emplace_back(name + ".re", value.re);
  list.emplace_back(name + ".im", value.im);
}

template <std::size_t N>
inline void fields(FieldList& list, const std::string& name, const std::array<Cplx, N>& values) {
  for (std::size_t index = 0; index < N; ++index) {
    fields(list, name + "[" + std::to_string(index) + "]", values[index]);
  }
}

inline void fields(FieldList& list, const std::string& name, const SmpSide& value) {
  list.emplace_back(name + ".fade", value.fade);
  list.emplace_back(name + ".marker", value.marker);
  list.emplace_back(name + ".tag", value.tag);
  list.emplace_back(name + ".didx", value.didx);
}

inline void fields(FieldList& list, const std::string& name, const SymSide& value) {
  list.emplace_back(name + ".fade", value.fade);
  list.emplace_back(name + ".marker", value.marker);
  list.emplace_back(name + ".slip", value.slip);
  list.emplace_back(name + ".erase", value.erase);
  list.emplace_back(name + ".tag", value.tag);
  list.emplace_back(name + ".didx", value.didx);
  list.emplace_back(name + ".sidx", value.sidx);
  list.emplace_back(name + ".mu", value.mu);
}

inline void fields(FieldList& list, const std::string& name, const SmpBeat& value) {
  fields(list, name + "side", value.side);
  fields(list, name + "x", value.x);
  fields(list, name + "y", value.y);
}

inline void fields(FieldList& list, const std::string& name, const T2Beat& value) {
  fields(list, name + "side", value.side);
  fields(list, name + "x", value.x);
  fields(list, name + "y", value.y);
}

inline void fields(FieldList& list, const std::string& name, const SymBeat& value) {
  fields(list, name + "side", value.side);
  fields(list, name + "x", value.x);
  fields(list, name + "y", value.y);
}

inline void fields(FieldList& list, const std::string& name, const FrmSide& value) {
  list.emplace_back(name + ".tentative", value.tentative);
  list.emplace_back(name + ".fnum", value.fnum);
  list.emplace_back(name + ".pos", value.pos);
  for (std::size_t index = 0; index < SYM_PER_BEAT; ++index) {
    list.emplace_back(name + ".cls[" + std::to_string(index) + "]",
                      static_cast<int64_t>(value.cls[index]));
  }
}

inline void fields(FieldList& list, const std::string& name, const FrmBeat& value) {
  fields(list, name + "frm", value.frm);
  fields(list, name + "sym.", value.sym);
}

inline void fields(FieldList& list, const std::string& name, const LlrBeat& value) {
  list.emplace_back(name + "last", value.last);
  list.emplace_back(name + "fnum", value.fnum);
  list.emplace_back(name + "erasure", value.erasure);
  list.emplace_back(name + "cw_start", value.cw_start);
  for (std::size_t index = 0; index < LLR_PER_BEAT; ++index) {
    list.emplace_back(name + "llr[" + std::to_string(index) + "]", value.llr[index]);
  }
}

// first differing field as "name expected E seen S", empty when equal
template <class T>
inline std::string first_diff(const T& expected, const T& seen) {
  if (expected == seen) return std::string();
  FieldList expected_list;
  FieldList seen_list;
  fields(expected_list, "", expected);
  fields(seen_list, "", seen);
  for (std::size_t index = 0; index < expected_list.size(); ++index) {
    if (expected_list[index].second != seen_list[index].second) {
      return expected_list[index].first + " expected " +
             std::to_string(expected_list[index].second) + " seen " +
             std::to_string(seen_list[index].second);
    }
  }
  return "unlisted field differs";
}

}  // namespace nsy_model
