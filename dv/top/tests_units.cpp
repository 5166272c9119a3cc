#include "tests_units.h"

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <memory>
#include <sstream>
#include <string>
#include <vector>

#include "ber.h"
#include "bench.h"
#include "channel/channel.h"
#include "model_check.h"
#include "plusargs.h"
#include "probe.h"
#include "regs.h"
#include "verilated.h"

#include "build.h"

namespace sbr {
namespace {

using Options = PlusArgs;

constexpr uint32_t kFeSkewIntAddr = 0x010;
constexpr uint32_t kFeSkewFracAddr = 0x014;
constexpr uint32_t kFeCfgAddr = 0x018;
constexpr uint32_t kFsStatusAddr = 0x10c;
constexpr uint32_t kStatusFoeDone = 1u << 10;
constexpr uint32_t kStateFoe = 5;
constexpr int kLlrMax = 31;
constexpr int kBandEdge = 88;
constexpr double kCdgA = 2.3079967e-7;

double foe_hz(uint32_t mon) { return static_cast<double>(static_cast<int32_t>(mon)) * kSymbolRate / 16777216.0; }

std::unique_ptr<VerilatedContext> new_context(int argc, char **argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  return context;
}

std::vector<std::string> split(const std::string &text, char separator) {
  std::vector<std::string> parts;
  std::stringstream stream(text);
  std::string part;
  while (std::getline(stream, part, separator))
    if (!part.empty()) parts.push_back(part);
  return parts;
}

std::vector<double> numbers(const Options &o, const std::string &key, size_t count, double fallback) {
  std::vector<double> values(count, fallback);
  const auto parts = split(o.get(key, ""), ',');
  for (size_t k = 0; k < parts.size() && k < count; ++k) values[k] = std::atof(parts[k].c_str());
  return values;
}

struct RegWrite {
  uint64_t cycle = 0;
  uint32_t addr = 0;
  uint32_t value = 0;
};

// "addr:value,..." or, with a cycle, "cycle:addr:value,..."
std::vector<RegWrite> writes(const Options &o, const std::string &key, bool timed) {
  std::vector<RegWrite> list;
  for (const auto &item : split(o.get(key, ""), ',')) {
    const auto fields = split(item, ':');
    if (fields.size() != (timed ? 3u : 2u)) continue;
    RegWrite w;
    size_t k = 0;
    if (timed) w.cycle = std::strtoull(fields[k++].c_str(), nullptr, 0);
    w.addr = static_cast<uint32_t>(std::strtoul(fields[k++].c_str(), nullptr, 0));
    w.value = static_cast<uint32_t>(std::strtoul(fields[k].c_str(), nullptr, 0));
    list.push_back(w);
  }
  return list;
}

int8_t clip_code(double v) { return static_cast<int8_t>(std::max(-128.0, std::min(127.0, std::round(v)))); }

// lane skew, DC and I/Q imbalance on the ADC codes, lanes XI, XQ, YI, YQ
void impair_lanes(ChannelOutput &s, const Options &o) {
  const auto delay = numbers(o, "lane_delay", 4, 0);
  const auto dc = numbers(o, "dc", 4, 0);
  const auto gain = numbers(o, "iq_gain", 2, 1.0);
  const auto phase = numbers(o, "iq_phase", 2, 0.0);
  const size_t n = s.lanes[0].size();
  for (int pol = 0; pol < 2; ++pol) {
    if (gain[pol] == 1.0 && phase[pol] == 0.0) continue;
    auto &in_phase = s.lanes[2 * pol];
    auto &quadrature = s.lanes[2 * pol + 1];
    for (size_t k = 0; k < n; ++k)
      quadrature[k] = clip_code(gain[pol] * (std::sin(phase[pol]) * in_phase[k] + std::cos(phase[pol]) * quadrature[k]));
  }
  for (int lane = 0; lane < 4; ++lane) {
    auto &codes = s.lanes[lane];
    if (dc[lane] != 0.0)
      for (auto &c : codes) c = clip_code(c + dc[lane]);
    const size_t shift = static_cast<size_t>(delay[lane]);
    if (shift) {
      codes.insert(codes.begin(), shift, 0);
      codes.resize(n);
    }
  }
}

ChannelConfig unit_channel(const Options &o) {
  ChannelConfig cfg;
  cfg.seed = static_cast<uint64_t>(o.num("seed", 1));
  cfg.mod = o.num("mod", 0) != 0 ? kQam16 : kQpsk;
  cfg.first_frame = static_cast<uint16_t>(o.num("first_frame", 0x1000 + cfg.seed * 77));
  cfg.start_position = static_cast<int>((cfg.seed * 1237) % kFrameLen);
  cfg.awgn_on = true;
  cfg.esn0_db = o.num("esn0", cfg.mod == kQpsk ? 12.0 : 18.0);
  cfg.rms_codes = o.num("rms_codes", 32.0);
  if (o.has("cd")) {
    cfg.cd_on = true;
    cfg.cd_ps_nm = o.num("cd", 0);
  }
  if (o.has("freq")) {
    cfg.freq_on = true;
    cfg.freq_hz = o.num("freq", 0);
  }
  if (o.has("ppm")) {
    cfg.sampling_on = true;
    cfg.ppm = o.num("ppm", 0);
  }
  if (o.has("dgd_ps")) {
    cfg.dgd_on = true;
    cfg.dgd_ps = o.num("dgd_ps", 0);
  }
  if (o.has("switch_at")) {
    cfg.switch_enable = true;
    cfg.switch_frame = static_cast<uint16_t>(cfg.first_frame + static_cast<int>(o.num("switch_at", 0)));
    cfg.switch_mod = cfg.mod == kQpsk ? kQam16 : kQpsk;
  }
  cfg.link_swap = o.num("swap", 0) != 0;
  cfg.link_conj = o.num("conj", 0) != 0;
  cfg.link_quadrant = static_cast<int>(o.num("quadrant", 0)) & 3;
  if (o.has("y_quarters")) {
    PhaseStep turn;
    turn.quarters = static_cast<int>(o.num("y_quarters", 0)) & 3;
    turn.pols = 2;
    cfg.phase_steps.push_back(turn);
  }
  // a half turn of one pilot on both polarizations, "frame:pilot"
  const auto flip = split(o.get("pilot_flip", ""), ':');
  if (flip.size() == 2) {
    PhaseStep turn;
    const int frame = std::atoi(flip[0].c_str());
    const int pilot = std::atoi(flip[1].c_str());
    turn.first = static_cast<size_t>(frame * kFrameLen - cfg.start_position + kTrainLen + kPilotSpacing * pilot);
    turn.length = 1;
    turn.quarters = 2;
    turn.pols = 3;
    cfg.phase_steps.push_back(turn);
  }
  return cfg;
}

struct LaneStats {
  double sum[4] = {0, 0, 0, 0};
  double square[4] = {0, 0, 0, 0};
  double cross[2] = {0, 0};
  uint64_t count = 0;
};

// the unit models named in +units against their boundary buses, with the stated checks that the
// options ask for
std::string unit_model(const Options &o, int argc, char **argv) {
  const ChannelConfig cfg = unit_channel(o);
  const Modulation mod = cfg.mod;
  const uint64_t cycles = static_cast<uint64_t>(o.num("cycles", 20000));
  const uint64_t measure = static_cast<uint64_t>(o.num("measure", 2000));
  Channel channel(cfg);
  auto stream = channel.run((cycles + 400) * kP);
  impair_lanes(stream, o);

  auto context = new_context(argc, argv);
  Bench b(context.get(), kP, cfg.seed);
  b.watchdog = cycles + 20000;
  b.set_adc_drop(static_cast<int>(o.num("drop_percent", 0)));
  ModelCheck check(b, kP, kNtaps, SBR_VARIANT == 0);
  const auto names = split(o.get("units", "fe"), ',');
  check.select(names);
  for (const auto &n : names)
    if (!check.unit(n)) return "no model of unit " + n;

  BusReader bus(b, kP, kNtaps);
  LaneStats stats;
  uint64_t llr_top = 0, llr_floor = 0, llr_bad = 0;
  bool grid_seen = false;
  int grid[4] = {-1, -1, -1, -1};

  // each written coefficient against the float law, with the setting taken at the start of its fill
  const bool cdg_float = o.has("cdg_float");
  bool writing = false;
  int fill_setting = 0;
  double cdg_error = 0.0;
  uint64_t cdg_writes = 0;
  uint64_t acq_begin = 0;
  bool measuring = false;
  b.on_sample = [&] {
    check.sample();
    if (b.in_reset()) return;
    if (measuring && bus.flag("fe_valid")) {
      const auto lanes = bus.lanes("fe_", 2 * kP, 10);
      for (int k = 0; k < 2 * kP; ++k) {
        for (int lane = 0; lane < 4; ++lane) {
          stats.sum[lane] += lanes[lane][k];
          stats.square[lane] += static_cast<double>(lanes[lane][k]) * lanes[lane][k];
        }
        for (int pol = 0; pol < 2; ++pol)
          stats.cross[pol] += static_cast<double>(lanes[2 * pol][k]) * lanes[2 * pol + 1][k];
      }
      stats.count += 2 * kP;
    }
    if (bus.flag("m_axis_tvalid")) {
      const auto beat = bus.llr_beat();
      const int filled = beat.tuser >> 2 & 0xff;
      const bool qam = beat.tuser >> 1 & 1;
      for (int slot = 0; slot < filled; ++slot)
        for (int position = 0; position < 8; ++position) {
          if (!qam && (position % 4) > 1) continue;
          const int v = BusReader::llr_field(beat, 8 * slot + position);
          llr_top += std::abs(v) == kLlrMax;
          llr_floor += std::abs(v) == 1;
          llr_bad += v == 0 || std::abs(v) > kLlrMax;
        }
    }
    if (cdg_float) {
      const bool wr = bus.flag("cdg_wr_en");
      if (wr && !writing) fill_setting = static_cast<int>(bus.signed_number("ctl_cd_target"));
      writing = wr;
      if (wr) {
        const int k = static_cast<int>(bus.number("cdg_wr_addr"));
        const int bin = k < 128 ? k : k - 256;
        const double c = std::abs(bin) <= kBandEdge ? bin * bin : 2.0 * kBandEdge * std::abs(bin) - kBandEdge * kBandEdge;
        const double turns = fill_setting * kCdgA * c;
        const double re = static_cast<double>(bus.signed_number("cdg_wr_re"));
        const double im = static_cast<double>(bus.signed_number("cdg_wr_im"));
        const double error = std::hypot(re - 2047.0 * std::cos(2.0 * M_PI * turns), im - 2047.0 * std::sin(2.0 * M_PI * turns));
        cdg_error = std::max(cdg_error, error);
        ++cdg_writes;
      }
    }
    if (!grid_seen && bus.probe("grid_load").ok() && bus.flag("grid_load")) {
      grid_seen = true;
      grid[0] = bus.flag("grid_swap");
      grid[1] = bus.flag("grid_conj");
      grid[2] = static_cast<int>(bus.number("grid_quad_x"));
      grid[3] = static_cast<int>(bus.number("grid_quad_y"));
    }
  };

  BerMeter meter(stream.frames, 1);
  b.sink().on_frame = [&](const RxFrame &f) { meter.frame(f); };
  b.feed(&stream);
  b.reset(6);

  char buf[256];
  for (const auto &w : writes(o, "write", false))
    if (b.write(w.addr, w.value) != reg::kRespOkay) {
      std::snprintf(buf, sizeof buf, "write of 0x%08x to 0x%03x refused", w.value, w.addr);
      return buf;
    }
  if (cfg.cd_on || o.has("cd_target")) {
    const int target = static_cast<int>(o.num("cd_target", cfg.cd_ps_nm));
    if (b.write(reg::kCdTarget, static_cast<uint16_t>(static_cast<int16_t>(target))) != reg::kRespOkay)
      return "CD_TARGET write refused";
  }
  const int ntaps = static_cast<int>(o.num("ntaps", kNtaps));
  if (mod != kQpsk || ntaps != kNtaps) {
    if (b.write(reg::kShadow, reg::shadow(mod, ntaps, reg::mu_acq_reset(kP))) != reg::kRespOkay)
      return "SHADOW write refused";
    if (b.write(reg::kCommit, reg::kCommitImm) != reg::kRespOkay) return "immediate commit refused";
  }
  if (o.num("acquire", 1) != 0) {
    const uint32_t ctrl = reg::kCtrlAcqStart | (o.num("scan", 0) != 0 ? reg::kCtrlScanEn : 0);
    if (b.write(reg::kCtrl, ctrl) != reg::kRespOkay) return "CTRL write refused";
  }
  acq_begin = b.cycle();

  auto later = writes(o, "later", true);
  std::stable_sort(later.begin(), later.end(), [](const RegWrite &a, const RegWrite &c) { return a.cycle < c.cycle; });
  size_t next_write = 0;
  const bool watch_foe = o.has("foe_limit_mhz");
  bool coarse_seen = false;
  uint32_t coarse = 0;
  const int frames = static_cast<int>(o.num("frames", 0));
  const bool restart = o.has("restart_state");
  const uint32_t restart_state = static_cast<uint32_t>(o.num("restart_state", 0));
  uint64_t restart_at = 0;
  bool restarted = false;
  // a frame commit of SHADOW, sent once the first frame is out: the modulation change of the
  // channel (+switch_at) or a tap count (+commit_at with +commit_ntaps)
  bool committed = !o.has("switch_at") && !o.has("commit_at");
  const uint16_t commit_frame =
      o.has("switch_at") ? cfg.switch_frame
                         : static_cast<uint16_t>(cfg.first_frame + static_cast<int>(o.num("commit_at", 0)));
  const int commit_mod = o.has("switch_at") ? (mod == kQpsk ? 1 : 0) : mod;
  const int commit_ntaps = static_cast<int>(o.num("commit_ntaps", ntaps));
  while (!b.failed() && b.cycle() < cycles) {
    if (frames && static_cast<int>(meter.frames_measured()) >= frames) break;
    measuring = b.cycle() + measure >= cycles;
    b.run(64);

    // acquisition started again a set time after a state is first seen
    if (restart && !restarted) {
      if (!restart_at && (b.read(reg::kStatus) & reg::kStatusStateMask) == restart_state)
        restart_at = b.cycle() + static_cast<uint64_t>(o.num("restart_after", 0));
      if (restart_at && b.cycle() >= restart_at) {
        restarted = true;
        std::printf("INFO cycle %llu acquisition restarted\n", static_cast<unsigned long long>(b.cycle() - acq_begin));
        if (b.write(reg::kCtrl, reg::kCtrlAcqStart) != reg::kRespOkay) return "CTRL write refused";
      }
    }

    if (!committed && b.sink().frames() > 0) {
      committed = true;
      if (b.write(reg::kShadow, reg::shadow(commit_mod, commit_ntaps, reg::mu_acq_reset(kP))) != reg::kRespOkay ||
          b.write(reg::kCommit, commit_frame) != reg::kRespOkay)
        return "scheduled commit refused";
      std::printf("INFO cycle %llu commit for frame 0x%04x\n", static_cast<unsigned long long>(b.cycle() - acq_begin),
                  commit_frame);
    }
    while (next_write < later.size() && b.cycle() - acq_begin >= later[next_write].cycle) {
      const RegWrite &w = later[next_write++];
      if (b.write(w.addr, w.value) != reg::kRespOkay) {
        std::snprintf(buf, sizeof buf, "write of 0x%08x to 0x%03x refused", w.value, w.addr);
        return buf;
      }
    }
    if (watch_foe && !coarse_seen) {
      const uint32_t status = b.read(reg::kStatus);
      if ((status & kStatusFoeDone) && (status & reg::kStatusStateMask) > kStateFoe) {
        coarse_seen = true;
        coarse = b.read(reg::kMonFoe);
        std::printf("INFO cycle %llu coarse offset %.2f MHz\n", static_cast<unsigned long long>(b.cycle() - acq_begin),
                    foe_hz(coarse) * 1e-6);
      }
    }
  }
  // a run that ends on its frame count measures the front end after the frames
  if ((o.has("dc_limit") || o.has("iq_limit")) && stats.count == 0) {
    measuring = true;
    b.run(measure);
  }
  if (b.failed()) return b.failure();

  // unit boundaries against the models
  std::string failure;
  for (const auto &u : check.units()) {
    if (std::find(names.begin(), names.end(), u.name) == names.end()) continue;
    std::printf("INFO %s compared %llu beats\n", u.name.c_str(), static_cast<unsigned long long>(u.beats));
    for (const auto &n : u.notes) std::printf("INFO %s also: %s\n", u.name.c_str(), n.c_str());
    if (failure.empty() && !u.failure.empty()) failure = u.name + ": " + u.failure;
    if (failure.empty() && u.beats == 0) failure = u.name + ": no output beat to compare";
  }
  if (!failure.empty()) return failure;

  // front-end output statistics over the last cycles
  if (o.has("dc_limit") || o.has("iq_limit")) {
    if (stats.count == 0) return "no front-end samples measured";
    const double n = static_cast<double>(stats.count);
    for (int lane = 0; lane < 4; ++lane)
      std::printf("INFO lane %d mean %.3f rms %.1f\n", lane, stats.sum[lane] / n, std::sqrt(stats.square[lane] / n));
    const double dc_limit = o.num("dc_limit", 1e9);
    for (int lane = 0; lane < 4; ++lane)
      if (std::fabs(stats.sum[lane] / n) > dc_limit) {
        std::snprintf(buf, sizeof buf, "lane %d mean %.2f after DC removal, limit %.2f", lane, stats.sum[lane] / n,
                      dc_limit);
        return buf;
      }
    const double iq_limit = o.num("iq_limit", 1e9);
    for (int pol = 0; pol < 2; ++pol) {
      const double rho = stats.cross[pol] / std::sqrt(stats.square[2 * pol] * stats.square[2 * pol + 1]);
      const double ratio = stats.square[2 * pol + 1] / stats.square[2 * pol];
      std::printf("INFO polarization %d correlation %.4f power ratio %.4f\n", pol, rho, ratio);
      if (std::fabs(rho) > iq_limit || std::fabs(ratio - 1.0) > o.num("ratio_limit", 1e9)) {
        std::snprintf(buf, sizeof buf, "polarization %d correlation %.4f, power ratio %.4f after orthogonalization",
                      pol, rho, ratio);
        return buf;
      }
    }
  }

  if (cdg_float) {
    std::printf("INFO %llu coefficients written, largest distance to the float law %.2f\n",
                static_cast<unsigned long long>(cdg_writes), cdg_error);
    if (!cdg_writes) return "no coefficient written";
    if (cdg_error > o.num("cdg_float", 0)) {
      std::snprintf(buf, sizeof buf, "a coefficient %.2f from the float law, limit %.2f", cdg_error,
                    o.num("cdg_float", 0));
      return buf;
    }
  }

  if (o.has("llr")) {
    const std::string want = o.get("llr", "");
    std::printf("INFO LLR fields at +-%d: %llu, at +-1: %llu\n", kLlrMax, static_cast<unsigned long long>(llr_top),
                static_cast<unsigned long long>(llr_floor));
    if (llr_bad) return std::to_string(llr_bad) + " used LLR fields zero or beyond +-31";
    if (want != "floor" && !llr_top) return "no LLR at +-31";
    if (want != "top" && !llr_floor) return "no LLR at +-1";
  }

  if (o.has("grid")) {
    const auto expect = numbers(o, "grid", 4, 0);
    std::printf("INFO grid swap %d conj %d quad_x %d quad_y %d\n", grid[0], grid[1], grid[2], grid[3]);
    if (!grid_seen) return "no grid published";
    for (int k = 0; k < 4; ++k)
      if (grid[k] != static_cast<int>(expect[k])) {
        std::snprintf(buf, sizeof buf, "grid swap %d conj %d quad %d/%d, expected %d %d %d/%d", grid[0], grid[1],
                      grid[2], grid[3], static_cast<int>(expect[0]), static_cast<int>(expect[1]),
                      static_cast<int>(expect[2]), static_cast<int>(expect[3]));
        return buf;
      }
  }

  // a skew that the tap shift cannot take is reported and holds the grid back
  if (o.has("skew_beyond")) {
    const uint32_t fs_status = b.read(kFsStatusAddr);
    const int skew = static_cast<int>(fs_status & 0xfff) - ((fs_status & 0x800) ? 0x1000 : 0);
    std::printf("INFO FS_STATUS 0x%08x, grid %s\n", fs_status, grid_seen ? "published" : "never published");
    if (grid_seen) return "grid published with a polarization skew";
    if (std::abs(skew) <= static_cast<int>(o.num("skew_beyond", 0))) {
      std::snprintf(buf, sizeof buf, "FS_STATUS.POL_SKEW %d, expected beyond +-%d", skew,
                    static_cast<int>(o.num("skew_beyond", 0)));
      return buf;
    }
  }

  if (o.has("check_fail")) {
    const int seen = static_cast<int>(bus.number("fs_sts_check_fail"));
    std::printf("INFO frame-number checks failed: %d\n", seen);
    if (seen != static_cast<int>(o.num("check_fail", 0))) {
      std::snprintf(buf, sizeof buf, "%d failed frame-number checks, expected %d", seen,
                    static_cast<int>(o.num("check_fail", 0)));
      return buf;
    }
  }

  if (watch_foe) {
    if (!coarse_seen) return "FOE_DONE never seen";
    const double error = foe_hz(coarse) - cfg.freq_hz;
    if (std::fabs(error) > o.num("foe_limit_mhz", 10) * 1e6) {
      std::snprintf(buf, sizeof buf, "coarse offset %.2f MHz, applied %.2f MHz", foe_hz(coarse) * 1e-6,
                    cfg.freq_hz * 1e-6);
      return buf;
    }
  }

  if (o.has("mon_cd")) {
    const int current = static_cast<int16_t>(b.read(reg::kMonCd) & 0xffff);
    if (current != static_cast<int>(o.num("mon_cd", 0))) {
      std::snprintf(buf, sizeof buf, "MON_CD reads %d ps/nm, expected %d", current, static_cast<int>(o.num("mon_cd", 0)));
      return buf;
    }
  }

  if (!committed) return "no frame before the scheduled commit";
  if (o.has("commit_at")) {
    const uint32_t applied = b.read(reg::kCmtApplied);
    std::printf("INFO CMT_APPLIED 0x%08x\n", applied);
    if ((applied & 0xffff) != commit_frame) return "scheduled commit not applied at its frame";
  }
  if (o.has("switch_at")) {
    int switched = 0;
    for (const auto &entry : meter.frame_log)
      switched += serial_ge(entry.first, cfg.switch_frame) && entry.second == cfg.switch_mod;
    std::printf("INFO %d frames after the change with the new modulation\n", switched);
    if (!switched) return "no frame with the committed modulation";
  }

  if (frames) {
    if (meter.unmatched() || meter.sequence_breaks()) return meter.note();
    if (meter.modulation_errors()) return "TUSER modulation differs from the transmitted frame";
    if (static_cast<int>(meter.frames_measured()) < frames)
      return "only " + std::to_string(meter.frames_measured()) + " frames measured";
    std::printf("INFO %llu frames, BER %.3e\n", static_cast<unsigned long long>(meter.frames_measured()), meter.ber());
  }
  return "";
}

// one impulse per lane through the deskew, with DC removal and orthogonalization off
std::string fe_impulse(const Options &o, int argc, char **argv) {
  const auto skew = numbers(o, "skew", 4, 0);
  const auto frac = numbers(o, "frac", 4, 0);
  const uint64_t cycles = 900;
  const size_t impulse = 500 * 2 * kP + 5;
  ChannelOutput stream;
  for (auto &lane : stream.lanes) lane.assign((cycles + 50) * 2 * kP, 0);
  for (auto &lane : stream.lanes) lane[impulse] = 100;

  auto context = new_context(argc, argv);
  Bench b(context.get(), kP, 1);
  b.watchdog = cycles + 2000;
  ModelCheck check(b, kP, kNtaps, SBR_VARIANT == 0);
  check.select({"fe"});
  BusReader bus(b, kP, kNtaps);
  int64_t peak_at[4] = {-1, -1, -1, -1};
  int peak[4] = {0, 0, 0, 0};
  int64_t sample = 0;
  b.on_sample = [&] {
    check.sample();
    if (b.in_reset() || !bus.flag("fe_valid")) return;
    const auto lanes = bus.lanes("fe_", 2 * kP, 10);
    for (int k = 0; k < 2 * kP; ++k)
      for (int lane = 0; lane < 4; ++lane)
        if (std::abs(lanes[lane][k]) > peak[lane]) {
          peak[lane] = std::abs(lanes[lane][k]);
          peak_at[lane] = sample + k;
        }
    sample += 2 * kP;
  };
  b.feed(&stream);
  b.reset(6);
  uint32_t skew_int = 0, skew_frac = 0;
  for (int lane = 0; lane < 4; ++lane) {
    skew_int |= (static_cast<uint32_t>(skew[lane]) & 0x3f) << (8 * lane);
    skew_frac |= (static_cast<uint32_t>(frac[lane]) & 0x1f) << (8 * lane);
  }
  if (b.write(kFeSkewIntAddr, skew_int) != reg::kRespOkay || b.write(kFeSkewFracAddr, skew_frac) != reg::kRespOkay ||
      b.write(kFeCfgAddr, 0) != reg::kRespOkay)
    return "front-end register write refused";
  b.run(cycles - b.cycle());
  if (b.failed()) return b.failure();
  const auto *u = check.unit("fe");
  if (!u->failure.empty()) return "fe: " + u->failure;

  // the lane without delay is the reference, so the common pipeline drops out
  int reference = -1;
  for (int lane = 0; lane < 4; ++lane)
    if (skew[lane] == 0 && frac[lane] == 0) reference = lane;
  if (reference < 0) return "no lane without delay to refer to";
  char buf[200];
  for (int lane = 0; lane < 4; ++lane) {
    const int64_t expected = static_cast<int64_t>(skew[lane]) + (frac[lane] > 16 ? 1 : 0);
    const int64_t seen = peak_at[lane] - peak_at[reference];
    std::printf("INFO lane %d delay %d + %d/32: peak %d at +%lld samples\n", lane, static_cast<int>(skew[lane]),
                static_cast<int>(frac[lane]), peak[lane], static_cast<long long>(seen));
    if (peak_at[lane] < 0 || seen != expected) {
      std::snprintf(buf, sizeof buf, "lane %d impulse at +%lld samples, expected +%lld", lane,
                    static_cast<long long>(seen), static_cast<long long>(expected));
      return buf;
    }
  }
  return "";
}

// overrange counts against the codes at the ports, saturation and clear
std::string fe_overrange(const Options &o, int argc, char **argv) {
  const uint64_t seed = static_cast<uint64_t>(o.num("seed", 1));
  const uint64_t noise_cycles = 1500;
  const uint64_t flood_cycles = 65536 * 5 / (4 * 2 * kP) + 40;
  const uint64_t total = 100 + noise_cycles + 100 + flood_cycles + 200;
  Prng rng(seed);
  ChannelOutput stream;
  for (auto &lane : stream.lanes) lane.assign(total * 2 * kP, 0);
  const size_t noise_from = 100 * 2 * kP;
  const size_t noise_to = noise_from + noise_cycles * 2 * kP;
  const size_t flood_from = noise_to + 100 * 2 * kP;
  const size_t flood_to = flood_from + flood_cycles * 2 * kP;
  for (size_t n = noise_from; n < noise_to; ++n)
    for (auto &lane : stream.lanes) {
      lane[n] = clip_code(20.0 * rng.normal());
      if (rng.below(100) == 0) lane[n] = rng.bit() ? 127 : -128;
    }
  for (size_t n = flood_from; n < flood_to; ++n)
    for (int lane = 0; lane < 4; ++lane) stream.lanes[lane][n] = lane % 2 ? -128 : 127;

  auto context = new_context(argc, argv);
  Bench b(context.get(), kP, seed);
  b.watchdog = total + 2000;
  b.set_adc_drop(static_cast<int>(o.num("drop_percent", 5)));
  ModelCheck check(b, kP, kNtaps, SBR_VARIANT == 0);
  check.select({"fe"});
  BusReader bus(b, kP, kNtaps);
  uint64_t counted[4] = {0, 0, 0, 0};
  b.on_sample = [&] {
    check.sample();
    if (b.in_reset() || !bus.flag("adc_valid")) return;
    const auto adc = bus.lanes("adc_", 2 * kP, 8);
    for (int lane = 0; lane < 4; ++lane)
      for (int k = 0; k < 2 * kP; ++k) counted[lane] += adc[lane][k] == 127 || adc[lane][k] == -128;
  };
  b.feed(&stream);
  b.reset(6);

  char buf[200];
  auto counters = [&](uint32_t expect[4], const char *when) -> std::string {
    const uint32_t x = b.read(reg::kCntOvrX), y = b.read(reg::kCntOvrY);
    const uint32_t seen[4] = {x & 0xffff, x >> 16, y & 0xffff, y >> 16};
    std::printf("INFO %s: CNT_OVR_X 0x%08x CNT_OVR_Y 0x%08x\n", when, x, y);
    for (int lane = 0; lane < 4; ++lane)
      if (seen[lane] != expect[lane]) {
        std::snprintf(buf, sizeof buf, "%s: lane %d overrange count %u, expected %u", when, lane, seen[lane],
                      expect[lane]);
        return buf;
      }
    return "";
  };

  b.run(100 + noise_cycles + 50 - b.cycle());
  uint32_t expect[4];
  for (int lane = 0; lane < 4; ++lane) expect[lane] = static_cast<uint32_t>(std::min<uint64_t>(counted[lane], 65535));
  if (expect[0] == 0) return "no overrange code reached the ports";
  std::string err = counters(expect, "after noise with overrange codes");
  if (err.empty()) {
    b.run(100 + noise_cycles + 100 + flood_cycles + 50 - b.cycle());
    uint32_t full[4] = {65535, 65535, 65535, 65535};
    err = counters(full, "after a flood of overrange codes");
  }
  if (err.empty()) {
    if (b.write(reg::kCtrl, reg::kCtrlCntClear) != reg::kRespOkay) return "CTRL write refused";
    b.run(5);
    uint32_t zero[4] = {0, 0, 0, 0};
    err = counters(zero, "after CNT_CLEAR");
  }
  if (!err.empty()) return err;
  if (b.failed()) return b.failure();
  const auto *u = check.unit("fe");
  if (!u->failure.empty()) return "fe: " + u->failure;
  if (u->beats == 0) return "fe: no output beat to compare";
  return "";
}

}  // namespace

bool is_unit_test(const std::string &test) {
  return test == "unit_model" || test == "fe_impulse" || test == "fe_overrange";
}

int run_unit_test(const std::string &test, const std::string &name, int argc, char **argv) {
  const Options o(argc, argv);
  std::string err;
  if (test == "unit_model")
    err = unit_model(o, argc, argv);
  else if (test == "fe_impulse")
    err = fe_impulse(o, argc, argv);
  else
    err = fe_overrange(o, argc, argv);
  if (err.empty())
    std::printf("PASS %s\n", name.c_str());
  else
    std::printf("FAIL %s (%s)\n", name.c_str(), err.c_str());
  return err.empty() ? 0 : 1;
}

}  // namespace sbr
