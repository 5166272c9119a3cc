#include "tests_loops.h"

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <memory>
#include <string>
#include <vector>

#include "ber.h"
#include "bench.h"
#include "channel/channel.h"
#include "plusargs.h"
#include "probe.h"
#include "regs.h"
#include "verilated.h"

#include "build.h"

namespace sbr {
namespace {

constexpr int kWindow = 32;

// one acquisition step: the start level or pulse, the status it waits for, and how long each
// start took to reach it
struct Step {
  Step(const char *step_name, const Probe &start_level, const Probe &done_level)
      : name(step_name), start(start_level), done(done_level) {}
  const char *name;
  Probe start;
  Probe done;
  bool start_prev = false;
  bool done_prev = false;
  int64_t started = -1;
  std::vector<int64_t> pulls;
  int falls = 0;
  int falls_at_track = 0;

  void update(int64_t cycle) {
    const bool s = start.value() != 0;
    const bool d = done.value() != 0;
    if (s && !start_prev) started = cycle;
    if (d && !done_prev && started >= 0) {
      pulls.push_back(cycle - started);
      started = -1;
    }
    if (!d && done_prev) ++falls;
    start_prev = s;
    done_prev = d;
  }
};

double foe_word_hz(int64_t word) { return static_cast<double>(word) * kSymbolRate / 16777216.0; }
double tr_word_ppm(int64_t word) { return -static_cast<double>(word) * 1e6 / 4294967296.0; }

std::string run(const PlusArgs &o, int argc, char **argv) {
  const uint64_t seed = static_cast<uint64_t>(o.num("seed", 1));
  const Modulation mod = o.num("mod", 0) != 0 ? kQam16 : kQpsk;
  const double esn0 = o.num("esn0", mod == kQpsk ? 12.0 : 18.0);
  const uint64_t acq_cycles = static_cast<uint64_t>(o.num("acq_symbols", 1 << 20)) / kP;
  const uint64_t hold_cycles = static_cast<uint64_t>(o.num("hold_symbols", 1 << 19)) / kP;
  const double tr_limit = o.num("tr_limit", 1 << 14);
  const double settle_hz = o.num("settle_mhz", 2.0) * 1e6;
  const double track_hz = o.num("track_limit_mhz", 2.0) * 1e6;
  const double max_penalty = o.num("max_penalty", 0.7);

  ChannelConfig cfg;
  cfg.seed = seed;
  cfg.mod = mod;
  cfg.first_frame = static_cast<uint16_t>(0x2000 + seed * 91);
  cfg.start_position = static_cast<int>((seed * 2749) % kFrameLen);
  cfg.awgn_on = true;
  cfg.esn0_db = esn0;
  cfg.rms_codes = 32.0;
  cfg.sampling_on = o.has("ppm");
  cfg.ppm = o.num("ppm", 0);
  cfg.freq_on = o.has("freq");
  cfg.freq_hz = o.num("freq", 0);
  cfg.phase_noise_on = o.has("linewidth");
  cfg.linewidth_hz = o.num("linewidth", 0);
  cfg.sop_on = cfg.unitary_on = o.has("sop");
  cfg.sop_rad_s = o.num("sop", 0);

  const uint64_t total = acq_cycles + hold_cycles + 2000;
  Channel ch(cfg);
  const auto stream = ch.run((total + 200) * kP);

  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  Bench b(context.get(), kP, seed);
  b.watchdog = total + 5000;
  BerMeter meter(stream.frames, 1);
  b.sink().on_frame = [&](const RxFrame &f) { meter.frame(f); };

  auto probe = [&](const char *n) { return Probe(context.get(), n); };
  std::vector<Step> steps = {
      {"tr", probe("seq_tr_en"), probe("tr_sts_lock")},
      {"cma", probe("seq_eqa_init"), probe("eqa_sts_converged")},
      {"foe", probe("seq_foe_go"), probe("foe_sts_coarse_done")},
      {"cpr", probe("seq_cpr_en"), probe("cpr_sts_lock")},
      {"fs", probe("seq_fs_en"), probe("fs_sts_lock")},
  };
  Probe foe_freq = probe("foe_sts_freq");
  Probe tr_freq = probe("tr_sts_freq");
  Probe diverge = probe("eqa_evt_diverge");
  Probe gear = probe("seq_eqa_track");
  for (const Probe *p : {&foe_freq, &tr_freq, &diverge, &gear})
    if (!p->ok()) return "no public wire " + p->name() + " in sbr_top";
  for (const auto &s : steps)
    if (!s.start.ok() || !s.done.ok()) return std::string("no public wires for the ") + s.name + " step";

  // fine frequency after each coarse word: last cycle outside the settle band, worst error in TRACK
  int64_t start = -1;
  int64_t coarse_cycle = -1;
  double coarse_error = 0.0;
  int64_t unsettled = -1;
  int64_t track_cycle = -1;
  double hold_worst = 0.0;
  double hold_square = 0.0;
  uint64_t hold_count = 0;
  int64_t gear_cycle = -1;
  int diverge_count = 0;
  int64_t last_cycle = 0;
  b.on_sample = [&] {
    if (b.in_reset() || start < 0) return;
    const int64_t cycle = static_cast<int64_t>(b.cycle()) - start;
    last_cycle = cycle;
    const size_t coarse_before = steps[2].pulls.size();
    for (auto &s : steps) s.update(cycle);
    const double error = std::fabs(foe_word_hz(foe_freq.field(0, foe_freq.bits())) - cfg.freq_hz);
    if (steps[2].pulls.size() != coarse_before) {
      coarse_cycle = cycle;
      coarse_error = error;
      unsettled = cycle;
    }
    if (coarse_cycle >= 0 && error > settle_hz) unsettled = cycle;
    if (track_cycle >= 0 && cycle - track_cycle >= static_cast<int64_t>(hold_cycles / 2)) {
      hold_worst = std::max(hold_worst, error);
      hold_square += error * error;
      ++hold_count;
    }
    if (gear.value() && gear_cycle < 0) gear_cycle = cycle;
    if (diverge.value() && track_cycle >= 0) ++diverge_count;
  };

  b.feed(&stream);
  b.reset(8);
  if (mod == kQpsk) {
    if (b.write(reg::kCtrl, reg::kCtrlAcqStart) != reg::kRespOkay) return "CTRL write refused";
  } else {
    if (b.write(reg::kShadow, reg::shadow(1, kNtaps, reg::mu_acq_reset(kP))) != reg::kRespOkay)
      return "SHADOW write refused";
    if (b.write(reg::kCommit, reg::kCommitImm) != reg::kRespOkay) return "immediate commit refused";
  }
  start = static_cast<int64_t>(b.cycle());

  // acquisition up to TRACK
  uint32_t state = 99;
  while (!b.failed() && state != reg::kStateTrack) {
    b.run(64);
    const uint32_t now = b.read(reg::kStatus) & reg::kStatusStateMask;
    if (now != state) {
      state = now;
      std::printf("INFO cycle %lld state %s\n", static_cast<long long>(last_cycle), reg::state_name(state));
    }
    if (last_cycle > static_cast<int64_t>(acq_cycles)) {
      char buf[96];
      std::snprintf(buf, sizeof buf, "no TRACK within %llu symbols (state %s)",
                    static_cast<unsigned long long>(acq_cycles * kP), reg::state_name(state));
      return buf;
    }
  }
  if (b.failed()) return b.failure();
  track_cycle = last_cycle;
  for (auto &s : steps) s.falls_at_track = s.falls;
  const uint32_t restarts_at_track = b.read(reg::kSeqInfo) >> 16;
  const uint32_t slips_at_track = b.read(reg::kCntCprFs) & 0xffff;
  const uint64_t frames_at_track = b.sink().frames();

  // hold
  std::string lost;
  while (!b.failed() && last_cycle - track_cycle < static_cast<int64_t>(hold_cycles)) {
    b.run(256);
    const uint32_t now = b.read(reg::kStatus) & reg::kStatusStateMask;
    if (now != reg::kStateTrack && lost.empty()) {
      lost = std::string("left TRACK for ") + reg::state_name(now) + " at cycle " + std::to_string(last_cycle);
      std::printf("INFO %s\n", lost.c_str());
    }
  }
  if (b.failed()) return b.failure();
  const uint32_t seq_info = b.read(reg::kSeqInfo);
  const uint32_t slips = (b.read(reg::kCntCprFs) & 0xffff) - slips_at_track;
  const double mon_tr = tr_word_ppm(static_cast<int32_t>(b.read(reg::kMonTr)));
  const double tr_sts = tr_word_ppm(tr_freq.field(0, tr_freq.bits()));

  // report
  const double symbols_per_cycle = kP;
  for (const auto &s : steps) {
    std::printf("INFO step %s:", s.name);
    for (int64_t c : s.pulls) std::printf(" %lld cycles (%.0f symbols)", static_cast<long long>(c), c * symbols_per_cycle);
    std::printf(", %d falls in TRACK\n", s.falls - s.falls_at_track);
  }
  if (!steps[3].pulls.empty())
    std::printf("INFO carrier-phase lock after %.1f windows of %d symbols\n",
                steps[3].pulls.back() * symbols_per_cycle / kWindow, kWindow);
  if (coarse_cycle >= 0)
    std::printf("INFO coarse offset error %.3f MHz, fine tracking last outside %.2f MHz %lld cycles (%.0f symbols) "
                "after the coarse word, "
                "worst %.3f MHz and rms %.3f MHz over the second half of the hold\n",
                coarse_error * 1e-6, settle_hz * 1e-6, static_cast<long long>(unsettled + 1 - coarse_cycle),
                (unsettled + 1 - coarse_cycle) * symbols_per_cycle, hold_worst * 1e-6,
                hold_count ? std::sqrt(hold_square / static_cast<double>(hold_count)) * 1e-6 : 0.0);
  std::printf("INFO TRACK at cycle %lld (%.0f symbols), step gear at cycle %lld, first frame at %.0f symbols\n",
              static_cast<long long>(track_cycle), track_cycle * symbols_per_cycle, static_cast<long long>(gear_cycle),
              b.sink().frames() ? (static_cast<double>(b.sink().first_sof_cycle()) - start) * symbols_per_cycle : -1.0);
  std::printf("INFO held %lld cycles (%.0f symbols), %llu frames in TRACK, SEQ_INFO 0x%08x, slips %u, MON_TR %.1f ppm "
              "(tr_sts_freq %.1f ppm)\n",
              static_cast<long long>(last_cycle - track_cycle), (last_cycle - track_cycle) * symbols_per_cycle,
              static_cast<unsigned long long>(b.sink().frames() - frames_at_track), seq_info, slips, mon_tr, tr_sts);

  // verdict
  char buf[200];
  if (!lost.empty()) return lost;
  for (const auto &s : steps) {
    if (s.pulls.empty()) return std::string(s.name) + " step never completed";
    if (s.falls != s.falls_at_track) return std::string(s.name) + " status fell in TRACK";
  }
  if ((seq_info >> 16) != restarts_at_track) return "restart in TRACK";
  if (diverge_count) return "divergence in TRACK";
  if (slips) return std::to_string(slips) + " cycle slips in TRACK";
  const double tr_pull = steps[0].pulls.front() * symbols_per_cycle;
  if (tr_pull > tr_limit) {
    std::snprintf(buf, sizeof buf, "timing pull-in %.0f symbols, limit %.0f", tr_pull, tr_limit);
    return buf;
  }
  if (hold_worst > track_hz) {
    std::snprintf(buf, sizeof buf, "tracked offset %.2f MHz off, limit %.2f MHz", hold_worst * 1e-6, track_hz * 1e-6);
    return buf;
  }
  if (cfg.sampling_on && std::fabs(mon_tr - cfg.ppm) > o.num("ppm_limit", 25.0)) {
    std::snprintf(buf, sizeof buf, "MON_TR reads %.1f ppm, applied %.1f ppm", mon_tr, cfg.ppm);
    return buf;
  }
  if (meter.unmatched() || meter.sequence_breaks()) return meter.note();
  if (meter.frames_measured() < 4) return "only " + std::to_string(meter.frames_measured()) + " frames measured";
  const double ber = meter.ber();
  const double penalty = esn0 - (ber > 0 ? theory_esn0_db(mod, ber) : 99.0);
  std::printf("INFO BER %.4e over %llu bits in %llu frames, penalty %.3f dB\n", ber,
              static_cast<unsigned long long>(meter.bits()), static_cast<unsigned long long>(meter.frames_measured()),
              penalty);
  if (penalty > max_penalty) {
    std::snprintf(buf, sizeof buf, "BER %.3e, penalty %.2f dB over theory, limit %.2f dB", ber, penalty, max_penalty);
    return buf;
  }
  return "";
}

}  // namespace

int loops_test(int argc, char **argv, const std::string &name) {
  const PlusArgs o(argc, argv);
  const std::string err = run(o, argc, argv);
  if (err.empty())
    std::printf("PASS %s\n", name.c_str());
  else
    std::printf("FAIL %s (%s)\n", name.c_str(), err.c_str());
  return err.empty() ? 0 : 1;
}

}  // namespace sbr
