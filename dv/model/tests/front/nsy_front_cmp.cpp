#include <cmath>
#include <cstdio>
#include <memory>
#include <string>

#include "Vnsy_front_cmp_wrap.h"
#include "nsy_channel.h"
#include "nsy_cmp_util.h"
#include "nsy_model_ain.h"
#include "nsy_model_ddc.h"
#include "nsy_model_eq.h"
#include "nsy_model_pol.h"
#include "nsy_model_tr.h"
#include "nsy_tb_context.h"
#include "nsy_tx.h"
#include "verilated.h"

using namespace nsy_model;

namespace {

struct Setup {
  std::string name;
  uint64_t seed = 1;
  long cycles = 6000;
  double density = 0.9;
  double symbol_rate = 2.5e9;
  double ppm = 40.0;
  double carrier = 30e6;
  unsigned dec_log2 = 0;
  Mode mode = Mode::sp_qpsk;
  long track_after = 3000;
};

// one unit output register as seen by the next unit in the following cycle
template <class Beat>
struct Link {
  bool valid = false;
  Beat beat;
};

class Front {
 public:
  explicit Front(const Setup& setup)
      : setup_(setup), context_(nsy_tb::make_context()) {
    // bound checker failures are reported as a mismatch instead of aborting
    context_->fatalOnError(false);
    top_ = std::make_unique<Vnsy_front_cmp_wrap>(context_.get());
    nsy_tb::check_initial_state(*top_, top_->adc_data, "adc_data");
    configure();
  }

  ~Front() { top_->final(); }

  void run(nsy_cmp::Tally& tally) {
    nsy_env::TxConfig tx_config;
    tx_config.mode = mode_dp(setup_.mode) ? nsy_env::Mode::DpQpsk : nsy_env::Mode::SpQpsk;
    tx_config.payload_seed = static_cast<uint32_t>(setup_.seed);
    nsy_env::Transmitter tx(tx_config);
    nsy_env::ChannelConfig channel_config;
    channel_config.symbol_rate = setup_.symbol_rate;
    channel_config.clock_ppm = setup_.ppm;
    channel_config.carrier_hz = setup_.carrier;
    channel_config.random_pol = true;
    channel_config.esn0_db = 18.0;
    channel_config.seed = setup_.seed;
    nsy_env::Channel channel(channel_config, tx);
    nsy_cmp::Random gaps(setup_.seed ^ 0xf407);

    const std::string prefix = "front " + setup_.name + " ";
    nsy_cmp::Scoreboard<SmpBeat> ain_board(prefix + "nsy_ain");
    nsy_cmp::Scoreboard<SmpBeat> ddc_board(prefix + "nsy_ddc");
    nsy_cmp::Scoreboard<SmpBeat> pol_board(prefix + "nsy_pol");
    nsy_cmp::Scoreboard<T2Beat> tr_board(prefix + "nsy_tr");
    nsy_cmp::Scoreboard<SymBeat> eq_board(prefix + "nsy_eq");

    nsy_tb::power_on_reset(*top_);
    for (int cycle = 0; cycle < 4; ++cycle) clock();
    top_->rst_n = 1;
    clock();

    // the front nco frequency is loaded with the first beat nsy_ddc accepts
    Link<SmpBeat> ain_out;
    Link<SmpBeat> ddc_out;
    Link<SmpBeat> pol_out;
    Link<T2Beat> tr_out;
    bool first = true;
    for (long cycle = 0; cycle < setup_.cycles; ++cycle) {
      const bool valid = gaps.uniform() < setup_.density;
      AdcBeat adc;
      if (valid) {
        nsy_env::AdcBeat beat;
        channel.next_beat(beat);
        for (unsigned lane = 0; lane < ADC_LANES; ++lane) {
          for (unsigned s = 0; s < SMP_PER_BEAT; ++s) adc.lane[lane][s] = beat.lane[lane][s];
        }
      }
      ddc_ctl_.freq_load = ain_out.valid && first;
      if (ain_out.valid) first = false;
      tr_ctl_.track = cycle >= setup_.track_after;
      top_->ddc_ctl_freq_load = ddc_ctl_.freq_load;
      top_->tr_ctl_track = tr_ctl_.track;
      top_->adc_valid = valid;
      to_port(adc, top_->adc_data);
      clock();

      // each model takes the output its upstream unit presented in the previous cycle
      const Link<SmpBeat> ddc_in = ain_out;
      const Link<SmpBeat> pol_in = ddc_out;
      const Link<SmpBeat> tr_in = pol_out;
      const Link<T2Beat> eq_in = tr_out;
      ain_out.valid = valid && ain_.step(adc, ain_cfg_, ain_ctl_, fade_, ain_out.beat);
      ddc_out.valid =
          ddc_in.valid && ddc_.step(ddc_in.beat, ddc_cfg_, ddc_ctl_, fade_, ddc_out.beat);
      pol_out.valid = pol_in.valid &&
                      pol_.step(pol_in.beat, setup_.mode, pol_cfg_, pol_ctl_, fade_, pol_out.beat);
      tr_out.valid =
          tr_in.valid && tr_.step(tr_in.beat, setup_.mode, tr_cfg_, tr_ctl_, fade_, tr_out.beat);
      SymBeat eq_beat;
      const bool eq_valid =
          eq_in.valid && eq_.step(eq_in.beat, setup_.mode, eq_cfg_, eq_ctl_, fade_, eq_beat);
      eq_.map_cycle(EqMap{}, eq_in.valid, false);

      const std::string where = "cycle " + std::to_string(cycle);
      compare(ain_board, ain_out, top_->ain_ddc_valid, top_->ain_ddc_beat, where);
      compare(ddc_board, ddc_out, top_->ddc_pol_valid, top_->ddc_pol_beat, where);
      compare(pol_board, pol_out, top_->pol_tr_valid, top_->pol_tr_beat, where);
      compare(tr_board, tr_out, top_->tr_eq_valid, top_->tr_eq_beat, where);
      compare(eq_board, Link<SymBeat>{eq_valid, eq_beat}, top_->eq_cfe_valid, top_->eq_cfe_beat,
              where);
      if (asserted_) {
        eq_board.error(where + " bound checker assertion failed");
        asserted_ = false;
      }
    }
    ain_board.finish(tally);
    ddc_board.finish(tally);
    pol_board.finish(tally);
    tr_board.finish(tally);
    eq_board.finish(tally);

    // the chain of models must acquire the channel
    const double true_step = 4294967296.0 / (7.2e9 / (1 << setup_.dec_log2) /
                                             (setup_.symbol_rate * (1.0 + setup_.ppm * 1e-6)));
    const double ppm =
        (static_cast<double>(static_cast<uint32_t>(tr_cfg_.step_nominal + tr_.integrator())) /
             true_step -
         1.0) *
        1e6;
    const EqSts eq_sts = eq_.status();
    std::printf(
        "     %s model chain: timing step error %.1f ppm, pol alpha %.3f, eq dispersion %u\n",
        setup_.name.c_str(), ppm, pol_.status().alpha / 32768.0, eq_sts.dispersion);
    tally.check(std::fabs(ppm) < 10.0 && eq_sts.dispersion_valid && eq_sts.dispersion < 1500,
                prefix + "model chain did not acquire the channel");
  }

