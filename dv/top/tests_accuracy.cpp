#include "tests_accuracy.h"

#include <cmath>
#include <complex>
#include <cstdio>
#include <cstdlib>
#include <map>
#include <memory>
#include <string>
#include <vector>

#include "ber.h"
#include "bench.h"
#include "channel/channel.h"
#include "channel_options.h"
#include "probe.h"
#include "plusargs.h"
#include "regs.h"
#include "verilated.h"

#include "build.h"

namespace sbr {
namespace {

constexpr uint32_t kSeqTo3 = 0x04c;
constexpr uint32_t kFsStatus = 0x10c;
constexpr uint32_t kStatusFoeDone = 1u << 10;
constexpr uint32_t kIrqAcqTimeout = 1u << 5;
constexpr uint32_t kStateFoe = 5;
constexpr uint32_t kStateFs = 7;
constexpr uint32_t kStateCma = 4;
constexpr int kCauseTimeout = 4;

// monitor scaling
double foe_hz(uint32_t mon) { return static_cast<double>(static_cast<int32_t>(mon)) * kSymbolRate / 16777216.0; }
double tr_ppm(uint32_t mon) { return -static_cast<double>(static_cast<int32_t>(mon)) * 1e6 / 4294967296.0; }

using Options = PlusArgs;

struct Link {
  ChannelConfig channel;
  int frames = 16;
  int skip_frames = 1;  // received frames left out ahead of the measured ones
  uint64_t acq_symbols = 1 << 18;
  bool load_cd = false;
  bool expect_lock = true;
  uint64_t idle_cycles = 0;  // run length when no lock is expected
  std::vector<std::pair<uint32_t, uint32_t>> setup;
  std::string record;
};

struct Observed {
  std::string failure;
  uint64_t frames = 0;
  uint64_t bits = 0;
  uint64_t errors = 0;
  double ber = 1.0;
  double penalty = 99.0;
  double first_frame_symbols = 0.0;
  bool coarse_seen = false;
  uint32_t coarse_foe = 0;
  bool grid_seen = false;
  int grid_swap = -1, grid_conj = -1, grid_quad_x = -1, grid_quad_y = -1;
  uint32_t status = 0, fs_status = 0, seq_info = 0, irq_status = 0;
  uint32_t fs_status_idle = 0;  // before acquisition, no grid
  uint32_t mon_foe = 0, mon_tr = 0, mon_cd = 0, cnt_cpr_fs = 0;
  double cpr_snr_db[2] = {0.0, 0.0};
  double cpr_gain[2] = {0.0, 0.0};
};

// decision-directed SNR of carrier-phase output symbols, invariant to the quadrant
double dd_snr_db(const std::vector<std::complex<double>> &r, Modulation mod, double *gain_out) {
  if (r.empty()) return 0.0;
  double power = 0.0;
  for (const auto &v : r) power += std::norm(v);
  const double scale = std::sqrt(power / static_cast<double>(r.size()));
  auto level = [&](double x) {
    if (mod == kQpsk) return x >= 0 ? 1.0 / std::sqrt(2.0) : -1.0 / std::sqrt(2.0);
    const double a = 1.0 / std::sqrt(10.0);
    return x >= 0 ? (x >= 2 * a ? 3 * a : a) : (x <= -2 * a ? -3 * a : -a);
  };
  double cross = 0.0, energy = 0.0;
  std::vector<std::complex<double>> d(r.size());
  for (size_t i = 0; i < r.size(); ++i) {
    const std::complex<double> u = r[i] / scale;
    d[i] = {level(u.real()), level(u.imag())};
    cross += (r[i] * std::conj(d[i])).real();
    energy += std::norm(d[i]);
  }
  const double gain = cross / energy;
  *gain_out = gain;
  double error = 0.0;
  for (size_t i = 0; i < r.size(); ++i) error += std::norm(r[i] - gain * d[i]);
  return 10.0 * std::log10(gain * gain * energy / error);
}

ChannelConfig base_config(uint64_t seed, Modulation mod, double esn0_db) {
  ChannelConfig cfg;
  cfg.seed = seed;
  cfg.mod = mod;
  cfg.first_frame = static_cast<uint16_t>(0x1000 + seed * 77);
  cfg.start_position = static_cast<int>((seed * 1237) % kFrameLen);
  cfg.awgn_on = true;
  cfg.esn0_db = esn0_db;
  cfg.rms_codes = 32.0;
  return cfg;
}

// impairments from the command line, each off unless given
void apply_options(const Options &o, ChannelConfig &cfg, Link &link) {
  if (o.has("cd")) {
    cfg.cd_on = true;
    cfg.cd_ps_nm = o.num("cd", 0);
    link.load_cd = true;
  }
  if (o.has("linewidth")) {
    cfg.phase_noise_on = true;
    cfg.linewidth_hz = o.num("linewidth", 0);
  }
  if (o.has("freq")) {
    cfg.freq_on = true;
    cfg.freq_hz = o.num("freq", 0);
  }
  if (o.has("ppm")) {
    cfg.sampling_on = true;
    cfg.ppm = o.num("ppm", 0);
  }
  if (o.has("sop")) {
    cfg.sop_on = true;
    cfg.unitary_on = true;
    cfg.sop_rad_s = o.num("sop", 0);
  }
  cfg.link_swap = o.num("swap", 0) != 0;
  cfg.link_conj = o.num("conj", 0) != 0;
  cfg.link_quadrant = static_cast<int>(o.num("quadrant", 0)) & 3;
  apply_static_options(o, cfg);
}

std::string start_acquisition(Bench &b, Modulation mod, int mu_track = reg::kMuTrackReset) {
  if (mod == kQpsk && mu_track == reg::kMuTrackReset)
    return b.write(reg::kCtrl, reg::kCtrlAcqStart) == reg::kRespOkay ? "" : "CTRL write refused";
  if (b.write(reg::kShadow, reg::shadow(mod == kQpsk ? 0 : 1, kNtaps, reg::mu_acq_reset(kP), mu_track)) != reg::kRespOkay)
    return "SHADOW write refused";
  if (b.write(reg::kCommit, reg::kCommitImm) != reg::kRespOkay) return "immediate commit refused";
  return "";
}

Observed run_link(const Link &link, const Options &o, int argc, char **argv) {
  Observed seen;
  const Modulation mod = link.channel.mod;
  const uint64_t acq_cycles = (link.acq_symbols + 16000) / kP;
  const uint64_t total = link.expect_lock
                             ? acq_cycles + static_cast<uint64_t>(link.frames + link.skip_frames + 2) * kFrameLen / kP + 2000
                             : link.idle_cycles;

  Channel ch(link.channel);
  const auto stream = ch.run((total + 200) * kP);
  print_static_options(link.channel, stream);
  if (!link.record.empty() && !write_record(link.record, link.channel, stream)) {
    seen.failure = "channel record not written";
    return seen;
  }
  if (o.has("record_only")) {
    seen.failure = "record only";
    return seen;
  }

  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  Bench b(context.get(), kP, link.channel.seed);
  b.watchdog = total + 5000;

  BerMeter meter(stream.frames, link.skip_frames);
  b.sink().on_frame = [&](const RxFrame &f) { meter.frame(f); };

  // ambiguity state as frame sync publishes it
  Probe grid_load(context.get(), "grid_load");
  Probe swap(context.get(), "grid_swap"), conj(context.get(), "grid_conj");
  Probe quad_x(context.get(), "grid_quad_x"), quad_y(context.get(), "grid_quad_y");
  const bool probes_ok = grid_load.ok() && swap.ok() && conj.ok() && quad_x.ok() && quad_y.ok();

  // carrier-phase output in TRACK, for the SNR at that boundary
  Probe cpr_valid(context.get(), "cpr_valid");
  const Probe cpr_lanes[4] = {Probe(context.get(), "cpr_xi"), Probe(context.get(), "cpr_xq"),
                              Probe(context.get(), "cpr_yi"), Probe(context.get(), "cpr_yq")};
  std::vector<std::complex<double>> cpr_symbols[2];
  bool tracking = false;
  const size_t max_symbols = 1 << 15;

  // equalizer input and output, carrier-phase output and decisions in TRACK, for the stage analysis
  struct Tap {
    uint8_t kind;
    int lanes;
    int width;
    Probe valid, index, parts[4];
  };
  const char *parts[4] = {"xi", "xq", "yi", "yq"};
  std::vector<std::unique_ptr<Tap>> taps;
  const std::pair<const char *, int> tapped[4] = {{"tr", 2}, {"eq", 1}, {"cpr", 1}, {"cpr_fb", 1}};
  FILE *streams = nullptr;
  uint64_t stream_beats = 0;
  const uint64_t max_stream_beats = static_cast<uint64_t>(o.num("dump_beats", 1 << 17));
  if (o.has("dump_streams")) {
    streams = std::fopen(o.get("dump_streams", "").c_str(), "wb");
    if (!streams) {
      seen.failure = "stream dump not opened";
      return seen;
    }
    for (int k = 0; k < 4; ++k) {
      const std::string bus = tapped[k].first;
      auto t = std::make_unique<Tap>();
      t->kind = static_cast<uint8_t>(k);
      t->lanes = tapped[k].second * (kP + 1);
      t->width = k == 0 ? 10 : 12;
      t->valid = Probe(context.get(), bus + "_valid");
      t->index = Probe(context.get(), bus + "_index");
      for (int i = 0; i < 4; ++i) t->parts[i] = Probe(context.get(), bus + "_" + parts[i]);
      taps.push_back(std::move(t));
    }
  }

  b.on_sample = [&] {
    if (b.in_reset()) return;
    if (streams && tracking && stream_beats < max_stream_beats) {
      for (const auto &t : taps) {
        if (!t->valid.ok() || !t->valid.value()) continue;
        const uint32_t index = static_cast<uint32_t>(t->index.value());
        std::fputc(t->kind, streams);
        std::fwrite(&index, 4, 1, streams);
        for (int i = 0; i < 4; ++i)
          for (int lane = 0; lane < t->lanes; ++lane) {
            const int16_t v = static_cast<int16_t>(t->parts[i].field(lane, t->width));
            std::fwrite(&v, 2, 1, streams);
          }
        stream_beats += t->kind == 1;
      }
    }
    if (tracking && cpr_valid.ok() && cpr_valid.value() && cpr_symbols[0].size() < max_symbols) {
      for (int lane = 0; lane < kP + 1; ++lane)
        for (int pol = 0; pol < 2; ++pol)
          cpr_symbols[pol].emplace_back(static_cast<double>(cpr_lanes[2 * pol].field(lane, 12)),
                                        static_cast<double>(cpr_lanes[2 * pol + 1].field(lane, 12)));
    }
    if (!probes_ok || seen.grid_seen || !grid_load.value()) return;
    seen.grid_seen = true;
    seen.grid_swap = static_cast<int>(swap.value());
    seen.grid_conj = static_cast<int>(conj.value());
    seen.grid_quad_x = static_cast<int>(quad_x.value());
    seen.grid_quad_y = static_cast<int>(quad_y.value());
  };

  b.feed(&stream);
  b.reset(8);
  for (const auto &w : link.setup) {
    if (b.write(w.first, w.second) != reg::kRespOkay) {
      char buf[80];
      std::snprintf(buf, sizeof buf, "write of 0x%08x to 0x%03x refused", w.second, w.first);
      seen.failure = buf;
      return seen;
    }
  }
  if (link.load_cd) {
    // one step, because no traffic is carried yet
    const uint32_t target = static_cast<uint16_t>(static_cast<int16_t>(std::lround(link.channel.cd_ps_nm)));
    if (b.write(reg::kCdTarget, target) != reg::kRespOkay || b.write(reg::kCdStep, 256u << 16) != reg::kRespOkay) {
      seen.failure = "dispersion registers refused";
      return seen;
    }
  }
  seen.fs_status_idle = b.read(kFsStatus);
  seen.failure = start_acquisition(b, mod, static_cast<int>(o.num("mu_track", reg::kMuTrackReset)));
  if (!seen.failure.empty()) return seen;
  const uint64_t start = b.cycle();
  std::printf("INFO es/n0 %.2f dB, theory BER %.3e\n", link.channel.esn0_db, theory_ber(mod, link.channel.esn0_db));

  uint32_t state = 99;
  while (!b.failed() && static_cast<int>(meter.frames_measured()) < link.frames) {
    // fast polls until lock, so that the coarse frequency is read before fine tracking moves it
    b.run(state == reg::kStateTrack ? 256 : 32);
    const uint32_t status = b.read(reg::kStatus);
    if ((status & reg::kStatusStateMask) != state) {
      state = status & reg::kStatusStateMask;
      std::printf("INFO cycle %llu state %s\n", static_cast<unsigned long long>(b.cycle() - start),
                  reg::state_name(state));
      tracking = state == reg::kStateTrack;
    }
    if (!seen.coarse_seen && (status & kStatusFoeDone) && state > kStateFoe) {
      seen.coarse_seen = true;
      seen.coarse_foe = b.read(reg::kMonFoe);
      std::printf("INFO cycle %llu coarse offset %.2f MHz\n", static_cast<unsigned long long>(b.cycle() - start),
                  foe_hz(seen.coarse_foe) * 1e-6);
    }
    if (link.expect_lock && b.sink().frames() == 0 && b.cycle() - start > acq_cycles) {
      char buf[128];
      std::snprintf(buf, sizeof buf, "no LLR frame within %llu symbols (state %s)",
                    static_cast<unsigned long long>(link.acq_symbols), reg::state_name(state));
      seen.failure = buf;
      break;
    }
    if (b.cycle() - start > total) break;
  }

  // the register reads below still run cycles, and the sampler must not write to a closed file
  if (streams) {
    std::fclose(streams);
    streams = nullptr;
  }
  seen.status = b.read(reg::kStatus);
  seen.fs_status = b.read(kFsStatus);
  seen.seq_info = b.read(reg::kSeqInfo);
  seen.irq_status = b.read(reg::kIrqStatus);
  seen.mon_foe = b.read(reg::kMonFoe);
  seen.mon_tr = b.read(reg::kMonTr);
  seen.mon_cd = b.read(reg::kMonCd);
  seen.cnt_cpr_fs = b.read(reg::kCntCprFs);
  std::printf("INFO STATUS 0x%08x FS_STATUS 0x%08x SEQ_INFO 0x%08x IRQ_STATUS 0x%08x CNT_CPR_FS 0x%08x\n",
              seen.status, seen.fs_status, seen.seq_info, seen.irq_status, seen.cnt_cpr_fs);
  std::printf("INFO MON_FOE %.3f MHz, MON_TR %.1f ppm, MON_CD %d ps/nm\n", foe_hz(seen.mon_foe) * 1e-6,
              tr_ppm(seen.mon_tr), static_cast<int16_t>(seen.mon_cd & 0xffff));
  for (int pol = 0; pol < 2; ++pol) seen.cpr_snr_db[pol] = dd_snr_db(cpr_symbols[pol], mod, &seen.cpr_gain[pol]);
  if (!cpr_symbols[0].empty())
    std::printf("INFO carrier-phase output SNR %.2f dB (X), %.2f dB (Y), gain %.1f and %.1f (unit 512), "
                "over %zu symbols in TRACK\n",
                seen.cpr_snr_db[0], seen.cpr_snr_db[1], seen.cpr_gain[0], seen.cpr_gain[1], cpr_symbols[0].size());
  if (seen.grid_seen)
    std::printf("INFO grid swap %d conj %d quad_x %d quad_y %d\n", seen.grid_swap, seen.grid_conj, seen.grid_quad_x,
                seen.grid_quad_y);
  if (!probes_ok && seen.failure.empty()) seen.failure = "grid probes missing";
  if (b.failed() && seen.failure.empty()) seen.failure = b.failure();
  if (!seen.failure.empty()) return seen;

  if (!link.expect_lock) {
    if (b.sink().frames()) seen.failure = "LLR frames leave the port";
    return seen;
  }
  if (meter.unmatched() || meter.sequence_breaks()) {
    seen.failure = meter.note();
    return seen;
  }
  if (meter.modulation_errors()) {
    seen.failure = "TUSER modulation differs from the transmitted frame";
    return seen;
  }
  seen.frames = meter.frames_measured();
  if (static_cast<int>(seen.frames) < link.frames) {
    seen.failure = "only " + std::to_string(seen.frames) + " frames measured";
    return seen;
  }
  seen.bits = meter.bits();
  seen.errors = meter.errors();
  seen.ber = meter.ber();
  seen.penalty = link.channel.esn0_db - (seen.ber > 0 ? theory_esn0_db(mod, seen.ber) : 99.0);
  seen.first_frame_symbols = static_cast<double>(b.sink().first_sof_cycle() - start) * kP;
  std::printf("INFO first frame at %.0f symbols, tx frame %d, BER %.4e over %llu bits, penalty %.3f dB\n",
              seen.first_frame_symbols, meter.first_frame_number(), seen.ber,
              static_cast<unsigned long long>(seen.bits), seen.penalty);
  std::printf("RESULT esn0 %.3f ber %.6e bits %llu errors %llu penalty %.4f\n", link.channel.esn0_db, seen.ber,
              static_cast<unsigned long long>(seen.bits), static_cast<unsigned long long>(seen.errors), seen.penalty);
  return seen;
}

std::string check_monitors(const Link &link, const Observed &seen, const Options &o) {
  char buf[200];
  const ChannelConfig &cfg = link.channel;
  // campus has no compensator, and MON_CD reads zero there by the register map's campus rule
  if (cfg.cd_on && !kCampus) {
    const int current = static_cast<int16_t>(seen.mon_cd & 0xffff);
    if (current != static_cast<int>(std::lround(cfg.cd_ps_nm))) {
      std::snprintf(buf, sizeof buf, "MON_CD reads %d ps/nm, loaded %.0f", current, cfg.cd_ps_nm);
      return buf;
    }
  }
  if (cfg.freq_on) {
    const double coarse_limit = o.num("coarse_limit_mhz", cfg.mod == kQpsk ? 10.0 : 50.0) * 1e6;
    const double track_limit = o.num("track_limit_mhz", 2.0) * 1e6;
    if (!seen.coarse_seen) return "FOE_DONE never seen";
    const double coarse = foe_hz(seen.coarse_foe);
    if (std::fabs(coarse - cfg.freq_hz) > coarse_limit) {
      std::snprintf(buf, sizeof buf, "coarse offset %.2f MHz, applied %.2f MHz", coarse * 1e-6, cfg.freq_hz * 1e-6);
      return buf;
    }
    const double tracked = foe_hz(seen.mon_foe);
    if (std::fabs(tracked - cfg.freq_hz) > track_limit) {
      std::snprintf(buf, sizeof buf, "tracked offset %.2f MHz, applied %.2f MHz", tracked * 1e-6, cfg.freq_hz * 1e-6);
      return buf;
    }
  }
  if (cfg.sampling_on) {
    const double ppm = tr_ppm(seen.mon_tr);
    if (std::fabs(ppm - cfg.ppm) > o.num("ppm_limit", 25.0)) {
      std::snprintf(buf, sizeof buf, "MON_TR reads %.1f ppm, applied %.1f ppm", ppm, cfg.ppm);
      return buf;
    }
  }
  return "";
}

// one link with its impairments, BER and penalty against theory
std::string link_test(const Options &o, int argc, char **argv) {
  const uint64_t seed = static_cast<uint64_t>(o.num("seed", 1));
  const Modulation mod = o.num("mod", 0) != 0 ? kQam16 : kQpsk;
  const double esn0 = o.num("esn0", 12.0);
  Link link;
  link.channel = base_config(seed, mod, esn0);
  apply_options(o, link.channel, link);
  link.frames = static_cast<int>(o.num("frames", 16));
  link.skip_frames = static_cast<int>(o.num("skip_frames", 1));
  link.acq_symbols = static_cast<uint64_t>(o.num("acq_symbols", 1 << 18));
  link.record = o.get("record", "");
  if (o.has("fe_cfg")) link.setup.emplace_back(reg::kFeCfg, static_cast<uint32_t>(o.num("fe_cfg", 0)));
  const Observed seen = run_link(link, o, argc, argv);
  if (!seen.failure.empty()) return seen.failure;

  std::string err = check_monitors(link, seen, o);
  if (!err.empty()) return err;
  const double max_penalty = o.num("max_penalty", 99.0);
  if (seen.penalty > max_penalty) {
    char buf[128];
    std::snprintf(buf, sizeof buf, "BER %.3e, penalty %.2f dB over theory, limit %.2f dB", seen.ber, seen.penalty,
                  max_penalty);
    return buf;
  }
  if (o.has("max_ber") && seen.ber > o.num("max_ber", 1.0)) {
    char buf[160];
    std::snprintf(buf, sizeof buf, "BER %.5f over %llu bits (%llu errors), limit %.5f, penalty %.3f dB over theory",
                  seen.ber, static_cast<unsigned long long>(seen.bits), static_cast<unsigned long long>(seen.errors),
                  o.num("max_ber", 1.0), seen.penalty);
    return buf;
  }

  // published ambiguity against the link transform
  if (o.has("swap") || o.has("conj") || o.has("quadrant")) {
    const int q = link.channel.link_quadrant & 3;
    if (!seen.grid_seen) return "no grid published";
    if (seen.grid_swap != link.channel.link_swap || seen.grid_conj != link.channel.link_conj ||
        seen.grid_quad_x != q || seen.grid_quad_y != q) {
      char buf[160];
      std::snprintf(buf, sizeof buf, "grid swap %d conj %d quad %d/%d, link swap %d conj %d quadrant %d",
                    seen.grid_swap, seen.grid_conj, seen.grid_quad_x, seen.grid_quad_y, link.channel.link_swap,
                    link.channel.link_conj, q);
      return buf;
    }
    if (!(seen.status & reg::kStatusGridValid) || (seen.fs_status & 0xfff) != 0) return "STATUS.GRID low or a skew";

    // FS_STATUS.SWAP, CONJ, QUAD_X and QUAD_Y: zero without a grid, the published state with it
    const uint32_t fields = seen.fs_status >> 16;
    const uint32_t expect = static_cast<uint32_t>(link.channel.link_swap) | static_cast<uint32_t>(link.channel.link_conj) << 1 |
                            static_cast<uint32_t>(q) << 4 | static_cast<uint32_t>(q) << 6;
    if ((seen.fs_status_idle >> 16) != 0 || fields != expect) {
      char buf[160];
      std::snprintf(buf, sizeof buf, "FS_STATUS 0x%08x without a grid and 0x%08x with it, ambiguity fields 0x%02x expected",
                    seen.fs_status_idle, seen.fs_status, expect);
      return buf;
    }
  }
  return "";
}

// offset past the unambiguous range of the coarse estimate
std::string alias_test(const Options &o, int argc, char **argv) {
  const uint64_t seed = static_cast<uint64_t>(o.num("seed", 1));
  const double fs_to = o.num("fs_to", 16);
  Link link;
  link.channel = base_config(seed, kQpsk, o.num("esn0", 12.0));
  apply_options(o, link.channel, link);
  link.expect_lock = false;
  link.idle_cycles = static_cast<uint64_t>(o.num("cycles", 45000));
  link.setup.emplace_back(kSeqTo3, (static_cast<uint32_t>(fs_to) << 16) | 64u);
  const Observed seen = run_link(link, o, argc, argv);
  if (!seen.failure.empty()) return seen.failure;

  char buf[200];
  const double f = link.channel.freq_hz;
  const double alias = f - std::copysign(kSymbolRate / 4.0, f);
  if (!seen.coarse_seen) return "FOE_DONE never seen";
  const double coarse = foe_hz(seen.coarse_foe);
  if (std::fabs(coarse - alias) > o.num("coarse_limit_mhz", 10.0) * 1e6) {
    std::snprintf(buf, sizeof buf, "coarse offset %.2f MHz, aliased offset %.2f MHz", coarse * 1e-6, alias * 1e-6);
    return buf;
  }
  const uint32_t cause = seen.seq_info & 0xf, from = seen.seq_info >> 4 & 0xf, to = seen.seq_info >> 8 & 0xf;
  if (!(seen.irq_status & kIrqAcqTimeout) || cause != kCauseTimeout || from != kStateFs || to != kStateCma) {
    std::snprintf(buf, sizeof buf, "SEQ_INFO cause %u from %s to %s, IRQ_STATUS 0x%04x; expected a frame-lock time-out",
                  cause, reg::state_name(from), reg::state_name(to), seen.irq_status);
    return buf;
  }
  if (seen.status & reg::kStatusGridValid) return "grid published";
  return "";
}

}  // namespace

bool is_accuracy_test(const std::string &test) { return test == "link" || test == "foe_alias"; }

int run_accuracy_test(const std::string &test, const std::string &name, int argc, char **argv) {
  const Options o(argc, argv);
  const std::string err = test == "link" ? link_test(o, argc, argv) : alias_test(o, argc, argv);
  if (err == "record only") {
    std::printf("INFO %s channel record written\n", name.c_str());
    return 0;
  }
  if (err.empty())
    std::printf("PASS %s\n", name.c_str());
  else
    std::printf("FAIL %s (%s)\n", name.c_str(), err.c_str());
  return err.empty() ? 0 : 1;
}

}  // namespace sbr
