#include "tests_monitors.h"

#include <cmath>
#include <cstdarg>
#include <cstdio>
#include <memory>
#include <string>
#include <vector>

#include "accounting.h"
#include "bench.h"
#include "build.h"
#include "channel/channel.h"
#include "plusargs.h"
#include "regs.h"
#include "verilated.h"

namespace sbr {
namespace {

constexpr uint64_t kFrameCycles = kFrameLen / kP;
constexpr int kFrameData = 3906;
constexpr double kUnitEnergy = 262144.0;

// tolerances of the monitor table in the control unit specification
constexpr double kSpreadSigmas = 4.0;
constexpr double kReceiverAllowanceDb = 0.2;
constexpr double kConversionLowDb = -0.03;
constexpr double kConversionHighDb = 0.48;
constexpr double kFoeLowHz = 55e3;
constexpr double kFoeToleranceHz = 0.5e6;
constexpr double kTrTolerancePpm = 12.0;

int g_argc = 0;
char **g_argv = nullptr;

std::string format(const char *fmt, ...) {
  char buf[512];
  va_list ap;
  va_start(ap, fmt);
  std::vsnprintf(buf, sizeof buf, fmt, ap);
  va_end(ap);
  return buf;
}

double nearest_level(double v, Modulation mod) {
  if (mod == kQpsk) return v >= 0 ? 362.0 : -362.0;
  if (v > 324) return 486.0;
  if (v >= 0) return 162.0;
  if (v >= -324) return -162.0;
  return -486.0;
}

// mean and variance of the squared distance of one component to its nearest level
void component_moments(Modulation mod, double sigma, double *mean, double *variance) {
  const std::vector<double> levels =
      mod == kQpsk ? std::vector<double>{-362.0, 362.0} : std::vector<double>{-486.0, -162.0, 162.0, 486.0};
  const double step = sigma / 200.0;
  double m1 = 0.0, m2 = 0.0;
  for (double level : levels) {
    for (double n = -10.0 * sigma; n <= 10.0 * sigma; n += step) {
      const double weight = std::exp(-0.5 * n * n / (sigma * sigma)) * step / (sigma * std::sqrt(2.0 * M_PI));
      const double v = level + n;
      const double e = std::fmin(std::fabs(v - nearest_level(v, mod)), 511.0);
      m1 += weight * e * e;
      m2 += weight * e * e * e * e;
    }
  }
  m1 /= static_cast<double>(levels.size());
  m2 /= static_cast<double>(levels.size());
  *mean = m1;
  *variance = m2 - m1 * m1;
}

int snr_code(uint32_t n) {
  if (n == 0) return 0x7fff;
  int e = 0;
  while ((n >> (e + 1)) != 0) ++e;
  const int m = static_cast<int>((16 * n) >> e) - 16;
  const int x = 16 * 15 - (16 * e + m);
  return static_cast<int>(std::floor((771.0 * x + 128.0) / 256.0));
}

struct Band {
  double low;
  double high;
  bool holds(double v) const { return v >= low && v <= high; }
};

ChannelConfig link_config(uint64_t seed, Modulation mod, double esn0, double freq, double ppm, int cd) {
  ChannelConfig cfg;
  cfg.seed = seed;
  cfg.mod = mod;
  cfg.first_frame = static_cast<uint16_t>(0x2000 + seed * 131);
  cfg.start_position = static_cast<int>((seed * 2741) % kFrameLen);
  cfg.awgn_on = true;
  cfg.esn0_db = esn0;
  cfg.rms_codes = 32.0;
  cfg.freq_on = freq != 0.0;
  cfg.freq_hz = freq;
  cfg.sampling_on = ppm != 0.0;
  cfg.ppm = ppm;
  cfg.cd_on = cd != 0;
  cfg.cd_ps_nm = cd;
  return cfg;
}

// one design on a channel record, acquired through the register port
class Link {
 public:
  Link(uint64_t seed, const ChannelConfig &config, uint64_t cycles) : cfg(config) {
    context = std::make_unique<VerilatedContext>();
    context->commandArgs(g_argc, g_argv);
    context->fatalOnError(false);
    bench = std::make_unique<Bench>(context.get(), kP, seed);
    bench->watchdog = cycles + 20000;
    stream = Channel(cfg).run((cycles + 400) * kP);
    account = std::make_unique<SymbolAccount>(stream.frames);
    // bit errors are expected at the operating points, so only lost, repeated or shifted frames fail
    account->max_frame_errors = 1 << 20;
    bench->sink().on_frame = [this](const RxFrame &f) { account->frame(f); };
    bench->feed(&stream);
  }

