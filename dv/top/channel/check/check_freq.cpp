#include <cmath>

#include "../channel.h"
#include "check.h"

using namespace sbr;

int main() {
  Checker c("channel_freq");
  for (double f : {2e9, -2.5e9, 1e6}) {
    const size_t n = 1 << 18;
    TwoPol s;
    s.x.assign(n, cplx(1.0, 0.0));
    s.y.assign(n, cplx(1.0, 0.0));
    Prng rng(1);
    apply_carrier(s, f, 0.0, rng);
    double sum = 0.0;
    for (size_t i = 1; i < n; ++i) sum += std::arg(s.x[i] * std::conj(s.x[i - 1]));
    const double measured = sum / (n - 1) * kSampleRate / (2.0 * M_PI);
    c.near(measured, f, 1.0, "frequency in Hz");
    const double phase_end = std::arg(s.y[n - 1]);
    const double expected = std::remainder(2.0 * M_PI * f * (n - 1) / kSampleRate, 2.0 * M_PI);
    c.near(std::remainder(phase_end - expected, 2.0 * M_PI), 0.0, 1e-6, "phase after 2^18 samples");
  }

  // a fixed carrier phase turns both polarizations, after the frequency offset
  ChannelConfig cfg;
  cfg.seed = 3;
  cfg.rms_codes = 20.0;
  const auto ref = Channel(cfg).run(2048);
  cfg.carrier_phase = 0.882;
  const auto turned = Channel(cfg).run(2048);
  cplx cross_x = 0.0, cross_y = 0.0;
  for (size_t i = 0; i < ref.lanes[0].size(); ++i) {
    cross_x += cplx(turned.lanes[0][i], turned.lanes[1][i]) * std::conj(cplx(ref.lanes[0][i], ref.lanes[1][i]));
    cross_y += cplx(turned.lanes[2][i], turned.lanes[3][i]) * std::conj(cplx(ref.lanes[2][i], ref.lanes[3][i]));
  }
  c.near(std::arg(cross_x), 0.882, 0.01, "carrier phase on X");
  c.near(std::arg(cross_y), 0.882, 0.01, "carrier phase on Y");
  return c.finish();
}
