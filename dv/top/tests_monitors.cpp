#include "tests_monitors.h"

#include <algorithm>
#include <array>
#include <cmath>
#include <complex>
#include <cstdarg>
#include <cstdio>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "accounting.h"
#include "bench.h"
#include "ber.h"
#include "build.h"
#include "channel/channel.h"
#include "channel_options.h"
#include "plusargs.h"
#include "probe.h"
#include "regs.h"
#include "verilated.h"

namespace sbr {
namespace {

constexpr uint64_t kFrameCycles = kFrameLen / kP;
constexpr int kFrameData = 3906;
constexpr double kUnitEnergy = 262144.0;

// tolerances of the monitor table in the control unit specification
constexpr double kSpreadSigmas = 4.0;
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

// noise variance of one frame by the demapper rule, from the sum of squared distances
uint32_t nvar_of_sum(uint64_t sum) {
  const uint64_t n = (sum / 4096) * 34362 / (1u << 18);
  return static_cast<uint32_t>(std::min<uint64_t>(n, 65535));
}

// one frame of one polarization at the demapper input against the transmitted symbols
struct FrameSums {
  int symbols = 0;
  double cross = 0.0;     // sum of Re(r conj(s))
  double sent = 0.0;      // sum of |s|^2
  double received = 0.0;  // sum of |r|^2
  uint64_t nearest = 0;   // sum of squared distances to the nearest point, as the demapper forms it

  // least-squares scale of the transmitted symbols, 1 at unit energy
  double scale() const { return cross / sent; }
  // mean symbol energy of the constellation at that scale over the mean squared distance to the
  // scaled symbols; the energy of the frame's own symbols would add its spread to the reference
  double snr_db() const {
    const double error = received - cross * cross / sent;
    return 10.0 * std::log10(scale() * scale() * kUnitEnergy * symbols / error);
  }
};

// demapper input of every frame in the grid, matched to the transmitted frame of the same number
class DecisionPoint {
 public:
  DecisionPoint(VerilatedContext *context, const std::vector<Frame> &frames) {
    for (size_t i = 0; i < frames.size(); ++i) by_number_[frames[i].number] = &frames[i];
    valid_ = Probe(context, "fs_valid");
    index_ = Probe(context, "fs_index");
    grid_valid_ = Probe(context, "grid_valid");
    grid_start_ = Probe(context, "grid_start");
    grid_frame_ = Probe(context, "grid_frame");
    const char *parts[4] = {"fs_xi", "fs_xq", "fs_yi", "fs_yq"};
    for (int i = 0; i < 4; ++i) lanes_[i] = Probe(context, parts[i]);
  }

  bool ok() const {
    bool all = valid_.ok() && index_.ok() && grid_valid_.ok() && grid_start_.ok() && grid_frame_.ok();
    for (const auto &lane : lanes_) all = all && lane.ok();
    return all;
  }

  // frame sync applies swap and conjugation and the carrier-phase unit the published quadrant
  // ahead of this port, so input X carries transmitted X once the grid is loaded
  void sample(uint64_t cycle) {
    if (!valid_.value() || !grid_valid_.value()) return;
    const uint32_t index = static_cast<uint32_t>(index_.value());
    const uint32_t start = static_cast<uint32_t>(grid_start_.value());
    const uint16_t first = static_cast<uint16_t>(grid_frame_.value());
    for (int lane = 0; lane < kP + 1; ++lane) {
      const uint32_t offset = index + static_cast<uint32_t>(lane) - start;
      const int position = static_cast<int>(offset & 0xfff);
      if (data_number(position) < 0) continue;
      const uint16_t number = static_cast<uint16_t>(first + (offset >> 12));
      const auto found = by_number_.find(number);
      if (found == by_number_.end()) continue;
      const Frame &tx = *found->second;
      auto &sums = sums_[number];
      for (int pol = 0; pol < 2; ++pol) {
        const std::complex<double> r(static_cast<double>(lanes_[2 * pol].field(lane, 12)),
                                     static_cast<double>(lanes_[2 * pol + 1].field(lane, 12)));
        const std::complex<double> s = 512.0 * tx.symbols[pol][position];
        FrameSums &f = sums[pol];
        ++f.symbols;
        f.cross += (r * std::conj(s)).real();
        f.sent += std::norm(s);
        f.received += std::norm(r);
        const double ei = std::fmin(std::fabs(r.real() - nearest_level(r.real(), tx.mod)), 511.0);
        const double eq = std::fmin(std::fabs(r.imag() - nearest_level(r.imag(), tx.mod)), 511.0);
        f.nearest += static_cast<uint64_t>(ei * ei + eq * eq);
        if (measured(number)) {
          const uint32_t window = (static_cast<uint32_t>(number) << 7) | static_cast<uint32_t>(position >> 5);
          add_to_window(pol, window, r * std::conj(s));
        }
      }
      if (sums[0].symbols == kFrameData) done_[number] = cycle;
    }
  }

