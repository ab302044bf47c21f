#pragma once

#include <array>
#include <cstdint>
#include <string>
#include <vector>

#include "nsy_model_regs.h"

namespace nsy_model {

// APB slave inputs in one clock
struct ApbIn {
  bool psel = false;
  bool penable = false;
  bool pwrite = false;
  uint32_t paddr = 0;
  uint32_t pwdata = 0;
  unsigned pstrb = 0;
  unsigned pprot = 0;
};

// registered outputs; prdata and pslverr as seen in a completing clock
struct ApbOut {
  bool pready = false;
  bool pslverr = false;
  uint32_t prdata = 0;
  // false for a read of a capture RAM word never written since the model started
  bool known = true;
};

// a beat at one capture tap point, the sample arrays only
struct CaptureSample {
  int16_t re = 0;
  int16_t im = 0;
};

struct TapBeat {
  bool valid = false;
  std::array<CaptureSample, 16> x{};
  std::array<CaptureSample, 16> y{};
};

// equalizer tap window request to nsy_eq and its response, 24-bit entries
struct CsrEqTapReq {
  bool snap = false;
  bool load = false;
  unsigned write = 0;
  unsigned index = 0;
  int32_t data_re = 0;
  int32_t data_im = 0;
};

struct CsrEqTapRsp {
  bool load_pending = false;
  int32_t data_re = 0;
  int32_t data_im = 0;
};

struct ApbResult {
  uint32_t data = 0;
  bool pslverr = false;
};

// Register model of nsy_csr, driven by the tables generated from sw/nsy_regs.yaml.
// clock() is one clock edge with the APB inputs and the status sources of that
// clock; write() and read() run a whole transfer (setup and access clock).
class Csr {
 public:
  Csr() { reset(); }

  void reset();

  // outputs in the current clock for the given APB inputs
  ApbOut outputs(const ApbIn& in) const;
  bool irq() const { return irq_; }
  bool retune() const;

  // end of the current clock
  void clock(const ApbIn& in);

  // transfers with the sources held as set; prot is ignored like pprot
  bool write(uint32_t addr, uint32_t data, unsigned strb = 0xF, unsigned prot = 0);
  ApbResult read(uint32_t addr, unsigned prot = 0);
  void idle(unsigned clocks = 1);

  // status sources by struct field name ("sup_csr_sts.state", "llr_sup_sts.drop_count"),
  // held until changed; pulse() sets a source for the next clock only
  bool set_source(const std::string& name, uint64_t value);
  bool pulse(const std::string& name, uint64_t value = 1);
  void set_source(unsigned index, uint64_t value) { sources_[index] = value; }
  uint64_t source(unsigned index) const { return sources_[index]; }

  // capture tap beats of the current clock (0 nsy_ain, 1 nsy_ddc, 2 nsy_pol, 3 nsy_tr, 4 nsy_cpe
  // with 8 symbols per stream in entries 0 to 7), cleared by clock()
  void set_tap(unsigned tap, const TapBeat& beat) {
    if (tap < taps_.size()) taps_[tap] = beat;
  }

  // tap window: the nsy_eq response and flush of the current clock, and the request driven in it
  void set_eq_tap(const CsrEqTapRsp& rsp, bool eq_flush) {
    eq_rsp_ = rsp;
    eq_flush_ = eq_flush;
  }
  CsrEqTapReq eq_tap() const;
  unsigned capture_state() const { return capture_state_; }
  bool capture_half() const { return capture_half_; }
  bool pairing_open() const { return half_; }

  // writes a status register's fields into their sources, false for a non-status offset
  bool set_status(uint32_t offset, uint32_t value);

  // csr_all_cfg field by the target name of the table ("sup.acq_en", "ain.deskew[2]",
  // "fsy.pattern_a[63:32]"), or a whole multi-word field ("fsy.pattern_a")
  uint64_t cfg(const std::string& target) const;
  uint64_t cfg(unsigned target_index) const;

  // register contents: the stored word (pending copy of a mode register) and the active copy
  uint32_t stored(uint32_t offset) const;
  uint32_t active(uint32_t offset) const;

  // register index of a byte address, REGISTER_COUNT + w for window w, or -1 when unmapped
  static int decode(uint32_t addr);

 private:
  uint32_t read_value(int index) const;
  uint32_t field_bits(const regs::Field& field, uint32_t word) const;
  uint64_t source_now(unsigned index) const { return sources_[index] | pulses_[index]; }
  uint32_t causes() const;
  void capture_clock(uint32_t command, uint32_t control);
  bool tap_load_pulse() const;
  bool tap_load_pending() const;

  std::vector<uint32_t> words_;
  std::vector<uint32_t> active_;
  std::vector<uint64_t> sources_;
  std::vector<uint64_t> pulses_;
  std::vector<uint64_t> previous_;
  bool previous_valid_ = false;

  bool pready_ = false;
  // a tap window read waits one clock between its setup and access clocks
  bool tap_wait_ = false;
  bool error_ = false;
  int write_index_ = -1;
  uint32_t read_data_ = 0;
  uint32_t stamp_hold_ = 0;
  bool irq_ = false;
  bool copy_ = false;
  bool copy_hold_ = false;
  bool copy_late_ = false;
  std::vector<uint32_t> stage_;
  bool snapshot_ = false;
  bool read_known_ = true;

  // capture
  std::array<TapBeat, 5> taps_{};
  // lower half of a symbol row at tap 4
  bool half_ = false;
  std::array<CaptureSample, 8> half_row_{};
  bool capture_half_ = false;
  bool capture_held_ = false;
  unsigned capture_state_ = 0;
  bool capture_done_ = false;
  bool row_pending_ = false;
  std::array<CaptureSample, 16> row_{};
  unsigned ring_next_ = 0;
  unsigned rows_armed_ = 0;
  unsigned rows_left_ = 0;
  unsigned capture_start_ = 0;
  std::vector<std::array<CaptureSample, 16>> ram_ = std::vector<std::array<CaptureSample, 16>>(512);
  std::vector<bool> ram_known_ = std::vector<bool>(512, false);
  std::vector<uint32_t> pulses_written_;

  // tap window
  CsrEqTapRsp eq_rsp_;
  bool eq_flush_ = false;
  unsigned tap_index_ = 0;
  bool tap_rail_ = false;
  bool tap_read_ = false;
  bool tap_write_armed_ = false;
  unsigned tap_write_ = 0;
  int32_t tap_data_ = 0;
  bool load_dropped_ = false;
};

}  // namespace nsy_model
