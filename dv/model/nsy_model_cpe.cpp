#include "nsy_model_cpe.h"

#include <cmath>

namespace nsy_model {

namespace {

int16_t negate_sat(int16_t value) { return static_cast<int16_t>(value == -512 ? 511 : -value); }

unsigned window_len(const CpeCfg& cfg) {
  return cfg.win_len < 8 ? 8u : (cfg.win_len > 128 ? 128u : cfg.win_len);
}

// the fourth power of a diagonal QPSK point has angle pi, removed before the division
int64_t estimate(int64_t angle, bool qpsk) {
  return qpsk ? (wrap(angle + (int64_t{1} << 15), 16) + 2) >> 2 : (angle + 1) >> 1;
}

// saturating negation of an 11-bit product, -(-1024) gives 1023
int64_t negate11(int64_t value) { return value == -1024 ? 1023 : -value; }

// quarter turns that a vector lies away from the reference, ties give 0
uint8_t sector(int64_t re, int64_t im, bool qpsk) {
  if (!qpsk) return re < 0 ? 2 : 0;
  const int64_t mag_re = re < 0 ? -re : re;
  const int64_t mag_im = im < 0 ? -im : im;
  if (im > mag_re) return 1;
  if (-re > mag_im) return 2;
  if (-im > mag_re) return 3;
  return 0;
}

}  // namespace

void Cpe::reset() {
  beats_.clear();
  faded_.clear();
  reloaded_.clear();
  lengths_.clear();
  crossing_.clear();
  for (std::vector<MPower>& prefix : prefix_) prefix.assign(1, MPower{});
  theta_ = {};
  phi_ = {};
  quadrant_ = {};
  resolved_ = false;
  pending_ = false;
  pending_beat_ = 0;
  pending_quadrant_ = {};
  slip_count_ = 0;
  formed_ = 0;
  formed_now_ = false;

  ref_read_ = FsyCpeRef();
  rotations_.clear();
  clear_windows();
  anchored_ = false;
  decision_ = false;
  decision_quadrant_ = {};
  since_ = 0;
  held_ = false;
  held_resolved_ = false;
  held_product_ = {};
}

void Cpe::port_flush(Out& out) {
  slip_count_ = 0;
  out.sts.slip_count = 0;
}

void Cpe::clear_windows() {
  for (std::deque<Vector>& window : window_) window.clear();
  sector_ = {};
}

// a pulse starting in this cycle applies from the second output beat emitted in or
// after it, and the beat formed in the previous cycle is the one emitted now
void Cpe::cycle(const FsyCpeAmb& amb, const FsyCpeRef& ref) {
  const bool emitted_now = formed_now_;
  formed_now_ = false;

  // the report read with an output beat is taken with the next beat formed
  if (emitted_now) ref_read_ = ref;

  const bool start = amb.valid && !amb_before_;
  amb_before_ = amb.valid;
  if (!start) return;
  pending_ = true;
  pending_beat_ = formed_ - (emitted_now ? 1 : 0) + 1;
  pending_quadrant_ = amb.quadrant;
}

// sum of w over symbol indices first to last, zero before symbol 0
MPower Cpe::sum(unsigned stream, int64_t first, int64_t last) const {
  const std::vector<MPower>& prefix = prefix_[stream];
  const int64_t lo = first < 0 ? 0 : first;
  const int64_t hi = last + 1 < 0 ? 0 : last + 1;
  MPower total;
  if (hi <= lo) return total;
  total.re = prefix[static_cast<size_t>(hi)].re - prefix[static_cast<size_t>(lo)].re;
  total.im = prefix[static_cast<size_t>(hi)].im - prefix[static_cast<size_t>(lo)].im;
  return total;
}

Cpe::Out Cpe::finish(uint64_t n, Mode mode, const CpeCfg& cfg) {
  const bool qpsk = mode_qpsk(mode);
  const unsigned bits = qpsk ? 14 : 15;
  // a beat whose windows straddle a change of length gives no estimate and holds the unwrap
  const int64_t len = lengths_[n + 16];
  const int64_t half = len / 2;
  const bool changed = lengths_[n + 16] != lengths_[n + 15];
  const bool faded = faded_[n];
  const bool held = faded || changed;
  const SymBeat& in = beats_[n];
  const unsigned crossing = crossing_[n] ? 1 : 0;

  Out out;
  out.beat = in;
  out.beat.side.fade = faded;
  std::array<std::array<Cplx, SYM_PER_BEAT>, STREAMS> lanes{};
  bool slip = false;
  for (unsigned stream = 0; stream < STREAMS; ++stream) {
    const std::array<Cplx, SYM_PER_BEAT>& source = (stream ^ crossing) == 0 ? in.x : in.y;
    int64_t beat_delta = 0;
    for (unsigned k = 0; k < SYM_PER_BEAT; ++k) {
      const int64_t m = static_cast<int64_t>(8 * n + k);
      const MPower s = changed ? MPower{} : sum(stream, m - half, m + len - 1 - half);
      const int64_t theta =
          estimate(float_form_ ? angle_float(s.re, s.im, 16) : cordic_angle(s.re, s.im, 16, 14), qpsk);
      // a held beat keeps phi and leaves the last estimate before it as the reference
      const int64_t delta = held ? 0 : wrap(theta - theta_[stream], bits);
      if (!held) theta_[stream] = theta;
      beat_delta += delta;
      phi_[stream] = static_cast<uint16_t>(phi_[stream] + delta);
      const unsigned p = static_cast<unsigned>(((phi_[stream] + 32u) & 0xffffu) >> 6);
      lanes[stream][k] = float_form_ ? derotate_float(source[k], std::ldexp(static_cast<double>(phi_[stream]), -16))
                                     : derotate(source[k], p);
      if (stream == crossing && k == 0) {
        const int64_t magnitude = (s.re < 0 ? -s.re : s.re) + (s.im < 0 ? -s.im : s.im);
        const int64_t scaled = magnitude >> 7;
        out.sts.vv_mag = static_cast<uint16_t>(scaled > 65535 ? 65535 : scaled);
      }
    }
    const int64_t limit = int64_t{1} << (bits - 1);
    const bool stream_slip = beat_delta >= limit || beat_delta <= -limit;
    if (stream == 0 || mode_dp(mode)) slip = slip || stream_slip;
  }

  // ambiguity stage, steps 1 to 3 of the pilot section
  const FsyCpeRef ref = ref_read_;
  ref_read_ = FsyCpeRef();
  const std::array<uint8_t, STREAMS> quadrant_before = quadrant_;
  const bool anchored_before = anchored_;
  bool cleared = false;
  // a reloaded y row of nsy_eq takes the final stage back to unresolved as a fade does
  const bool restart = faded || reloaded_[n];
  // a hand-over due within 9 beats after a reload mark was measured before the reload
  const bool due = pending_ && n >= pending_beat_;
  bool recent = false;
  for (uint64_t k = n >= 9 ? n - 9 : 0; k < n; ++k) recent = recent || reloaded_[k];
  const bool apply = due && !recent;
  if (restart) {
    resolved_ = false;
    pending_ = false;
    cleared = true;
  } else if (ref.realign && !apply) {
    // nsy_fsy moved its frame position, the report that resolved may have been on data
    resolved_ = false;
    cleared = true;
  } else if (apply) {
    // the quadrants are per output stream, so a lane takes the one of the stream it formed then
    const unsigned then = n >= 16 && crossing_[n - 16] ? 1 : 0;
    for (unsigned stream = 0; stream < STREAMS; ++stream) {
      const uint8_t base = n >= 16 ? rotations_[n - 16][stream] : 0;
      quadrant_[stream] = static_cast<uint8_t>((base + pending_quadrant_[stream ^ then]) & 3);
    }
    resolved_ = true;
    pending_ = false;
    cleared = true;
  } else if (decision_) {
    for (unsigned stream = 0; stream < STREAMS; ++stream)
      quadrant_[stream] = static_cast<uint8_t>((quadrant_[stream] + decision_quadrant_[stream]) & 3);
    resolved_ = true;
    cleared = true;
  }
  if (due) pending_ = false;
  if (cleared) clear_windows();
  decision_ = false;
  since_ = restart || ref.realign ? 0 : (since_ + 1 < 10 ? since_ + 1 : 10);
  if (anchored_before && quadrant_ != quadrant_before) slip = true;
  if (resolved_) anchored_ = true;
  rotations_.push_back(quadrant_);

  pilot_stage(n, ref, mode, cfg, faded, cleared);

  for (unsigned stream = 0; stream < STREAMS; ++stream) {
    for (Cplx& z : lanes[stream]) {
      const Cplx a = z;
      switch (quadrant_[stream]) {
        case 1:
          z.re = a.im;
          z.im = negate_sat(a.re);
          break;
        case 2:
          z.re = negate_sat(a.re);
          z.im = negate_sat(a.im);
          break;
        case 3:
          z.re = negate_sat(a.im);
          z.im = a.re;
          break;
        default:
          break;
      }
    }
  }
  out.beat.x = lanes[crossing];
  out.beat.y = lanes[crossing ^ 1];
  out.exchange = crossing_[n] != (n > 0 && crossing_[n - 1]);
  out.reload = reloaded_[n];
  if (!resolved_) out.beat.side.erase = 0xff;

  if (slip) ++slip_count_;
  out.sts.slip = slip;
  out.sts.resolved = resolved_;
  out.sts.slip_count = slip_count_;
  return out;
}

void Cpe::pilot_stage(uint64_t n, const FsyCpeRef& ref, Mode mode, const CpeCfg& cfg, bool faded, bool cleared) {
  const bool qpsk = mode_qpsk(mode);

  // the report held from the previous beat, dropped when this beat cleared the windows
  if (held_ && !cleared) {
    if (!held_resolved_) {
      for (unsigned stream = 0; stream < STREAMS; ++stream)
        decision_quadrant_[stream] = sector(held_product_[stream].re, held_product_[stream].im, qpsk);
      decision_ = true;
    } else {
      for (unsigned stream = 0; stream < STREAMS; ++stream) {
        window_[stream].push_back(held_product_[stream]);
        if (window_[stream].size() > 4) window_[stream].pop_front();
      }
      if (window_[0].size() == 4) {
        bool confirmed = false;
        for (unsigned stream = 0; stream < STREAMS; ++stream) {
          Vector total;
          for (const Vector& product : window_[stream]) {
            total.re += product.re;
            total.im += product.im;
          }
          const uint8_t next = sector(total.re, total.im, qpsk);
          const bool same = next != 0 && next == sector_[stream];
          decision_quadrant_[stream] = same ? next : 0;
          confirmed = confirmed || same;
          sector_[stream] = next;
        }
        decision_ = confirmed;
      }
    }
  }
  held_ = false;

  // the report taken with this beat, turned back by the rotations since its beat
  const bool carried = ref.pilot && ref.prod[0].present && (!mode_dp(mode) || ref.prod[1].present);
  if (!cfg.pilots_on || faded || since_ != 10 || !carried) return;
  const unsigned reported = n >= 10 && crossing_[n - 10] ? 1 : 0;
  for (unsigned stream = 0; stream < STREAMS; ++stream) {
    const uint8_t then = n >= 10 ? rotations_[n - 10][stream] : 0;
    const unsigned turns = static_cast<unsigned>((quadrant_[stream] - then) & 3);
    const int64_t re = ref.prod[stream ^ reported].re;
    const int64_t im = ref.prod[stream ^ reported].im;
    Vector product;
    switch (turns) {
      case 1:
        product = {im, negate11(re)};
        break;
      case 2:
        product = {negate11(re), negate11(im)};
        break;
      case 3:
        product = {negate11(im), re};
        break;
      default:
        product = {re, im};
        break;
    }
    held_product_[stream] = product;
  }
  held_ = true;
  held_resolved_ = resolved_;
}

void Cpe::step(const SymBeat& in, Mode mode, const CpeCfg& cfg, const Fade& fade, bool& out_valid, Out& out,
               bool& causal_valid, Causal& causal, bool exchange, bool reload) {
  const bool qpsk = mode_qpsk(mode);
  beats_.push_back(in);
  faded_.push_back(in.side.fade || tag_in_fade(fade, in.side.tag));
  reloaded_.push_back(mode_dp(mode) && reload);
  lengths_.push_back(window_len(cfg));
  const bool before = !crossing_.empty() && crossing_.back();
  crossing_.push_back(before != (mode_dp(mode) && exchange));
  const unsigned crossing = crossing_.back() ? 1 : 0;
  for (unsigned stream = 0; stream < STREAMS; ++stream) {
    const std::array<Cplx, SYM_PER_BEAT>& lanes = (stream ^ crossing) == 0 ? in.x : in.y;
    for (const Cplx& z : lanes) {
      const MPower w = float_form_ ? mth_power_float(z, qpsk) : mth_power(z, qpsk);
      MPower next = prefix_[stream].back();
      next.re += w.re;
      next.im += w.im;
      prefix_[stream].push_back(next);
    }
  }
  const uint64_t j = beats_.size() - 1;

  // causal estimate over the newest K beats
  causal_valid = j >= CAUSAL_LATENCY;
  if (causal_valid) {
    const int64_t n = static_cast<int64_t>(j - CAUSAL_LATENCY);
    const int64_t k_beats = (lengths_[static_cast<size_t>(n) + 7] + 7) / 8;
    const unsigned then = crossing_[static_cast<size_t>(n)] ? 1 : 0;
    for (unsigned stream = 0; stream < STREAMS; ++stream) {
      const MPower s = sum(stream ^ then, 8 * (n - k_beats + 1), 8 * n + 7);
      causal.phase[stream] = static_cast<uint16_t>(
          estimate(float_form_ ? angle_float(s.re, s.im, 16) : cordic_angle(s.re, s.im, 16, 14), qpsk));
    }
  }

  out_valid = j >= LATENCY;
  if (out_valid) {
    out = finish(j - LATENCY, mode, cfg);
    ++formed_;
    formed_now_ = true;
  }
}

}  // namespace nsy_model
