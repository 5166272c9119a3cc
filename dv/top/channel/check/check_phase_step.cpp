#include <cstdlib>
#include <string>

#include "../channel.h"
#include "check.h"

using namespace sbr;

int main() {
  Checker c("channel_phase_step");
  const size_t n = 8192;
  const size_t span = 2 * 64 + 2;  // samples of the pulse on each side
  ChannelConfig cfg;
  cfg.seed = 9;
  cfg.rms_codes = 16.0;
  const ChannelOutput ref = Channel(cfg).run(n);
  c.expect(ref.clipped == 0, "reference record clips");

  // x turned by a quarter from symbol 3000 on, y turned back at symbol 5000 alone: the ADC lanes
  // are the reference lanes, turned where the pulses of the turned symbols alone reach
  ChannelConfig turned = cfg;
  turned.phase_steps = {{3000, 0, 1, 1}, {5000, 1, 3, 2}};
  const ChannelOutput out = Channel(turned).run(n);
  bool before = true, after = true, y_outside = true, y_inside = false;
  for (size_t s = 0; s < out.lanes[0].size(); ++s) {
    const bool same_x = out.lanes[0][s] == ref.lanes[0][s] && out.lanes[1][s] == ref.lanes[1][s];
    const bool turned_x = out.lanes[0][s] == -ref.lanes[1][s] && out.lanes[1][s] == ref.lanes[0][s];
    const bool same_y = out.lanes[2][s] == ref.lanes[2][s] && out.lanes[3][s] == ref.lanes[3][s];
    if (s + span < 2 * 3000) before = before && same_x;
    if (s > 2 * 3000 + span) after = after && turned_x;
    if (s + span < 2 * 5000 || s > 2 * 5000 + span) y_outside = y_outside && same_y;
    if (s == 2 * 5000) y_inside = !same_y;
  }
  c.expect(before, "x lanes differ ahead of the step");
  c.expect(after, "x lanes after the step are not the reference turned by a quarter");
  c.expect(y_outside && y_inside, "the one-symbol turn of y is not confined to its pulse");

  // one source on both inputs up to symbol 4000, with the gain of its own record, so a code may
  // round the other way
  ChannelConfig shared = cfg;
  shared.shared_until = 4000;
  const ChannelOutput one = Channel(shared).run(n);
  bool copy = true, own = true;
  for (size_t s = 0; s < one.lanes[0].size(); ++s) {
    if (s + span < 2 * 4000) copy = copy && one.lanes[2][s] == one.lanes[0][s] && one.lanes[3][s] == one.lanes[1][s];
    if (s > 2 * 4000 + span)
      own = own && std::abs(one.lanes[2][s] - ref.lanes[2][s]) <= 1 && std::abs(one.lanes[3][s] - ref.lanes[3][s]) <= 1;
  }
  c.expect(copy, "y lanes do not carry the x source");
  c.expect(own, "y lanes do not carry their own source after the release");
  return c.finish();
}