 private:
  template <class Beat, class Port>
  void compare(nsy_cmp::Scoreboard<Beat>& board, const Link<Beat>& model, bool rtl_valid,
               const Port& port, const std::string& where) {
    if (model.valid) board.expect(model.beat);
    if (rtl_valid) board.seen(from_port<Beat>(port));
    if (model.valid != rtl_valid) {
      board.error(where + " valid expected " + std::to_string(model.valid) + " seen " +
                  std::to_string(rtl_valid));
    }
  }

  void configure() {
    ain_cfg_.dc_shift = 8;
    ain_cfg_.agc_en = true;
    ain_cfg_.agc_target = 4096;
    ain_cfg_.agc_attack = 3;
    ain_cfg_.agc_decay = 8;
    ddc_cfg_.dec_log2 = static_cast<uint8_t>(setup_.dec_log2);
    ddc_ctl_.freq = static_cast<uint32_t>(std::llround(setup_.carrier / 7.2e9 * 4294967296.0));
    pol_cfg_.acc_log2 = 5;
    pol_cfg_.lpf_shift = 2;
    pol_cfg_.alpha_min = 328;
    const double sps = 7.2e9 / (1 << setup_.dec_log2) / setup_.symbol_rate;
    const int adjust = (sps > 3.0 ? -1 : 0) + (mode_dp(setup_.mode) ? 1 : 0);
    tr_cfg_.step_nominal = static_cast<uint32_t>(std::llround(4294967296.0 / sps));
    tr_cfg_.step_recip =
        static_cast<uint32_t>(std::llround(281474976710656.0 / tr_cfg_.step_nominal));
    tr_cfg_.kp_acq = static_cast<uint8_t>(9 + adjust);
    tr_cfg_.ki_acq = static_cast<uint8_t>(21 + adjust);
    tr_cfg_.kp_trk = static_cast<uint8_t>(12 + adjust);
    tr_cfg_.ki_trk = static_cast<uint8_t>(27 + adjust);
    tr_cfg_.lw_shift = 15;
    eq_cfg_.cma_step = 5;
    eq_ctl_.cma_en = true;

    top_->fade = 0;
    top_->adc_valid = 0;
    top_->ain_cfg_deskew_0 = 0;
    top_->ain_cfg_deskew_1 = 0;
    top_->ain_cfg_deskew_2 = 0;
    top_->ain_cfg_deskew_3 = 0;
    top_->ain_cfg_dc_shift = ain_cfg_.dc_shift;
    top_->ain_cfg_iq_gain_0 = static_cast<uint16_t>(ain_cfg_.iq_gain[0]);
    top_->ain_cfg_iq_gain_1 = static_cast<uint16_t>(ain_cfg_.iq_gain[1]);
    top_->ain_cfg_iq_phase_0 = 0;
    top_->ain_cfg_iq_phase_1 = 0;
    top_->ain_cfg_agc_en = ain_cfg_.agc_en;
    top_->ain_cfg_agc_target = ain_cfg_.agc_target;
    top_->ain_cfg_agc_attack = ain_cfg_.agc_attack;
    top_->ain_cfg_agc_decay = ain_cfg_.agc_decay;
    top_->ain_ctl_flush = 0;
    top_->ain_ctl_hold = 0;
    top_->ddc_cfg_dec_log2 = ddc_cfg_.dec_log2;
    top_->ddc_ctl_flush = 0;
    top_->ddc_ctl_freq_load = 0;
    top_->ddc_ctl_freq = ddc_ctl_.freq;
    top_->pol_mode = static_cast<uint8_t>(setup_.mode);
    top_->pol_cfg_acc_log2 = pol_cfg_.acc_log2;
    top_->pol_cfg_acc_stride = pol_cfg_.acc_stride;
    top_->pol_cfg_lpf_shift = pol_cfg_.lpf_shift;
    top_->pol_cfg_alpha_min = pol_cfg_.alpha_min;
    top_->pol_ctl_flush = 0;
    top_->pol_ctl_freeze = 0;
    top_->tr_mode = static_cast<uint8_t>(setup_.mode);
    top_->tr_cfg_step_nominal = tr_cfg_.step_nominal;
    top_->tr_cfg_step_recip = tr_cfg_.step_recip;
    top_->tr_cfg_kp_acq = tr_cfg_.kp_acq;
    top_->tr_cfg_ki_acq = tr_cfg_.ki_acq;
    top_->tr_cfg_kp_trk = tr_cfg_.kp_trk;
    top_->tr_cfg_ki_trk = tr_cfg_.ki_trk;
    top_->tr_cfg_lw_shift = tr_cfg_.lw_shift;
    top_->tr_ctl_flush = 0;
    top_->tr_ctl_track = 0;
    top_->tr_ctl_holdover = 0;
    top_->eq_mode = static_cast<uint8_t>(setup_.mode);
    top_->eq_cfg_cma_step = eq_cfg_.cma_step;
    top_->eq_cfg_cma_decim = 0;
    top_->eq_cfg_cma_lane = 0;
    top_->eq_cfg_dd_step = 0;
    top_->eq_cfg_dd_decim = 0;
    top_->eq_ctl_flush = 0;
    top_->eq_ctl_cma_en = eq_ctl_.cma_en;
    top_->eq_ctl_dd_en = 0;
    top_->eq_ctl_freeze = 0;
    top_->eq_ctl_ortho = 0;
    top_->eq_fsy_eq_map = 0;
    top_->eq_cfe_eq_phase = 0;
    top_->eq_cpe_eq_phase = 0;
    top_->eq_llr_eq_snr = 0;
  }

