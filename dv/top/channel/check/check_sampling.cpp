#include <cmath>

#include "../channel.h"
#include "check.h"

using namespace sbr;

int main() {
  Checker c("channel_sampling");

  // sum of tones inside the band, resampled against the closed form
  const double tones[5] = {0.02, -0.11, 0.19, -0.27, 0.33};  // cycles per input sample
  const double amps[5] = {1.0, 0.7, 0.5, 0.8, 0.4};
  const size_t n = 1 << 17;
  std::vector<cplx> in(n);
  for (size_t i = 0; i < n; ++i) {
    cplx v = 0.0;
    for (int k = 0; k < 5; ++k) v += amps[k] * std::polar(1.0, 2.0 * M_PI * tones[k] * i);
    in[i] = v;
  }
  for (double ppm : {200.0, -200.0, 0.0}) {
    const double step = 1.0 + ppm * 1e-6;
    const double first = 100.25;
    const size_t count = n - 400;
    const auto out = resample(in, step, first, count);
    double err = 0.0, ref = 0.0;
    for (size_t m = 100; m < count - 100; ++m) {
      const double u = first + step * m;
      cplx v = 0.0;
      for (int k = 0; k < 5; ++k) v += amps[k] * std::polar(1.0, 2.0 * M_PI * tones[k] * u);
      err += std::norm(out[m] - v);
      ref += std::norm(v);
    }
    const double db = 10.0 * std::log10(err / ref);
    c.expect(db < -60.0, "interpolation error " + std::to_string(db) + " dB at " + std::to_string(ppm) + " ppm");
  }

  // a 200 ppm fast transmitter: adc sample 2m lands 2m * 200e-6 transmitter samples late
  ChannelConfig cfg;
  cfg.sampling_on = true;
  cfg.ppm = 200.0;
  cfg.rms_codes = 30.0;
  Channel ch(cfg);
  const size_t sym = 40000;
  const auto out = ch.run(sym);
  c.expect(out.lanes[0].size() == 2 * sym, "output length");
  // symbol k of the transmitter is at adc sample 2k / (1 + ppm)
  const auto taps = rrc_taps(0.2, 64);
  TwoPol rx;
  rx.x.resize(2 * sym);
  rx.y.resize(2 * sym);
  for (size_t i = 0; i < 2 * sym; ++i) {
    rx.x[i] = cplx(out.lanes[0][i], out.lanes[1][i]) / out.gain;
    rx.y[i] = cplx(out.lanes[2][i], out.lanes[3][i]) / out.gain;
  }
  const auto mf = matched_filter(rx, taps);
  const size_t k = 30000;
  const double pos = 2.0 * k / (1.0 + 200e-6);
  const auto base = static_cast<size_t>(std::floor(pos));
  const double frac = pos - base;
  const cplx interp = mf.x[base] * (1.0 - frac) + mf.x[base + 1] * frac;
  c.expect(std::abs(interp - out.tx_symbols.x[k]) < 0.1, "symbol 30000 lands at 2k / (1 + ppm)");

  // a timing phase of two samples: adc sample n is sample n + 2 of the record without it, to
  // within one code for the gain of the shifted record
  ChannelConfig plain;
  plain.seed = 5;
  plain.rms_codes = 30.0;
  const auto ref = Channel(plain).run(sym);
  plain.timing_phase = 2.0;
  const auto late = Channel(plain).run(sym);
  bool shifted = true;
  for (size_t i = 1000; i < 2 * sym - 1000; ++i)
    for (int lane = 0; lane < 4; ++lane) shifted = shifted && std::abs(late.lanes[lane][i] - ref.lanes[lane][i + 2]) <= 1;
  c.expect(shifted, "timing phase of two samples: adc sample n is sample n + 2 without it");
  return c.finish();
}
