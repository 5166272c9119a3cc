#include <cmath>

#include "../channel.h"
#include "check.h"

using namespace sbr;

static double centroid(const std::vector<cplx> &v) {
  double num = 0.0, den = 0.0;
  for (size_t i = 0; i < v.size(); ++i) {
    num += static_cast<double>(i) * std::norm(v[i]);
    den += std::norm(v[i]);
  }
  return num / den;
}

int main() {
  Checker c("channel_cd");

  // reversible: +D then -D
  Prng rng(7);
  const int n = 16384;
  TwoPol s;
  s.x.resize(n);
  s.y.resize(n);
  for (int i = 0; i < n; ++i) {
    s.x[i] = cplx(rng.normal(), rng.normal());
    s.y[i] = cplx(rng.normal(), rng.normal());
  }
  TwoPol t = s;
  apply_dispersion_dgd(t, 5000.0, 0.0, identity_jones());
  double diff = 0.0;
  for (int i = 0; i < n; ++i) diff += std::norm(t.x[i] - s.x[i]);
  c.expect(diff > 0.1 * n, "dispersion changes the signal");
  TwoPol pad;
  pad.x.assign(3 * n, 0.0);
  pad.y.assign(3 * n, 0.0);
  std::copy(s.x.begin(), s.x.end(), pad.x.begin() + n);
  std::copy(s.y.begin(), s.y.end(), pad.y.begin() + n);
  apply_dispersion_dgd(pad, 5000.0, 0.0, identity_jones());
  apply_dispersion_dgd(pad, -5000.0, 0.0, identity_jones());
  double err = 0.0, ref = 0.0;
  for (int i = 0; i < n; ++i) {
    err += std::norm(pad.x[n + i] - s.x[i]) + std::norm(pad.y[n + i] - s.y[i]);
    ref += std::norm(s.x[i]) + std::norm(s.y[i]);
  }
  c.expect(10.0 * std::log10(err / ref) < -100.0, "+D then -D restores the signal");

  // group delay of narrow pulses at two carriers: tau(f) = lambda^2 D f / c
  const double d_ps_nm = 1000.0;
  const double f1 = -10e9, f2 = 10e9;
  double delay[2];
  const double freqs[2] = {f1, f2};
  for (int k = 0; k < 2; ++k) {
    TwoPol p;
    p.x.assign(8192, 0.0);
    p.y.assign(8192, 0.0);
    for (int i = 0; i < 8192; ++i) {
      const double u = (i - 4096) / 200.0;
      p.x[i] = std::exp(-0.5 * u * u) * std::polar(1.0, 2.0 * M_PI * freqs[k] * i / kSampleRate);
    }
    apply_dispersion_dgd(p, d_ps_nm, 0.0, identity_jones());
    delay[k] = centroid(p.x) / kSampleRate;
  }
  const double expected = kWavelength * kWavelength * (d_ps_nm * 1e-3) * (f2 - f1) / kLightSpeed;
  c.near(delay[1] - delay[0], expected, 0.01 * expected, "differential group delay over 20 GHz");

  // a schedule matches the fixed dispersion of each segment away from the change
  {
    std::vector<std::pair<size_t, double>> schedule = {{0, -3000.0}, {n / 2, 4000.0}};
    TwoPol stepped = s;
    apply_dispersion_schedule(stepped, schedule);
    TwoPol low = s, high = s;
    apply_dispersion_dgd(low, -3000.0, 0.0, identity_jones());
    apply_dispersion_dgd(high, 4000.0, 0.0, identity_jones());
    double err_low = 0.0, err_high = 0.0, power = 0.0;
    for (int i = 256; i < n / 2 - 256; ++i) {
      err_low += std::norm(stepped.x[i] - low.x[i]) + std::norm(stepped.y[i] - low.y[i]);
      err_high += std::norm(stepped.x[n / 2 + i] - high.x[n / 2 + i]) + std::norm(stepped.y[n / 2 + i] - high.y[n / 2 + i]);
      power += std::norm(low.x[i]) + std::norm(low.y[i]);
    }
    c.expect(10.0 * std::log10(std::max(err_low, err_high) / power) < -40.0,
             "scheduled dispersion differs from the fixed value of its segment");
  }

  // energy conserved
  double e0 = 0.0, e1 = 0.0;
  for (int i = 0; i < n; ++i) {
    e0 += std::norm(s.x[i]);
    e1 += std::norm(t.x[i]);
  }
  c.near(e1 / e0, 1.0, 0.02, "energy");
  return c.finish();
}
