// framed dp-qpsk or dp-16qam from the top-level channel, with dispersion and a clock offset
#include <array>
#include <cstdint>
#include <vector>

#include "../../top/channel/channel.h"

namespace {

std::array<std::vector<int8_t>, 4> lanes;

}  // namespace

extern "C" {

void campus_source_init(double cd_ps_nm, double ppm, int seed, double esn0_db, int symbols) {
  sbr::ChannelConfig cfg;
  cfg.seed = static_cast<uint64_t>(seed);
  cfg.cd_on = cd_ps_nm != 0.0;
  cfg.cd_ps_nm = cd_ps_nm;
  cfg.sampling_on = ppm != 0.0;
  cfg.ppm = ppm;
  cfg.awgn_on = true;
  cfg.esn0_db = esn0_db;
  sbr::Channel channel(cfg);
  lanes = channel.run(static_cast<size_t>(symbols)).lanes;
}

// 8-bit codes, read as four times the code at the 10-bit input
int campus_source_sample(long long n, int comp) {
  const std::vector<int8_t> &lane = lanes[static_cast<size_t>(comp)];
  if (n < 0 || static_cast<size_t>(n) >= lane.size()) return 0;
  return 4 * static_cast<int>(lane[static_cast<size_t>(n)]);
}

}  // extern "C"
