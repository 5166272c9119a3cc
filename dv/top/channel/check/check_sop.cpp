#include <cmath>
#include <cstdlib>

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

  // the fixed matrix [[cos t e^(j a), -sin t e^(-j b)], [sin t e^(j b), cos t e^(-j a)]] is unitary
  // with determinant 1, equals the former rotation for a = 0, and for t = 0 sets Y 2a behind X
  const double settings[2][3] = {{0.785398, 3.075, 3.057}, {2.333, -1.1, 0.4}};  // t, a, b
  for (const auto &v : settings) {
    const Jones m = rotation_jones(v[0], v[2], v[1]);
    const cplx gram = std::conj(m[0]) * m[1] + std::conj(m[2]) * m[3];
    const cplx det = m[0] * m[3] - m[1] * m[2];
    c.expect(std::abs(std::norm(m[0]) + std::norm(m[2]) - 1.0) < 1e-12 && std::abs(gram) < 1e-12 &&
                 std::abs(det - 1.0) < 1e-12,
             "fixed matrix is unitary with determinant 1");
    c.expect(std::abs(m[1] + std::sin(v[0]) * std::polar(1.0, -v[2])) < 1e-12 &&
                 std::abs(m[0] - std::cos(v[0]) * std::polar(1.0, v[1])) < 1e-12,
             "fixed matrix entries");
  }
  const Jones plain = rotation_jones(0.4, 0.9);
  const Jones zero_a = rotation_jones(0.4, 0.9, 0.0);
  for (int k = 0; k < 4; ++k) c.expect(plain[k] == zero_a[k], "rotation without a diagonal phase unchanged");
  const double half = M_PI / 8.0;
  const Jones diag = rotation_jones(0.0, 1.7, half);
  TwoPol d;
  d.x.assign(1, cplx(0.6, -0.2));
  d.y.assign(1, cplx(0.6, -0.2));
  apply_sop(d, 0.0, diag);
  c.near(std::arg(d.x[0] * std::conj(d.y[0])), 2.0 * half, 1e-12, "Y phase behind X for t = 0");
  c.expect(std::abs(d.x[0]) > 0.632 && std::abs(d.y[0]) > 0.632, "no power exchanged for t = 0");

  // a transient of a quarter turn exchanges the lanes from its sample on (x takes -y, y takes x),
  // within one code for the rounding of the other gain
  ChannelConfig cfg;
  cfg.seed = 4;
  cfg.rms_codes = 16.0;
  const ChannelOutput ref = Channel(cfg).run(4096);
  cfg.sop_jump_symbol = 1000;
  cfg.sop_jump_rad = M_PI / 2.0;
  const ChannelOutput out = Channel(cfg).run(4096);
  bool ahead = true, after = true;
  for (size_t k = 0; k < ref.lanes[0].size(); ++k) {
    for (int lane = 0; lane < 4; ++lane) {
      const int turned = lane < 2 ? -ref.lanes[lane + 2][k] : ref.lanes[lane - 2][k];
      if (k < 2000) ahead = ahead && std::abs(out.lanes[lane][k] - ref.lanes[lane][k]) <= 1;
      else after = after && std::abs(out.lanes[lane][k] - turned) <= 1;
    }
  }
  c.expect(ahead, "lanes changed ahead of the transient");
  c.expect(after, "lanes after the transient are not the reference turned by a quarter");
  return c.finish();
}
