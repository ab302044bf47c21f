#include "nsy_model_llr.h"

#include <cstdlib>

namespace nsy_model {

namespace {

unsigned msb(uint64_t value) {
  unsigned index = 0;
  while (value >> (index + 1)) ++index;
  return index;
}

}  // namespace

void Llr::reset() {
  beat_ = 0;
  sum_abs_ = 0;
  sum_sq_ = 0;
  qualified_ = 0;
  gain_ = Gain{};
  gain_queue_.clear();
  blocks_.clear();
  pipe_.clear();
  track_ = Track::idle;
  frame_ = 0;
  expected_ = 0;
  index_ = 0;
  frame_llrs_ = 0;
  frame_llrs_valid_ = false;
  preamble_seen_ = false;
  open_llr_.clear();
  open_erased_.clear();
  codewords_.clear();
  codeword_ids_.clear();
  next_cw_ = 0;
  events_.clear();
  committed_ = 0;
  discard_count_ = 0;
  erased_symbol_count_ = 0;
  erased_frame_count_ = 0;
  frame_placed_ = 0;
  frame_erased_ = 0;
}

void Llr::flush(const LlrCfg& cfg) {
  // beats still in the four-beat placement pipeline are dropped with the path state
  events_.clear();
  if (track_ != Track::idle) count_frame_end();

  // the frame's leftover is discarded as at a normal frame end, by the payload count of a
  // frame from its length, or without one by the count of the last normal frame end
  const uint64_t open = open_llr_.size();
  const bool by_length = cfg.frame_len > 64 && !(cfg.pilots_on && cfg.pilot_spacing == 0);
  uint64_t whole = frame_llrs_;
  if (by_length) {
    const uint64_t positions = cfg.frame_len - 64;
    const uint64_t pilots = cfg.pilots_on ? (positions + cfg.pilot_spacing - 1) / cfg.pilot_spacing : 0;
    whole = bits_ * (positions - pilots);
  }
  if ((by_length || frame_llrs_valid_) && open != 0 && index_ - open + cfg.n_cw > whole) {
    discard_count_ += static_cast<uint32_t>(open);
    events_.cut.push_back(open_cw_);
    open_llr_.clear();
    open_erased_.clear();
  } else {
    close_open(cfg);
  }
  frame_llrs_valid_ = false;
  beat_ = 0;
  sum_abs_ = 0;
  sum_sq_ = 0;
  qualified_ = 0;
  gain_ = Gain{};
  gain_queue_.clear();
  blocks_.clear();
  pipe_.clear();
  track_ = Track::idle;
  frame_ = 0;
  expected_ = 0;
  index_ = 0;
  preamble_seen_ = false;
}

Llr::Gain Llr::estimate(uint64_t sum_abs, uint64_t sum_sq, unsigned log2_count, unsigned noise_shift) {
  const unsigned l = log2_count;
  const int64_t a4 = static_cast<int64_t>((sum_abs + (uint64_t{1} << (l - 5))) >> (l - 4));
  const int64_t p8 = static_cast<int64_t>((sum_sq + (uint64_t{1} << (l - 9))) >> (l - 8));
  int64_t v8 = p8 - a4 * a4;
  if (v8 < 1) v8 = 1;
  const unsigned k = msb(static_cast<uint64_t>(v8));
  const uint64_t m = k < 7 ? static_cast<uint64_t>(v8) << (7 - k) : static_cast<uint64_t>(v8) >> (k - 7);
  const uint64_t recip = ((uint64_t{1} << 15) + m / 2) / m;
  const uint64_t gm = static_cast<uint64_t>(a4) * recip;

  Gain gain;
  gain.valid = true;
  const uint64_t snr_round = k == 0 ? 0 : uint64_t{1} << (k - 1);
  const uint64_t snr = (static_cast<uint64_t>(a4 * a4) * recip + snr_round) >> k;
  gain.snr = static_cast<uint16_t>(snr > 65535 ? 65535 : snr);
  if (gm == 0) return gain;
  const unsigned kg = msb(gm);
  gain.mantissa = static_cast<uint32_t>(kg >= 11 ? gm >> (kg - 11) : gm << (11 - kg));
  int64_t e = static_cast<int64_t>(k) + 18 - static_cast<int64_t>(kg) - static_cast<int64_t>(noise_shift);
  gain.shift = static_cast<unsigned>(e < 0 ? 0 : (e > 23 ? 23 : e));
  return gain;
}

int8_t Llr::llr(int value, const Gain& gain) {
  if (!gain.valid || gain.mantissa == 0) return 0;
  if (gain.shift == 0) return static_cast<int8_t>(value == 0 ? 0 : (value > 0 ? 31 : -31));
  const int64_t x = static_cast<int64_t>(value) * gain.mantissa;
  int64_t r = (x + (int64_t{1} << (gain.shift - 1))) >> gain.shift;
  if (r > 31) r = 31;
  if (r < -31) r = -31;
  return static_cast<int8_t>(r);
}

// erased counts: payload positions per stream, and frames placed wholly as erasures
void Llr::count_position(bool erased, unsigned streams) {
  ++frame_placed_;
  if (!erased) return;
  ++frame_erased_;
  erased_symbol_count_ += streams;
}

void Llr::count_frame_end() {
  if (frame_placed_ != 0 && frame_erased_ == frame_placed_) ++erased_frame_count_;
  frame_placed_ = 0;
  frame_erased_ = 0;
}

bool Llr::payload_position(uint32_t pos, const LlrCfg& cfg) const {
  if (pos < PREAMBLE_LEN) return false;
  return !(cfg.pilots_on && cfg.pilot_spacing != 0 && (pos - PREAMBLE_LEN) % cfg.pilot_spacing == 0);
}

void Llr::put(int8_t value, bool erased, const LlrCfg& cfg) {
  if (open_llr_.empty()) {
    open_frame_ = frame_;
    open_cw_ = next_cw_++;
  }
  const unsigned position = static_cast<unsigned>(open_llr_.size());
  const LlrEvents::Beat beat_key{open_cw_, position / LLR_PER_BEAT};
  if (events_.reached.empty() || events_.reached.back().cw != beat_key.cw ||
      events_.reached.back().beat != beat_key.beat)
    events_.reached.push_back(beat_key);
  if (position % LLR_PER_BEAT == LLR_PER_BEAT - 1) events_.completed.push_back(beat_key);
  open_llr_.push_back(value);
  open_erased_.push_back(erased);
  ++index_;
  if (open_llr_.size() < cfg.n_cw) return;
  events_.last.push_back({open_cw_, cfg.n_cw / LLR_PER_BEAT - 1, 0});

  Codeword codeword;
  const unsigned beats = cfg.n_cw / LLR_PER_BEAT;
  for (unsigned b = 0; b < beats; ++b) {
    LlrBeat beat;
    beat.cw_start = b == 0;
    beat.last = b + 1 == beats;
    beat.fnum = open_frame_;
    for (unsigned i = 0; i < LLR_PER_BEAT; ++i) {
      beat.llr[i] = open_llr_[b * LLR_PER_BEAT + i];
      beat.erasure = beat.erasure || open_erased_[b * LLR_PER_BEAT + i];
    }
    codeword.push_back(beat);
  }
  codewords_.push_back(codeword);
  codeword_ids_.push_back(open_cw_);
  ++committed_;
  open_llr_.clear();
  open_erased_.clear();
}

// the closing zero beats are produced by the reader, the buffer gets the last flag on the
// partly filled beat, or on one added zero beat when the close falls on a beat boundary
void Llr::close_open(const LlrCfg& cfg) {
  if (open_llr_.empty()) return;
  const unsigned placed = static_cast<unsigned>(open_llr_.size());
  const unsigned stored = placed / LLR_PER_BEAT + 1;
  const uint64_t cw = open_cw_;
  const LlrEvents saved = events_;
  while (!open_llr_.empty()) put(0, true, cfg);
  events_ = saved;
  if (placed % LLR_PER_BEAT == 0) events_.reached.push_back({cw, stored - 1});
  events_.completed.push_back({cw, stored - 1});
  events_.last.push_back({cw, stored - 1, cfg.n_cw / LLR_PER_BEAT - stored});
}

void Llr::end_frame(bool normal, const LlrCfg& cfg) {
  if (normal) {
    frame_llrs_ = index_;
    frame_llrs_valid_ = true;
    discard_count_ += static_cast<uint32_t>(open_llr_.size());
    if (!open_llr_.empty()) events_.cut.push_back(open_cw_);
    open_llr_.clear();
    open_erased_.clear();
  } else {
    close_open(cfg);
  }
  track_ = Track::idle;
}

void Llr::place_lane(const Lane& lane, const LlrCfg& cfg) {
  switch (lane.cls) {
    case SymClass::idle:
      if (track_ != Track::idle) count_frame_end();
      if (track_ == Track::run) end_frame(false, cfg);
      track_ = Track::idle;
      return;
    case SymClass::preamble:
      if (track_ == Track::run) preamble_seen_ = true;
      return;
    default:
      break;
  }
  const bool payload = lane.cls == SymClass::payload;
  if (track_ == Track::idle || lane.fnum != frame_) {
    if (track_ != Track::idle) count_frame_end();
    if (track_ == Track::run) end_frame(preamble_seen_ && lane.fnum == frame_ + 1, cfg);
    frame_ = lane.fnum;
    expected_ = PREAMBLE_LEN;
    index_ = 0;
    preamble_seen_ = false;
    track_ = Track::run;
  }
  if (track_ == Track::discard) {
    if (payload) discard_count_ += lane.count;
    return;
  }
  if (lane.pos < expected_) return;
  if (lane.pos - expected_ > MAX_SKIP) {
    close_open(cfg);
    track_ = Track::discard;
    if (payload) discard_count_ += lane.count;
    return;
  }
  for (uint32_t q = expected_; q < lane.pos; ++q) {
    if (!payload_position(q, cfg)) continue;
    count_position(true, lane.streams);
    for (unsigned r = 0; r < lane.count; ++r) put(0, true, cfg);
  }
  if (payload) {
    count_position(lane.forced[0], lane.streams);
    for (unsigned r = 0; r < lane.count; ++r) put(lane.llr[r], lane.forced[r], cfg);
  }
  expected_ = lane.pos + 1;
}

void Llr::step(const FrmBeat& accepted, Mode mode, const LlrCfg& cfg, const Fade& unlock) {
  // a beat inside the unlock window is taken as if every erase bit were set
  FrmBeat in = accepted;
  if (tag_in_fade(unlock, in.sym.side.tag)) in.sym.side.erase = 0xff;

  const uint64_t n = beat_++;
  events_.clear();
  while (!gain_queue_.empty() && gain_queue_.front().first <= n) {
    gain_ = gain_queue_.front().second;
    gain_queue_.pop_front();
  }
  while (!blocks_.empty() && blocks_.front().form_beat <= n) {
    const Block& block = blocks_.front();
    gain_queue_.emplace_back(n + 1, estimate(block.sum_abs, block.sum_sq, block.log2_count, cfg.noise_shift));
    blocks_.pop_front();
  }

  // rails in bit-stream order
  const bool qpsk = mode_qpsk(mode);
  const bool dual = mode_dp(mode);
  const unsigned count = (qpsk ? 2u : 1u) * (dual ? 2u : 1u);
  bits_ = count;
  Pending pending;
  uint64_t sum_abs = 0;
  uint64_t sum_sq = 0;
  for (unsigned i = 0; i < SYM_PER_BEAT; ++i) {
    int rails[4];
    unsigned r = 0;
    rails[r++] = in.sym.x[i].re;
    if (qpsk) rails[r++] = in.sym.x[i].im;
    if (dual) {
      rails[r++] = in.sym.y[i].re;
      if (qpsk) rails[r++] = in.sym.y[i].im;
    }
    Lane& lane = pending.lanes[i];
    lane.cls = in.frm.cls[i];
    lane.pos = in.frm.pos + i;
    lane.fnum = in.frm.fnum;
    lane.count = count;
    lane.streams = dual ? 2 : 1;
    const bool forced = ((in.sym.side.erase >> i) & 1) || in.sym.side.fade || !gain_.valid;
    for (unsigned k = 0; k < count; ++k) {
      lane.forced[k] = forced;
      lane.llr[k] = forced ? 0 : llr(rails[k], gain_);
      if (float_form_ && !forced && lane.llr[k] == 0 && rails[k] != 0) lane.llr[k] = rails[k] > 0 ? 1 : -1;
      sum_abs += static_cast<uint64_t>(std::abs(rails[k]));
      sum_sq += static_cast<uint64_t>(rails[k] * rails[k]);
    }
  }

  // noise estimate over blocks of 64 qualifying beats
  if (!in.sym.side.fade && in.sym.side.erase == 0) {
    sum_abs_ += sum_abs;
    sum_sq_ += sum_sq;
    if (++qualified_ == 64) {
      const unsigned log2_count = 9 + (count >= 2) + (count >= 4);
      blocks_.push_back({n + GAIN_LATENCY - 1, sum_abs_, sum_sq_, log2_count});
      sum_abs_ = 0;
      sum_sq_ = 0;
      qualified_ = 0;
    }
  }

  pipe_.push_back(pending);
  if (pipe_.size() > PLACE_LATENCY) {
    const Pending& beat = pipe_.front();

    // a skip of up to 16 positions over the frame end, slip or not: erasures for the tail of the frame
    const Lane& first = beat.lanes[0];
    if (first.cls == SymClass::preamble && track_ == Track::run && first.fnum == frame_ + 1 &&
        uint64_t{cfg.frame_len} + first.pos <= uint64_t{expected_} + MAX_SKIP) {
      for (uint32_t q = expected_; q < cfg.frame_len; ++q) {
        if (!payload_position(q, cfg)) continue;
        count_position(true, first.streams);
        for (unsigned r = 0; r < first.count; ++r) put(0, true, cfg);
      }
      expected_ = cfg.frame_len;
    }

    for (const Lane& lane : beat.lanes) place_lane(lane, cfg);
    pipe_.pop_front();
  }
}

void LlrFifo::forget(uint64_t cw) {
  for (auto it = buffer_.begin(); it != buffer_.end();) it = it->cw == cw ? buffer_.erase(it) : it + 1;
  if (writing_cw_ == cw && !writing_.empty()) {
    held_ -= static_cast<unsigned>(writing_.size());
    writing_.clear();
  }
}

void LlrFifo::cycle(const LlrEvents* events, bool ready) {
  const bool taken = out_valid_ && ready;
  bool dropping = false;

  // the writer sees the buffer as registered at the start of the cycle
  unsigned movable = 0;
  while (movable < buffer_.size() && buffer_[movable].complete) ++movable;

  // placement, checked against the buffer as it stood at the start of the cycle
  if (events) {
    // a cut or a drop of a codeword that already held LLRs stops the writer for the edge
    for (uint64_t cw : events->cut) {
      if (dropped_.count(cw)) continue;
      forget(cw);
      dropping = true;
    }
    std::vector<uint64_t> touched;
    bool touched_open = false;
    unsigned opened = 0;
    for (const LlrEvents::Beat& key : events->reached) {
      if (dropped_.count(key.cw)) continue;
      if (touched.empty() || touched.back() != key.cw) {
        touched.push_back(key.cw);
        bool held_before = writing_cw_ == key.cw && !writing_.empty();
        for (const Entry& entry : buffer_) held_before = held_before || entry.cw == key.cw;
        touched_open = touched_open || held_before;
      }
      bool present = false;
      for (const Entry& entry : buffer_) present = present || (entry.cw == key.cw && entry.beat == key.beat);
      if (!present) ++opened;
    }
    if (buffer_.size() + opened > BUFFER_BEATS) {
      dropping = dropping || touched_open;
      for (uint64_t cw : touched) {
        forget(cw);
        dropped_.insert(cw);
      }
    } else {
      for (const LlrEvents::Beat& key : events->reached) {
        if (dropped_.count(key.cw)) continue;
        bool present = false;
        for (const Entry& entry : buffer_) present = present || (entry.cw == key.cw && entry.beat == key.beat);
        if (!present) buffer_.push_back({key.cw, key.beat, false, false, 0});
      }
    }
    for (const LlrEvents::Beat& key : events->completed)
      for (Entry& entry : buffer_)
        if (entry.cw == key.cw && entry.beat == key.beat) entry.complete = true;
    for (const LlrEvents::Last& last : events->last) {
      if (dropped_.count(last.cw)) continue;
      for (Entry& entry : buffer_) {
        if (entry.cw == last.cw && entry.beat == last.beat) {
          entry.last = true;
          entry.zeros = last.zeros;
        }
      }
    }
  }

  // reader issues a read, its word waits from the following edge on
  std::vector<Word> issued;
  if (!committed_.empty() && in_flight_.size() + waiting_.size() < READ_AHEAD) {
    issued.push_back(committed_.front());
    committed_.pop_front();
    --held_;
  }

  // writer moves up to four of the beats that were complete, while the array has room; an edge
  // that drops nothing open leaves the front of the buffer as it was
  for (unsigned moved = 0; !dropping && moved < movable && moved < WRITES_PER_CLOCK && held_ < ARRAY_WORDS;
       ++moved) {
    const Entry entry = buffer_.front();
    buffer_.pop_front();
    if (writing_.empty() || writing_cw_ != entry.cw) {
      writing_.clear();
      writing_cw_ = entry.cw;
    }
    writing_.push_back({entry.cw, entry.zeros});
    ++held_;

    if (entry.last) {
      for (const Word& word : writing_) committed_.push_back(word);
      writing_.clear();
      ++commits_;
    }
  }

  // output register
  if (!out_valid_ || taken) {
    if (zeros_pending_ > 0) {
      --zeros_pending_;
      out_valid_ = true;
    } else if (!waiting_.empty()) {
      zeros_pending_ = waiting_.front().zeros;
      waiting_.pop_front();
      out_valid_ = true;
    } else {
      out_valid_ = false;
    }
  }
  for (const Word& word : in_flight_) waiting_.push_back(word);
  in_flight_.swap(issued);
}

}  // namespace nsy_model
