#pragma once

#include <array>
#include <cstdint>
#include <deque>
#include <string>

#include "nsy_model_ain.h"
#include "nsy_model_beats.h"
#include "nsy_model_cfe.h"
#include "nsy_model_cpe.h"
#include "nsy_model_ddc.h"
#include "nsy_model_eq.h"
#include "nsy_model_fsy.h"
#include "nsy_model_llr.h"
#include "nsy_model_pol.h"
#include "nsy_model_tr.h"

namespace nsy_model {

enum TopUnit : unsigned { top_ain, top_ddc, top_pol, top_tr, top_eq, top_cfe, top_cpe, top_fsy, top_llr, TOP_UNITS };

const char* top_unit_name(unsigned unit);

// Stages that the loss budget replaces by their floating-point form, one at a time. The
// default none is the bit-accurate chain on the block's feedback, and feedback is the
// bit-accurate chain that closes the nsy_fsy feedback itself, as every other stage does.
enum class FloatStage : unsigned { none, feedback, ddc, interpolator, equalizer, carrier, llr };

bool float_stage_from_name(const std::string& name, FloatStage& stage);

// settings and controls present at the unit ports in one clock cycle
struct TopControls {
  Mode mode = Mode::sp_bpsk;
  Fade fade;
  AinCfg ain_cfg;
  AinCtl ain_ctl;
  DdcCfg ddc_cfg;
  DdcCtl ddc_ctl;
  PolCfg pol_cfg;
  PolCtl pol_ctl;
  TrCfg tr_cfg;
  TrCtl tr_ctl;
  EqCfg eq_cfg;
  EqCtl eq_ctl;
  EqMap eq_map;
  EqCfePhase eq_cfe_phase;
  EqCpePhase eq_cpe_phase;
  EqTapReq eq_tap;
  uint16_t eq_snr = 0;
  CfeCfg cfe_cfg;
  CfeCtl cfe_ctl;
  CpeCfg cpe_cfg;
  bool cpe_flush = false;
  FsyCpeAmb cpe_amb;
  FsyCpeRef cpe_ref;
  bool tr_defer = false;
  FsyCfg fsy_cfg;
  FsyCtl fsy_ctl;
  LlrCfg llr_cfg;
  bool llr_flush = false;
  Fade llr_unlock;
};

// The unit models chained as in nsy_top. A unit steps in the cycles in which the
// block delivers a beat to its input, on the beat its upstream model produced, so
// the first unit whose model output departs from the block names itself.
class Top {
 public:
  Top() { reset(); }

  void reset();

  // loss budget only
  void set_float(FloatStage stage);

  // one clock cycle, with the input valid of every unit in that cycle
  void cycle(const TopControls& controls, const std::array<bool, TOP_UNITS>& input_valid, const AdcBeat& adc);

  // expected output beats of each unit, oldest first, for the caller to drain
  std::deque<SmpBeat> ain_expected;
  std::deque<SmpBeat> ddc_expected;
  std::deque<SmpBeat> pol_expected;
  std::deque<T2Beat> tr_expected;
  std::deque<SymBeat> eq_expected;
  std::deque<SymBeat> cfe_expected;
  std::deque<SymBeat> cpe_expected;
  std::deque<FrmBeat> fsy_expected;

  // nsy_fsy status of every step that reports a frame start, oldest first, for the caller to drain,
  // marked when the step started in FSY_SEARCH and so made a detection
  struct FsyStart {
    FsySts sts;
    bool detection = false;
  };
  std::deque<FsyStart> fsy_starts;

  // committed codewords in order
  std::deque<Codeword>& codewords() { return llr_.codewords(); }

  // the equalizer model, for a tap snapshot against Eq::tap_response
  const Eq& eq() const { return eq_; }

  // first unit that was handed a beat its upstream model never produced
  bool starved() const { return starved_unit_ < TOP_UNITS; }
  std::string starved_text() const { return starved_text_; }

 private:
  template <class Beat>
  bool take(std::deque<Beat>& link, unsigned unit, Beat& beat);

  void flush_unit(unsigned unit, const TopControls& controls);

  // controls of the clock before, for the inputs registered at the unit boundary: the flush
  // of every unit, the configuration of nsy_ain, nsy_ddc, nsy_cpe and nsy_fsy, the keep of
  // nsy_fsy, the fade window of nsy_tr, and the mode, configuration and erase of nsy_llr
  TopControls input_q_;

  Ain ain_;
  Ddc ddc_;
  Pol pol_;
  Tr tr_;
  Eq eq_;
  Cfe cfe_;
  Cpe cpe_;
  Fsy fsy_;
  FsyState fsy_state_ = FsyState::search;
  // ain_fsy_valid as registered at the nsy_fsy input
  bool ain_fsy_valid_q_ = false;
  Llr llr_;

  std::deque<SmpBeat> ain_link_;
  std::deque<SmpBeat> ddc_link_;
  std::deque<SmpBeat> pol_link_;
  std::deque<T2Beat> tr_link_;
  std::deque<SymBeat> eq_link_;
  std::deque<SymBeat> cfe_link_;
  // stream exchange marks, one per beat of eq_link_ and cfe_link_
  std::deque<bool> eq_marks_;
  std::deque<bool> cfe_marks_;
  // y row reload marks, alongside the exchange marks
  std::deque<bool> eq_reloads_;
  std::deque<bool> cfe_reloads_;
  std::deque<SymBeat> cpe_link_;
  std::deque<bool> cpe_marks_;
  std::deque<bool> cpe_reloads_;
  std::deque<FrmBeat> fsy_link_;

  uint64_t cycle_ = 0;
  unsigned starved_unit_ = TOP_UNITS;
  FloatStage stage_ = FloatStage::none;
  FsyCpeAmb own_amb_;
  FsyCpeRef own_ref_;
  EqMap own_map_;
  bool own_defer_ = false;
  std::string starved_text_;
};

}  // namespace nsy_model
