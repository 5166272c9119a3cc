#include <cmath>

#include "../channel.h"
#include "check.h"

using namespace sbr;

int main() {
  Checker c("channel_quant");
  ChannelConfig cfg;
  cfg.mod = kQam16;
  cfg.awgn_on = true;
  cfg.esn0_db = 15.0;
  cfg.rms_codes = 32.0;
  Channel ch(cfg);
  const auto out = ch.run(1 << 16);
  for (int lane = 0; lane < 4; ++lane) {
    double sum = 0.0;
    for (int8_t v : out.lanes[lane]) sum += static_cast<double>(v) * v;
    c.near(std::sqrt(sum / out.lanes[lane].size()), 32.0, 0.8, "lane rms in codes");
  }
  c.expect(out.clipped < out.lanes[0].size() * 4 / 1000, "clipping below 0.1 %");

  // clipping at the code range
  TwoPol s;
  s.x = {cplx(2.0, -2.0), cplx(0.25, -0.25), cplx(0.0039, -0.0041)};
  s.y = {cplx(0.5, -0.5), cplx(1.0, -1.0), cplx(0.0, 0.0)};
  std::array<std::vector<int8_t>, 4> lanes;
  const auto clipped = quantize(s, 128.0, lanes);
  c.expect(lanes[0][0] == 127 && lanes[1][0] == -128, "clip to 127 and -128");
  c.expect(lanes[0][1] == 32 && lanes[1][1] == -32 && lanes[2][0] == 64, "code scale");
  c.expect(lanes[0][2] == 0 && lanes[1][2] == -1, "round to nearest");
  c.expect(lanes[2][1] == 127 && lanes[3][1] == -128, "exactly full scale");
  c.expect(clipped == 3, "clip count " + std::to_string(clipped));
  return c.finish();
}
