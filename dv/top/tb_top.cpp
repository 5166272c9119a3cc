#include <cmath>
#include <cstdio>
#include <cstdlib>
#include <functional>
#include <map>
#include <memory>
#include <string>

#include "ber.h"
#include "bench.h"
#include "channel/channel.h"
#include "model_check.h"
#include "plusargs.h"
#include "probe.h"
#include "regs.h"
#include "tests_control.h"
#include "tests_accuracy.h"
#include "tests_campus.h"
#include "tests_loops.h"
#include "tests_corner.h"
#include "tests_units.h"
#include "tests_monitors.h"
#include "verilated.h"

#include "build.h"

namespace sbr {
int dgd_test(int argc, char **argv, const std::string &name);
}

using namespace sbr;

namespace {

int g_argc = 0;
char **g_argv = nullptr;

std::unique_ptr<VerilatedContext> make_context() {
  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(g_argc, g_argv);
  context->fatalOnError(false);
  return context;
}

using Args = PlusArgs;

struct Result {
  bool pass = false;
  std::string reason;
};

Result fail_with(const std::string &reason) { return {false, reason}; }

// reads the id and build registers and checks them against the register map
std::string check_identity(Bench &b) {
  int resp = -1;
  const uint32_t id = b.read(reg::kId, &resp);
  char buf[128];
  if (b.failed()) return b.failure();
  if (resp != reg::kRespOkay || id != reg::kIdValue) {
    std::snprintf(buf, sizeof buf, "ID read 0x%08x resp %d, expected 0x%08x OKAY", id, resp, reg::kIdValue);
    return buf;
  }
  const uint32_t build = b.read(reg::kBuild, &resp);
  const uint32_t expect = static_cast<uint32_t>(kP) | (SBR_VARIANT << 8) | (static_cast<uint32_t>(kNtaps) << 16);
  if (resp != reg::kRespOkay || build != expect) {
    std::snprintf(buf, sizeof buf, "BUILD read 0x%08x resp %d, expected 0x%08x OKAY", build, resp, expect);
    return buf;
  }
  return "";
}

ChannelConfig awgn_config(uint64_t seed, Modulation mod, double esn0_db) {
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

// the model tests take an optional differential group delay, which makes the adaptation shift
// taps, an optional dispersion, which the compensator is set to, and an optional sampling offset
ChannelConfig model_config(const Args &args, uint64_t seed, Modulation mod) {
  ChannelConfig cfg = awgn_config(seed, mod, args.num("esn0", mod == kQpsk ? 12.0 : 18.0));
  const double dgd_ps = args.num("dgd_ps", 0);
  if (dgd_ps != 0) {
    cfg.dgd_on = true;
    cfg.dgd_ps = dgd_ps;
  }
  const int cd = static_cast<int>(args.num("cd_ps_nm", 0));
  if (cd != 0) {
    cfg.cd_on = true;
    cfg.cd_ps_nm = cd;
  }
  if (args.has("ppm")) {
    cfg.sampling_on = true;
    cfg.ppm = args.num("ppm", 0);
  }
  return cfg;
}

// the dispersion target, and for QPSK an optional active tap count committed at once
std::string set_model_options(Bench &b, const Args &args, Modulation mod) {
  const int cd = static_cast<int>(args.num("cd_ps_nm", 0));
  if (b.write(reg::kCdTarget, static_cast<uint16_t>(cd)) != reg::kRespOkay) return "CD_TARGET write refused";
  const int ntaps = static_cast<int>(args.num("ntaps", kNtaps));
  if (mod != kQpsk || ntaps == kNtaps) return "";
  if (b.write(reg::kShadow, reg::shadow(0, ntaps, reg::mu_acq_reset(kP))) != reg::kRespOkay)
    return "SHADOW write refused";
  if (b.write(reg::kCommit, reg::kCommitImm) != reg::kRespOkay) return "immediate commit refused";
  return "";
}

// starts acquisition with the given modulation
std::string start_acquisition(Bench &b, Modulation mod) {
  if (mod == kQpsk) {
    const int resp = b.write(reg::kCtrl, reg::kCtrlAcqStart);
    if (resp != reg::kRespOkay) return "CTRL write refused";
    return "";
  }
  if (b.write(reg::kShadow, reg::shadow(1, kNtaps, reg::mu_acq_reset(kP))) != reg::kRespOkay)
    return "SHADOW write refused";
  if (b.write(reg::kCommit, reg::kCommitImm) != reg::kRespOkay) return "immediate commit refused";
  return "";
}

Result smoke(const Args &args) {
  const uint64_t seed = static_cast<uint64_t>(args.num("seed", 1));
  const uint64_t cycles = static_cast<uint64_t>(args.num("cycles", 20000));
  auto context = make_context();
  Bench b(context.get(), kP, seed);

  Channel ch(awgn_config(seed, kQpsk, 12.0));
  const auto stream = ch.run((cycles + 200) * kP);
  b.feed(&stream);

  // one signature per unit-boundary bus, taken while its valid is high, to locate a dependence
  // on the initial state
  struct Bus {
    const char *name;
    const char *valid;
    std::vector<const char *> data;
    uint64_t sig = 0xcbf29ce484222325ull;
    uint64_t first = 0;
  };
  std::vector<Bus> buses = {
      {"fe", "fe_valid", {"fe_xi", "fe_xq", "fe_yi", "fe_yq"}},
      {"cdc", "pre_valid", {"pre_xi", "pre_xq", "pre_yi", "pre_yq"}},
      {"tr", "tr_valid", {"tr_index", "tr_xi", "tr_xq", "tr_yi", "tr_yq"}},
      {"eqa", "eqa_taps_load", {"eqa_taps"}},
      {"eq", "eq_valid", {"eq_index", "eq_xi", "eq_xq", "eq_yi", "eq_yq"}},
      {"foe", "foe_valid", {"foe_index", "foe_xi", "foe_xq", "foe_yi", "foe_yq"}},
      {"cpr", "cpr_valid", {"cpr_index", "cpr_xi", "cpr_xq", "cpr_yi", "cpr_yq"}},
      {"fs", "fs_valid", {"fs_index", "fs_xi", "fs_xq", "fs_yi", "fs_yq"}},
      {"dmap", "m_axis_tvalid", {"m_axis_tdata", "m_axis_tuser"}},
  };
  std::map<std::string, Probe> probes;
  auto probe = [&](const char *n) -> Probe & {
    auto it = probes.find(n);
    if (it == probes.end()) it = probes.emplace(n, Probe(context.get(), n)).first;
    return it->second;
  };
  b.on_sample = [&] {
    if (b.in_reset()) return;
    for (auto &bus : buses) {
      if (!probe(bus.valid).ok() || !probe(bus.valid).value()) continue;
      if (!bus.first) bus.first = b.cycle();
      for (const char *d : bus.data) {
        const Probe &pr = probe(d);
        for (int k = 0; k * 16 < pr.bits(); ++k)
          bus.sig = (bus.sig ^ static_cast<uint64_t>(pr.field(k, std::min(16, pr.bits() - 16 * k), false))) *
                    0x100000001b3ull;
      }
    }
  };
  b.reset(5 + static_cast<int>(seed % 16));
  std::string err = check_identity(b);
  if (!err.empty()) return fail_with(err);
  err = start_acquisition(b, kQpsk);
  if (!err.empty()) return fail_with(err);

  uint32_t last_state = 99;
  uint64_t next_print = 1000;
  while (b.cycle() < cycles && !b.failed()) {
    b.run(500);
    if (b.cycle() >= next_print) {
      std::printf("INFO cycle %llu control %016llx all %016llx\n", static_cast<unsigned long long>(b.cycle()),
                  static_cast<unsigned long long>(b.control_signature()),
                  static_cast<unsigned long long>(b.signature()));
      next_print += 1000;
    }
    int resp = 0;
    const uint32_t status = b.read(reg::kStatus, &resp);
    if (resp != reg::kRespOkay) b.fail("STATUS read refused");
    if ((status & reg::kStatusStateMask) != last_state) {
      last_state = status & reg::kStatusStateMask;
      std::printf("INFO cycle %llu state %s\n", static_cast<unsigned long long>(b.cycle()), reg::state_name(last_state));
    }
  }
  std::printf("INFO control %016llx signature %016llx beats %llu frames %llu\n",
              static_cast<unsigned long long>(b.control_signature()), static_cast<unsigned long long>(b.signature()),
              static_cast<unsigned long long>(b.sink().beats()), static_cast<unsigned long long>(b.sink().frames()));
  for (const auto &bus : buses)
    std::printf("INFO bus %s %016llx first valid at cycle %llu\n", bus.name, static_cast<unsigned long long>(bus.sig),
                static_cast<unsigned long long>(bus.first));
  if (b.failed()) return fail_with(b.failure());
  return {true, ""};
}

Result awgn(const Args &args, Modulation mod) {
  const uint64_t seed = static_cast<uint64_t>(args.num("seed", 1));
  const double target_ber = 1e-2;
  const double esn0 = args.num("esn0", theory_esn0_db(mod, target_ber));
  const int frames = static_cast<int>(args.num("frames", 16));
  const double max_penalty = args.num("max_penalty", 0.2);
  const uint64_t acq_symbols = static_cast<uint64_t>(args.num("acq_symbols", 1 << 18));
  const int rde_dwell = static_cast<int>(args.num("rde_dwell", 0));
  // the margin is 16,000 symbols at every P
  const uint64_t acq_cycles = (acq_symbols + 16000) / kP;
  const uint64_t total = acq_cycles + static_cast<uint64_t>(frames + 3) * kFrameLen / kP + 2000;

  auto context = make_context();
  Bench b(context.get(), kP, seed);
  b.watchdog = total + 5000;
  b.trace_axil = static_cast<int>(args.num("trace_axil", 0));

  Channel ch(awgn_config(seed, mod, esn0));
  const auto stream = ch.run((total + 200) * kP);
  BerMeter meter(stream.frames, 1);
  FILE *dump = nullptr;
  const std::string dump_path = args.get("dump", "");
  if (!dump_path.empty()) dump = std::fopen(dump_path.c_str(), "wb");
  std::vector<int> lane_frames(kP + 1, 0);
  b.sink().on_frame = [&](const RxFrame &f) {
    meter.frame(f);
    if (f.start_lane >= 0) ++lane_frames[f.start_lane];
    if (dump) {
      std::fputc(f.mod, dump);
      for (int pol = 0; pol < 2; ++pol) std::fwrite(f.llr[pol].data(), 1, f.llr[pol].size(), dump);
    }
  };
  b.feed(&stream);
  b.reset(8);
  std::string err = check_identity(b);
  if (!err.empty()) return fail_with(err);
  if (rde_dwell) {
    const uint32_t timeouts = b.read(reg::kSeqTo4);
    if (b.write(reg::kSeqTo4, (timeouts & 0xffff0000u) | static_cast<uint32_t>(rde_dwell)) != reg::kRespOkay)
      return fail_with("SEQ_TO4 write refused");
  }
  err = start_acquisition(b, mod);
  if (!err.empty()) return fail_with(err);
  const uint64_t start = b.cycle();
  std::printf("INFO es/n0 %.2f dB, theory BER %.3e\n", esn0, theory_ber(mod, esn0));

  // STATUS is read back to back until TRACK, because CPR can last only 17 cycles
  uint32_t state = 99;
  uint64_t locked_cycle = 0;
  while (!b.failed() && static_cast<int>(meter.frames_measured()) < frames) {
    if (locked_cycle) b.run(256);
    const uint32_t status = b.read(reg::kStatus);
    if ((status & reg::kStatusStateMask) != state) {
      state = status & reg::kStatusStateMask;
      std::printf("INFO cycle %llu state %s\n", static_cast<unsigned long long>(b.cycle() - start),
                  reg::state_name(state));
      if (state == reg::kStateTrack && !locked_cycle) locked_cycle = b.cycle() - start;
    }
    if (b.sink().frames() == 0 && b.cycle() - start > acq_cycles) {
      char buf[128];
      std::snprintf(buf, sizeof buf, "no LLR frame within %llu symbols (state %s)",
                    static_cast<unsigned long long>(acq_symbols), reg::state_name(state));
      return fail_with(buf);
    }
    if (b.cycle() - start > total) break;
  }
  if (dump) std::fclose(dump);

  // lane of the frame-sync beat in which each frame starts
  std::string lanes;
  int lanes_seen = 0;
  for (int m = 0; m <= kP; ++m) {
    lanes += " " + std::to_string(lane_frames[m]);
    lanes_seen += lane_frames[m] != 0;
  }
  std::printf("INFO frames per start lane:%s\n", lanes.c_str());
  std::printf("INFO frames start in %d of %d lanes\n", lanes_seen, kP + 1);
  if (b.failed()) return fail_with(b.failure());
  if (meter.unmatched() || meter.sequence_breaks()) return fail_with(meter.note());
  if (meter.modulation_errors()) return fail_with("TUSER modulation differs from the transmitted frame");
  if (static_cast<int>(meter.frames_measured()) < frames)
    return fail_with("only " + std::to_string(meter.frames_measured()) + " frames measured");

  const double ber = meter.ber();
  const double eff = ber > 0 ? theory_esn0_db(mod, ber) : 99.0;
  const double penalty = esn0 - eff;
  const double first_sof_symbols = static_cast<double>(b.sink().first_sof_cycle() - start) * kP;
  std::printf("INFO first frame at %.0f symbols, tx frame %d, BER %.4e over %llu bits, penalty %.3f dB\n",
              first_sof_symbols, meter.first_frame_number(), ber, static_cast<unsigned long long>(meter.bits()),
              penalty);
  if (penalty > max_penalty) {
    char buf[128];
    std::snprintf(buf, sizeof buf, "BER %.3e, penalty %.2f dB over theory, limit %.2f dB", ber, penalty, max_penalty);
    return fail_with(buf);
  }
  return {true, ""};
}

struct RegField {
  uint32_t addr;
  uint32_t mask;   // writable bits
  uint32_t reset;  // value after rst_n
};

// campus reads its dispersion and scan fields as zero and ignores writes to them, except CD_TARGET,
// which sets the lag of its clock tone
std::vector<RegField> rw_registers() {
  const bool campus = SBR_VARIANT != 0;
  return {
      {reg::kFeSkewInt, 0x3f3f3f3f, 0},
      {reg::kFeSkewFrac, 0x1f1f1f1f, 0},
      {reg::kFeCfg, 0xf1f, 10 | (1 << 4) | (2 << 8)},
      {reg::kLosCfg, 0xffff, 256},
      {reg::kCdTarget, 0xffffu, 0},
      {reg::kCdStep, campus ? 0 : 0xffffffffu, campus ? 0 : 50 | (256u << 16)},
      {reg::kScanRange, campus ? 0 : 0xffffffffu, campus ? 0 : 0xec78 | (0x1388u << 16)},
      {reg::kScanStep, campus ? 0 : 0xffffffffu, campus ? 0 : 170 | (static_cast<uint32_t>(16384 / kP) << 16)},
      {reg::kTrCfg, 0xf0f, 3 | (9 << 8)},
      {reg::kEqaCfg, 0xffffffff, 0x8000 | (16u << 16)},
      {reg::kFoeCfg, 0xf1f, 16 | (6 << 8)},
      {reg::kCprFsCfg, 0xff07, 3 | (3 << 8) | (4 << 12)},
      {reg::kSeqTo0, campus ? 0x0000ffffu : 0xffffffffu, campus ? 4 : 4 | (256u << 16)},
      {0x044, campus ? 0xffff0000u : 0xffffffffu, campus ? 32u << 16 : 2048 | (32u << 16)},
      {0x048, 0xffffffff, 128 | (128u << 16)},
      {0x04c, 0xffffffff, 64 | (64u << 16)},
      {reg::kSeqTo4, 0xffffffff, reg::track_dwell_reset(kP) << 16},
      {reg::kHealth, 0x01ffffffu, reg::kHealthReset},
      {reg::kShadow, 0xff3f01, reg::shadow(0, kNtaps, reg::mu_acq_reset(kP))},
      {reg::kIrqEnable, campus ? 0x77ffu : 0x7fffu, 0},
  };
}

// register map: reset values, read back, byte lanes, reserved bits, SLVERR cases, a second reset
Result registers(const Args &args) {
  const uint64_t seed = static_cast<uint64_t>(args.num("seed", 1));
  auto context = make_context();
  Bench b(context.get(), kP, seed);
  Prng rng(seed * 31 + 7);
  b.reset(6);
  char buf[200];
  auto check_resets = [&](const char *when) -> std::string {
    for (const auto &r : rw_registers()) {
      int resp = -1;
      const uint32_t v = b.read(r.addr, &resp);
      if (resp != reg::kRespOkay || v != r.reset) {
        std::snprintf(buf, sizeof buf, "%s: register 0x%03x reads 0x%08x resp %d, expected 0x%08x", when, r.addr, v,
                      resp, r.reset);
        return buf;
      }
    }
    const struct {
      uint32_t addr, value;
    } fixed[] = {{reg::kCtrl, 0},
                 {reg::kCmtStatus, 0},
                 {reg::kCmtApplied, 0},
                 {reg::kActive, reg::shadow(0, kNtaps, reg::mu_acq_reset(kP))},
                 {reg::kIrqStatus, 0},
                 {reg::kSeqInfo, 0},
                 {reg::kMonSnr, 0x7fff7fff}};
    for (const auto &f : fixed) {
      int resp = -1;
      const uint32_t v = b.read(f.addr, &resp);
      if (resp != reg::kRespOkay || v != f.value) {
        std::snprintf(buf, sizeof buf, "%s: register 0x%03x reads 0x%08x resp %d, expected 0x%08x", when, f.addr, v,
                      resp, f.value);
        return buf;
      }
    }
    return "";
  };
  std::string err = check_identity(b);
  if (err.empty()) err = check_resets("after reset");
  if (!err.empty()) return fail_with(err);

  // read back with random data, reserved bits read zero
  for (int round = 0; round < 3 && err.empty(); ++round) {
    for (const auto &r : rw_registers()) {
      const uint32_t data = static_cast<uint32_t>(rng.next());
      if (b.write(r.addr, data) != reg::kRespOkay) {
        std::snprintf(buf, sizeof buf, "write to 0x%03x refused", r.addr);
        return fail_with(buf);
      }
      const uint32_t v = b.read(r.addr);
      if (v != (data & r.mask)) {
        std::snprintf(buf, sizeof buf, "0x%03x wrote 0x%08x, read 0x%08x, expected 0x%08x", r.addr, data, v,
                      data & r.mask);
        return fail_with(buf);
      }
    }
  }

  // byte lanes: only enabled bytes change
  for (const auto &r : rw_registers()) {
    const uint32_t before = b.read(r.addr);
    const uint32_t data = static_cast<uint32_t>(rng.next());
    const uint32_t strb = static_cast<uint32_t>(rng.below(16));
    if (b.write(r.addr, data, strb) != reg::kRespOkay) return fail_with("strobed write refused");
    uint32_t lanes = 0;
    for (int k = 0; k < 4; ++k)
      if (strb >> k & 1) lanes |= 0xffu << (8 * k);
    const uint32_t expect = ((before & ~lanes) | (data & lanes)) & r.mask;
    const uint32_t v = b.read(r.addr);
    if (v != expect) {
      std::snprintf(buf, sizeof buf, "0x%03x strobe 0x%x wrote 0x%08x over 0x%08x, read 0x%08x, expected 0x%08x",
                    r.addr, strb, data, before, v, expect);
      return fail_with(buf);
    }
  }

  // unmapped and read-only addresses
  const uint32_t unmapped[] = {0x00c, 0x058, 0x07c, 0x094, 0x110, 0x138, 0x158, 0x188, 0x200, 0xffc};
  for (uint32_t a : unmapped) {
    int resp = -1;
    const uint32_t v = b.read(a, &resp);
    if (resp != reg::kRespSlverr || v != 0) {
      std::snprintf(buf, sizeof buf, "read of unmapped 0x%03x gave 0x%08x resp %d, expected 0 SLVERR", a, v, resp);
      return fail_with(buf);
    }
    if (b.write(a, 0xffffffff) != reg::kRespSlverr) {
      std::snprintf(buf, sizeof buf, "write to unmapped 0x%03x not SLVERR", a);
      return fail_with(buf);
    }
  }
  const uint32_t read_only[] = {reg::kId, reg::kBuild, reg::kCmtStatus, reg::kCmtApplied, reg::kActive,
                                reg::kStatus, reg::kFrame, reg::kMonSnr};
  for (uint32_t a : read_only) {
    const uint32_t before = b.read(a);
    if (b.write(a, ~before) != reg::kRespSlverr) {
      std::snprintf(buf, sizeof buf, "write to read-only 0x%03x not SLVERR", a);
      return fail_with(buf);
    }
    if (a != reg::kStatus && a != reg::kFrame && b.read(a) != before) {
      std::snprintf(buf, sizeof buf, "write to read-only 0x%03x changed it", a);
      return fail_with(buf);
    }
  }
  // address bits 1:0 are ignored
  if (b.read(reg::kId + 3) != reg::kIdValue) return fail_with("ID read at offset 3 differs");

  // one commit outstanding: the second is refused
  if (b.write(reg::kCommit, 0x0100) != reg::kRespOkay) return fail_with("first commit refused");
  if (b.write(reg::kCommit, 0x0200) != reg::kRespSlverr) return fail_with("second commit while pending not SLVERR");
  const uint32_t cmt = b.read(reg::kCmtStatus);
  if ((cmt & 0xffff) != 0x0100 || !(cmt >> 16 & 1)) {
    std::snprintf(buf, sizeof buf, "CMT_STATUS 0x%08x after a commit for frame 0x100", cmt);
    return fail_with(buf);
  }
  if ((b.read(reg::kCommit) & 0xffff) != 0x0100) return fail_with("COMMIT changed by a refused request");

  // a second reset, then accesses right after it
  b.run(static_cast<uint64_t>(rng.below(7)));
  b.reset(3 + static_cast<int>(rng.below(5)));
  err = check_resets("after a second reset");
  if (!err.empty()) return fail_with(err);
  if (b.failed()) return fail_with(b.failure());
  return {true, ""};
}

// every unit model against the design's own unit-boundary buses; one result line per unit
int model_units(const Args &args, const std::string &name) {
  const uint64_t seed = static_cast<uint64_t>(args.num("seed", 1));
  const uint64_t cycles = static_cast<uint64_t>(args.num("cycles", 20000));
  auto context = make_context();
  Bench b(context.get(), kP, seed);
  const Modulation mod = args.num("mod", 0) != 0 ? kQam16 : kQpsk;
  Channel ch(model_config(args, seed, mod));
  const auto stream = ch.run((cycles + 200) * kP);
  ModelCheck check(b, kP, kNtaps, SBR_VARIANT == 0);
  check.eqa_mode_delay = static_cast<int>(args.num("eqa_mode_delay", 0));
  b.on_sample = [&] { check.sample(); };
  b.feed(&stream);
  b.reset(6);
  std::string err = set_model_options(b, args, mod);
  if (err.empty()) err = start_acquisition(b, mod);
  while (err.empty() && b.cycle() < cycles && !b.failed()) b.run(1000);

  // a unit still without output (dmap, as campus locks later) extends the run to two frames past its first beat
  const uint64_t cycles_limit = static_cast<uint64_t>(args.num("cycles_limit", 3 * cycles));
  auto silent = [&] {
    for (const auto &u : check.units())
      if (u.active && u.beats == 0) return true;
    return false;
  };
  if (err.empty() && silent()) {
    while (silent() && b.cycle() < cycles_limit && !b.failed()) b.run(256);
    if (!b.failed()) b.run(2 * kFrameLen / kP);
  }
  if (err.empty() && b.failed()) err = b.failure();
  int failures = 0;
  for (const auto &u : check.units()) {
    const std::string line = name + "_" + u.name;
    if (!err.empty()) {
      std::printf("FAIL %s (%s)\n", line.c_str(), err.c_str());
      ++failures;
    } else if (!u.failure.empty()) {
      std::printf("FAIL %s (%s)\n", line.c_str(), u.failure.c_str());
      ++failures;
    } else if (u.beats == 0) {
      std::printf("FAIL %s (no output beat to compare)\n", line.c_str());
      ++failures;
    } else {
      std::printf("PASS %s\n", line.c_str());
    }
    std::printf("INFO %s compared %llu beats by cycle %llu\n", line.c_str(), static_cast<unsigned long long>(u.beats),
                static_cast<unsigned long long>(b.cycle()));
    for (const auto &n : u.notes) std::printf("INFO %s also: %s\n", line.c_str(), n.c_str());
  }
  return failures ? 1 : 0;
}

// the closed-loop model on the design's ADC samples and control outputs, every LLR beat compared
Result model_chain(const Args &args) {
  const uint64_t seed = static_cast<uint64_t>(args.num("seed", 7));
  const uint64_t frames = static_cast<uint64_t>(args.num("frames", 4));
  const uint64_t cycles = static_cast<uint64_t>(args.num("cycles", 80000));
  auto context = make_context();
  Bench b(context.get(), kP, seed);
  const Modulation mod = args.num("mod", 0) != 0 ? kQam16 : kQpsk;
  Channel ch(model_config(args, seed, mod));
  const auto stream = ch.run((cycles + 200) * kP);
  ChainCheck chain(b, kP, SBR_VARIANT);
  b.on_sample = [&] { chain.sample(); };
  b.feed(&stream);
  b.reset(6);
  std::string err = set_model_options(b, args, mod);
  if (err.empty()) err = start_acquisition(b, mod);
  if (!err.empty()) return fail_with(err);
  while (b.cycle() < cycles && !b.failed() && !chain.failed() && chain.frames() < frames) b.run(500);
  std::printf("INFO model chain: %llu beats and %llu frames equal, cycle %llu\n",
              static_cast<unsigned long long>(chain.beats()), static_cast<unsigned long long>(chain.frames()),
              static_cast<unsigned long long>(b.cycle()));
  if (b.failed()) return fail_with(b.failure());
  if (chain.failed()) return fail_with(chain.failure());
  if (chain.frames() < frames) {
    char buf[160];
    std::snprintf(buf, sizeof buf, "%llu of %llu frames by cycle %llu", static_cast<unsigned long long>(chain.frames()),
                  static_cast<unsigned long long>(frames), static_cast<unsigned long long>(b.cycle()));
    return fail_with(buf);
  }
  return {true, ""};
}

}  // namespace

int main(int argc, char **argv) {
  g_argc = argc;
  g_argv = argv;
  const Args args(argc, argv);
  const std::string test = args.get("test", "smoke");
  const std::string name = args.get("name", test);
  if (test == "model") return model_units(args, name);
  if (is_control_test(test)) return run_control_test(test, name, argc, argv);
  if (is_accuracy_test(test)) return run_accuracy_test(test, name, argc, argv);
  if (is_corner_test(test)) return run_corner_test(test, name, argc, argv);
  if (is_unit_test(test)) return run_unit_test(test, name, argc, argv);
  if (is_monitor_test(test)) return run_monitor_test(test, name, argc, argv);
  if (test == "dgd") return dgd_test(argc, argv, name);
  if (test == "dispersion") return dispersion_test(argc, argv, name);
  if (test == "latency") return latency_test(argc, argv, name);
  if (test == "campus_registers") return campus_registers_test(argc, argv, name);
  if (test == "loops") return loops_test(argc, argv, name);
  if (test == "wires") {
    auto context = make_context();
    Bench b(context.get(), kP, 1);
    context->scopesDump();
    return 0;
  }
  Result r;
  if (test == "smoke")
    r = smoke(args);
  else if (test == "registers")
    r = registers(args);
  else if (test == "awgn_qpsk")
    r = awgn(args, kQpsk);
  else if (test == "awgn_16qam")
    r = awgn(args, kQam16);
  else if (test == "model_chain")
    r = model_chain(args);
  else
    r = fail_with("unknown test");
  if (r.pass)
    std::printf("PASS %s\n", name.c_str());
  else
    std::printf("FAIL %s (%s)\n", name.c_str(), r.reason.c_str());
  return r.pass ? 0 : 1;
}