  // the last frame whose estimate was published at least settle cycles before the given cycle
  bool last_done(uint64_t cycle, uint64_t settle, uint16_t *number, uint64_t *at = nullptr) const {
    bool found = false;
    uint64_t latest = 0;
    for (const auto &entry : done_) {
      if (entry.second + settle > cycle || (found && entry.second < latest)) continue;
      latest = entry.second;
      *number = entry.first;
      found = true;
    }
    if (at) *at = latest;
    return found;
  }

  const FrameSums &sums(uint16_t number, int pol) { return sums_[number][pol]; }

  // quadrant and phase error of every 32-symbol window of the measured frames
  void measure(uint16_t first, int count) {
    measure_first_ = first;
    measure_count_ = count;
  }
  bool measured(uint16_t number) const {
    return measure_count_ > 0 && static_cast<uint16_t>(number - measure_first_) < measure_count_;
  }
  void flush() {
    for (int pol = 0; pol < 2; ++pol) {
      close_window(pol);
      close_frame(pol);
    }
  }
  int quadrant_changes(int pol) const { return changes_[pol]; }
  double phase_rms(int pol) const { return windows_[pol] ? std::sqrt(phase_square_[pol] / windows_[pol]) : 0.0; }
  double phase_peak(int pol) const { return phase_peak_[pol]; }
  double frame_phase_peak(int pol) const { return frame_peak_[pol]; }

 private:
  void add_to_window(int pol, uint32_t window, std::complex<double> product) {
    if (window != window_[pol]) {
      close_window(pol);
      if ((window >> 7) != (window_[pol] >> 7)) close_frame(pol);
      window_[pol] = window;
    }
    window_sum_[pol] += product;
    frame_sum_[pol] += product;
  }

  void close_window(int pol) {
    if (window_sum_[pol] == std::complex<double>(0.0, 0.0)) return;
    const double angle = std::arg(window_sum_[pol]);
    const int quadrant = static_cast<int>(std::lround(angle / (M_PI / 2))) & 3;
    const double error = std::remainder(angle, M_PI / 2);
    if (quadrant_[pol] >= 0 && quadrant != quadrant_[pol]) ++changes_[pol];
    quadrant_[pol] = quadrant;
    ++windows_[pol];
    phase_square_[pol] += error * error;
    phase_peak_[pol] = std::fmax(phase_peak_[pol], std::fabs(error));
    window_sum_[pol] = 0.0;
  }

  void close_frame(int pol) {
    if (frame_sum_[pol] == std::complex<double>(0.0, 0.0)) return;
    frame_peak_[pol] = std::fmax(frame_peak_[pol], std::fabs(std::remainder(std::arg(frame_sum_[pol]), M_PI / 2)));
    frame_sum_[pol] = 0.0;
  }

  uint16_t measure_first_ = 0;
  int measure_count_ = 0;
  uint32_t window_[2] = {~0u, ~0u};
  std::complex<double> window_sum_[2], frame_sum_[2];
  int quadrant_[2] = {-1, -1};
  int changes_[2] = {0, 0};
  int windows_[2] = {0, 0};
  double phase_square_[2] = {0.0, 0.0};
  double phase_peak_[2] = {0.0, 0.0};
  double frame_peak_[2] = {0.0, 0.0};

  std::map<uint16_t, const Frame *> by_number_;
  std::map<uint16_t, std::array<FrameSums, 2>> sums_;
  std::map<uint16_t, uint64_t> done_;
  Probe valid_, index_, grid_valid_, grid_start_, grid_frame_, lanes_[4];
};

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