  void clock() {
    nsy_cmp::tick(*top_);
    if (context_->gotError()) {
      asserted_ = true;
      context_->gotError(false);
    }
  }

  const Setup setup_;
  bool asserted_ = false;
  std::unique_ptr<VerilatedContext> context_;
  std::unique_ptr<Vnsy_front_cmp_wrap> top_;
  Fade fade_;
  Ain ain_;
  AinCfg ain_cfg_;
  AinCtl ain_ctl_;
  Ddc ddc_;
  DdcCfg ddc_cfg_;
  DdcCtl ddc_ctl_;
  Pol pol_;
  PolCfg pol_cfg_;
  PolCtl pol_ctl_;
  Tr tr_;
  TrCfg tr_cfg_;
  TrCtl tr_ctl_;
  Eq eq_;
  EqCfg eq_cfg_;
  EqCtl eq_ctl_;
};

}  // namespace

int main(int argc, char** argv) {
  nsy_tb::keep_arguments(argc, argv);
  nsy_cmp::Tally tally;
  {
    Setup setup;
    setup.name = "sp_qpsk_2g5";
    setup.seed = 501;
    Front front(setup);
    front.run(tally);
  }
  {
    Setup setup;
    setup.name = "dp_qpsk_1g2_d2";
    setup.seed = 502;
    setup.symbol_rate = 1.2e9;
    setup.dec_log2 = 1;
    setup.ppm = -60.0;
    setup.carrier = -45e6;
    setup.mode = Mode::dp_qpsk;
    setup.cycles = 9000;
    setup.track_after = 6000;
    Front front(setup);
    front.run(tally);
  }
  return tally.finish();
}
