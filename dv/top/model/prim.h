#pragma once
#include <algorithm>
#include <cmath>
#include <cstdint>

namespace sbr::model {

// shared primitives: round half up, symmetric saturation, complex multiply, sine table
inline int64_t rnd(int64_t v, int sh) { return sh > 0 ? (v + (int64_t{1} << (sh - 1))) >> sh : v; }

inline int64_t sat_sym(int64_t v, int width) {
  const int64_t lim = (int64_t{1} << (width - 1)) - 1;
  return std::min(std::max(v, -lim), lim);
}

struct Cplx {
  int64_t re = 0;
  int64_t im = 0;
};

inline Cplx cmul(Cplx a, Cplx b, int shift, int width) {
  return {sat_sym(rnd(a.re * b.re - a.im * b.im, shift), width), sat_sym(rnd(a.re * b.im + a.im * b.re, shift), width)};
}

// 12-bit cosine and sine of amplitude 2047 at (phase[15:6] + 0.5) * 2 pi / 1024
inline Cplx sincos(uint32_t phase16) {
  const int k = static_cast<int>((phase16 & 0xffff) >> 6);
  const double a = (k + 0.5) * 2.0 * M_PI / 1024.0;
  return {static_cast<int64_t>(std::lround(2047.0 * std::cos(a))), static_cast<int64_t>(std::lround(2047.0 * std::sin(a)))};
}

}  // namespace sbr::model
