#pragma once

#include <cstdint>
#include <cstdio>
#include <string>
#include <vector>

#include "Vnsy_top.h"
#include "Vnsy_top___024root.h"
#include "nsy_cmp_util.h"
#include "nsy_model_sup.h"
#include "nsy_model_top.h"

#define SUP_PROBE(name) (top_.rootp->nsy_top__DOT__u_tb_probe__DOT__probe_##name)

// nsy_sup inside the block against its model, clock by clock. The model takes the
// status structs of the units and the configuration from the design, because they are
// inputs of nsy_sup, and its outputs replace those of the design at the ports of the
// unit models.
class SupWatch {
 public:
  explicit SupWatch(Vnsy_top& top) : top_(top) {}

  // before the edge, with the inputs of the clock settled; controls then carry the
  // model's fade window and ctl fields
  void cycle(uint64_t clock, bool in_reset, nsy_model::TopControls& controls) {
    if (in_reset) {
      model_.reset();
      return;
    }

    nsy_model::SupPorts ports;
    ports.sup_cfg = words(SUP_PROBE(sup_cfg), nsy_model::sup_cfg_bits());
    const auto bits = nsy_model::sup_status_bits();
    ports.ain_sts = words(SUP_PROBE(sup_ain_sts), bits[0]);
    ports.ddc_sts = words(SUP_PROBE(sup_ddc_sts), bits[1]);
    ports.pol_sts = words(SUP_PROBE(sup_pol_sts), bits[2]);
    ports.tr_sts = words(SUP_PROBE(sup_tr_sts), bits[3]);
    ports.eq_sts = words(SUP_PROBE(sup_eq_sts), bits[4]);
    ports.cfe_sts = words(SUP_PROBE(sup_cfe_sts), bits[5]);
    ports.cpe_sts = words(SUP_PROBE(sup_cpe_sts), bits[6]);
    ports.fsy_sts = words(SUP_PROBE(sup_fsy_sts), bits[7]);
    ports.llr_sts = words(SUP_PROBE(sup_llr_sts), bits[8]);
    ports.fade = words(SUP_PROBE(fade), nsy_model::Fade::WIDTH);
    const auto controls_bits = nsy_model::sup_control_bits();
    ports.ain_ctl = words(SUP_PROBE(sup_ain_ctl), controls_bits[0]);
    ports.ddc_ctl = words(SUP_PROBE(sup_ddc_ctl), controls_bits[1]);
    ports.pol_ctl = words(SUP_PROBE(sup_pol_ctl), controls_bits[2]);
    ports.tr_ctl = words(SUP_PROBE(sup_tr_ctl), controls_bits[3]);
    ports.eq_ctl = words(SUP_PROBE(sup_eq_ctl), controls_bits[4]);
    ports.cfe_ctl = words(SUP_PROBE(sup_cfe_ctl), controls_bits[5]);
    ports.cpe_ctl = words(SUP_PROBE(sup_cpe_ctl), controls_bits[6]);
    ports.fsy_ctl = words(SUP_PROBE(sup_fsy_ctl), controls_bits[7]);
    ports.llr_ctl = words(SUP_PROBE(sup_llr_ctl), controls_bits[8]);
    ports.sts = words(SUP_PROBE(sup_sts), nsy_model::sup_sts_bits());

    nsy_model::SupIn in;
    nsy_model::sup_unpack_inputs(ports, in);
    in.time = top_.time_in;
    in.cfg.mode = SUP_PROBE(mode);
    in.cfg.retune = SUP_PROBE(sup_retune);
    in.cfg.stats_snapshot = SUP_PROBE(sup_snapshot);
    in.cfg.nco_freq = SUP_PROBE(sup_nco_freq);
    in.cfg.dec_log2 = SUP_PROBE(ddc_dec_log2);
    in.cfg.step_recip = SUP_PROBE(tr_step_recip);
    in.cfg.step_nominal = SUP_PROBE(tr_step_nominal);

    nsy_model::SupOut seen;
    nsy_model::sup_unpack_outputs(ports, seen);
    seen.freq_report_valid = top_.freq_report_valid;
    seen.freq_report = top_.freq_report;
    seen.stamp_valid = top_.stamp_valid;
    seen.stamp_frame = top_.stamp_frame;
    seen.stamp_time = top_.stamp_time;
    seen.stamp_frac = top_.stamp_frac;

    score_.compare(clock, model_.out(), seen);
    if (seen.ddc_freq_load && seen.state == nsy_model::sup_track) ++loads_;
    if (seen.ev_fade_on) ++fades_;
    if (seen.stamp_valid) ++stamps_;
    if (in.degenerate && !degenerate_prev_) ++degenerate_rises_;
    degenerate_prev_ = in.degenerate;
    if (in.eq_reload) ++reloads_;

    apply(model_.out(), controls);
    model_.clock(in);
  }

