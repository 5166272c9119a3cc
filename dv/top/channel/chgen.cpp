#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <map>
#include <string>

#include "channel.h"

using namespace sbr;

int main(int argc, char **argv) {
  std::map<std::string, std::string> a;
  for (int i = 1; i < argc; ++i) {
    std::string s = argv[i];
    const auto eq = s.find('=');
    if (eq != std::string::npos) a[s.substr(0, eq)] = s.substr(eq + 1);
  }
  auto num = [&](const char *key, double fallback) { return a.count(key) ? std::atof(a[key].c_str()) : fallback; };
  auto on = [&](const char *key) { return a.count(key) != 0; };

  ChannelConfig cfg;
  cfg.seed = static_cast<uint64_t>(num("seed", 1));
  cfg.mod = num("mod", 0) != 0 ? kQam16 : kQpsk;
  cfg.first_frame = static_cast<uint16_t>(num("first_frame", 0x1000));
  cfg.start_position = static_cast<int>(num("start_position", 1000));
  cfg.cd_on = on("cd");
  cfg.cd_ps_nm = num("cd", 0);
  cfg.dgd_on = on("dgd");
  cfg.dgd_ps = num("dgd", 0);
  cfg.sop_on = on("sop");
  cfg.sop_rad_s = num("sop", 0);
  cfg.unitary_on = on("unitary");
  cfg.pol_phase_on = on("pol_phase") || on("carrier_phase");
  cfg.pol_phase = num("pol_phase", 0) * M_PI / 180.0;
  cfg.carrier_phase = num("carrier_phase", 0) * M_PI / 180.0;
  cfg.phase_noise_on = on("linewidth");
  cfg.linewidth_hz = num("linewidth", 0);
  cfg.freq_on = on("freq");
  cfg.freq_hz = num("freq", 0);
  cfg.sampling_on = on("ppm");
  cfg.ppm = num("ppm", 0);
  cfg.awgn_on = on("esn0");
  cfg.esn0_db = num("esn0", 100);
  cfg.link_swap = num("swap", 0) != 0;
  cfg.link_conj = num("conj", 0) != 0;
  cfg.link_quadrant = static_cast<int>(num("quadrant", 0));
  cfg.rms_codes = num("rms", 32);
  const size_t symbols = static_cast<size_t>(num("symbols", 1 << 18));
  const std::string prefix = a.count("out") ? a["out"] : "channel";

  Channel ch(cfg);
  const auto out = ch.run(symbols);

  return write_record(prefix, cfg, out) ? 0 : 1;
}
