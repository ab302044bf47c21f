#include "nsy_model_top.h"

namespace nsy_model {

const char* top_unit_name(unsigned unit) {
  static const char* const names[TOP_UNITS] = {"nsy_ain", "nsy_ddc", "nsy_pol", "nsy_tr", "nsy_eq",
                                               "nsy_cfe", "nsy_cpe", "nsy_fsy", "nsy_llr"};
  return unit < TOP_UNITS ? names[unit] : "none";
}

bool float_stage_from_name(const std::string& name, FloatStage& stage) {
  if (name == "none") stage = FloatStage::none;
  else if (name == "feedback") stage = FloatStage::feedback;
  else if (name == "ddc") stage = FloatStage::ddc;
  else if (name == "interpolator") stage = FloatStage::interpolator;
  else if (name == "equalizer") stage = FloatStage::equalizer;
  else if (name == "carrier") stage = FloatStage::carrier;
  else if (name == "llr") stage = FloatStage::llr;
  else return false;
  return true;
}

void Top::set_float(FloatStage stage) {
  stage_ = stage;
  ddc_.set_float(stage == FloatStage::ddc);
  tr_.set_float(stage == FloatStage::interpolator);
  eq_.set_float(stage == FloatStage::equalizer);
  cfe_.set_float(stage == FloatStage::carrier);
  cpe_.set_float(stage == FloatStage::carrier);
  llr_.set_float(stage == FloatStage::llr);
}

void Top::reset() {
  input_q_ = TopControls{};
  // nsy_ain's flush register is set by reset, since nsy_sup holds its flushes high in reset
  input_q_.ain_ctl.flush = true;
  ain_.reset();
  ddc_.reset();
  pol_.reset();
  tr_.reset();
  eq_.reset();
  cfe_.reset();
  cpe_.reset();
  fsy_.reset();
  llr_.reset();
  ain_link_.clear();
  ddc_link_.clear();
  pol_link_.clear();
  tr_link_.clear();
  eq_link_.clear();
  cfe_link_.clear();
  eq_marks_.clear();
  cfe_marks_.clear();
  eq_reloads_.clear();
  cfe_reloads_.clear();
  cpe_link_.clear();
  cpe_marks_.clear();
  cpe_reloads_.clear();
  fsy_link_.clear();
  own_amb_ = FsyCpeAmb();
  own_ref_ = FsyCpeRef();
  own_map_ = EqMap();
  own_defer_ = false;
  ain_expected.clear();
  ddc_expected.clear();
  pol_expected.clear();
  tr_expected.clear();
  eq_expected.clear();
  cfe_expected.clear();
  cpe_expected.clear();
  fsy_expected.clear();
  fsy_starts.clear();
  fsy_state_ = FsyState::search;
  ain_fsy_valid_q_ = false;
  starved_unit_ = TOP_UNITS;
  starved_text_.clear();
}

template <class Beat>
bool Top::take(std::deque<Beat>& link, unsigned unit, Beat& beat) {
  if (link.empty()) {
    if (starved_unit_ == TOP_UNITS) {
      starved_unit_ = unit;
      starved_text_ = std::string(top_unit_name(unit)) + " took a beat in cycle " + std::to_string(cycle_) +
                      " that the model of " + top_unit_name(unit - 1) + " never produced";
    }
    return false;
  }
  beat = link.front();
  link.pop_front();
  return true;
}

// a flushed unit drops the beats still inside it, so the model outputs not yet
// delivered downstream are dropped with them
void Top::flush_unit(unsigned unit, const TopControls& controls) {
  switch (unit) {
    case top_ain:
      ain_.reset();
      ain_link_.clear();
      ain_expected.clear();
      break;
    case top_ddc:
      ddc_.flush();
      ddc_link_.clear();
      ddc_expected.clear();
      break;
    case top_pol:
      pol_.reset();
      pol_link_.clear();
      pol_expected.clear();
      break;
    case top_tr:
      tr_.reset();
      tr_link_.clear();
      tr_expected.clear();
      break;
    case top_eq:
      eq_.flush();
      eq_link_.clear();
      eq_marks_.clear();
      eq_reloads_.clear();
      eq_expected.clear();
      break;
    case top_cfe:
      cfe_.reset();
      cfe_link_.clear();
      cfe_marks_.clear();
      cfe_reloads_.clear();
      cfe_expected.clear();
      break;
    case top_cpe:
      cpe_.reset();
      cpe_link_.clear();
      cpe_marks_.clear();
  cpe_reloads_.clear();
      cpe_expected.clear();
      break;
    case top_fsy:
      own_amb_ = FsyCpeAmb();
      own_ref_ = FsyCpeRef();
      own_map_ = EqMap();
      own_defer_ = false;
      fsy_.flush(controls.fsy_ctl.keep);
      fsy_link_.clear();
      fsy_expected.clear();
      fsy_starts.clear();
      fsy_state_ = FsyState::search;
      break;
    case top_llr:
      llr_.flush(controls.llr_cfg);
      break;
    default:
      break;
  }
}

void Top::cycle(const TopControls& controls, const std::array<bool, TOP_UNITS>& input_valid, const AdcBeat& adc) {
  const Mode mode = controls.mode;
  // every unit registers its flush at the unit input, nsy_fsy its keep with it
  const bool flush[TOP_UNITS] = {input_q_.ain_ctl.flush, input_q_.ddc_ctl.flush, input_q_.pol_ctl.flush,
                                 input_q_.tr_ctl.flush,  input_q_.eq_ctl.flush,  input_q_.cfe_ctl.flush,
                                 input_q_.cpe_flush,     input_q_.fsy_ctl.flush, input_q_.llr_flush};

  eq_.cycle_begin(controls.eq_tap, controls.eq_snr);

  // inputs are taken before any flush clears a link
  SmpBeat smp;
  T2Beat t2;
  SymBeat sym;
  bool have[TOP_UNITS] = {};
  SmpBeat ddc_in;
  SmpBeat pol_in;
  SmpBeat tr_in;
  T2Beat eq_in;
  SymBeat cfe_in;
  SymBeat cpe_in;
  bool cfe_mark = false;
  bool cpe_mark = false;
  bool cfe_reload = false;
  bool cpe_reload = false;
  SymBeat fsy_in;
  bool fsy_mark = false;
  bool fsy_reload = false;
  FrmBeat llr_in;
  have[top_ain] = input_valid[top_ain];
  if (input_valid[top_ddc]) have[top_ddc] = take(ain_link_, top_ddc, ddc_in);
  if (input_valid[top_pol]) have[top_pol] = take(ddc_link_, top_pol, pol_in);
  if (input_valid[top_tr]) have[top_tr] = take(pol_link_, top_tr, tr_in);
  if (input_valid[top_eq]) have[top_eq] = take(tr_link_, top_eq, eq_in);
  if (input_valid[top_cfe]) have[top_cfe] = take(eq_link_, top_cfe, cfe_in);
  if (have[top_cfe]) {
    cfe_mark = eq_marks_.front();
    eq_marks_.pop_front();
    cfe_reload = eq_reloads_.front();
    eq_reloads_.pop_front();
  }
  if (input_valid[top_cpe]) have[top_cpe] = take(cfe_link_, top_cpe, cpe_in);
  if (have[top_cpe]) {
    cpe_mark = cfe_marks_.front();
    cfe_marks_.pop_front();
    cpe_reload = cfe_reloads_.front();
    cfe_reloads_.pop_front();
  }
  if (input_valid[top_fsy]) have[top_fsy] = take(cpe_link_, top_fsy, fsy_in);
  if (have[top_fsy]) {
    fsy_mark = cpe_marks_.front();
    cpe_marks_.pop_front();
    fsy_reload = cpe_reloads_.front();
    cpe_reloads_.pop_front();
  }
  if (input_valid[top_llr]) have[top_llr] = take(fsy_link_, top_llr, llr_in);

  // nsy_cpe keeps its fsy_cpe_amb history over a flush, so it sees this cycle's first
  for (unsigned unit = 0; unit < TOP_UNITS; ++unit) {
    if (flush[unit] && unit != top_cpe) flush_unit(unit, input_q_);
  }

  if (have[top_ain] && !flush[top_ain] && ain_.step(adc, input_q_.ain_cfg, controls.ain_ctl, controls.fade, smp)) {
    ain_link_.push_back(smp);
    ain_expected.push_back(smp);
  }
  if (have[top_ddc] && !flush[top_ddc] &&
      ddc_.step(ddc_in, input_q_.ddc_cfg, controls.ddc_ctl, controls.fade, smp)) {
    ddc_link_.push_back(smp);
    ddc_expected.push_back(smp);
  }
  if (have[top_pol] && !flush[top_pol] &&
      pol_.step(pol_in, mode, controls.pol_cfg, controls.pol_ctl, controls.fade, smp)) {
    pol_link_.push_back(smp);
    pol_expected.push_back(smp);
  }
  // with a floating-point stage the model closes the nsy_fsy feedback itself, one step late,
  // because the block's map, quadrants and defer zone follow the block's own symbols
  const bool own = stage_ != FloatStage::none;
  tr_.set_defer(own ? own_defer_ : controls.tr_defer);
  if (have[top_tr] && !flush[top_tr] && tr_.step(tr_in, mode, controls.tr_cfg, controls.tr_ctl, input_q_.fade, t2)) {
    tr_link_.push_back(t2);
    tr_expected.push_back(t2);
  }
  if (have[top_eq] && !flush[top_eq] && eq_.step(eq_in, mode, controls.eq_cfg, controls.eq_ctl, controls.fade, sym)) {
    eq_link_.push_back(sym);
    eq_marks_.push_back(eq_.exchange());
    eq_reloads_.push_back(eq_.reload_mark());
    eq_expected.push_back(sym);
  }
  eq_.map_cycle(own ? own_map_ : controls.eq_map, input_valid[top_eq] && !flush[top_eq], flush[top_eq]);
  eq_.cycle_end(controls.eq_cfe_phase, controls.eq_cpe_phase, controls.eq_tap, flush[top_eq]);

  if (have[top_cfe] && !flush[top_cfe]) {
    const Cfe::Out out = cfe_.step(cfe_in, mode, controls.cfe_cfg, controls.cfe_ctl, controls.fade, cfe_mark);
    cfe_link_.push_back(out.beat);
    cfe_marks_.push_back(out.exchange);
    // nsy_cfe passes the reload mark on with its beat
    cfe_reloads_.push_back(cfe_reload);
    cfe_expected.push_back(out.beat);
  }

  cpe_.cycle(own ? own_amb_ : controls.cpe_amb, own ? own_ref_ : controls.cpe_ref);
  if (flush[top_cpe]) flush_unit(top_cpe, input_q_);
  if (have[top_cpe] && !flush[top_cpe]) {
    bool out_valid = false;
    bool causal_valid = false;
    Cpe::Out out;
    Cpe::Causal causal;
    cpe_.step(cpe_in, mode, input_q_.cpe_cfg, controls.fade, out_valid, out, causal_valid, causal, cpe_mark, cpe_reload);
    if (controls.cpe_flush) cpe_.port_flush(out);
    if (out_valid) {
      cpe_link_.push_back(out.beat);
      cpe_marks_.push_back(out.exchange);
      cpe_reloads_.push_back(out.reload);
      cpe_expected.push_back(out.beat);
    }
  } else if (controls.cpe_flush) {
    Cpe::Out unused;
    cpe_.port_flush(unused);
  }

  if (have[top_fsy] && !flush[top_fsy]) {
    for (const Fsy::Step& step :
         fsy_.step(fsy_in, mode, input_q_.fsy_cfg, controls.fsy_ctl, controls.fade, fsy_mark, fsy_reload)) {
      own_amb_ = step.amb;
      own_map_ = step.map;
      own_defer_ = step.defer;
      own_ref_ = step.report;
      if (step.sts.frame_start) fsy_starts.push_back({step.sts, fsy_state_ == FsyState::search});
      fsy_state_ = step.sts.state;
      if (step.has_output) {
        fsy_link_.push_back(step.out);
        fsy_expected.push_back(step.out);
      }
    }
  }
  // free steps of a coast through a kept flush, on the converter beats that left nsy_ain
  if (const auto free = fsy_.clock(ain_fsy_valid_q_, input_q_.fsy_cfg, input_q_.fsy_ctl)) {
    fsy_link_.push_back(*free);
    fsy_expected.push_back(*free);
  }
  ain_fsy_valid_q_ = input_valid[top_ddc];

  if (have[top_llr] && !flush[top_llr]) llr_.step(llr_in, input_q_.mode, input_q_.llr_cfg, input_q_.llr_unlock);
  input_q_ = controls;
  ++cycle_;
}

}  // namespace nsy_model
