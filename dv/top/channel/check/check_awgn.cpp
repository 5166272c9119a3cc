#include <cmath>

#include "../channel.h"
#include "check.h"

using namespace sbr;

int main() {
  Checker c("channel_awgn");
  const auto taps = rrc_taps(0.2, 64);
  for (double esn0 : {7.0, 13.0, 17.0}) {
    Prng rng(17), noise(19);
    const int n = 1 << 16;
    TwoPol sym;
    sym.x.resize(n);
    sym.y.resize(n);
    for (int i = 0; i < n; ++i) {
      sym.x[i] = map_qam16(rng.bit(), rng.bit(), rng.bit(), rng.bit());
      sym.y[i] = map_qpsk(rng.bit(), rng.bit());
    }
    TwoPol s = shape_pulses(sym, taps);
    add_awgn(s, esn0, noise);
    const auto rx = matched_filter(s, taps);
    double err[2] = {0.0, 0.0}, ref[2] = {0.0, 0.0};
    for (int i = 200; i < n - 200; ++i) {
      err[0] += std::norm(rx.x[2 * i] - sym.x[i]);
      ref[0] += std::norm(sym.x[i]);
      err[1] += std::norm(rx.y[2 * i] - sym.y[i]);
      ref[1] += std::norm(sym.y[i]);
    }
    c.near(10.0 * std::log10(ref[0] / err[0]), esn0, 0.1, "measured es/n0 x");
    c.near(10.0 * std::log10(ref[1] / err[1]), esn0, 0.1, "measured es/n0 y");
  }

  // a scheduled change: 13 dB for the first half of the symbols, 3 dB for the second
  {
    Prng rng(23), noise(29);
    const int n = 1 << 16;
    TwoPol sym;
    sym.x.resize(n);
    sym.y.resize(n);
    for (int i = 0; i < n; ++i) {
      sym.x[i] = map_qpsk(rng.bit(), rng.bit());
      sym.y[i] = map_qpsk(rng.bit(), rng.bit());
    }
    TwoPol s = shape_pulses(sym, taps);
    add_awgn_schedule(s, 13.0, {{static_cast<size_t>(n), 3.0}}, noise);
    const auto rx = matched_filter(s, taps);
    double err[2] = {0.0, 0.0}, ref[2] = {0.0, 0.0};
    for (int i = 200; i < n - 200; ++i) {
      if (std::abs(i - n / 2) < 200) continue;
      const int half = i < n / 2 ? 0 : 1;
      err[half] += std::norm(rx.x[2 * i] - sym.x[i]) + std::norm(rx.y[2 * i] - sym.y[i]);
      ref[half] += std::norm(sym.x[i]) + std::norm(sym.y[i]);
    }
    c.near(10.0 * std::log10(ref[0] / err[0]), 13.0, 0.1, "measured es/n0 before the scheduled change");
    c.near(10.0 * std::log10(ref[1] / err[1]), 3.0, 0.1, "measured es/n0 after the scheduled change");
  }
  return c.finish();
}
