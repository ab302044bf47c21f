#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <functional>
#include <memory>
#include <string>
#include <vector>

#include "Vnsy_sup_cmp_wrap.h"
#include "nsy_cmp_util.h"
#include "nsy_model_sup.h"
#include "nsy_tb_context.h"
#include "verilated.h"

using namespace nsy_model;

namespace {

// packs fields from the most significant end, in declaration order
class Packer {
 public:
  explicit Packer(unsigned width) : words_((width + 31) / 32, 0u), pos_(width) {}

  Packer& put(uint64_t value, unsigned width) {
    pos_ -= width;
    for (unsigned bit = 0; bit < width; ++bit)
      if ((value >> bit) & 1u) words_[(pos_ + bit) / 32] |= 1u << ((pos_ + bit) % 32);
    return *this;
  }

  const std::vector<uint32_t>& words() const { return words_; }

 private:
  std::vector<uint32_t> words_;
  unsigned pos_;
};

template <class Port>
void drive(Port& port, const std::vector<uint32_t>& words) {
  if constexpr (sizeof(Port) <= 4) {
    port = words.empty() ? 0u : words[0];
  } else if constexpr (sizeof(Port) <= 8) {
    port = (words.size() > 1 ? uint64_t{words[1]} << 32 : 0u) | words[0];
  } else {
    for (size_t word = 0; word < words.size(); ++word) port[word] = words[word];
  }
}

template <class Port>
std::vector<uint32_t> words(const Port& port, unsigned width) {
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

// dd_lms is driven although nsy_sup must not read it
void drive_inputs(Vnsy_sup_cmp_wrap& dut, const SupIn& in, bool dd_lms) {
  const SupCfg& c = in.cfg;
  Packer cfg(sup_cfg_bits());
  cfg.put(c.acq_en, 1).put(c.sweep_en, 1).put(c.loss_mask, 6).put(c.lock_dwell, 8).put(c.unlock_dwell, 8);
  for (uint32_t timeout : c.timeout) cfg.put(timeout, 20);
  cfg.put(c.timing_thresh, 16).put(c.cma_thresh, 16).put(c.freq_thresh, 16).put(c.vv_thresh, 16);
  cfg.put(c.sweep_step, 32).put(c.sweep_span, 32).put(c.sweep_tol, 16).put(c.sweep_settle, 4);
  cfg.put(c.fade_thresh, 16).put(c.fade_hyst, 16).put(c.fade_win, 4).put(c.fade_ref_shift, 5);
  cfg.put(c.holdover_max, 24).put(c.hand_thresh, 32).put(c.hand_step, 24);
  drive(dut.cfg_sup, cfg.words());
  dut.cfg_mode = c.mode;
  dut.cfg_retune = c.retune;
  dut.cfg_stats_snapshot = c.stats_snapshot;
  dut.cfg_nco_freq = c.nco_freq;
  dut.cfg_dec_log2 = c.dec_log2;
  dut.cfg_step_recip = c.step_recip;
  dut.cfg_step_nominal = c.step_nominal;
  dut.cfg_dd_lms = dd_lms;
  dut.time_in = in.time;

  const auto bits = sup_status_bits();
  drive(dut.ain_sts, Packer(bits[0]).put(0, 1 + 16 + 24 + 16).put(in.agc_locked, 1).words());
  drive(dut.ddc_sts, Packer(bits[1])
                         .put(in.beat_valid, 1)
                         .put(in.beat_didx, 8)
                         .put(in.beat_tag, 16)
                         .put(in.beat_power, 24)
                         .put(in.ddc_freq, 32)
                         .words());
  drive(dut.pol_sts, Packer(bits[2])
                         .put(0, 33)
                         .put(in.lag_valid, 1)
                         .put(static_cast<uint32_t>(in.lag_re), 32)
                         .put(static_cast<uint32_t>(in.lag_im), 32)
                         .words());
  drive(dut.tr_sts, Packer(bits[3]).put(in.tr_step, 32).put(0, 33).put(in.ted_power, 16).put(in.tr_slip, 1).put(0, 33).words());
  drive(dut.eq_sts, Packer(bits[4]).put(in.dispersion, 16).put(in.dispersion_valid, 1).put(0, 1 + 5).put(in.eq_reload, 1).words());
  drive(dut.cfe_sts, Packer(bits[5]).put(in.freq_valid, 1).put(static_cast<uint32_t>(in.cfe_freq), 32).put(in.variance, 16).words());
  drive(dut.cpe_sts, Packer(bits[6]).put(in.vv_mag, 16).put(0, 2).put(in.cpe_slip_count, 16).words());
  drive(dut.fsy_sts, Packer(bits[7])
                         .put(0, 1)
                         .put(in.fsy_search ? 0 : (in.fsy_locked ? 2 : 1), 2)
                         .put(in.fsy_locked, 1)
                         .put(in.fnum, 32)
                         .put(in.frame_start, 1)
                         .put(0, 16)
                         .put(in.start_didx, 8)
                         .put(in.start_sidx, 4)
                         .put(in.start_mu, 16)
                         .put(in.start_lane, 3)
                         .put(in.degenerate, 1)
                         .words());
  drive(dut.llr_sts, Packer(bits[8])
                         .put(0, 16)
                         .put(in.drop_count, 32)
                         .put(0, 64)
                         .put(in.erased_frame_count, 32)
                         .put(in.erased_symbol_count, 32)
                         .words());
}

SupOut read_outputs(const Vnsy_sup_cmp_wrap& dut) {
  const auto bits = sup_control_bits();
  SupPorts ports;
  ports.fade = words(dut.fade, Fade::WIDTH);
  ports.ain_ctl = words(dut.ain_ctl, bits[0]);
  ports.ddc_ctl = words(dut.ddc_ctl, bits[1]);
  ports.pol_ctl = words(dut.pol_ctl, bits[2]);
  ports.tr_ctl = words(dut.tr_ctl, bits[3]);
  ports.eq_ctl = words(dut.eq_ctl, bits[4]);
  ports.cfe_ctl = words(dut.cfe_ctl, bits[5]);
  ports.cpe_ctl = words(dut.cpe_ctl, bits[6]);
  ports.fsy_ctl = words(dut.fsy_ctl, bits[7]);
  ports.llr_ctl = words(dut.llr_ctl, bits[8]);
  ports.sts = words(dut.sts, sup_sts_bits());
  SupOut out;
  sup_unpack_outputs(ports, out);
  out.freq_report_valid = dut.freq_report_valid;
  out.freq_report = dut.freq_report;
  out.stamp_valid = dut.stamp_valid;
  out.stamp_frame = dut.stamp_frame;
  out.stamp_time = dut.stamp_time;
  out.stamp_frac = dut.stamp_frac;
  return out;
}

SupCfg reset_cfg() {
  SupCfg c;
  c.acq_en = true;
  c.sweep_en = true;
  c.loss_mask = 0x20;
  c.lock_dwell = 16;
  c.unlock_dwell = 64;
  c.timeout = {512, 2048, 2048, 8192, 2048, 65536 & 0xfffff};
  c.timing_thresh = 0x4000;
  c.cma_thresh = 0x0800;
  c.freq_thresh = 0xffff;
  c.vv_thresh = 0x200;
  c.sweep_step = 0x04000000;
  c.sweep_span = 0x20000000;
  c.sweep_tol = 0x1937;
  c.sweep_settle = 2;
  c.fade_thresh = 0x9000;
  c.fade_hyst = 0x2000;
  c.fade_win = 8;
  c.fade_ref_shift = 10;
  c.holdover_max = 0x40000;
  c.hand_thresh = 0x08000000;
  c.hand_step = 0x400000;
  c.step_recip = 0x20000;
  return c;
}

// what a case places around the decision of a failing sweep check block: the exit of
// SUP_TIMING, a step timeout, or a retune, acq_en low and a holdover expiry in turn
enum class Sync { none, state, timeout, causes };

// knobs of one case
struct Profile {
  double tick = 1.0;
  double accept = 0.8;
  // clocks after the flush until each condition holds: agc, timing, cma, freq, vv, frame
  std::array<long, 6> delay{400, 900, 1400, 1800, 2300, 3500};
  double dropout = 0.0;
  long dropout_len = 300;
  double fade = 0.0;
  long fade_len = 2000;
  double fade_depth = 0.1;
  // clocks into every SUP_SWEEP visit at which a fade of fade_len starts, none if negative
  long sweep_fade = -1;
  double retune = 0.0;
  double acq_off = 0.0;
  double snapshot = 0.002;
  double degenerate = 0.0;
  double reload = 0.0;
  // clocks over which the dispersion falls to its floor after the CMA condition holds
  double converge = 3000.0;
  // mode_e, or drawn anew with every retune when negative
  int mode = 0;
  // flag that a dropout clears, or any flag
  int dropout_only = -1;
  bool sweep = false;
  bool handover = false;
  bool counters_wrap = false;
  bool random_cfg = false;
  bool dd_lms_toggle = false;
  // fixed decimation, or random with random_cfg when negative
  int dec_log2 = -1;
  uint64_t clocks = 60000;
  // lag estimates per clock in the check states
  double lag_rate = 0.03;
  // sweep check blocks in SUP_TIMING to SUP_FRAME, each at an angle drawn as a multiple of
  // the range edge of the mode, or at random angles and magnitudes
  bool check = false;
  double edge_low = 0.95;
  double edge_high = 1.05;
  double noise_blocks = 0.0;
  // the multiple taken of the QPSK edge in every mode
  bool qpsk_edge = false;
  // per clock: step_recip redrawn, QPSK and BPSK exchanged, sweep_en cleared for a while
  double recip_change = 0.0;
  double mode_flip = 0.0;
  double sweep_off = 0.0;
  Sync sync = Sync::none;
  // the state whose exit or timeout a plan meets, and the lock flag that ends it
  uint8_t sync_state = sup_timing;
  unsigned sync_flag = lock_timing;
  // fixed fade window and holdover maximum, or the reset values when negative
  int fade_win = -1;
  long holdover_max = -1;
};

// statuses of a receive chain that locks a while after each flush, follows the
// controls of the unit under test and fades on request
class Plant {
 public:
  Plant(const Profile& profile, uint64_t seed) : p_(profile),
        random_(seed),
        reload_random_(seed + 1000),
        dispersion_random_(seed + 2000),
        step_random_(seed + 3000),
        search_random_(seed + 4000),
        mode_random_(seed + 5000),
        check_random_(seed + 6000) {
    in_.cfg = reset_cfg();
    in_.cfg.nco_freq = static_cast<uint32_t>(random_.bits(32));
    in_.tr_step = 0x5a000000u + static_cast<uint32_t>(random_.bits(20));
    in_.cfg.step_nominal = 0x40000000u + static_cast<uint32_t>(step_random_.bits(30));
    in_.time = random_.bits(40);
    target_ = static_cast<int32_t>(random_.range(0x9000000, 0x18000000)) * (random_.bits(1) ? 1 : -1);
    if (p_.random_cfg) {
      randomize_cfg();
      in_.cfg.dec_log2 = static_cast<uint8_t>(random_.range(0, 7));
    }
    if (p_.dec_log2 >= 0) in_.cfg.dec_log2 = static_cast<uint8_t>(p_.dec_log2);
    if (!p_.sweep) in_.cfg.sweep_en = false;
    if (p_.fade_win >= 0) in_.cfg.fade_win = static_cast<uint8_t>(p_.fade_win);
    if (p_.holdover_max >= 0) in_.cfg.holdover_max = static_cast<uint32_t>(p_.holdover_max);
    in_.cfg.mode = static_cast<uint8_t>(p_.mode >= 0 ? p_.mode : mode_random_.range(0, 3));
  }

  const SupIn& in() const { return in_; }
  bool dd_lms() const { return dd_lms_; }
  // the sweep check cases time their estimates by the block count of the model
  void attach(const Sup& model) { model_ = &model; }

  // inputs of the next clock from the outputs of this one
  void next(const SupOut& out) {
    SupIn& in = in_;
    SupCfg& c = in.cfg;
    ++in.time;
    ++clock_;
    // mode fields change only with a retune, three clocks after the pulse
    if (mode_change_ > 0 && --mode_change_ == 0) {
      if (p_.random_cfg) c.dec_log2 = static_cast<uint8_t>(random_.range(0, 7));
      if (p_.random_cfg) c.step_nominal = 0x40000000u + static_cast<uint32_t>(step_random_.bits(30));
      if (p_.mode < 0) c.mode = static_cast<uint8_t>(mode_random_.range(0, 3));
    }
    c.retune = p_.retune > 0 && random_.uniform() < p_.retune;
    if (c.retune && (p_.random_cfg || p_.mode < 0)) mode_change_ = 3;
    if (acq_off_ > 0) --acq_off_;
    else if (p_.acq_off > 0 && random_.uniform() < p_.acq_off) acq_off_ = random_.range(1, 600);
    c.acq_en = acq_off_ == 0;
    c.stats_snapshot = random_.uniform() < p_.snapshot;
    if (p_.random_cfg && random_.uniform() < 0.0005) randomize_cfg();
    if (!p_.sweep) c.sweep_en = false;
    if (p_.sweep_off > 0) {
      if (sweep_off_left_ > 0) --sweep_off_left_;
      else if (check_random_.uniform() < p_.sweep_off) sweep_off_left_ = check_random_.range(1, 300);
      c.sweep_en = p_.sweep && sweep_off_left_ == 0;
    }
    if (p_.recip_change > 0 && check_random_.uniform() < p_.recip_change)
      c.step_recip = static_cast<uint32_t>(check_random_.range(0x20000, 0x40000));
    if (p_.mode_flip > 0 && check_random_.uniform() < p_.mode_flip) c.mode ^= 1u;
    if (p_.check) plan_check(c);
    if (p_.dd_lms_toggle && random_.uniform() < 0.0003) dd_lms_ = !dd_lms_;

    // the front NCO takes a load with an accepted converter beat
    if (out.ddc_flush) since_flush_ = 0;
    else ++since_flush_;
    if (out.ddc_freq_load && random_.uniform() < p_.accept) in.ddc_freq = out.ddc_freq;

    // fades and dropouts
    if (out.state == sup_sweep) ++in_sweep_;
    else in_sweep_ = 0;
    if (p_.sweep_fade >= 0 && in_sweep_ == p_.sweep_fade) fade_left_ = p_.fade_len;
    if (clock_ == plan_.fade) fade_left_ = p_.fade_len + 1;
    if (fade_left_ > 0) --fade_left_;
    else if (p_.fade > 0 && random_.uniform() < p_.fade) fade_left_ = random_.range(p_.fade_len / 4, p_.fade_len);
    if (dropout_left_ > 0) --dropout_left_;
    else if (p_.dropout > 0 && random_.uniform() < p_.dropout) {
      dropout_left_ = random_.range(1, p_.dropout_len);
      dropout_flag_ = p_.dropout_only >= 0 ? static_cast<unsigned>(p_.dropout_only) : static_cast<unsigned>(random_.range(0, 5));
    }

    auto good = [&](unsigned flag) {
      if (flag == p_.sync_flag && p_.sync == Sync::state && !released_) return false;
      return since_flush_ > p_.delay[flag] && !(dropout_left_ > 0 && dropout_flag_ == flag);
    };

    in.beat_valid = random_.uniform() < p_.tick;
    if (in.beat_valid) {
      ++in.beat_didx;
      in.beat_tag = static_cast<uint16_t>(in.beat_tag + (1u << std::min<unsigned>(c.dec_log2, 6)));
      const double level = fade_left_ > 0 ? p_.fade_depth : 1.0;
      const double noise = 1.0 + 0.1 * (random_.uniform() - 0.5);
      in.beat_power = static_cast<uint32_t>(200000.0 * level * noise) & 0xffffff;
    }
    in.agc_locked = good(0);
    in.ted_power = good(1) ? static_cast<uint16_t>(random_.range(0, 0x3000)) : static_cast<uint16_t>(random_.range(0x5000, 0xffff));
    // nsy_eq keeps dispersion_valid from its 256th sample to the flush, and the dispersion
    // decays towards a floor once the equalizer converges; the draws of the main stream are
    // kept, so the other statuses of a seed stay as they were
    if (!out.eq_flush && random_.uniform() < 0.02) random_.bits(16);
    if (out.eq_flush) since_eq_flush_ = 0;
    else ++since_eq_flush_;
    in.dispersion_valid = since_eq_flush_ > 300;
    if (!good(2)) {
      in.dispersion = static_cast<uint16_t>(dispersion_random_.range(0x900, 0x4000));
    } else {
      const double converging = std::exp(-static_cast<double>(since_flush_ - p_.delay[2]) / p_.converge);
      const double level = 0x180 + 0x500 * converging + static_cast<double>(dispersion_random_.range(-0x40, 0x40));
      in.dispersion = static_cast<uint16_t>(level);
    }
    in.freq_valid = out.cfe_loop_en && !out.cfe_flush ? (in.freq_valid ? random_.uniform() < 0.98 : random_.uniform() < 0.05) : false;
    if (random_.uniform() < 0.05) {
      if (p_.handover) {
        const int32_t residual = target_ - static_cast<int32_t>(in.ddc_freq - c.nco_freq) * 4;
        in.cfe_freq = residual + static_cast<int32_t>(random_.range(-0x100000, 0x100000));
        target_ += static_cast<int32_t>(random_.range(-0x40000, 0x60000));
      } else {
        in.cfe_freq = static_cast<int32_t>(random_.range(-0x2000000, 0x2000000));
      }
    }
    in.variance = good(3) ? static_cast<uint16_t>(random_.range(0, 0x8000)) : 0xffff;
    in.vv_mag = good(4) ? static_cast<uint16_t>(random_.range(0x200, 0x500)) : static_cast<uint16_t>(random_.range(0, 0x1ff));
    in.fsy_locked = good(5);

    // sweep estimates from the residual between a hidden carrier and the front NCO
    in.lag_valid = random_.uniform() < 0.03;
    if (in.lag_valid) {
      const int64_t residual = static_cast<int64_t>(target_) - static_cast<int32_t>(in.ddc_freq - c.nco_freq);
      in.lag_re = 0x100000 + static_cast<int32_t>(random_.range(-4000, 4000));
      in.lag_im = static_cast<int32_t>(residual >> 9) + static_cast<int32_t>(random_.range(-2000, 2000));
    }
    if (p_.check) check_estimate(in);

    // nsy_fsy numbers no frame after a flush that does not keep its count
    if (out.fsy_flush && !out.fsy_keep) in.fnum = 0xffffffffu;

    // frame starts held for one to three clocks
    if (start_left_ > 0) {
      --start_left_;
      in.frame_start = start_left_ > 0;
    } else if (in.fsy_locked && random_.uniform() < 0.004) {
      start_left_ = random_.range(2, 4);
      in.frame_start = true;
      // a frame start raised from search is a detection, which leaves search
      in.fsy_search = false;
      ++in.fnum;
      in.start_didx = static_cast<uint8_t>(in.beat_didx - random_.range(2, 60));
      in.start_sidx = static_cast<uint8_t>(random_.bits(4));
      in.start_mu = static_cast<uint16_t>(random_.bits(16));
      in.start_lane = static_cast<uint8_t>(random_.bits(3));
      c.step_recip = static_cast<uint32_t>(random_.range(0x20000, 0x40000));
    } else {
      in.frame_start = false;
      if (search_random_.uniform() < 0.002) in.fsy_search = !in.fsy_search;
    }
    in.eq_reload = !in.eq_reload && p_.reload > 0 && reload_random_.uniform() < p_.reload;
    in.degenerate = p_.degenerate > 0 && (in.degenerate ? random_.uniform() < 0.9 : random_.uniform() < p_.degenerate);

    // running counts of the units
    in.tr_slip = random_.uniform() < 0.003;
    if (out.cpe_flush) in.cpe_slip_count = 0;
    else if (random_.uniform() < 0.002) in.cpe_slip_count = static_cast<uint16_t>(in.cpe_slip_count + random_.range(1, 3));
    if (random_.uniform() < 0.002) in.drop_count += static_cast<uint32_t>(random_.range(1, 4));
    if (p_.counters_wrap && random_.uniform() < 0.001) {
      in.drop_count += 0x80000000u;
      in.erased_symbol_count += 0xC0000000u;
    }
    if (random_.uniform() < 0.001) in.erased_frame_count += 1;
  }

 private:
  static constexpr uint64_t kNever = ~uint64_t{0};

  // clocks of the last estimate of a block and of what is placed around its decision
  struct Plan {
    bool armed = false;
    uint64_t last = kNever;
    uint64_t release = kNever;
    uint64_t retune = kNever;
    uint64_t acq_off = kNever;
    uint64_t fade = kNever;
  };

  static bool check_state(uint8_t state) { return state >= sup_timing && state <= sup_frame; }

  // arms a plan when the next estimate would complete a block and no block is in flight;
  // the model's state() is the state register of the clock being driven
  void plan_check(SupCfg& c) {
    const uint8_t state = model_->state();
    if (state == sup_idle) {
      released_ = false;
      if (p_.sync == Sync::timeout) c.timeout[p_.sync_state - sup_agc] = reset_cfg().timeout[p_.sync_state - sup_agc];
    }
    if (plan_.armed && clock_ > plan_.last + 16) plan_ = Plan();
    const bool timing_only = p_.sync == Sync::state || p_.sync == Sync::timeout;
    if (p_.sync != Sync::none && !plan_.armed && check_state(state) && (!timing_only || state == p_.sync_state) &&
        model_->check_estimates() == 15 && model_->check_due() < 0) {
      const unsigned attempt = attempts_++;
      plan_ = Plan();
      plan_.armed = true;
      plan_.last = clock_ + 10;
      // the block decides 13 clocks after the lag_valid of its last estimate
      const uint64_t decision = plan_.last + 13;
      const int64_t near = static_cast<int64_t>(attempt % 3) - 1;
      if (p_.sync == Sync::state) {
        // the first of lock_dwell passing ticks, whose flag the sequencer reads 3 clocks later
        const int64_t offset = static_cast<int64_t>(attempt % 5) - 2;
        const unsigned dwell = std::max<unsigned>(c.lock_dwell, 1);
        plan_.release = decision + offset - dwell - 2;
      } else if (p_.sync == Sync::timeout) {
        // one tick counted in every clock, so the timer reaches this value in the decision clock
        const uint64_t reached = model_->step_timer() + (decision - clock_ + 1);
        c.timeout[p_.sync_state - sup_agc] = static_cast<uint32_t>(reached + near);
      } else {
        const unsigned kind = attempt % 3;
        const int64_t shift = static_cast<int64_t>(attempt / 3 % 3) - 1;
        if (kind == 0) plan_.retune = decision + shift;
        else if (kind == 1) plan_.acq_off = decision + shift;
        else plan_.fade = plan_.last + static_cast<int64_t>(attempt / 3 % 7) - 5;
      }
    }
    if (clock_ == plan_.retune) c.retune = true;
    if (clock_ == plan_.acq_off) c.acq_en = false;
    if (clock_ == plan_.release) released_ = true;
  }

  // lag estimates of the check states, drawn anew for every block
  void check_estimate(SupIn& in) {
    if (!check_state(model_->state())) return;
    if (plan_.armed) in.lag_valid = clock_ == plan_.last;
    else in.lag_valid = check_random_.uniform() < p_.lag_rate;
    if (!in.lag_valid) return;

    if (model_->check_estimates() == 0) {
      noise_block_ = check_random_.uniform() < p_.noise_blocks;
      factor_ = p_.edge_low + (p_.edge_high - p_.edge_low) * check_random_.uniform();
      sign_ = check_random_.bits(1) ? 1.0 : -1.0;
      magnitude_ = std::ldexp(1.0, 12) * std::pow(2.0, 18.9 * check_random_.uniform());
    }
    if (noise_block_) {
      const unsigned shift = static_cast<unsigned>(check_random_.range(0, 20));
      in.lag_re = static_cast<int32_t>(static_cast<uint32_t>(check_random_.bits(32))) >> shift;
      in.lag_im = static_cast<int32_t>(static_cast<uint32_t>(check_random_.bits(32))) >> shift;
      return;
    }
    // range edge in cycles per sample, Rs/8 or Rs/4 over S samples per symbol
    const double samples = static_cast<double>(in.cfg.step_recip) / 65536.0;
    const bool qpsk = p_.qpsk_edge || mode_qpsk(static_cast<Mode>(in.cfg.mode & 3));
    const double edge = (qpsk ? 0.125 : 0.25) / samples;
    const double angle = 2.0 * M_PI * factor_ * edge * sign_;
    const double spread = magnitude_ * 0.002;
    const double re = magnitude_ * std::cos(angle) + spread * check_random_.normal();
    const double im = magnitude_ * std::sin(angle) + spread * check_random_.normal();
    const double limit = 2147483647.0;
    in.lag_re = static_cast<int32_t>(std::llround(std::max(-limit, std::min(limit, re))));
    in.lag_im = static_cast<int32_t>(std::llround(std::max(-limit, std::min(limit, im))));
  }

  void randomize_cfg() {
    SupCfg& c = in_.cfg;
    const uint8_t dwells[] = {0, 1, 2, 5, 16, 64};
    c.lock_dwell = dwells[random_.range(0, 5)];
    c.unlock_dwell = dwells[random_.range(0, 5)];
    c.loss_mask = static_cast<uint8_t>(random_.bits(6));
    for (uint32_t& timeout : c.timeout) {
      const long choice = random_.range(0, 3);
      timeout = choice == 0 ? 0 : (choice == 1 ? static_cast<uint32_t>(random_.range(1, 300)) : static_cast<uint32_t>(random_.range(300, 6000)));
    }
    c.sweep_settle = static_cast<uint8_t>(random_.bits(4) & 3);
    c.fade_win = static_cast<uint8_t>(random_.bits(4));
    c.fade_ref_shift = static_cast<uint8_t>(random_.range(0, 12));
    c.holdover_max = random_.uniform() < 0.2 ? 0 : static_cast<uint32_t>(random_.range(1, 3000));
    c.hand_thresh = random_.uniform() < 0.2 ? 0 : static_cast<uint32_t>(random_.range(0, 0x08000000));
    c.hand_step = static_cast<uint32_t>(random_.bits(24));
    c.sweep_tol = static_cast<uint16_t>(random_.range(0x400, 0x4000));
  }

  Profile p_;
  nsy_cmp::Random random_;
  // reload events draw from their own stream, so the other statuses of a seed stay as they were
  nsy_cmp::Random reload_random_;
  nsy_cmp::Random dispersion_random_;
  nsy_cmp::Random step_random_;
  nsy_cmp::Random search_random_;
  nsy_cmp::Random mode_random_;
  nsy_cmp::Random check_random_;
  SupIn in_;
  long since_flush_ = 0;
  long since_eq_flush_ = 0;
  long fade_left_ = 0;
  long in_sweep_ = 0;
  long dropout_left_ = 0;
  unsigned dropout_flag_ = 0;
  long acq_off_ = 0;
  long start_left_ = 0;
  long mode_change_ = 0;
  int32_t target_ = 0;
  bool dd_lms_ = false;

  const Sup* model_ = nullptr;
  uint64_t clock_ = 0;
  long sweep_off_left_ = 0;
  bool noise_block_ = false;
  double factor_ = 1.0;
  double sign_ = 1.0;
  double magnitude_ = 1048576.0;
  Plan plan_;
  unsigned attempts_ = 0;
  bool released_ = false;
};

enum Event : unsigned {
  ev_sweep_step,
  ev_hand_step,
  ev_fade,
  ev_holdover,
  ev_expiry,
  ev_loss,
  ev_timeout,
  ev_relock,
  ev_snapshot,
  ev_stamp,
  ev_report,
  ev_ortho,
  ev_reload,
  ev_dd_start,
  ev_dd_stop,
  ev_settle_wait,
  ev_retune,
  ev_saturated,
  ev_sweep_fade,
  ev_fade_held,
  ev_fade_followed,
  ev_keep,
  ev_no_keep,
  ev_unnumbered,
  ev_unlock_open,
  ev_unlock_end,
  ev_unlock_close,
  ev_unlock_back,
  ev_rearm,
  ev_detected,
  ev_cma_wait,
  ev_frame_slip,
  ev_check_block,
  ev_check_pass,
  ev_check_fail,
  ev_check_restart,
  ev_check_timeout,
  ev_check_higher,
  ev_check_dropped,
  ev_check_ignored,
  ev_check_in_fade,
  ev_check_cleared_state,
  ev_check_cleared_sweep_en,
  ev_check_cleared_fade,
  EVENTS
};

const char* const kEventNames[EVENTS] = {"sweep steps", "handover steps", "fades", "holdovers", "expiries", "losses",
                                         "timeouts", "relocks", "snapshots", "stamps", "reports", "ortho pulses",
                                         "reload events", "DD starts", "DD stops without flush", "settle waits", "retunes",
                                         "saturated snapshots", "fades in the sweep", "held frequency in holdover",
                                         "held rate in holdover", "flushes keeping the frame count",
                                         "flushes after the first clearing it", "own restarts before a numbered frame",
                                         "unlock windows opened outside a flush", "unlock windows ended",
                                         "unlock windows closed", "unlock onsets moved back", "fade detector re-arms",
                                         "detected frame starts off lane 0", "DP settle waits in SUP_CMA",
                                         "slips in SUP_FRAME", "check blocks", "check passes", "check failures",
                                         "check restarts", "check failures with a step timeout",
                                         "check failures with a higher cause", "check failures at a state change",
                                         "check failures ignored", "check failures in a fade",
                                         "check blocks cleared by the state", "check blocks cleared by sweep_en",
                                         "check blocks cleared by a fade"};

struct Case {
  std::string name;
  uint64_t seed;
  Profile profile;
  // events the case must reach
  std::vector<Event> wanted;
};

// one clock edge; the model takes the inputs of the clock and the outputs are compared
// before the next edge
std::string run_case(const Case& test, nsy_cmp::Tally& tally) {
  auto context = nsy_tb::make_context();
  auto dut = std::make_unique<Vnsy_sup_cmp_wrap>(context.get());
  nsy_tb::check_initial_state(*dut, dut->time_in, "time_in");
  // final blocks run on every return, which is where a coverage build writes its counts
  struct Finish {
    Vnsy_sup_cmp_wrap& wrap;
    ~Finish() { wrap.final(); }
  } finish{*dut};
  Plant plant(test.profile, test.seed);
  Sup model;
  plant.attach(model);
  SupScore score;

  nsy_tb::power_on_reset(*dut);
  drive_inputs(*dut, plant.in(), plant.dd_lms());
  dut->eval();
  for (int clock = 0; clock < 4; ++clock) {
    dut->clk = 1;
    dut->eval();
    dut->clk = 0;
    dut->eval();
  }
  dut->rst_n = 1;
  dut->eval();

  const auto bits = sup_status_bits();
  bool widths = dut->width_cfg == sup_cfg_bits() && dut->width_sts == sup_sts_bits();
  std::array<unsigned, 9> status{};
  for (unsigned unit = 0; unit < 9; ++unit) status[unit] = (dut->width_status[unit / 2] >> (16 * (unit % 2))) & 0xffffu;
  for (unsigned unit = 0; unit < 9; ++unit) widths &= status[unit] == bits[unit];
  if (!widths) {
    std::printf("     widths cfg %u/%u sts %u/%u status", dut->width_cfg, sup_cfg_bits(), dut->width_sts, sup_sts_bits());
    for (unsigned unit = 0; unit < 9; ++unit) std::printf(" %u/%u", status[unit], bits[unit]);
    std::printf("\n");
    return "struct widths differ from the layout of the model";
  }

  std::array<uint64_t, 9> reached{};
  std::array<uint64_t, EVENTS> events{};
  SupOut before;
  bool held_in_frame = false;
  bool held_in_cma = false;
  uint16_t slips_before = 0;
  std::deque<std::string> history;
  bool search_before = true;
  bool start_before = false;
  for (uint64_t clock = 0; clock < test.profile.clocks; ++clock) {
    const SupOut seen = read_outputs(*dut);
    const SupIn& now = plant.in();
    events[ev_detected] += now.frame_start && !start_before && search_before && now.start_lane != 0;
    search_before = now.fsy_search;
    start_before = now.frame_start;
    score.compare(clock, model.out(), seen);
    if (seen.state < reached.size()) ++reached[seen.state];
    if (seen.ddc_freq_load && seen.cfe_front_step != 0 && !before.ddc_freq_load && seen.cfe_front_step != before.cfe_front_step)
      ++events[seen.state == sup_track ? ev_hand_step : ev_sweep_step];
    if (seen.hand_busy && !before.hand_busy && seen.state == sup_track) ++events[ev_hand_step];
    events[ev_fade] += seen.ev_fade_on;
    events[ev_holdover] += seen.state == sup_holdover && before.state != sup_holdover;
    events[ev_expiry] += seen.ev_expire;
    events[ev_loss] += seen.ev_loss && !seen.ev_expire;
    events[ev_timeout] += seen.ev_timeout;
    events[ev_relock] += seen.relock_count != before.relock_count;
    events[ev_snapshot] += plant.in().cfg.stats_snapshot;
    events[ev_stamp] += seen.stamp_valid;
    events[ev_report] += seen.freq_report_valid;
    events[ev_ortho] += seen.eq_ortho && !before.eq_ortho;
    events[ev_reload] += seen.ev_reload;
    events[ev_dd_start] += !seen.eq_dd_wait && before.eq_dd_wait;
    events[ev_settle_wait] += seen.state == sup_frame && before.state == sup_frame && (seen.locks & (1u << lock_frame)) &&
                              (before.locks & (1u << lock_frame)) && !held_in_frame;
    held_in_frame = seen.state == sup_frame && before.state == sup_frame && (seen.locks & (1u << lock_frame)) &&
                    (before.locks & (1u << lock_frame));
    const bool cma_flag = seen.locks & (1u << lock_cma);
    events[ev_cma_wait] += seen.state == sup_cma && cma_flag && now.cfg.mode >= 2 && !held_in_cma;
    held_in_cma = seen.state == sup_cma && cma_flag && now.cfg.mode >= 2;
    events[ev_frame_slip] += seen.state == sup_frame && now.cpe_slip_count != slips_before;
    slips_before = now.cpe_slip_count;
    events[ev_dd_stop] += seen.eq_dd_wait && !before.eq_dd_wait && seen.eq_dd_en && !seen.eq_flush;
    events[ev_retune] += plant.in().cfg.retune;
    events[ev_sweep_fade] += seen.sts_fade && !before.sts_fade && seen.state == sup_sweep;
    events[ev_fade_held] += seen.state == sup_holdover && before.sts_fade && !seen.cfe_loop_en;
    events[ev_fade_followed] += seen.state == sup_holdover && before.sts_fade && seen.cfe_loop_en;
    if (seen.fsy_flush && !before.fsy_flush) {
      if (seen.fsy_keep) ++events[ev_keep];
      else if (clock > 300) ++events[ev_no_keep];
      if (!seen.fsy_keep && before.ev_reacq) ++events[ev_unnumbered];
    }
    const Fade& unlock = seen.llr_unlock;
    const Fade& unlock_before = before.llr_unlock;
    const bool unlock_open = unlock.active && !unlock.ended;
    const bool unlock_was_open = unlock_before.active && !unlock_before.ended;
    events[ev_unlock_open] += unlock_open && !unlock_was_open && seen.state != sup_idle;
    events[ev_unlock_end] += unlock.ended && !unlock_before.ended;
    events[ev_unlock_close] += !unlock.active && unlock_before.active;
    events[ev_unlock_back] += unlock_open && unlock_was_open && unlock.onset != unlock_before.onset &&
                              static_cast<uint16_t>(unlock_before.onset - unlock.onset) < 0x8000u;
    events[ev_rearm] += before.sts_fade && !seen.fade.active && !seen.ev_fade_off && seen.state >= sup_sweep &&
                        seen.state <= sup_frame;
    for (unsigned stat = 0; stat < SUP_STATS; ++stat)
      events[ev_saturated] += seen.stat[stat] == 0xffffffffu && before.stat[stat] != 0xffffffffu;
    before = seen;
    char line[160];
    std::snprintf(line, sizeof(line), "  clock %llu: state %u locks 0x%02x fade %d/%d tick %d load %d freq 0x%08x hand %d deg %d ortho %d/%d dec %u tag 0x%04x",
                  static_cast<unsigned long long>(clock), seen.state, seen.locks, seen.fade.active, seen.fade.ended,
                  plant.in().beat_valid, seen.ddc_freq_load, seen.ddc_freq, seen.hand_busy,
                  plant.in().degenerate, seen.eq_ortho, model.out().eq_ortho, plant.in().cfg.dec_log2, plant.in().beat_tag);
    history.push_back(line);
    if (history.size() > 12) history.pop_front();
    if (score.failed()) {
      for (const std::string& entry : history) std::printf("%s\n", entry.c_str());
      return score.first();
    }

    const SupIn& in = plant.in();
    drive_inputs(*dut, in, plant.dd_lms());
    dut->eval();
    model.clock(in);
    dut->clk = 1;
    dut->eval();
    dut->clk = 0;
    plant.next(seen);
    drive_inputs(*dut, plant.in(), plant.dd_lms());
    dut->eval();
  }
  const SupCheckCounts& check = model.check_counts();
  events[ev_check_block] = check.blocks;
  events[ev_check_pass] = check.passes;
  events[ev_check_fail] = check.failures;
  events[ev_check_restart] = check.restarts;
  events[ev_check_timeout] = check.with_timeout;
  events[ev_check_higher] = check.with_higher;
  events[ev_check_dropped] = check.dropped;
  events[ev_check_ignored] = check.ignored;
  events[ev_check_in_fade] = check.in_fade;
  events[ev_check_cleared_state] = check.cleared_state;
  events[ev_check_cleared_sweep_en] = check.cleared_sweep_en;
  events[ev_check_cleared_fade] = check.cleared_fade;
  std::printf("     %s: %llu clocks, clocks per state", test.name.c_str(),
              static_cast<unsigned long long>(score.compared()));
  for (uint64_t count : reached) std::printf(" %llu", static_cast<unsigned long long>(count));
  std::printf("\n      ");
  for (unsigned event = 0; event < EVENTS; ++event)
    std::printf("%s %llu%s", kEventNames[event], static_cast<unsigned long long>(events[event]),
                event + 1 < EVENTS ? ", " : "\n");
  (void)tally;
  for (Event event : test.wanted)
    if (events[event] == 0) return std::string("no ") + kEventNames[event] + " reached";
  return {};
}

}  // namespace

int main(int argc, char** argv) {
  nsy_tb::keep_arguments(argc, argv);
  nsy_cmp::Tally tally;
  std::vector<Case> cases;

  {
    Profile p;
    cases.push_back({"sequence", 11, p, {ev_stamp, ev_detected, ev_report, ev_snapshot, ev_dd_start, ev_settle_wait}});
  }
  {
    Profile p;
    p.tick = 0.3;
    p.accept = 0.4;
    p.clocks = 80000;
    cases.push_back({"tick_gaps", 12, p, {ev_stamp, ev_detected, ev_dd_start, ev_settle_wait}});
  }
  {
    Profile p;
    p.sweep = true;
    p.clocks = 80000;
    cases.push_back({"sweep", 13, p, {ev_sweep_step}});
  }
  {
    Profile p;
    p.mode = 3;
    p.converge = 800;
    // the VV condition after the DP settle wait, so that SUP_FRAME waits for the carrier run
    p.delay = {400, 900, 1400, 1800, 7500, 3500};
    p.dropout = 0.0002;
    p.dropout_only = lock_vv;
    p.retune = 0.00005;
    p.clocks = 120000;
    cases.push_back({"dual_settle", 24, p, {ev_cma_wait, ev_settle_wait, ev_frame_slip, ev_retune, ev_stamp, ev_dd_start}});
  }
  {
    // about three blocks of a dispersion above cma_thresh in SUP_CMA before the CMA condition
    Profile p;
    p.mode = 3;
    p.converge = 800;
    p.delay = {400, 900, 4000, 1800, 2300, 3500};
    p.retune = 0.00005;
    p.clocks = 120000;
    cases.push_back({"dual_plateau", 25, p, {ev_cma_wait, ev_retune, ev_stamp, ev_dd_start}});
  }
  {
    Profile p;
    p.fade = 0.0004;
    p.fade_len = 3000;
    p.clocks = 120000;
    cases.push_back({"fades", 14, p, {ev_fade, ev_holdover, ev_relock, ev_fade_held}});
  }
  {
    Profile p;
    p.fade = 0.0004;
    p.fade_len = 3000;
    p.fade_depth = 0.0;
    p.random_cfg = true;
    p.mode = 2;
    p.converge = 500;
    p.clocks = 120000;
    cases.push_back({"fades_random_settings", 15, p, {ev_fade, ev_expiry, ev_timeout, ev_rearm}});
  }
  {
    Profile p;
    p.dropout = 0.001;
    p.random_cfg = true;
    p.clocks = 120000;
    cases.push_back({"loss_and_timeouts", 16, p,
                     {ev_loss, ev_timeout, ev_relock, ev_keep, ev_unnumbered, ev_unlock_open, ev_unlock_end,
                      ev_unlock_close}});
  }
  {
    Profile p;
    p.retune = 0.0002;
    p.acq_off = 0.0001;
    p.sweep = true;
    p.clocks = 120000;
    cases.push_back({"retune_and_acq_en", 17, p, {ev_retune, ev_sweep_step}});
  }
  {
    Profile p;
    p.handover = true;
    p.clocks = 60000;
    cases.push_back({"handover", 18, p, {ev_hand_step}});
  }
  {
    Profile p;
    p.handover = true;
    p.fade = 0.0002;
    p.tick = 0.5;
    p.dd_lms_toggle = true;
    p.degenerate = 0.0005;
    p.reload = 0.0005;
    p.dropout = 0.0003;
    p.dropout_only = lock_vv;
    p.clocks = 80000;
    cases.push_back({"handover_fades_gears", 19, p,
                     {ev_hand_step, ev_fade, ev_ortho, ev_reload, ev_dd_start, ev_dd_stop, ev_unlock_open, ev_unlock_end}});
  }
  {
    Profile p;
    p.snapshot = 0.01;
    p.counters_wrap = true;
    p.degenerate = 0.001;
    p.reload = 0.002;
    p.clocks = 60000;
    cases.push_back({"statistics", 20, p, {ev_snapshot, ev_stamp, ev_detected, ev_ortho, ev_reload, ev_saturated}});
  }
  {
    Profile p;
    p.sweep = true;
    p.sweep_fade = 60;
    p.fade_len = 1500;
    p.clocks = 60000;
    cases.push_back({"fade_sweep", 22, p, {ev_sweep_fade, ev_sweep_step}});
  }
  {
    Profile p;
    p.fade = 0.0004;
    p.fade_len = 3000;
    p.dec_log2 = 6;
    p.clocks = 120000;
    cases.push_back({"fades_decimated", 23, p, {ev_fade, ev_holdover, ev_relock, ev_fade_followed}});
  }
  {
    Profile p;
    p.tick = 0.6;
    p.fade = 0.0003;
    p.fade_len = 1000;
    p.dropout = 0.0005;
    p.retune = 0.00005;
    p.acq_off = 0.00005;
    p.sweep = true;
    p.handover = true;
    p.random_cfg = true;
    p.dd_lms_toggle = true;
    p.degenerate = 0.0005;
    p.reload = 0.0005;
    p.converge = 500;
    p.mode = -1;
    p.clocks = 200000;
    // losses are required of loss_and_timeouts; this case reaches SUP_TRACK for a few hundred
    // clocks only, before its carrier drifts out of the sweep span
    cases.push_back({"random", 21, p,
                     {ev_fade, ev_timeout, ev_retune, ev_sweep_step, ev_expiry, ev_keep, ev_no_keep, ev_rearm}});
  }

  {
    Profile p;
    p.sweep = true;
    p.check = true;
    p.mode = 1;
    p.lag_rate = 0.1;
    p.recip_change = 0.002;
    p.clocks = 150000;
    cases.push_back({"check_qpsk", 26, p, {ev_check_pass, ev_check_restart, ev_check_cleared_state}});
  }
  {
    Profile p;
    p.sweep = true;
    p.check = true;
    p.mode = 2;
    p.lag_rate = 0.1;
    p.recip_change = 0.002;
    p.clocks = 150000;
    cases.push_back({"check_bpsk", 27, p, {ev_check_pass, ev_check_restart, ev_check_cleared_state}});
  }
  {
    // blocks mostly inside the range, so that acquisitions reach SUP_TRACK with a block open
    Profile p;
    p.sweep = true;
    p.check = true;
    p.mode = 1;
    p.lag_rate = 0.05;
    p.edge_low = 0.5;
    p.edge_high = 1.01;
    p.clocks = 150000;
    cases.push_back({"check_track", 33, p, {ev_check_pass, ev_check_cleared_state, ev_dd_start}});
  }
  {
    // blocks between the two range edges while the mode and step_recip change under them
    Profile p;
    p.sweep = true;
    p.check = true;
    p.mode = 1;
    p.lag_rate = 0.1;
    p.qpsk_edge = true;
    p.edge_low = 1.05;
    p.edge_high = 1.95;
    p.mode_flip = 0.2;
    p.recip_change = 0.1;
    p.clocks = 150000;
    cases.push_back({"check_mode_edge", 28, p, {ev_check_pass, ev_check_restart}});
  }
  {
    Profile p;
    p.sweep = true;
    p.check = true;
    p.mode = 3;
    p.tick = 0.7;
    p.lag_rate = 0.1;
    p.noise_blocks = 0.25;
    p.fade = 0.001;
    p.fade_len = 600;
    p.sweep_off = 0.002;
    p.clocks = 150000;
    cases.push_back({"check_fades", 29, p,
                     {ev_check_pass, ev_check_restart, ev_check_cleared_state, ev_check_cleared_sweep_en,
                      ev_check_cleared_fade}});
  }
  {
    Profile p;
    p.sweep = true;
    p.check = true;
    p.mode = 1;
    p.tick = 1.0;
    p.lag_rate = 0.1;
    p.edge_low = 1.3;
    p.edge_high = 1.4;
    p.delay[lock_timing] = 0;
    p.delay[lock_cma] = 0;
    p.sync = Sync::state;
    p.sync_state = sup_cma;
    p.sync_flag = lock_cma;
    p.clocks = 100000;
    // the carrier flags set from the start, so that a block can fail in the early states
    p.delay[lock_freq] = 0;
    p.delay[lock_vv] = 0;
    cases.push_back({"check_state_change", 30, p, {ev_check_dropped, ev_check_restart}});
  }
  {
    Profile p;
    p.sweep = true;
    p.check = true;
    p.mode = 1;
    p.tick = 1.0;
    p.lag_rate = 0.1;
    p.edge_low = 1.3;
    p.edge_high = 1.4;
    p.delay[lock_timing] = 0;
    p.delay[lock_cma] = 100000000;
    p.sync = Sync::timeout;
    p.sync_state = sup_cma;
    p.clocks = 100000;
    // the carrier flags set from the start, so that a block can fail in the early states
    p.delay[lock_freq] = 0;
    p.delay[lock_vv] = 0;
    cases.push_back({"check_step_timeout", 31, p, {ev_check_timeout, ev_check_restart, ev_check_ignored}});
  }
  {
    Profile p;
    p.sweep = true;
    p.check = true;
    p.mode = 0;
    p.tick = 1.0;
    p.lag_rate = 0.1;
    p.edge_low = 1.3;
    p.edge_high = 1.4;
    p.fade_len = 200;
    p.fade_win = 1;
    p.holdover_max = 9;
    p.sync = Sync::causes;
    p.clocks = 150000;
    // the carrier flags set from the start, so that a block can fail in the early states
    p.delay[lock_freq] = 0;
    p.delay[lock_vv] = 0;
    cases.push_back({"check_causes", 32, p,
                     {ev_check_higher, ev_check_restart, ev_check_ignored, ev_check_in_fade, ev_check_cleared_fade,
                      ev_retune, ev_expiry}});
  }

  const char* only = std::getenv("NSY_CMP_CASE");
  for (const Case& test : cases) {
    if (only && test.name != only) continue;
    const std::string error = run_case(test, tally);
    tally.check(error.empty(), "nsy_sup " + test.name + ": " + error);
  }
  return tally.finish();
}
