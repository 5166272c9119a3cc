#include <cmath>

#include "../channel.h"
#include "check.h"

using namespace sbr;

int main() {
  Checker c("channel_sop");
  Prng rng(11);
  for (int trial = 0; trial < 100; ++trial) {
    const Jones u = random_unitary(rng);
    const cplx a = std::conj(u[0]) * u[0] + std::conj(u[2]) * u[2];
    const cplx b = std::conj(u[0]) * u[1] + std::conj(u[2]) * u[3];
    c.expect(std::abs(a - 1.0) < 1e-12 && std::abs(b) < 1e-12, "random matrix is unitary");
  }

  // rotation angle grows at the programmed rate
  const double rate = 50e3;
  const size_t n = 1 << 20;
  TwoPol s;
  s.x.assign(n, cplx(1.0, 0.0));
  s.y.assign(n, cplx(0.0, 0.0));
  apply_sop(s, rate, identity_jones());
  const size_t probe = n - 1;
  const double angle = std::atan2(s.y[probe].real(), s.x[probe].real());
  c.near(angle, rate * probe / kSampleRate, 1e-9, "angle after 2^20 samples");
  double power = 0.0;
  for (size_t i = 0; i < n; i += 997) power = std::max(power, std::fabs(std::norm(s.x[i]) + std::norm(s.y[i]) - 1.0));
  c.expect(power < 1e-12, "power conserved");

  // fixed start matrix is applied ahead of the rotation
  const Jones u = random_unitary(rng);
  TwoPol t;
  t.x.assign(4, cplx(0.3, 0.1));
  t.y.assign(4, cplx(-0.2, 0.5));
  apply_sop(t, 0.0, u);
  const cplx ex = u[0] * cplx(0.3, 0.1) + u[1] * cplx(-0.2, 0.5);
  c.expect(std::abs(t.x[3] - ex) < 1e-12, "start matrix");
  return c.finish();
}
