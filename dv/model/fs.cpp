#include "fs.h"
#include <algorithm>

namespace sbr_model {

Fs::Fs(int p, int ntaps) : p_(p), w_(p + 1), ntaps_(ntaps) {
  nfill_ = (63 + w_ - 1) / w_;
  reset();
}

int Fs::quantize(int r) { return static_cast<int>(clamp((i64(r) + 32) >> 6, -7, 7)); }

Fs::Corr Fs::correlate(const std::array<int, 2> *q) {
  Corr best;
  best.metric = -1;
  static const auto taps = [] {
    std::array<std::array<std::array<int, 2>, 64>, 2> t{};
    for (int s = 0; s < 2; s++)
      for (int n = 0; n < 64; n++) t[s][n] = {1 - 2 * training_bits(s)[n][0], 1 - 2 * training_bits(s)[n][1]};
    return t;
  }();
  for (int s = 0; s < 2; s++) {
    i64 a = 0, b = 0, c = 0, d = 0;
    for (int n = 0; n < 64; n++) {
      int an = taps[s][n][0], bn = taps[s][n][1];
      a += an * q[n][0];
      b += bn * q[n][1];
      c += an * q[n][1];
      d += bn * q[n][0];
    }
    for (int cj = 0; cj < 2; cj++) {
      i64 re = cj ? a - b : a + b;
      i64 im = cj ? c + d : c - d;
      i64 are = re < 0 ? -re : re, aim = im < 0 ? -im : im;
      int m = static_cast<int>(are > aim ? are : aim);
      int k = are >= aim ? (re >= 0 ? 0 : 2) : (im >= 0 ? 1 : 3);
      if (m > best.metric) {
        best.metric = m;
        best.s = s;
        best.c = cj;
        best.k = k;
      }
    }
  }
  best.hit = best.metric >= 448;
  return best;
}

void Fs::reset() {
  cyc_ = 0;
  outq_.clear();
  for (auto &h : qhist_) h.assign(63, {0, 0});
  valid_beats_ = 0;
  corr_.clear();
  trk_[0] = trk_[1] = Tracker();
  rd_active_ = false;
  rd_bits_ = 0;
  pub_.clear();
  published_ = false;
  lose_pending_ = lose_silent_ = false;
  drop_at_.clear();
  applied_swap_ = applied_conj_ = false;
  apply_at_ = -1;
  kzero_at_ = -1;
  check_fail_ = 0;
  frnum_ok_ = false;
  grid = Grid();
  grid_ = Grid();
  load_next_ = false;
  out.valid = false;
  out.index = 0;
  out.resize(w_);
  sts_lock = sts_frnum_ok = false;
  sts_check_fail = 0;
  sts_pol_skew = 0;
  evt_lost = false;
  align_req = false;
  align_skew = 0;
  lock_reg_ = false;
  skew_reg_ = 0;
  req_ = false;
  req_skew_ = 0;
  shift_pending_ = false;
  fence_ = 0;
  hold_until_ = -1;
}

bool Fs::frame_lock() const {
  return trk_[0].state == kLocked && trk_[1].state == kLocked && trk_[0].pos == trk_[1].pos &&
         trk_[0].s != trk_[1].s && trk_[0].c == trk_[1].c;
}

void Fs::present() {
  auto it = outq_.find(cyc_);
  if (it != outq_.end()) {
    out = it->second;
    outq_.erase(it);
    if (applied_swap_) {
      std::swap(out.xi, out.yi);
      std::swap(out.xq, out.yq);
    }
    if (applied_conj_)
      for (int m = 0; m < w_; m++) {
        out.xq[m] = out.xq[m] == -2048 ? 2047 : -out.xq[m];
        out.yq[m] = out.yq[m] == -2048 ? 2047 : -out.yq[m];
      }
  } else {
    out.valid = false;
    out.index = 0;
    out.resize(w_);
  }
  grid = grid_;
  grid.load = load_next_;
  load_next_ = false;
  sts_lock = lock_reg_;
  sts_frnum_ok = frnum_ok_;
  sts_check_fail = check_fail_;
  sts_pol_skew = skew_reg_;
  align_req = req_;
  align_skew = req_skew_;
  evt_lost = false;
  auto d = drop_at_.find(cyc_);
  if (d != drop_at_.end()) {
    evt_lost = d->second;
    drop_at_.erase(d);
  }
}

void Fs::tracker_step(Tracker &tr, const CorrBeat &cb, int pol, bool enable, int lock_n, int unlock_n) {
  if (!enable) {
    tr.state = kHunt;
    tr.good = tr.fail = 0;
    return;
  }
  int ln = lock_n == 0 ? 1 : lock_n;
  int un = unlock_n == 0 ? 1 : unlock_n;
  const std::vector<Corr> &lanes = cb.lane[pol];
  if (tr.state == kHunt) {
    for (int m = 0; m < w_; m++) {
      if (!lanes[m].hit) continue;
      tr.pos = static_cast<int>((cb.index + m - 63) & 4095);
      tr.s = lanes[m].s;
      tr.c = lanes[m].c;
      tr.k = lanes[m].k;
      tr.good = 1;
      tr.fail = 0;
      tr.state = tr.good >= ln ? kLocked : kVerify;
      return;
    }
    return;
  }
  int chk = -1;
  for (int m = 0; m < w_; m++)
    if (static_cast<int>((cb.index + m - 63) & 4095) == tr.pos) chk = m;
  if (chk < 0) return;
  const Corr &c = lanes[chk];
  if (tr.state == kVerify) {
    bool pass = c.hit && c.s == tr.s && c.c == tr.c && c.k == tr.k;
    if (pass) {
      tr.good++;
      if (tr.good >= ln) tr.state = kLocked;
    } else {
      tr.state = kHunt;
    }
  } else {
    bool pass = c.hit && c.s == tr.s && c.c == tr.c;
    if (pass) {
      tr.fail = 0;
      tr.k = c.k;
    } else {
      tr.fail++;
      if (tr.fail >= un) tr.state = kHunt;
    }
  }
}

void Fs::clock(const FsIn &in) {
  const i64 t = cyc_;

  // status registers and the shift request from the tracker states of this cycle
  const bool both_locked = trk_[0].state == kLocked && trk_[1].state == kLocked;
  // a skew needs the two trainings; one training on both inputs is one source at two delays
  const bool pair = both_locked && trk_[0].s != trk_[1].s && trk_[0].c == trk_[1].c;
  const bool one_source = both_locked && trk_[0].s == trk_[1].s;
  const int d = static_cast<int>(sext(trk_[1].pos - trk_[0].pos, 12));
  const int reach = std::min((ntaps_ - 1) / 2, 7);
  lock_reg_ = frame_lock();
  skew_reg_ = pair && d != 0 ? (d & 4095) : 0;
  const bool waiting = shift_pending_ || t <= hold_until_;
  const bool may_request = !req_ && !grid_.valid && in.enable && !waiting;
  if (in.align_ack) {
    req_ = false;
  } else if (may_request && one_source) {
    req_ = true;
    req_skew_ = kAlignOneSource;
  } else if (may_request && pair && d != 0 && d >= -reach && d <= reach) {
    req_ = true;
    req_skew_ = d & 15;
  }

  // a shift holds the trackers until the first beat filtered with the new taps is decided
  if (in.align_ack) {
    shift_pending_ = true;
    fence_ = in.align_index;
    hold_until_ = -1;
  } else if (shift_pending_ && in.cpr->valid && in.cpr->index - fence_ < 0x80000000u) {
    shift_pending_ = false;
    hold_until_ = t + 6;
  }
  const bool held = !in.enable || shift_pending_ || t <= hold_until_;

  // a read decided while the grid is published is a check, and otherwise it publishes with the
  // frame lock, the tracker states and the enable of this cycle
  {
    auto it = pub_.find(t);
    if (it != pub_.end()) {
      const Publish pb = it->second;
      if (published_) {
        const uint16_t predicted = static_cast<uint16_t>(grid_.frame + (((pb.start - grid_.start) >> 12) & 0xffff));
        if (pb.good && pb.frame == predicted) {
          frnum_ok_ = true;
        } else {
          frnum_ok_ = false;
          if (check_fail_ < 65535) check_fail_++;
        }
      } else if (pb.good && frame_lock() && in.enable) {
        Grid g;
        g.start = pb.start + 4096;
        g.frame = static_cast<uint16_t>(pb.frame + 1);
        g.swap = trk_[0].s != 0;
        g.conj = trk_[0].c != 0;
        g.quad_x = trk_[0].k & 3;
        g.quad_y = trk_[1].k & 3;
        published_ = true;
        grid_ = g;
        grid_.valid = true;
        load_next_ = true;
        frnum_ok_ = true;
        kzero_at_ = t + 1;
        next_swap_ = g.swap;
        next_conj_ = g.conj;
        apply_at_ = t + 1;
      }
      pub_.erase(it);
    }
  }

  // tracker steps of the correlator beat of cycle t - 7
  {
    auto it = corr_.find(t - 7);
    if (it != corr_.end()) {
      for (int q = 0; q < 2; q++) tracker_step(trk_[q], it->second, q, !held, in.lock_n, in.unlock_n);
      corr_.erase(it);
    }
    if (held)
      for (Tracker &tr : trk_) {
        tr.state = kHunt;
        tr.good = tr.fail = 0;
      }
  }

  // the quadrant of a published grid is brought in by the carrier phase unit
  if (kzero_at_ == t) {
    kzero_at_ = -1;
    if (in.enable)
      for (Tracker &tr : trk_)
        if (tr.state == kLocked) tr.k = 0;
  }

  if (apply_at_ == t) {
    applied_swap_ = next_swap_;
    applied_conj_ = next_conj_;
    apply_at_ = -1;
  }

  // loss of lock, seen in the tracker states shown in this cycle
  if (published_ && !lose_pending_ && (!both_locked || !in.enable)) {
    lose_pending_ = true;
    lose_silent_ = !in.enable;
  }

  if (in.cpr->valid) {
    const SymBeat &b = *in.cpr;
    outq_[t + 2] = b;

    // frame start by the grid ends a published grid after loss of lock
    if (published_ && lose_pending_) {
      for (int m = 0; m < w_; m++)
        if (((b.index + m - grid_.start) & 4095) == 0) {
          drop_at_[t + 2] = !lose_silent_;
          lose_pending_ = false;
          break;
        }
    }

    // correlator
    CorrBeat cb;
    cb.index = b.index;
    bool fill = valid_beats_ < nfill_;
    for (int q = 0; q < 2; q++) {
      const std::vector<int> &vi = q ? b.yi : b.xi;
      const std::vector<int> &vq = q ? b.yq : b.xq;
      std::vector<std::array<int, 2>> seq(qhist_[q].begin(), qhist_[q].end());
      for (int m = 0; m < w_; m++) seq.push_back({quantize(vi[m]), quantize(vq[m])});
      cb.lane[q].resize(w_);
      for (int m = 0; m < w_; m++) {
        cb.lane[q][m] = correlate(seq.data() + m);
        if (fill) cb.lane[q][m].hit = false;
      }
      qhist_[q].assign(seq.end() - 63, seq.end());
    }
    if (valid_beats_ < nfill_) valid_beats_++;
    corr_[t] = cb;

    // frame-number reader with the tracker states of cycle t + 1
    const Tracker &tx = trk_[0];
    for (int m = 0; m < w_; m++) {
      int p = static_cast<int>((b.index + m - tx.pos) & 4095);
      if (p == 64) {
        rd_active_ = true;
        rd_pos64_ = tx.pos;
        rd_bits_ = 0;
      }
      if (p >= 64 && p <= 800 && (p & 31) == 0) {
        int i = p / 32 - 2;
        i64 v = 0;
        for (int q = 0; q < 2; q++) {
          const Tracker &tq = trk_[q];
          const auto &pb = pilot_bits(tq.s)[i];
          i64 ta = 1 - 2 * pb[0], tb = 1 - 2 * pb[1];
          if (!tq.c) tb = -tb;
          i64 ri = q ? b.yi[m] : b.xi[m], rq = q ? b.yq[m] : b.xq[m];
          i64 zr = ri * ta - rq * tb, zi = ri * tb + rq * ta;
          switch (tq.k & 3) {
            case 0: v += zr; break;
            case 1: v += zi; break;
            case 2: v -= zr; break;
            default: v -= zi; break;
          }
        }
        if (v < 0) rd_bits_ |= 1u << i;
      }
      if (p == 800) {
        bool valid = rd_active_ && rd_pos64_ == tx.pos;
        uint16_t f = 0;
        for (int k = 0; k < 16; k++) f |= static_cast<uint16_t>(((rd_bits_ >> k) & 1) << (15 - k));
        uint8_t crc = 0;
        for (int k = 0; k < 8; k++) crc |= static_cast<uint8_t>(((rd_bits_ >> (16 + k)) & 1) << (7 - k));
        bool good = valid && crc8(f) == crc;
        int p0 = static_cast<int>((b.index - tx.pos) & 4095);
        uint32_t start = b.index - p0;
        Publish pb;
        pb.good = good;
        pb.frame = f;
        pb.start = start;
        pub_[t + 6] = pb;
        rd_active_ = false;
      }
    }
  }

  // grid withdrawal
  // The trackers are still out of lock in the last published cycle, which arms the wait again.
  // It is cleared here, or the next grid would be withdrawn at its first frame start.
  {
    auto d = drop_at_.find(t + 1);
    if (d != drop_at_.end()) {
      published_ = false;
      grid_.valid = false;
      frnum_ok_ = false;
      lose_pending_ = false;
      lose_silent_ = false;
    }
  }
  cyc_++;
}

}  // namespace sbr_model
