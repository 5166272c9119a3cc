#include <cstdio>
#include <cstdlib>
#include <map>
#include <string>

#include "channel.h"

using namespace sbr;

// writes PREFIX.adc (int8 XI XQ YI YQ per sample), PREFIX.frames (fixed records) and PREFIX.txt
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
  cfg.phase_noise_on = on("linewidth");
  cfg.linewidth_hz = num("linewidth", 0);
  cfg.freq_on = on("freq");
  cfg.freq_hz = num("freq", 0);
  cfg.sampling_on = on("ppm");
  cfg.ppm = num("ppm", 0);
  cfg.awgn_on = on("esn0");
  cfg.esn0_db = num("esn0", 100);
  cfg.rms_codes = num("rms", 32);
  const size_t symbols = static_cast<size_t>(num("symbols", 1 << 18));
  const std::string prefix = a.count("out") ? a["out"] : "channel";

  Channel ch(cfg);
  const auto out = ch.run(symbols);

  FILE *f = std::fopen((prefix + ".adc").c_str(), "wb");
  if (!f) return 1;
  for (size_t i = 0; i < out.lanes[0].size(); ++i)
    for (int lane = 0; lane < 4; ++lane) std::fputc(static_cast<uint8_t>(out.lanes[lane][i]), f);
  std::fclose(f);

  f = std::fopen((prefix + ".frames").c_str(), "wb");
  if (!f) return 1;
  for (const auto &fr : out.frames) {
    const uint8_t head[4] = {static_cast<uint8_t>(fr.number & 0xff), static_cast<uint8_t>(fr.number >> 8),
                             static_cast<uint8_t>(fr.mod), 0};
    std::fwrite(head, 1, 4, f);
    for (int pol = 0; pol < 2; ++pol) {
      std::string bits(static_cast<size_t>(kDataLen) * 4, '\0');
      for (size_t i = 0; i < fr.data_bits[pol].size(); ++i) bits[i] = static_cast<char>(fr.data_bits[pol][i]);
      std::fwrite(bits.data(), 1, bits.size(), f);
    }
  }
  std::fclose(f);

  f = std::fopen((prefix + ".txt").c_str(), "w");
  if (!f) return 1;
  std::fprintf(f, "samples=%zu\nframes=%zu\nstart_position=%d\nfirst_frame=%u\nmod=%d\nesn0=%g\ncd=%g\n",
               out.lanes[0].size(), out.frames.size(), out.start_position, cfg.first_frame, cfg.mod,
               cfg.awgn_on ? cfg.esn0_db : 100.0, cfg.cd_on ? cfg.cd_ps_nm : 0.0);
  std::fprintf(f, "gain=%.9g\nclipped=%llu\n", out.gain, static_cast<unsigned long long>(out.clipped));
  std::fclose(f);
  return 0;
}
