#include <cmath>
#include <complex>
#include <cstdint>
#include <random>
#include <vector>

namespace {

const int kPoints = 256;
const int kPeriod = 4096;
const double kPi = 3.14159265358979323846;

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

int cdc_dispersed(int pol, int n, int imag) {
  n %= kPeriod;
  return imag ? dis_im[pol][n] : dis_re[pol][n];
}

double cdc_reference(int pol, int n, int imag) {
  n %= kPeriod;
  return imag ? ref_im[pol][n] : ref_re[pol][n];
}

}  // extern "C"
