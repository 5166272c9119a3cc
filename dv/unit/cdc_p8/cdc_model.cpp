#include <cmath>
#include <complex>
#include <cstdint>
#include <random>
#include <vector>

namespace {

const int kPoints = 256;
const int kDataBits = 18;
const int kFrac = 6;
const int kOutBits = 10;
const int kPeriod = 4096;
const double kPi = 3.14159265358979323846;

int64_t rnd(int64_t v, int sh) { return (v + (int64_t(1) << (sh - 1))) >> sh; }

int64_t sat(int64_t v, int w) {
  const int64_t m = (int64_t(1) << (w - 1)) - 1;
  return v > m ? m : (v < -m ? -m : v);
}

int bitrev8(int n) {
  int r = 0;
  for (int b = 0; b < 8; ++b)
    if (n & (1 << b)) r |= 1 << (7 - b);
  return r;
}

struct Twiddles {
  int c[kPoints];
  int s[kPoints];
  Twiddles() {
    for (int e = 0; e < kPoints; ++e) {
      c[e] = static_cast<int>(std::lround(16384.0 * std::cos(2.0 * kPi * e / kPoints)));
      s[e] = static_cast<int>(std::lround(16384.0 * std::sin(2.0 * kPi * e / kPoints)));
    }
  }
};

const Twiddles& twiddles() {
  static Twiddles table;
  return table;
}

void butterflies(int64_t* ar, int64_t* ai, int64_t* ur, int64_t* ui, int d) {
  for (int p = 0; p < kPoints; ++p) {
    if (p & d) continue;
    ur[p] = ar[p] + ar[p + d];
    ui[p] = ai[p] + ai[p + d];
    ur[p + d] = ar[p] - ar[p + d];
    ui[p + d] = ai[p] - ai[p + d];
  }
}

int bit_of(int n, int b) { return (n >> b) & 1; }

// twiddle exponent after forward stage s at position n
int forward_exponent(int s, int n) {
  switch (s) {
    case 0: return 64 * bit_of(n, 7) * bit_of(n, 6);
    case 1: return 32 * bit_of(n, 5) * (bit_of(n, 7) + 2 * bit_of(n, 6));
    case 2: return ((bit_of(n, 7) + 2 * bit_of(n, 6) + 4 * bit_of(n, 5)) * (n % 32)) % 256;
    case 3: return 64 * bit_of(n, 4) * bit_of(n, 3);
    case 4: return 32 * bit_of(n, 2) * (bit_of(n, 4) + 2 * bit_of(n, 3));
    case 5: return ((bit_of(n, 4) + 2 * bit_of(n, 3) + 4 * bit_of(n, 2)) * (n % 4) * 8) % 256;
    case 6: return 64 * bit_of(n, 1) * bit_of(n, 0);
    default: return 0;
  }
}

// twiddle exponent after inverse stage s (0 to 6) at position q
int inverse_exponent(int s, int q) {
  switch (s) {
    case 0: return 64 * bit_of(q, 1) * bit_of(q, 0);
    case 1: return ((4 * bit_of(q, 2) + 2 * bit_of(q, 3) + bit_of(q, 4)) * (q % 4) * 8) % 256;
    case 2: return 32 * bit_of(q, 2) * (bit_of(q, 4) + 2 * bit_of(q, 3));
    case 3: return 64 * bit_of(q, 4) * bit_of(q, 3);
    case 4: return ((4 * bit_of(q, 5) + 2 * bit_of(q, 6) + bit_of(q, 7)) * (q % 32)) % 256;
    case 5: return 32 * bit_of(q, 5) * (bit_of(q, 7) + 2 * bit_of(q, 6));
    case 6: return 64 * bit_of(q, 7) * bit_of(q, 6);
    default: return 0;
  }
}

void rotate(int64_t ur, int64_t ui, int64_t wr, int64_t wi, int sh, int w, int64_t& yr, int64_t& yi) {
  yr = sat(rnd(ur * wr - ui * wi, sh), w);
  yi = sat(rnd(ur * wi + ui * wr, sh), w);
}

using cvec = std::vector<std::complex<double>>;

void fft(cvec& a, int sign) {
  const int n = static_cast<int>(a.size());
  for (int i = 1, j = 0; i < n; ++i) {
    int bit = n >> 1;
    for (; j & bit; bit >>= 1) j ^= bit;
    j |= bit;
    if (i < j) std::swap(a[i], a[j]);
  }
  for (int len = 2; len <= n; len <<= 1) {
    const double ang = sign * 2.0 * kPi / len;
    for (int i = 0; i < n; i += len)
      for (int k = 0; k < len / 2; ++k) {
        const std::complex<double> w = std::polar(1.0, ang * k);
        const std::complex<double> b = a[i + k + len / 2] * w;
        a[i + k + len / 2] = a[i + k] - b;
        a[i + k] += b;
      }
  }
}

double ref_re[2][kPeriod], ref_im[2][kPeriod];
int dis_re[2][kPeriod], dis_im[2][kPeriod];

int clip10(double v) {
  long r = std::lround(v);
  return static_cast<int>(r > 511 ? 511 : (r < -512 ? -512 : r));
}

}  // namespace

