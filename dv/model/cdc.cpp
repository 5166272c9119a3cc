#include "cdc.h"

#include <algorithm>
#include <cmath>

namespace sbr_model {

namespace {

constexpr int kDW = 18;
constexpr int kF = 6;

struct Twiddle {
  std::array<int, 256> c, s;
  Twiddle() {
    for (int e = 0; e < 256; e++) {
      c[e] = static_cast<int>(std::lround(16384.0 * std::cos(2.0 * M_PI * e / 256.0)));
      s[e] = static_cast<int>(std::lround(16384.0 * std::sin(2.0 * M_PI * e / 256.0)));
    }
  }
};
const Twiddle &tw() {
  static Twiddle t;
  return t;
}

int bitrev8(int n) {
  int r = 0;
  for (int b = 0; b < 8; b++) r |= ((n >> b) & 1) << (7 - b);
  return r;
}

int bit(int v, int i) { return (v >> i) & 1; }

// twiddle exponents of the radix-2^3 groups (forward 0-2, 3-5, then 2^2) and the inverse mirror
int forward_exponent(int s, int n) {
  switch (s) {
    case 0: return 64 * bit(n, 7) * bit(n, 6);
    case 1: return 32 * bit(n, 5) * (bit(n, 7) + 2 * bit(n, 6));
    case 2: return ((bit(n, 7) + 2 * bit(n, 6) + 4 * bit(n, 5)) * (n % 32)) % 256;
    case 3: return 64 * bit(n, 4) * bit(n, 3);
    case 4: return 32 * bit(n, 2) * (bit(n, 4) + 2 * bit(n, 3));
    case 5: return ((bit(n, 4) + 2 * bit(n, 3) + 4 * bit(n, 2)) * (n % 4) * 8) % 256;
    case 6: return 64 * bit(n, 1) * bit(n, 0);
    default: return 0;
  }
}

int inverse_exponent(int s, int q) {
  switch (s) {
    case 0: return 64 * bit(q, 1) * bit(q, 0);
    case 1: return ((4 * bit(q, 2) + 2 * bit(q, 3) + bit(q, 4)) * (q % 4) * 8) % 256;
    case 2: return 32 * bit(q, 2) * (bit(q, 4) + 2 * bit(q, 3));
    case 3: return 64 * bit(q, 4) * bit(q, 3);
    case 4: return ((4 * bit(q, 5) + 2 * bit(q, 6) + bit(q, 7)) * (q % 32)) % 256;
    case 5: return 32 * bit(q, 5) * (bit(q, 7) + 2 * bit(q, 6));
    default: return 64 * bit(q, 7) * bit(q, 6);
  }
}

Cplx rot(Cplx x, i64 wr, i64 wi, int sh, int ow) {
  Cplx r;
  r.re = sat_sym(rnd(x.re * wr - x.im * wi, sh), ow);
  r.im = sat_sym(rnd(x.re * wi + x.im * wr, sh), ow);
  return r;
}

}  // namespace

int Cdc::latency(int p) {
  switch (p) {
    case 8: return 108;
    case 16: return 97;
    case 32: return 91;
    default: return 89;
  }
}

void Cdc::filter_block(const std::array<Cplx, 256> &x, const std::array<Cplx, 256> &coef,
                       std::array<Cplx, 256> &y) {
  const Twiddle &t = tw();
  std::array<Cplx, 256> a, u;
  for (int n = 0; n < 256; n++) a[n] = Cplx{x[n].re << kF, x[n].im << kF};

  // forward, decimation in frequency
  for (int s = 0; s < 8; s++) {
    int d = 1 << (7 - s);
    for (int p = 0; p < 256; p++) {
      if (p & d) continue;
      u[p] = Cplx{a[p].re + a[p + d].re, a[p].im + a[p + d].im};
      u[p + d] = Cplx{a[p].re - a[p + d].re, a[p].im - a[p + d].im};
    }
    for (int n = 0; n < 256; n++) {
      int e = forward_exponent(s, n);
      a[n] = rot(u[n], t.c[e], -t.s[e], 15, kDW);
    }
  }

  // bins
  std::array<Cplx, 256> z;
  for (int n = 0; n < 256; n++) {
    const Cplx &q = coef[bitrev8(n)];
    z[n] = rot(a[n], q.re, q.im, 11, kDW);
  }

  // inverse, bit-reversed in
  for (int s = 0; s < 8; s++) {
    int d = 1 << s;
    for (int p = 0; p < 256; p++) {
      if (p & d) continue;
      u[p] = Cplx{z[p].re + z[p + d].re, z[p].im + z[p + d].im};
      u[p + d] = Cplx{z[p].re - z[p + d].re, z[p].im - z[p + d].im};
    }
    if (s < 7) {
      for (int q = 0; q < 256; q++) {
        int e = inverse_exponent(s, q);
        z[q] = rot(u[q], t.c[e], t.s[e], 14, kDW);
      }
    } else {
      for (int q = 0; q < 256; q++) y[q] = rot(u[q], 16384, 0, 14 + kF, 10);
    }
  }
}

Cdc::Cdc(int p) : p_(p) {
  t_ = 64 / p;
  k_ = p == 8 ? 5 : (p == 16 ? 3 : 2);
  lat_ = latency(p);
  for (auto &b : banks)
    for (auto &c : b) c = Cplx{0, 0};
  hist_.assign(256, {0, 0, 0, 0});
  hist_base_ = -256;
  reset();
}

void Cdc::reset() {
  cyc_ = 0;
  // the sample history is kept across reset, re-based to the new stream index
  if (hist_.size() > 256) hist_.erase(hist_.begin(), hist_.end() - 256);
  hist_base_ = -static_cast<i64>(hist_.size());
  word_ok_.clear();
  next_block_ = 0;
  tag_.clear();
  outq_.clear();
  pending_ = false;
  acks_.clear();
  bank_loaded_ = false;
  active_bank = false;
  swap_ack = false;
  bank = false;
  out.valid = false;
  for (auto &l : out.lane) l.assign(2 * p_, 0);
}

void Cdc::present() {
  swap_ack = acks_.erase(cyc_) > 0;
  auto it = outq_.find(cyc_);
  if (it != outq_.end()) {
    out.valid = it->second.valid;
    out.lane = it->second.lane;
    bank = it->second.bank;
    outq_.erase(it);
  } else {
    out.valid = false;
    for (auto &l : out.lane) l.assign(2 * p_, 0);
  }
}

void Cdc::clock(const CdcIn &in) {
  const i64 c = cyc_;
  const int n2 = 2 * p_;

  // coefficient write to the idle bank
  if (in.wr_en) banks[active_bank ? 0 : 1][in.wr_addr & 255] = Cplx{in.wr_re, in.wr_im};

  // bank tag of the block fed in this cycle
  i64 feed = c - k_;
  if (feed >= 0 && feed % t_ == 0) tag_[feed / t_] = {active_bank, bank_loaded_};

  // input word
  word_ok_.push_back(in.fe->valid);
  for (int j = 0; j < n2; j++)
    hist_.push_back({in.fe->lane[0][j], in.fe->lane[1][j], in.fe->lane[2][j], in.fe->lane[3][j]});

  // a block is computed once its last sample has arrived and its bank tag is known
  while (true) {
    i64 b = next_block_;
    i64 ready = t_ * b + std::max<i64>(191 / n2, k_);
    if (ready > c) break;
    next_block_++;
    std::array<Cplx, 256> xin[2], yout[2];
    for (int n = 0; n < 256; n++) {
      i64 idx = 128 * b - 64 + n - hist_base_;
      const std::array<int, 4> &s = hist_[static_cast<size_t>(idx)];
      xin[0][n] = Cplx{s[0], s[1]};
      xin[1][n] = Cplx{s[2], s[3]};
    }
    std::pair<bool, bool> tag = tag_.count(b) ? tag_[b] : std::make_pair(active_bank, bank_loaded_);
    bool tg = tag.first;
    for (int q = 0; q < 2; q++) filter_block(xin[q], banks[tg ? 1 : 0], yout[q]);
    tag_.erase(b);
    i64 first = t_ * b - (t_ + 1) / 2;
    i64 lastw = t_ * b + 191 / n2;
    bool ok = first >= 0 && tag.second;
    for (i64 w = first; ok && w <= lastw; w++) ok = word_ok_[static_cast<size_t>(w)];
    for (int wi = 0; wi < t_; wi++) {
      OutWord ow;
      ow.valid = ok;
      ow.bank = tg;
      for (auto &l : ow.lane) l.assign(n2, 0);
      for (int j = 0; j < n2; j++) {
        int m = 64 + wi * n2 + j;
        ow.lane[0][j] = static_cast<int>(yout[0][m].re);
        ow.lane[1][j] = static_cast<int>(yout[0][m].im);
        ow.lane[2][j] = static_cast<int>(yout[1][m].re);
        ow.lane[3][j] = static_cast<int>(yout[1][m].im);
      }
      outq_[t_ * b + wi + lat_] = ow;
    }
  }
  if (hist_.size() > 1024) {
    size_t drop = hist_.size() - 512;
    hist_.erase(hist_.begin(), hist_.begin() + drop);
    hist_base_ += drop;
  }

  // swap at the block boundary
  bool boundary = ((c - k_) % t_ + t_) % t_ == t_ - 1;
  if (boundary && (pending_ || in.swap_req)) {
    active_bank = !active_bank;
    bank_loaded_ = true;
    pending_ = false;
    acks_.insert(c + t_ + 40);
  } else if (in.swap_req) {
    pending_ = true;
  }
  cyc_++;
}

}  // namespace sbr_model