  void check() {
    if (bench->failed()) throw std::runtime_error(bench->failure());
    if (account->failed()) throw std::runtime_error(account->error());
  }

  void run(uint64_t cycles) {
    bench->run(cycles);
    check();
  }

  uint32_t read(uint32_t addr) {
    int resp = -1;
    const uint32_t v = bench->read(addr, &resp);
    check();
    if (resp != reg::kRespOkay) throw std::runtime_error(format("read of 0x%03x returned SLVERR", addr));
    return v;
  }

  void write(uint32_t addr, uint32_t data) {
    const int resp = bench->write(addr, data);
    check();
    if (resp != reg::kRespOkay) throw std::runtime_error(format("write of 0x%08x to 0x%03x refused", data, addr));
  }

  void acquire(uint64_t limit, const std::string &stimulus) {
    bench->reset(8);
    if (!kCampus) write(reg::kCdTarget, static_cast<uint16_t>(static_cast<int>(cfg.cd_ps_nm)));
    if (cfg.mod == kQpsk) {
      write(reg::kCtrl, reg::kCtrlAcqStart);
    } else {
      write(reg::kShadow, reg::shadow(1, kNtaps, reg::mu_acq_reset(kP)));
      write(reg::kCommit, reg::kCommitImm);
    }
    const uint64_t start = bench->cycle();
    while ((read(reg::kStatus) & reg::kStatusStateMask) != reg::kStateTrack) {
      if (bench->cycle() - start > limit)
        throw std::runtime_error(format("%s: not in TRACK within %llu cycles", stimulus.c_str(),
                                        static_cast<unsigned long long>(limit)));
      run(128);
    }
    std::printf("INFO TRACK at cycle %llu\n", static_cast<unsigned long long>(bench->cycle()));
  }

