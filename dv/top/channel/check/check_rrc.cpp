#include <cmath>

#include "../channel.h"
#include "check.h"

using namespace sbr;

int main() {
  Checker c("channel_rrc");
  const auto taps = rrc_taps(0.2, 64);
  c.expect(taps.size() == 257, "tap count");
  double energy = 0.0;
  for (double t : taps) energy += t * t;
  c.near(energy, 1.0, 1e-12, "tap energy");

  // raised cosine after the matched filter: no isi at symbol instants
  Prng rng(3);
  const int n = 4000;
  TwoPol sym;
  sym.x.resize(n);
  sym.y.resize(n);
  for (int i = 0; i < n; ++i) {
    sym.x[i] = map_qam16(rng.bit(), rng.bit(), rng.bit(), rng.bit());
    sym.y[i] = map_qpsk(rng.bit(), rng.bit());
  }
  const auto rx = matched_filter(shape_pulses(sym, taps), taps);
  double err = 0.0, ref = 0.0;
  for (int i = 200; i < n - 200; ++i) {
    err += std::norm(rx.x[2 * i] - sym.x[i]) + std::norm(rx.y[2 * i] - sym.y[i]);
    ref += std::norm(sym.x[i]) + std::norm(sym.y[i]);
  }
  const double isi_db = 10.0 * std::log10(err / ref);
  c.expect(isi_db < -45.0, "residual isi " + std::to_string(isi_db) + " dB");

  // spectrum occupies +-0.6 Rs: power past 0.65 Rs is negligible
  const auto tx = shape_pulses(sym, taps);
  std::vector<cplx> spec(8192, 0.0);
  for (int i = 0; i < 8192; ++i) spec[i] = tx.x[i];
  fft(spec, false);
  double inband = 0.0, outband = 0.0;
  for (int k = 0; k < 8192; ++k) {
    const double f = (k < 4096 ? k : k - 8192) / 8192.0 * 2.0;  // in units of Rs
    (std::fabs(f) > 0.65 ? outband : inband) += std::norm(spec[k]);
  }
  c.expect(10.0 * std::log10(outband / inband) < -40.0, "out-of-band power");
  return c.finish();
}
