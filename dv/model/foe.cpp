#include "foe.h"

namespace sbr_model {

namespace {
const i64 kAng[16] = {2097152, 1238021, 654136, 332050, 166669, 83416, 41718, 20860,
                      10430,   5215,    2608,   1304,   652,    326,   163,   81};
}

Foe::Foe(int p) : p_(p), w_(p + 1) {
  r_log2_ = p <= 16 ? 0 : (p == 32 ? 1 : 2);
  reset();
}

i64 Foe::cordic24(i64 x0, i64 y0) {
  i64 x, y, z;
  if (x0 >= 0) {
    x = x0;
    y = y0;
    z = 0;
  } else if (y0 >= 0) {
    x = y0;
    y = -x0;
    z = i64(1) << 22;
  } else {
    x = -y0;
    y = x0;
    z = -(i64(1) << 22);
  }
  for (int i = 0; i < 16; i++) {
    i64 xs = x >> i, ys = y >> i;
    if (y >= 0) {
      x += ys;
      y -= xs;
      z += kAng[i];
    } else {
      x -= ys;
      y += xs;
      z -= kAng[i];
    }
  }
  return z;
}

void Foe::reset() {
  cyc_ = 0;
  f_ = base_ = 0;
  f_prev_[0] = f_prev_[1] = 0;
  last_[0] = last_[1] = Cplx{0, 0};
  outq_.clear();
  running_ = started_ = false;
  acc_a_ = acc_b_ = 0;
  word_at_ = -1;
  done_ = false;
  first_ = true;
  fine_at_ = -1;
  out.valid = false;
  out.index = 0;
  out.resize(w_);
  phase.assign(w_, 0);
  sts_freq = 0;
  sts_coarse_done = false;
}

void Foe::present() {
  auto it = outq_.find(cyc_);
  if (it != outq_.end()) {
    out = it->second.beat;
    phase = it->second.phase;
    outq_.erase(it);
  } else {
    out.valid = false;
    out.index = 0;
    out.resize(w_);
    phase.assign(w_, 0);
  }
  sts_freq = static_cast<int32_t>(f_);
  sts_coarse_done = done_;
}

void Foe::clock(const FoeIn &in) {
  const i64 t = cyc_;
  const i64 f_used = f_prev_[1];  // value during cycle t - 2
  const i64 f_now = f_;

  // derotation
  if (in.eq->valid) {
    Out o;
    o.beat.valid = true;
    o.beat.index = in.eq->index;
    o.beat.resize(w_);
    o.phase.assign(w_, 0);
    for (int m = 0; m < w_; m++) {
      i64 phi = (base_ + m * f_used) & 0xffffff;
      int ph = static_cast<int>(phi >> 8);
      SinCos sc = sincos16(static_cast<uint32_t>(ph));
      Cplx w{sc.c, -sc.s};
      Cplx x = cmul(Cplx{in.eq->xi[m], in.eq->xq[m]}, w, 11, 12);
      Cplx y = cmul(Cplx{in.eq->yi[m], in.eq->yq[m]}, w, 11, 12);
      o.beat.xi[m] = static_cast<int>(x.re);
      o.beat.xq[m] = static_cast<int>(x.im);
      o.beat.yi[m] = static_cast<int>(y.re);
      o.beat.yq[m] = static_cast<int>(y.im);
      o.phase[m] = ph;
    }
    base_ = (base_ + w_ * f_used) & 0xffffff;
    outq_[t + 7] = o;
  }

  // coarse estimate on the derotator input
  if (in.eq->valid) {
    if (running_ && !started_ && t > go_cycle_) {
      started_ = true;
      s0_ = in.eq->index;
    }
    const uint32_t n = uint32_t(1) << l_;
    bool last_here = false;
    for (int m = 0; m < w_; m++) {
      Cplx cur[2] = {Cplx{in.eq->xi[m], in.eq->xq[m]}, Cplx{in.eq->yi[m], in.eq->yq[m]}};
      if (running_ && started_ && word_at_ < 0) {
        uint32_t off = in.eq->index + m - s0_;
        if (off < n) {
          for (int q = 0; q < 2; q++) {
            Cplx prev_conj{last_[q].re, -last_[q].im};
            Cplx z1 = cmul(cur[q], prev_conj, 6, 15);
            Cplx z2 = cmul(z1, z1, 12, 15);
            Cplx z4 = cmul(z2, z2, 12, 17);
            acc_a_ += z4.re;
            acc_b_ += z4.im;
          }
          if (off == n - 1) last_here = true;
        }
      }
      last_[0] = cur[0];
      last_[1] = cur[1];
    }
    if (last_here) {
      int s = l_ > 7 ? l_ - 7 : 0;
      i64 z = cordic24(acc_a_ >> s, acc_b_ >> s);
      word_ = sext(z >> 2, 24);
      word_at_ = t + 34 + ceil_log2(2 * w_);
    }
  }

  // fine tracking
  i64 f_next = f_now;
  if (fine_at_ == t) {
    // a go in the cycle after the report drops its change
    if (!in.go) f_next = sext(f_next + fine_delta_, 24);
    fine_at_ = -1;
  }
  if (!in.fine_en) first_ = true;
  if (in.phase_valid && in.fine_en && !running_) {
    if (!first_) {
      i64 dx = sext(in.phase_x - px_, 16);
      i64 dy = sext(in.phase_y - py_, 16);
      i64 e = dx + dy;
      fine_delta_ = asr(e * (i64(1) << (2 - r_log2_)), in.fine_shift & 15);
      fine_at_ = t + 1;
    }
    first_ = false;
    px_ = in.phase_x & 0xffff;
    py_ = in.phase_y & 0xffff;
  }

  // coarse word lands at the end of the cycle before it shows
  if (running_ && word_at_ >= 0 && t == word_at_ - 1) {
    f_next = word_;
    running_ = false;
    done_ = true;
    first_ = true;
    word_at_ = -1;
  }

  if (in.go) {
    running_ = true;
    started_ = false;
    go_cycle_ = t;
    l_ = in.log2n > 16 ? 16 : (in.log2n & 31);
    acc_a_ = acc_b_ = 0;
    word_at_ = -1;
    done_ = false;
  }

  f_prev_[1] = f_prev_[0];
  f_prev_[0] = f_now;
  f_ = f_next;
  cyc_++;
}

}  // namespace sbr_model
