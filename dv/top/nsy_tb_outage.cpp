#include <map>

namespace {

// a complete loss in SUP_TRACK that outlasts holdover_max, then signal again
struct Outage {
  ChainSetup setup;
  double length_s = 30e-6;
  // from the write of holdover_max to the loss, which must hold a frame start
  double lead_s = 4e-6;
  uint32_t holdover_ticks = 2000;
  // SUP_TMO_AGC to SUP_TMO_CARRIER, the reset values when zero
  uint32_t step_timeout = 0;
  // From the write of holdover_max on, m_axis_tready is high in this fraction of clocks at
  // random, and from the first restart in the loss it is held low for stall_s. Either lets the
  // FIFO fill, so drops are then accounted for frame by frame.
  double sink_ready = 1.0;
  double stall_s = 0.0;
  // the run lasts at least this long after the signal returns
  double after_return_s = 0.0;
  // BER of the decisions from SUP_TRACK on, with a zero LLR counted as half an error
  bool relock_ber = true;
  // extra hooks: every clock, once when the signal returns, and after the outage checks
  std::function<void(Chain&)> each_clock;
  std::function<void(Chain&, double back)> returned;
  std::function<void(Chain&, Bench&, Score&, double back, double relock)> review;
};

// The output stream and the drops of nsy_llr, clock by clock. A ready clock counts as idle
// while a committed codeword is owed to the sink and no beat is taken. Each drop is charged to
// the frame of the beat entering nsy_llr, which lies a few beats past the placement that
// counted it and so in the same frame, because a codeword's last index is thousands of
// symbols from either end of its frame. The slow sink runs from arm(), and the stall from the
// first SUP_IDLE in the loss. Both act through the chain's stall, which takes effect in the
// next clock.
class SinkWatch {
 public:
  SinkWatch(Chain& chain, Bench& bench, const Outage& outage, uint64_t seed)
      : chain_(chain), bench_(bench), ready_(outage.sink_ready), stall_s_(outage.stall_s), draw_(seed ^ 0x73696e6bull) {}

  void arm(double loss_start) {
    armed_ = true;
    loss_start_ = loss_start;
  }

  void cycle() {
    const Vnsy_top& top_ = bench_.top();
    if (!PROBE(rst_sync_n)) return;
    const double now = chain_.channel().time();

    // stall from the restart
    if (armed_ && restart_ < 0.0 && now >= loss_start_ && PROBE(sup_state) == 0) {
      restart_ = now;
      if (stall_s_ > 0.0) chain_.stall(true);
    }
    if (stall_s_ > 0.0 && restart_ >= 0.0 && release_ < 0.0 && now >= restart_ + stall_s_) {
      chain_.stall(false);
      release_ = now;
    }
    if (armed_ && ready_ < 1.0 && !(stall_s_ > 0.0 && restart_ >= 0.0 && release_ < 0.0))
      chain_.stall(std::uniform_real_distribution<double>(0.0, 1.0)(draw_) >= ready_);
    if (restart_ >= 0.0 && relock_ < 0.0 && PROBE(sup_state) == kSupTrack && PROBE(fsy_locked)) relock_ = now;

    // idle ready clocks while a codeword is owed
    const bool taken = top_.m_axis_tvalid && top_.m_axis_tready;
    const bool owed = PROBE(llr_cw_count) != codewords_taken_;
    if (taken || !owed) idle_ = 0;
    else if (top_.m_axis_tready && ++idle_ > longest_idle_) longest_idle_ = idle_;
    if (taken && top_.m_axis_tlast) ++codewords_taken_;
    delivered_at_.resize(chain_.delivered().size(), now);

    // drops by frame
    if (PROBE(fsy_valid)) placing_ = from_port<FrmBeat>(PROBE(fsy_beat)).frm.fnum;
    const uint32_t drops = PROBE(llr_drop_count);
    if (drops != drops_) {
      dropped_[placing_] += drops - drops_;
      drops_ = drops;
      last_drop_ = now;
    }
  }

  double restart() const { return restart_; }
  double release() const { return release_; }
  double relock() const { return relock_; }
  double last_drop() const { return last_drop_; }
  long longest_idle() const { return longest_idle_; }
  double delivered_at(std::size_t k) const { return k < delivered_at_.size() ? delivered_at_[k] : 1e9; }
  uint32_t dropped(uint32_t fnum) const {
    const auto found = dropped_.find(fnum);
    return found == dropped_.end() ? 0 : found->second;
  }

