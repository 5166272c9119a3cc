#include <cmath>
#include <string>

#include "../channel.h"
#include "check.h"

using namespace sbr;

int main() {
  Checker c("channel_link");
  Prng rng(5);
  TwoPol in;
  for (int i = 0; i < 64; ++i) {
    in.x.emplace_back(rng.normal(), rng.normal());
    in.y.emplace_back(rng.normal(), rng.normal());
  }

  // out_X = j^q * conj^c(in of the source polarization), against a rotation by q quarter turns
  for (int combo = 0; combo < 16; ++combo) {
    const bool swap = combo & 1, conj = combo >> 1 & 1;
    const int q = combo >> 2;
    TwoPol s = in;
    apply_link(s, swap, conj, q);
    const cplx rot = std::polar(1.0, q * M_PI / 2.0);
    double err = 0.0;
    for (int i = 0; i < 64; ++i) {
      const cplx sx = swap ? in.y[i] : in.x[i];
      const cplx sy = swap ? in.x[i] : in.y[i];
      err = std::max(err, std::abs(s.x[i] - rot * (conj ? std::conj(sx) : sx)));
      err = std::max(err, std::abs(s.y[i] - rot * (conj ? std::conj(sy) : sy)));
    }
    c.expect(err < 1e-12, "transform " + std::to_string(combo) + " differs from the rotation");
  }

  // whole channel without noise, which is added after the transform: the ADC lanes are a signed
  // permutation of the lanes without it
  ChannelConfig cfg;
  cfg.seed = 3;
  cfg.rms_codes = 16.0;
  const ChannelOutput ref = Channel(cfg).run(4096);
  c.expect(ref.clipped == 0, "reference record clips");
  for (int combo = 1; combo < 16; ++combo) {
    ChannelConfig t = cfg;
    t.link_swap = combo & 1;
    t.link_conj = combo >> 1 & 1;
    t.link_quadrant = combo >> 2;
    const ChannelOutput out = Channel(t).run(4096);
    bool same = out.lanes[0].size() == ref.lanes[0].size();
    for (size_t n = 0; same && n < ref.lanes[0].size(); ++n) {
      for (int pol = 0; pol < 2; ++pol) {
        const int src = t.link_swap ? 1 - pol : pol;
        const int i = ref.lanes[2 * src][n];
        const int q = t.link_conj ? -ref.lanes[2 * src + 1][n] : ref.lanes[2 * src + 1][n];
        const int ei[4] = {i, -q, -i, q};
        const int eq[4] = {q, i, -q, -i};
        same = same && out.lanes[2 * pol][n] == ei[t.link_quadrant] && out.lanes[2 * pol + 1][n] == eq[t.link_quadrant];
      }
    }
    c.expect(same, "ADC lanes of transform " + std::to_string(combo) + " are not the permuted reference lanes");
  }
  return c.finish();
}