  ChannelConfig cfg;
  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Bench> bench;
  ChannelOutput stream;
  std::unique_ptr<SymbolAccount> account;
};

void monitor_accuracy(const PlusArgs &opt, std::vector<std::string> &misses) {
  const uint64_t seed = static_cast<uint64_t>(opt.num("seed", 1));
  const Modulation mod = opt.num("mod", 0) != 0 ? kQam16 : kQpsk;
  const double esn0 = opt.num("esn0", 16.0);
  const double freq = opt.num("freq", 1.0e9);
  const double ppm = opt.num("ppm", 100.0);
  const int cd = kCampus ? 0 : static_cast<int>(opt.num("cd", 1000));
  const int readings = static_cast<int>(opt.num("frames", 4));
  const char *mod_name = mod == kQpsk ? "DP-QPSK" : "DP-16QAM";
  const std::string stimulus =
      format("%s at %.1f dB, %.0f MHz, %.0f ppm, %d ps/nm, seed %llu", mod_name, esn0, freq * 1e-6, ppm, cd,
             static_cast<unsigned long long>(seed));

  const uint64_t acquire_limit = (1u << 19) / kP;
  Link link(seed, link_config(seed, mod, esn0, freq, ppm, cd), acquire_limit + (readings + 8) * kFrameCycles);
  Bench &b = *link.bench;
  SymbolAccount &account = *link.account;
  auto read = [&link](uint32_t addr) { return link.read(addr); };
  link.acquire(acquire_limit, stimulus);

  // expected values from the estimators
  const double n0 = kUnitEnergy / std::pow(10.0, esn0 / 10.0);
  double mean = 0.0, variance = 0.0;
  component_moments(mod, std::sqrt(n0 / 2.0), &mean, &variance);
  const double bias_db = 10.0 * std::log10(n0 / (2.0 * mean));
  const double spread = std::sqrt(2.0 * variance) / (2.0 * mean) / std::sqrt(static_cast<double>(kFrameData));
  const double centre = esn0 + bias_db;
  const Band nvar_band{centre - 10.0 * std::log10(1.0 + kSpreadSigmas * spread) - kReceiverAllowanceDb,
                       centre - 10.0 * std::log10(1.0 - kSpreadSigmas * spread)};
  const Band snr_band{nvar_band.low + kConversionLowDb, nvar_band.high + kConversionHighDb};
  const double drift = ppm * 1e-6;
  const double foe_expected = freq / (1.0 + drift) - kFoeLowHz;
  std::printf("INFO estimator bias %+.3f dB, one-frame spread %.4f, MON_NVAR as SNR %.2f .. %.2f dB, "
              "MON_SNR %.2f .. %.2f dB, MON_FOE %.3f MHz +- %.1f MHz, MON_TR %.1f +- %.0f ppm\n",
              bias_db, spread, nvar_band.low, nvar_band.high, snr_band.low, snr_band.high, foe_expected * 1e-6,
              kFoeToleranceHz * 1e-6, ppm, kTrTolerancePpm);

  // one reading per frame, the first three frames after TRACK left out
  uint64_t frames_seen = account.frames();
  const uint64_t settle = frames_seen + 3;
  int taken = 0;
  const uint64_t wait_start = b.cycle();
  while (taken < readings) {
    if (b.cycle() - wait_start > (readings + 8) * kFrameCycles)
      throw std::runtime_error(format("%s: %d of %d frames after TRACK", stimulus.c_str(), taken, readings));
    link.run(64);
    if (account.frames() == frames_seen) continue;
    frames_seen = account.frames();
    if (frames_seen <= settle) continue;
    ++taken;

    uint32_t nvar = 0, snr = 0;
    for (int attempt = 0; attempt < 4; ++attempt) {
      nvar = read(reg::kMonNvar);
      snr = read(reg::kMonSnr);
      if (read(reg::kMonNvar) == nvar) break;
    }
    for (int pol = 0; pol < 2; ++pol) {
      const char name = pol ? 'Y' : 'X';
      const uint32_t n = (nvar >> (16 * pol)) & 0xffff;
      const int code = static_cast<int16_t>((snr >> (16 * pol)) & 0xffff);
      const double from_nvar = n ? 10.0 * std::log10(32768.0 / n) : 99.0;
      const double reported = code / 16.0;
      std::printf("INFO reading %d pol %c: MON_NVAR %u (%.2f dB), MON_SNR %.2f dB, channel %.2f dB\n", taken, name,
                  n, from_nvar, reported, esn0);
      if (code != snr_code(n))
        misses.push_back(format("%s: MON_SNR.%c %d for MON_NVAR %u, conversion gives %d", stimulus.c_str(), name, code,
                                n, snr_code(n)));
      if (!nvar_band.holds(from_nvar))
        misses.push_back(format("%s: MON_NVAR.%c %u reads %.2f dB, expected %.2f .. %.2f dB", stimulus.c_str(), name,
                                n, from_nvar, nvar_band.low, nvar_band.high));
      if (!snr_band.holds(reported))
        misses.push_back(format("%s: MON_SNR.%c reads %.2f dB, expected %.2f .. %.2f dB", stimulus.c_str(), name,
                                reported, snr_band.low, snr_band.high));
    }

    const int32_t foe = static_cast<int32_t>(read(reg::kMonFoe));
    const double foe_hz = foe * kSymbolRate / 16777216.0;
    const int32_t tr = static_cast<int32_t>(read(reg::kMonTr));
    const double tr_ppm = -tr * 1e6 / 4294967296.0;
    const int16_t cd_now = static_cast<int16_t>(read(reg::kMonCd) & 0xffff);
    std::printf("INFO reading %d: MON_FOE %.3f MHz, MON_TR %.2f ppm, MON_CD.CURRENT %d\n", taken, foe_hz * 1e-6,
                tr_ppm, cd_now);
    if (std::fabs(foe_hz - foe_expected) > kFoeToleranceHz)
      misses.push_back(format("%s: MON_FOE reads %.3f MHz, expected %.3f +- %.1f MHz", stimulus.c_str(),
                              foe_hz * 1e-6, foe_expected * 1e-6, kFoeToleranceHz * 1e-6));
    if (std::fabs(tr_ppm - ppm) > kTrTolerancePpm)
      misses.push_back(format("%s: MON_TR reads %.2f ppm, expected %.1f +- %.0f ppm", stimulus.c_str(), tr_ppm, ppm,
                              kTrTolerancePpm));
    if (cd_now != cd)
      misses.push_back(format("%s: MON_CD.CURRENT %d with %d ps/nm loaded", stimulus.c_str(), cd_now, cd));
  }
  if (account.gaps() != 0) misses.push_back(format("%s: frames missing from the sequence", stimulus.c_str()));
}

// false cycle slips over a long run at one operating point
void slip_rate(const PlusArgs &opt, std::vector<std::string> &misses) {
  const uint64_t seed = static_cast<uint64_t>(opt.num("seed", 1));
  const double esn0 = opt.num("esn0", 7.3);
  const uint64_t frames = static_cast<uint64_t>(opt.num("frames", 200));
  const std::string stimulus =
      format("DP-QPSK at %.1f dB, %llu frames, seed %llu", esn0, static_cast<unsigned long long>(frames),
             static_cast<unsigned long long>(seed));
  const uint64_t acquire_limit = (1u << 19) / kP;
  Link link(seed, link_config(seed, kQpsk, esn0, 0.0, 0.0, 0), acquire_limit + (frames + 8) * kFrameCycles);
  SymbolAccount &account = *link.account;
  link.acquire(acquire_limit, stimulus);

  // counting starts with the fourth frame after TRACK
  const uint64_t first = account.frames() + 3;
  while (account.frames() < first) link.run(64);
  const uint32_t slips_start = link.read(reg::kCntCprFs) & 0xffff;
  const uint64_t errors_start = account.bit_errors();
  const uint64_t bits_start = account.bits();
  const uint64_t limit = link.bench->cycle() + (frames + 4) * kFrameCycles;
  while (account.frames() < first + frames) {
    if (link.bench->cycle() > limit)
      throw std::runtime_error(format("%s: %llu frames counted", stimulus.c_str(),
                                      static_cast<unsigned long long>(account.frames() - first)));
    link.run(256);
  }
  const uint32_t slips = (link.read(reg::kCntCprFs) & 0xffff) - slips_start;
  const uint32_t state = link.read(reg::kStatus) & reg::kStatusStateMask;
  const double ber = static_cast<double>(account.bit_errors() - errors_start) /
                     static_cast<double>(account.bits() - bits_start);
  std::printf("RESULT slip_frames %llu\nRESULT slip_count %u\nRESULT slip_ber %.4e\nRESULT slip_gaps %llu\n",
              static_cast<unsigned long long>(frames), slips, ber, static_cast<unsigned long long>(account.gaps()));
  if (state != reg::kStateTrack) misses.push_back(format("%s: sequencer left TRACK", stimulus.c_str()));
  if (account.gaps() != 0) misses.push_back(format("%s: frames missing from the sequence", stimulus.c_str()));
}

}  // namespace

bool is_monitor_test(const std::string &test) { return test == "monitor_accuracy" || test == "slip_rate"; }

int run_monitor_test(const std::string &test, const std::string &name, int argc, char **argv) {
  g_argc = argc;
  g_argv = argv;
  const PlusArgs opt(argc, argv);
  std::vector<std::string> misses;
  try {
    if (test == "monitor_accuracy") monitor_accuracy(opt, misses);
    if (test == "slip_rate") slip_rate(opt, misses);
  } catch (const std::exception &e) {
    std::printf("FAIL %s (%s)\n", name.c_str(), e.what());
    return 1;
  }
  for (const auto &miss : misses) std::printf("MISS %s\n", miss.c_str());
  if (!misses.empty()) {
    std::printf("FAIL %s (%zu readings outside the monitor tolerance, first: %s)\n", name.c_str(), misses.size(),
                misses.front().c_str());
    return 1;
  }
  std::printf("PASS %s\n", name.c_str());
  return 0;
}

}  // namespace sbr