 private:
  Chain& chain_;
  Bench& bench_;
  const double ready_;
  const double stall_s_;
  std::mt19937_64 draw_;
  bool armed_ = false;
  double loss_start_ = 0.0;
  double restart_ = -1.0;
  double release_ = -1.0;
  double relock_ = -1.0;
  double last_drop_ = -1.0;
  uint32_t codewords_taken_ = 0;
  long idle_ = 0;
  long longest_idle_ = 0;
  uint32_t placing_ = 0;
  uint32_t drops_ = 0;
  std::map<uint32_t, uint32_t> dropped_;
  std::vector<double> delivered_at_;
};

// unitary polarization state cos(a) x + j sin(a) y, sin(a) x - j cos(a) y
std::array<std::complex<double>, 4> unitary_state(double angle) {
  const std::complex<double> j(0.0, 1.0);
  return {std::cos(angle), j * std::sin(angle), std::sin(angle), -j * std::cos(angle)};
}

const char* mode_title(nsy_env::Mode mode) {
  switch (mode) {
    case nsy_env::Mode::SpBpsk: return "SP-BPSK";
    case nsy_env::Mode::SpQpsk: return "SP-QPSK";
    case nsy_env::Mode::DpBpsk: return "DP-BPSK";
    default: return "DP-QPSK";
  }
}

// Behind a slow or stalled sink codewords may be dropped, but only while the FIFO is full,
// each one counted, and the datapath never waits for the sink. Every frame from the one after
// the last frame delivered before the loss must be accounted for, its delivered and dropped
// codewords adding up to the frame's whole codewords, and the frame numbers must not go back.
// The first good frame must come within the limit of acceptance 3 and the time the sink takes
// for the FIFO's contents. A good frame is delivered whole, with no decision error and at most
// 1 % zero LLRs. Behind the slow sink, which can fall behind the block, the dropped codewords
// of a frame are excused and its delivered ones must meet the same rule.
void check_sink(Score& score, Chain& chain, const SinkWatch& watch, const Outage& outage, size_t delivered_before,
                double loss_start, double back, uint32_t drops, uint32_t irq) {
  const ChainSetup& setup = outage.setup;
  const double rs = setup.symbol_rate;
  const uint32_t per_frame = chain.tx().codewords_per_frame(setup.codeword_len);
  const uint32_t fifo_words = 512;
  const uint32_t codeword_words = setup.codeword_len / 32;
  const double ready = std::min(outage.sink_ready, setup.ready);
  const double clock_s = nsy_env::kSamplesPerBeat / nsy_env::kConverterRate;
  const double acquisition_s = (2.0 * setup.frame_len + 65536.0) / rs;
  // the FIFO ahead of the frame's last codeword, that codeword, and 64 clocks for the draw
  const double sink_s = (fifo_words + codeword_words + 64.0) / ready * clock_s;
  char text[240];

  // reacquisition, which the sink does not hold up
  if (watch.relock() >= 0.0)
    std::snprintf(text, sizeof(text), "SUP_TRACK with frame lock %.0f symbols after the return, limit %.0f",
                  (watch.relock() - back) * rs, acquisition_s * rs);
  else
    std::snprintf(text, sizeof(text), "no SUP_TRACK with frame lock after the restart, limit %.0f symbols after the "
                  "return", acquisition_s * rs);
  std::printf("     %s\n", text);
  score.check(watch.relock() >= 0.0 && watch.relock() - back <= acquisition_s, text);

  // frames in order, each one whole as delivered and dropped codewords
  const std::vector<Delivered>& delivered = chain.delivered();
  std::map<uint32_t, uint32_t> taken;
  std::map<uint32_t, Counts> quality;
  std::map<uint32_t, double> finished;
  long backward = 0;
  long order_errors = 0;
  const size_t begin = delivered_before ? delivered_before - 1 : 0;
  const uint32_t first = begin < delivered.size() ? delivered[begin].fnum : 0;
  uint32_t last = first;
  int last_index = -1;
  for (size_t k = begin; k < delivered.size(); ++k) {
    const Delivered& cw = delivered[k];
    if (static_cast<int32_t>(cw.fnum - last) < 0 && backward++ < 3)
      std::printf("     frame %u delivered after frame %u at cycle %llu\n", cw.fnum, last,
                  static_cast<unsigned long long>(cw.cycle));
    if (cw.fnum != last) last_index = -1;
    last = cw.fnum;
    ++taken[cw.fnum];
    finished[cw.fnum] = watch.delivered_at(k);
    const long frame = static_cast<long>(cw.fnum) + chain.frame_offset();
    const std::vector<uint8_t> bits =
        chain.aligned() && frame >= 0 ? chain.transmitted(static_cast<uint32_t>(frame), cw.index) : std::vector<uint8_t>{};
    Counts& counts = quality[cw.fnum];
    long decided = 0;
    for (size_t i = 0; i < cw.llrs.size(); ++i) {
      if (bits.size() == cw.llrs.size()) count(counts, cw.llrs[i], bits[i]);
      else counts.zeros += cw.llrs[i] == 0;
      decided += cw.llrs[i] != 0;
    }
    if (bits.size() != cw.llrs.size()) counts.llrs += static_cast<long>(cw.llrs.size());
    // a codeword with decisions is placed by its bits, so its index must rise within the frame
    if (2 * decided >= static_cast<long>(cw.llrs.size())) {
      if (static_cast<int>(cw.index) <= last_index && order_errors++ < 3)
        std::printf("     codeword %u of frame %u delivered after codeword %d\n", cw.index, cw.fnum, last_index);
      last_index = static_cast<int>(cw.index);
    }
  }
  long frames = 0;
  long broken = 0;
  long due = 0;
  long total_taken = 0;
  long total_dropped = 0;
  double good_at = -1.0;
  uint32_t good_frame = 0;
  uint32_t good_taken = 0;
  for (uint32_t fnum = first + 1; static_cast<int32_t>(last - fnum) > 0; ++fnum) {
    const uint32_t delivered_count = taken.count(fnum) ? taken[fnum] : 0;
    const uint32_t dropped_count = watch.dropped(fnum);
    ++frames;
    due += per_frame;
    total_taken += delivered_count;
    total_dropped += dropped_count;
    if (delivered_count + dropped_count != per_frame && broken++ < 3)
      std::printf("     frame %u: %u codewords delivered and %u dropped, %u due\n", fnum, delivered_count,
                  dropped_count, per_frame);
    const Counts& counts = quality[fnum];
    const double frame_start = chain.channel().symbol_time(
        static_cast<double>((static_cast<long>(fnum) + chain.frame_offset()) * static_cast<long>(setup.frame_len)));
    const bool whole = ready < 1.0 ? delivered_count > 0 && delivered_count + dropped_count == per_frame
                                   : delivered_count == per_frame;
    if (good_at < 0.0 && whole && counts.errors == 0 && counts.zeros * 100 <= counts.llrs && frame_start >= loss_start) {
      good_at = finished[fnum];
      good_frame = fnum;
      good_taken = delivered_count;
    }
  }
  std::snprintf(text, sizeof(text), "frames %u to %u: %ld delivered and %ld dropped codewords, %ld due in %ld frames, "
                "%ld frames not whole, %ld going back, %ld codewords out of order",
                first + 1, last - 1, total_taken, total_dropped, due, frames, broken, backward, order_errors);
  std::printf("     %s\n", text);
  score.check(frames > 6 && total_taken + total_dropped == due && broken == 0 && backward == 0 && order_errors == 0,
              text);

  // drops counted and raised
  std::snprintf(text, sizeof(text), "LLR_DROP_COUNT rose by %u in the run, IRQ_STATUS 0x%03x has CW_DROP with a drop",
                drops, irq);
  std::printf("     %s\n", text);
  score.check(drops >= total_dropped && (drops == 0) == !(irq & NSY_IRQ_STATUS_CW_DROP_MASK) &&
                  (outage.stall_s <= 0.0 || drops > 0),
              text);

  // first good frame after the return, or after the stall
  const double reference = std::max(back, watch.release());
  const double limit_s = acquisition_s + sink_s;
  if (good_at >= 0.0)
    std::snprintf(text, sizeof(text), "first good frame %u (%u of %u codewords delivered) %.0f symbols after the %s, "
                  "limit %.0f", good_frame, good_taken, per_frame, (good_at - reference) * rs,
                  outage.stall_s > 0.0 ? "stall" : "return", limit_s * rs);
  else
    std::snprintf(text, sizeof(text), "no good frame delivered after the %s, limit %.0f symbols",
                  outage.stall_s > 0.0 ? "stall" : "return", limit_s * rs);
  std::printf("     %s\n", text);
  score.check(good_at >= 0.0 && good_at - reference <= limit_s, text);

  // the output never waits on a committed codeword while the sink is ready
  std::snprintf(text, sizeof(text), "at most %ld ready clocks in a row without a transfer while a codeword is owed, "
                "limit 3", watch.longest_idle());
  std::printf("     %s\n", text);
  score.check(watch.longest_idle() <= 3, text);

  // after the stall only the codeword open at its end may still be dropped
  if (outage.stall_s > 0.0) {
    const double open_s = 2.0 * setup.codeword_len / nsy_env::bits_per_symbol_time(setup.mode) / rs;
    std::snprintf(text, sizeof(text), "stall of %.0f us from the restart, last drop %.0f symbols after its end, "
                  "limit %.0f", outage.stall_s * 1e6, (watch.last_drop() - watch.release()) * rs, open_s * rs);
    std::printf("     %s\n", text);
    score.check(watch.release() >= 0.0 && watch.last_drop() - watch.release() <= open_s, text);
  }
}

}  // namespace

