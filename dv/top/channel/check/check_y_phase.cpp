#include <cmath>
#include <complex>
#include <cstdlib>
#include <string>

#include "../channel.h"
#include "check.h"

using namespace sbr;

int main() {
  Checker c("channel_y_phase");

  // triangle of 0.25 rad rising 0.01 rad per symbol from symbol 100, and a steady ramp
  TwoPol ones;
  ones.x.assign(400, cplx(1.0, 0.0));
  ones.y.assign(400, cplx(1.0, 0.0));
  TwoPol triangle = ones;
  apply_y_phase(triangle, 100, 0.01, 0.25);
  const size_t at[5] = {99, 110, 125, 140, 150};
  const double phase[5] = {0.0, 0.10, 0.25, 0.10, 0.0};
  for (int k = 0; k < 5; ++k)
    c.near(std::arg(triangle.y[at[k]]), phase[k], 1e-9, "triangle phase at symbol " + std::to_string(at[k]));
  bool x_same = true;
  for (const auto &v : triangle.x) x_same = x_same && v == cplx(1.0, 0.0);
  c.expect(x_same, "x symbols turned");
  TwoPol ramp = ones;
  apply_y_phase(ramp, 0, 0.01, 0.0);
  c.near(std::arg(ramp.y[300]), 3.0, 1e-9, "ramp phase at symbol 300");

  // a record with the move and the gain taken ahead of it equals the still record up to the move
  // and on X throughout
  const size_t n = 8192;
  const size_t span = 2 * 64 + 2;
  ChannelConfig cfg;
  cfg.seed = 11;
  cfg.rms_codes = 16.0;
  cfg.gain_symbols = 3000;
  const ChannelOutput still = Channel(cfg).run(n);
  ChannelConfig moving = cfg;
  moving.y_phase_on = true;
  moving.y_phase_from = 3000;
  moving.y_phase_rate = 1e-3;
  moving.y_phase_peak = M_PI / 2;
  const ChannelOutput out = Channel(moving).run(n);
  bool x_equal = true, y_before = true, y_after = false;
  for (size_t s = 0; s < out.lanes[0].size(); ++s) {
    x_equal = x_equal && out.lanes[0][s] == still.lanes[0][s] && out.lanes[1][s] == still.lanes[1][s];
    const bool same_y = out.lanes[2][s] == still.lanes[2][s] && out.lanes[3][s] == still.lanes[3][s];
    if (s + span < 2 * 3000) y_before = y_before && same_y;
    if (s > 2 * 4000) y_after = y_after || !same_y;
  }
  c.expect(x_equal, "x lanes differ with the y move");
  c.expect(y_before, "y lanes differ ahead of the move");
  c.expect(y_after, "y lanes unchanged by the move");
  return c.finish();
}
