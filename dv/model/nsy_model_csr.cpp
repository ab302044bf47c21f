#include "nsy_model_csr.h"

#include <algorithm>
#include <cstring>

#include "nsy_model_math.h"

namespace nsy_model {

namespace {

using regs::Access;
using regs::Class;

uint64_t width_mask(unsigned width) { return width >= 64 ? ~uint64_t{0} : (uint64_t{1} << width) - 1; }

uint32_t byte_mask(unsigned strb) {
  uint32_t mask = 0;
  for (unsigned byte = 0; byte < 4; ++byte) {
    if (strb >> byte & 1) mask |= uint32_t{0xFF} << (8 * byte);
  }
  return mask;
}

int register_named(const char* name) {
  for (unsigned index = 0; index < regs::REGISTER_COUNT; ++index) {
    if (std::strcmp(regs::registers[index].name, name) == 0) return static_cast<int>(index);
  }
  return -1;
}

int source_named(const std::string& name) {
  for (unsigned index = 0; index < regs::SOURCE_COUNT; ++index) {
    if (name == regs::sources[index]) return static_cast<int>(index);
  }
  return -1;
}

int target_named(const std::string& name) {
  for (unsigned index = 0; index < regs::TARGET_COUNT; ++index) {
    if (name == regs::targets[index]) return static_cast<int>(index);
  }
  return -1;
}

// registers with behaviour beyond their access type
const int irq_status_index = register_named("IRQ_STATUS");
const int irq_enable_index = register_named("IRQ_ENABLE");
const int stamp_low_index = register_named("STAMP_TIME_LO");
const int stamp_high_index = register_named("STAMP_TIME_HI");
const int retune_target = target_named("retune");
const int snapshot_target = target_named("stats_snapshot");
const int locked_source = source_named("fsy_sup_sts.locked");
const int frame_start_source = source_named("fsy_sup_sts.frame_start");

const regs::Field* field_named(int index, const char* name) {
  if (index < 0) return nullptr;
  const regs::Register& reg = regs::registers[index];
  for (unsigned n = 0; n < reg.field_count; ++n) {
    if (std::strcmp(regs::fields[reg.first_field + n].name, name) == 0) return &regs::fields[reg.first_field + n];
  }
  return nullptr;
}

uint32_t field_value(const regs::Field* field, uint32_t word) {
  if (field == nullptr) return 0;
  return static_cast<uint32_t>((word >> field->lsb) & ((uint64_t{1} << field->width) - 1));
}

const int command_index = register_named("COMMAND");
const int capture_ctrl_index = register_named("CAPTURE_CTRL");
const int ev_fade_on_source = source_named("sup_csr_sts.ev_fade_on");
const int ev_loss_source = source_named("sup_csr_sts.ev_loss");

bool shadowed(const regs::Register& reg) { return reg.reg_class == Class::mode || reg.reg_class == Class::tunable; }

// field of a wo register that drives the given target, or null
const regs::Field* command_field(int index, int target) {
  if (index < 0 || index >= static_cast<int>(regs::REGISTER_COUNT) || target < 0 || regs::registers[index].access != Access::wo) return nullptr;
  const regs::Register& reg = regs::registers[index];
  for (unsigned n = 0; n < reg.field_count; ++n) {
    const regs::Field& field = regs::fields[reg.first_field + n];
    for (unsigned t = 0; t < field.target_count; ++t) {
      if (static_cast<int>(field.targets[t]) == target) return &field;
    }
  }
  return nullptr;
}

}  // namespace

int Csr::decode(uint32_t addr) {
  const uint32_t offset = addr & 0xFFFCu;
  for (unsigned index = 0; index < regs::REGISTER_COUNT; ++index) {
    if (regs::registers[index].offset == offset) return static_cast<int>(index);
  }
  for (unsigned index = 0; index < regs::WINDOW_COUNT; ++index) {
    const regs::Window& window = regs::windows[index];
    if (offset >= window.base && offset - window.base < window.size)
      return static_cast<int>(regs::REGISTER_COUNT + index);
  }
  return -1;
}

void Csr::reset() {
  words_.assign(regs::REGISTER_COUNT, 0);
  for (unsigned index = 0; index < regs::REGISTER_COUNT; ++index) words_[index] = regs::registers[index].reset;
  active_ = words_;
  pulses_written_.assign(regs::REGISTER_COUNT, 0);
  sources_.resize(regs::SOURCE_COUNT, 0);
  pulses_.assign(regs::SOURCE_COUNT, 0);
  previous_.assign(regs::SOURCE_COUNT, 0);
  previous_valid_ = false;

  pready_ = false;
  tap_wait_ = false;
  error_ = false;
  write_index_ = -1;
  read_data_ = 0;
  stamp_hold_ = 0;
  irq_ = false;
  copy_ = false;
  copy_hold_ = false;
  copy_late_ = false;
  stage_ = words_;
  snapshot_ = false;
  read_known_ = true;

  // the capture RAM keeps its content
  taps_ = {};
  half_ = false;
  capture_half_ = false;
  capture_held_ = false;
  capture_state_ = 0;
  capture_done_ = false;
  row_pending_ = false;
  ring_next_ = 0;
  rows_armed_ = 0;
  rows_left_ = 0;
  capture_start_ = 0;

  eq_rsp_ = CsrEqTapRsp{};
  eq_flush_ = false;
  tap_index_ = 0;
  tap_rail_ = false;
  tap_read_ = false;
  tap_write_armed_ = false;
  tap_write_ = 0;
  tap_data_ = 0;
  load_dropped_ = false;
}

bool Csr::tap_load_pulse() const {
  return command_index >= 0 && field_value(field_named(command_index, "TAP_LOAD"), pulses_written_[command_index]) != 0;
}

// nsy_eq shows a load as pending only from the clock after the pulse, and drops a pulse in a flush clock
bool Csr::tap_load_pending() const { return eq_rsp_.load_pending || (tap_load_pulse() && !eq_flush_); }

CsrEqTapReq Csr::eq_tap() const {
  CsrEqTapReq req;
  req.snap = command_index >= 0 && field_value(field_named(command_index, "TAP_SNAP"), pulses_written_[command_index]) != 0;
  req.load = tap_load_pulse();
  req.write = tap_write_;
  req.index = tap_index_;
  req.data_re = tap_data_;
  req.data_im = tap_data_;
  return req;
}

uint32_t Csr::field_bits(const regs::Field& field, uint32_t word) const {
  return static_cast<uint32_t>((word >> field.lsb) & width_mask(field.width));
}

uint32_t Csr::read_value(int index) const {
  if (index >= static_cast<int>(regs::REGISTER_COUNT)) return 0;
  const regs::Register& reg = regs::registers[index];
  if (reg.access != Access::ro) return words_[index] & reg.mask;
  if (index == stamp_high_index) return stamp_hold_;

  uint32_t value = 0;
  for (unsigned n = 0; n < reg.field_count; ++n) {
    const regs::Field& field = regs::fields[reg.first_field + n];
    uint64_t bits = field.reset;
    if (std::strcmp(field.internal, "capture") == 0) {
      if (std::strcmp(field.name, "START") == 0) bits = capture_start_;
      else if (std::strcmp(field.name, "HALF") == 0) bits = capture_half_;
      else bits = capture_state_;
    } else if (std::strcmp(field.internal, "tap_window") == 0) {
      bits = std::strcmp(field.name, "LOAD_DROPPED") == 0 ? load_dropped_ : tap_load_pending();
    } else if (field.source_count > 0) {
      bits = 0;
      for (unsigned s = 0; s < field.source_count; ++s) bits |= source_now(field.sources[s].index) >> field.sources[s].low;
    }
    value |= static_cast<uint32_t>(bits & width_mask(field.width)) << field.lsb;
  }
  return value;
}

// interrupt causes of this clock at their IRQ_STATUS bit positions
uint32_t Csr::causes() const {
  if (irq_status_index < 0) return 0;
  const regs::Register& reg = regs::registers[irq_status_index];
  uint32_t value = 0;
  for (unsigned n = 0; n < reg.field_count; ++n) {
    const regs::Field& field = regs::fields[reg.first_field + n];
    bool cause = std::strcmp(field.internal, "capture") == 0 && capture_done_;
    for (unsigned s = 0; s < field.source_count; ++s) {
      const unsigned index = field.sources[s].index;

      // a counter raises its cause when it moves, never in the first clock after reset
      if (regs::source_wide[index]) {
        cause |= previous_valid_ && source_now(index) != previous_[index];
      } else {
        cause |= (source_now(index) >> field.sources[s].low & 1) != 0;
      }
    }
    if (cause) value |= static_cast<uint32_t>(width_mask(field.width)) << field.lsb;
  }
  return value & reg.mask;
}

ApbOut Csr::outputs(const ApbIn& in) const {
  ApbOut out;
  out.pready = pready_;
  const bool complete = in.psel && in.penable && pready_;
  out.pslverr = complete && error_;
  out.prdata = complete && !in.pwrite ? read_data_ : 0;

  // a tap window read takes the snapshot entry in its access clock, sign-extended
  if (complete && !in.pwrite && tap_read_) {
    const int32_t entry = tap_rail_ ? eq_rsp_.data_im : eq_rsp_.data_re;
    out.prdata = static_cast<uint32_t>(wrap(entry, 24));
  }
  out.known = !(complete && !in.pwrite) || read_known_;
  return out;
}

bool Csr::retune() const { return retune_target >= 0 && cfg(static_cast<unsigned>(retune_target)) != 0; }

void Csr::clock(const ApbIn& in) {
  const std::vector<uint32_t> pulses_now = pulses_written_;
  const bool complete = in.psel && in.penable && pready_;
  const bool setup = in.psel && !pready_ && !tap_wait_;
  const std::vector<uint32_t> old_words = words_;
  const bool retune_now = retune();

  // setup clock, or the wait state after a reset: decode and sample
  bool next_error = error_;
  uint32_t next_data = read_data_;
  int next_index = write_index_;
  uint32_t next_hold = stamp_hold_;
  bool next_snapshot = false;
  bool next_known = read_known_;
  bool next_tap_read = tap_read_;
  bool next_tap_armed = tap_write_armed_;
  if (setup) {
    const int index = decode(in.paddr);
    next_known = true;
    next_tap_read = false;
    next_tap_armed = false;
    const bool tap_window = index >= static_cast<int>(regs::REGISTER_COUNT) &&
                            regs::windows[index - regs::REGISTER_COUNT].access == Access::snapshot;
    if (tap_window) {
      // index and rail are registered in every decoding clock, writes need pstrb[2:0]
      tap_index_ = (in.paddr >> 3) & 31u;
      tap_rail_ = ((in.paddr >> 2) & 1u) != 0;
      next_error = in.pwrite && ((in.pstrb & 7u) != 7u || tap_load_pending());
      next_data = 0;
      next_index = -1;
      next_tap_read = !in.pwrite;
      next_tap_armed = in.pwrite && !next_error;
    } else if (index >= static_cast<int>(regs::REGISTER_COUNT)) {
      // capture RAM window, read only and only while no capture runs
      const regs::Window& window = regs::windows[index - regs::REGISTER_COUNT];
      next_error = in.pwrite || window.access != Access::ro || capture_state_ == 1 || capture_state_ == 2;
      next_data = 0;
      if (!next_error) {
        const uint32_t word = ((in.paddr & 0xFFFCu) - window.base) / 4;
        const CaptureSample& sample = ram_[(word / 16) % 512][word % 16];
        next_data = (static_cast<uint32_t>(static_cast<uint16_t>(sample.im)) << 16) | static_cast<uint16_t>(sample.re);
        next_known = ram_known_[(word / 16) % 512];
      }
      next_index = -1;
    } else {
    const Access access = index < 0 ? Access::ro : regs::registers[index].access;
    next_error = index < 0 || (in.pwrite && access == Access::ro) || (!in.pwrite && access == Access::wo);
    next_data = !in.pwrite && !next_error ? read_value(index) : 0;
    next_index = next_error ? -1 : index;

    // the snapshot command is decoded here, so it is high in the completing clock
    const regs::Field* snapshot = command_field(index, snapshot_target);
    if (in.pwrite && !next_error && snapshot != nullptr) {
      const uint32_t mask = static_cast<uint32_t>(width_mask(snapshot->width)) << snapshot->lsb;
      next_snapshot = (in.pwdata & byte_mask(in.pstrb) & mask) != 0;
    }
    if (!in.pwrite && !next_error && index == stamp_low_index && stamp_high_index >= 0) {
      next_hold = static_cast<uint32_t>(
          (source_now(regs::fields[regs::registers[stamp_high_index].first_field].sources[0].index) >>
           regs::fields[regs::registers[stamp_high_index].first_field].sources[0].low) &
          0xFFFFFFFFu);
    }
    }
  }

  // a tap window write goes to the staging buffer in the clock after it completes, and -2^23
  // is sent as -(2^23 - 1), which the accumulators can hold
  tap_write_ = 0;
  if (complete && in.pwrite && !error_ && tap_write_armed_) {
    tap_write_ = tap_rail_ ? 2u : 1u;
    tap_data_ = static_cast<int32_t>(wrap(in.pwdata & 0xFFFFFFu, 24));
    if (tap_data_ == -(1 << 23)) tap_data_ = -(1 << 23) + 1;
  }

  // a flush meeting a pending or requested load drops it, the next request clears the flag
  if (eq_flush_ && (eq_rsp_.load_pending || tap_load_pulse())) {
    load_dropped_ = true;
  } else if (tap_load_pulse() && !eq_flush_) {
    load_dropped_ = false;
  }

  // completing write
  std::fill(pulses_written_.begin(), pulses_written_.end(), 0);
  uint32_t cleared = 0;
  if (complete && in.pwrite && !error_ && write_index_ >= 0) {
    const regs::Register& reg = regs::registers[write_index_];
    const uint32_t strobed = in.pwdata & byte_mask(in.pstrb) & reg.mask;
    switch (reg.access) {
      case Access::rw:
        words_[write_index_] = ((old_words[write_index_] & ~byte_mask(in.pstrb)) | strobed) & reg.mask;
        break;
      case Access::w1c:
        if (write_index_ == irq_status_index) cleared = strobed;
        else words_[write_index_] = old_words[write_index_] & ~strobed;
        break;
      case Access::wo:
        pulses_written_[write_index_] = strobed;
        break;
      case Access::ro:
      case Access::snapshot:
        break;
    }
  }

  // interrupt causes win over a clearing write in the same clock
  if (irq_status_index >= 0) {
    words_[irq_status_index] = (old_words[irq_status_index] & ~cleared) | causes();
    irq_ = irq_enable_index >= 0 && (old_words[irq_status_index] & old_words[irq_enable_index]) != 0;
  }

  // the pending mode words go to a stage at the end of the clock after the retune pulse and
  // on to the active copy two clocks later, so the first two flush clocks still carry the old
  // fields
  if (copy_late_) {
    for (unsigned index = 0; index < regs::REGISTER_COUNT; ++index) {
      if (regs::registers[index].reg_class == Class::mode) active_[index] = stage_[index];
    }
  }
  if (copy_) stage_ = old_words;
  copy_late_ = copy_hold_;
  copy_hold_ = copy_;
  copy_ = retune_now;

  // pending tunables are copied in the clock in which frame_start rises, and in every clock
  // without frame lock
  const bool unlocked = locked_source < 0 || (source_now(locked_source) & 1) == 0;
  const bool frame_start = frame_start_source >= 0 && (source_now(frame_start_source) & 1) != 0 &&
                           !(previous_valid_ && (previous_[frame_start_source] & 1) != 0);
  if (unlocked || frame_start) {
    for (unsigned index = 0; index < regs::REGISTER_COUNT; ++index) {
      if (regs::registers[index].reg_class == Class::tunable) active_[index] = old_words[index];
    }
  }

  for (unsigned index = 0; index < regs::SOURCE_COUNT; ++index) previous_[index] = source_now(index);
  previous_valid_ = true;
  std::fill(pulses_.begin(), pulses_.end(), 0);

  const bool tap_read_setup = setup && next_tap_read;
  pready_ = (setup && !tap_read_setup) || tap_wait_;
  tap_wait_ = tap_read_setup;
  error_ = next_error;
  read_data_ = next_data;
  write_index_ = next_index;
  stamp_hold_ = next_hold;
  snapshot_ = next_snapshot;
  read_known_ = next_known;
  tap_read_ = next_tap_read;
  tap_write_armed_ = next_tap_armed;

  capture_clock(command_index >= 0 ? pulses_now[command_index] : 0,
                capture_ctrl_index >= 0 ? old_words[capture_ctrl_index] : 0);
  taps_ = {};
}

// capture state at the end of the clock, with the capture control of this clock: write
// the row latched in the clock before, take arm and trigger, latch the selected tap beat
void Csr::capture_clock(uint32_t command, uint32_t control) {
  unsigned next_state = capture_state_;
  bool done = false;

  if (row_pending_ && (capture_state_ == 1 || capture_state_ == 2) && !capture_held_) {
    ram_[ring_next_] = row_;
    ram_known_[ring_next_] = true;
    ring_next_ = (ring_next_ + 1) % 512;
    if (capture_state_ == 1) {
      rows_armed_ = std::min(rows_armed_ + 1, 512u);
    } else if (rows_left_ > 0 && --rows_left_ == 0) {
      next_state = 3;
      done = true;
    }
  }

  const regs::Field* arm_field = field_named(command_index, "ARM");
  const regs::Field* trigger_field = field_named(command_index, "TRIGGER");
  const bool arm = field_value(arm_field, command) != 0;
  bool trigger = field_value(trigger_field, command) != 0;
  if (field_value(field_named(capture_ctrl_index, "TRIG_FADE"), control) && ev_fade_on_source >= 0)
    trigger = trigger || (source_now(ev_fade_on_source) & 1) != 0;
  if (field_value(field_named(capture_ctrl_index, "TRIG_LOSS"), control) && ev_loss_source >= 0)
    trigger = trigger || (source_now(ev_loss_source) & 1) != 0;
  const unsigned tap = field_value(field_named(capture_ctrl_index, "TAP"), control);
  const bool stream_y = field_value(field_named(capture_ctrl_index, "STREAM"), control) != 0;

  // the pairing is taken as clear before the beat of an arm or flush clock and off tap 4
  const bool half_open = half_ && tap == 4 && !arm && !eq_flush_;

  if (arm) {
    next_state = tap > 4 ? 0 : 1;
    rows_armed_ = 0;
    capture_half_ = false;
    done = false;
  } else if (trigger && capture_state_ == 1 && !capture_held_ && tap <= 4) {
    const unsigned pre = field_value(field_named(capture_ctrl_index, "PRE"), control);
    const unsigned kept = std::min(pre, rows_armed_);
    capture_start_ = 16 * ((ring_next_ + 512 - kept) % 512);
    capture_half_ = half_open;
    rows_left_ = 512 - kept;
    next_state = 2;
  }

  // A capture that meets a reserved tap writes no row and keeps its state until the next arm,
  // also after the tap returns to a live one. The row presented before the change is still written.
  if (arm) capture_held_ = false;
  else if ((capture_state_ == 1 || capture_state_ == 2) && tap > 4) capture_held_ = true;

  row_pending_ = false;
  if (tap < 4) {
    const TapBeat& beat = taps_[tap];
    row_pending_ = beat.valid;
    row_ = stream_y ? beat.y : beat.x;
  } else if (tap == 4) {
    // each half takes the stream selected in the clock of its own beat
    const TapBeat& beat = taps_[4];
    const std::array<CaptureSample, 16>& symbols = stream_y ? beat.y : beat.x;
    if (beat.valid && !half_open) {
      std::copy(symbols.begin(), symbols.begin() + 8, half_row_.begin());
      half_ = true;
    } else if (beat.valid) {
      std::copy(half_row_.begin(), half_row_.end(), row_.begin());
      std::copy(symbols.begin(), symbols.begin() + 8, row_.begin() + 8);
      row_pending_ = true;
      half_ = false;
    } else {
      half_ = half_open;
    }
  }
  if (tap != 4) half_ = false;

  capture_done_ = done;
  capture_state_ = next_state;
}

bool Csr::write(uint32_t addr, uint32_t data, unsigned strb, unsigned prot) {
  ApbIn in;
  in.psel = true;
  in.pwrite = true;
  in.paddr = addr;
  in.pwdata = data;
  in.pstrb = strb;
  in.pprot = prot;
  clock(in);
  in.penable = true;
  const ApbOut out = outputs(in);
  clock(in);
  return out.pslverr;
}

ApbResult Csr::read(uint32_t addr, unsigned prot) {
  ApbIn in;
  in.psel = true;
  in.paddr = addr;
  in.pprot = prot;
  clock(in);
  in.penable = true;
  const ApbOut out = outputs(in);
  clock(in);
  return ApbResult{out.prdata, out.pslverr};
}

void Csr::idle(unsigned clocks) {
  for (unsigned n = 0; n < clocks; ++n) clock(ApbIn{});
}

bool Csr::set_source(const std::string& name, uint64_t value) {
  const int index = source_named(name);
  if (index < 0) return false;
  sources_[index] = value;
  return true;
}

bool Csr::pulse(const std::string& name, uint64_t value) {
  const int index = source_named(name);
  if (index < 0) return false;
  pulses_[index] = value;
  return true;
}

bool Csr::set_status(uint32_t offset, uint32_t value) {
  const int index = decode(offset);
  if (index < 0 || index >= static_cast<int>(regs::REGISTER_COUNT) || regs::registers[index].access != Access::ro)
    return false;
  const regs::Register& reg = regs::registers[index];
  bool any = false;
  for (unsigned n = 0; n < reg.field_count; ++n) {
    const regs::Field& field = regs::fields[reg.first_field + n];
    for (unsigned s = 0; s < field.source_count; ++s) {
      const uint64_t mask = width_mask(field.width) << field.sources[s].low;
      const uint64_t bits = static_cast<uint64_t>(field_bits(field, value)) << field.sources[s].low;
      sources_[field.sources[s].index] = (sources_[field.sources[s].index] & ~mask) | bits;
      any = true;
    }
  }
  return any;
}

uint64_t Csr::cfg(unsigned target_index) const {
  for (unsigned index = 0; index < regs::REGISTER_COUNT; ++index) {
    const regs::Register& reg = regs::registers[index];
    for (unsigned n = 0; n < reg.field_count; ++n) {
      const regs::Field& field = regs::fields[reg.first_field + n];
      for (unsigned t = 0; t < field.target_count; ++t) {
        if (field.targets[t] != target_index) continue;
        if (static_cast<int>(target_index) == snapshot_target) return snapshot_;
        uint32_t word = words_[index];
        if (shadowed(reg)) word = active_[index];
        if (reg.access == Access::wo) word = pulses_written_[index];
        return field_bits(field, word);
      }
    }
  }
  return 0;
}

uint64_t Csr::cfg(const std::string& target) const {
  const int exact = target_named(target);
  if (exact >= 0) return cfg(static_cast<unsigned>(exact));

  // a field split over several words, as name[msb:lsb] parts
  uint64_t value = 0;
  const std::string prefix = target + "[";
  for (unsigned index = 0; index < regs::TARGET_COUNT; ++index) {
    const std::string name = regs::targets[index];
    if (name.compare(0, prefix.size(), prefix) != 0) continue;
    const size_t colon = name.find(':', prefix.size());
    if (colon == std::string::npos) continue;
    const unsigned low = static_cast<unsigned>(std::stoul(name.substr(colon + 1)));
    if (low < 64) value |= cfg(index) << low;
  }
  return value;
}

uint32_t Csr::stored(uint32_t offset) const {
  const int index = decode(offset);
  return index < 0 || index >= static_cast<int>(regs::REGISTER_COUNT) ? 0 : words_[index];
}

uint32_t Csr::active(uint32_t offset) const {
  const int index = decode(offset);
  return index < 0 || index >= static_cast<int>(regs::REGISTER_COUNT) ? 0 : active_[index];
}

}  // namespace nsy_model
