#include <cmath>

#include "../channel.h"
#include "check.h"

using namespace sbr;

int main() {
  Checker c("channel_dgd");
  const double dgd_ps = 10.0;

  // same band-limited signal on both axes, then the cross-spectrum phase slope gives the delay
  Prng rng(9);
  const int n = 16384;
  std::vector<cplx> sym(n / 2);
  for (auto &v : sym) v = map_qpsk(rng.bit(), rng.bit());
  TwoPol in{sym, sym};
  const auto taps = rrc_taps(0.2, 64);
  TwoPol s = shape_pulses(in, taps);
  apply_dispersion_dgd(s, 0.0, dgd_ps, identity_jones());

  std::vector<cplx> fx(s.x), fy(s.y);
  fft(fx, false);
  fft(fy, false);
  double num = 0.0, den = 0.0;
  for (int k = 1; k < n / 8; ++k) {
    const double f = k * kSampleRate / n;
    const double phase = std::arg(fy[k] * std::conj(fx[k]));
    num += phase * f;
    den += f * f;
  }
  const double slope = num / den;  // rad per hz
  const double tau = slope / (2.0 * M_PI);
  c.near(tau * 1e12, dgd_ps, 0.05, "delay between principal states in ps");

  // unitary in general axes: power conserved
  Prng axes(2);
  TwoPol t = shape_pulses(in, taps);
  double before = 0.0, after = 0.0;
  for (int i = 0; i < n; ++i) before += std::norm(t.x[i]) + std::norm(t.y[i]);
  apply_dispersion_dgd(t, 0.0, 30.0, random_unitary(axes));
  for (int i = 0; i < n; ++i) after += std::norm(t.x[i]) + std::norm(t.y[i]);
  c.near(after / before, 1.0, 1e-3, "power");
  return c.finish();
}