extern "C" {

// fixed-point path of one block: x[n] input samples, q[k] bank coefficients, y[n] results
void cdc_model_block(const int* xr, const int* xi, const int* qr, const int* qi, int* yr, int* yi) {
  const Twiddles& tw = twiddles();
  int64_t ar[kPoints], ai[kPoints], ur[kPoints], ui[kPoints];
  for (int n = 0; n < kPoints; ++n) {
    ar[n] = int64_t(xr[n]) * (1 << kFrac);
    ai[n] = int64_t(xi[n]) * (1 << kFrac);
  }
  for (int s = 0; s < 8; ++s) {
    const int d = 1 << (7 - s);
    butterflies(ar, ai, ur, ui, d);
    for (int n = 0; n < kPoints; ++n) {
      const int e = forward_exponent(s, n);
      rotate(ur[n], ui[n], tw.c[e], -tw.s[e], 15, kDataBits, ar[n], ai[n]);
    }
  }
  for (int n = 0; n < kPoints; ++n) {
    const int k = bitrev8(n);
    rotate(ar[n], ai[n], qr[k], qi[k], 11, kDataBits, ur[n], ui[n]);
  }
  for (int n = 0; n < kPoints; ++n) {
    ar[n] = ur[n];
    ai[n] = ui[n];
  }
  for (int s = 0; s < 8; ++s) {
    const int d = 1 << s;
    butterflies(ar, ai, ur, ui, d);
    for (int q = 0; q < kPoints; ++q) {
      if (s <= 6) {
        const int e = inverse_exponent(s, q);
        rotate(ur[q], ui[q], tw.c[e], tw.s[e], 14, kDataBits, ar[q], ai[q]);
      } else {
        rotate(ur[q], ui[q], 16384, 0, 14 + kFrac, kOutBits, ar[q], ai[q]);
      }
    }
  }
  for (int n = 0; n < kPoints; ++n) {
    yr[n] = static_cast<int>(ar[n]);
    yi[n] = static_cast<int>(ai[n]);
  }
}

// float reference of the same filter (q/2048 per bin); adds the power of the kept results and
// of their difference to y into sig and err
void cdc_ideal_block(const int* xr, const int* xi, const int* qr, const int* qi, const int* yr,
                     const int* yi, double* sig, double* err) {
  cvec a(kPoints);
  for (int n = 0; n < kPoints; ++n) a[n] = {double(xr[n]), double(xi[n])};
  fft(a, -1);
  for (int k = 0; k < kPoints; ++k) a[k] *= std::complex<double>(qr[k], qi[k]) / (2048.0 * kPoints);
  fft(a, 1);
  for (int m = 64; m < 192; ++m) {
    *sig += std::norm(a[m]);
    *err += std::norm(a[m] - std::complex<double>(yr[m], yi[m]));
  }
}

// band-limited periodic test signal with rms 100 per component and its copy through a fibre
// of dispersion d_ps_nm; returns the SNR of the dispersed copy against the original in dB
double cdc_make_signal(double d_ps_nm, int seed) {
  const double lambda = 1550.0e-9, light = 299792458.0, fs = 61.44e9;
  std::mt19937 gen(seed);
  std::uniform_real_distribution<double> uni(-1.0, 1.0);
  double sig = 0.0, err = 0.0;
  for (int pol = 0; pol < 2; ++pol) {
    cvec x(kPeriod), d(kPeriod);
    for (int k = 0; k < kPeriod; ++k) {
      const int kk = k < kPeriod / 2 ? k : k - kPeriod;
      if (std::abs(kk) < kPeriod * 3 / 10) x[k] = {uni(gen), uni(gen)};
      const double f = kk * fs / kPeriod;
      const double phase = -kPi * lambda * lambda * (d_ps_nm * 1.0e-3) * f * f / light;
      d[k] = x[k] * std::polar(1.0, phase);
    }
    fft(x, 1);
    fft(d, 1);
    double power = 0.0;
    for (const auto& v : x) power += std::norm(v);
    const double scale = 100.0 / std::sqrt(power / (2.0 * kPeriod));
    for (int n = 0; n < kPeriod; ++n) {
      ref_re[pol][n] = x[n].real() * scale;
      ref_im[pol][n] = x[n].imag() * scale;
      dis_re[pol][n] = clip10(d[n].real() * scale);
      dis_im[pol][n] = clip10(d[n].imag() * scale);
      sig += ref_re[pol][n] * ref_re[pol][n] + ref_im[pol][n] * ref_im[pol][n];
      err += std::pow(dis_re[pol][n] - ref_re[pol][n], 2) + std::pow(dis_im[pol][n] - ref_im[pol][n], 2);
    }
  }
  return 10.0 * std::log10(sig / err);
}

// coefficients that the dispersion coefficient generator writes for setting d (ps/nm), with
// the phase law k'^2 inside the band edge of 88 bins and its tangent outside
void cdc_generator_bank(int d, int* re, int* im) {
  const int64_t cq = 64964331, edge = 88;
  const int64_t prod = int64_t(d) * cq + 32768;
  const int64_t g = prod >= 0 ? prod / 65536 : -((-prod + 65535) / 65536);
  for (int kp = -128; kp < 128; ++kp) {
    const int64_t a = kp < 0 ? -kp : kp;
    const int64_t law = a <= edge ? a * a : 2 * edge * a - edge * edge;
    const uint32_t phi = static_cast<uint32_t>(static_cast<uint64_t>(g * law));
    const double angle = ((phi >> 22) + 0.5) * 2.0 * kPi / 1024.0;
    re[kp & 255] = static_cast<int>(std::lround(2047.0 * std::cos(angle)));
    im[kp & 255] = static_cast<int>(std::lround(2047.0 * std::sin(angle)));
  }
}

int cdc_dispersed(int pol, int n, int imag) {
  n %= kPeriod;
  return imag ? dis_im[pol][n] : dis_re[pol][n];
}

double cdc_reference(int pol, int n, int imag) {
  n %= kPeriod;
  return imag ? ref_im[pol][n] : ref_re[pol][n];
}

}  // extern "C"
