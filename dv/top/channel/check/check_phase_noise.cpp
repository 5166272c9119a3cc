#include <cmath>

#include "../channel.h"
#include "check.h"

using namespace sbr;

int main() {
  Checker c("channel_phase_noise");
  const double linewidth = 200e3;
  const size_t n = 1 << 20;
  TwoPol s;
  s.x.assign(n, cplx(1.0, 0.0));
  s.y.assign(n, cplx(0.0, 1.0));
  Prng rng(13);
  apply_carrier(s, 0.0, linewidth, rng);
  double sum = 0.0, sum2 = 0.0;
  for (size_t i = 1; i < n; ++i) {
    const double d = std::arg(s.x[i] * std::conj(s.x[i - 1]));
    sum += d;
    sum2 += d * d;
  }
  const double var = sum2 / (n - 1) - (sum / (n - 1)) * (sum / (n - 1));
  const double expected = 2.0 * M_PI * linewidth / kSampleRate;
  c.near(var / expected, 1.0, 0.01, "increment variance over 2 pi dnu Ts");
  c.expect(std::abs(s.y[n / 2] - cplx(0.0, 1.0) * s.x[n / 2]) < 1e-12, "common to both polarizations");
  return c.finish();
}
