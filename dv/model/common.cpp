#include "common.h"

#include <cmath>

namespace sbr_model {

Cplx cmul(Cplx a, Cplx b, int shift, int out_width) {
  Cplx r;
  r.re = sat_sym(rnd(a.re * b.re - a.im * b.im, shift), out_width);
  r.im = sat_sym(rnd(a.re * b.im + a.im * b.re, shift), out_width);
  return r;
}

int quarter_sine(int i) {
  static std::array<int, 256> table = [] {
    std::array<int, 256> t{};
    for (int k = 0; k < 256; k++) t[k] = static_cast<int>(std::lround(2047.0 * std::sin(2.0 * M_PI * (k + 0.5) / 1024.0)));
    return t;
  }();
  return table[i & 255];
}

static int table_sine(int idx) {
  idx &= 1023;
  int q = idx >> 8;
  int r = idx & 255;
  switch (q) {
    case 0: return quarter_sine(r);
    case 1: return quarter_sine(255 - r);
    case 2: return -quarter_sine(r);
    default: return -quarter_sine(255 - r);
  }
}

SinCos sincos16(uint32_t phase) {
  int idx = (phase >> 6) & 1023;
  return SinCos{table_sine(idx + 256), table_sine(idx)};
}

uint8_t crc8(uint16_t f) {
  uint8_t crc = 0;
  for (int b = 15; b >= 0; b--) {
    int in = (f >> b) & 1;
    int top = (crc >> 7) & 1;
    crc = static_cast<uint8_t>(crc << 1);
    if (in ^ top) crc ^= 0x07;
  }
  return crc;
}

uint32_t frame_codeword(uint16_t f) {
  uint32_t c = 0;
  uint8_t crc = crc8(f);
  for (int k = 0; k < 16; k++) c |= uint32_t((f >> (15 - k)) & 1) << k;
  for (int k = 0; k < 8; k++) c |= uint32_t((crc >> (7 - k)) & 1) << (16 + k);
  return c;
}

std::vector<int> lfsr_outputs(uint16_t seed, int count) {
  std::vector<int> out;
  uint32_t s = seed & 0x7fff;
  for (int i = 0; i < count; i++) {
    int b = ((s >> 14) ^ (s >> 13)) & 1;
    s = ((s << 1) | b) & 0x7fff;
    out.push_back(b);
  }
  return out;
}

static std::vector<std::array<int, 2>> pairs(uint16_t seed, int symbols) {
  std::vector<int> bits = lfsr_outputs(seed, 2 * symbols);
  std::vector<std::array<int, 2>> out(symbols);
  for (int n = 0; n < symbols; n++) out[n] = {bits[2 * n], bits[2 * n + 1]};
  return out;
}

const std::vector<std::array<int, 2>> &training_bits(int pol) {
  static const std::vector<std::array<int, 2>> x = pairs(0x6B35, 64);
  static const std::vector<std::array<int, 2>> y = pairs(0x1D2C, 64);
  return pol ? y : x;
}

const std::vector<std::array<int, 2>> &pilot_bits(int pol) {
  static const std::vector<std::array<int, 2>> x = pairs(0x1234, 126);
  static const std::vector<std::array<int, 2>> y = pairs(0x4321, 126);
  return pol ? y : x;
}

TapSet spike_taps(int ntaps) {
  TapSet t(ntaps);
  for (auto &a : t)
    for (auto &c : a) c = Cplx{0, 0};
  int c = (ntaps - 1) / 2;
  t[c][0].re = spike_tap(ntaps);
  t[c][3].re = spike_tap(ntaps);
  return t;
}

int spike_tap(int ntaps) { return ntaps > 15 ? 511 : 256; }

bool tap_active(int t, int ntaps, int n) {
  if (n >= ntaps) return true;
  int c = (ntaps - 1) / 2;
  int d = t - c;
  if (d < 0) d = -d;
  return d <= n / 2;
}

std::vector<uint32_t> pack_taps(const TapSet &taps) {
  int ntaps = static_cast<int>(taps.size());
  int bits = 4 * ntaps * 2 * 10;
  std::vector<uint32_t> v((bits + 31) / 32, 0);
  auto put = [&](int pos, i64 val) {
    for (int b = 0; b < 10; b++)
      if ((val >> b) & 1) v[(pos + b) / 32] |= 1u << ((pos + b) % 32);
  };
  for (int f = 0; f < 4; f++)
    for (int t = 0; t < ntaps; t++) {
      put(10 * (2 * (f * ntaps + t)), taps[t][f].re);
      put(10 * (2 * (f * ntaps + t) + 1), taps[t][f].im);
    }
  return v;
}

std::array<std::vector<int>, 4> SampleWindow::take(const TrBeat &beat) {
  std::array<std::vector<int>, 4> win;
  int h = ntaps_ - 2;
  for (int l = 0; l < 4; l++) {
    win[l] = hist_[l];
    win[l].insert(win[l].end(), beat.lane[l].begin(), beat.lane[l].end());
    hist_[l].assign(win[l].begin() + 2 * w_, win[l].begin() + 2 * w_ + h);
  }
  return win;
}

}  // namespace sbr_model
