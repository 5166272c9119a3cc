#include "tr.h"

#include <algorithm>

namespace sbr::model {

namespace {

int64_t sat(int64_t v, int64_t lo, int64_t hi) { return std::min(std::max(v, lo), hi); }

int64_t floor_shift(int64_t v, int s) { return v >> s; }

}  // namespace

int cordic8(int64_t x, int64_t y, int64_t *magnitude, int iterations) {
  static const int kAngles[8] = {8192, 4836, 2555, 1297, 651, 326, 163, 81};
  int64_t z = 0;
  if (x < 0) {
    x = -x;
    y = -y;
    z = 32768;
  }
  for (int i = 0; i < iterations; ++i) {
    const int64_t xs = x >> i, ys = y >> i;
    if (y >= 0) {
      x += ys;
      y -= xs;
      z += kAngles[i];
    } else {
      x -= ys;
      y += xs;
      z -= kAngles[i];
    }
  }
  if (magnitude) *magnitude = x;
  return static_cast<int16_t>(static_cast<uint16_t>(z & 0xffff));
}

TimingRecovery::TimingRecovery(int p) : p_(p), w_(p + 1), nb_(std::max(1, 64 / p)) {}

int64_t TimingRecovery::sample(int lane, int64_t i) const {
  if (i < 0 || i >= static_cast<int64_t>(samples_[lane].size())) return 0;
  return samples_[lane][static_cast<size_t>(i)];
}

// loop filter activity of cycle t: the first step of a loop block in cycle c_end + 15, the
// proportional-integral step in c_end + 16
void TimingRecovery::loop_filter(int64_t t, bool enable, int kp, int ki) {
  bool first = false;
  int e = 0;
  while (!errors_.empty() && errors_.front().first <= t) {
    if (errors_.front().first == t) {
      first = true;
      e = errors_.front().second;
    }
    errors_.pop_front();
  }
  if (!enable) {
    u_ = 0;
    integ_ = 0;
    x_ = 0;
    good_ = bad_ = 0;
    status_.lock = false;
    second_at_ = -1;
    return;
  }
  if (second_at_ == t) {
    second_at_ = -1;
    const int64_t g = x_ * 256;
    const int64_t inc = floor_shift(g, ki);
    const int64_t prp = floor_shift(g, kp);
    const int64_t lim = int64_t{1} << 22;
    u_ = sat(integ_ + inc + prp, -lim, lim - 1);
    integ_ = sat(integ_ + inc, -lim, lim - 1);
  }
  if (!first) return;
  if (status_.lock) {
    x_ = e;
  } else {
    const int64_t d = static_cast<int16_t>(static_cast<uint16_t>((e - x_) & 0xffff));
    x_ = sat(x_ + d, -65536, 65536);
  }
  const int mag = e < 0 ? -e : e;
  good_ = mag < 4096 ? std::min(good_ + 1, 16) : 0;
  bad_ = mag >= 8192 ? std::min(bad_ + 1, 4) : 0;
  if (good_ >= 16) status_.lock = true;
  if (bad_ >= 4) status_.lock = false;
  second_at_ = t + 1;
}

TimingRecovery::NcoBlock TimingRecovery::interpolate(int64_t c) {
  const int64_t phase = nco_[static_cast<size_t>(c)][0];
  const int64_t f = nco_[static_cast<size_t>(c)][1];
  NcoBlock blk;
  const int64_t two25 = int64_t{1} << 25;
  const int64_t c0 = phase - two25 + 2 * (p_ - 1) * f;
  const int64_t c1 = phase + 2 * p_ * f;
  blk.n = c0 >= 0 ? p_ - 1 : (c1 >= 0 ? p_ : p_ + 1);

  std::vector<std::array<int64_t, 4>> y(2 * p_ + 2);
  for (int j = 0; j < 2 * p_ + 2; ++j) {
    const int64_t a = phase + j * f;
    const int64_t off = a >> 24;
    const int64_t mu = (a & ((int64_t{1} << 24) - 1)) >> 14;
    const int64_t base = 2 * p_ * c + j + off;
    for (int lane = 0; lane < 4; ++lane) {
      if (j >= 2 * blk.n) {
        y[j][lane] = 0;
        continue;
      }
      const int64_t sm1 = sample(lane, base - 1), s0 = sample(lane, base), s1 = sample(lane, base + 1),
                    s2 = sample(lane, base + 2);
      const int64_t d1 = s1 - sm1;
      const int64_t d2 = 2 * sm1 - 5 * s0 + 4 * s1 - s2;
      const int64_t d3 = 3 * s0 - 3 * s1 + s2 - sm1;
      const int64_t m1 = mu, m2 = (m1 * m1) >> 10, m3 = (m2 * m1) >> 10;
      const int64_t acc = s0 * 2048 + d1 * m1 + d2 * m2 + d3 * m3;
      y[j][lane] = sat((acc + 1024) >> 11, -512, 511);
    }
  }

  // clock tone of the block, including the pair with the last interpolant of the block before
  int64_t r_sum = 0, q_sum = 0;
  for (int lane = 0; lane < 4; ++lane) q_sum -= prev_v_[lane] * (y[0][lane] >> 2);
  for (int lane = 0; lane < 4; ++lane) prev_v_[lane] = blk.n > 0 ? (y[2 * blk.n - 1][lane] >> 2) : prev_v_[lane];
  for (int j = 0; j < 2 * p_ + 2; ++j) {
    int64_t r = 0, q = 0;
    for (int lane = 0; lane < 4; ++lane) {
      const int64_t v = y[j][lane] >> 2;
      r += v * v;
      if (j < 2 * p_ + 1) q += v * (y[j + 1][lane] >> 2);
    }
    r_sum += (j & 1) ? -r : r;
    if (j < 2 * p_ + 1) q_sum += (j & 1) ? -q : q;
  }
  rb_ += r_sum;
  qb_ += q_sum;
  if (c % nb_ == nb_ - 1) {
    int s = 0;
    while (s < 14 && ((rb_ >> s) < -8192 || (rb_ >> s) > 8191 || (qb_ >> s) < -8192 || (qb_ >> s) > 8191)) ++s;
    const int e = cordic8(rb_ >> s, qb_ >> s, nullptr, 6);
    errors_.emplace_back(c + 15, e);
    rs_ += rb_;
    qs_ += qb_;
    rb_ = qb_ = 0;
    const int64_t loop_block = c / nb_;
    if (loop_block % 8 == 7) {
      int64_t mag = 0;
      cordic8(sat(rs_ >> 4, -32767, 32767), sat(qs_ >> 4, -32767, 32767), &mag, 8);
      tones_.emplace_back(c + 18, static_cast<int>(std::min<int64_t>(mag, 65535)));
      rs_ = qs_ = 0;
    }
  }

  for (int m = 0; m < blk.n; ++m) {
    Symbol s;
    for (int lane = 0; lane < 4; ++lane) {
      s.v[2 * lane] = static_cast<int>(y[2 * m][lane]);
      s.v[2 * lane + 1] = static_cast<int>(y[2 * m + 1][lane]);
    }
    blk.symbols.push_back(s);
  }
  return blk;
}

TrBeat TimingRecovery::step(const std::array<std::vector<int>, 4> &in, bool in_valid, int kp, int ki, bool enable) {
  const int64_t c = cycle_;
  for (int lane = 0; lane < 4; ++lane)
    for (int j = 0; j < 2 * p_; ++j) samples_[lane].push_back(in_valid ? in[lane][j] : 0);

  // nco block c: loop filter activity of this cycle, then spacing and next phase; the status
  // shows the integrator register, which takes an update at the end of its cycle
  status_.freq = static_cast<int32_t>(integ_);
  loop_filter(c, enable, kp, ki);
  const int64_t f = u_ >> 8;
  nco_.push_back({phase_, f});
  {
    const int64_t two25 = int64_t{1} << 25;
    const int64_t c0 = phase_ - two25 + 2 * (p_ - 1) * f;
    const int64_t c1 = phase_ + 2 * p_ * f;
    const int64_t c2 = phase_ + two25 + 2 * (p_ + 1) * f;
    phase_ = c0 >= 0 ? c0 : (c1 >= 0 ? c1 : c2);
  }

  // nco block c - 1 has all its input samples now
  if (c >= 1) {
    const NcoBlock blk = interpolate(c - 1);
    last_n_ = blk.n;
    TrBeat beat;
    if (static_cast<int>(buffer_.size()) >= w_) {
      beat.valid = true;
      beat.index = index_;
      index_ += static_cast<uint32_t>(w_);
      for (int lane = 0; lane < 4; ++lane) beat.lanes[lane].resize(2 * w_);
      for (int m = 0; m < w_; ++m)
        for (int lane = 0; lane < 4; ++lane) {
          beat.lanes[lane][2 * m] = buffer_[m].v[2 * lane];
          beat.lanes[lane][2 * m + 1] = buffer_[m].v[2 * lane + 1];
        }
      buffer_.erase(buffer_.begin(), buffer_.begin() + w_);
    }
    buffer_.insert(buffer_.end(), blk.symbols.begin(), blk.symbols.end());
    beats_.emplace_back((c - 1) + 9, beat);
  }

  status_.tone_valid = false;
  while (!tones_.empty() && tones_.front().first <= c) {
    if (tones_.front().first == c) {
      status_.tone_valid = true;
      status_.tone_mag = tones_.front().second;
    }
    tones_.pop_front();
  }

  TrBeat out;
  while (!beats_.empty() && beats_.front().first <= c) {
    if (beats_.front().first == c) out = beats_.front().second;
    beats_.pop_front();
  }
  ++cycle_;
  return out;
}

}  // namespace sbr::model
