#include "tests_campus.h"

#include <algorithm>
#include <cstdio>
#include <cstdlib>
#include <map>
#include <memory>
#include <set>
#include <string>
#include <vector>

#include "ber.h"
#include "bench.h"
#include "plusargs.h"
#include "probe.h"
#include "channel/channel.h"
#include "model_check.h"
#include "regs.h"
#include "verilated.h"

#include "build.h"

namespace sbr {
namespace {

constexpr int kFirstDataPosition = kTrainLen + 1;
constexpr uint32_t kScanStep = 0x02c;
constexpr uint32_t kSeqTo1 = 0x044;
constexpr uint32_t kFsStatus = 0x10c;

using Options = PlusArgs;

std::unique_ptr<VerilatedContext> new_context(int argc, char **argv) {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  return context;
}

ChannelConfig qpsk_channel(uint64_t seed, double esn0_db, Modulation mod = kQpsk) {
  ChannelConfig cfg;
  cfg.seed = seed;
  cfg.mod = mod;
  cfg.first_frame = static_cast<uint16_t>(0x2000 + seed * 53);
  cfg.start_position = static_cast<int>((seed * 1237) % kFrameLen);
  cfg.awgn_on = true;
  cfg.esn0_db = esn0_db;
  cfg.rms_codes = 32.0;
  return cfg;
}

int report(const std::string &name, const std::string &failure) {
  if (failure.empty()) {
    std::printf("PASS %s\n", name.c_str());
    return 0;
  }
  std::printf("FAIL %s (%s)\n", name.c_str(), failure.c_str());
  return 1;
}

template <typename... Values>
std::string format(const char *fmt, Values... values) {
  char buf[240];
  std::snprintf(buf, sizeof buf, fmt, values...);
  return buf;
}

int ceil_log2(int n) {
  int k = 0;
  while ((1 << k) < n) ++k;
  return k;
}

int cdc_latency(int p) {
  switch (p) {
    case 8: return 108;
    case 16: return 97;
    case 32: return 91;
    default: return 89;
  }
}

// ADC block of a data symbol to the LLR beat that carries it, from the unit latency tables
int pipeline_latency() {
  const int fe = 11;
  const int cdc = kCampus ? 0 : cdc_latency(kP);
  const int tr = 9;
  const int eq = 10 + ceil_log2(2 * kNtaps);
  const int foe = 7;
  const int cpr = 20 + 256 / kP + 4;
  const int fs = 2;
  const int dmap = 9;
  return fe + cdc + tr + eq + foe + cpr + fs + dmap;
}

// cycles that the position of one symbol in its beats can add to the pipeline figure
constexpr int kAlignmentSlack = 5;

struct Acquisition {
  uint32_t state = 99;
  uint32_t restarts = 0;
  uint64_t locked_cycle = 0;
  bool trace_frames = false;
  uint64_t traced_frames = 0;
  uint64_t traced_errors = 0;
};

// polls STATUS every 256 cycles until enough frames are measured or a limit passes
std::string run_to_frames(Bench &b, const BerMeter &meter, int frames, uint64_t start, uint64_t acq_cycles,
                          uint64_t total, Acquisition &acq) {
  while (!b.failed() && static_cast<int>(meter.frames_measured()) < frames) {
    b.run(256);
    const uint32_t status = b.read(reg::kStatus);
    const uint32_t info = b.read(reg::kSeqInfo);
    // a restart back into the same state shows only in the restart count
    if ((status & reg::kStatusStateMask) != acq.state || info >> 16 != acq.restarts) {
      acq.state = status & reg::kStatusStateMask;
      acq.restarts = info >> 16;
      std::printf("INFO cycle %llu state %s, FS_STATUS 0x%03x, IRQ_STATUS 0x%04x, SEQ_INFO 0x%08x, CNT_EQA 0x%08x\n",
                  static_cast<unsigned long long>(b.cycle() - start), reg::state_name(acq.state), b.read(kFsStatus),
                  b.read(reg::kIrqStatus), info, b.read(reg::kCntEqa));
      if (acq.state == reg::kStateTrack && !acq.locked_cycle) acq.locked_cycle = b.cycle() - start;
    }
    if (acq.trace_frames && meter.frames_measured() != acq.traced_frames) {
      std::printf("INFO cycle %llu frames %llu, %llu bit errors since the last line, state %s, MON_NVAR 0x%08x\n",
                  static_cast<unsigned long long>(b.cycle() - start),
                  static_cast<unsigned long long>(meter.frames_measured()),
                  static_cast<unsigned long long>(meter.errors() - acq.traced_errors), reg::state_name(acq.state),
                  b.read(reg::kMonNvar));
      acq.traced_frames = meter.frames_measured();
      acq.traced_errors = meter.errors();
    }
    if (b.sink().frames() == 0 && b.cycle() - start > acq_cycles) return "no LLR frame";
    if (b.cycle() - start > total) break;
  }
  return "";
}

}  // namespace

int dispersion_test(int argc, char **argv, const std::string &name) {
  const Options opt(argc, argv);
  const uint64_t seed = static_cast<uint64_t>(opt.num("seed", 21));
  const double cd = opt.num("cd", 0);
  const Modulation mod = opt.num("mod", 0) != 0 ? kQam16 : kQpsk;
  const int frames = static_cast<int>(opt.num("frames", 4));
  const double esn0 = opt.num("esn0", mod == kQpsk ? 12.0 : 18.0);
  const double max_ber = opt.num("max_ber", 1e-3);
  const uint64_t acq_symbols = static_cast<uint64_t>(opt.num("acq_symbols", 1 << 18));
  const uint64_t acq_cycles = acq_symbols / kP + 2000;
  const uint64_t total = acq_cycles + static_cast<uint64_t>(frames + 3) * kFrameLen / kP + 2000;

  auto context = new_context(argc, argv);
  Bench b(context.get(), kP, seed);
  b.watchdog = total + 5000;

  // +model=1 runs the unit models on the design's buses, to name the first unit that departs
  std::unique_ptr<ModelCheck> check;
  if (opt.num("model", 0) != 0) check = std::make_unique<ModelCheck>(b, kP, kNtaps, !kCampus);

  // +chain=1 runs the closed-loop model on the design's ADC samples and compares every LLR beat
  std::unique_ptr<ChainCheck> chain;
  if (opt.num("chain", 0) != 0) chain = std::make_unique<ChainCheck>(b, kP, SBR_VARIANT);
  if (check || chain)
    b.on_sample = [&] {
      if (check) check->sample();
      if (chain) chain->sample();
    };
  auto print_model = [&] {
    if (!check) return;
    for (const auto &u : check->units())
      std::printf("INFO model %s compared %llu beats%s%s\n", u.name.c_str(), static_cast<unsigned long long>(u.beats),
                  u.failure.empty() ? "" : ", ", u.failure.c_str());
  };

  ChannelConfig cfg = qpsk_channel(seed, esn0, mod);
  cfg.cd_on = cd != 0;
  cfg.cd_ps_nm = cd;
  const double dgd_ps = opt.num("dgd_ps", 0);
  if (dgd_ps > 0) {
    cfg.dgd_on = true;
    cfg.dgd_ps = dgd_ps;
    cfg.unitary_on = true;
  }
  // +determinant=1 requires the chain model to have steered timing from the determinant at a lag above 0
  const bool need_determinant = opt.num("determinant", 0) != 0;
  // A longer window or more frames repeat the four-frame run at the 2^18-symbol limit sample for
  // sample and then continue it.
  const uint64_t listed_record = ((1u << 18) / kP + 2000 + 7 * kFrameLen / kP + 2000 + 200) * kP;
  Channel ch(cfg);
  const auto stream = ch.run_extended(listed_record, (total + 200) * kP);
  BerMeter meter(stream.frames, 1);
  b.sink().on_frame = [&](const RxFrame &f) { meter.frame(f); };
  b.feed(&stream);
  b.reset(8);

  // in campus CD_TARGET sets the lag of the timing tone, which loads while the loop is held
  const uint32_t target = static_cast<uint32_t>(static_cast<int>(cd)) & 0xffff;
  if (b.write(reg::kCdTarget, target) != reg::kRespOkay) return report(name, "CD_TARGET write refused");
  if (b.read(reg::kCdTarget) != target)
    return report(name, format("CD_TARGET reads 0x%08x after 0x%04x was written", b.read(reg::kCdTarget), target));
  if (mod == kQpsk) {
    if (b.write(reg::kCtrl, reg::kCtrlAcqStart) != reg::kRespOkay) return report(name, "CTRL write refused");
  } else {
    if (b.write(reg::kShadow, reg::shadow(1, kNtaps, reg::mu_acq_reset(kP))) != reg::kRespOkay)
      return report(name, "SHADOW write refused");
    if (b.write(reg::kCommit, reg::kCommitImm) != reg::kRespOkay) return report(name, "immediate commit refused");
  }
  // symbols count from the handshake of the starting write
  const uint64_t start = std::max(b.aw_edge, b.w_edge);
  std::printf("INFO dispersion %.0f ps/nm, %s, es/n0 %.1f dB, theory BER %.3e\n", cd, mod == kQpsk ? "QPSK" : "16QAM",
              esn0, theory_ber(mod, esn0));

  // +frame_trace=1 prints the bit errors and MON_NVAR as the frames come
  Acquisition acq;
  acq.trace_frames = opt.num("frame_trace", 0) != 0;
  std::string err = run_to_frames(b, meter, frames, start, acq_cycles, total, acq);
  print_model();
  if (chain) {
    std::printf("INFO model chain: %llu beats and %llu frames equal%s%s\n", static_cast<unsigned long long>(chain->beats()),
                static_cast<unsigned long long>(chain->frames()), chain->failed() ? ", " : "", chain->failure().c_str());
    // the unit boundaries name the first unit that departs, also when no LLR beat came
    std::string differ;
    for (const char *boundary : {"fe", "tr", "eqa", "eq", "foe", "cpr", "cpr_fb", "fs", "grid"}) {
      const int64_t cycle = chain->first_difference(boundary);
      if (cycle >= 0) differ += format(" %s from cycle %lld", boundary, static_cast<long long>(cycle));
    }
    std::printf("INFO model chain boundaries:%s\n", differ.empty() ? " all equal" : differ.c_str());
  }
  if (!err.empty()) {
    const uint32_t status = b.read(reg::kStatus);
    std::printf("INFO STATUS 0x%08x SEQ_INFO 0x%08x FS_STATUS 0x%08x CNT_CPR_FS 0x%08x CNT_EQA 0x%08x IRQ_STATUS 0x%08x\n",
                status, b.read(reg::kSeqInfo), b.read(kFsStatus), b.read(reg::kCntCprFs), b.read(reg::kCntEqa),
                b.read(reg::kIrqStatus));
    return report(name, format("no LLR frame within %llu symbols, state %s, TR_LOCK %u, MON_TR 0x%08x",
                               static_cast<unsigned long long>(acq_cycles * kP),
                               reg::state_name(status & reg::kStatusStateMask), status >> 8 & 1, b.read(reg::kMonTr)));
  }
  if (b.failed()) return report(name, b.failure());
  if (meter.unmatched() || meter.sequence_breaks()) return report(name, meter.note());
  if (static_cast<int>(meter.frames_measured()) < frames)
    return report(name, format("only %llu of %d frames measured", static_cast<unsigned long long>(meter.frames_measured()), frames));
  if (chain) {
    if (chain->failed()) return report(name, "model chain: " + chain->failure());
    if (chain->frames() < static_cast<uint64_t>(frames))
      return report(name, format("model chain compared %llu of %d frames", static_cast<unsigned long long>(chain->frames()),
                                 frames));
  }
  if (need_determinant) {
    if (!chain) return report(name, "+determinant=1 needs +chain=1");
    const long det_steps = chain->receiver().tr_det_steps();
    const int lag = chain->receiver().tr_lag();
    std::printf("INFO dgd %.1f ps, timing lag %d, %ld loop steps on the determinant in the model\n", dgd_ps, lag,
                det_steps);
    if (lag <= 0) return report(name, format("timing lag %d, a lag above 0 was wanted", lag));
    if (det_steps == 0) return report(name, "timing never steered by the determinant");
  }
  const uint32_t status = b.read(reg::kStatus);
  const uint32_t slips = b.read(reg::kCntCprFs) & 0xffff;
  const uint64_t first_frame_symbols = (b.sink().first_sof_cycle() - start) * kP;
  std::printf("INFO locked at %llu cycles, first frame at %llu symbols, BER %.4e (%llu errors in %llu bits), "
              "%u slips\n",
              static_cast<unsigned long long>(acq.locked_cycle), static_cast<unsigned long long>(first_frame_symbols),
              meter.ber(), static_cast<unsigned long long>(meter.errors()), static_cast<unsigned long long>(meter.bits()),
              slips);
  if (first_frame_symbols > acq_symbols)
    return report(name, format("first frame after %llu symbols, limit %llu", static_cast<unsigned long long>(first_frame_symbols),
                               static_cast<unsigned long long>(acq_symbols)));
  if (!(status & reg::kStatusFsLock)) return report(name, "frame lock lost by the end of the run");
  if (meter.ber() > max_ber) return report(name, format("BER %.3e above %.1e", meter.ber(), max_ber));
  return report(name, "");
}

int latency_test(int argc, char **argv, const std::string &name) {
  const Options opt(argc, argv);
  const uint64_t seed = static_cast<uint64_t>(opt.num("seed", 9));
  const int frames = static_cast<int>(opt.num("frames", 3));
  const uint64_t acq_cycles = (1u << 18) / kP + 2000;
  const uint64_t total = acq_cycles + static_cast<uint64_t>(frames + 3) * kFrameLen / kP + 2000;

  auto context = new_context(argc, argv);
  Bench b(context.get(), kP, seed);
  b.watchdog = total + 5000;

  Channel ch(qpsk_channel(seed, 12.0));
  const auto stream = ch.run((total + 200) * kP);
  BerMeter meter(stream.frames, 0);

  // tx symbol i has its on-time sample at adc sample 2i, which enters with block i / P
  std::vector<int64_t> latencies;
  b.sink().on_frame = [&](const RxFrame &f) {
    const size_t before = meter.frame_log.size();
    meter.frame(f);
    if (meter.frame_log.size() == before) return;
    const uint16_t number = meter.frame_log.back().first;
    for (size_t k = 0; k < stream.frames.size(); ++k) {
      if (stream.frames[k].number != number) continue;
      const int64_t symbol = static_cast<int64_t>(k) * kFrameLen + kFirstDataPosition - stream.start_position;
      if (symbol >= 0) latencies.push_back(static_cast<int64_t>(f.first_cycle) - symbol / kP);
      break;
    }
  };
  b.feed(&stream);
  b.reset(8);
  if (b.write(reg::kCtrl, reg::kCtrlAcqStart) != reg::kRespOkay) return report(name, "CTRL write refused");
  const uint64_t start = b.cycle();

  Acquisition acq;
  const std::string err = run_to_frames(b, meter, frames, start, acq_cycles, total, acq);
  if (!err.empty()) return report(name, format("no LLR frame within %llu symbols", static_cast<unsigned long long>(acq_cycles * kP)));
  if (b.failed()) return report(name, b.failure());
  if (meter.unmatched() || meter.sequence_breaks()) return report(name, meter.note());

  const int low = pipeline_latency();
  const int high = low + kAlignmentSlack;
  std::printf("INFO documented latency %d to %d cycles (%d to %d symbols)\n", low, high, low * kP, high * kP);
  std::string failure;
  for (const int64_t cycles : latencies) {
    std::printf("INFO frame latency %lld cycles, %lld symbols\n", static_cast<long long>(cycles),
                static_cast<long long>(cycles * kP));
    if ((cycles < low || cycles > high) && failure.empty())
      failure = format("latency %lld cycles outside %d to %d", static_cast<long long>(cycles), low, high);
  }
  if (static_cast<int>(latencies.size()) < frames)
    return report(name, format("%zu of %d frames timed", latencies.size(), frames));
  return report(name, failure);
}

int campus_registers_test(int argc, char **argv, const std::string &name) {
  const Options opt(argc, argv);
  const uint64_t seed = static_cast<uint64_t>(opt.num("seed", 3));
  const uint64_t limit = static_cast<uint64_t>(opt.num("cycles", 30000));
  if (!kCampus) return report(name, "campus build only");

  auto context = new_context(argc, argv);
  Bench b(context.get(), kP, seed);
  b.watchdog = limit + 10000;
  Channel ch(qpsk_channel(seed, 12.0));
  const auto stream = ch.run((limit + 11000) * kP);
  // the closed-loop model follows the lag through both acquisitions
  ChainCheck chain(b, kP, SBR_VARIANT);
  b.on_sample = [&] { chain.sample(); };
  b.feed(&stream);
  b.reset(6);
  Prng rng(seed * 17 + 5);

  int resp = -1;
  const uint32_t build = b.read(reg::kBuild, &resp);
  if (resp != reg::kRespOkay || (build >> 8 & 1) != 1 || (build >> 16 & 0x3f) != 31)
    return report(name, format("BUILD reads 0x%08x resp %d, expected VARIANT 1 and NTAPS 31", build, resp));

  // dispersion and scan fields read zero and take writes with OKAY, other fields work as in metro;
  // the read-only counters and monitors refuse writes as in metro. CD_TARGET stays live for the
  // timing tone lag.
  struct Field {
    uint32_t addr, zero, live, reset;
    bool read_only;
  };
  const Field fields[] = {
      {reg::kCdTarget, 0xffff0000, 0x0000ffff, 0, false},
      {reg::kCdStep, 0xffffffff, 0, 0, false},
      {reg::kScanRange, 0xffffffff, 0, 0, false},
      {kScanStep, 0xffffffff, 0, 0, false},
      {reg::kSeqTo0, 0xffff0000, 0x0000ffff, 4, false},
      {kSeqTo1, 0x0000ffff, 0xffff0000, 32u << 16, false},
      {reg::kIrqEnable, 1u << 11, 0x77ff, 0, false},
      {reg::kMonCd, 0xffffffff, 0, 0, true},
      {reg::kCntSwap, 0xffffffff, 0, 0, true},
  };
  for (const auto &f : fields) {
    const uint32_t v = b.read(f.addr, &resp);
    if (resp != reg::kRespOkay || v != f.reset)
      return report(name, format("0x%03x reads 0x%08x resp %d after reset, expected 0x%08x", f.addr, v, resp, f.reset));
  }
  Probe cd_wire(context.get(), "ctl_cd_target");
  if (!cd_wire.ok()) return report(name, "no public wire ctl_cd_target in sbr_top");
  auto drives_target = [&](uint32_t value) -> std::string {
    const int64_t seen = cd_wire.field(0, 16);
    const int64_t expected = static_cast<int16_t>(value & 0xffff);
    if (seen == expected) return "";
    return format("ctl_cd_target is %lld with CD_TARGET 0x%04x", static_cast<long long>(seen), value & 0xffff);
  };
  std::string err = drives_target(0);
  if (!err.empty()) return report(name, err + " after reset");
  for (int round = 0; round < 3; ++round) {
    for (const auto &f : fields) {
      const uint32_t data = round == 0 ? 0xffffffff : static_cast<uint32_t>(rng.next());
      const int expected = f.read_only ? reg::kRespSlverr : reg::kRespOkay;
      if (b.write(f.addr, data) != expected)
        return report(name, format("write of 0x%08x to 0x%03x not %s", data, f.addr, f.read_only ? "SLVERR" : "OKAY"));
      if (f.addr == reg::kCdTarget) err = drives_target(data);
      if (!err.empty()) return report(name, err);
      const uint32_t v = b.read(f.addr);
      if (v != (data & f.live))
        return report(name, format("0x%03x wrote 0x%08x, read 0x%08x, expected 0x%08x", f.addr, data, v, data & f.live));
    }
  }
  if (b.write(reg::kCtrl, reg::kCtrlScanEn | reg::kCtrlIrqEn) != reg::kRespOkay) return report(name, "CTRL write refused");
  if (b.read(reg::kCtrl) != reg::kCtrlIrqEn)
    return report(name, format("CTRL reads 0x%08x after SCAN_EN and IRQ_EN were written", b.read(reg::kCtrl)));

  // acquisition with SCAN_EN and the short dispersion and scan time-outs written, which campus
  // ignores; -32 ps/nm gives a lag of 0 on this channel without dispersion
  const struct {
    uint32_t addr, data;
  } setup[] = {{reg::kCdTarget, 0xffe0},
               {reg::kCdStep, 0x00800032},
               {reg::kScanRange, 0x03e8fc18},
               {kScanStep, 0x00400011},
               {reg::kSeqTo0, (1u << 16) | 4},
               {kSeqTo1, (32u << 16) | 1},
               {reg::kIrqEnable, 0}};
  for (const auto &w : setup)
    if (b.write(w.addr, w.data) != reg::kRespOkay) return report(name, format("write to 0x%03x not OKAY", w.addr));
  if (b.write(reg::kCtrl, reg::kCtrlScanEn | reg::kCtrlAcqStart) != reg::kRespOkay)
    return report(name, "CTRL write refused");

  constexpr uint32_t kGeneratorStatus = 7u << 15;
  constexpr uint32_t kIrqScanDone = 1u << 11;
  constexpr uint32_t kIrqAcqTimeout = 1u << 5;
  auto zero_fields = [&](const char *when) -> std::string {
    const uint32_t status = b.read(reg::kStatus);
    if (status & kGeneratorStatus) return format("STATUS 0x%08x has CD_BUSY, SCAN_BUSY or SCAN_DONE set %s", status, when);
    const uint32_t irq = b.read(reg::kIrqStatus);
    if (irq & kIrqScanDone) return format("IRQ_STATUS 0x%08x has SCAN_DONE set %s", irq, when);
    const uint32_t ctrl = b.read(reg::kCtrl);
    if (ctrl & reg::kCtrlScanEn) return format("CTRL reads 0x%08x %s", ctrl, when);
    for (const auto &f : fields) {
      const uint32_t v = b.read(f.addr);
      if (v & f.zero) return format("0x%03x reads 0x%08x %s", f.addr, v, when);
    }
    return "";
  };

  std::vector<uint32_t> order;
  uint32_t state = 99;
  while (!b.failed() && b.cycle() < limit && err.empty()) {
    b.run(64);
    const uint32_t status = b.read(reg::kStatus);
    if (status & kGeneratorStatus)
      err = format("STATUS 0x%08x has CD_BUSY, SCAN_BUSY or SCAN_DONE set at cycle %llu", status,
                   static_cast<unsigned long long>(b.cycle()));
    const uint32_t now = status & reg::kStatusStateMask;
    if (now != state) {
      state = now;
      order.push_back(state);
      std::printf("INFO cycle %llu state %s\n", static_cast<unsigned long long>(b.cycle()), reg::state_name(state));
    }
    if (state == reg::kStateTrack) break;
  }
  if (b.failed()) return report(name, b.failure());
  if (!err.empty()) return report(name, err);
  std::string seen;
  for (uint32_t s : order) seen += std::string(seen.empty() ? "" : " ") + reg::state_name(s);
  for (uint32_t s : order)
    if (s == 2) return report(name, "sequencer entered CD: " + seen);
  if (order.size() < 3 || order[0] != 1 || order[1] != 3 || order[2] != 4) return report(name, "state order " + seen);
  if (state != reg::kStateTrack) return report(name, "TRACK not reached: " + seen);
  const uint32_t irq = b.read(reg::kIrqStatus);
  if (irq & kIrqAcqTimeout) return report(name, format("IRQ_STATUS 0x%08x has ACQ_TIMEOUT set", irq));
  err = zero_fields("in TRACK");
  if (!err.empty()) return report(name, err);

  // a dispersion write in TRACK starts nothing and reads back at once, and the lag holds
  // until the next acquisition, so the timing output stays equal to the model
  if (b.write(reg::kCdTarget, 0x01f4) != reg::kRespOkay || b.write(reg::kCdStep, 0x01000032) != reg::kRespOkay)
    return report(name, "dispersion write in TRACK not OKAY");
  err = drives_target(0x01f4);
  if (!err.empty()) return report(name, err + " in TRACK");
  if (b.read(reg::kCdTarget) != 0x01f4) return report(name, format("CD_TARGET reads 0x%08x in TRACK", b.read(reg::kCdTarget)));
  const uint32_t info = b.read(reg::kSeqInfo);
  b.run(2000);
  if ((b.read(reg::kStatus) & reg::kStatusStateMask) != reg::kStateTrack || b.read(reg::kSeqInfo) != info)
    return report(name, format("dispersion write in TRACK restarted acquisition, SEQ_INFO 0x%08x", b.read(reg::kSeqInfo)));
  err = zero_fields("after a dispersion write in TRACK");
  if (!err.empty()) return report(name, err);
  if (b.failed()) return report(name, b.failure());
  if (chain.failed()) return report(name, "model chain: " + chain.failure());

  // a new acquisition loads the lag of 500 ps/nm (8 samples)
  if (b.write(reg::kCtrl, reg::kCtrlAcqStart) != reg::kRespOkay) return report(name, "second ACQ_START refused");
  b.run(3000);
  if (b.failed()) return report(name, b.failure());
  std::printf("INFO model chain: %llu beats equal, timing boundary %s\n", static_cast<unsigned long long>(chain.beats()),
              chain.first_difference("tr") < 0 ? "equal" : "differs");
  if (chain.first_difference("tr") >= 0)
    return report(name, format("timing recovery output differs from the model from datapath cycle %lld",
                               static_cast<long long>(chain.first_difference("tr"))));
  return report(name, "");
}

}  // namespace sbr