// The restart keeps the frame count, the frames of the outage leave as erasures, and after
// reacquisition the frame numbers still name the channel's frames. With m_axis_tready high in
// every clock no codeword may be dropped, and a frame without a leftover discards nothing.
void outage_case(uint64_t seed, Outage outage, Score& score, nsy_cmp::Tally& tally) {
  const auto start = std::chrono::steady_clock::now();
  ChainSetup& setup = outage.setup;
  setup.seed = seed;
  overrides(setup);
  const bool always_ready = setup.ready >= 1.0 && outage.sink_ready >= 1.0 && outage.stall_s <= 0.0;
  const bool drops_allowed = outage.sink_ready < 1.0 || outage.stall_s > 0.0;
  char sink[80];
  if (always_ready) std::snprintf(sink, sizeof(sink), "high in every clock");
  else if (outage.stall_s > 0.0) std::snprintf(sink, sizeof(sink), "low for %.0f us from the restart", outage.stall_s * 1e6);
  else if (outage.sink_ready < 1.0)
    std::snprintf(sink, sizeof(sink), "high in %.0f %% of clocks at random from the holdover write",
                  outage.sink_ready * 100.0);
  else std::snprintf(sink, sizeof(sink), "random");
  std::printf("     %s %.3g GBaud, Es/N0 %.1f dB, pilots %s, frames of %u symbols, N_cw %u, holdover_max %u ticks, "
              "step timeouts %s, m_axis_tready %s, complete loss of %.0f us\n",
              mode_title(setup.mode), setup.symbol_rate * 1e-9, setup.esn0_db, setup.pilots_on ? std::to_string(setup.pilot_spacing).c_str() : "off",
              setup.frame_len, setup.codeword_len, outage.holdover_ticks,
              outage.step_timeout ? std::to_string(outage.step_timeout).c_str() : "at reset",
              sink, outage.length_s * 1e6);
  {
    Bench bench(seed, false);
    Chain chain(setup, bench);
    chain.report_every(20000);
    SinkWatch watch(chain, bench, outage, seed);
    chain.set_cycle_hook([&] {
      watch.cycle();
      if (outage.each_clock) outage.each_clock(chain);
    });
    acquire(chain, bench, score, 120000, 2);
    bench.apb().write(NSY_SUP_HOLDOVER_OFFSET, outage.holdover_ticks);
    if (outage.step_timeout) {
      for (uint32_t offset : {NSY_SUP_TMO_AGC_OFFSET, NSY_SUP_TMO_SWEEP_OFFSET, NSY_SUP_TMO_TIMING_OFFSET,
                              NSY_SUP_TMO_CMA_OFFSET, NSY_SUP_TMO_CARRIER_OFFSET})
        bench.apb().write(offset, outage.step_timeout);
    }
    const uint32_t losses_before = read_reg(chain, NSY_SUP_LOSS_COUNT_OFFSET);
    const uint32_t timeouts_before = read_reg(chain, NSY_SUP_TIMEOUT_COUNT_OFFSET);
    const uint32_t drops_before = read_reg(chain, NSY_LLR_DROP_COUNT_OFFSET);
    const uint32_t discards_before = read_reg(chain, NSY_LLR_DISCARD_COUNT_OFFSET);
    bench.apb().write(NSY_IRQ_STATUS_OFFSET, NSY_IRQ_STATUS_MASK);

    // the tunables apply at the next frame start, which comes well before the loss
    nsy_env::Channel& channel = chain.channel();
    const double from = channel.time();
    const nsy_env::Fade loss{from + outage.lead_s, outage.length_s, kLossDb};
    channel.add_fade(loss);
    watch.arm(loss.start_s);
    const double back = loss.start_s + loss.length_s;
    const size_t delivered_before = chain.delivered().size();
    run_to_time(chain, back);
    if (outage.returned) outage.returned(chain, back);
    const bool relocked = chain.run_until([&] { return chain.tracking(); }, 200000);
    const double relock = channel.time();
    char text[200];
    std::snprintf(text, sizeof(text), "SUP_TRACK again %.1f us after the signal returned", (relock - back) * 1e6);
    std::printf("     %s\n", text);
    score.check(relocked, text);
    const double resume = outage.stall_s > 0.0 && watch.restart() >= 0.0 ? watch.restart() + outage.stall_s : back;
    const double until = std::max(std::max(relock, resume) + 6.0 * setup.frame_len / setup.symbol_rate,
                                  back + outage.after_return_s);
    run_to_time(chain, until);

    const uint32_t losses_after = read_reg(chain, NSY_SUP_LOSS_COUNT_OFFSET);
    const uint32_t timeouts_after = read_reg(chain, NSY_SUP_TIMEOUT_COUNT_OFFSET);
    const uint32_t drops_after = read_reg(chain, NSY_LLR_DROP_COUNT_OFFSET);
    const uint32_t discards_after = read_reg(chain, NSY_LLR_DISCARD_COUNT_OFFSET);
    const uint32_t irq = read_reg(chain, NSY_IRQ_STATUS_OFFSET);
    const uint32_t fsy = read_reg(chain, NSY_FSY_STATUS_OFFSET);
    std::snprintf(text, sizeof(text), "SUP_LOSS_COUNT went from %u to %u, IRQ_STATUS 0x%03x has EXPIRE", losses_before,
                  losses_after, irq);
    score.check(losses_after != losses_before && (irq & NSY_IRQ_STATUS_EXPIRE_MASK), text);
    std::snprintf(text, sizeof(text), "FSY_STATUS 0x%08x, RENUMBERED clear", fsy);
    score.check(!(fsy & NSY_FSY_STATUS_RENUMBERED_MASK), text);
    std::printf("     %u step timeouts, LLR_DROP_COUNT %u to %u, LLR_DISCARD_COUNT %u to %u over the outage\n",
                timeouts_after - timeouts_before, drops_before, drops_after, discards_before, discards_after);
    if (always_ready) {
      std::snprintf(text, sizeof(text),
                    "m_axis_tready high in every clock: LLR_DROP_COUNT %u, IRQ_STATUS 0x%03x without CW_DROP",
                    drops_after, irq);
      score.check(drops_after == 0 && !(irq & NSY_IRQ_STATUS_CW_DROP_MASK), text);
    }
    const uint32_t leftover = chain.tx().leftover_bits(setup.codeword_len);
    if (leftover == 0) {
      std::snprintf(text, sizeof(text), "no leftover in a frame: LLR_DISCARD_COUNT went from %u to %u",
                    discards_before, discards_after);
      score.check(discards_after == discards_before, text);
    }

    if (drops_allowed) {
      check_sink(score, chain, watch, outage, delivered_before, loss.start_s, back, drops_after - drops_before, irq);
    } else {
      // every frame number from the last frame before the loss on, once and in order, each with
      // its whole set of codewords, and the numbers tied to the channel's frames by the offset
      // found before the loss
      const std::vector<Delivered>& delivered = chain.delivered();
      const uint32_t per_frame = chain.tx().codewords_per_frame(setup.codeword_len);
      long order_errors = 0;
      long short_frames = 0;
      long erased_in_loss = 0;
      long codewords_in_loss = 0;
      uint32_t first = 0;
      uint32_t last = 0;
      uint32_t count = 0;
      bool started = false;
      for (size_t k = delivered_before ? delivered_before - 1 : 0; k < delivered.size(); ++k) {
        const Delivered& cw = delivered[k];
        // the walk starts inside the last frame delivered before the loss
        if (!started) {
          started = true;
          first = last = cw.fnum;
          count = cw.index;
        }
        if (cw.fnum != last) {
          if (cw.fnum != last + 1 && order_errors++ < 3)
            std::printf("     frame %u follows frame %u at cycle %llu\n", cw.fnum, last,
                        static_cast<unsigned long long>(cw.cycle));
          if (last != first && count != per_frame && short_frames++ < 3)
            std::printf("     frame %u delivered with %u codewords\n", last, count);
          last = cw.fnum;
          count = 0;
        }
        if (cw.index != count && order_errors++ < 3)
          std::printf("     codeword %u of frame %u delivered as number %u at cycle %llu\n", cw.index, cw.fnum, count,
                      static_cast<unsigned long long>(cw.cycle));
        ++count;
        const long frame = static_cast<long>(cw.fnum) + chain.frame_offset();
        if (frame < 0) continue;
        const std::vector<uint64_t> symbols = chain.llr_symbols(static_cast<uint32_t>(frame), cw.index);
        if (channel.symbol_time(static_cast<double>(symbols.front())) >= loss.start_s &&
            channel.symbol_time(static_cast<double>(symbols.back())) < back) {
          ++codewords_in_loss;
          long zeros = 0;
          for (int llr : cw.llrs) zeros += llr == 0;
          if (zeros == static_cast<long>(cw.llrs.size())) ++erased_in_loss;
        }
      }
      const long frames_in_loss = static_cast<long>(outage.length_s * setup.symbol_rate / setup.frame_len);
      std::snprintf(text, sizeof(text),
                    "frames %u to %u delivered once and in order: %ld order errors, %ld frames without %u codewords",
                    first, last, order_errors, short_frames, per_frame);
      std::printf("     %s\n", text);
      score.check(started && order_errors == 0 && short_frames == 0 &&
                      static_cast<long>(last - first) > frames_in_loss + 6,
                  text);
      std::snprintf(text, sizeof(text), "%ld of %ld codewords of the loss (about %ld frames) wholly erased",
                    erased_in_loss, codewords_in_loss, frames_in_loss);
      std::printf("     %s\n", text);
      score.check(codewords_in_loss >= (frames_in_loss - 2) * static_cast<long>(per_frame) &&
                      erased_in_loss == codewords_in_loss,
                  text);
    }

    // decisions after reacquisition against the channel frame that the numbering names
    const Counts after = counts_between(chain, relock, until);
    std::printf("     after reacquisition: %ld errors, %ld zero LLRs in %ld\n", after.errors, after.zeros, after.llrs);
    if (outage.relock_ber)
      check_ber(score, after, 1e-2, 2048, "frame numbers after reacquisition name the transmitted frames");
    if (outage.review) outage.review(chain, bench, score, back, relock);
    chain.set_cycle_hook(nullptr);
    common_finish(score, tally, bench, chain, from, loss.start_s, relock);
    std::printf("     %llu cycles, %.1f s\n", static_cast<unsigned long long>(bench.cycle()), elapsed(start));
  }
}

