#include "tr.h"

#include <algorithm>
#include <cstdlib>

namespace sbr_model {

Tr::Tr(int p, bool campus) : p_(p), w_(p + 1), campus_(campus) {
  nb_ = p >= 64 ? 1 : 64 / p;
  t_ = p > 32 ? 16 : 15;
  reset();
}

void Tr::reset() {
  cyc_ = 0;
  for (auto &l : x_) l.clear();
  x_base_ = 0;
  phase_ = 0;
  blocks_.clear();
  history_.assign(kLagDepth, {0, 0, 0, 0});
  lag_ = 0;
  target_ = 0;
  lag = 0;
  X_ = I_ = u_ = 0;
  lock_ = false;
  err_sum_ = kErrSumIdle;
  below_ = 0;
  x_mean_ = x_lag_ = 0;
  since_limit_ = kSlipHold;
  step1_.clear();
  step1_det_.clear();
  step2_.clear();
  mode_change_.clear();
  mode_ = false;
  mode_count_ = 0;
  parts_.fill(0);
  u_prev_re_ = u_prev_im_ = t_prev_re_ = t_prev_im_ = 0;
  cd_re_ = cd_im_ = ad_ = ct_re_ = ct_im_ = at_ = 0;
  det_mode = false;
  det_steps = 0;
  last_ed = 0;
  last_d_re = last_d_im = 0;
  det_count = 0;
  rb_ = qb_ = rs_ = qs_ = 0;
  tone_out_.clear();
  buf_.clear();
  index_ = 0;
  beats_.clear();
  out.valid = false;
  out.index = 0;
  for (auto &l : out.lane) l.assign(2 * w_, 0);
  tone_valid = false;
  tone_mag = 0;
  sts_lock = false;
  sts_freq = 0;
  err_sum = static_cast<int>(kErrSumIdle);
  drift = 0;
  last_symbols = 0;
  det_block = -1;
  det_r = det_q = 0;
  tone_r = tone_q = 0;
  det_parts.fill(0);
  nco_phase = 0;
  nco_step = 0;
  loop_updates = 0;
  gain_kp = gain_ki = 0;
}

void Tr::cordic(i64 x, i64 y, int steps, int *angle, i64 *mag) {
  static const int kA[8] = {8192, 4836, 2555, 1297, 651, 326, 163, 81};
  i64 z = 0;
  if (x < 0) {
    x = -x;
    y = -y;
    z = 32768;
  }
  for (int i = 0; i < steps; i++) {
    i64 xs = x >> i, ys = y >> i;
    if (y >= 0) {
      x = x + ys;
      y = y - xs;
      z += kA[i];
    } else {
      x = x - ys;
      y = y + xs;
      z -= kA[i];
    }
  }
  if (angle) *angle = static_cast<int>(sext(z, 16));
  if (mag) *mag = x;
}

int Tr::farrow(int sm1, int s0, int s1, int s2, int mu) {
  i64 d1 = s1 - sm1;
  i64 d2 = 2 * sm1 - 5 * s0 + 4 * s1 - s2;
  i64 d3 = 3 * s0 - 3 * s1 + s2 - sm1;
  i64 m1 = mu;
  i64 m2 = (m1 * m1) >> 10;
  i64 m3 = (m2 * m1) >> 10;
  i64 acc = i64(s0) * 2048 + d1 * m1 + d2 * m2 + d3 * m3;
  return static_cast<int>(clamp((acc + 1024) >> 11, -512, 511));
}

int Tr::lag_of(int cd_target) {
  const i64 a = std::abs(i64(sext(cd_target, 16)));
  return static_cast<int>(std::min<i64>((a * 62 + 2048) >> 12, 15));
}

i64 Tr::sample(int lane, i64 idx) const {
  i64 k = idx - x_base_;
  if (idx < 0 || k < 0 || k >= static_cast<i64>(x_[lane].size())) return 0;
  return x_[lane][static_cast<size_t>(k)];
}

// error, trace and mode vote of the determinant detector at the end of loop block c
void Tr::determinant(i64 c) {
  std::array<i64, 8> v = parts_;
  if (campus_) {
    v[2] >>= 1;
    v[3] >>= 1;
  }
  v[6] >>= 1;
  v[7] >>= 1;
  parts_.fill(0);
  int s = 0;
  auto fits = [&](int shift) {
    for (i64 x : v)
      if ((x >> shift) < -1024 || (x >> shift) > 1023) return false;
    return true;
  };
  while (s < 17 && !fits(s)) s++;
  i64 n[8];
  for (int k = 0; k < 8; k++) n[k] = v[k] >> s;
  const i64 a = n[2] - n[7], bb = n[3] + n[6];
  const i64 cc = n[2] + n[7], d = n[6] - n[3];
  const i64 d_re = n[0] * n[1] - n[4] * n[5] - a * cc + bb * d;
  const i64 d_im = n[0] * n[5] + n[4] * n[1] - a * d - bb * cc;
  // every lagged tone of the matrix turns by L quarter turns, so the determinant by L half turns
  const i64 turn = (lag_ & 1) ? -1 : 1;
  int e = 0;
  cordic((turn * d_re) >> 11, (turn * d_im) >> 11, 6, &e, nullptr);
  step1_det_[c + t_ + 3] = e;
  last_ed = e;
  last_d_re = d_re;
  last_d_im = d_im;
  det_count++;

  // turn of the determinant and of the trace from the loop block before
  auto mag = [](i64 w) { return w >= 0 ? w : -1 - w; };
  const i64 u_re = d_re >> 13, u_im = d_im >> 13;
  const i64 t_re = n[0] + n[1], t_im = n[4] + n[5];
  const i64 pd_re = u_re * u_prev_re_ + u_im * u_prev_im_, pd_im = u_im * u_prev_re_ - u_re * u_prev_im_;
  const i64 pt_re = t_re * t_prev_re_ + t_im * t_prev_im_, pt_im = t_im * t_prev_re_ - t_re * t_prev_im_;
  u_prev_re_ = u_re;
  u_prev_im_ = u_im;
  t_prev_re_ = t_re;
  t_prev_im_ = t_im;
  cd_re_ += pd_re;
  cd_im_ += pd_im;
  ad_ += mag(pd_re) + mag(pd_im);
  ct_re_ += pt_re;
  ct_im_ += pt_im;
  at_ += mag(pt_re) + mag(pt_im);
  if ((c / nb_) % 32 != 31) return;

  // window vote
  const i64 cd1 = mag(cd_re_) + mag(cd_im_), ct1 = mag(ct_re_) + mag(ct_im_);
  const bool vote_det = 2 * cd1 >= ad_ && 8 * ct1 < 3 * at_;
  const bool vote_sum = 2 * ct1 >= at_;
  bool mode = mode_change_.empty() ? mode_ : mode_change_.rbegin()->second;
  if (vote_det) {
    mode_count_ = std::min(mode_count_ + 1, 3);
  } else if (vote_sum || !mode) {
    mode_count_ = std::max(mode_count_ - 1, 0);
  }
  if (mode_count_ == 3) mode = true;
  if (mode_count_ == 0) mode = false;
  mode_change_[c + t_ + 7] = mode;
  cd_re_ = cd_im_ = ad_ = ct_re_ = ct_im_ = at_ = 0;
}

// the partner of lane k, m samples earlier in the stream, is in the block or in the history
void Tr::detect(const NcoBlock &b, i64 c) {
  const int ni = 2 * p_ + 2;
  const int hist = static_cast<int>(history_.size());
  auto partner = [&](int k, int m, int l) -> i64 {
    return k >= m ? b.v[k - m][l] : history_[hist + k - m][l];
  };
  const int lag = lag_;
  std::array<i64, 2> r_pol{}, q_pol{};
  for (int k = 0; k < ni; k++) {
    std::array<i64, 2> rk{}, qk{};
    for (int l = 0; l < 4; l++) {
      // a lag above 0 joins the lags L and L + 2 (and L + 1 and L - 1), whose tones are in opposite phase
      const i64 mate_r = lag == 0 ? partner(k, 0, l) : partner(k, lag, l) - partner(k, lag + 2, l);
      const i64 mate_q = lag == 0 ? partner(k, 1, l) : partner(k, lag + 1, l) - partner(k, lag - 1, l);
      rk[l / 2] += i64(b.v[k][l]) * mate_r;
      qk[l / 2] += i64(b.v[k][l]) * mate_q;
    }
    const i64 sign_r = ((k + lag) & 1) ? -1 : 1;
    for (int pol = 0; pol < 2; pol++) {
      r_pol[pol] += sign_r * rk[pol];
      q_pol[pol] -= sign_r * qk[pol];
    }
  }
  const i64 r = r_pol[0] + r_pol[1];
  const i64 q = q_pol[0] + q_pol[1];
  det_block = c;
  det_r = r;
  det_q = q;

  // the lagged tone refers to the middle of each pair, so it is turned back by L quarter turns
  i64 r_turned = r, q_turned = q;
  switch (lag & 3) {
    case 1:
      r_turned = -q;
      q_turned = r;
      break;
    case 2:
      r_turned = -r;
      q_turned = -q;
      break;
    case 3:
      r_turned = q;
      q_turned = -r;
      break;
  }
  tone_r = r_turned;
  tone_q = q_turned;

  // polarization tone matrix parts, on the unlagged pairs with the straddling one as j = -1
  std::array<i64, 8> parts{};
  auto lane = [&](int j, int l) -> i64 { return j < 0 ? history_[hist - 1][l] : (j < ni ? b.v[j][l] : 0); };
  for (int j = -1; j < ni; j++) {
    const i64 xr = lane(j, 0), xi = lane(j, 1), yr = lane(j, 2), yi = lane(j, 3);
    const i64 xr1 = lane(j + 1, 0), xi1 = lane(j + 1, 1), yr1 = lane(j + 1, 2), yi1 = lane(j + 1, 3);
    const i64 sign = (j & 1) ? -1 : 1;
    if (j >= 0) {
      parts[0] += sign * (xr * xr + xi * xi);
      parts[1] += sign * (yr * yr + yi * yi);
      parts[2] += sign * (xr * yr + xi * yi);
      parts[3] += sign * (xi * yr - xr * yi);
    }
    if (j <= 2 * p_) {
      parts[4] += sign * (xr * xr1 + xi * xi1);
      parts[5] += sign * (yr * yr1 + yi * yi1);
      parts[6] += sign * ((xr * yr1 + xi * yi1) + (xr1 * yr + xi1 * yi));
      parts[7] += sign * ((xi * yr1 - xr * yi1) + (xi1 * yr - xr1 * yi));
    }
  }

  // campus takes every part from its lagged products, the cross parts doubled as the sum of both
  // orders of the pair, so that the matrix stays hermitian at any lag
  if (campus_) {
    parts[0] = r_pol[0];
    parts[1] = r_pol[1];
    parts[4] = q_pol[0];
    parts[5] = q_pol[1];
    parts[2] = parts[3] = parts[6] = parts[7] = 0;
    for (int k = 0; k < ni; k++) {
      const i64 xr = b.v[k][0], xi = b.v[k][1], yr = b.v[k][2], yi = b.v[k][3];
      i64 mr[4], mq[4];
      for (int l = 0; l < 4; l++) {
        mr[l] = lag == 0 ? partner(k, 0, l) : partner(k, lag, l) - partner(k, lag + 2, l);
        mq[l] = lag == 0 ? partner(k, 1, l) : partner(k, lag + 1, l) - partner(k, lag - 1, l);
      }
      const i64 sign_r = ((k + lag) & 1) ? -1 : 1;
      parts[2] += sign_r * (xr * mr[2] + xi * mr[3] + mr[0] * yr + mr[1] * yi);
      parts[3] += sign_r * (xi * mr[2] - xr * mr[3] + mr[1] * yr - mr[0] * yi);
      parts[6] -= sign_r * (xr * mq[2] + xi * mq[3] + mq[0] * yr + mq[1] * yi);
      parts[7] -= sign_r * (xi * mq[2] - xr * mq[3] + mq[1] * yr - mq[0] * yi);
    }
  }
  det_parts = parts;
  for (int k = 0; k < 8; k++) parts_[k] += parts[k];

  for (int k = 0; k < 2 * b.n; k++) history_.push_back(b.v[k]);
  history_.erase(history_.begin(), history_.end() - kLagDepth);

  rb_ += r_turned;
  qb_ += q_turned;
  if (c % nb_ == nb_ - 1) {
    i64 blk = c / nb_;
    int s = 0;
    while (s < 14 && ((rb_ >> s) < -8192 || (rb_ >> s) > 8191 || (qb_ >> s) < -8192 || (qb_ >> s) > 8191)) s++;
    int e = 0;
    cordic(rb_ >> s, qb_ >> s, 6, &e, nullptr);
    step1_[c + t_] = e;
    determinant(c);
    rs_ += rb_;
    qs_ += qb_;
    rb_ = qb_ = 0;
    if (blk % 8 == 7) {
      i64 mag = 0;
      cordic(clamp(rs_ >> 4, -32767, 32767), clamp(qs_ >> 4, -32767, 32767), 8, nullptr, &mag);
      tone_out_[c + t_ + 3] = static_cast<int>(mag > 65535 ? 65535 : mag);
      rs_ = qs_ = 0;
    }
  }
}

void Tr::present() {
  auto it = beats_.find(cyc_);
  if (it != beats_.end()) {
    out = it->second;
    beats_.erase(it);
  } else {
    out.valid = false;
    out.index = 0;
    for (auto &l : out.lane) l.assign(2 * w_, 0);
  }
  auto tt = tone_out_.find(cyc_);
  tone_valid = tt != tone_out_.end();
  tone_mag = tone_valid ? tt->second : 0;
  if (tone_valid) tone_out_.erase(tt);
  sts_lock = lock_;
  sts_freq = static_cast<int32_t>(I_);
  err_sum = static_cast<int>(err_sum_);
  drift = static_cast<int>(x_mean_ - x_lag_);
}

void Tr::clock(const TrIn &in) {
  const i64 t = cyc_;
  const int n2 = 2 * p_;

  // input block t
  for (int l = 0; l < 4; l++)
    for (int j = 0; j < n2; j++) x_[l].push_back(in.in->valid ? in.in->lane[l][j] : 0);

  // the mode bit of a window applies from c_end + T + 7, and each cycle takes the error of its mode
  auto mc = mode_change_.find(t);
  if (mc != mode_change_.end()) {
    mode_ = mc->second;
    mode_change_.erase(mc);
  }
  det_mode = mode_;
  std::map<i64, int> &arrivals = mode_ ? step1_det_ : step1_;
  (mode_ ? step1_ : step1_det_).erase(t);

  // loop filter activity of cycle t
  if (!in.enable) {
    X_ = I_ = u_ = 0;
    lock_ = false;
    err_sum_ = kErrSumIdle;
    below_ = 0;
    x_mean_ = x_lag_ = 0;
    since_limit_ = kSlipHold;
    arrivals.erase(t);
    step2_.erase(t);
  } else {
    // the first step sees the frequency condition as it was before this cycle's second step
    const i64 drift = x_mean_ - x_lag_;
    const bool steady = drift < kDriftLimit && drift > -kDriftLimit && since_limit_ == kSlipHold;

    auto s2 = step2_.find(t);
    if (s2 != step2_.end()) {
      gain_kp = s2->second[0];
      gain_ki = s2->second[1];
      const bool det = s2->second[2] != 0;
      step2_.erase(s2);
      loop_updates++;

      // frequency condition, on X at the gain of its mode
      const i64 x = det ? (X_ >> 1) : X_;
      const i64 mean_before = x_mean_;
      x_mean_ = x_mean_ - (x_mean_ >> 4) + x;
      x_lag_ = x_lag_ - (x_lag_ >> 4) + (mean_before >> 4);
      since_limit_ = (X_ == 32768 || X_ == -32768) ? 0 : std::min(since_limit_ + 1, kSlipHold);

      // the determinant counts the timing phase twice, so its gain is halved
      i64 g = X_ * (det ? 128 : 256);
      i64 inc = g >> gain_ki;
      i64 prp = g >> gain_kp;
      const i64 lo = -(i64(1) << 22), hi = (i64(1) << 22) - 1;
      u_ = clamp(I_ + inc + prp, lo, hi);
      I_ = clamp(I_ + inc, lo, hi);
    }
    auto s1 = arrivals.find(t);
    if (s1 != arrivals.end()) {
      int e = s1->second;
      arrivals.erase(s1);
      if (mode_) det_steps++;

      // acquisition gains while unlocked, except at P = 64
      int kp = in.kp & 15, ki = in.ki & 15;
      if (p_ <= 32 && !lock_) {
        kp = kp > 1 ? kp - 1 : 0;
        ki = ki > 2 ? ki - 2 : 0;
      }
      step2_[t + 1] = {kp, ki, mode_ ? 1 : 0};

      if (lock_) {
        X_ = e;
      } else {
        i64 d = sext(e - X_, 16);
        X_ = clamp(X_ + d, -32768, 32768);
      }
      // lock indicator: running mean of the error magnitude
      i64 mag = e >= 0 ? e : -1 - e;
      err_sum_ = err_sum_ - (err_sum_ >> 4) + mag;
      below_ = err_sum_ < kLockRise ? std::min(below_ + 1, 4) : 0;
      // at P = 64 the lock bit waits for four small sums in a row, and falls at a higher sum
      if (below_ >= (p_ <= 32 ? 1 : 4) && steady) {
        lock_ = true;
      } else if (err_sum_ >= (p_ <= 32 ? kLockFall : kLockFallLong)) {
        lock_ = false;
      }
    }
  }

  // nco block t
  {
    NcoBlock b;
    b.phase = phase_;
    b.f = u_ >> 8;
    const i64 c0 = phase_ - (i64(1) << 25) + 2 * (p_ - 1) * b.f;
    const i64 c1 = phase_ + 2 * p_ * b.f;
    const i64 c2 = phase_ + (i64(1) << 25) + 2 * (p_ + 1) * b.f;
    if (c0 >= 0) {
      b.n = p_ - 1;
      phase_ = c0;
    } else if (c1 >= 0) {
      b.n = p_;
      phase_ = c1;
    } else {
      b.n = p_ + 1;
      phase_ = c2;
    }
    last_symbols = b.n;
    nco_phase = phase_;
    nco_step = b.f;
    blocks_[t] = b;
  }

  // interpolants of block t - 1
  if (t >= 1) {
    const i64 c = t - 1;
    NcoBlock &b = blocks_[c];
    int ni = 2 * p_ + 2;
    std::vector<std::array<int, 4>> v(ni);
    std::vector<std::array<int, 4>> y(ni);
    for (int j = 0; j < ni; j++) {
      i64 a = b.phase + j * b.f;
      i64 off = a >> 24;
      int mu = static_cast<int>((a & ((i64(1) << 24) - 1)) >> 14);
      i64 base = n2 * c + j + off;
      for (int l = 0; l < 4; l++) {
        int yv = farrow(static_cast<int>(sample(l, base - 1)), static_cast<int>(sample(l, base)),
                        static_cast<int>(sample(l, base + 1)), static_cast<int>(sample(l, base + 2)), mu);
        bool ok = j < 2 * b.n;
        y[j][l] = ok ? yv : 0;
        v[j][l] = ok ? (yv >> 2) : 0;
      }
    }
    b.sym.resize(b.n);
    for (int m = 0; m < b.n; m++)
      for (int l = 0; l < 4; l++) {
        b.sym[m].v[2 * l] = y[2 * m][l];
        b.sym[m].v[2 * l + 1] = y[2 * m + 1][l];
      }
    b.v = std::move(v);
  }

  // detector of block t - 7, with the lag register of this cycle
  if (t >= 7) detect(blocks_[t - 7], t - 7);
  if (campus_ && !in.enable) lag_ = lag_of(target_);
  target_ = in.cd_target;
  lag = lag_;

  // elastic buffer write of block t - 8
  if (t >= 8) {
    auto it = blocks_.find(t - 8);
    if (buf_.size() >= static_cast<size_t>(w_)) {
      TrBeat beat;
      beat.valid = true;
      beat.index = index_;
      index_ += w_;
      for (auto &l : beat.lane) l.assign(2 * w_, 0);
      for (int m = 0; m < w_; m++)
        for (int l = 0; l < 4; l++) {
          beat.lane[l][2 * m] = buf_[m].v[2 * l];
          beat.lane[l][2 * m + 1] = buf_[m].v[2 * l + 1];
        }
      buf_.erase(buf_.begin(), buf_.begin() + w_);
      beats_[t + 1] = beat;
    }
    for (const Symbol &s : it->second.sym) buf_.push_back(s);
    blocks_.erase(it);
  }

  // keep a short sample history
  if (x_[0].size() > static_cast<size_t>(8 * n2)) {
    size_t drop = x_[0].size() - 4 * n2;
    for (auto &l : x_) l.erase(l.begin(), l.begin() + drop);
    x_base_ += drop;
  }
  cyc_++;
}

}  // namespace sbr_model