  // the score line and, on a mismatch, the first differing field
  void finish(nsy_cmp::Tally& tally) const {
    std::printf(
        "     nsy_sup model: every output compared in %llu clocks (%llu loads in SUP_TRACK, %llu fades, %llu stamps),\n"
        "     its ctl and fade outputs drive the unit models\n",
        static_cast<unsigned long long>(score_.compared()), static_cast<unsigned long long>(loads_),
        static_cast<unsigned long long>(fades_), static_cast<unsigned long long>(stamps_));
    const nsy_model::SupCheckCounts& check = model_.check_counts();
    std::printf("     sweep check of the model: %llu blocks, %llu out of range, %llu restarts\n",
                static_cast<unsigned long long>(check.blocks), static_cast<unsigned long long>(check.failures),
                static_cast<unsigned long long>(check.restarts + check.with_timeout));
    if (score_.failed()) tally.fail("nsy_sup model: " + score_.first());
    else if (score_.compared() > 0) tally.pass();
  }

  bool failed() const { return score_.failed(); }
  // rises of FSY_STATUS.DEGENERATE and runs of Y row reloads that nsy_eq reported
  uint64_t degenerate_rises() const { return degenerate_rises_; }
  uint64_t reloads() const { return reloads_; }
  const nsy_model::Sup& model() const { return model_; }

 private:
  template <class Port>
  static std::vector<uint32_t> words(const Port& port, unsigned width) {
    std::vector<uint32_t> out((width + 31) / 32, 0u);
    if constexpr (sizeof(Port) <= 4) {
      out[0] = port;
    } else if constexpr (sizeof(Port) <= 8) {
      out[0] = static_cast<uint32_t>(port);
      if (out.size() > 1) out[1] = static_cast<uint32_t>(static_cast<uint64_t>(port) >> 32);
    } else {
      for (size_t word = 0; word < out.size(); ++word) out[word] = port[word];
    }
    return out;
  }

  static void apply(const nsy_model::SupOut& out, nsy_model::TopControls& c) {
    c.fade = out.fade;
    c.ain_ctl.flush = out.ain_flush;
    c.ain_ctl.hold = out.ain_hold;
    c.ddc_ctl.flush = out.ddc_flush;
    c.ddc_ctl.freq_load = out.ddc_freq_load;
    c.ddc_ctl.freq = out.ddc_freq;
    c.pol_ctl.flush = out.pol_flush;
    c.pol_ctl.freeze = out.pol_freeze;
    c.tr_ctl.flush = out.tr_flush;
    c.tr_ctl.track = out.tr_track;
    c.tr_ctl.holdover = out.tr_holdover;
    c.eq_ctl.flush = out.eq_flush;
    c.eq_ctl.cma_en = out.eq_cma_en;
    c.eq_ctl.dd_en = out.eq_dd_en;
    c.eq_ctl.freeze = out.eq_freeze;
    c.eq_ctl.ortho = out.eq_ortho;
    c.eq_ctl.dd_wait = out.eq_dd_wait;
    c.cfe_ctl.flush = out.cfe_flush;
    c.cfe_ctl.loop_en = out.cfe_loop_en;
    c.cfe_ctl.track = out.cfe_track;
    c.cfe_ctl.holdover = out.cfe_holdover;
    c.cfe_ctl.front_step = out.cfe_front_step;
    c.cpe_flush = out.cpe_flush;
    c.fsy_ctl.flush = out.fsy_flush;
    c.fsy_ctl.hold = out.fsy_hold;
    c.fsy_ctl.keep = out.fsy_keep;
    c.fsy_ctl.coast_rate = out.fsy_coast_rate;
    c.fsy_ctl.coast_shift = out.fsy_coast_shift;
    c.llr_flush = out.llr_flush;
    c.llr_unlock = out.llr_unlock;
  }

  Vnsy_top& top_;
  nsy_model::Sup model_;
  nsy_model::SupScore score_;
  uint64_t loads_ = 0;
  uint64_t fades_ = 0;
  uint64_t stamps_ = 0;
  uint64_t degenerate_rises_ = 0;
  bool degenerate_prev_ = false;
  uint64_t reloads_ = 0;
};