int run_outage(uint64_t seed, Outage outage) {
  Score score;
  nsy_cmp::Tally tally;
  outage_case(seed, outage, score, tally);
  return finish(score, tally);
}

// SP-BPSK with the fade test's channel, pilots at 64, F 1,024 and N_cw 256, a loss of 30 us
int run_holdover_expiry(uint64_t seed) {
  Outage outage;
  outage.setup = fade_setup(seed);
  return run_outage(seed, outage);
}

// DP-QPSK at 25 dB, where a coast beat with a catch-up step places 64 LLRs into the output FIFO
int run_outage_dp_qpsk(uint64_t seed) {
  Outage outage;
  outage.setup = fade_setup(seed);
  outage.setup.mode = nsy_env::Mode::DpQpsk;
  outage.setup.carrier_hz = outage.setup.symbol_rate / 16.0;
  outage.setup.esn0_db = 25.0;
  outage.setup.codeword_len = 512;
  outage.setup.ready = 1.0;
  outage.length_s = 15e-6;
  return run_outage(seed, outage);
}

// DP-QPSK at the reset N_cw of 16,384 with F 65,536, where the open codeword fills the whole
// FIFO array and any catch-up left by a restart must fit in the write buffer
Outage reset_ncw_outage(uint64_t seed, double symbol_rate) {
  Outage outage;
  outage.setup = fade_setup(seed);
  outage.setup.mode = nsy_env::Mode::DpQpsk;
  outage.setup.symbol_rate = symbol_rate;
  outage.setup.carrier_hz = symbol_rate / 16.0;
  outage.setup.esn0_db = 25.0;
  outage.setup.frame_len = 65536;
  outage.setup.codeword_len = 16384;
  outage.setup.ready = 1.0;
  outage.length_s = 15e-6;
  outage.lead_s = 4e-6 + outage.setup.frame_len / symbol_rate;
  return outage;
}