  void acquire(uint64_t limit, const std::string &stimulus, uint64_t poll = 128) {
    bench->reset(8);
    // in campus CD_TARGET sets the lag of the timing tone
    if (!kCampus || cfg.cd_ps_nm != 0) write(reg::kCdTarget, static_cast<uint16_t>(static_cast<int>(cfg.cd_ps_nm)));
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
      run(poll);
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
  const int cd = static_cast<int>(opt.num("cd", kCampus ? 0 : 1000));
  const int readings = static_cast<int>(opt.num("frames", 4));
  // +read_after=F reads each frame F frames after its last data beat at the demapper input
  const double read_after = opt.num("read_after", 0.0);
  const uint64_t poll = read_after > 0.0 ? std::max<uint64_t>(1, kFrameCycles / 16) : 64;
  const char *mod_name = mod == kQpsk ? "DP-QPSK" : "DP-16QAM";
  const std::string stimulus =
      format("%s at %.1f dB, %.0f MHz, %.0f ppm, %d ps/nm, seed %llu", mod_name, esn0, freq * 1e-6, ppm, cd,
             static_cast<unsigned long long>(seed));

  const uint64_t acquire_limit = (1u << 19) / kP;
  ChannelConfig cfg = link_config(seed, mod, esn0, freq, ppm, cd);
  apply_static_options(opt, cfg);
  Link link(seed, cfg, acquire_limit + (readings + 8) * kFrameCycles);
  print_static_options(cfg, link.stream);
  Bench &b = *link.bench;
  SymbolAccount &account = *link.account;
  auto read = [&link](uint32_t addr) { return link.read(addr); };
  DecisionPoint point(link.context.get(), link.stream.frames);
  if (!point.ok()) throw std::runtime_error("demapper input or grid probes missing");
  b.on_sample = [&] {
    if (!b.in_reset()) point.sample(b.cycle());
  };
  // with +read_after STATUS is polled every sixteenth of a frame, because the frames count from TRACK
  link.acquire(acquire_limit, stimulus, read_after > 0.0 ? poll : 128);

  // tolerance about the decision-point SNR of the frame, with the estimator bias at that SNR
  auto bands = [mod](double reference_db, double *bias_db, double *spread, Band *nvar_band, Band *snr_band) {
    const double n0 = kUnitEnergy / std::pow(10.0, reference_db / 10.0);
    double mean = 0.0, variance = 0.0;
    component_moments(mod, std::sqrt(n0 / 2.0), &mean, &variance);
    *bias_db = 10.0 * std::log10(n0 / (2.0 * mean));
    *spread = std::sqrt(2.0 * variance) / (2.0 * mean) / std::sqrt(static_cast<double>(kFrameData));
    const double centre = reference_db + *bias_db;
    *nvar_band = {centre - 10.0 * std::log10(1.0 + kSpreadSigmas * *spread),
                  centre - 10.0 * std::log10(1.0 - kSpreadSigmas * *spread)};
    *snr_band = {nvar_band->low + kConversionLowDb, nvar_band->high + kConversionHighDb};
  };
  const double drift = ppm * 1e-6;
  const double foe_expected = freq / (1.0 + drift) - kFoeLowHz;
  std::printf("INFO MON_FOE %.3f MHz +- %.1f MHz, MON_TR %.1f +- %.0f ppm\n", foe_expected * 1e-6,
              kFoeToleranceHz * 1e-6, ppm, kTrTolerancePpm);

  // one reading per frame, the first three frames after TRACK left out
  uint64_t frames_seen = account.frames();
  const uint64_t settle = frames_seen + 3;
  uint16_t last_number = 0;
  bool any_done = point.last_done(b.cycle(), 0, &last_number);
  int done_after_track = 0;
  int taken = 0;
  const uint64_t wait_start = b.cycle();
  while (taken < readings) {
    if (b.cycle() - wait_start > (readings + 8) * kFrameCycles)
      throw std::runtime_error(format("%s: %d of %d frames after TRACK", stimulus.c_str(), taken, readings));
    link.run(poll);
    uint16_t number = 0;
    if (read_after > 0.0) {
      uint64_t done = 0;
      if (!point.last_done(b.cycle(), 0, &number, &done) || (any_done && number == last_number)) continue;
      any_done = true;
      last_number = number;
      if (++done_after_track <= 3) continue;
      ++taken;
      const uint64_t at = done + static_cast<uint64_t>(std::lround(read_after * kFrameCycles));
      if (b.cycle() > at)
        throw std::runtime_error(format("%s: frame 0x%04x seen whole after the read was due", stimulus.c_str(), number));
      link.run(at - b.cycle());
      std::printf("INFO reading %d frame 0x%04x: last data beat at cycle %llu, read from cycle %llu\n", taken, number,
                  static_cast<unsigned long long>(done), static_cast<unsigned long long>(b.cycle()));
    } else {
      if (account.frames() == frames_seen) continue;
      frames_seen = account.frames();
      if (frames_seen <= settle) continue;
      ++taken;

      // the estimate follows the last data beat by 16 cycles at the register
      link.run(32);
      if (!point.last_done(b.cycle(), 24, &number))
        throw std::runtime_error(format("%s: no frame seen whole at the demapper input", stimulus.c_str()));
    }
    uint32_t nvar = 0, snr = 0;
    for (int attempt = 0; attempt < 4; ++attempt) {
      nvar = read(reg::kMonNvar);
      snr = read(reg::kMonSnr);
      if (read(reg::kMonNvar) == nvar) break;
    }
    for (int pol = 0; pol < 2; ++pol) {
      const char name = pol ? 'Y' : 'X';
      const FrameSums &sums = point.sums(number, pol);
      if (sums.symbols != kFrameData || sums.scale() < 0.5)
        throw std::runtime_error(format("%s: frame 0x%04x pol %c has %d data symbols at the demapper input, scale "
                                        "%.3f against the transmitted symbols",
                                        stimulus.c_str(), number, name, sums.symbols, sums.scale()));
      const double reference = sums.snr_db();
      double bias_db = 0.0, spread = 0.0;
      Band nvar_band{0.0, 0.0}, snr_band{0.0, 0.0};
      bands(reference, &bias_db, &spread, &nvar_band, &snr_band);
      const uint32_t n = (nvar >> (16 * pol)) & 0xffff;
      const int code = static_cast<int16_t>((snr >> (16 * pol)) & 0xffff);
      const double from_nvar = n ? 10.0 * std::log10(32768.0 / n) : 99.0;
      const double reported = code / 16.0;
      std::printf("INFO reading %d pol %c frame 0x%04x: MON_NVAR %u (%.2f dB), MON_SNR %.2f dB, decision point "
                  "%.2f dB (scale %.4f, bias %+.3f dB, spread %.4f), channel %.2f dB\n",
                  taken, name, number, n, from_nvar, reported, reference, sums.scale(), bias_db, spread, esn0);
      std::printf("RESULT monitor pol %c nvar_db %.3f snr_db %.3f reference_db %.3f channel_db %.2f scale %.4f\n",
                  name, from_nvar, reported, reference, esn0, sums.scale());
      if (n != nvar_of_sum(sums.nearest))
        misses.push_back(format("%s: MON_NVAR.%c %u, the demapper rule gives %u for frame 0x%04x", stimulus.c_str(),
                                name, n, nvar_of_sum(sums.nearest), number));
      if (code != snr_code(n))
        misses.push_back(format("%s: MON_SNR.%c %d for MON_NVAR %u, conversion gives %d", stimulus.c_str(), name, code,
                                n, snr_code(n)));
      if (!nvar_band.holds(from_nvar))
        misses.push_back(format("%s: MON_NVAR.%c %u reads %.2f dB, expected %.2f .. %.2f dB (decision point %.2f dB)",
                                stimulus.c_str(), name, n, from_nvar, nvar_band.low, nvar_band.high, reference));
      if (!snr_band.holds(reported))
        misses.push_back(format("%s: MON_SNR.%c reads %.2f dB, expected %.2f .. %.2f dB (decision point %.2f dB)",
                                stimulus.c_str(), name, reported, snr_band.low, snr_band.high, reference));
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
    // campus has no compensator and MON_CD reads 0
    if (cd_now != (kCampus ? 0 : cd))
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

// Y offset of the carrier-phase unit modulo a quarter turn, read from the rotation it applies to
// each polarization, and the window phase reports
class OffsetTrace {
 public:
  explicit OffsetTrace(VerilatedContext *context) {
    const char *parts[4] = {"xi", "xq", "yi", "yq"};
    in_valid_ = Probe(context, "foe_valid");
    in_index_ = Probe(context, "foe_index");
    out_valid_ = Probe(context, "cpr_valid");
    out_index_ = Probe(context, "cpr_index");
    for (int i = 0; i < 4; ++i) {
      in_[i] = Probe(context, std::string("foe_") + parts[i]);
      out_[i] = Probe(context, std::string("cpr_") + parts[i]);
    }
    report_valid_ = Probe(context, "cpr_phase_valid");
    report_ = Probe(context, "cpr_phase_x");
    for (auto &pol : ring_) pol.resize(kRing);
    ring_index_.assign(kRing, ~0u);
  }

  bool ok() const {
    bool all = in_valid_.ok() && in_index_.ok() && out_valid_.ok() && out_index_.ok() && report_valid_.ok() &&
               report_.ok();
    for (int i = 0; i < 4; ++i) all = all && in_[i].ok() && out_[i].ok();
    return all;
  }

  void sample(uint64_t cycle, bool active) {
    if (in_valid_.value()) {
      const uint32_t index = static_cast<uint32_t>(in_index_.value());
      for (int lane = 0; lane < kP + 1; ++lane) {
        const uint32_t slot = (index + lane) & (kRing - 1);
        ring_index_[slot] = index + lane;
        for (int pol = 0; pol < 2; ++pol)
          ring_[pol][slot] = {static_cast<double>(in_[2 * pol].field(lane, 12)),
                              static_cast<double>(in_[2 * pol + 1].field(lane, 12))};
      }
    }
    if (out_valid_.value()) {
      const uint32_t index = static_cast<uint32_t>(out_index_.value());
      for (int lane = 0; lane < kP + 1; ++lane) {
        const uint32_t i = index + lane;
        if ((i >> 5) != window_) {
          close_window(cycle, active);
          window_ = i >> 5;
        }
        const uint32_t slot = i & (kRing - 1);
        if (ring_index_[slot] != i) continue;
        for (int pol = 0; pol < 2; ++pol) {
          const std::complex<double> out(static_cast<double>(out_[2 * pol].field(lane, 12)),
                                         static_cast<double>(out_[2 * pol + 1].field(lane, 12)));
          sum_[pol] += out * std::conj(ring_[pol][slot]);
        }
        ++count_;
      }
    }
    if (active && report_valid_.value()) reports.emplace_back(cycle, static_cast<int>(report_.value()));
  }

  // offset moves seen at the carrier-phase output, with the cycle and the step (in pi/16)
  std::vector<std::pair<uint64_t, int>> moves;
  std::vector<std::pair<uint64_t, int>> reports;
  double worst_residual = 0.0;  // distance of the applied difference from a coarse step, in steps

 private:
  static constexpr uint32_t kRing = 1u << 13;

  void close_window(uint64_t cycle, bool active) {
    if (active && count_ == 32) {
      // out = in turned by -phase, so the Y phase minus the X phase is arg(x) - arg(y)
      const double steps = (std::arg(sum_[0]) - std::arg(sum_[1])) / (M_PI / 16);
      const long rounded = std::lround(steps);
      worst_residual = std::fmax(worst_residual, std::fabs(steps - static_cast<double>(rounded)));
      const int offset = static_cast<int>(((rounded % 8) + 8) % 8);
      if (offset_ >= 0 && offset != offset_) moves.emplace_back(cycle, ((offset - offset_ + 12) % 8) - 4);
      offset_ = offset;
    }
    sum_[0] = sum_[1] = 0.0;
    count_ = 0;
  }

  Probe in_valid_, in_index_, in_[4], out_valid_, out_index_, out_[4], report_valid_, report_;
  std::vector<std::complex<double>> ring_[2];
  std::vector<uint32_t> ring_index_;
  uint32_t window_ = ~0u;
  std::complex<double> sum_[2];
  int count_ = 0;
  int offset_ = -1;
};

// mean of the unwrapped reports in (at + gap, at + gap + span] less the mean in [at - gap - span, at - gap), in rad
double report_step(const std::vector<std::pair<uint64_t, int>> &reports, uint64_t at, uint64_t gap, uint64_t span,
                   bool *ok) {
  double before = 0.0, after = 0.0, unwrapped = 0.0;
  int count_before = 0, count_after = 0;
  int previous = -1;
  for (const auto &r : reports) {
    if (r.first + gap + span < at) continue;
    if (r.first > at + gap + span) break;
    if (previous >= 0) unwrapped += static_cast<int16_t>(static_cast<uint16_t>(r.second - previous));
    previous = r.second;
    if (r.first + gap < at) {
      before += unwrapped;
      ++count_before;
    } else if (r.first > at + gap) {
      after += unwrapped;
      ++count_after;
    }
  }
  *ok = count_before * 8 >= static_cast<int>(span) && count_after * 8 >= static_cast<int>(span);
  if (!*ok) return 0.0;
  return (after / count_after - before / count_before) * 2.0 * M_PI / 65536.0;
}

struct MoveRun {
  uint64_t track_cycle = 0;
  uint64_t bits = 0;
  uint64_t errors = 0;
  uint32_t slips_counted = 0;
  int quadrant_changes[2] = {0, 0};
  double phase_rms[2] = {0.0, 0.0};
  double phase_peak[2] = {0.0, 0.0};
  double frame_phase_peak[2] = {0.0, 0.0};
  std::vector<std::pair<uint64_t, int>> moves;
  std::vector<double> report_jumps;  // signed with the move
  double quiet_rms = 0.0;
  double worst_residual = 0.0;
  double ber() const { return bits ? static_cast<double>(errors) / static_cast<double>(bits) : 1.0; }
};

// BER, slips, offset moves and report steps over the frames from first on
MoveRun move_run(const ChannelConfig &cfg, uint64_t cycles, uint16_t first, int frames, const std::string &stimulus) {
  MoveRun run;
  Link link(cfg.seed, cfg, cycles);
  Bench &b = *link.bench;
  SymbolAccount &account = *link.account;
  DecisionPoint point(link.context.get(), link.stream.frames);
  OffsetTrace trace(link.context.get());
  if (!point.ok() || !trace.ok()) throw std::runtime_error("demapper, carrier-phase or report probes missing");
  point.measure(first, frames);
  bool active = false;
  b.on_sample = [&] {
    if (b.in_reset()) return;
    point.sample(b.cycle());
    trace.sample(b.cycle(), active);
  };
  account.window_of = [first, frames](uint16_t number) {
    return static_cast<uint16_t>(number - first) < frames ? 0 : -1;
  };
  link.acquire((1u << 19) / kP, stimulus);
  run.track_cycle = b.cycle();

  const uint64_t limit = cycles;
  uint32_t slips_start = 0;
  bool counting = false;
  while (true) {
    if (b.cycle() > limit)
      throw std::runtime_error(format("%s: frame 0x%04x not passed by cycle %llu", stimulus.c_str(),
                                      static_cast<uint16_t>(first + frames), static_cast<unsigned long long>(limit)));
    link.run(64);
    const int last = account.last_number();
    if (last < 0) continue;
    const uint16_t ahead = static_cast<uint16_t>(static_cast<uint16_t>(last) - first);
    // the trace and the slip count start one frame ahead of the measured frames
    if (!counting && ahead >= 0x10000 - 2) {
      counting = true;
      active = true;
      slips_start = link.read(reg::kCntCprFs) & 0xffff;
    }
    if (ahead < 0x8000 && ahead >= frames - 1) break;
  }
  if (!counting) throw std::runtime_error(format("%s: TRACK after the first measured frame", stimulus.c_str()));
  active = false;
  run.slips_counted = (link.read(reg::kCntCprFs) & 0xffff) - slips_start;
  const uint32_t state = link.read(reg::kStatus) & reg::kStatusStateMask;
  if (state != reg::kStateTrack) throw std::runtime_error(format("%s: sequencer left TRACK", stimulus.c_str()));
  if (account.gaps() != 0) throw std::runtime_error(format("%s: frames missing from the sequence", stimulus.c_str()));

  point.flush();
  run.bits = account.window_bits[0][cfg.mod];
  run.errors = account.window_errors[0][cfg.mod];
  for (int pol = 0; pol < 2; ++pol) {
    run.quadrant_changes[pol] = point.quadrant_changes(pol);
    run.phase_rms[pol] = point.phase_rms(pol);
    run.phase_peak[pol] = point.phase_peak(pol);
    run.frame_phase_peak[pol] = point.frame_phase_peak(pol);
  }
  run.moves = trace.moves;
  run.worst_residual = trace.worst_residual;

  // Reports take a move of the offset about 44 cycles before the carrier-phase output shows it at
  // P = 8 (the search against the output latency), and the offset moves at most every 256 cycles.
  const uint64_t lead = 44, gap = 16, span = 64;
  for (const auto &move : trace.moves) {
    bool ok = false;
    const double step = report_step(trace.reports, move.first - lead, gap, span, &ok);
    if (ok) run.report_jumps.push_back(move.second > 0 ? step : -step);
  }
  double square = 0.0;
  int quiet = 0;
  if (!trace.reports.empty()) {
    for (uint64_t at = trace.reports.front().first + 1024; at + 1024 < trace.reports.back().first; at += 1024) {
      bool near = false;
      for (const auto &move : trace.moves) near = near || (move.first + 1024 > at && at + 1024 > move.first);
      bool ok = false;
      const double step = near ? 0.0 : report_step(trace.reports, at, gap, span, &ok);
      if (!ok) continue;
      square += step * step;
      ++quiet;
    }
  }
  run.quiet_rms = quiet ? std::sqrt(square / quiet) : 0.0;
  return run;
}

void print_move_run(const char *label, const MoveRun &run) {
  std::printf("INFO %s: TRACK at cycle %llu, BER %.4e (%llu errors in %llu bits), CNT_CPR_FS slips %u, quadrant "
              "changes X %d Y %d\n",
              label, static_cast<unsigned long long>(run.track_cycle), run.ber(),
              static_cast<unsigned long long>(run.errors), static_cast<unsigned long long>(run.bits),
              run.slips_counted, run.quadrant_changes[0], run.quadrant_changes[1]);
  std::printf("INFO %s: phase error at the demapper input X %.4f rad rms (window peak %.3f, frame peak %.3f), Y %.4f "
              "rad rms (window peak %.3f, frame peak %.3f)\n",
              label, run.phase_rms[0], run.phase_peak[0], run.frame_phase_peak[0], run.phase_rms[1],
              run.phase_peak[1], run.frame_phase_peak[1]);
  double mean = 0.0, worst = 0.0;
  for (double j : run.report_jumps) {
    mean += j;
    worst = std::fmax(worst, std::fabs(j));
  }
  if (!run.report_jumps.empty()) mean /= static_cast<double>(run.report_jumps.size());
  int up = 0, down = 0;
  for (const auto &m : run.moves) (m.second > 0 ? up : down) += 1;
  std::printf("INFO %s: %zu offset moves (%d up, %d down), report step at a move %+.4f rad mean in the direction "
              "of the move, %.4f rad worst, %.4f rad rms away from moves, applied difference within %.3f of a coarse "
              "step\n",
              label, run.moves.size(), up, down, mean, worst, run.quiet_rms, run.worst_residual);
}

// penalty of a moving Y phase against the same channel without the move
void phase_move(const PlusArgs &opt, std::vector<std::string> &misses) {
  const uint64_t seed = static_cast<uint64_t>(opt.num("seed", 1));
  const Modulation mod = opt.num("mod", 1) != 0 ? kQam16 : kQpsk;
  const double esn0 = opt.num("esn0", 13.9);
  const int frames = static_cast<int>(opt.num("frames", 64));
  const double peak = opt.num("peak_turns", 0.25) * 2.0 * M_PI;
  const double rise = opt.num("rise_frames", 4.0) * kFrameLen;
  const double ramp = opt.num("ramp_turns_per_frame", 0.0) * 2.0 * M_PI / kFrameLen;
  const double max_penalty = opt.num("max_penalty", 0.05);
  const std::string stimulus =
      format("%s at %.1f dB, seed %llu, Y phase %s", mod == kQpsk ? "DP-QPSK" : "DP-16QAM", esn0,
             static_cast<unsigned long long>(seed),
             ramp != 0.0 ? format("ramp %.4f turn per frame", ramp * kFrameLen / (2.0 * M_PI)).c_str()
                         : format("0 to %.3f turn and back, %.1f frames each way", peak / (2.0 * M_PI),
                                  rise / kFrameLen).c_str());

  ChannelConfig cfg = link_config(seed, mod, esn0, opt.num("freq", 0.0), opt.num("ppm", 0.0),
                                  static_cast<int>(opt.num("cd", 0)));
  // the gain is taken before the move starts, so both records are equal up to it
  cfg.gain_symbols = 1u << 17;
  const uint64_t cycles = (1u << 19) / kP + static_cast<uint64_t>(frames + 8) * kFrameCycles;

  // a first pass to TRACK places the measured frames, which start two frames after it
  const ChannelConfig still_cfg = cfg;
  uint16_t first = 0;
  {
    Link probe_link(seed, still_cfg, cycles);
    probe_link.acquire((1u << 19) / kP, stimulus + ", still");
    const uint64_t track_symbol = probe_link.bench->cycle() * kP;
    const uint64_t from = track_symbol + 2 * kFrameLen;
    const size_t frame_index = (static_cast<size_t>(cfg.start_position) + from) / kFrameLen + 1;
    first = static_cast<uint16_t>(cfg.first_frame + frame_index);
    cfg.y_phase_from = frame_index * kFrameLen - static_cast<size_t>(cfg.start_position);
  }
  std::printf("INFO measured frames 0x%04x to 0x%04x, Y phase moves from transmitted symbol %zu\n", first,
              static_cast<uint16_t>(first + frames - 1), cfg.y_phase_from);
  const MoveRun still = move_run(still_cfg, cycles, first, frames, stimulus + ", still");
  print_move_run("still", still);

  ChannelConfig moving_cfg = cfg;
  moving_cfg.y_phase_on = true;
  moving_cfg.y_phase_rate = ramp != 0.0 ? ramp : peak / rise;
  moving_cfg.y_phase_peak = ramp != 0.0 ? 0.0 : peak;
  const MoveRun moving = move_run(moving_cfg, cycles, first, frames, stimulus);
  print_move_run("moving", moving);
  if (moving.track_cycle != still.track_cycle)
    misses.push_back(format("%s: TRACK at cycle %llu with the move and %llu without, the records differ before it",
                            stimulus.c_str(), static_cast<unsigned long long>(moving.track_cycle),
                            static_cast<unsigned long long>(still.track_cycle)));

  const double still_db = theory_esn0_db(mod, still.ber());
  const double moving_db = theory_esn0_db(mod, moving.ber());
  const double penalty = still_db - moving_db;
  std::printf("RESULT phase_move penalty_db %.4f ber_still %.4e ber_moving %.4e slips_still %u slips_moving %u "
              "quadrant_changes_moving %d %d offset_moves %zu\n",
              penalty, still.ber(), moving.ber(), still.slips_counted, moving.slips_counted,
              moving.quadrant_changes[0], moving.quadrant_changes[1], moving.moves.size());
  if (penalty > max_penalty)
    misses.push_back(format("%s: BER %.4e against %.4e without the move, penalty %.3f dB (limit %.2f dB)",
                            stimulus.c_str(), moving.ber(), still.ber(), penalty, max_penalty));
  for (const MoveRun *run : {&still, &moving}) {
    const char *label = run == &still ? "without the move" : "with the move";
    if (run->slips_counted)
      misses.push_back(format("%s: %u slips in CNT_CPR_FS %s", stimulus.c_str(), run->slips_counted, label));
    if (run->quadrant_changes[0] || run->quadrant_changes[1])
      misses.push_back(format("%s: quadrant of the demapper input changes %d times on X and %d on Y %s",
                              stimulus.c_str(), run->quadrant_changes[0], run->quadrant_changes[1], label));
  }
}

}  // namespace

bool is_monitor_test(const std::string &test) {
  return test == "monitor_accuracy" || test == "slip_rate" || test == "phase_move";
}

int run_monitor_test(const std::string &test, const std::string &name, int argc, char **argv) {
  g_argc = argc;
  g_argv = argv;
  const PlusArgs opt(argc, argv);
  std::vector<std::string> misses;
  try {
    if (test == "monitor_accuracy") monitor_accuracy(opt, misses);
    if (test == "slip_rate") slip_rate(opt, misses);
    if (test == "phase_move") phase_move(opt, misses);
  } catch (const std::exception &e) {
    std::printf("FAIL %s (%s)\n", name.c_str(), e.what());
    return 1;
  }
  for (const auto &miss : misses) std::printf("MISS %s\n", miss.c_str());
  if (!misses.empty()) {
    std::printf("FAIL %s (%zu checks missed, first: %s)\n", name.c_str(), misses.size(),
                misses.front().c_str());
    return 1;
  }
  std::printf("PASS %s\n", name.c_str());
  return 0;
}

}  // namespace sbr
