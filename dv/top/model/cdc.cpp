#include "cdc.h"

#include <cmath>

namespace sbr::model {

namespace {

constexpr int kDw = 18;
constexpr int kFrac = 6;

struct Twiddles {
  int64_t c[256], s[256];
  Twiddles() {
    for (int e = 0; e < 256; ++e) {
      c[e] = std::lround(16384.0 * std::cos(2.0 * M_PI * e / 256.0));
      s[e] = std::lround(16384.0 * std::sin(2.0 * M_PI * e / 256.0));
    }
  }
};

const Twiddles &tw() {
  static const Twiddles t;
  return t;
}

int bitrev8(int n) {
  int r = 0;
  for (int i = 0; i < 8; ++i) r |= ((n >> i) & 1) << (7 - i);
  return r;
}

}  // namespace

DispersionComp::DispersionComp(int p) : p_(p), t_(64 / p) {
  static const int kK[4] = {5, 3, 2, 2};
  static const int kLat[4] = {108, 97, 91, 89};
  const int i = p == 8 ? 0 : (p == 16 ? 1 : (p == 32 ? 2 : 3));
  k_ = kK[i];
  lat_ = kLat[i];
}

void DispersionComp::transform(int64_t b, int bank, bool loaded) {
  const auto &t = tw();
  std::array<std::array<Cplx, 256>, 2> result;
  for (int pol = 0; pol < 2; ++pol) {
    std::array<Cplx, 256> a;
    for (int n = 0; n < 256; ++n) {
      const int64_t idx = 128 * b - 64 + n;
      const Cplx x = idx >= 0 ? samples_[pol][static_cast<size_t>(idx)] : Cplx{};
      a[n] = {x.re * (1 << kFrac), x.im * (1 << kFrac)};
    }
    for (int s = 0; s < 8; ++s) {
      const int d = 1 << (7 - s);
      std::array<Cplx, 256> u;
      for (int p = 0; p < 256; ++p) {
        if (p & d) continue;
        u[p] = {a[p].re + a[p + d].re, a[p].im + a[p + d].im};
        u[p + d] = {a[p].re - a[p + d].re, a[p].im - a[p + d].im};
      }
      for (int n = 0; n < 256; ++n) {
        const int e = (n & d) ? (n % d) * (1 << s) : 0;
        a[n] = cmul(u[n], {t.c[e], -t.s[e]}, 15, kDw);
      }
    }
    std::array<Cplx, 256> z;
    for (int n = 0; n < 256; ++n) z[n] = cmul(a[n], banks_[bank][bitrev8(n)], 11, kDw);
    for (int s = 0; s < 8; ++s) {
      const int d = 1 << s;
      std::array<Cplx, 256> u;
      for (int p = 0; p < 256; ++p) {
        if (p & d) continue;
        u[p] = {z[p].re + z[p + d].re, z[p].im + z[p + d].im};
        u[p + d] = {z[p].re - z[p + d].re, z[p].im - z[p + d].im};
      }
      for (int q = 0; q < 256; ++q) {
        if (s < 7) {
          const int e = (q & (1 << (s + 1))) ? (q % (1 << (s + 1))) * (1 << (6 - s)) : 0;
          z[q] = cmul(u[q], {t.c[e], t.s[e]}, 14, kDw);
        } else {
          z[q] = cmul(u[q], {16384, 0}, 14 + kFrac, 10);
        }
      }
    }
    result[pol] = z;
  }

  // the kept results fill the output words of input cycles Tb to Tb + T - 1
  const bool valid = loaded && [&] {
    const int64_t first = t_ * b - (t_ + 1) / 2;
    const int64_t last = t_ * b + 191 / (2 * p_);
    if (first < 0) return false;
    for (int64_t c = first; c <= last; ++c)
      if (c >= static_cast<int64_t>(word_valid_.size()) || !word_valid_[static_cast<size_t>(c)]) return false;
    return true;
  }();
  for (int w = 0; w < t_; ++w) {
    CdcOutputs o;
    o.valid = valid;
    o.bank = bank;
    o.known = true;
    for (bool w : written_[bank]) o.known = o.known && w;
    for (auto &l : o.lanes) l.resize(2 * p_);
    for (int j = 0; j < 2 * p_; ++j) {
      const int m = 64 + w * 2 * p_ + j;
      for (int pol = 0; pol < 2; ++pol) {
        o.lanes[2 * pol][j] = static_cast<int>(result[pol][m].re);
        o.lanes[2 * pol + 1][j] = static_cast<int>(result[pol][m].im);
      }
    }
    out_.emplace_back(t_ * b + w + lat_, o);
  }
}

CdcOutputs DispersionComp::step(const CdcInputs &in) {
  const int64_t c = cycle_;
  for (int pol = 0; pol < 2; ++pol)
    for (int j = 0; j < 2 * p_; ++j) samples_[pol].push_back({in.fe[2 * pol][j], in.fe[2 * pol + 1][j]});
  word_valid_.push_back(in.fe_valid);

  // bank tag of the block being fed, then the write and the swap at the block boundary
  const int64_t phase = ((c - k_) % t_ + t_) % t_;
  const int64_t fed = (c - k_ - phase) / t_;
  if (c >= k_ && phase == 0) {
    block_bank_.push_back(active_);
    block_loaded_.push_back(bank_loaded_);
  }
  (void)fed;
  CdcOutputs result;
  result.active_bank = active_;
  if (in.wr_en) {
    banks_[1 - active_][in.wr_addr & 0xff] = {in.wr_re, in.wr_im};
    written_[1 - active_][in.wr_addr & 0xff] = true;
  }
  if (in.swap_req) pending_ = true;
  if (phase == t_ - 1 && pending_) {
    active_ = 1 - active_;
    pending_ = false;
    bank_loaded_ = true;
  }

  // block b has all its samples once word Tb + floor(191 / 2P) is in and its feed is done
  const int64_t b = (c - k_ - (t_ - 1)) / t_;
  if (c >= k_ + t_ - 1 && (c - k_ - (t_ - 1)) % t_ == 0 && b >= 0 && b < static_cast<int64_t>(block_bank_.size()))
    transform(b, block_bank_[static_cast<size_t>(b)], block_loaded_[static_cast<size_t>(b)]);

  while (!out_.empty() && out_.front().first <= c) {
    if (out_.front().first == c) {
      const int active = result.active_bank;
      result = out_.front().second;
      result.active_bank = active;
    }
    out_.pop_front();
  }
  ++cycle_;
  return result;
}

}  // namespace sbr::model