int run_outage_dp_qpsk_reset_ncw(uint64_t seed, double symbol_rate) {
  return run_outage(seed, reset_ncw_outage(seed, symbol_rate));
}

// The same behind a slow sink, ready in 90 % of clocks at random, or behind a sink that holds
// m_axis_tready low for 100 us from the restart and is then always ready. Both keep the FIFO
// full through the restart and the reacquisition. At 3.6 GBaud the slow sink takes fewer words
// than the block delivers. The run at 3.6 GBaud and the one at 2.5 GBaud add up to one result.
int run_outage_sink(uint64_t seed, bool stalled) {
  Score score;
  nsy_cmp::Tally tally;
  for (double symbol_rate : {3.6e9, 2.5e9}) {
    Outage outage = reset_ncw_outage(seed, symbol_rate);
    outage.sink_ready = stalled ? 1.0 : 0.9;
    outage.stall_s = stalled ? 100e-6 : 0.0;
    outage_case(seed, outage, score, tally);
  }
  return finish(score, tally);
}

// frame length of the short-frame outage runs, drawn from the seed
uint32_t short_frame_len(uint64_t seed) {
  std::mt19937_64 draw(seed ^ 0x6f757461ull);
  return std::uniform_int_distribution<uint32_t>(4599, 4969)(draw);
}

