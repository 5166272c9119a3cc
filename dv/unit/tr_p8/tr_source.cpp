#include <cmath>
#include <cstdint>
#include <vector>

namespace {

typedef int64_t i64;

struct Source {
  double eps, t0, amp, noise;
  bool adc8;
  uint64_t seed;
  std::vector<double> pulse;  // rrc on a fine grid
  int os, span;
  uint64_t noise_state;

  static uint64_t mix(uint64_t z) {
    z += 0x9e3779b97f4a7c15ULL;
    z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ULL;
    z = (z ^ (z >> 27)) * 0x94d049bb133111ebULL;
    return z ^ (z >> 31);
  }

  double rrc(double tt) const {
    const double b = 0.2;
    if (std::fabs(tt) < 1e-9) return 1 - b + 4 * b / M_PI;
    if (std::fabs(std::fabs(4 * b * tt) - 1) < 1e-9)
      return b / std::sqrt(2.0) *
             ((1 + 2 / M_PI) * std::sin(M_PI / (4 * b)) + (1 - 2 / M_PI) * std::cos(M_PI / (4 * b)));
    return (std::sin(M_PI * tt * (1 - b)) + 4 * b * tt * std::cos(M_PI * tt * (1 + b))) /
           (M_PI * tt * (1 - 16 * b * b * tt * tt));
  }

  void init(double ppm, double start, int sd, double a, double nz) {
    eps = ppm * 1e-6;
    t0 = start;
    seed = (uint64_t)sd;
    amp = a;
    noise = nz;
    adc8 = false;
    os = 256;
    span = 12;
    pulse.resize((size_t)(2 * span * os + 2));
    for (size_t i = 0; i < pulse.size(); i++) pulse[i] = rrc((double)i / os - span);
    noise_state = seed * 7919;
  }

  int symbol(i64 k, int comp) const {
    return (mix(seed * 1000003ULL + (uint64_t)k * 4 + (uint64_t)comp) >> 40) & 1 ? 1 : -1;
  }

  double gauss() {
    double u1 = ((mix(noise_state++) >> 11) + 1.0) / 9007199254740993.0;
    double u2 = (mix(noise_state++) >> 11) / 9007199254740992.0;
    return std::sqrt(-2 * std::log(u1)) * std::cos(2 * M_PI * u2);
  }

  // sample n of lane comp (0 xi, 1 xq, 2 yi, 3 yq)
  int value(i64 n, int comp) {
    double tt = t0 + n * 0.5 * (1 + eps);
    i64 k0 = (i64)std::floor(tt);
    double acc = 0;
    for (i64 k = k0 - span + 1; k <= k0 + span; k++) {
      double d = (tt - k + span) * os;
      int i = (int)d;
      double fr = d - i;
      if (i < 0 || i + 1 >= (int)pulse.size()) continue;
      double g = pulse[(size_t)i] * (1 - fr) + pulse[(size_t)i + 1] * fr;
      acc += symbol(k, comp) * g;
    }
    double v = acc * amp + noise * gauss();
    if (adc8) {
      // 8-bit codes, read as four times the code
      long code = std::lround(v / 4);
      code = code > 127 ? 127 : (code < -128 ? -128 : code);
      return (int)(4 * code);
    }
    long r = std::lround(v);
    if (r > 511) r = 511;
    if (r < -512) r = -512;
    return (int)r;
  }
};

Source source;

}  // namespace

extern "C" {

void tr_source_init(double ppm, double start, int seed, double amp, double noise) {
  source.init(ppm, start, seed, amp, noise);
}

// es/n0 per polarization, lane rms of 32 adc codes, 8-bit quantization
void tr_source_init_snr(double ppm, double start, int seed, double esn0_db) {
  double r = std::pow(10.0, esn0_db / 10.0);
  double amp = 128.0 / std::sqrt(1.0 + 2.0 / r);
  source.init(ppm, start, seed, amp, amp * std::sqrt(2.0 / r));
  source.adc8 = true;
}

int tr_source_sample(long long n, int comp) { return source.value(n, comp); }

}  // extern "C"