// DP-QPSK at the reset N_cw of 16,384 with frames of 4,599 to 4,969 symbols, one codeword and
// a leftover to a frame, carrier +5 MHz and the sink always ready. Four seeds from seed run
// in turn, each with its own frame length, and their checks add up to one result.
int run_outage_dp_qpsk_short(uint64_t seed) {
  Score score;
  nsy_cmp::Tally tally;
  for (uint64_t run = seed; run < seed + 4; ++run) {
    Outage outage;
    outage.setup = fade_setup(run);
    outage.setup.mode = nsy_env::Mode::DpQpsk;
    outage.setup.carrier_hz = 5e6;
    outage.setup.esn0_db = 25.0;
    outage.setup.frame_len = short_frame_len(run);
    outage.setup.codeword_len = 16384;
    outage.setup.ready = 1.0;
    outage.length_s = 15e-6;
    std::printf("     seed %llu\n", static_cast<unsigned long long>(run));
    outage_case(run, outage, score, tally);
  }
  return finish(score, tally);
}

// SP-BPSK with F 7,168 and N_cw 192, 37 codewords to a frame and no leftover, and step timeouts
// of 407 ticks, so that the loss holds many restarts and their catch-up skips cross frame ends
int run_outage_frame_end(uint64_t seed) {
  Outage outage;
  outage.setup = fade_setup(seed);
  outage.setup.pilots_on = false;
  outage.setup.frame_len = 7168;
  outage.setup.codeword_len = 192;
  outage.setup.ready = 1.0;
  outage.step_timeout = 407;
  outage.length_s = 67e-6;
  return run_outage(seed, outage);
}

// DP-BPSK from cold received as cos(a) x + j sin(a) y and sin(a) x - j cos(a) y, the state of
// test-top-dp-bpsk-mixed turned from a = pi/4 to 0.824 rad. Without a clock offset both rows of
// nsy_eq can converge on polarization Y in acquisition. With want_degenerate the run must also
// see nsy_fsy report the pair.
int run_dual_pair_y(uint64_t seed, bool want_degenerate) {
  ChainSetup setup = feature_setup();
  setup.mode = nsy_env::Mode::DpBpsk;
  setup.esn0_db = 25.0;
  setup.ppm = 0.0;
  setup.carrier_hz = 5e6;
  setup.frame_len = 1937;
  setup.codeword_len = 512;
  setup.set_pol = true;
  setup.pol_matrix = unitary_state(0.824);
  return run_mode_chain(seed, setup, "DP-BPSK 2.5 GBaud from cold, unitary state of 0.824 rad", 1.0, false, true,
                        want_degenerate);
}
