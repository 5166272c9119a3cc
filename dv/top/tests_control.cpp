#include "tests_control.h"

#include <algorithm>
#include <array>
#include <climits>
#include <cmath>
#include <cstdarg>
#include <cstdio>
#include <cstdlib>
#include <deque>
#include <functional>
#include <map>
#include <memory>
#include <stdexcept>
#include <vector>

#include "accounting.h"
#include "ber.h"
#include "bench.h"
#include "channel/channel.h"
#include "channel_options.h"
#include "model_check.h"
#include "probe.h"
#include "regs.h"
#include "plusargs.h"
#include "verilated.h"

#include "build.h"

namespace sbr {
namespace {

constexpr uint64_t kFrameCycles = kFrameLen / kP;
constexpr int kDpResetCycles = 16;
constexpr int kCommitLead = 2;

// fields used here and not in the shared register header
constexpr uint32_t kStatusTrLock = 1u << 8;
constexpr uint32_t kStatusDpRst = 1u << 20;
constexpr uint32_t kStatusLos = 1u << 19;
constexpr uint32_t kStatusUnitMask = 0x3ff00;  // TR_LOCK to SCAN_DONE
constexpr uint32_t kFsStatus = 0x10c;
constexpr uint32_t kFrameKnown = 1u << 16;
constexpr uint32_t kFrameEstimated = 1u << 17;
constexpr uint32_t kCmtPending = 1u << 16;
constexpr uint32_t kCmtSent = 1u << 17;
constexpr uint32_t kCmtLate = 1u << 18;
constexpr uint32_t kCmtOverdue = 1u << 19;
constexpr uint32_t kAppliedValid = 1u << 16;
constexpr uint32_t kAppliedImm = 1u << 17;
constexpr uint32_t kIrqCmtDone = 1u << 0;
constexpr uint32_t kIrqCmtLate = 1u << 1;
constexpr uint32_t kIrqCmtOverdue = 1u << 2;
constexpr uint32_t kIrqAcqLocked = 1u << 3;
constexpr uint32_t kIrqAcqRestart = 1u << 4;
constexpr uint32_t kIrqLos = 1u << 7;
constexpr uint32_t kIrqDpRstDone = 1u << 12;
constexpr uint32_t kIrqAll = 0x7fff;
constexpr uint32_t kCauseSoftReset = 3;
constexpr uint32_t kCauseTimeout = 4;
constexpr uint32_t kCauseFrameLost = 5;
constexpr uint32_t kCauseDiverge = 6;
constexpr uint32_t kStateTr = 3;
constexpr uint32_t kStateCma = 4;
constexpr uint32_t kStateFoe = 5;
constexpr uint32_t kStateCpr = 6;
constexpr uint32_t kStateFs = 7;
constexpr uint32_t kSeqTo2 = 0x048;
constexpr uint32_t kIrqAcqTimeout = 1u << 5;
constexpr uint32_t kIrqFrameLost = 1u << 6;
constexpr uint32_t kIrqScanDone = 1u << 11;
constexpr uint32_t kCauseLos = 7;
constexpr uint32_t kStateSettle = 1;
constexpr uint32_t kIrqDiverge = 1u << 8;
constexpr uint32_t kIrqPolSkew = 1u << 13;
constexpr uint32_t kIrqSlip = 1u << 10;
constexpr uint32_t kStatusEqaConv = 1u << 9;
constexpr uint32_t kStatusCdBusy = 1u << 15;
constexpr uint32_t kCauseStart = 1;
constexpr uint64_t kTimeUnit = reg::time_unit_cycles(kP);
constexpr uint64_t kRestartGap = 4;
constexpr uint64_t kFeNodataDelay = 11;
constexpr uint64_t kSettleSlack = 16;

int g_argc = 0;
char **g_argv = nullptr;

struct Failure : std::runtime_error {
  using std::runtime_error::runtime_error;
};

std::string format(const char *fmt, ...) {
  char buf[2048];
  va_list ap;
  va_start(ap, fmt);
  std::vsnprintf(buf, sizeof buf, fmt, ap);
  va_end(ap);
  return buf;
}

#define REQUIRE(cond, ...)                         \
  do {                                             \
    if (!(cond)) throw Failure(format(__VA_ARGS__)); \
  } while (0)

using Options = PlusArgs;

void info(const char *fmt, ...) {
  char buf[2048];
  va_list ap;
  va_start(ap, fmt);
  std::vsnprintf(buf, sizeof buf, fmt, ap);
  va_end(ap);
  std::printf("INFO %s\n", buf);
  std::fflush(stdout);
}

ChannelConfig traffic_config(uint64_t seed, Modulation mod, double esn0_db) {
  ChannelConfig cfg;
  cfg.seed = seed;
  cfg.mod = mod;
  cfg.first_frame = static_cast<uint16_t>(0x2000 + seed * 131);
  cfg.start_position = static_cast<int>((seed * 2741) % kFrameLen);
  cfg.awgn_on = true;
  cfg.esn0_db = esn0_db;
  cfg.rms_codes = 32.0;
  return cfg;
}

// one design under traffic with its channel record and symbol accounting
class Traffic {
 public:
  Traffic(uint64_t seed, const ChannelConfig &cfg, uint64_t cycles) : rng(seed * 977 + 3) {
    context.reset(new VerilatedContext);
    context->commandArgs(g_argc, g_argv);
    context->fatalOnError(false);
    bench.reset(new Bench(context.get(), kP, seed));
    bench->watchdog = cycles + 20000;
    stream = Channel(cfg).run((cycles + 400) * kP);
    account.reset(new SymbolAccount(stream.frames));
    bench->sink().on_frame = [this](const RxFrame &f) { account->frame(f); };
    bench->feed(&stream);
  }

  void check() {
    if (bench->failed()) throw Failure(bench->failure());
    if (account->failed()) throw Failure(account->error());
  }

  void run(uint64_t cycles) {
    bench->run(cycles);
    check();
  }

  uint32_t read(uint32_t addr) {
    int resp = -1;
    const uint32_t v = bench->read(addr, &resp);
    check();
    REQUIRE(resp == reg::kRespOkay, "read of 0x%03x returned SLVERR", addr);
    return v;
  }

  int write(uint32_t addr, uint32_t data) {
    const int resp = bench->write(addr, data);
    check();
    return resp;
  }

  void write_ok(uint32_t addr, uint32_t data) {
    REQUIRE(write(addr, data) == reg::kRespOkay, "write of 0x%08x to 0x%03x returned SLVERR", data, addr);
  }

  uint32_t state() { return read(reg::kStatus) & reg::kStatusStateMask; }

  // polls STATUS until the sequencer reaches the state, returns the cycle at which it was seen
  uint64_t wait_state(uint32_t want, uint64_t limit, const char *what) {
    const uint64_t start = bench->cycle();
    uint32_t s = state();
    uint32_t shown = 99;
    while (s != want) {
      REQUIRE(bench->cycle() - start < limit, "%s: state %s after %llu cycles, expected %s", what,
              reg::state_name(s), static_cast<unsigned long long>(bench->cycle() - start), reg::state_name(want));
      if (s != shown) info("cycle %llu state %s", static_cast<unsigned long long>(bench->cycle()), reg::state_name(s));
      shown = s;
      run(128);
      s = state();
    }
    info("cycle %llu state %s (%s)", static_cast<unsigned long long>(bench->cycle()), reg::state_name(s), what);
    return bench->cycle();
  }

  void wait_frames(uint64_t count, const char *what) {
    const uint64_t target = account->frames() + count;
    const uint64_t start = bench->cycle();
    const uint64_t limit = (count + 4) * kFrameCycles + 2000;
    while (account->frames() < target) {
      REQUIRE(bench->cycle() - start < limit, "%s: %llu of %llu frames within %llu cycles", what,
              static_cast<unsigned long long>(account->frames() + count - target),
              static_cast<unsigned long long>(count), static_cast<unsigned long long>(limit));
      run(64);
    }
  }

  uint16_t frame_number() {
    const uint32_t v = read(reg::kFrame);
    REQUIRE(v & kFrameKnown, "FRAME 0x%08x without KNOWN while frames flow", v);
    return static_cast<uint16_t>(v);
  }

  // waits until the frame at the equalizer input reaches the given number
  void wait_frame(uint16_t number, const char *what) {
    const uint64_t start = bench->cycle();
    while (!serial_ge(frame_number(), number)) {
      REQUIRE(bench->cycle() - start < 0x10000 * kFrameCycles, "%s: frame %u not reached", what, number);
      run(16);
    }
  }

  void acquire(Modulation mod) {
    if (mod == kQpsk) {
      write_ok(reg::kCtrl, reg::kCtrlAcqStart);
    } else {
      write_ok(reg::kShadow, reg::shadow(1, kNtaps, reg::mu_acq_reset(kP)));
      write_ok(reg::kCommit, reg::kCommitImm);
    }
  }

  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Bench> bench;
  ChannelOutput stream;
  std::unique_ptr<SymbolAccount> account;
  Prng rng;
};

// commit of a shadow setting for one frame, waited for until the last unit acknowledges
struct CommitResult {
  uint32_t applied = 0;
  uint32_t status_at_send = 0;
  bool late = false;
};

CommitResult commit_and_wait(Traffic &t, uint32_t shadow, uint16_t frame, const char *what) {
  t.write_ok(reg::kShadow, shadow);
  REQUIRE(t.write(reg::kCommit, frame) == reg::kRespOkay, "%s: commit for frame %u refused", what, frame);
  CommitResult r;
  r.status_at_send = t.read(reg::kCmtStatus);
  const uint64_t start = t.bench->cycle();
  uint32_t status = r.status_at_send;
  while (status & kCmtPending) {
    r.late = r.late || (status & kCmtLate);
    REQUIRE(t.bench->cycle() - start < 40 * kFrameCycles, "%s: commit for frame %u pending for 40 frames (0x%08x)",
            what, frame, status);
    t.run(32);
    status = t.read(reg::kCmtStatus);
  }
  r.late = r.late || (status & kCmtLate);
  r.applied = t.read(reg::kCmtApplied);
  const uint32_t active = t.read(reg::kActive);
  REQUIRE(active == (shadow & 0xff3f01), "%s: ACTIVE 0x%08x after the commit, SHADOW was 0x%08x", what, active, shadow);
  REQUIRE((r.applied & kAppliedValid) && !(r.applied & kAppliedImm), "%s: CMT_APPLIED 0x%08x", what, r.applied);
  return r;
}

void expect_on_time(const CommitResult &r, uint16_t frame, const char *what) {
  REQUIRE(!r.late, "%s: commit for frame %u reported late", what, frame);
  REQUIRE((r.applied & 0xffff) == frame, "%s: commit for frame %u applied at frame %u", what, frame,
          r.applied & 0xffff);
}

// rst_n in mid-traffic, ports idle in reset, an access at the first edge the port accepts
void reset_traffic(const Options &opt) {
  const uint64_t seed = static_cast<uint64_t>(opt.num("seed", 1));
  const uint64_t budget = static_cast<uint64_t>(opt.num("cycles", 3 * (1 << 18) / kP + 20000));
  Traffic t(seed, traffic_config(seed, kQpsk, opt.num("esn0", 16.0)), budget);
  Bench &b = *t.bench;

  // nothing is accepted or sent while rst_n is low
  bool strict = false;
  b.on_sample = [&] {
    if (!strict || !b.in_reset()) return;
    Vsbr_top *top = b.top();
    if (top->s_axil_awready || top->s_axil_wready || top->s_axil_arready || top->s_axil_bvalid ||
        top->s_axil_rvalid || top->m_axis_tvalid || top->irq)
      b.fail("a port is active while rst_n is low");
  };

  b.reset(8);
  t.acquire(kQpsk);
  t.wait_state(reg::kStateTrack, (1 << 19) / kP, "first acquisition");
  t.wait_frames(3, "frames before the reset");

  // settings that the reset must undo
  t.write_ok(reg::kIrqEnable, kIrqAll);
  t.write_ok(reg::kCtrl, reg::kCtrlIrqEn);
  t.write_ok(reg::kLosCfg, 300);
  t.write_ok(reg::kShadow, reg::shadow(0, 13, 9));
  t.write_ok(reg::kSeqTo4, 5);
  t.write_ok(reg::kHealth, reg::health(-100, 3, true));
  const uint16_t pending_frame = static_cast<uint16_t>(t.frame_number() + 50);
  REQUIRE(t.write(reg::kCommit, pending_frame) == reg::kRespOkay, "commit before the reset refused");

  // reset at a random cycle, with a write and a read in flight
  b.run(t.rng.below(kFrameCycles));
  b.post_write(reg::kLosCfg, 0x1234);
  b.post_read(reg::kStatus);
  b.run(t.rng.below(3));
  t.check();
  const uint64_t frames_before = t.account->frames();
  const int last_before = t.account->last_number();
  t.account->allow_gap();
  strict = true;
  b.timing.ready_percent = 100;
  b.reset(4 + static_cast<int>(t.rng.below(12)));
  strict = false;
  t.check();

  // valid from the first cycle after rst_n rises: the handshakes must complete at edge 1 of the
  // control unit, which is the third edge after the rise
  b.aw_edge = b.w_edge = b.ar_edge = 0;
  const uint64_t first = b.cycle();
  b.post_write(reg::kIrqEnable, 0x5);
  b.post_read(reg::kLosCfg);
  for (int i = 0; i < 20 && (b.write_pending() || b.read_pending()); ++i) {
    if (i < 2) {
      Vsbr_top *top = b.top();
      REQUIRE(!top->s_axil_awready && !top->s_axil_wready && !top->s_axil_arready,
              "AXI4-Lite ready high %d cycles after rst_n rose", i + 1);
    }
    b.tick();
  }
  t.check();
  REQUIRE(!b.write_pending() && !b.read_pending(), "first access after reset not answered");
  const uint64_t expect = first + 2;
  REQUIRE(b.aw_edge == expect && b.w_edge == expect && b.ar_edge == expect,
          "first access after reset accepted at edges AW %+lld W %+lld AR %+lld from the rise of rst_n, expected +3",
          static_cast<long long>(b.aw_edge - first + 1), static_cast<long long>(b.w_edge - first + 1),
          static_cast<long long>(b.ar_edge - first + 1));
  int resp = -1;
  const uint32_t los = b.read_data(&resp);
  REQUIRE(resp == reg::kRespOkay && los == 256, "first read after reset: LOS_CFG 0x%08x resp %d, expected 256", los,
          resp);
  REQUIRE(b.write_response() == reg::kRespOkay, "first write after reset refused");
  info("first access after reset accepted at the third edge after the rise of rst_n");

  // reset values
  b.timing.ready_percent = 70;
  const struct {
    uint32_t addr, mask, value;
    const char *name;
  } resets[] = {
      {reg::kIrqEnable, 0xffffffffu, 0x5, "IRQ_ENABLE (written at edge 1)"},
      {reg::kCtrl, 0xffffffffu, 0, "CTRL"},
      {reg::kLosCfg, 0xffffffffu, 256, "LOS_CFG"},
      {reg::kShadow, 0xffffffffu, reg::shadow(0, kNtaps, reg::mu_acq_reset(kP)), "SHADOW"},
      {reg::kSeqTo4, 0xffffffffu, reg::track_dwell_reset(kP) << 16, "SEQ_TO4"},
      {reg::kHealth, 0xffffffffu, reg::kHealthReset, "HEALTH"},
      {reg::kCommit, 0xffffffffu, 0, "COMMIT"},
      {reg::kCmtStatus, 0xffffffffu, 0, "CMT_STATUS"},
      {reg::kCmtApplied, 0xffffffffu, 0, "CMT_APPLIED"},
      {reg::kActive, 0xffffffffu, reg::shadow(0, kNtaps, reg::mu_acq_reset(kP)), "ACTIVE"},
      {reg::kStatus, 0x7e0fu, 0, "STATUS"},
      {reg::kFrame, 0xffffffffu, 0, "FRAME"},
      {reg::kSeqInfo, 0xffffffffu, 0, "SEQ_INFO"},
      {reg::kIrqStatus, 0xffffffffu, 0, "IRQ_STATUS"},
      {reg::kCntEqa, 0xffffffffu, 0, "CNT_EQA"},
      {reg::kCntCprFs, 0xffffffffu, 0, "CNT_CPR_FS"},
      {reg::kCntSwap, 0xffffffffu, 0, "CNT_SWAP"},
      {reg::kMonSnr, 0xffffffffu, 0x7fff7fff, "MON_SNR"},
      {reg::kMonCd, 0xffffffffu, 0, "MON_CD"},
  };
  for (const auto &r : resets) {
    const uint32_t v = t.read(r.addr) & r.mask;
    REQUIRE(v == r.value, "after rst_n in traffic %s reads 0x%08x, expected 0x%08x", r.name, v, r.value);
  }
  REQUIRE(!b.top()->irq, "irq high after reset");

  // re-acquisition and frames in sequence
  t.write_ok(reg::kIrqEnable, 0);
  const uint64_t start = b.cycle();
  t.acquire(kQpsk);
  t.wait_state(reg::kStateTrack, (1 << 19) / kP, "acquisition after the reset");
  t.wait_frames(3, "frames after the reset");
  REQUIRE(serial_ge(static_cast<uint16_t>(t.account->numbers[frames_before]), static_cast<uint16_t>(last_before + 1)),
          "first frame after the reset is %u, the last before it was %d", t.account->numbers[frames_before],
          last_before);
  info("reset after frame %d, frames resume at %u, relock in %llu symbols", last_before,
       t.account->numbers[frames_before], static_cast<unsigned long long>((b.cycle() - start) * kP));
}

// rst_n pulsed between two clock edges while data beats enter the demapper in tracking, then the
// demapper against its model (LLR beats and noise variance) over the frames after reacquisition
void reset_pulse_dmap(const Options &opt) {
  const uint64_t seed = static_cast<uint64_t>(opt.num("seed", 1));
  const uint64_t frames = static_cast<uint64_t>(opt.num("frames", 4));
  const uint64_t budget =
      static_cast<uint64_t>(opt.num("cycles", static_cast<double>(3 * (1 << 18) / kP + (frames + 8) * kFrameCycles)));
  Traffic t(seed, traffic_config(seed, kQpsk, opt.num("esn0", 12.0)), budget);
  Bench &b = *t.bench;
  t.account->max_frame_errors = static_cast<int>(opt.num("max_frame_errors", 40));
  ModelCheck check(b, kP, kNtaps, SBR_VARIANT == 0);
  check.select({"dmap"});
  Probe dp_rst_n(b.context(), "dp_rst_n");
  Probe fs_valid(b.context(), "fs_valid");
  Probe fs_index(b.context(), "fs_index");
  Probe grid_valid(b.context(), "grid_valid");
  Probe grid_start(b.context(), "grid_start");
  Probe nvar_x(b.context(), "dmap_sts_nvar_x");
  Probe nvar_y(b.context(), "dmap_sts_nvar_y");
  REQUIRE(dp_rst_n.ok() && fs_valid.ok() && fs_index.ok() && grid_valid.ok() && grid_start.ok() && nvar_x.ok() &&
              nvar_y.ok(),
          "a public wire of the demapper boundary is missing in sbr_top");

  // consecutive input beats inside the data of a frame, and what follows the pulse
  int data_run = 0;
  bool after_pulse = false;
  int low_cycles = 0;
  uint64_t busy_in_reset = 0;
  uint64_t estimates = 0;
  uint64_t last_nvar = 0;
  b.on_sample = [&] {
    check.sample();
    const uint32_t index = static_cast<uint32_t>(fs_index.value());
    const uint32_t position = (index - static_cast<uint32_t>(grid_start.value())) & 0xfff;
    const bool data = fs_valid.value() && grid_valid.value() && position >= 256 && position < 3840;
    data_run = data ? data_run + 1 : 0;
    if (!after_pulse) return;
    Vsbr_top *top = b.top();
    if (!dp_rst_n.value()) {
      ++low_cycles;
      if (top->m_axis_tvalid || top->s_axil_awready || top->s_axil_wready || top->s_axil_arready) ++busy_in_reset;
    }
    const uint64_t nvar = nvar_x.value() | nvar_y.value() << 16;
    if (nvar != last_nvar && nvar_x.value() && nvar_y.value()) ++estimates;
    last_nvar = nvar;
  };

  b.reset(8);
  t.acquire(kQpsk);
  t.wait_state(reg::kStateTrack, (1 << 19) / kP, "first acquisition");
  t.wait_frames(3, "frames before the reset");
  const ModelCheck::Unit *dmap = check.unit("dmap");
  REQUIRE(dmap->failure.empty(), "demapper before the reset: %s", dmap->failure.c_str());
  REQUIRE(dmap->beats > 0, "no demapper beat compared before the reset");

  // the pulse at a random point of a frame, once the lane pipeline holds data beats
  b.run(t.rng.below(kFrameCycles));
  const uint64_t search = b.cycle();
  while (data_run < 4) {
    REQUIRE(b.cycle() - search < 2 * kFrameCycles, "no four data beats in a row at the demapper input");
    b.tick();
  }
  t.check();
  const uint64_t pulse_cycle = b.cycle();
  const uint64_t beats_before = dmap->beats;
  const uint64_t frames_before = t.account->frames();
  const int last_before = t.account->last_number();
  t.account->allow_gap();
  after_pulse = true;
  b.reset_pulse();
  b.run(8);
  t.check();

  // dp_rst_n follows rst_n at once and rises after the first edge of the control unit, the third
  // edge after the pulse
  REQUIRE(low_cycles == 3, "dp_rst_n low in %d cycles after a pulse between two edges, expected 3", low_cycles);
  REQUIRE(busy_in_reset == 0, "a port ready or an LLR beat in %llu cycles of the datapath reset",
          static_cast<unsigned long long>(busy_in_reset));

  // reacquisition, then frames whose gains come from the first estimates after the reset
  const uint64_t start = b.cycle();
  t.acquire(kQpsk);
  const uint64_t tracked = t.wait_state(reg::kStateTrack, (1 << 19) / kP, "acquisition after the reset");
  t.wait_frames(frames, "frames after the reset");
  b.run(64);
  t.check();
  REQUIRE(dmap->failure.empty(), "demapper after the reset: %s", dmap->failure.c_str());
  const uint64_t per_frame = (3906 + kP - 1) / kP;
  const uint64_t beats_after = dmap->beats - beats_before;
  REQUIRE(beats_after >= frames * per_frame, "%llu demapper beats compared after the reset, expected %llu",
          static_cast<unsigned long long>(beats_after), static_cast<unsigned long long>(frames * per_frame));
  REQUIRE(estimates + 1 >= frames, "%llu noise-variance estimates after the reset for %llu frames",
          static_cast<unsigned long long>(estimates), static_cast<unsigned long long>(frames));
  REQUIRE(serial_ge(static_cast<uint16_t>(t.account->numbers[frames_before]), static_cast<uint16_t>(last_before + 1)),
          "first frame after the reset is %u, the last before it was %d", t.account->numbers[frames_before],
          last_before);
  info("pulse at cycle %llu after frame %d, relock in %llu symbols, %llu demapper beats and %llu estimates equal to "
       "the model after it, last NVAR X %llu Y %llu",
       static_cast<unsigned long long>(pulse_cycle), last_before,
       static_cast<unsigned long long>((tracked - start) * kP), static_cast<unsigned long long>(beats_after), static_cast<unsigned long long>(estimates),
       static_cast<unsigned long long>(nvar_x.value()), static_cast<unsigned long long>(nvar_y.value()));
}

struct Expectation {
  uint32_t addr;
  uint32_t mask;
  uint32_t value;
  int lag;  // cycles after the start of the soft reset before the value holds
  const char *name;
};

// reads back to back through a soft reset and checks what each read sees against its cycle
void soft_reset_reads(Traffic &t, const std::vector<Expectation> &list, int phase, int retrigger_at,
                      uint32_t ctrl_keep, uint32_t irq_enable, const char *what) {
  Bench &b = *t.bench;
  b.timing.ready_percent = 100;
  for (int i = 0; i < phase; ++i) b.tick();

  // the write executes in the cycle after its handshake edge n, and dp_rst_n is low in cycles n+1 to n+16
  b.post_write(reg::kCtrl, ctrl_keep | reg::kCtrlSoftRst);
  while (b.write_pending()) b.tick();
  t.check();
  const uint64_t n = b.aw_edge;
  REQUIRE(b.w_edge == n, "%s: AW and W of the soft-reset write apart", what);
  uint64_t last = n + kDpResetCycles;
  b.sink().reset();
  t.account->allow_gap();

  enum { kNone, kRetrigger, kFirstAfter } write_kind = kNone;
  bool retriggered = retrigger_at == 0;
  bool first_read_done = false, first_write_done = false;
  size_t next = 0;
  int reads = 0;
  uint64_t tvalid_cycles = 0;
  while (b.cycle() <= last + 8 || b.read_pending() || b.write_pending()) {
    REQUIRE(b.cycle() < n + 200, "%s: accesses during the soft reset not answered", what);
    if (!retriggered && b.cycle() == n + static_cast<uint64_t>(retrigger_at) && !b.write_pending()) {
      b.post_write(reg::kCtrl, ctrl_keep | reg::kCtrlSoftRst);
      write_kind = kRetrigger;
      retriggered = true;
    }
    // a write and a read that execute in the first cycle after the soft reset
    if (b.cycle() == last + 1 && !b.write_pending()) {
      b.post_write(reg::kIrqEnable, irq_enable);
      write_kind = kFirstAfter;
    }
    const bool waiting_for_first = b.cycle() < last + 1 && b.cycle() + 3 > last + 1;
    const bool reading = b.read_pending() || (!waiting_for_first && b.cycle() <= last + 8);
    if (!b.read_pending() && reading) b.post_read(list[next].addr);
    const bool writing = b.write_pending();
    const uint64_t tick_index = b.cycle();
    b.tick();
    t.check();

    // m_axis_tvalid sampled in tick k belongs to cycle k - 1
    if (tick_index >= n + 2 && tick_index <= last + 1 && b.top()->m_axis_tvalid) ++tvalid_cycles;

    if (writing && !b.write_pending()) {
      REQUIRE(b.write_response() == reg::kRespOkay, "%s: write during the soft reset refused", what);
      if (write_kind == kRetrigger) {
        REQUIRE(b.aw_edge >= n + 1 && b.aw_edge <= last, "%s: retrigger landed outside the soft reset", what);
        last = b.aw_edge + kDpResetCycles;
      } else if (write_kind == kFirstAfter) {
        REQUIRE(b.aw_edge == last + 1 && b.w_edge == last + 1,
                "%s: write posted for the first cycle after the soft reset accepted %+lld cycles late", what,
                static_cast<long long>(b.aw_edge - last - 1));
        first_write_done = true;
      }
      write_kind = kNone;
    }
    if (reading && !b.read_pending()) {
      const uint64_t m = b.ar_edge;
      int resp = -1;
      const uint32_t v = b.read_data(&resp);
      const Expectation &e = list[next];
      REQUIRE(resp == reg::kRespOkay, "%s: read of %s in the soft reset returned SLVERR", what, e.name);
      const bool in_reset = m >= n + 1 && m <= last;
      if (e.addr == reg::kStatus)
        REQUIRE(((v & kStatusDpRst) != 0) == in_reset,
                "%s: STATUS.DP_RST reads %d in cycle %+lld after the soft-reset write, dp_rst_n low in cycles +1 "
                "to %+lld",
                what, (v & kStatusDpRst) != 0, static_cast<long long>(m - n), static_cast<long long>(last - n));
      if (m >= n + 1 + static_cast<uint64_t>(e.lag) && m <= last)
        REQUIRE((v & e.mask) == e.value, "%s: %s reads 0x%08x in cycle %+lld of the soft reset, expected 0x%08x", what,
                e.name, v & e.mask, static_cast<long long>(m - n), e.value);
      if (m == last + 1) first_read_done = true;
      ++reads;
      next = (next + 1) % list.size();
    }
  }
  REQUIRE(first_read_done && first_write_done, "%s: no access executed in the first cycle after the soft reset",
          what);
  REQUIRE(tvalid_cycles == 0, "%s: %llu LLR beats while dp_rst_n is low", what,
          static_cast<unsigned long long>(tvalid_cycles));
  b.timing.ready_percent = 70;
  info("%s: dp_rst_n low for %llu cycles, %d reads through it, a read and a write in the first cycle after it", what,
       static_cast<unsigned long long>(last - n), reads);
}

void soft_reset(const Options &opt) {
  const uint64_t seed = static_cast<uint64_t>(opt.num("seed", 1));
  const uint64_t budget = static_cast<uint64_t>(opt.num("cycles", 3 * (1 << 18) / kP + 30000));
  Traffic t(seed, traffic_config(seed, kQpsk, opt.num("esn0", 16.0)), budget);
  Bench &b = *t.bench;
  b.reset(8);
  t.acquire(kQpsk);
  t.wait_state(reg::kStateTrack, (1 << 19) / kP, "first acquisition");
  t.wait_frames(3, "frames before the soft reset");
  const uint32_t ctrl_keep = reg::kCtrlIrqEn;
  t.write_ok(reg::kCtrl, ctrl_keep);
  t.write_ok(reg::kIrqEnable, kIrqDpRstDone);
  t.write_ok(reg::kIrqStatus, kIrqAll);

  // a commit pending through the soft reset
  const uint32_t setting = reg::shadow(0, 13, 9);
  const uint16_t pending_frame = static_cast<uint16_t>(t.frame_number() + opt.num("commit_ahead", 60));
  t.write_ok(reg::kShadow, setting);
  REQUIRE(t.write(reg::kCommit, pending_frame) == reg::kRespOkay, "commit before the soft reset refused");
  t.write_ok(reg::kShadow, reg::shadow(1, 3, 12));

  // first soft reset: STATUS with every read, and the unit status of the register map
  const std::vector<Expectation> status_only = {
      {reg::kStatus, kStatusUnitMask | reg::kStatusGridValid, 0, 0, "STATUS unit fields"},
  };
  const std::vector<Expectation> units = {
      {reg::kStatus, kStatusUnitMask, 0, 0, "STATUS unit fields"},
      {reg::kCntEqa, 0xffffffff, 0, 0, "CNT_EQA"},
      {reg::kCntCprFs, 0xffffffff, 0, 0, "CNT_CPR_FS"},
      {reg::kStatus, kStatusUnitMask, 0, 0, "STATUS unit fields"},
      {reg::kMonNvar, 0xffffffff, 0, 1, "MON_NVAR"},
      {reg::kMonFoe, 0xffffffff, 0, 1, "MON_FOE"},
      {reg::kStatus, kStatusUnitMask, 0, 0, "STATUS unit fields"},
      {reg::kMonTr, 0xffffffff, 0, 1, "MON_TR"},
      {reg::kMonEqa, 0xffff, 0, 1, "MON_EQA"},
      {kFsStatus, 0xfff, 0, 0, "FS_STATUS"},
      {reg::kMonSnr, 0xffffffff, 0x7fff7fff, 4, "MON_SNR"},
      {reg::kMonCd, 0xffffffff, 0, 1, "MON_CD"},
  };
  const int phase = static_cast<int>(t.rng.below(3));
  b.run(t.rng.below(kFrameCycles));
  t.check();
  soft_reset_reads(t, status_only, phase, 0, ctrl_keep, kIrqDpRstDone, "soft reset 1");
  REQUIRE(b.read(reg::kIrqStatus) & kIrqDpRstDone, "IRQ_STATUS.DP_RST_DONE not set after a soft reset");
  REQUIRE(b.top()->irq, "irq low with DP_RST_DONE set and enabled");
  t.write_ok(reg::kIrqStatus, kIrqDpRstDone);
  b.run(2);
  REQUIRE(!(t.read(reg::kIrqStatus) & kIrqDpRstDone) && !b.top()->irq, "DP_RST_DONE not cleared by a write of one");
  const uint32_t cause = t.read(reg::kSeqInfo);
  REQUIRE((cause & 0xf) == kCauseSoftReset && (cause >> 4 & 0xf) == reg::kStateTrack && (cause >> 8 & 0xf) == kStateSettle,
          "SEQ_INFO 0x%08x after a soft reset in TRACK, expected cause 3 from TRACK to SETTLE", cause);

  // second soft reset with a retrigger, reading the unit status registers
  b.run(20 + t.rng.below(200));
  soft_reset_reads(t, units, (phase + 1) % 3, 5 + static_cast<int>(t.rng.below(10)), ctrl_keep, kIrqDpRstDone, "soft reset 2");
  soft_reset_reads(t, units, (phase + 2) % 3, 0, ctrl_keep, kIrqDpRstDone, "soft reset 3");

  // the commit survives and everything else is as before
  uint32_t cmt = t.read(reg::kCmtStatus);
  REQUIRE((cmt & kCmtPending) && (cmt & 0xffff) == pending_frame, "CMT_STATUS 0x%08x after the soft resets", cmt);
  REQUIRE(t.read(reg::kShadow) == reg::shadow(1, 3, 12), "SHADOW changed by a soft reset");
  REQUIRE(t.read(reg::kIrqEnable) == kIrqDpRstDone, "IRQ_ENABLE changed by a soft reset");
  const uint64_t start = b.cycle();
  t.wait_state(reg::kStateTrack, (1 << 19) / kP, "acquisition after the soft reset");
  const uint64_t relock = b.cycle() - start;
  const size_t first_after = t.account->frames();
  t.wait_frames(3, "frames after the soft reset");
  while (t.read(reg::kCmtStatus) & kCmtPending) t.run(256);
  cmt = t.read(reg::kCmtStatus);
  const uint32_t applied = t.read(reg::kCmtApplied);
  const bool late = cmt & kCmtLate;
  REQUIRE((applied & kAppliedValid) && (late ? serial_ge(applied, pending_frame + 1) : (applied & 0xffff) == pending_frame),
          "commit for frame %u pending through the soft reset: CMT_APPLIED 0x%08x CMT_STATUS 0x%08x", pending_frame,
          applied, cmt);
  REQUIRE(t.read(reg::kActive) == (setting & 0xff3f01), "ACTIVE 0x%08x after the surviving commit", t.read(reg::kActive));
  t.wait_frames(2, "frames after the commit");
  info("relock in %llu symbols, frames resume at %u, commit for frame %u applied at %u%s",
       static_cast<unsigned long long>(relock * kP), t.account->numbers[first_after], pending_frame, applied & 0xffff,
       late ? " (late)" : "");
}

struct ChangeRun {
  uint64_t seed;
  std::unique_ptr<Traffic> traffic;
  uint32_t slips_start = 0;
  uint64_t start_cycle = 0;
};

// acquisition, then traffic in TRACK with the slip counter noted
void start_traffic(ChangeRun &run, const ChannelConfig &cfg, uint64_t budget, Modulation mod) {
  run.traffic.reset(new Traffic(run.seed, cfg, budget));
  Traffic &t = *run.traffic;
  t.bench->reset(8);
  t.acquire(mod);
  t.wait_state(reg::kStateTrack, (1 << 19) / kP, "acquisition");
  t.wait_frames(2, "frames after acquisition");
  run.slips_start = read_slips(*t.bench);
  run.start_cycle = t.bench->cycle();
}

void finish_traffic(ChangeRun &run, const char *what, int hold_frames = 3) {
  Traffic &t = *run.traffic;
  t.wait_frames(hold_frames, "frames after the last change");
  const uint32_t slips = read_slips(*t.bench);
  REQUIRE(slips == run.slips_start, "%s: %u cycle slips under reconfiguration", what, slips - run.slips_start);
  REQUIRE(t.account->gaps() == 0, "%s: frames missing from the sequence", what);
  REQUIRE(t.state() == reg::kStateTrack, "%s: sequencer left TRACK", what);
  info("%s: %llu frames in sequence (%llu QPSK, %llu 16QAM), %llu bit errors in %llu bits, 0 slips, %llu cycles", what,
       static_cast<unsigned long long>(t.account->frames()),
       static_cast<unsigned long long>(t.account->frames_of_mod(0)),
       static_cast<unsigned long long>(t.account->frames_of_mod(1)),
       static_cast<unsigned long long>(t.account->bit_errors()), static_cast<unsigned long long>(t.account->bits()),
       static_cast<unsigned long long>(t.bench->cycle() - run.start_cycle));
}

// QPSK and 16QAM alternate at scheduled frames, the receiver committed for each
void modulation_switch(const Options &opt) {
  ChangeRun run;
  run.seed = static_cast<uint64_t>(opt.num("seed", 1));
  const int changes = static_cast<int>(opt.num("changes", 20));
  const int period = static_cast<int>(opt.num("period", 4));
  const int lock_frames = static_cast<int>(opt.num("lock_frames", 72));
  const int reference_frames = static_cast<int>(opt.num("reference_frames", 24));
  ChannelConfig cfg = traffic_config(run.seed, kQpsk, opt.num("esn0", 24.0));
  cfg.sampling_on = true;
  cfg.ppm = opt.num("ppm", 150.0);

  // one switch to 16QAM, a reference run without changes, then the alternating switches
  const uint16_t first_switch = static_cast<uint16_t>(cfg.first_frame + lock_frames);
  const uint16_t first_change = static_cast<uint16_t>(first_switch + reference_frames);
  std::vector<uint16_t> switches = {first_switch};
  for (int i = 0; i < changes; ++i) switches.push_back(static_cast<uint16_t>(first_change + (i + 1) * period));
  cfg.toggle_frames = switches;
  const int hold_frames = static_cast<int>(opt.num("hold_frames", 3));
  const uint64_t budget =
      static_cast<uint64_t>(lock_frames + reference_frames + (changes + 6) * period + hold_frames) * kFrameCycles;
  start_traffic(run, cfg, budget, kQpsk);
  Traffic &t = *run.traffic;
  // isolated errors are judged against the reference run, a symbol shift fails at once
  t.account->max_frame_errors = static_cast<int>(opt.num("max_frame_errors", 40));
  t.account->window_of = [&](uint16_t number) {
    if (serial_ge(number, first_change)) return 1;
    if (!serial_ge(number, first_switch) || serial_ge(number, static_cast<uint16_t>(first_switch + 2))) return 0;
    return -1;
  };
  REQUIRE(!serial_ge(static_cast<uint16_t>(t.frame_number() + 3), first_switch),
          "acquisition ended after frame %u, too late for the first switch at %u", t.frame_number(), first_switch);

  int mod = 0;
  for (size_t i = 0; i < switches.size(); ++i) {
    const uint16_t frame = switches[i];
    mod ^= 1;
    // written at a random point of the frame three or four ahead
    t.wait_frame(static_cast<uint16_t>(frame - 4), "switch");
    t.run(t.rng.below(kFrameCycles));
    const CommitResult r = commit_and_wait(t, reg::shadow(mod, kNtaps, 8), frame, "modulation switch");
    expect_on_time(r, frame, "modulation switch");
    info("cycle %llu switch to %s at frame %u", static_cast<unsigned long long>(t.bench->cycle()),
         mod ? "16QAM" : "QPSK", frame);
  }
  finish_traffic(run, "modulation switch", hold_frames);
  REQUIRE(t.account->frames_of_mod(1) >= static_cast<uint64_t>(reference_frames + changes / 2),
          "too few 16QAM frames received");

  // errors with changes against the reference rate, three standard deviations with one error added
  for (int m = 0; m < 2; ++m) {
    const double reference_bits = static_cast<double>(std::max<uint64_t>(t.account->window_bits[0][m], 1));
    const double expected = (t.account->window_errors[0][m] + 1.0) * t.account->window_bits[1][m] / reference_bits;
    const uint64_t seen = t.account->window_errors[1][m];
    info("%s under switching: %llu bit errors in %llu bits, reference %llu in %llu, limit %.1f",
         m ? "16QAM" : "QPSK", static_cast<unsigned long long>(seen),
         static_cast<unsigned long long>(t.account->window_bits[1][m]),
         static_cast<unsigned long long>(t.account->window_errors[0][m]),
         static_cast<unsigned long long>(t.account->window_bits[0][m]), expected + 3.0 * std::sqrt(expected));
    REQUIRE(static_cast<double>(seen) <= expected + 3.0 * std::sqrt(expected),
            "%llu bit errors in %s frames under switching, %.2f expected from the reference run",
            static_cast<unsigned long long>(seen), m ? "16QAM" : "QPSK", expected);
  }
}

// every tap count down and up, and step sizes, each committed for a frame
void taps_and_step(const Options &opt) {
  ChangeRun run;
  run.seed = static_cast<uint64_t>(opt.num("seed", 1));
  ChannelConfig cfg = traffic_config(run.seed, kQpsk, opt.num("esn0", 18.0));
  cfg.sampling_on = true;
  cfg.ppm = opt.num("ppm", -150.0);

  // tap count from the full set down to the centre tap and back, then step sizes
  struct Step {
    int ntaps, mu, mu_track;
  };
  std::vector<Step> plan;
  for (int n = kNtaps - 1; n >= 0; --n) plan.push_back({n, 8, reg::kMuTrackReset});
  for (int n = 1; n <= kNtaps; ++n) plan.push_back({n, 8, reg::kMuTrackReset});
  for (int mu : {9, 10, 11, 12, 8, 10, 9, 8}) plan.push_back({kNtaps, mu, reg::kMuTrackReset});

  // MU_ACQ is idle once DD has taken the tracking step, so +track_steps=1 also moves MU_TRACK
  if (opt.num("track_steps", 0) != 0)
    for (int mu_track : {9, 11, 12, 8, 10}) plan.push_back({kNtaps, 8, mu_track});
  const uint64_t budget = (1 << 19) / kP + static_cast<uint64_t>(plan.size() * 4 + 10) * kFrameCycles;
  start_traffic(run, cfg, budget, kQpsk);
  Traffic &t = *run.traffic;
  t.account->max_frame_errors = static_cast<int>(opt.num("max_frame_errors", 0));

  for (const auto &step : plan) {
    const uint16_t now = t.frame_number();
    t.run(t.rng.below(kFrameCycles / 2));
    const uint16_t frame = static_cast<uint16_t>(now + kCommitLead + 1);
    const CommitResult r =
        commit_and_wait(t, reg::shadow(0, step.ntaps, step.mu, step.mu_track), frame, "tap count or step");
    expect_on_time(r, frame, "tap count or step");
    info("cycle %llu tap count %d, step %d, tracking step %d from frame %u",
         static_cast<unsigned long long>(t.bench->cycle()), step.ntaps, step.mu, step.mu_track, frame);
  }
  finish_traffic(run, "tap count and step size");
}

// dispersion setting moved under traffic, stepped by the coefficient generator
void dispersion_change(const Options &opt) {
  ChangeRun run;
  run.seed = static_cast<uint64_t>(opt.num("seed", 1));
  const int changes = static_cast<int>(opt.num("changes", 20));
  const int swing = static_cast<int>(opt.num("swing", 200));
  ChannelConfig cfg = traffic_config(run.seed, kQpsk, opt.num("esn0", 16.0));
  cfg.sampling_on = true;
  cfg.ppm = opt.num("ppm", 100.0);
  const uint64_t budget = (1 << 19) / kP + static_cast<uint64_t>(changes) * 6 * kFrameCycles;
  start_traffic(run, cfg, budget, kQpsk);
  Traffic &t = *run.traffic;
  t.account->max_frame_errors = static_cast<int>(opt.num("max_frame_errors", 0));
  const uint32_t step_reg = t.read(reg::kCdStep);
  const int step_max = static_cast<int16_t>(step_reg & 0xffff);
  const int step_gap = static_cast<int>(step_reg >> 16);
  const uint32_t swaps_start = t.read(reg::kCntSwap);

  int current = 0;
  uint32_t swaps_expected = 0;
  for (int i = 0; i < changes; ++i) {
    const int target = (i % 2 == 0) ? swing : -swing;
    t.run(t.rng.below(kFrameCycles));
    t.write_ok(reg::kCdTarget, static_cast<uint16_t>(target));
    const int steps = (std::abs(target - current) + step_max - 1) / step_max;
    swaps_expected += static_cast<uint32_t>(steps);
    const uint64_t limit = static_cast<uint64_t>(steps) * (262 + step_gap + 64) + 2000;
    const uint64_t begin = t.bench->cycle();
    int seen = static_cast<int16_t>(t.read(reg::kMonCd) & 0xffff);
    while (seen != target) {
      REQUIRE(t.bench->cycle() - begin < limit,
              "CD_TARGET %d written in TRACK, MON_CD.CURRENT still %d after %llu cycles (%d steps of %d ps/nm expected)",
              target, seen, static_cast<unsigned long long>(t.bench->cycle() - begin), steps, step_max);
      t.run(64);
      seen = static_cast<int16_t>(t.read(reg::kMonCd) & 0xffff);
    }
    current = target;
    info("cycle %llu dispersion setting %d ps/nm", static_cast<unsigned long long>(t.bench->cycle()), target);
  }
  const uint32_t swaps = t.read(reg::kCntSwap) - swaps_start;
  REQUIRE(swaps == swaps_expected, "%u bank swaps counted, %u steps expected", swaps, swaps_expected);
  finish_traffic(run, "dispersion change");
}

// commits at spread positions of the frame, late and refused commits, and one over an outage
void commit_corners(const Options &opt) {
  const uint64_t seed = static_cast<uint64_t>(opt.num("seed", 1));
  const int positions = static_cast<int>(opt.num("positions", 8));
  const uint64_t outage = static_cast<uint64_t>(opt.num("outage_frames", 12)) * kFrameCycles;
  const uint64_t budget = 2 * (1 << 19) / kP + (positions * 6 + 40) * kFrameCycles + outage;
  Traffic t(seed, traffic_config(seed, kQpsk, opt.num("esn0", 16.0)), budget);
  Bench &b = *t.bench;
  b.reset(8);
  t.acquire(kQpsk);
  t.wait_state(reg::kStateTrack, (1 << 19) / kP, "acquisition");
  t.wait_frames(2, "frames after acquisition");
  const uint32_t slips_start = read_slips(b);
  t.write_ok(reg::kCtrl, reg::kCtrlIrqEn);
  t.write_ok(reg::kIrqEnable, kIrqCmtLate | kIrqCmtOverdue);
  t.write_ok(reg::kIrqStatus, kIrqAll);
  int mu = 8;

  // a commit at a spread position of the frame, for the frame the lead still reaches or one too close
  for (int i = 0; i < 2 * positions; ++i) {
    const bool too_close = i % 2;
    uint16_t c = t.frame_number();
    while (t.frame_number() == c) t.run(4);
    c = t.frame_number();
    const uint64_t offset = static_cast<uint64_t>(i / 2) * kFrameCycles / positions + t.rng.below(kFrameCycles / positions);
    t.run(offset > 8 ? offset - 8 : 0);
    const uint16_t before = t.frame_number();
    const uint16_t frame = static_cast<uint16_t>(before + (too_close ? kCommitLead - 1 : kCommitLead));
    mu = mu == 8 ? 9 : 8;
    t.write_ok(reg::kShadow, reg::shadow(0, kNtaps, mu));
    REQUIRE(t.write(reg::kCommit, frame) == reg::kRespOkay, "commit for frame %u refused", frame);
    const uint16_t after = t.frame_number();
    uint32_t status = t.read(reg::kCmtStatus);
    while (status & kCmtPending) {
      t.run(32);
      status = t.read(reg::kCmtStatus);
    }
    const uint32_t applied = t.read(reg::kCmtApplied);
    const uint16_t effective = static_cast<uint16_t>(applied);
    const bool late = status & kCmtLate;
    const bool irq_late = t.read(reg::kIrqStatus) & kIrqCmtLate;
    // the frame at the send is known exactly when the frame did not advance across the write
    if (before == after) {
      const bool expect_late = too_close;
      const uint16_t expect_frame = expect_late ? static_cast<uint16_t>(before + kCommitLead) : frame;
      REQUIRE(late == expect_late && effective == expect_frame,
              "commit for frame %u written in frame %u at cycle %llu of the frame: applied at %u, LATE %d, expected %u, "
              "LATE %d",
              frame, before, static_cast<unsigned long long>(offset), effective, late, expect_frame, expect_late);
    } else {
      REQUIRE(late == (effective != frame) && (late ? effective == static_cast<uint16_t>(after + kCommitLead) ||
                                                          effective == static_cast<uint16_t>(before + kCommitLead)
                                                    : true),
              "commit for frame %u written across frames %u and %u: applied at %u, LATE %d", frame, before, after,
              effective, late);
    }
    REQUIRE(irq_late == late, "IRQ_STATUS.CMT_LATE %d for a commit with LATE %d", irq_late, late);
    if (late) {
      b.run(2);
      REQUIRE(b.top()->irq, "irq low with CMT_LATE set and enabled");
      t.write_ok(reg::kIrqStatus, kIrqCmtLate);
      b.run(2);
      REQUIRE(!(t.read(reg::kIrqStatus) & kIrqCmtLate), "CMT_LATE not cleared by a write of one");
      REQUIRE(!b.top()->irq, "irq still high after CMT_LATE was cleared");
    }
    REQUIRE((t.read(reg::kActive) >> 16 & 0xf) == static_cast<uint32_t>(mu), "ACTIVE.MU not updated");
  }
  info("%d commits at spread positions of the frame", 2 * positions);

  // a second commit while one is outstanding changes nothing
  {
    const uint16_t frame = static_cast<uint16_t>(t.frame_number() + 6);
    mu = mu == 8 ? 9 : 8;
    t.write_ok(reg::kShadow, reg::shadow(0, 13, mu));
    REQUIRE(t.write(reg::kCommit, frame) == reg::kRespOkay, "first commit refused");
    const uint32_t status = t.read(reg::kCmtStatus);
    t.write_ok(reg::kShadow, reg::shadow(0, 11, 12));
    REQUIRE(t.write(reg::kCommit, static_cast<uint16_t>(frame + 3)) == reg::kRespSlverr,
            "second commit while one is outstanding not refused");
    REQUIRE(t.write(reg::kCommit, reg::kCommitImm) == reg::kRespSlverr, "immediate commit under a grid not refused");
    REQUIRE(t.read(reg::kCommit) == frame, "COMMIT reads 0x%08x after refused requests", t.read(reg::kCommit));
    const uint32_t again = t.read(reg::kCmtStatus);
    REQUIRE((again & 0xffff) == frame && (again & kCmtPending) && (again & ~0xf00000u) == (status & ~0xf00000u),
            "CMT_STATUS 0x%08x after a refused commit, 0x%08x before", again, status);
    while (t.read(reg::kCmtStatus) & kCmtPending) t.run(64);
    const uint32_t applied = t.read(reg::kCmtApplied);
    REQUIRE((applied & 0xffff) == frame, "first commit applied at %u, expected %u", applied & 0xffff, frame);
    REQUIRE(t.read(reg::kActive) == reg::shadow(0, 13, mu), "ACTIVE 0x%08x, expected the first commit's setting",
            t.read(reg::kActive));
    t.write_ok(reg::kShadow, reg::shadow(0, kNtaps, 8));
    const uint16_t back = static_cast<uint16_t>(t.frame_number() + 3);
    expect_on_time(commit_and_wait(t, reg::shadow(0, kNtaps, 8), back, "restore"), back, "restore");
    mu = 8;
  }
  const uint32_t slips = read_slips(b);
  REQUIRE(slips == slips_start, "%u cycle slips under commits", slips - slips_start);
  info("second commit refused, first one applied, %llu frames in sequence, %llu bit errors",
       static_cast<unsigned long long>(t.account->frames()), static_cast<unsigned long long>(t.account->bit_errors()));

  // a commit whose frame passes during a loss of signal is applied late after relock
  t.write_ok(reg::kIrqStatus, kIrqAll);
  const uint16_t expiring = static_cast<uint16_t>(t.frame_number() + 4);
  t.write_ok(reg::kShadow, reg::shadow(0, kNtaps, 10));
  REQUIRE(t.write(reg::kCommit, expiring) == reg::kRespOkay, "commit before the outage refused");
  t.account->pause();
  b.set_adc_drop(100);
  b.run(outage);
  t.check();
  const uint32_t during = t.read(reg::kCmtStatus);
  const uint32_t frame_reg = t.read(reg::kFrame);
  const uint32_t irq_during = t.read(reg::kIrqStatus);
  REQUIRE((during & kCmtPending) && (during & kCmtOverdue), "CMT_STATUS 0x%08x after frame %u passed in an outage", during,
          expiring);
  REQUIRE(frame_reg & kFrameEstimated, "FRAME 0x%08x without ESTIMATED in an outage", frame_reg);
  REQUIRE((irq_during & kIrqCmtOverdue) && (irq_during & kIrqLos), "IRQ_STATUS 0x%08x in the outage", irq_during);
  REQUIRE(b.top()->irq, "irq low with CMT_OVERDUE set and enabled");
  b.set_adc_drop(0);
  const uint64_t relock_start = b.cycle();
  t.wait_state(reg::kStateTrack, (1 << 19) / kP, "relock after the outage");
  t.account->resume();
  while (t.read(reg::kCmtStatus) & kCmtPending) t.run(64);
  const uint32_t status = t.read(reg::kCmtStatus);
  const uint32_t applied = t.read(reg::kCmtApplied);
  REQUIRE((status & kCmtLate) && serial_ge(static_cast<uint16_t>(applied), static_cast<uint16_t>(expiring + 1)),
          "commit for frame %u over the outage: CMT_STATUS 0x%08x CMT_APPLIED 0x%08x, expected late", expiring, status,
          applied);
  REQUIRE(t.read(reg::kIrqStatus) & kIrqCmtLate, "CMT_LATE not raised by the overdue commit");
  t.wait_frames(3, "frames after relock");
  info("commit for frame %u over a %llu-cycle outage applied late at frame %u, relock in %llu symbols", expiring,
       static_cast<unsigned long long>(outage), applied & 0xffff,
       static_cast<unsigned long long>((b.cycle() - relock_start) * kP));
}

// a commit held over an outage that ends more than 2^15 frames past its frame
// The serial comparison alone would take the commit for one almost 2^16 frames ahead, so only
// OVERDUE sends it late after relock. The transmitter either runs through the whole outage or
// resumes with its numbering jump_frames further on.
void commit_long_outage(const Options &opt) {
  const uint64_t seed = static_cast<uint64_t>(opt.num("seed", 1));
  const uint64_t outage_frames = static_cast<uint64_t>(opt.num("outage_frames", 32800));
  const uint64_t jump_frames = static_cast<uint64_t>(opt.num("jump_frames", 0));
  const uint64_t budget = 2 * (1 << 19) / kP + 16 * kFrameCycles;
  ChannelConfig cfg = traffic_config(seed, kQpsk, opt.num("esn0", 16.0));
  Traffic t(seed, cfg, budget);
  Bench &b = *t.bench;
  b.reset(8);
  t.acquire(kQpsk);
  t.wait_state(reg::kStateTrack, (1 << 19) / kP, "acquisition");
  t.wait_frames(2, "frames after acquisition");
  t.write_ok(reg::kCtrl, reg::kCtrlIrqEn);
  t.write_ok(reg::kIrqEnable, kIrqCmtLate | kIrqCmtOverdue);
  t.write_ok(reg::kIrqStatus, kIrqAll);

  // the outage cuts the line, and a second record of the same transmitter resumes it
  const uint16_t expiring = static_cast<uint16_t>(t.frame_number() + 4);
  t.write_ok(reg::kShadow, reg::shadow(0, kNtaps, 10));
  REQUIRE(t.write(reg::kCommit, expiring) == reg::kRespOkay, "commit before the outage refused");
  t.account->pause();
  const uint64_t outage_start = b.cycle();
  b.watchdog = outage_start + outage_frames * kFrameCycles + budget;
  b.feed(nullptr);
  t.run(outage_frames * kFrameCycles);
  const uint32_t during = t.read(reg::kCmtStatus);
  const uint32_t frame_reg = t.read(reg::kFrame);
  const uint32_t irq_during = t.read(reg::kIrqStatus);
  REQUIRE((during & kCmtPending) && (during & kCmtOverdue) && !(during & kCmtLate),
          "CMT_STATUS 0x%08x after frame %u passed in an outage", during, expiring);
  REQUIRE(frame_reg & kFrameEstimated, "FRAME 0x%08x without ESTIMATED in an outage", frame_reg);
  REQUIRE(jump_frames || static_cast<uint16_t>(static_cast<uint16_t>(frame_reg) - expiring) >= 0x8000,
          "FRAME 0x%08x at the end of the outage is not more than 2^15 frames past frame %u", frame_reg, expiring);
  REQUIRE((irq_during & kIrqCmtOverdue) && (irq_during & kIrqLos), "IRQ_STATUS 0x%08x in the outage", irq_during);

  // the transmitter went on sending at P symbols per cycle
  const uint64_t sent = static_cast<uint64_t>(cfg.start_position) + b.cycle() * kP;
  ChannelConfig resumed = cfg;
  resumed.seed = seed + 1000;
  resumed.first_frame = static_cast<uint16_t>(cfg.first_frame + sent / kFrameLen + jump_frames);
  resumed.start_position = static_cast<int>(sent % kFrameLen);
  t.stream = Channel(resumed).run((budget + 400) * kP);
  t.account.reset(new SymbolAccount(t.stream.frames));
  b.feed(&t.stream);
  const uint64_t relock_start = b.cycle();
  t.wait_state(reg::kStateTrack, (1 << 19) / kP, "relock after the outage");
  uint32_t status = t.read(reg::kCmtStatus);
  while (status & kCmtPending) {
    REQUIRE(b.cycle() - relock_start < (1 << 19) / kP + 8 * kFrameCycles,
            "commit for frame %u still pending after relock (0x%08x)", expiring, status);
    t.run(64);
    status = t.read(reg::kCmtStatus);
  }
  const uint32_t applied = t.read(reg::kCmtApplied);
  const uint16_t ahead = static_cast<uint16_t>(static_cast<uint16_t>(applied) - expiring);
  REQUIRE((status & kCmtLate) && (applied & kAppliedValid) && ahead >= 0x8000,
          "commit for frame %u over the outage: CMT_STATUS 0x%08x CMT_APPLIED 0x%08x, expected late by more than 2^15 "
          "frames",
          expiring, status, applied);
  REQUIRE(t.read(reg::kIrqStatus) & kIrqCmtLate, "CMT_LATE not raised by the overdue commit");
  REQUIRE(t.read(reg::kActive) == (reg::shadow(0, kNtaps, 10) & 0xff3f01), "ACTIVE 0x%08x after the late commit",
          t.read(reg::kActive));
  t.wait_frames(3, "frames after relock");
  info("commit for frame %u over a %llu-frame outage and a numbering jump of %llu frames applied late at frame %u, "
       "%u frames on, relock in %llu symbols",
       expiring, static_cast<unsigned long long>(outage_frames), static_cast<unsigned long long>(jump_frames),
       applied & 0xffff, ahead,
       static_cast<unsigned long long>((b.cycle() - relock_start) * kP));
}

// Every tone update that a scan window counts must come from compensator blocks made with the
// bank of that window's candidate. The window is taken from the generator model, which is held
// to the design on every generator output, and the blocks behind a tone update from the bank tag
// on the timing-recovery input and the detector timing of the timing recovery document.
class ScanWindowCheck {
 public:
  explicit ScanWindowCheck(Bench &bench) : bench_(bench), bus_(bench, kP, kNtaps), cdg_(kP) {}

  struct Candidate {
    int cd = 0;
    uint64_t generation = 0;
    uint64_t ack_cycle = 0;
    int counted = 0;
    int foreign = 0;
    int64_t first_clean = -1;  // cycles after the acknowledge
    int64_t last_foreign = -1;
  };

  void sample() {
    if (!failure_.empty()) return;
    const std::string gap = bus_.missing(
        {"dp_rst_n", "pre_valid", "cdc_bank", "cdc_active_bank", "cdc_swap_ack", "tr_tone_valid", "tr_tone_mag",
         "ctl_cd_target", "ctl_cd_step_max", "ctl_cd_step_gap", "ctl_scan_start", "ctl_scan_stop", "ctl_scan_step",
         "ctl_scan_dwell", "seq_cd_load", "seq_scan_go", "cdg_wr_en", "cdg_swap_req", "cdg_sts_cd_current",
         "cdg_sts_busy", "cdg_sts_scan_busy", "cdg_sts_scan_done", "cdg_sts_scan_best"});
    if (!gap.empty()) {
      failure_ = gap;
      return;
    }
    if (bench_.in_reset() || !bus_.flag("dp_rst_n")) {
      running_ = false;
      seen_reset_ = seen_reset_ || !bench_.in_reset() || bench_.cycle() > 2;
      return;
    }
    if (!running_ && !seen_reset_) return;
    if (!running_) restart();

    // generator model against the design
    cdg_.present();
    compare("cdg_swap_req", cdg_.swap_req, bus_.flag("cdg_swap_req"));
    compare("cdg_wr_en", cdg_.wr_en, bus_.flag("cdg_wr_en"));
    compare("cdg_sts_busy", cdg_.sts_busy, bus_.flag("cdg_sts_busy"));
    compare("cdg_sts_cd_current", cdg_.sts_cd_current, bus_.signed_number("cdg_sts_cd_current"));
    compare("cdg_sts_scan_busy", cdg_.sts_scan_busy, bus_.flag("cdg_sts_scan_busy"));
    compare("cdg_sts_scan_done", cdg_.sts_scan_done, bus_.flag("cdg_sts_scan_done"));
    compare("cdg_sts_scan_best", cdg_.sts_scan_best, bus_.signed_number("cdg_sts_scan_best"));
    if (!failure_.empty()) return;

    // bank generation of the timing-recovery input word
    const bool valid = bus_.flag("pre_valid");
    const bool bank = bus_.flag("cdc_bank");
    if (valid) {
      if (!have_tag_) {
        // no block is valid before the first swap, so the first valid word belongs to the last
        // acknowledged swap of its bank
        have_tag_ = true;
        tag_ = bank;
        for (uint64_t k = acks_; k >= 1 && generation_ == 0; --k)
          if (ack_bank_[k] == bank) generation_ = k;
      } else if (bank != tag_) {
        tag_ = bank;
        ++generation_;
        auto it = ack_bank_.find(generation_);
        if (it != ack_bank_.end() && it->second != bank)
          fail("output bank %d at generation %llu, the swap acknowledged bank %d", bank,
               static_cast<unsigned long long>(generation_), it->second);
      }
    }
    ring_[cycle_ % kRing] = {valid, generation_};

    sbr_model::CdgIn in;
    in.cd_target = static_cast<int>(bus_.signed_number("ctl_cd_target"));
    in.cd_step_max = static_cast<int>(bus_.signed_number("ctl_cd_step_max"));
    in.cd_step_gap = static_cast<int>(bus_.number("ctl_cd_step_gap"));
    in.scan_start = static_cast<int>(bus_.signed_number("ctl_scan_start"));
    in.scan_stop = static_cast<int>(bus_.signed_number("ctl_scan_stop"));
    in.scan_step = static_cast<int>(bus_.number("ctl_scan_step"));
    in.scan_dwell = static_cast<int>(bus_.number("ctl_scan_dwell"));
    in.cd_load = bus_.flag("seq_cd_load");
    in.scan_go = bus_.flag("seq_scan_go");
    in.tone_valid = bus_.flag("tr_tone_valid");
    in.tone_mag = static_cast<int>(bus_.number("tr_tone_mag"));
    in.swap_ack = bus_.flag("cdc_swap_ack");
    const bool idle = !cdg_.sts_busy;
    cdg_.clock(in);

    if (idle && in.scan_go && !in.cd_load) {
      candidates_.clear();
      expected_ = 0;
      const int step = static_cast<int16_t>(in.scan_step);
      const int stop = static_cast<int16_t>(in.scan_stop);
      int cd = static_cast<int16_t>(in.scan_start);
      do {
        ++expected_;
        cd += step;
      } while (step != 0 && (step > 0 ? cd <= stop : cd >= stop));
    }
    if (in.swap_ack) {
      ++acks_;
      ack_bank_[acks_] = bus_.flag("cdc_active_bank");
      if (have_tag_ && generation_ >= acks_ && ack_bank_[acks_] != ring_bank(acks_))
        fail("swap %llu acknowledged bank %d after its blocks left", static_cast<unsigned long long>(acks_),
             ack_bank_[acks_]);
      if (cdg_.sts_scan_busy) {
        Candidate c;
        c.cd = cdg_.sts_cd_current;
        c.generation = acks_;
        c.ack_cycle = cycle_;
        candidates_.push_back(c);
      }
    }

    if (cdg_.tone_counted) {
      if (candidates_.empty() || candidates_.back().cd != cdg_.window_cd) {
        fail("tone counted for %d ps/nm with no acknowledged candidate", cdg_.window_cd);
        return;
      }
      Candidate &c = candidates_.back();
      ++c.counted;
      // sub-block of NCO blocks c_last - kSubBlock + 1 to c_last, and the input words one block
      // either side that its interpolants and the straddling pair reach
      const int64_t last = static_cast<int64_t>(cycle_) - kToneT - 3;
      const int64_t first = last - kSubBlock;
      bool clean = first >= 0 && static_cast<int64_t>(cycle_) - first < static_cast<int64_t>(kRing);
      uint64_t seen = c.generation;
      for (int64_t k = first; clean && k <= last + 1; ++k) {
        const Word &w = ring_[k % kRing];
        clean = w.valid && w.generation == c.generation;
        if (!clean) seen = w.generation;
      }
      const int64_t after = static_cast<int64_t>(cycle_ - c.ack_cycle);
      if (clean) {
        if (c.first_clean < 0) c.first_clean = after;
      } else {
        ++c.foreign;
        c.last_foreign = after;
        ++foreign_;
        if (first_foreign_.empty())
          first_foreign_ = format(
              "candidate %d ps/nm (swap %llu): the tone update %lld cycles after its acknowledge comes from input "
              "words %lld to %lld cycles before it, which include bank generation %llu",
              c.cd, static_cast<unsigned long long>(c.generation), static_cast<long long>(after),
              static_cast<long long>(cycle_) - last - 1, static_cast<long long>(cycle_) - first,
              static_cast<unsigned long long>(seen));
      }
    }
    ++cycle_;
  }

  const std::string &failure() const { return failure_; }
  const std::vector<Candidate> &candidates() const { return candidates_; }
  int expected() const { return expected_; }
  int foreign() const { return foreign_; }
  const std::string &first_foreign() const { return first_foreign_; }

  // timing recovery: first step T cycles after a loop block, tone in cycle c_last + T + 3
  static constexpr int64_t kToneT = kP > 32 ? 16 : 15;
  static constexpr int64_t kSubBlock = 8 * (kP >= 64 ? 1 : 64 / kP);

 private:
  struct Word {
    bool valid = false;
    uint64_t generation = 0;
  };
  static constexpr uint64_t kRing = 512;

  void restart() {
    running_ = true;
    cycle_ = 0;
    cdg_ = sbr_model::Cdg(kP);
    have_tag_ = false;
    generation_ = acks_ = 0;
    ack_bank_.clear();
    candidates_.clear();
    for (auto &w : ring_) w = Word();
  }

  // bank of the words of a generation that is still in the ring
  int ring_bank(uint64_t generation) const {
    return static_cast<int>((generation - generation_) & 1) ^ (tag_ ? 1 : 0);
  }

  void compare(const char *name, int64_t expected, int64_t seen) {
    if (failure_.empty() && expected != seen)
      fail("%s at datapath cycle %llu: model %lld, design %lld (the generator does not follow its document)", name,
           static_cast<unsigned long long>(cycle_), static_cast<long long>(expected), static_cast<long long>(seen));
  }

  void fail(const char *fmt, ...) {
    char buf[512];
    va_list ap;
    va_start(ap, fmt);
    std::vsnprintf(buf, sizeof buf, fmt, ap);
    va_end(ap);
    if (failure_.empty()) failure_ = buf;
  }

  Bench &bench_;
  BusReader bus_;
  sbr_model::Cdg cdg_;
  bool running_ = false, seen_reset_ = false;
  uint64_t cycle_ = 0;
  bool have_tag_ = false, tag_ = false;
  uint64_t generation_ = 0, acks_ = 0;
  std::map<uint64_t, int> ack_bank_;
  std::array<Word, kRing> ring_{};
  std::vector<Candidate> candidates_;
  int expected_ = 0;
  int foreign_ = 0;
  std::string first_foreign_;
  std::string failure_;
};

// bit errors of one LLR frame against the transmitted frame of its number
struct FrameErrors {
  uint16_t number = 0;
  uint64_t first_cycle = 0;
  uint64_t last_cycle = 0;
  uint64_t bits = 0;
  uint64_t errors[2] = {0, 0};
  uint64_t total() const { return errors[0] + errors[1]; }
};

FrameErrors count_frame_errors(const RxFrame &rx, const std::vector<Frame> &sent, uint16_t number) {
  FrameErrors e;
  e.number = number;
  e.first_cycle = rx.first_cycle;
  e.last_cycle = rx.last_cycle;
  for (const Frame &f : sent) {
    if (f.number != number) continue;
    for (int pol = 0; pol < 2; ++pol) {
      const auto &llr = rx.llr[pol];
      const auto &bits = f.data_bits[pol];
      e.bits += bits.size();
      for (size_t i = 0; i < bits.size() && i < llr.size(); ++i)
        e.errors[pol] += static_cast<uint64_t>((llr[i] < 0) != (bits[i] != 0));
    }
    break;
  }
  return e;
}

// acquisition from reset as software runs it, counted to the first LLR frame
void acquisition(const Options &opt) {
  const uint64_t seed = static_cast<uint64_t>(opt.num("seed", 1));
  const Modulation mod = opt.num("mod", 0) != 0 ? kQam16 : kQpsk;
  const int cd = static_cast<int>(opt.num("cd", 0));
  const bool scan = opt.num("scan", 0) != 0;
  const uint64_t limit_symbols = scan ? (1u << 21) : (1u << 18);
  // +check_frames=N judges the first N frames after TRACK: up to early_ber of the bits before frame
  // clean_from, then at most clean_errors bit errors per frame
  const int check_frames = static_cast<int>(opt.num("check_frames", 0));
  const double early_ber = opt.num("early_ber", 0.016);
  const int clean_from = static_cast<int>(opt.num("clean_from", 6));
  const uint64_t clean_errors = static_cast<uint64_t>(opt.num("clean_errors", 0));
  const uint64_t budget = limit_symbols / kP + (8 + std::max(check_frames, 0)) * kFrameCycles;
  ChannelConfig cfg = traffic_config(seed, mod, opt.num("esn0", mod == kQpsk ? 12.0 : 18.0));
  cfg.cd_on = cd != 0;
  cfg.cd_ps_nm = cd;
  if (opt.has("freq")) {
    cfg.freq_on = true;
    cfg.freq_hz = opt.num("freq", 0.0);
  }
  apply_static_options(opt, cfg);
  // reset registers apart from CD_TARGET, which carries the channel dispersion when it is not 0
  const bool reset_registers = opt.num("reset_registers", 0) != 0;
  REQUIRE(!reset_registers || !scan, "+reset_registers needs known dispersion");
  const bool check_foe = opt.has("foe_limit_mhz");
  const bool watch_foe = check_foe || check_frames > 0;
  const double foe_limit = opt.num("foe_limit_mhz", 0.0) * 1e6;
  const double offset = cfg.freq_on ? cfg.freq_hz : 0.0;
  Traffic t(seed, cfg, budget);
  print_static_options(cfg, t.stream);
  t.account->max_frame_errors = 1 << 20;
  Bench &b = *t.bench;

  // every frame the account takes is counted per polarization; after a restart the account
  // accepts a gap before the first frame that starts later
  std::vector<FrameErrors> received;
  uint64_t gap_after = 0;
  if (check_frames > 0) {
    b.sink().on_frame = [&t, &received, &gap_after](const RxFrame &f) {
      if (gap_after != 0 && f.first_cycle > gap_after) {
        t.account->allow_gap();
        gap_after = 0;
      }
      const size_t before = t.account->numbers.size();
      t.account->frame(f);
      if (t.account->numbers.size() > before)
        received.push_back(count_frame_errors(f, t.stream.frames, t.account->numbers.back()));
    };
  }
  ScanWindowCheck window(b);
  if (scan) b.on_sample = [&] { window.sample(); };
  b.reset(8);

  // software loads the setting in one step when no traffic has to follow it; campus has no
  // compensator, and its CD_TARGET sets the lag of the timing tone instead
  const bool campus = SBR_VARIANT != 0;
  const int step_max = static_cast<int>(opt.num("step_max", 0));
  if (!campus && !reset_registers) t.write_ok(reg::kCdStep, (256u << 16) | static_cast<uint16_t>(step_max));

  uint64_t start = 0;
  if (scan) {
    t.write_ok(reg::kCtrl, reg::kCtrlScanEn);
  } else if (!reset_registers || cd != 0) {
    t.write_ok(reg::kCdTarget, static_cast<uint16_t>(cd));
  }
  if (mod == kQpsk) {
    t.write_ok(reg::kCtrl, reg::kCtrlAcqStart | (scan ? reg::kCtrlScanEn : 0));
  } else {
    t.write_ok(reg::kShadow, reg::shadow(1, kNtaps, reg::mu_acq_reset(kP)));
    t.write_ok(reg::kCommit, reg::kCommitImm);
  }
  start = std::max(b.aw_edge, b.w_edge);
  uint32_t state = 99;
  uint64_t track_cycle = 0;
  std::string path;
  // coarse estimate read from MON_FOE at each entry to CPR, in hertz
  std::vector<double> entry_foe;
  std::string entries;

  // Each state is logged with the symbol count at which it was first seen, to within one poll. In
  // FOE with the estimate watched, and in FS, STATUS is read back to back, so that CPR and TRACK
  // are seen in their first cycles.
  auto poll = [&] {
    t.run((watch_foe && state == kStateFoe) || state == kStateFs ? 1 : std::max(1, 1024 / kP));
    const uint32_t s = t.state();
    if (s == state) return;
    if (watch_foe && s == kStateCpr) {
      const uint64_t seen = b.cycle();
      const double foe = static_cast<int32_t>(t.read(reg::kMonFoe)) * kSymbolRate / 16777216.0;
      entry_foe.push_back(foe);
      entries += format("%s MON_FOE %.1f MHz at CPR entry %zu", entries.empty() ? ";" : ",", foe * 1e-6,
                        entry_foe.size());
      info("CPR entry %zu at %llu symbols: MON_FOE %.2f MHz for an offset of %.2f MHz, read %llu cycles after "
           "STATUS showed CPR (state before %s)",
           entry_foe.size(), static_cast<unsigned long long>((seen - start) * kP), foe * 1e-6, offset * 1e-6,
           static_cast<unsigned long long>(b.cycle() - seen), reg::state_name(state));
    }
    if (s < state) track_cycle = 0;
    if (s == reg::kStateTrack) track_cycle = b.cycle();
    state = s;
    path += format("%s%s@%llu", path.empty() ? "" : " ", reg::state_name(s),
                   static_cast<unsigned long long>((b.cycle() - start) * kP));
  };
  while (b.sink().frames() == 0 && !b.sink().in_frame()) {
    const uint64_t symbols = (b.cycle() - start) * kP;
    REQUIRE(symbols <= limit_symbols,
            "no LLR frame within %llu symbols (state %s, visited %s, SEQ_INFO 0x%08x, FS_STATUS 0x%08x, CNT_EQA "
            "0x%08x%s)",
            static_cast<unsigned long long>(limit_symbols), reg::state_name(state), path.c_str(),
            t.read(reg::kSeqInfo), t.read(kFsStatus), t.read(reg::kCntEqa), entries.c_str());
    poll();
  }
  const uint64_t symbols = (b.sink().first_sof_cycle() - start) * kP;
  REQUIRE(symbols <= limit_symbols, "first LLR frame after %llu symbols, limit %llu (states %s%s)",
          static_cast<unsigned long long>(symbols), static_cast<unsigned long long>(limit_symbols), path.c_str(),
          entries.c_str());
  std::printf("RESULT acquisition_symbols %llu\n", static_cast<unsigned long long>(symbols));
  uint64_t acquired = symbols;
  if (check_foe) {
    // the estimate at the first entry decides, because a later one only follows a time-out
    REQUIRE(!entry_foe.empty(), "no entry to CPR seen before the first frame (states %s)", path.c_str());
    std::printf("RESULT foe_entry_error_mhz %.3f\n", (entry_foe[0] - offset) * 1e-6);
    REQUIRE(std::fabs(entry_foe[0] - offset) <= foe_limit,
            "MON_FOE %.1f MHz at the first entry to CPR for an offset of %.1f MHz, limit %.0f MHz (first frame after "
            "%llu symbols, states %s%s)",
            entry_foe[0] * 1e-6, offset * 1e-6, foe_limit * 1e-6, static_cast<unsigned long long>(symbols),
            path.c_str(), entries.c_str());
  }
  // the receiver has acquired when it enters TRACK, which must come within the limit of the first
  // frame; the wait for it goes on for four frames past the limit, to give the count
  const uint64_t track_wait = limit_symbols + 4 * kFrameLen;
  if (check_frames > 0) {
    // frames of the acquisition that holds: a restart after frames begins a new one, whose first
    // frame and TRACK must still come within the limit, and frames cut by the restart are not judged
    const uint64_t check_limit = limit_symbols / kP + (check_frames + 4) * kFrameCycles;
    const int poll_cycles = std::max(1, 256 / kP);
    uint64_t first_sof = b.sink().first_sof_cycle();
    uint64_t last_poll = b.cycle();
    uint64_t restart_seen = 0, cut_after = 0;
    size_t judged = 0;
    int after_track = 0;
    int restarts = 0;
    std::string counts, violation;
    while (after_track < check_frames) {
      REQUIRE(b.cycle() - start <= check_limit,
              "%d of %d frames after TRACK within %llu symbols (state %s, visited %s, SEQ_INFO 0x%08x, CNT_EQA 0x%08x, "
              "bit errors per frame%s)",
              after_track, check_frames, static_cast<unsigned long long>(check_limit * kP), reg::state_name(state),
              path.c_str(), t.read(reg::kSeqInfo), t.read(reg::kCntEqa), counts.c_str());
      REQUIRE(first_sof != 0 || (b.cycle() - start) * kP <= limit_symbols,
              "no LLR frame within %llu symbols after a restart (state %s, visited %s, SEQ_INFO 0x%08x, bit errors per "
              "frame%s%s)",
              static_cast<unsigned long long>(limit_symbols), reg::state_name(state), path.c_str(),
              t.read(reg::kSeqInfo), counts.c_str(), entries.c_str());
      REQUIRE(track_cycle != 0 || (b.cycle() - start) * kP <= track_wait,
              "TRACK not entered within %llu symbols%s (state %s, visited %s, SEQ_INFO 0x%08x, CNT_EQA 0x%08x, bit "
              "errors per frame%s%s)",
              static_cast<unsigned long long>(track_wait), restarts > 0 ? " after a restart" : "",
              reg::state_name(state), path.c_str(), t.read(reg::kSeqInfo), t.read(reg::kCntEqa), counts.c_str(),
              entries.c_str());
      t.run(poll_cycles);
      const uint32_t s = t.state();
      if (s != state) {
        if (s < state) {
          ++restarts;
          track_cycle = 0;
          after_track = 0;
          first_sof = 0;
          cut_after = last_poll;
          restart_seen = gap_after = b.cycle();
          counts += format(" | restart (SEQ_INFO 0x%08x) |", t.read(reg::kSeqInfo));
          violation.clear();
        }
        if (s == reg::kStateTrack) track_cycle = b.cycle();
        if (s == kStateCpr) {
          const double foe = static_cast<int32_t>(t.read(reg::kMonFoe)) * kSymbolRate / 16777216.0;
          entry_foe.push_back(foe);
          entries += format(", MON_FOE %.1f MHz at CPR entry %zu", foe * 1e-6, entry_foe.size());
        }
        state = s;
        path += format(" %s@%llu", reg::state_name(s), static_cast<unsigned long long>((b.cycle() - start) * kP));
      }
      last_poll = b.cycle();

      for (; judged < received.size(); ++judged) {
        const FrameErrors &f = received[judged];
        if (restart_seen != 0 && f.first_cycle <= restart_seen) {
          if (f.last_cycle > cut_after) counts += format(" %llu (cut)", static_cast<unsigned long long>(f.total()));
          continue;
        }
        if (first_sof == 0) first_sof = f.first_cycle;
        const bool tracked = track_cycle != 0 && f.first_cycle >= track_cycle;
        if (tracked) ++after_track;
        const uint64_t allowed = tracked && after_track >= clean_from
                                     ? clean_errors
                                     : static_cast<uint64_t>(std::floor(early_ber * static_cast<double>(f.bits)));
        const uint32_t nvar = t.read(reg::kMonNvar);
        info("frame %u %s: %llu bit errors of %llu (X %llu, Y %llu, allowed %llu), MON_NVAR 0x%08x", f.number,
             tracked ? format("%d after TRACK", after_track).c_str() : "before TRACK",
             static_cast<unsigned long long>(f.total()), static_cast<unsigned long long>(f.bits),
             static_cast<unsigned long long>(f.errors[0]), static_cast<unsigned long long>(f.errors[1]),
             static_cast<unsigned long long>(allowed), nvar);
        counts += format(" %s%llu", tracked ? "" : "pre ", static_cast<unsigned long long>(f.total()));
        if (f.total() > allowed && violation.empty())
          violation = format("frame %u %s carries %llu bit errors (X %llu, Y %llu), allowed %llu", f.number,
                             tracked ? format("%d after TRACK", after_track).c_str() : "before TRACK",
                             static_cast<unsigned long long>(f.total()), static_cast<unsigned long long>(f.errors[0]),
                             static_cast<unsigned long long>(f.errors[1]), static_cast<unsigned long long>(allowed));
        if (after_track >= check_frames) break;
      }
    }
    const uint64_t held = (first_sof - start) * kP;
    acquired = held;
    std::printf("RESULT frame_errors%s\n", counts.c_str());
    std::printf("RESULT restarts_after_frames %d\n", restarts);
    std::printf("RESULT acquisition_symbols %llu\n", static_cast<unsigned long long>(held));
    REQUIRE(violation.empty(), "%s (bit errors per frame%s; states %s%s)", violation.c_str(), counts.c_str(),
            path.c_str(), entries.c_str());
    REQUIRE(held <= limit_symbols, "first LLR frame of the acquisition that holds after %llu symbols, limit %llu "
            "(%d restarts after frames, states %s%s)",
            static_cast<unsigned long long>(held), static_cast<unsigned long long>(limit_symbols), restarts,
            path.c_str(), entries.c_str());
  } else {
    while (state != reg::kStateTrack) {
      REQUIRE((b.cycle() - start) * kP <= track_wait,
              "TRACK not entered within %llu symbols, first LLR frame after %llu symbols (state %s, visited %s, "
              "SEQ_INFO 0x%08x, FS_STATUS 0x%08x, CNT_EQA 0x%08x%s)",
              static_cast<unsigned long long>(track_wait), static_cast<unsigned long long>(symbols),
              reg::state_name(state), path.c_str(), t.read(reg::kSeqInfo), t.read(kFsStatus), t.read(reg::kCntEqa),
              entries.c_str());
      poll();
    }
  }
  const uint64_t track_symbols = (track_cycle - start) * kP;
  std::printf("RESULT track_symbols %llu\n", static_cast<unsigned long long>(track_symbols));
  REQUIRE(track_symbols <= limit_symbols, "TRACK entered after %llu symbols, limit %llu (first LLR frame after %llu "
          "symbols, SEQ_INFO 0x%08x, states %s%s)",
          static_cast<unsigned long long>(track_symbols), static_cast<unsigned long long>(limit_symbols),
          static_cast<unsigned long long>(acquired), t.read(reg::kSeqInfo), path.c_str(), entries.c_str());
  t.wait_frames(2, "frames after acquisition");
  const int16_t current = static_cast<int16_t>(t.read(reg::kMonCd) & 0xffff);
  const int16_t best = static_cast<int16_t>(t.read(reg::kMonCd) >> 16);
  if (scan) {
    // MON_CD.SCAN_BEST within one scan step of the channel (control document, Monitor accuracy)
    const int step = static_cast<int16_t>(t.read(reg::kScanStep) & 0xffff);
    std::printf("RESULT scan_best_error %d\n", best - cd);
    REQUIRE(std::abs(best - cd) <= step,
            "MON_CD.SCAN_BEST %d ps/nm for a channel at %d ps/nm, more than the scan step of %d ps/nm off", best, cd,
            step);
    REQUIRE(current == best, "MON_CD.CURRENT %d after the scan chose %d", current, best);
    REQUIRE(t.read(reg::kIrqStatus) & kIrqScanDone, "IRQ_STATUS.SCAN_DONE not set after the scan");

    // scan windows against the banks behind their tone updates
    REQUIRE(window.failure().empty(), "scan window check: %s", window.failure().c_str());
    const auto &windows = window.candidates();
    REQUIRE(!windows.empty() && static_cast<int>(windows.size()) == window.expected(),
            "%zu scan windows seen, the scan range and step give %d", windows.size(), window.expected());
    int fewest = INT32_MAX, most = 0;
    int64_t clean_min = INT64_MAX, clean_max = -1, foreign_last = -1;
    for (const auto &w : windows) {
      fewest = std::min(fewest, w.counted);
      most = std::max(most, w.counted);
      clean_min = std::min(clean_min, w.first_clean);
      clean_max = std::max(clean_max, w.first_clean);
      foreign_last = std::max(foreign_last, w.last_foreign);
    }
    const std::string last =
        foreign_last < 0 ? ""
                         : format(" (the last %lld cycles after an acknowledge)", static_cast<long long>(foreign_last));
    info("scan windows: %zu candidates, %d to %d tone updates counted in each, %d of them from blocks of another "
         "bank%s, the first from the candidate's own bank %lld to %lld cycles after the acknowledge",
         windows.size(), fewest, most, window.foreign(), last.c_str(), static_cast<long long>(clean_min),
         static_cast<long long>(clean_max));
    std::printf("RESULT scan_foreign_tones %d\n", window.foreign());
    REQUIRE(fewest > 0, "a scan window counted no tone update");
    REQUIRE(window.foreign() == 0, "%d tone updates counted in scan windows come from blocks of another bank, first %s",
            window.foreign(), window.first_foreign().c_str());
  } else if (campus) {
    REQUIRE(current == 0, "MON_CD.CURRENT %d in campus", current);
  } else {
    REQUIRE(current == cd, "MON_CD.CURRENT %d after loading %d", current, cd);
  }
  info("acquisition %s %s at %d ps/nm: first frame after %llu symbols, TRACK after %llu symbols (limit %llu), "
       "estimate %d, states %s",
       mod == kQpsk ? "QPSK" : "16QAM", scan ? "with the scan" : "known", cd, static_cast<unsigned long long>(acquired),
       static_cast<unsigned long long>(track_symbols), static_cast<unsigned long long>(limit_symbols),
       scan ? best : current, path.c_str());
}

// DP-QPSK from reset registers: EQA_CONV, once seen set in FOE, stays set through CPR and FS into
// TRACK without a restart. STATUS is read back to back from FOE on, a few cycles apart, so that a
// clear for one error power period (about 1,000 cycles at P = 8) cannot pass unseen. The run goes
// on to TRACK after a clear, to give the time in FS.
void convergence_kept(const Options &opt) {
  const uint64_t seed = static_cast<uint64_t>(opt.num("seed", 1));
  const uint64_t limit_symbols = 1u << 18;
  ChannelConfig cfg = traffic_config(seed, kQpsk, opt.num("esn0", 24.0));
  apply_static_options(opt, cfg);
  Traffic t(seed, cfg, limit_symbols / kP + 8 * kFrameCycles);
  print_static_options(cfg, t.stream);
  t.account->max_frame_errors = 1 << 20;
  Bench &b = *t.bench;
  b.reset(8);
  t.write_ok(reg::kCtrl, reg::kCtrlAcqStart);
  const uint64_t start = std::max(b.aw_edge, b.w_edge);
  auto symbols = [&](uint64_t cycle) { return static_cast<unsigned long long>((cycle - start) * kP); };

  uint32_t state = 99;
  std::string path;
  uint64_t set_cycle = 0, fs_cycle = 0, track_cycle = 0, reads = 0;
  uint32_t seq_at_set = 0;
  bool shown = false;
  std::string clear;
  while (state != reg::kStateTrack) {
    REQUIRE((b.cycle() - start) * kP <= limit_symbols, "TRACK not entered within %llu symbols (state %s, visited %s, "
            "SEQ_INFO 0x%08x)", static_cast<unsigned long long>(limit_symbols), reg::state_name(state), path.c_str(),
            t.read(reg::kSeqInfo));
    t.run(state != 99 && state >= kStateFoe ? 1 : std::max(1, 1024 / kP));
    const uint32_t status = t.read(reg::kStatus);
    const uint64_t seen = b.cycle();
    const uint32_t s = status & reg::kStatusStateMask;
    const bool converged = (status & kStatusEqaConv) != 0;
    if (s != state) {
      path += format("%s%s@%llu", path.empty() ? "" : " ", reg::state_name(s), symbols(seen));
      REQUIRE(state == 99 || s > state || set_cycle == 0, "restart from %s to %s after %llu symbols, EQA_CONV set "
              "since %llu symbols (SEQ_INFO 0x%08x, states %s)", reg::state_name(state), reg::state_name(s),
              symbols(seen), symbols(set_cycle), t.read(reg::kSeqInfo), path.c_str());
      state = s;
      if (s == kStateFs) fs_cycle = seen;
      if (s == reg::kStateTrack) track_cycle = seen;
    }
    if (set_cycle == 0 && s == kStateFoe && converged) {
      set_cycle = seen;
      seq_at_set = t.read(reg::kSeqInfo);
    }
    REQUIRE(set_cycle != 0 || s < kStateCpr || s > reg::kStateTrack,
            "state %s without EQA_CONV seen set in FOE (STATUS 0x%08x, states %s)", reg::state_name(s), status,
            path.c_str());
    if (set_cycle == 0) continue;
    ++reads;
    if (converged != shown) {
      shown = converged;
      path += format(" EQA_CONV%s@%llu", converged ? "" : " clear", symbols(seen));
    }
    if (!converged && clear.empty())
      clear = format("EQA_CONV clear in %s after %llu symbols, set since %llu symbols and seen in %llu reads (STATUS "
                     "0x%08x, SEQ_INFO 0x%08x, CNT_EQA 0x%08x)", reg::state_name(s), symbols(seen),
                     symbols(set_cycle), static_cast<unsigned long long>(reads - 1), status, t.read(reg::kSeqInfo),
                     t.read(reg::kCntEqa));
  }
  const uint32_t seq = t.read(reg::kSeqInfo);
  REQUIRE(seq == seq_at_set, "SEQ_INFO 0x%08x in TRACK, 0x%08x when EQA_CONV was first seen in FOE (states %s)", seq,
          seq_at_set, path.c_str());
  const uint64_t fs_cycles = track_cycle - fs_cycle;
  std::printf("RESULT fs_cycles %llu\n", static_cast<unsigned long long>(fs_cycles));
  std::printf("RESULT track_symbols %llu\n", symbols(track_cycle));
  REQUIRE(clear.empty(), "%s, then %llu cycles in FS (states %s)", clear.c_str(),
          static_cast<unsigned long long>(fs_cycles), path.c_str());
  info("EQA_CONV set in %llu reads from FOE to TRACK, %llu cycles in FS, TRACK after %llu symbols, states %s",
       static_cast<unsigned long long>(reads), static_cast<unsigned long long>(fs_cycles), symbols(track_cycle),
       path.c_str());
}

// loss of signal in TRACK restarts from SETTLE, and frames resume in sequence
void relock(const Options &opt) {
  const uint64_t seed = static_cast<uint64_t>(opt.num("seed", 1));
  const uint64_t budget = 3 * (1 << 18) / kP + 20000;
  Traffic t(seed, traffic_config(seed, kQpsk, opt.num("esn0", 16.0)), budget);
  Bench &b = *t.bench;
  b.reset(8);
  t.acquire(kQpsk);
  t.wait_state(reg::kStateTrack, (1 << 19) / kP, "acquisition");
  t.wait_frames(2, "frames after acquisition");
  t.write_ok(reg::kIrqStatus, kIrqAll);
  const uint32_t los_len = t.read(reg::kLosCfg) & 0xffff;
  const int last_before = t.account->last_number();
  const size_t count_before = t.account->frames();
  t.account->pause();
  b.set_adc_drop(100);
  b.run(los_len + 200 + t.rng.below(kFrameCycles));
  t.check();
  const uint32_t status = t.read(reg::kStatus);
  REQUIRE(status & kStatusLos, "STATUS 0x%08x without LOS after %u cycles without data", status, los_len + 200);
  b.set_adc_drop(0);
  const uint32_t info_reg = t.read(reg::kSeqInfo);
  REQUIRE((info_reg & 0xf) == kCauseLos && (info_reg >> 4 & 0xf) == reg::kStateTrack &&
              (info_reg >> 8 & 0xf) == kStateSettle,
          "SEQ_INFO 0x%08x after a loss of signal in TRACK, expected cause 7 from TRACK to SETTLE", info_reg);
  const uint32_t irq = t.read(reg::kIrqStatus);
  REQUIRE((irq & kIrqLos) && (irq & kIrqAcqRestart), "IRQ_STATUS 0x%08x after a loss of signal", irq);

  // the states after the restart climb from SETTLE to TRACK
  const uint64_t start = b.cycle();
  uint32_t state = t.state();
  std::string path = reg::state_name(state);
  while (state != reg::kStateTrack) {
    REQUIRE((b.cycle() - start) * kP < (1u << 18), "relock not reached within 2^18 symbols (path %s)", path.c_str());
    t.run(64);
    const uint32_t s = t.state();
    if (s != state) {
      REQUIRE(s > state, "state went back from %s to %s after a loss of signal", reg::state_name(state),
              reg::state_name(s));
      state = s;
      path += std::string(" ") + reg::state_name(s);
    }
  }
  REQUIRE(path.rfind("SETTLE", 0) == 0 || path.rfind("CD", 0) == 0, "restart after loss of signal went %s", path.c_str());
  t.account->resume();
  t.wait_frames(3, "frames after relock");
  info("loss of signal after frame %d, relock in %llu symbols through %s, frames resume at %u", last_before,
       static_cast<unsigned long long>((b.cycle() - start) * kP), path.c_str(), t.account->numbers[count_before]);
}

// MON_SNR of a noise variance as the control unit converts it
int snr_code(uint32_t n) {
  if (n == 0) return 0x7fff;
  int e = 0;
  while ((n >> (e + 1)) != 0) ++e;
  const int m = static_cast<int>((16 * n) >> e) - 16;
  const int x = 16 * 15 - (16 * e + m);
  return static_cast<int>(std::floor((771.0 * x + 128.0) / 256.0));
}

// monitors against the channel's true values, and the interrupts of acquisition and commits
void monitors(const Options &opt) {
  const uint64_t seed = static_cast<uint64_t>(opt.num("seed", 1));
  const double esn0 = opt.num("esn0", 16.0);
  const double freq = opt.num("freq", 1.0e9);
  const double ppm = opt.num("ppm", 100.0);
  const int cd = static_cast<int>(opt.num("cd", 1000));
  ChannelConfig cfg = traffic_config(seed, kQpsk, esn0);
  cfg.freq_on = true;
  cfg.freq_hz = freq;
  cfg.sampling_on = true;
  cfg.ppm = ppm;
  cfg.cd_on = true;
  cfg.cd_ps_nm = cd;
  Traffic t(seed, cfg, (1 << 19) / kP + 20 * kFrameCycles);
  Bench &b = *t.bench;
  b.reset(8);
  t.write_ok(reg::kIrqEnable, kIrqAll);
  t.write_ok(reg::kCdTarget, static_cast<uint16_t>(cd));
  t.write_ok(reg::kCtrl, reg::kCtrlIrqEn | reg::kCtrlAcqStart);
  t.wait_state(reg::kStateTrack, (1 << 19) / kP, "acquisition");
  t.wait_frames(3, "frames after acquisition");

  const uint32_t irq = t.read(reg::kIrqStatus);
  REQUIRE(irq & kIrqAcqLocked, "IRQ_STATUS 0x%08x without ACQ_LOCKED in TRACK", irq);
  REQUIRE(b.top()->irq, "irq low with ACQ_LOCKED set and enabled");
  t.write_ok(reg::kIrqStatus, irq);
  b.run(2);
  const uint32_t left = t.read(reg::kIrqStatus);
  REQUIRE(!(left & irq & (kIrqAcqLocked | kIrqAcqRestart)), "IRQ_STATUS 0x%08x after clearing 0x%08x", left, irq);

  // noise variance and its conversion to 1/16 dB, read again when a frame ended between the reads
  uint32_t nvar = 0, snr = 0;
  for (int attempt = 0; attempt < 4; ++attempt) {
    nvar = t.read(reg::kMonNvar);
    snr = t.read(reg::kMonSnr);
    if (t.read(reg::kMonNvar) == nvar) break;
  }
  for (int pol = 0; pol < 2; ++pol) {
    const uint32_t n = (nvar >> (16 * pol)) & 0xffff;
    const int reported = static_cast<int16_t>((snr >> (16 * pol)) & 0xffff);
    REQUIRE(n > 0, "MON_NVAR 0x%08x in TRACK", nvar);
    REQUIRE(reported == snr_code(n), "MON_SNR %d for MON_NVAR %u, the conversion gives %d", reported, n, snr_code(n));
    const double from_nvar = 10.0 * std::log10(32768.0 / n);
    REQUIRE(std::fabs(reported / 16.0 - from_nvar) <= 0.5, "MON_SNR %.2f dB for MON_NVAR %u (%.2f dB)",
            reported / 16.0, n, from_nvar);
    // accuracy against the channel is checked by the monitor_accuracy runs
    info("pol %c: MON_NVAR %u, MON_SNR %.2f dB, channel %.2f dB", pol ? 'Y' : 'X', n, reported / 16.0, esn0);
  }

  // dispersion, carrier offset and timing offset
  const int16_t cd_now = static_cast<int16_t>(t.read(reg::kMonCd) & 0xffff);
  REQUIRE(cd_now == cd, "MON_CD.CURRENT %d with %d loaded", cd_now, cd);
  const int32_t foe = static_cast<int32_t>(t.read(reg::kMonFoe));
  const double foe_hz = foe * kSymbolRate / 16777216.0;
  const int32_t tr = static_cast<int32_t>(t.read(reg::kMonTr));
  const double tr_ppm = -tr * 1e6 / 4294967296.0;
  info("MON_FOE %d (%.1f MHz, channel %.1f MHz), MON_TR %d (%.1f ppm, channel %.1f ppm)", foe, foe_hz * 1e-6,
       freq * 1e-6, tr, tr_ppm, ppm);
  REQUIRE(std::fabs(tr_ppm - ppm) <= 25.0, "MON_TR reads %.1f ppm for a %.1f ppm offset", tr_ppm, ppm);
  REQUIRE(std::fabs(foe_hz - freq) <= 0.01 * std::fabs(freq) + 1e6, "MON_FOE reads %.1f MHz for a %.1f MHz offset",
          foe_hz * 1e-6, freq * 1e-6);

  // a commit completes with CMT_DONE
  t.write_ok(reg::kIrqStatus, kIrqAll);
  const uint16_t frame = static_cast<uint16_t>(t.frame_number() + 3);
  expect_on_time(commit_and_wait(t, reg::shadow(0, kNtaps, 9), frame, "monitor commit"), frame, "monitor commit");
  REQUIRE(t.read(reg::kIrqStatus) & kIrqCmtDone, "CMT_DONE not set by a completed commit");
  t.write_ok(reg::kIrqStatus, kIrqCmtDone);
  b.run(2);
  REQUIRE(!(t.read(reg::kIrqStatus) & kIrqCmtDone), "CMT_DONE not cleared by a write of one");
}

// interrupts of a step time-out and of a loss of frame lock, each raised by a real event
void interrupts(const Options &opt) {
  const uint64_t seed = static_cast<uint64_t>(opt.num("seed", 1));
  Traffic t(seed, traffic_config(seed, kQpsk, opt.num("esn0", 16.0)), 3 * (1 << 18) / kP + 40 * kFrameCycles);
  Bench &b = *t.bench;
  b.reset(8);
  t.write_ok(reg::kIrqEnable, kIrqAll);

  // CMA cannot converge in one time unit, so the step times out and restarts from TR
  const uint32_t to2 = t.read(kSeqTo2);
  t.write_ok(kSeqTo2, (to2 & 0xffff0000u) | 1);
  t.write_ok(reg::kCtrl, reg::kCtrlIrqEn | reg::kCtrlAcqStart);
  const uint64_t start = b.cycle();
  while (!(t.read(reg::kIrqStatus) & kIrqAcqTimeout)) {
    REQUIRE(b.cycle() - start < (1 << 18) / kP, "no ACQ_TIMEOUT with CMA_TO = 1");
    t.run(64);
  }
  const uint32_t timeout_info = t.read(reg::kSeqInfo);
  REQUIRE((timeout_info & 0xf) == kCauseTimeout && (timeout_info >> 4 & 0xf) == kStateCma &&
              (timeout_info >> 8 & 0xf) == kStateTr,
          "SEQ_INFO 0x%08x after a CMA time-out, expected cause 4 from CMA to TR", timeout_info);
  b.run(2);
  REQUIRE(b.top()->irq, "irq low with ACQ_TIMEOUT set and enabled");
  t.write_ok(kSeqTo2, to2);
  t.write_ok(reg::kIrqStatus, kIrqAcqTimeout | kIrqAcqRestart);
  b.run(2);
  REQUIRE(!(t.read(reg::kIrqStatus) & (kIrqAcqTimeout | kIrqAcqRestart)), "ACQ_TIMEOUT not cleared by a write of one");
  info("CMA time-out raised ACQ_TIMEOUT and restarted from TR");

  t.wait_state(reg::kStateTrack, (1 << 19) / kP, "acquisition");
  t.wait_frames(2, "frames after acquisition");

  // without loss-of-signal detection an outage ends in a loss of frame lock
  t.write_ok(reg::kLosCfg, 0);
  t.write_ok(reg::kIrqStatus, kIrqAll);
  b.run(4);
  REQUIRE(!b.top()->irq, "irq high with IRQ_STATUS cleared");
  t.account->pause();
  b.set_adc_drop(100);
  const uint64_t outage = b.cycle();
  while (!(t.read(reg::kIrqStatus) & kIrqFrameLost)) {
    REQUIRE(b.cycle() - outage < 16 * kFrameCycles, "no FRAME_LOST within 16 frames of an outage");
    t.run(64);
  }
  b.set_adc_drop(0);
  const uint32_t lost_info = t.read(reg::kSeqInfo);
  const uint32_t irq = t.read(reg::kIrqStatus);
  REQUIRE(!(irq & kIrqLos), "LOS raised with LOS_CFG = 0");
  REQUIRE(b.top()->irq, "irq low with FRAME_LOST set and enabled");
  info("FRAME_LOST %llu cycles into the outage, SEQ_INFO 0x%08x, IRQ_STATUS 0x%08x",
       static_cast<unsigned long long>(b.cycle() - outage), lost_info, irq);
  REQUIRE(((lost_info & 0xf) == kCauseFrameLost && (lost_info >> 8 & 0xf) == kStateFoe) ||
              ((lost_info & 0xf) == kCauseDiverge && (lost_info >> 8 & 0xf) == kStateCma),
          "SEQ_INFO 0x%08x after a loss of frame lock, expected cause 5 to FOE (or 6 to CMA)", lost_info);
  t.write_ok(reg::kIrqStatus, irq);
  b.run(2);
  REQUIRE(!(t.read(reg::kIrqStatus) & kIrqFrameLost), "FRAME_LOST not cleared by a write of one");
  t.write_ok(reg::kLosCfg, 256);
  t.wait_state(reg::kStateTrack, (1 << 19) / kP, "relock after the loss of frame lock");
  t.account->resume();
  t.wait_frames(2, "frames after relock");
}

// the word of the timing-recovery input in one cycle, with the nco state after its block
struct TrWord {
  bool valid = false;
  bool bank = false;
  int symbols = 0;
};

// bank changes on the timing-recovery input and the nco blocks of P + 1 symbols around them
class SwapWatch {
 public:
  SwapWatch(Bench &bench, ModelCheck &check)
      : bench_(bench),
        check_(check),
        pre_valid_(bench.context(), "pre_valid"),
        bank_(bench.context(), "cdc_bank"),
        active_(bench.context(), "cdc_active_bank"),
        request_(bench.context(), "cdg_swap_req") {}

  bool ok() const { return pre_valid_.ok() && bank_.ok() && active_.ok() && request_.ok(); }

  void sample() {
    check_.sample();
    const uint64_t c = bench_.cycle();
    const sbr_model::Tr *tr = check_.tr_model();
    TrWord w;
    w.valid = pre_valid_.value() != 0;
    w.bank = bank_.value() != 0;
    w.symbols = tr ? tr->last_symbols : 0;
    if (tr) {
      phase = tr->nco_phase;
      steps_.push_back(tr->nco_step);
      step_sum_ += tr->nco_step;
      if (steps_.size() > kStepWindow) {
        step_sum_ -= steps_.front();
        steps_.pop_front();
      }
      step = step_sum_ / static_cast<int64_t>(steps_.size());
    }
    if (request_.value()) request_cycle = c;
    const bool active = active_.value() != 0;
    if (active != active_bank_) toggle_cycle = c;
    active_bank_ = active;

    if (w.valid && last_.valid && w.bank != last_.bank) {
      change_cycle = c;
      ++changes;
      if (first_change == 0) first_change = c;
      if ((c - first_change) % kBlockCycles != 0) misplaced = c;
      const bool before = last_.symbols == kP + 1;
      const bool at = w.symbols == kP + 1;
      if (before || at) {
        ++boundary_hits;
        hit_before = before;
        ++(before ? hits_before : hits_at);
      }
      block_words_ = kBlockCycles;
    }
    if (block_words_ > 0) {
      if (w.valid && w.symbols == kP + 1) ++block_hits;
      --block_words_;
    }
    if (w.valid) ++words;
    if (w.valid && w.symbols == kP + 1) {
      ++long_blocks;
      long_cycles.push_back(c);
    }
    last_ = w;
  }

  // the nco blocks with P + 1 symbols from block `now` on, if the loop keeps the mean spacing word
  std::vector<uint64_t> long_blocks_ahead(uint64_t now, uint64_t horizon) const {
    std::vector<uint64_t> found;
    int64_t ph = phase;
    for (uint64_t k = now; k < now + horizon; ++k) {
      const int64_t c0 = ph - (int64_t{1} << 25) + 2 * (kP - 1) * step;
      const int64_t c1 = ph + 2 * kP * step;
      if (c0 >= 0) {
        ph = c0;
      } else if (c1 >= 0) {
        ph = c1;
      } else {
        found.push_back(k);
        ph = ph + (int64_t{1} << 25) + 2 * (kP + 1) * step;
      }
    }
    return found;
  }

  static constexpr uint64_t kBlockCycles = 64 / kP;
  int64_t phase = 0, step = 0;
  uint64_t request_cycle = 0, toggle_cycle = 0, change_cycle = 0, first_change = 0, misplaced = 0;
  bool hit_before = false;
  int changes = 0, boundary_hits = 0, block_hits = 0, hits_before = 0, hits_at = 0;
  uint64_t words = 0, long_blocks = 0;
  std::vector<uint64_t> long_cycles;

  // offset of the nearest block of P + 1 symbols seen from a cycle
  int64_t nearest_long(uint64_t cycle) const {
    int64_t best = INT64_MAX;
    for (uint64_t c : long_cycles) {
      const int64_t d = static_cast<int64_t>(c) - static_cast<int64_t>(cycle);
      if (std::llabs(d) < std::llabs(best)) best = d;
    }
    return best;
  }

 private:
  Bench &bench_;
  ModelCheck &check_;
  Probe pre_valid_, bank_, active_, request_;
  bool active_bank_ = false;
  TrWord last_;
  // the spacing word swings with the proportional path of the loop, so its mean drives the forecast
  static constexpr size_t kStepWindow = 256;
  std::deque<int64_t> steps_;
  int64_t step_sum_ = 0;
  int block_words_ = 0;
};

// nco blocks of P + 1 symbols timed onto the first block of a new dispersion bank
void long_cycle_swap(const Options &opt) {
  const uint64_t seed = static_cast<uint64_t>(opt.num("seed", 1));
  const int wanted = static_cast<int>(opt.num("hits", 4));
  const int attempts = static_cast<int>(opt.num("attempts", 40));
  const int swing = static_cast<int>(opt.num("swing", 20));
  const int cd = static_cast<int>(opt.num("cd", 0));
  // With the recommended loop gains the proportional path moves the block of P + 1 symbols by
  // several cycles over the 110 cycles between the release and the new bank, so each attempt
  // runs with the smallest gains and a constant spacing word.
  const bool freeze = opt.num("freeze", 1) != 0;
  ChannelConfig cfg = traffic_config(seed, kQpsk, opt.num("esn0", 20.0));
  cfg.sampling_on = true;
  cfg.ppm = opt.num("ppm", 200.0);
  cfg.cd_on = cd != 0;
  cfg.cd_ps_nm = cd;
  const uint64_t budget = (1 << 19) / kP + static_cast<uint64_t>(attempts + 2) * 4000;
  Traffic t(seed, cfg, budget);
  Bench &b = *t.bench;
  ModelCheck check(b, kP, kNtaps, true);
  check.select({"fe", "tr", "cdc", "cdg"});
  SwapWatch watch(b, check);
  REQUIRE(watch.ok(), "no public wires pre_valid, cdc_bank, cdc_active_bank or cdg_swap_req in sbr_top");
  b.on_sample = [&] { watch.sample(); };
  t.account->max_frame_errors = static_cast<int>(opt.num("max_frame_errors", 0));

  b.reset(8);
  t.write_ok(reg::kCdTarget, static_cast<uint16_t>(cd));
  t.acquire(kQpsk);
  t.wait_state(reg::kStateTrack, (1 << 19) / kP, "acquisition");
  t.wait_frames(2, "frames after acquisition");
  const uint32_t slips_start = read_slips(b);
  const uint32_t swaps_start = t.read(reg::kCntSwap);
  const uint32_t step_max = t.read(reg::kCdStep) & 0xffff;
  const uint32_t hold = 0xffffu << 16 | step_max;
  const uint32_t release = step_max;

  // the request is held by the step gap and released by a write of gap 0 at a chosen edge
  auto tr_alive = [&] {
    const ModelCheck::Unit *u = check.unit("tr");
    REQUIRE(u && u->active, "timing recovery left its model: %s", u ? u->failure.c_str() : "no unit");
  };
  int setting = cd;
  int swaps = 0;
  auto start_step = [&] {
    setting = setting == cd ? cd + swing : cd;
    t.write_ok(reg::kCdStep, hold);
    t.write_ok(reg::kCdTarget, static_cast<uint16_t>(setting));
    const uint64_t filled = b.cycle() + 300;
    while (b.cycle() < filled) t.run(16);
    return b.cycle();
  };
  auto release_at = [&](uint64_t edge) {
    b.timing.max_valid_delay = 0;
    b.timing.ready_percent = 100;
    while (b.cycle() < edge) b.tick();
    b.post_write(reg::kCdStep, release);
    const int changes = watch.changes;
    while (b.write_pending()) b.tick();
    t.check();
    REQUIRE(b.aw_edge == edge && b.w_edge == edge, "gap release accepted at edge %+lld of the plan",
            static_cast<long long>(b.aw_edge - edge));
    const uint64_t limit = b.cycle() + 400;
    while (watch.changes == changes) {
      REQUIRE(b.cycle() < limit, "no bank change on the timing-recovery input after the release");
      b.tick();
    }
    t.check();
    b.timing.max_valid_delay = 3;
    b.timing.ready_percent = 70;
    ++swaps;
  };

  // calibration: request, toggle and first word of the new bank after a release
  start_step();
  uint64_t edge = b.cycle() + 2;
  release_at(edge);
  const int64_t to_request = static_cast<int64_t>(watch.request_cycle - edge);
  const int64_t to_word = static_cast<int64_t>(watch.change_cycle - watch.toggle_cycle);
  const uint64_t toggle_phase = watch.toggle_cycle % SwapWatch::kBlockCycles;
  info("release at edge %llu: request %+lld, toggle seen at %+lld, first word of the new bank %+lld",
       static_cast<unsigned long long>(edge), static_cast<long long>(to_request),
       static_cast<long long>(watch.toggle_cycle - edge), static_cast<long long>(watch.change_cycle - edge));

  // each attempt aims the first new word at a predicted block of P + 1 symbols, or the one after it
  const int64_t T = static_cast<int64_t>(SwapWatch::kBlockCycles);
  int tries = 0;
  while (watch.boundary_hits < wanted || !watch.hits_before || !watch.hits_at) {
    REQUIRE(tries < attempts, "%d of %d coincidences in %d attempts (%d blocks of P + 1 symbols in %llu words)",
            watch.boundary_hits, wanted, tries, static_cast<int>(watch.long_blocks),
            static_cast<unsigned long long>(watch.words));
    ++tries;
    tr_alive();
    const uint32_t gains = t.read(reg::kTrCfg);
    if (freeze) t.write_ok(reg::kTrCfg, 0x0f0f);
    const uint64_t earliest = start_step() + 2;
    const uint64_t deadline = b.cycle() + 40000;
    int64_t planned = -1;
    uint64_t aimed = 0;
    while (planned < 0) {
      REQUIRE(b.cycle() < deadline, "no block of P + 1 symbols at a bank boundary within 40000 cycles");
      const uint64_t now = b.cycle();
      int64_t edge_wanted = -1;
      for (uint64_t longest : watch.long_blocks_ahead(now, 20000)) {
        // the block of P + 1 symbols as the first of the new bank, or as the last of the old one
        const uint64_t first_word = longest + (tries % 2 ? 0 : 1);
        const uint64_t toggle = first_word - static_cast<uint64_t>(to_word);
        if (toggle % T != toggle_phase) continue;
        const int64_t e = static_cast<int64_t>(toggle) - 1 - T / 2 - to_request;
        if (e < static_cast<int64_t>(std::max(now, earliest))) continue;
        edge_wanted = e;
        aimed = longest;
        break;
      }
      if (edge_wanted == static_cast<int64_t>(now))
        planned = edge_wanted;
      else
        b.tick();
    }
    t.check();
    const int hits = watch.boundary_hits;
    release_at(static_cast<uint64_t>(planned));
    if (freeze) t.write_ok(reg::kTrCfg, gains);
    info("attempt %d: block of P + 1 symbols predicted at %llu (nearest seen %+lld), new bank from %llu, %s", tries,
         static_cast<unsigned long long>(aimed), static_cast<long long>(watch.nearest_long(aimed)),
         static_cast<unsigned long long>(watch.change_cycle),
         watch.boundary_hits > hits ? (watch.hit_before ? "met (block before the new bank)" : "met (first block of the new bank)")
                                    : "missed");
  }
  t.write_ok(reg::kCdStep, release);
  t.write_ok(reg::kCdTarget, static_cast<uint16_t>(cd));
  ++swaps;
  while (t.read(reg::kStatus) & kStatusCdBusy) t.run(64);
  t.wait_frames(3, "frames after the last swap");

  // conservation, bank tags and the unit models
  REQUIRE(watch.misplaced == 0, "bank tag changed at cycle %llu, off the block boundary",
          static_cast<unsigned long long>(watch.misplaced));
  const uint32_t swaps_seen = t.read(reg::kCntSwap) - swaps_start;
  REQUIRE(swaps_seen == static_cast<uint32_t>(swaps), "%u bank swaps counted, %d made", swaps_seen, swaps);
  const uint32_t slips = read_slips(b);
  REQUIRE(slips == slips_start, "%u cycle slips", slips - slips_start);
  REQUIRE(t.account->gaps() == 0, "frames missing from the sequence");
  REQUIRE(t.state() == reg::kStateTrack, "sequencer left TRACK");
  for (const char *name : {"fe", "tr", "cdc", "cdg"}) {
    const ModelCheck::Unit *u = check.unit(name);
    REQUIRE(u->failure.empty(), "%s against its model: %s", name, u->failure.c_str());
    REQUIRE(u->beats > 0, "%s: no beat compared", name);
  }
  info("%d coincidences in %d attempts (%d as the last block of the old bank, %d as the first of the new), %d blocks of P + 1 symbols inside a first bank block, %llu of %llu nco blocks "
       "with P + 1 symbols, %d swaps, %llu frames in sequence, %llu bit errors",
       watch.boundary_hits, tries, watch.hits_before, watch.hits_at, watch.block_hits, static_cast<unsigned long long>(watch.long_blocks),
       static_cast<unsigned long long>(watch.words), swaps, static_cast<unsigned long long>(t.account->frames()),
       static_cast<unsigned long long>(t.account->bit_errors()));
}

// the channel's dispersion stepped over the full range, each step followed by a write of CD_TARGET
void dispersion_sweep(const Options &opt) {
  const uint64_t seed = static_cast<uint64_t>(opt.num("seed", 1));
  const int from = static_cast<int>(opt.num("from", -5000));
  const int to = static_cast<int>(opt.num("to", 5000));
  const uint64_t dwell = static_cast<uint64_t>(opt.num("dwell", 800));
  const uint64_t begin = static_cast<uint64_t>(opt.num("begin", (1 << 18) / kP + 16 * kFrameCycles));
  const int step = static_cast<int>(opt.num("step", 50));
  const int steps = (std::abs(to - from) + step - 1) / step;
  const int direction = to > from ? 1 : -1;

  // the swap acts on the block fed about one step time after the write, less the front-end delay
  const uint64_t lead = 262 + 64 / kP / 2 - 11;
  ChannelConfig cfg = traffic_config(seed, kQpsk, opt.num("esn0", 16.0));
  cfg.sampling_on = opt.num("ppm", 0) != 0;
  cfg.ppm = opt.num("ppm", 0);
  cfg.cd_on = true;
  std::vector<int> settings;
  cfg.cd_schedule.emplace_back(0, from);
  for (int k = 1; k <= steps; ++k) {
    const int value = std::abs(to - from) <= k * step ? to : from + direction * k * step;
    settings.push_back(value);
    cfg.cd_schedule.emplace_back((begin + k * dwell) * 2 * kP, value);
  }
  const uint64_t budget = begin + (steps + 8) * dwell + 8 * kFrameCycles;
  Traffic t(seed, cfg, budget);
  Bench &b = *t.bench;
  t.account->max_frame_errors = static_cast<int>(opt.num("max_frame_errors", 0));
  b.reset(8);
  t.write_ok(reg::kCdStep, (256u << 16) | static_cast<uint32_t>(step));
  t.write_ok(reg::kCdTarget, static_cast<uint16_t>(from));
  t.acquire(kQpsk);
  t.wait_state(reg::kStateTrack, (1 << 19) / kP, "acquisition");
  t.wait_frames(2, "frames after acquisition");
  REQUIRE(b.cycle() + lead + 64 < begin + dwell, "acquisition ended at cycle %llu, after the sweep began",
          static_cast<unsigned long long>(b.cycle()));
  const uint32_t slips_start = read_slips(b);
  const uint32_t swaps_start = t.read(reg::kCntSwap);
  const int16_t first = static_cast<int16_t>(t.read(reg::kMonCd) & 0xffff);
  REQUIRE(first == from, "MON_CD.CURRENT %d after acquisition at %d ps/nm", first, from);
  Probe grid(b.context(), "grid_valid");
  REQUIRE(grid.ok(), "no public wire grid_valid in sbr_top");
  b.on_sample = [&] {
    if (!grid.value()) b.fail("grid_valid fell during the sweep");
  };

  // one write per channel step, the applied value read back before the next
  int applied = from;
  uint64_t worst = 0;
  for (int k = 1; k <= steps; ++k) {
    const int value = settings[k - 1];
    const uint64_t change = begin + k * dwell;
    while (b.cycle() + lead < change) t.run(std::min<uint64_t>(64, change - lead - b.cycle()));
    const uint64_t written = b.cycle();
    t.write_ok(reg::kCdTarget, static_cast<uint16_t>(value));
    for (;;) {
      const uint32_t status = t.read(reg::kStatus);
      REQUIRE(status & reg::kStatusGridValid, "STATUS 0x%08x without GRID at %d ps/nm", status, applied);
      REQUIRE((status & reg::kStatusStateMask) == reg::kStateTrack, "state %s at %d ps/nm",
              reg::state_name(status & reg::kStatusStateMask), applied);
      const int current = static_cast<int16_t>(t.read(reg::kMonCd) & 0xffff);
      if (current == value) break;
      REQUIRE(current == applied, "MON_CD.CURRENT %d while stepping from %d to %d", current, applied, value);
      REQUIRE(b.cycle() < change + dwell - lead, "MON_CD.CURRENT still %d at the next channel step", current);
      t.run(16);
    }
    worst = std::max(worst, b.cycle() - written);
    applied = value;
  }
  t.wait_frames(3, "frames after the sweep");
  b.on_sample = nullptr;
  const uint32_t swaps = t.read(reg::kCntSwap) - swaps_start;
  REQUIRE(swaps == static_cast<uint32_t>(steps), "%u bank swaps counted for %d steps", swaps, steps);
  const uint32_t slips = read_slips(b);
  REQUIRE(slips == slips_start, "%u cycle slips in the sweep", slips - slips_start);
  REQUIRE(t.account->gaps() == 0, "frames missing from the sequence");
  REQUIRE(t.state() == reg::kStateTrack, "sequencer left TRACK");
  info("%d steps of %d ps/nm from %d to %d, every %llu cycles, applied within %llu cycles of the write, %llu frames in "
       "sequence, %llu bit errors in %llu bits, no slip",
       steps, step, from, to, static_cast<unsigned long long>(dwell), static_cast<unsigned long long>(worst),
       static_cast<unsigned long long>(t.account->frames()), static_cast<unsigned long long>(t.account->bit_errors()),
       static_cast<unsigned long long>(t.account->bits()));
}

// irq against one set IRQ_STATUS bit: high with the bit enabled under CTRL.IRQ_EN, low with either
// clear, and the bit cleared by a write of one. refired tells whether the event came again after a cycle.
void check_irq_source(Traffic &t, uint32_t bit, const char *name,
                      const std::function<bool(uint64_t)> &refired = nullptr) {
  Bench &b = *t.bench;
  REQUIRE(t.read(reg::kIrqStatus) & bit, "IRQ_STATUS.%s not set by its event", name);
  const uint32_t ctrl = t.read(reg::kCtrl) & ~(reg::kCtrlIrqEn | 0xfu);
  const uint32_t enable = t.read(reg::kIrqEnable);

  t.write_ok(reg::kIrqEnable, 0);
  t.write_ok(reg::kCtrl, ctrl | reg::kCtrlIrqEn);
  b.run(2);
  REQUIRE(!b.top()->irq, "irq high with IRQ_ENABLE clear (%s pending)", name);
  t.write_ok(reg::kIrqEnable, bit);
  b.run(2);
  REQUIRE(b.top()->irq, "irq low with %s set and enabled", name);
  t.write_ok(reg::kCtrl, ctrl);
  b.run(2);
  REQUIRE(!b.top()->irq, "irq high with %s enabled but CTRL.IRQ_EN clear", name);
  t.write_ok(reg::kCtrl, ctrl | reg::kCtrlIrqEn);
  b.run(2);
  REQUIRE(b.top()->irq, "irq low after CTRL.IRQ_EN was set again with %s pending", name);

  const uint64_t cleared = b.cycle();
  t.write_ok(reg::kIrqStatus, bit);
  b.run(2);
  const bool still = t.read(reg::kIrqStatus) & bit;
  const bool again = refired && refired(cleared);
  REQUIRE(!still || again, "IRQ_STATUS.%s not cleared by a write of one", name);
  if (!still) REQUIRE(!b.top()->irq, "irq high after %s was cleared", name);
  t.write_ok(reg::kIrqEnable, enable);
  info("%s: irq with its enable, none without it or CTRL.IRQ_EN, cleared by a write of one%s", name,
       still ? " (the event came again)" : "");
}

// pulses of a one-bit public wire, by cycle
class PulseLog {
 public:
  PulseLog(Bench &bench, const char *name) : bench_(bench), probe_(bench.context(), name) {}
  bool ok() const { return probe_.ok(); }
  void sample() {
    if (probe_.value()) cycles.push_back(bench_.cycle());
  }
  bool since(uint64_t cycle) const { return !cycles.empty() && cycles.back() >= cycle; }
  std::vector<uint64_t> cycles;

 private:
  Bench &bench_;
  Probe probe_;
};

// a tracking step beyond the stability bound of the adaptation, so that DD diverges in TRACK
void divergence(const Options &opt) {
  const uint64_t seed = static_cast<uint64_t>(opt.num("seed", 1));
  const int mu_bad = static_cast<int>(opt.num("mu_track", 0));
  const uint64_t budget = 3 * (1 << 19) / kP + 80 * kFrameCycles;
  Traffic t(seed, traffic_config(seed, kQpsk, opt.num("esn0", 16.0)), budget);
  Bench &b = *t.bench;
  ModelCheck check(b, kP, kNtaps, SBR_VARIANT == 0);
  check.select({"eqa"});
  PulseLog diverge(b, "eqa_evt_diverge");
  Probe gear(b.context(), "seq_eqa_track");
  REQUIRE(diverge.ok() && gear.ok(), "no public wires eqa_evt_diverge or seq_eqa_track in sbr_top");
  b.on_sample = [&] {
    check.sample();
    diverge.sample();
  };
  b.reset(8);
  t.acquire(kQpsk);
  t.wait_state(reg::kStateTrack, (1 << 19) / kP, "acquisition");
  t.wait_frames(2, "frames after acquisition");

  // the gear shift, then periods enough for a good snapshot
  const uint64_t shift_limit = b.cycle() + 16 * kFrameCycles;
  while (!gear.value()) {
    REQUIRE(b.cycle() < shift_limit, "no tracking step within 16 frames of TRACK");
    t.run(64);
  }
  t.wait_frames(8, "frames after the gear shift");
  REQUIRE(t.read(reg::kStatus) & kStatusEqaConv, "STATUS without EQA_CONV after 8 frames of tracking");
  REQUIRE(diverge.cycles.empty(), "divergence before the step was changed");
  const uint32_t rollbacks_start = t.read(reg::kCntEqa) & 0xffff;
  const uint32_t thresh = t.read(reg::kEqaCfg) & 0xffff;
  const int mu_acq = reg::mu_acq_reset(kP);
  t.write_ok(reg::kIrqStatus, kIrqAll);
  t.write_ok(reg::kIrqEnable, kIrqDiverge | kIrqAcqRestart);
  t.write_ok(reg::kCtrl, reg::kCtrlIrqEn);
  if (opt.has("div_window"))
    t.write_ok(reg::kEqaCfg, (static_cast<uint32_t>(opt.num("div_window", 16)) << 16) | thresh);

  // the bad step for a frame; frames from then on are not compared until the step is restored
  const uint16_t bad_frame = static_cast<uint16_t>(t.frame_number() + 3);
  expect_on_time(commit_and_wait(t, reg::shadow(0, kNtaps, mu_acq, mu_bad), bad_frame, "bad step"), bad_frame,
                 "bad step");
  t.account->pause();
  const uint64_t applied = b.cycle();
  while (!(t.read(reg::kIrqStatus) & kIrqDiverge)) {
    REQUIRE(b.cycle() - applied < 32 * kFrameCycles, "no DIVERGE within 32 frames of MU_TRACK = %d", mu_bad);
    t.run(32);
  }
  const uint32_t power = t.read(reg::kMonEqa) & 0xffff;
  const uint32_t rollbacks = (t.read(reg::kCntEqa) & 0xffff) - rollbacks_start;
  REQUIRE(!diverge.cycles.empty(), "IRQ_STATUS.DIVERGE without an eqa_evt_diverge pulse");
  info("MU_TRACK %d from frame %u: first rollback %llu cycles later, MON_EQA %u (threshold %u), %u rollbacks counted",
       mu_bad, bad_frame, static_cast<unsigned long long>(diverge.cycles.front() - applied), power, thresh, rollbacks);
  REQUIRE(rollbacks >= 1 && rollbacks <= diverge.cycles.size(), "CNT_EQA.ROLLBACK up by %u for %zu pulses", rollbacks,
          diverge.cycles.size());
  REQUIRE(power > thresh || diverge.cycles.size() > 1, "MON_EQA %u after a rollback, threshold %u", power, thresh);
  check_irq_source(t, kIrqDiverge, "DIVERGE", [&](uint64_t c) { return diverge.since(c); });

  // the step restored by a commit under a grid, or by an immediate one after a restart
  const uint32_t good = reg::shadow(0, kNtaps, mu_acq, reg::kMuTrackReset);
  t.write_ok(reg::kShadow, good);
  bool immediate = false;
  if (t.read(reg::kStatus) & reg::kStatusGridValid) {
    const uint16_t frame = static_cast<uint16_t>(t.frame_number() + 3);
    if (t.write(reg::kCommit, frame) != reg::kRespOkay) {
      REQUIRE(t.write(reg::kCommit, reg::kCommitImm) == reg::kRespOkay, "neither commit accepted after the grid fell");
      immediate = true;
    }
  } else {
    REQUIRE(t.write(reg::kCommit, reg::kCommitImm) == reg::kRespOkay, "immediate commit refused without a grid");
    immediate = true;
  }
  const uint64_t restore = b.cycle();
  while ((t.read(reg::kCmtStatus) & kCmtPending) || t.read(reg::kActive) != good) {
    REQUIRE(b.cycle() - restore < (1 << 19) / kP, "good step not active within 2^19 symbols");
    t.run(64);
  }
  t.wait_state(reg::kStateTrack, (1 << 19) / kP, "tracking after the step was restored");
  const uint32_t seq = t.read(reg::kSeqInfo);
  const uint32_t irq = t.read(reg::kIrqStatus);

  // two rollbacks closer than the window leave the divergence not cured, a restart toward CMA
  const uint64_t window = static_cast<uint64_t>(t.read(reg::kEqaCfg) >> 16) * kTimeUnit;
  bool uncured = false;
  for (size_t i = 1; i < diverge.cycles.size(); ++i)
    uncured = uncured || diverge.cycles[i] - diverge.cycles[i - 1] < window;
  info("%zu rollbacks, %s, step restored by %s commit, SEQ_INFO 0x%08x, IRQ_STATUS 0x%08x", diverge.cycles.size(),
       uncured ? "two within the window" : "none within the window", immediate ? "an immediate" : "a framed", seq, irq);
  if (uncured)
    REQUIRE((irq & kIrqAcqRestart) && ((seq & 0xf) == kCauseDiverge || (seq & 0xf) == kCauseFrameLost ||
                                       (seq & 0xf) == 2),
            "two rollbacks within %llu cycles, SEQ_INFO 0x%08x IRQ_STATUS 0x%08x", static_cast<unsigned long long>(window),
            seq, irq);
  bool cause6 = false;
  if ((seq & 0xf) == kCauseDiverge) {
    cause6 = true;
    REQUIRE((seq >> 8 & 0xf) == kStateCma, "SEQ_INFO 0x%08x: divergence not cured must restart from CMA", seq);
  }

  // taps left diverged by the last blocks at the bad step are rolled back at the next period end,
  // so frames are compared from the second frame after a period below the threshold
  const uint64_t settle = b.cycle();
  while ((t.read(reg::kMonEqa) & 0xffff) > thresh) {
    REQUIRE(b.cycle() - settle < 32 * kFrameCycles, "MON_EQA above the threshold 32 frames after the restore");
    t.run(64);
  }
  const uint64_t sink_frames = b.sink().frames();
  while (b.sink().frames() < sink_frames + 2) {
    REQUIRE(b.cycle() - settle < 48 * kFrameCycles, "no frame on the port after the restore");
    t.run(64);
  }

  // traffic in sequence again, and the rollbacks as the model of the adaptation unit has them
  t.account->resume();
  const uint32_t slips_after = read_slips(b);
  const uint64_t frames_after = t.account->frames();
  t.wait_frames(4, "frames after the restore");
  REQUIRE(read_slips(b) == slips_after, "%u cycle slips after the restore", read_slips(b) - slips_after);
  const ModelCheck::Unit *u = check.unit("eqa");
  REQUIRE(u->failure.empty(), "adaptation against its model: %s", u->failure.c_str());
  REQUIRE(u->beats > 0, "adaptation: nothing compared");
  info("recovered%s, %llu frames in sequence without error after the restore, adaptation equal to its model over "
       "%llu beats",
       cause6 ? " through a restart from CMA" : "", static_cast<unsigned long long>(t.account->frames() - frames_after),
       static_cast<unsigned long long>(u->beats));
}

// every interrupt source raised by its event at the top level except DIVERGE, SING, SLIP and POL_SKEW
void irq_sources(const Options &opt) {
  const uint64_t seed = static_cast<uint64_t>(opt.num("seed", 1));
  const uint64_t budget = 5 * (1 << 19) / kP + 100 * kFrameCycles;
  Traffic t(seed, traffic_config(seed, kQpsk, opt.num("esn0", 16.0)), budget);
  Bench &b = *t.bench;
  t.account->max_frame_errors = 1 << 20;
  b.reset(8);
  t.write_ok(reg::kIrqEnable, kIrqAll);

  // a scan of one candidate, then TRACK
  t.write_ok(reg::kScanRange, 0);
  t.write_ok(reg::kCtrl, reg::kCtrlIrqEn | reg::kCtrlScanEn | reg::kCtrlAcqStart);
  t.wait_state(reg::kStateTrack, (1 << 19) / kP, "acquisition with the scan");
  t.wait_frames(2, "frames after acquisition");
  t.write_ok(reg::kCtrl, reg::kCtrlIrqEn);
  check_irq_source(t, kIrqScanDone, "SCAN_DONE");
  check_irq_source(t, kIrqAcqLocked, "ACQ_LOCKED");

  // a commit on time, then one for the next frame, which is late
  const uint16_t frame = static_cast<uint16_t>(t.frame_number() + 3);
  expect_on_time(commit_and_wait(t, reg::shadow(0, kNtaps, 7), frame, "on time"), frame, "on time");
  check_irq_source(t, kIrqCmtDone, "CMT_DONE");
  const CommitResult late = commit_and_wait(t, reg::shadow(0, kNtaps, 8), static_cast<uint16_t>(t.frame_number() + 1),
                                            "late");
  REQUIRE(late.late, "commit for the next frame not late");
  check_irq_source(t, kIrqCmtLate, "CMT_LATE");

  // soft reset with a CMA time-out of one unit, which keeps timing out until it is restored
  const uint32_t to2 = t.read(kSeqTo2);
  t.write_ok(kSeqTo2, (to2 & 0xffff0000u) | 1);
  t.write_ok(reg::kIrqStatus, kIrqAll);
  t.write_ok(reg::kCtrl, reg::kCtrlIrqEn | reg::kCtrlSoftRst);
  b.sink().reset();
  t.account->allow_gap();
  b.run(kDpResetCycles + 4);
  check_irq_source(t, kIrqDpRstDone, "DP_RST_DONE");
  check_irq_source(t, kIrqAcqRestart, "ACQ_RESTART");
  const uint64_t start = b.cycle();
  while (!(t.read(reg::kIrqStatus) & kIrqAcqTimeout)) {
    REQUIRE(b.cycle() - start < (1 << 18) / kP, "no ACQ_TIMEOUT with CMA_TO = 1");
    t.run(64);
  }
  t.write_ok(kSeqTo2, to2);
  check_irq_source(t, kIrqAcqTimeout, "ACQ_TIMEOUT");
  t.wait_state(reg::kStateTrack, (1 << 19) / kP, "acquisition after the soft reset");
  t.wait_frames(2, "frames after the soft reset");

  // a commit pending over a loss of signal
  t.write_ok(reg::kIrqStatus, kIrqAll);
  const uint16_t expiring = static_cast<uint16_t>(t.frame_number() + 3);
  t.write_ok(reg::kShadow, reg::shadow(0, kNtaps, 6));
  REQUIRE(t.write(reg::kCommit, expiring) == reg::kRespOkay, "commit before the outage refused");
  t.account->pause();
  b.set_adc_drop(100);
  b.run((t.read(reg::kLosCfg) & 0xffff) + 6 * kFrameCycles);
  check_irq_source(t, kIrqLos, "LOS");
  check_irq_source(t, kIrqCmtOverdue, "CMT_OVERDUE");
  b.set_adc_drop(0);
  t.wait_state(reg::kStateTrack, (1 << 19) / kP, "relock after the loss of signal");
  t.account->resume();
  t.wait_frames(2, "frames after relock");

  // without loss-of-signal detection an outage ends in a loss of frame lock
  t.write_ok(reg::kLosCfg, 0);
  t.write_ok(reg::kIrqStatus, kIrqAll);
  t.account->pause();
  b.set_adc_drop(100);
  const uint64_t outage = b.cycle();
  while (!(t.read(reg::kIrqStatus) & kIrqFrameLost)) {
    REQUIRE(b.cycle() - outage < 16 * kFrameCycles, "no FRAME_LOST within 16 frames of an outage");
    t.run(64);
  }
  check_irq_source(t, kIrqFrameLost, "FRAME_LOST");
  b.set_adc_drop(0);
  t.write_ok(reg::kLosCfg, 256);
  t.wait_state(reg::kStateTrack, (1 << 19) / kP, "relock after the loss of frame lock");
  t.account->resume();
  t.wait_frames(2, "frames after relock");
}

// differential group delay of over a symbol: frame sync sees the polarizations apart before the taps shift
void irq_pol_skew(const Options &opt) {
  const uint64_t seed = static_cast<uint64_t>(opt.num("seed", 7));
  ChannelConfig cfg = traffic_config(seed, kQpsk, opt.num("esn0", 12.0));
  cfg.first_frame = static_cast<uint16_t>(0x2000 + seed * 31);
  cfg.start_position = static_cast<int>((seed * 2711) % kFrameLen);
  cfg.dgd_on = true;
  cfg.dgd_ps = opt.num("dgd_ps", 40.0);
  cfg.unitary_on = true;
  Traffic t(seed, cfg, (1 << 19) / kP + 20 * kFrameCycles);
  Bench &b = *t.bench;
  t.account->max_frame_errors = 1 << 20;
  Probe skew(b.context(), "fs_sts_pol_skew");
  REQUIRE(skew.ok(), "no public wire fs_sts_pol_skew in sbr_top");
  uint64_t rises = 0, last_rise = 0;
  int64_t previous = 0, first_value = 0;
  b.on_sample = [&] {
    const int64_t s = skew.field(0, 12);
    if (s != 0 && previous == 0) {
      ++rises;
      last_rise = b.cycle();
      if (!first_value) first_value = s;
    }
    previous = s;
  };
  b.reset(8);
  t.write_ok(reg::kIrqEnable, kIrqPolSkew);
  t.write_ok(reg::kCtrl, reg::kCtrlIrqEn | reg::kCtrlAcqStart);
  const uint64_t start = b.cycle();
  while (rises == 0) {
    REQUIRE(b.cycle() - start < (1 << 19) / kP, "no polarization skew within 2^19 symbols at %.0f ps",
            cfg.dgd_ps);
    t.run(64);
  }
  const uint32_t fs_status = t.read(kFsStatus);
  info("skew %lld symbols at cycle %llu, FS_STATUS 0x%08x", static_cast<long long>(first_value),
       static_cast<unsigned long long>(last_rise), fs_status);
  check_irq_source(t, kIrqPolSkew, "POL_SKEW", [&](uint64_t c) { return last_rise >= c; });
}

// a quarter turn of the carrier in TRACK, which the pilots must find as one cycle slip
void irq_slip(const Options &opt) {
  const uint64_t seed = static_cast<uint64_t>(opt.num("seed", 1));
  Traffic t(seed, traffic_config(seed, kQpsk, opt.num("esn0", 16.0)), (1 << 19) / kP + 24 * kFrameCycles);
  Bench &b = *t.bench;
  t.account->max_frame_errors = 1 << 20;
  PulseLog slip(b, "cpr_evt_slip");
  REQUIRE(slip.ok(), "no public wire cpr_evt_slip in sbr_top");
  b.on_sample = [&] { slip.sample(); };
  b.reset(8);
  t.acquire(kQpsk);
  t.wait_state(reg::kStateTrack, (1 << 19) / kP, "acquisition");
  t.wait_frames(2, "frames after acquisition");
  const uint32_t slips_start = read_slips(b);
  const size_t pulses_start = slip.cycles.size();
  t.write_ok(reg::kIrqStatus, kIrqAll);

  // both polarizations turned by j from a sample ahead of the bench, as a laser phase step would
  const size_t step_sample = (b.cycle() + 64 + t.rng.below(kFrameCycles)) * 2 * kP;
  for (size_t i = step_sample; i < t.stream.lanes[0].size(); ++i) {
    for (int pol = 0; pol < 2; ++pol) {
      const int re = t.stream.lanes[2 * pol][i];
      const int im = t.stream.lanes[2 * pol + 1][i];
      t.stream.lanes[2 * pol][i] = static_cast<int8_t>(std::min(127, -im));
      t.stream.lanes[2 * pol + 1][i] = static_cast<int8_t>(re);
    }
  }
  const uint64_t start = b.cycle();
  while (!(t.read(reg::kIrqStatus) & kIrqSlip)) {
    REQUIRE(b.cycle() - start < 8 * kFrameCycles, "no SLIP within 8 frames of a quarter-turn phase step");
    t.run(32);
  }
  REQUIRE(slip.cycles.size() > pulses_start, "IRQ_STATUS.SLIP without a cpr_evt_slip pulse after the step");
  info("phase step at cycle %llu, slip at cycle %llu", static_cast<unsigned long long>(step_sample / (2 * kP)),
       static_cast<unsigned long long>(slip.cycles[pulses_start]));
  check_irq_source(t, kIrqSlip, "SLIP", [&](uint64_t c) { return slip.since(c); });
  t.wait_frames(3, "frames after the slip");
  const uint32_t slips = read_slips(b) - slips_start;
  // the counter takes each polarization, the pulse each cycle with a slip
  const size_t pulses = slip.cycles.size() - pulses_start;
  REQUIRE(slips >= pulses && slips <= 2 * pulses, "CNT_CPR_FS.SLIP up by %u for %zu pulses", slips, pulses);
  REQUIRE(t.state() == reg::kStateTrack && t.account->gaps() == 0, "frames lost after the slip (state %s)",
          reg::state_name(t.state()));
}

// adc_valid dropped at random: every cycle counted, symbols conserved and the LLRs equal the model
void adc_drops(const Options &opt) {
  const uint64_t seed = static_cast<uint64_t>(opt.num("seed", 1));
  const int percent = static_cast<int>(opt.num("percent", 1));
  const uint64_t frames = static_cast<uint64_t>(opt.num("frames", 8));
  Traffic t(seed, traffic_config(seed, kQpsk, opt.num("esn0", 14.0)), (1 << 19) / kP + (frames + 8) * kFrameCycles);
  Bench &b = *t.bench;
  t.account->max_frame_errors = 1 << 20;
  ChainCheck chain(b, kP, SBR_VARIANT);
  uint64_t dropped = 0;
  b.on_sample = [&] {
    chain.sample();
    if (!b.in_reset() && !b.top()->adc_valid) ++dropped;
  };
  b.reset(8);
  dropped = 0;
  t.acquire(kQpsk);

  // drops start in TRACK here; top_adc_drops_acq drops them from reset on
  t.wait_state(reg::kStateTrack, (1 << 19) / kP, "acquisition");
  b.set_adc_drop(percent);
  const uint64_t start = b.cycle();
  const uint64_t first = chain.frames();
  while (chain.frames() < first + frames) {
    REQUIRE(!chain.failed(), "LLR port against the model: %s", chain.failure().c_str());
    REQUIRE(b.cycle() - start < (frames + 4) * kFrameCycles, "%llu of %llu frames equal to the model by cycle %llu (state %s)",
            static_cast<unsigned long long>(chain.frames() - first), static_cast<unsigned long long>(frames),
            static_cast<unsigned long long>(b.cycle()), reg::state_name(t.state()));
    t.run(256);
  }
  REQUIRE(!chain.failed(), "LLR port against the model: %s", chain.failure().c_str());
  b.set_adc_drop(0);
  b.run(32);
  const uint32_t counted = t.read(reg::kCntNodata);
  REQUIRE(counted == dropped, "CNT_NODATA %u for %llu cycles with adc_valid low", counted,
          static_cast<unsigned long long>(dropped));
  REQUIRE(t.account->gaps() == 0 && t.account->frames() >= frames - 1, "%llu frames, %llu gaps",
          static_cast<unsigned long long>(t.account->frames()), static_cast<unsigned long long>(t.account->gaps()));
  info("%d%% of cycles without data (%llu), %llu beats and %llu frames equal to the model, %llu frames in sequence, "
       "%llu bit errors in %llu bits",
       percent, static_cast<unsigned long long>(dropped), static_cast<unsigned long long>(chain.beats()),
       static_cast<unsigned long long>(chain.frames()), static_cast<unsigned long long>(t.account->frames()),
       static_cast<unsigned long long>(t.account->bit_errors()), static_cast<unsigned long long>(t.account->bits()));
}

struct SettleSpan {
  uint64_t last_seen = 0;
  uint64_t first_after = 0;
  uint32_t next_state = 0;
  bool los_seen = false;
};

// polls STATUS until the sequencer leaves SETTLE, so that the exit lies between the two reads
SettleSpan watch_settle(Traffic &t, uint64_t entry, uint64_t limit, const char *what) {
  Bench &b = *t.bench;
  SettleSpan span;
  span.last_seen = entry;
  for (;;) {
    const uint32_t status = t.read(reg::kStatus);
    const uint64_t seen = b.ar_edge + 1;
    if (seen < entry) continue;
    span.los_seen = span.los_seen || (status & kStatusLos);
    const uint32_t s = status & reg::kStatusStateMask;
    if (s != kStateSettle) {
      span.first_after = seen;
      span.next_state = s;
      return span;
    }
    span.last_seen = seen;
    REQUIRE(seen < entry + limit, "%s: still in SETTLE %llu cycles after its timer started", what,
            static_cast<unsigned long long>(seen - entry));
  }
}

// cycle in which the step timer of the state entered by a W1P restart reads 0
uint64_t restart_entry(const Bench &b) { return std::max(b.aw_edge, b.w_edge) + 2 + kRestartGap + 1; }

// adc_valid dropped at random from reset through acquisition, then an outage in SETTLE
void adc_drops_acquisition(const Options &opt) {
  const uint64_t seed = static_cast<uint64_t>(opt.num("seed", 1));
  const int percent = static_cast<int>(opt.num("percent", 1));
  const uint64_t frames = static_cast<uint64_t>(opt.num("frames", 4));
  const int cd = static_cast<int>(opt.num("cd", 0));
  const bool relock = opt.num("relock", 0) != 0;
  const uint64_t limit_symbols = 1u << 18;
  ChannelConfig cfg = traffic_config(seed, kQpsk, opt.num("esn0", 14.0));
  cfg.cd_on = cd != 0;
  cfg.cd_ps_nm = cd;
  Traffic t(seed, cfg, 2 * limit_symbols / kP + (2 * frames + 16) * kFrameCycles);
  Bench &b = *t.bench;
  t.account->max_frame_errors = 1 << 20;
  ChainCheck chain(b, kP, SBR_VARIANT);
  uint64_t dropped = 0;
  uint64_t nodata_run = 0;
  uint64_t longest_run = 0;
  b.on_sample = [&] {
    chain.sample();
    if (b.in_reset()) return;
    if (b.top()->adc_valid) {
      nodata_run = 0;
    } else {
      ++dropped;
      longest_run = std::max(longest_run, ++nodata_run);
    }
  };
  auto check_chain = [&](const char *what) {
    REQUIRE(!chain.failed(), "%s: LLR port against the model: %s", what, chain.failure().c_str());
  };

  // drops start once dp_rst_n is high, because the front end counts no block before it
  b.reset(8);
  b.run(4);
  dropped = 0;
  b.set_adc_drop(percent);
  const uint64_t settle_cycles = (t.read(reg::kSeqTo0) & 0xffff) * kTimeUnit;
  const uint64_t los_len = t.read(reg::kLosCfg) & 0xffff;
  REQUIRE(settle_cycles > 2 * kSettleSlack && los_len != 0, "SEQ_TO0.SETTLE %llu cycles, LOS_CFG %llu",
          static_cast<unsigned long long>(settle_cycles), static_cast<unsigned long long>(los_len));

  // acquisition as software starts it, dispersion known
  t.write_ok(reg::kCdStep, 256u << 16);
  t.write_ok(reg::kCdTarget, static_cast<uint16_t>(cd));
  t.write_ok(reg::kCtrl, reg::kCtrlAcqStart);
  const uint64_t start = std::max(b.aw_edge, b.w_edge);
  uint64_t entry = restart_entry(b);
  const uint64_t dropped_at_start = dropped;

  // isolated drops leave the settle time running
  SettleSpan span = watch_settle(t, entry, settle_cycles + 16 * kSettleSlack, "acquisition");
  REQUIRE(span.first_after >= entry + settle_cycles - kSettleSlack &&
              span.last_seen <= entry + settle_cycles + kSettleSlack,
          "SETTLE left between cycles %llu and %llu after its timer started, settle time %llu cycles",
          static_cast<unsigned long long>(span.last_seen - entry),
          static_cast<unsigned long long>(span.first_after - entry), static_cast<unsigned long long>(settle_cycles));
  REQUIRE(!span.los_seen && longest_run < los_len, "loss of signal in SETTLE with runs of at most %llu cycles",
          static_cast<unsigned long long>(longest_run));
  info("SETTLE left %llu to %llu cycles after its timer started, %llu no-data cycles since the start",
       static_cast<unsigned long long>(span.last_seen - entry), static_cast<unsigned long long>(span.first_after - entry),
       static_cast<unsigned long long>(dropped - dropped_at_start));

  // on to the first LLR frame and TRACK
  uint32_t state = span.next_state;
  std::string path = std::string("SETTLE ") + reg::state_name(state);
  while (state != reg::kStateTrack || (b.sink().frames() == 0 && !b.sink().in_frame())) {
    REQUIRE((b.cycle() - start) * kP <= limit_symbols, "no LLR frame within %llu symbols (state %s, visited %s)",
            static_cast<unsigned long long>(limit_symbols), reg::state_name(state), path.c_str());
    check_chain("acquisition");
    t.run(64);
    const uint32_t s = t.state();
    if (s != state) {
      state = s;
      path += std::string(" ") + reg::state_name(s);
    }
  }
  const uint64_t symbols = (b.sink().first_sof_cycle() - start) * kP;
  REQUIRE(symbols <= limit_symbols, "first LLR frame after %llu symbols, limit %llu",
          static_cast<unsigned long long>(symbols), static_cast<unsigned long long>(limit_symbols));
  uint32_t seq_info = t.read(reg::kSeqInfo);
  REQUIRE(seq_info == (1u << 16 | kStateSettle << 8 | reg::kStateIdle << 4 | kCauseStart),
          "SEQ_INFO 0x%08x in TRACK, expected the ACQ_START restart alone", seq_info);
  uint32_t irq = t.read(reg::kIrqStatus);
  REQUIRE(!(irq & (kIrqLos | kIrqAcqTimeout)), "IRQ_STATUS 0x%08x after acquisition with isolated drops", irq);
  info("first LLR frame after %llu symbols (limit %llu), states %s", static_cast<unsigned long long>(symbols),
       static_cast<unsigned long long>(limit_symbols), path.c_str());

  const uint64_t first = chain.frames();
  const uint64_t track_start = b.cycle();
  while (chain.frames() < first + frames) {
    check_chain("TRACK");
    REQUIRE(b.cycle() - track_start < (frames + 4) * kFrameCycles, "%llu of %llu frames in TRACK by cycle %llu",
            static_cast<unsigned long long>(chain.frames() - first), static_cast<unsigned long long>(frames),
            static_cast<unsigned long long>(b.cycle()));
    t.run(256);
  }
  check_chain("TRACK");
  REQUIRE(t.account->gaps() == 0 && t.account->frames() >= frames - 1, "%llu frames, %llu gaps after acquisition",
          static_cast<unsigned long long>(t.account->frames()), static_cast<unsigned long long>(t.account->gaps()));

  // restart, and an outage longer than LOS_CFG halfway through the settle time
  t.write_ok(reg::kIrqStatus, kIrqAll);
  t.account->pause();
  t.write_ok(reg::kCtrl, reg::kCtrlAcqStart);
  entry = restart_entry(b);
  b.run(entry - std::min(entry, b.cycle()));
  while (b.cycle() < entry + settle_cycles / 2) {
    const uint32_t s = t.state();
    REQUIRE(s == kStateSettle, "state %s within the settle time after ACQ_START in TRACK", reg::state_name(s));
  }
  b.set_adc_drop(100);
  const uint64_t outage_start = b.cycle();
  bool los_seen = false;
  while (b.cycle() < outage_start + los_len + 64) {
    const uint32_t status = t.read(reg::kStatus);
    los_seen = los_seen || (status & kStatusLos);
  }
  b.set_adc_drop(percent);
  const uint64_t outage_len = b.cycle() - outage_start;
  const uint64_t outage_end = b.cycle() + kFeNodataDelay;

  span = watch_settle(t, entry, outage_end - entry + settle_cycles + 16 * kSettleSlack, "outage in SETTLE");
  span.los_seen = span.los_seen || los_seen;
  REQUIRE(span.los_seen, "STATUS.LOS never read high during a %llu-cycle outage, LOS_CFG %llu",
          static_cast<unsigned long long>(outage_len), static_cast<unsigned long long>(los_len));
  REQUIRE(span.first_after >= outage_end + settle_cycles - kSettleSlack &&
              span.last_seen <= outage_end + settle_cycles + kSettleSlack,
          "SETTLE left between cycles %llu and %llu after the outage ended, settle time %llu cycles",
          static_cast<unsigned long long>(span.last_seen - outage_end),
          static_cast<unsigned long long>(span.first_after - outage_end),
          static_cast<unsigned long long>(settle_cycles));
  irq = t.read(reg::kIrqStatus);
  REQUIRE(irq & kIrqLos, "IRQ_STATUS 0x%08x after a %llu-cycle outage in SETTLE", irq,
          static_cast<unsigned long long>(outage_len));

  // loss of signal takes no restart in SETTLE
  seq_info = t.read(reg::kSeqInfo);
  REQUIRE(seq_info == (2u << 16 | kStateSettle << 8 | reg::kStateTrack << 4 | kCauseStart),
          "SEQ_INFO 0x%08x after the outage, expected the second ACQ_START restart as the last", seq_info);
  info("outage of %llu cycles in SETTLE, SETTLE left %llu to %llu cycles after it ended",
       static_cast<unsigned long long>(outage_len), static_cast<unsigned long long>(span.last_seen - outage_end),
       static_cast<unsigned long long>(span.first_after - outage_end));

  // relock on request, because its frame grid does not yet match the closed-loop model
  if (relock) {
    t.wait_state(reg::kStateTrack, limit_symbols / kP, "relock");
    t.account->resume();
    const uint64_t resumed = chain.frames();
    const uint64_t accounted = t.account->frames();
    const uint64_t gaps = t.account->gaps();
    const uint64_t relock_start = b.cycle();
    while (chain.frames() < resumed + frames) {
      check_chain("TRACK after relock");
      REQUIRE(b.cycle() - relock_start < (frames + 4) * kFrameCycles, "%llu of %llu frames after relock",
              static_cast<unsigned long long>(chain.frames() - resumed), static_cast<unsigned long long>(frames));
      t.run(256);
    }
    check_chain("TRACK after relock");
    // the frames sent during the restart never leave the port, so only the first frame after
    // relock may skip ahead
    REQUIRE(t.account->gaps() <= gaps + 1 && t.account->frames() >= accounted + frames - 1,
            "%llu frames after relock, %llu gaps", static_cast<unsigned long long>(t.account->frames() - accounted),
            static_cast<unsigned long long>(t.account->gaps() - gaps));
  }

  // every no-data cycle counted
  b.set_adc_drop(0);
  b.run(32);
  check_chain("restart");
  const uint32_t counted = t.read(reg::kCntNodata);
  REQUIRE(counted == dropped, "CNT_NODATA %u for %llu cycles with adc_valid low", counted,
          static_cast<unsigned long long>(dropped));
  info("%d%% of cycles without data, %llu no-data cycles in all, %llu beats and %llu frames equal to the model, "
       "%llu frames in sequence, %llu bit errors in %llu bits",
       percent, static_cast<unsigned long long>(dropped), static_cast<unsigned long long>(chain.beats()),
       static_cast<unsigned long long>(chain.frames()), static_cast<unsigned long long>(t.account->frames()),
       static_cast<unsigned long long>(t.account->bit_errors()), static_cast<unsigned long long>(t.account->bits()));
}

// level of a one-bit public wire, with the cycles of its rising and falling edges
class LevelLog {
 public:
  LevelLog(Bench &bench, const char *name) : bench_(bench), probe_(bench.context(), name) {}
  bool ok() const { return probe_.ok(); }
  void sample() {
    const bool v = !bench_.in_reset() && probe_.value() != 0;
    if (v && !last_) rises.push_back(bench_.cycle());
    if (!v && last_) falls.push_back(bench_.cycle());
    last_ = v;
  }
  std::vector<uint64_t> rises;
  std::vector<uint64_t> falls;

 private:
  Bench &bench_;
  Probe probe_;
  bool last_ = false;
};

struct SequencerTimes {
  uint32_t settle, cd, scan, tr, cma, foe, cpr, fs;
};

void write_times(Traffic &t, const SequencerTimes &s) {
  t.write_ok(reg::kSeqTo0, s.settle | s.cd << 16);
  t.write_ok(reg::kSeqTo1, s.scan | s.tr << 16);
  t.write_ok(reg::kSeqTo2, s.cma | s.foe << 16);
  t.write_ok(reg::kSeqTo3, s.cpr | s.fs << 16);
}

// runs until the first LLR frame, with the symbol count of each state as it is first seen
uint64_t acquire_to_frame(Traffic &t, uint64_t start, uint64_t limit_symbols, std::string &path) {
  Bench &b = *t.bench;
  uint32_t state = 99;
  while (b.sink().frames() == 0 && !b.sink().in_frame()) {
    REQUIRE((b.cycle() - start) * kP <= limit_symbols,
            "no LLR frame within %llu symbols (states %s, SEQ_INFO 0x%08x)",
            static_cast<unsigned long long>(limit_symbols), path.c_str(), t.read(reg::kSeqInfo));
    t.run(std::max(1, 1024 / kP));
    const uint32_t s = t.state();
    if (s != state) {
      state = s;
      path += format("%s%s@%llu", path.empty() ? "" : " ", reg::state_name(s),
                     static_cast<unsigned long long>((b.cycle() - start) * kP));
    }
  }
  return (b.sink().first_sof_cycle() - start) * kP;
}

// a frequency step of the channel as the coarse estimate ends: its word is then wrong by the step,
// CPR cannot lock and times out after exactly CPR_TO x 2,048 symbols, and the restart from FOE
// estimates the offset again
void acquisition_stall(const Options &opt) {
  const uint64_t seed = static_cast<uint64_t>(opt.num("seed", 1));
  // 100 MHz turns the phase by 0.65 rad per 32-symbol window, outside the +-pi/16 of a good
  // window and inside the +-pi/4 of the unwrap. Fine tracking would pull it in (up to 120 MHz),
  // or pull a larger step onto an alias, so FOE_CFG.FINE_SHIFT 15 holds the wrong word.
  const double step_hz = opt.num("freq_step", 100e6);
  const uint32_t fine_shift = static_cast<uint32_t>(opt.num("fine_shift", 15));
  const uint64_t limit_symbols = static_cast<uint64_t>(opt.num("limit", 1 << 18));
  // the reset times except CPR_TO 8 (16,384 symbols): at P = 8 the first estimate ends near
  // 128,000 symbols, so the stall, the second estimate of 2^16 symbols and frame lock end near
  // 222,000, inside 2^18
  const SequencerTimes times = {static_cast<uint32_t>(opt.num("settle", 4)),
                                static_cast<uint32_t>(opt.num("cd_to", 256)),
                                2048,
                                static_cast<uint32_t>(opt.num("tr_to", 32)),
                                static_cast<uint32_t>(opt.num("cma_to", 128)),
                                static_cast<uint32_t>(opt.num("foe_to", 128)),
                                static_cast<uint32_t>(opt.num("cpr_to", 8)),
                                static_cast<uint32_t>(opt.num("fs_to", 64))};
  ChannelConfig cfg = traffic_config(seed, kQpsk, opt.num("esn0", 12.0));
  cfg.freq_on = true;
  cfg.freq_hz = opt.num("freq", 0.0);
  ChannelConfig stepped_cfg = cfg;
  stepped_cfg.freq_hz += step_hz;
  const uint64_t budget = limit_symbols / kP + 8 * kFrameCycles;
  Traffic t(seed, cfg, budget);
  t.account->max_frame_errors = 1 << 20;
  const ChannelOutput stepped = Channel(stepped_cfg).run((budget + 400) * kP);
  Bench &b = *t.bench;

  LevelLog cpr_en(b, "seq_cpr_en");
  PulseLog foe_go(b, "seq_foe_go");
  REQUIRE(cpr_en.ok() && foe_go.ok(), "no public wires seq_cpr_en or seq_foe_go in sbr_top");
  // The estimate takes 2^LOG2N symbols from seq_foe_go on at its input. The step is placed at the
  // adc step_lead symbols ahead of the end of that window, so that it reaches the carrier phase
  // unit ahead of CPR entry, while the latency from the adc keeps most of the lead out of the
  // estimate (8,192 symbols of a 2^16-symbol estimate would move the word by 1/8 of the step).
  const uint64_t step_lead = static_cast<uint64_t>(opt.num("step_lead", 8192)) / kP;
  uint64_t step_cycle = 0;
  uint64_t estimate_cycles = 0;
  b.on_sample = [&] {
    cpr_en.sample();
    foe_go.sample();
    if (step_cycle == 0 && !foe_go.cycles.empty() && b.cycle() == foe_go.cycles.front() + estimate_cycles) {
      b.feed(&stepped, b.sample_pos());
      step_cycle = b.cycle();
      info("frequency step at the adc in cycle %llu, %llu cycles after seq_foe_go",
           static_cast<unsigned long long>(step_cycle), static_cast<unsigned long long>(estimate_cycles));
    }
    if (cpr_en.rises.size() == 1 && cpr_en.rises[0] == b.cycle())
      info("CPR entered in cycle %llu", static_cast<unsigned long long>(b.cycle()));
  };
  b.reset(8);
  estimate_cycles = (uint64_t{1} << (t.read(reg::kFoeCfg) & 0x1f)) / kP - step_lead;
  t.write_ok(reg::kCdStep, 256u << 16);
  t.write_ok(reg::kCdTarget, 0);
  write_times(t, times);
  t.write_ok(reg::kFoeCfg, (t.read(reg::kFoeCfg) & ~0xf00u) | fine_shift << 8);
  t.write_ok(reg::kIrqStatus, kIrqAll);
  t.write_ok(reg::kCtrl, reg::kCtrlAcqStart);
  const uint64_t start = std::max(b.aw_edge, b.w_edge);
  std::string path;
  const uint64_t symbols = acquire_to_frame(t, start, limit_symbols, path);
  REQUIRE(symbols <= limit_symbols, "first LLR frame after %llu symbols, limit %llu",
          static_cast<unsigned long long>(symbols), static_cast<unsigned long long>(limit_symbols));
  t.wait_frames(4, "frames after the second estimate");
  info("states %s", path.c_str());

  // the first CPR step ends in its time-out, exactly CPR_TO x U + 1 cycles after its first cycle
  REQUIRE(step_cycle != 0 && cpr_en.falls.size() >= 1 && cpr_en.rises.size() >= 2,
          "CPR entered %zu times, left %zu times, frequency step %s", cpr_en.rises.size(), cpr_en.falls.size(),
          step_cycle ? "applied" : "not applied");
  const uint64_t unit = reg::time_unit_cycles(kP);
  const uint64_t stall = cpr_en.falls[0] - cpr_en.rises[0];
  const uint64_t expected = times.cpr * unit + 1;
  info("FOE_CFG.FINE_SHIFT %u, frequency step of %.0f MHz at the adc in cycle %llu (%llu symbols), CPR entered "
       "%lld cycles later and held %llu cycles (%llu symbols) against CPR_TO x 2,048 = %u symbols",
       fine_shift, step_hz / 1e6, static_cast<unsigned long long>(step_cycle),
       static_cast<unsigned long long>((step_cycle - start) * kP),
       static_cast<long long>(cpr_en.rises[0]) - static_cast<long long>(step_cycle), static_cast<unsigned long long>(stall),
       static_cast<unsigned long long>(stall * kP), times.cpr * reg::kTimeUnitSymbols);
  REQUIRE(stall == expected, "CPR left after %llu cycles, the time-out is at CPR_TO x %llu + 1 = %llu cycles",
          static_cast<unsigned long long>(stall), static_cast<unsigned long long>(unit),
          static_cast<unsigned long long>(expected));

  // one restart after the start, from CPR to FOE with cause 4, and FOE entered after the gap
  const uint32_t seq = t.read(reg::kSeqInfo);
  REQUIRE((seq >> 16) == 2 && (seq & 0xf) == reg::kCauseTimeout && (seq >> 4 & 0xf) == 6 && (seq >> 8 & 0xf) == kStateFoe,
          "SEQ_INFO 0x%08x, expected two restarts, the last a time-out from CPR to FOE", seq);
  const uint32_t irq = t.read(reg::kIrqStatus);
  REQUIRE((irq & kIrqAcqTimeout) && (irq & kIrqAcqRestart) && (irq & kIrqAcqLocked), "IRQ_STATUS 0x%04x", irq);
  bool foe_again = false;
  for (uint64_t c : foe_go.cycles) foe_again |= c > cpr_en.falls[0] && c <= cpr_en.falls[0] + kRestartGap + 1;
  REQUIRE(foe_again, "no seq_foe_go within the restart gap after the CPR time-out");
  REQUIRE(t.account->bit_errors() * 10000 <= t.account->bits(), "%llu bit errors in %llu bits after relock",
          static_cast<unsigned long long>(t.account->bit_errors()), static_cast<unsigned long long>(t.account->bits()));
  info("first frame after %llu symbols (limit %llu), %llu frames in sequence, %llu bit errors, SEQ_INFO 0x%08x",
       static_cast<unsigned long long>(symbols), static_cast<unsigned long long>(limit_symbols),
       static_cast<unsigned long long>(t.account->frames()), static_cast<unsigned long long>(t.account->bit_errors()),
       seq);
  std::printf("RESULT acquisition_symbols %llu\n", static_cast<unsigned long long>(symbols));
  std::printf("RESULT cpr_stall_cycles %llu\n", static_cast<unsigned long long>(stall));
}

int16_t snr_field(uint32_t mon_snr, int pol) { return static_cast<int16_t>(pol ? mon_snr >> 16 : mon_snr & 0xffff); }

// relock after a restart, counted until six frames in sequence have left the port
struct RelockCount {
  uint64_t start = 0;
  uint64_t frames_before = 0;
  uint64_t errors = 0;
  uint64_t bits = 0;
};

// TRACK within relock_symbols, two frames to settle, then six frames with a BER of 1e-4 or less
RelockCount relock_and_count(Traffic &t, uint64_t relock_symbols) {
  RelockCount r;
  r.start = t.bench->cycle();
  t.wait_state(reg::kStateTrack, relock_symbols / kP, "relock");
  t.run(2 * kFrameCycles);
  t.account->resume();
  r.frames_before = t.account->frames();
  const uint64_t errors_before = t.account->bit_errors();
  const uint64_t bits_before = t.account->bits();
  t.wait_frames(6, "frames after relock");
  r.errors = t.account->bit_errors() - errors_before;
  r.bits = t.account->bits() - bits_before;
  REQUIRE(r.errors * 10000 <= r.bits, "%llu bit errors in %llu bits after relock",
          static_cast<unsigned long long>(r.errors), static_cast<unsigned long long>(r.bits));
  return r;
}

// the low-SNR condition in TRACK: a drop of the channel SNR (impairment snr), a dispersion step
// (cd) or a polarization step (sop) that the adaptation does not follow. HEALTH is set from the
// MON_SNR read in TRACK, SNR_MIN margin dB under it. Impairment snr runs two drops, the first
// with RESTART_EN clear and the second with it set; the others run one with RESTART_EN set.
void health(const Options &opt) {
  const uint64_t seed = static_cast<uint64_t>(opt.num("seed", 1));
  const std::string kind = opt.get("impairment", "snr");
  const double esn0 = opt.num("esn0", 12.0);
  const double low_esn0 = opt.num("low_esn0", 3.0);
  const int frames_min = static_cast<int>(opt.num("frames", 3));
  const int margin = static_cast<int>(std::lround(opt.num("margin", 3.0) * 16));
  const bool two_phases = kind == "snr";

  // the schedule in frames of 4,096 symbols from the start of the record
  const uint64_t frame_symbols = kFrameLen;
  const uint64_t first = static_cast<uint64_t>(opt.num("first_frame", (1 << 18) / kFrameLen + 8));
  const uint64_t low_frames = static_cast<uint64_t>(opt.num("low_frames", 12));
  const uint64_t gap_frames = 10;
  const uint64_t drop1 = first * frame_symbols;
  const uint64_t restore1 = drop1 + low_frames * frame_symbols;
  const uint64_t drop2 = two_phases ? restore1 + gap_frames * frame_symbols : drop1;
  const uint64_t restore2 = two_phases ? drop2 + low_frames * frame_symbols : drop1;
  const uint64_t relock_symbols = 1u << 19;
  const uint64_t total = restore2 + relock_symbols + 16 * frame_symbols;

  ChannelConfig cfg = traffic_config(seed, kQpsk, esn0);
  if (kind == "snr") {
    cfg.esn0_schedule = {{2 * drop1, low_esn0}, {2 * restore1, esn0}, {2 * drop2, low_esn0}, {2 * restore2, esn0}};
  } else if (kind == "cd") {
    cfg.cd_on = true;
    cfg.cd_schedule = {{0, 0.0}, {2 * drop1, opt.num("cd_step", 400.0)}};
  } else if (kind == "sop") {
    cfg.sop_jump_symbol = drop1;
    cfg.sop_jump_rad = opt.num("sop_step", 30.0) * M_PI / 180.0;
  } else {
    REQUIRE(false, "unknown impairment %s (snr, cd, sop)", kind.c_str());
  }
  Traffic t(seed, cfg, total / kP);
  t.account->max_frame_errors = 1 << 20;
  Bench &b = *t.bench;
  PulseLog eqa_init(b, "seq_eqa_init");
  Probe fs_lock(b.context(), "fs_sts_lock");
  Probe fs_en(b.context(), "seq_fs_en");
  REQUIRE(eqa_init.ok() && fs_lock.ok() && fs_en.ok(),
          "no public wires seq_eqa_init, fs_sts_lock or seq_fs_en in sbr_top");
  // frame lock is watched while the sequencer keeps frame sync on, so a restart ends the watch
  uint64_t lock_lost = 0;
  bool watch_lock = false;
  b.on_sample = [&] {
    eqa_init.sample();
    if (watch_lock && !b.in_reset() && fs_en.value() && !fs_lock.value() && lock_lost == 0) lock_lost = b.cycle();
  };
  b.reset(8);
  t.write_ok(reg::kCdStep, 256u << 16);
  t.write_ok(reg::kCdTarget, 0);
  t.write_ok(reg::kCtrl, reg::kCtrlAcqStart);
  const uint64_t start = std::max(b.aw_edge, b.w_edge);
  std::string path;
  const uint64_t acq = acquire_to_frame(t, start, 1u << 18, path);
  t.wait_frames(4, "frames after acquisition");
  auto symbol_now = [&] { return (b.cycle() - start) * kP; };
  REQUIRE(symbol_now() + 2 * frame_symbols < drop1, "TRACK reached only %llu symbols ahead of the impairment",
          static_cast<unsigned long long>(drop1 - symbol_now()));

  // threshold from the reading in TRACK
  const uint32_t mon = t.read(reg::kMonSnr);
  const int reading = std::min(snr_field(mon, 0), snr_field(mon, 1));
  const int snr_min = reading - margin;
  const uint32_t restarts_before = t.read(reg::kSeqInfo) >> 16;
  t.write_ok(reg::kHealth, reg::health(snr_min, frames_min, !two_phases));
  t.write_ok(reg::kIrqStatus, kIrqAll);
  t.write_ok(reg::kIrqEnable, reg::kIrqLowSnr);
  t.write_ok(reg::kCtrl, reg::kCtrlIrqEn);
  info("first frame after %llu symbols (states %s), MON_SNR X %.2f dB Y %.2f dB, SNR_MIN %.2f dB, FRAMES %d",
       static_cast<unsigned long long>(acq), path.c_str(), snr_field(mon, 0) / 16.0, snr_field(mon, 1) / 16.0,
       snr_min / 16.0, frames_min);

  // MON_SNR once per frame, and the cycles at which irq rose, each cleared at once
  auto low_reading = [&](uint32_t m) { return snr_field(m, 0) < snr_min || snr_field(m, 1) < snr_min; };
  auto run_to = [&](uint64_t symbol, bool clear_irq, std::vector<uint64_t> &irq_seen, std::string &snr_log) {
    uint64_t next_read = b.cycle();
    while (symbol_now() < symbol) {
      t.run(16);
      if (clear_irq && b.top()->irq) {
        irq_seen.push_back(b.cycle());
        REQUIRE(t.read(reg::kIrqStatus) & reg::kIrqLowSnr, "irq high without IRQ_STATUS.LOW_SNR");
        t.write_ok(reg::kIrqStatus, reg::kIrqLowSnr);
      }
      if (b.cycle() >= next_read) {
        const uint32_t m = t.read(reg::kMonSnr);
        snr_log += format(" %.1f/%.1f", snr_field(m, 0) / 16.0, snr_field(m, 1) / 16.0);
        next_read += kFrameCycles;
      }
    }
  };

  if (two_phases) {
    // RESTART_EN clear: LOW_SNR on irq every FRAMES low frames, no restart
    std::vector<uint64_t> irq_seen;
    std::string snr_log;
    run_to(drop1, true, irq_seen, snr_log);
    REQUIRE(irq_seen.empty(), "LOW_SNR raised ahead of the SNR drop (MON_SNR%s)", snr_log.c_str());
    t.account->pause();
    watch_lock = true;
    snr_log.clear();
    run_to(restore1, true, irq_seen, snr_log);
    watch_lock = false;
    info("Es/N0 %.1f dB for %llu frames with RESTART_EN clear: irq %zu times, MON_SNR per frame%s", low_esn0,
         static_cast<unsigned long long>(low_frames), irq_seen.size(), snr_log.c_str());
    REQUIRE(!irq_seen.empty(), "no LOW_SNR interrupt during %llu frames at %.1f dB (MON_SNR%s)",
            static_cast<unsigned long long>(low_frames), low_esn0, snr_log.c_str());
    REQUIRE(lock_lost == 0, "frame lock fell at %.1f dB in cycle %llu", low_esn0,
            static_cast<unsigned long long>(lock_lost));
    for (size_t k = 1; k < irq_seen.size(); ++k) {
      const uint64_t apart = irq_seen[k] - irq_seen[k - 1];
      REQUIRE(apart + 64 >= frames_min * kFrameCycles && apart <= frames_min * kFrameCycles + 64,
              "LOW_SNR interrupts %llu cycles apart, FRAMES %d frames are %llu cycles",
              static_cast<unsigned long long>(apart), frames_min,
              static_cast<unsigned long long>(frames_min * kFrameCycles));
    }
    const uint32_t seq = t.read(reg::kSeqInfo);
    REQUIRE((seq >> 16) == restarts_before && t.state() == reg::kStateTrack,
            "a restart with RESTART_EN clear: SEQ_INFO 0x%08x, state %s", seq, reg::state_name(t.state()));

    // back at the operating point, frames in sequence again
    snr_log.clear();
    run_to(restore1 + 3 * frame_symbols, true, irq_seen, snr_log);
    t.account->resume();
    const uint64_t frames_back = t.account->frames();
    std::vector<uint64_t> none;
    run_to(drop2, true, none, snr_log);
    REQUIRE(none.empty(), "LOW_SNR after the SNR was restored (MON_SNR%s)", snr_log.c_str());
    REQUIRE(t.account->frames() > frames_back, "no frames after the SNR was restored");
    t.write_ok(reg::kHealth, reg::health(snr_min, frames_min, true));
    t.write_ok(reg::kIrqEnable, reg::kIrqLowSnr | kIrqAcqRestart);
  }

  // RESTART_EN set: the condition restarts from CMA with cause 8
  std::vector<uint64_t> irq_seen;
  std::string snr_log;
  const size_t inits_before = eqa_init.cycles.size();
  watch_lock = !two_phases;
  run_to(drop2, false, irq_seen, snr_log);
  t.account->pause();
  snr_log.clear();
  const uint64_t impaired = b.cycle();
  uint32_t seq = t.read(reg::kSeqInfo);
  const int wait_frames = static_cast<int>(opt.num("wait_frames", frames_min + 8));
  int polls = 0;
  while ((seq >> 16) == restarts_before + 0u) {
    REQUIRE(symbol_now() < drop2 + wait_frames * frame_symbols,
            "no restart within %d frames of the impairment (MON_SNR%s, SEQ_INFO 0x%08x, IRQ_STATUS 0x%04x)",
            wait_frames, snr_log.c_str(), seq, t.read(reg::kIrqStatus));
    if (polls++ % 4 == 0) {
      const uint32_t m = t.read(reg::kMonSnr);
      snr_log += format(" %.1f/%.1f", snr_field(m, 0) / 16.0, snr_field(m, 1) / 16.0);
    }
    t.run(kFrameCycles / 4);
    seq = t.read(reg::kSeqInfo);
  }
  watch_lock = false;
  const uint32_t irq_status = t.read(reg::kIrqStatus);
  info("%s: restart after %llu cycles, SEQ_INFO 0x%08x, IRQ_STATUS 0x%04x, MON_SNR%s",
       kind == "snr" ? "SNR drop" : kind == "cd" ? "dispersion step" : "polarization step",
       static_cast<unsigned long long>(b.cycle() - impaired), seq, irq_status, snr_log.c_str());
  REQUIRE((seq & 0xf) == reg::kCauseLowSnr && (seq >> 4 & 0xf) == reg::kStateTrack && (seq >> 8 & 0xf) == kStateCma,
          "SEQ_INFO 0x%08x, expected cause 8 from TRACK to CMA", seq);
  REQUIRE((irq_status & reg::kIrqLowSnr) && (irq_status & kIrqAcqRestart), "IRQ_STATUS 0x%04x after the restart",
          irq_status);
  REQUIRE(b.top()->irq, "irq low with LOW_SNR and ACQ_RESTART set and enabled");
  REQUIRE(lock_lost == 0, "frame lock fell in cycle %llu, ahead of the restart",
          static_cast<unsigned long long>(lock_lost));
  REQUIRE(eqa_init.cycles.size() > inits_before, "no seq_eqa_init pulse after the restart from CMA");

  // relock once the impairment is gone (snr) or under it (cd, sop)
  const uint64_t relock_from = std::max(restore2, symbol_now());
  while (symbol_now() < relock_from) t.run(64);
  t.write_ok(reg::kIrqStatus, kIrqAll);
  const RelockCount count = relock_and_count(t, relock_symbols);
  const uint32_t mon_after = t.read(reg::kMonSnr);
  REQUIRE(!low_reading(mon_after), "MON_SNR X %.2f dB Y %.2f dB after relock, SNR_MIN %.2f dB",
          snr_field(mon_after, 0) / 16.0, snr_field(mon_after, 1) / 16.0, snr_min / 16.0);
  info("relock in %llu symbols, %llu frames in sequence, %llu bit errors in %llu bits, MON_SNR X %.2f dB Y %.2f dB, "
       "SEQ_INFO 0x%08x",
       static_cast<unsigned long long>((b.cycle() - count.start) * kP),
       static_cast<unsigned long long>(t.account->frames() - count.frames_before),
       static_cast<unsigned long long>(count.errors), static_cast<unsigned long long>(count.bits),
       snr_field(mon_after, 0) / 16.0, snr_field(mon_after, 1) / 16.0, t.read(reg::kSeqInfo));
}

// frame ticks of the control unit, found from its inputs as the current-frame logic computes them:
// a beat with grid_valid is registered, and the next cycle with grid_valid is a tick if the
// registered frame differs from the frame held
class FrameTicks {
 public:
  explicit FrameTicks(Bench &bench)
      : bench_(bench),
        tr_valid_(bench.context(), "tr_valid"),
        tr_index_(bench.context(), "tr_index"),
        grid_valid_(bench.context(), "grid_valid"),
        grid_start_(bench.context(), "grid_start"),
        grid_frame_(bench.context(), "grid_frame") {}
  bool ok() const {
    return tr_valid_.ok() && tr_index_.ok() && grid_valid_.ok() && grid_start_.ok() && grid_frame_.ok();
  }
  void sample() {
    const bool grid = grid_valid_.value();
    if (!grid) {
      if (watching && grid_drop == 0) grid_drop = bench_.cycle();
      held_known_ = false;
      beat_ = false;
      return;
    }
    if (beat_) {
      if (held_known_ && beat_frame_ != held_) cycles.push_back(bench_.cycle());
      held_ = beat_frame_;
      held_known_ = true;
    }
    beat_ = tr_valid_.value();
    if (beat_) {
      const uint32_t offset = static_cast<uint32_t>(tr_index_.value() - grid_start_.value()) & 0xfffffffu;
      beat_frame_ = static_cast<uint32_t>(grid_frame_.value() + (offset >> 12)) & 0xffffu;
    }
  }
  // ticks in cycles from first on
  size_t count_from(uint64_t first) const {
    return static_cast<size_t>(cycles.end() - std::lower_bound(cycles.begin(), cycles.end(), first));
  }
  // the n-th tick (from 1) in cycles from first on, 0 if none yet
  uint64_t nth_from(uint64_t first, size_t n) const {
    auto it = std::lower_bound(cycles.begin(), cycles.end(), first);
    return static_cast<size_t>(cycles.end() - it) >= n ? *(it + static_cast<long>(n - 1)) : 0;
  }
  std::vector<uint64_t> cycles;
  bool watching = false;
  uint64_t grid_drop = 0;

 private:
  Bench &bench_;
  Probe tr_valid_, tr_index_, grid_valid_, grid_start_, grid_frame_;
  bool beat_ = false, held_known_ = false;
  uint32_t beat_frame_ = 0, held_ = 0;
};

// the low-SNR condition enabled on a link already below SNR_MIN: HEALTH is written with FRAMES = 0,
// the count runs for 10 frames, and FRAMES = 8 is then written below it. The event must come in the
// first frame tick after that write and, with RESTART_EN, restart from CMA.
void health_enable(const Options &opt) {
  const uint64_t seed = static_cast<uint64_t>(opt.num("seed", 1));
  const bool restart = opt.num("restart", 0) != 0;
  const int frames_min = static_cast<int>(opt.num("frames", 8));
  const int snr_min = 0x7000;
  const uint64_t run_frames = 10;
  const uint64_t low_frames = 12;
  const uint64_t acq_symbols = static_cast<uint64_t>(opt.num("acq_symbols", 1 << 18));
  const uint64_t relock_symbols = static_cast<uint64_t>(opt.num("relock_symbols", 1 << 19));
  const uint64_t budget =
      (acq_symbols + (restart ? relock_symbols : 0)) / kP + (run_frames + low_frames + 40) * kFrameCycles;
  Traffic t(seed, traffic_config(seed, kQpsk, opt.num("esn0", 25.0)), budget);
  Bench &b = *t.bench;
  t.account->max_frame_errors = 1 << 20;
  FrameTicks ticks(b);
  PulseLog eqa_init(b, "seq_eqa_init");
  REQUIRE(ticks.ok() && eqa_init.ok(),
          "no public wires tr_valid, tr_index, grid_valid, grid_start, grid_frame or seq_eqa_init in sbr_top");
  std::vector<uint64_t> irq_rises;
  bool irq_before = false;
  b.on_sample = [&] {
    if (b.in_reset()) return;
    ticks.sample();
    eqa_init.sample();
    if (b.top()->irq && !irq_before) irq_rises.push_back(b.cycle());
    irq_before = b.top()->irq;
  };

  // acquisition with the reset registers
  b.reset(8);
  t.write_ok(reg::kCtrl, reg::kCtrlAcqStart);
  const uint64_t start = std::max(b.aw_edge, b.w_edge);
  std::string path;
  const uint64_t acq = acquire_to_frame(t, start, acq_symbols, path);
  t.wait_state(reg::kStateTrack, acq_symbols / kP, "acquisition");
  t.wait_frames(2, "frames in TRACK");
  REQUIRE(t.read(reg::kHealth) == reg::kHealthReset, "HEALTH 0x%08x after acquisition", t.read(reg::kHealth));
  t.write_ok(reg::kIrqStatus, kIrqAll);
  t.write_ok(reg::kIrqEnable, reg::kIrqLowSnr);
  t.write_ok(reg::kCtrl, reg::kCtrlIrqEn);
  const uint32_t restarts_before = t.read(reg::kSeqInfo) >> 16;
  const uint64_t gaps_before = t.account->gaps();
  info("first frame after %llu symbols (states %s)", static_cast<unsigned long long>(acq), path.c_str());

  // MON_SNR below SNR_MIN in every frame, TRACK throughout
  std::string snr_log;
  auto check_frame = [&] {
    const uint32_t m = t.read(reg::kMonSnr);
    snr_log += format(" %.1f/%.1f", snr_field(m, 0) / 16.0, snr_field(m, 1) / 16.0);
    REQUIRE(snr_field(m, 0) < snr_min && snr_field(m, 1) < snr_min, "MON_SNR 0x%08x not below SNR_MIN 0x%04x", m,
            snr_min);
    REQUIRE(t.state() == reg::kStateTrack, "state %s during the low count", reg::state_name(t.state()));
  };

  // FRAMES = 0: the count runs and gives no event
  t.write_ok(reg::kHealth, reg::health(snr_min, 0, false));
  const uint64_t first_write = std::max(b.aw_edge, b.w_edge) + 1;
  ticks.watching = true;
  while (ticks.count_from(first_write + 1) < run_frames) {
    const size_t seen = ticks.count_from(first_write + 1);
    t.run(16);
    if (ticks.count_from(first_write + 1) > seen) check_frame();
  }
  t.run(4);
  REQUIRE(irq_rises.empty() && !(t.read(reg::kIrqStatus) & reg::kIrqLowSnr),
          "LOW_SNR with FRAMES = 0 (irq rose %zu times, MON_SNR%s)", irq_rises.size(), snr_log.c_str());
  t.write_ok(reg::kIrqStatus, kIrqAll);
  REQUIRE(!b.top()->irq, "irq high after IRQ_STATUS was cleared");
  t.write_ok(reg::kIrqEnable, reg::kIrqLowSnr | (restart ? kIrqAcqRestart : 0));
  info("%llu frame ticks with FRAMES = 0 from cycle %llu, MON_SNR per frame%s",
       static_cast<unsigned long long>(ticks.count_from(first_write + 1)),
       static_cast<unsigned long long>(first_write), snr_log.c_str());

  // FRAMES written below the count: the write executes one cycle after its last handshake edge,
  // so the first tick that reads the new value is in the cycle after that
  if (restart) t.account->pause();
  const size_t inits_before = eqa_init.cycles.size();
  t.write_ok(reg::kHealth, reg::health(snr_min, frames_min, restart));
  const uint64_t executes = std::max(b.aw_edge, b.w_edge) + 1;
  const uint64_t from = executes + 1;
  snr_log.clear();
  while (ticks.count_from(from) < 1) t.run(4);
  const uint64_t event = ticks.nth_from(from, 1);
  t.run(8);
  const std::vector<uint64_t> rises(irq_rises);
  info("HEALTH 0x%08x executes in cycle %llu, first frame tick after it in cycle %llu, irq rises%s",
       reg::health(snr_min, frames_min, restart), static_cast<unsigned long long>(executes),
       static_cast<unsigned long long>(event),
       [&] {
         std::string r;
         for (uint64_t c : rises) r += format(" %llu", static_cast<unsigned long long>(c));
         return r.empty() ? std::string(" none") : r;
       }().c_str());
  REQUIRE(!rises.empty(), "no LOW_SNR interrupt after FRAMES %d was written below a count of %llu (IRQ_STATUS 0x%04x)",
          frames_min, static_cast<unsigned long long>(run_frames), t.read(reg::kIrqStatus));
  REQUIRE(rises[0] == event + 3, "irq rose in cycle %llu, expected %llu for the event in the frame tick of cycle %llu",
          static_cast<unsigned long long>(rises[0]), static_cast<unsigned long long>(event + 3),
          static_cast<unsigned long long>(event));
  const uint32_t irq_status = t.read(reg::kIrqStatus);
  REQUIRE(irq_status & reg::kIrqLowSnr, "IRQ_STATUS 0x%04x without LOW_SNR", irq_status);

  if (!restart) {
    // the count starts again from zero, so a held low SNR gives the next event FRAMES ticks later
    t.write_ok(reg::kIrqStatus, reg::kIrqLowSnr);
    while (ticks.count_from(from) < low_frames) {
      const size_t seen = ticks.count_from(from);
      t.run(16);
      if (b.top()->irq) t.write_ok(reg::kIrqStatus, reg::kIrqLowSnr);
      if (ticks.count_from(from) > seen) check_frame();
    }
    t.run(8);
    std::vector<uint64_t> expected;
    for (size_t n = 1; n <= low_frames; n += static_cast<size_t>(frames_min))
      expected.push_back(ticks.nth_from(from, n) + 3);
    std::string seen_rises, expected_rises;
    for (uint64_t c : irq_rises) seen_rises += format(" %llu", static_cast<unsigned long long>(c));
    for (uint64_t c : expected) expected_rises += format(" %llu", static_cast<unsigned long long>(c));
    REQUIRE(irq_rises == expected, "irq rose in cycles%s over %llu frames, expected%s", seen_rises.c_str(),
            static_cast<unsigned long long>(low_frames), expected_rises.c_str());
    const uint32_t seq = t.read(reg::kSeqInfo);
    REQUIRE((seq >> 16) == restarts_before && eqa_init.cycles.size() == inits_before,
            "a restart with RESTART_EN clear: SEQ_INFO 0x%08x, %zu seq_eqa_init pulses", seq,
            eqa_init.cycles.size() - inits_before);
    REQUIRE(ticks.grid_drop == 0, "grid_valid fell in cycle %llu", static_cast<unsigned long long>(ticks.grid_drop));
    REQUIRE(t.account->gaps() == gaps_before, "frames lost while the condition was met");
    info("LOW_SNR in cycles%s over %llu frames, TRACK throughout, no restart, MON_SNR per frame%s", seen_rises.c_str(),
         static_cast<unsigned long long>(low_frames), snr_log.c_str());
    return;
  }

  // RESTART_EN: the event is a fault in its own cycle, and CMA is entered after the gap
  const uint32_t seq = t.read(reg::kSeqInfo);
  REQUIRE((seq >> 16) == restarts_before + 1 && (seq & 0xf) == reg::kCauseLowSnr &&
              (seq >> 4 & 0xf) == reg::kStateTrack && (seq >> 8 & 0xf) == kStateCma,
          "SEQ_INFO 0x%08x, expected one restart with cause 8 from TRACK to CMA", seq);
  REQUIRE(irq_status & kIrqAcqRestart, "IRQ_STATUS 0x%04x without ACQ_RESTART", irq_status);
  REQUIRE(b.top()->irq, "irq low with LOW_SNR and ACQ_RESTART set and enabled");
  const size_t inits = eqa_init.cycles.size() - inits_before;
  REQUIRE(inits == 1 && eqa_init.cycles.back() == event + kRestartGap + 1,
          "seq_eqa_init in %zu cycles after the write, last %llu, expected once in cycle %llu", inits,
          static_cast<unsigned long long>(inits ? eqa_init.cycles.back() : 0),
          static_cast<unsigned long long>(event + kRestartGap + 1));
  REQUIRE(ticks.grid_drop == 0 || ticks.grid_drop > event, "grid_valid fell in cycle %llu, ahead of the event",
          static_cast<unsigned long long>(ticks.grid_drop));
  ticks.watching = false;

  // SNR_MIN stays above every reading, so HEALTH goes back to its reset value to let the relock hold
  t.write_ok(reg::kHealth, reg::kHealthReset);
  t.write_ok(reg::kIrqStatus, kIrqAll);
  const RelockCount count = relock_and_count(t, relock_symbols);
  const uint32_t seq_after = t.read(reg::kSeqInfo);
  REQUIRE((seq_after >> 16) == restarts_before + 1, "SEQ_INFO 0x%08x, another restart after the relock", seq_after);
  const uint32_t mon_after = t.read(reg::kMonSnr);
  info("restart SEQ_INFO 0x%08x, relock in %llu symbols, %llu frames in sequence, %llu bit errors in %llu bits, "
       "MON_SNR X %.2f dB Y %.2f dB",
       seq, static_cast<unsigned long long>((b.cycle() - count.start) * kP),
       static_cast<unsigned long long>(t.account->frames() - count.frames_before),
       static_cast<unsigned long long>(count.errors), static_cast<unsigned long long>(count.bits),
       snr_field(mon_after, 0) / 16.0, snr_field(mon_after, 1) / 16.0);
}

constexpr uint32_t kCauseUnconverged = 9;

// gaussian noise alone at the adc, 32 codes rms per lane, on which timing recovery never locks
ChannelOutput noise_record(uint64_t seed, uint64_t cycles) {
  ChannelOutput out;
  Prng rng(seed * 7919 + 11);
  const size_t samples = (cycles + 400) * 2 * kP;
  for (auto &lane : out.lanes) {
    lane.resize(samples);
    for (auto &s : lane) s = static_cast<int8_t>(std::clamp(std::lround(rng.normal() * 32.0), -128L, 127L));
  }
  return out;
}

struct Sample {
  uint64_t cycle;
  uint32_t value;
};

// Reads of addr that sample the listed cycles (each at least three after the one before) and, with
// write_cycle not 0, one write that executes in write_cycle. Addresses complete without a valid
// delay and every response is taken at once, so each access lands in the cycle it is meant for.
std::vector<Sample> exact_accesses(Traffic &t, uint32_t addr, const std::vector<uint64_t> &at, uint32_t write_addr,
                                   uint32_t write_data, uint64_t write_cycle) {
  Bench &b = *t.bench;
  const AxiTiming saved = b.timing;
  b.timing.ready_percent = 100;
  const uint64_t first = std::min(at.front(), write_cycle ? write_cycle : at.front());
  REQUIRE(b.cycle() + 1 < first, "accesses for cycle %llu asked for in cycle %llu",
          static_cast<unsigned long long>(first), static_cast<unsigned long long>(b.cycle()));
  b.run(first - 2 - b.cycle());
  std::vector<Sample> samples;
  size_t next = 0;
  bool reading = false;
  bool written = write_cycle == 0;
  while (next < at.size() || !written || b.write_pending()) {
    if (!written && b.cycle() + 1 == write_cycle) {
      b.post_write(write_addr, write_data);
      written = true;
    }
    if (!reading && next < at.size()) {
      REQUIRE(b.cycle() + 1 <= at[next], "read for cycle %llu missed", static_cast<unsigned long long>(at[next]));
      if (b.cycle() + 1 == at[next]) {
        b.post_read(addr);
        reading = true;
      }
    }
    b.tick();
    t.check();
    if (reading && !b.read_pending()) {
      REQUIRE(b.ar_edge + 1 == at[next], "read of 0x%03x executed in cycle %llu, meant for %llu", addr,
              static_cast<unsigned long long>(b.ar_edge + 1), static_cast<unsigned long long>(at[next]));
      int resp = 0;
      samples.push_back({at[next], b.read_data(&resp)});
      REQUIRE(resp == reg::kRespOkay, "read of 0x%03x returned SLVERR", addr);
      reading = false;
      next++;
    }
  }
  if (write_cycle) {
    REQUIRE(std::max(b.aw_edge, b.w_edge) + 1 == write_cycle && b.write_response() == reg::kRespOkay,
            "write of 0x%08x to 0x%03x executed in cycle %llu (meant for %llu), response %d", write_data, write_addr,
            static_cast<unsigned long long>(std::max(b.aw_edge, b.w_edge) + 1),
            static_cast<unsigned long long>(write_cycle), b.write_response());
  }
  b.timing = saved;
  return samples;
}

// cycles from `from` on, `count` of them, three apart
std::vector<uint64_t> spaced(uint64_t from, int count) {
  std::vector<uint64_t> v;
  for (int k = 0; k < count; ++k) v.push_back(from + 3 * static_cast<uint64_t>(k));
  return v;
}

// rises of the irq port
struct IrqLog {
  explicit IrqLog(Bench &bench) : b(bench) {}
  void sample() {
    const bool v = !b.in_reset() && b.top()->irq;
    if (v && !last) rises.push_back(b.cycle());
    last = v;
  }
  Bench &b;
  bool last = false;
  std::vector<uint64_t> rises;
};

// ACQ_START on noise with the TR time-out off, so that the sequencer waits in TR
void start_on_noise(Traffic &t, uint32_t los_cfg, uint32_t irq_enable) {
  t.write_ok(reg::kLosCfg, los_cfg);
  t.write_ok(reg::kSeqTo1, 0);
  t.write_ok(reg::kIrqEnable, irq_enable);
  t.write_ok(reg::kCtrl, reg::kCtrlIrqEn);
  t.write_ok(reg::kCtrl, reg::kCtrlIrqEn | reg::kCtrlAcqStart);
  t.wait_state(kStateTr, 16 * kTimeUnit, "ACQ_START on noise");
}

// LOS_CFG written below the length of a running outage in TR: loss of signal in the first cycle
// with the new value, and once only for the run
void los_below_run(const Options &opt) {
  const uint64_t seed = static_cast<uint64_t>(opt.num("seed", 1));
  const uint32_t los_before = static_cast<uint32_t>(opt.num("los_before", 0));
  const uint64_t hold = 2000;
  const uint64_t budget = 40 * kTimeUnit + 2 * hold + 4000;
  Traffic t(seed, traffic_config(seed, kQpsk, 14.0), budget);
  const ChannelOutput noise = noise_record(seed, budget);
  Bench &b = *t.bench;
  b.feed(&noise);
  LevelLog nodata(b, "fe_nodata");
  LevelLog tr_en(b, "seq_tr_en");
  REQUIRE(nodata.ok() && tr_en.ok(), "no public wires fe_nodata or seq_tr_en in sbr_top");
  IrqLog irq(b);
  b.on_sample = [&] {
    nodata.sample();
    tr_en.sample();
    irq.sample();
  };
  b.reset(8);
  start_on_noise(t, los_before, kIrqLos);
  t.run(kTimeUnit);
  REQUIRE(t.state() == kStateTr, "state %s on noise with TR_TO = 0", reg::state_name(t.state()));
  t.write_ok(reg::kIrqStatus, kIrqAll);
  t.run(4);
  REQUIRE(!b.top()->irq, "irq high after IRQ_STATUS was cleared");
  const uint32_t restarts = t.read(reg::kSeqInfo) >> 16;

  // the outage, and the write that applies in cycle `declared`, with the run then longer than the value
  const uint64_t drop = b.cycle();
  b.set_adc_drop(100);
  irq.rises.clear();
  nodata.rises.clear();
  nodata.falls.clear();
  const uint64_t first = drop + kFeNodataDelay;
  const uint64_t executes = first + 257 + t.rng.below(472 - 257 + 1);
  const uint64_t declared = executes + 1;
  const uint64_t run_then = declared - first + 1;
  const uint32_t value = static_cast<uint32_t>(192 + t.rng.below(std::min<uint64_t>(418, run_then - 1) - 192 + 1));
  REQUIRE(los_before == 0 || los_before > run_then + hold + 64, "LOS_CFG %u before the write must exceed the outage",
          los_before);
  const uint64_t phase = seed % 3;
  const std::vector<Sample> status =
      exact_accesses(t, reg::kStatus, spaced(declared - 2 + phase, 4), reg::kLosCfg, value, declared - 1);
  b.run(8);
  t.check();
  REQUIRE(nodata.rises.size() == 1 && nodata.rises[0] == first && nodata.falls.empty(),
          "fe_nodata rose in cycle %llu for adc_valid low from cycle %llu", 
          static_cast<unsigned long long>(nodata.rises.empty() ? 0 : nodata.rises[0]),
          static_cast<unsigned long long>(drop));
  info("adc_valid low from cycle %llu, fe_nodata from %llu, LOS_CFG %u -> %u written in cycle %llu at a run of %llu "
       "cycles, run %llu in the first cycle with the new value",
       static_cast<unsigned long long>(drop), static_cast<unsigned long long>(first), los_before, value,
       static_cast<unsigned long long>(executes), static_cast<unsigned long long>(executes - first + 1),
       static_cast<unsigned long long>(run_then));

  // declared in `declared`, the fault and its restart in the next cycle
  REQUIRE(!tr_en.falls.empty(), "no restart after LOS_CFG %u was written below a run of %llu cycles", value,
          static_cast<unsigned long long>(run_then));
  REQUIRE(tr_en.falls.size() == 1 && tr_en.falls[0] == declared + 2,
          "seq_tr_en fell in cycle %llu, expected %llu (loss of signal declared in %llu)",
          static_cast<unsigned long long>(tr_en.falls[0]), static_cast<unsigned long long>(declared + 2),
          static_cast<unsigned long long>(declared));
  REQUIRE(irq.rises.size() == 1 && irq.rises[0] == declared + 3,
          "irq for IRQ_STATUS.LOS rose in cycle %llu, expected %llu",
          static_cast<unsigned long long>(irq.rises.empty() ? 0 : irq.rises[0]),
          static_cast<unsigned long long>(declared + 3));
  for (const Sample &s : status) {
    const bool los = s.value & kStatusLos;
    const uint32_t state = s.value & reg::kStatusStateMask;
    const uint32_t want_state = s.cycle >= declared + 2 ? kStateSettle : kStateTr;
    REQUIRE(los == (s.cycle >= declared + 1) && state == want_state,
            "STATUS 0x%08x in cycle %llu, loss of signal declared in %llu", s.value,
            static_cast<unsigned long long>(s.cycle), static_cast<unsigned long long>(declared));
  }
  const uint32_t seq = t.read(reg::kSeqInfo);
  const uint32_t want_seq = (restarts + 1) << 16 | kStateSettle << 8 | kStateTr << 4 | kCauseLos;
  REQUIRE(seq == want_seq, "SEQ_INFO 0x%08x, expected 0x%08x", seq, want_seq);
  uint32_t irq_status = t.read(reg::kIrqStatus);
  REQUIRE((irq_status & (kIrqLos | kIrqAcqRestart)) == (kIrqLos | kIrqAcqRestart) && !(irq_status & kIrqAcqTimeout),
          "IRQ_STATUS 0x%04x after loss of signal", irq_status);

  // the run goes on, with a lower LOS_CFG halfway, and declares nothing more
  t.write_ok(reg::kIrqStatus, kIrqAll);
  const uint64_t held = b.cycle();
  t.run(hold / 2);
  t.write_ok(reg::kLosCfg, value / 2);
  t.run(held + hold - b.cycle());
  irq_status = t.read(reg::kIrqStatus);
  const uint32_t status_held = t.read(reg::kStatus);
  REQUIRE(!(irq_status & kIrqLos) && irq.rises.size() == 1, "IRQ_STATUS 0x%04x, %zu irq rises in the same run",
          irq_status, irq.rises.size());
  REQUIRE(t.read(reg::kSeqInfo) == want_seq, "SEQ_INFO 0x%08x after the run went on", t.read(reg::kSeqInfo));
  REQUIRE((status_held & reg::kStatusStateMask) == kStateSettle && (status_held & kStatusLos) && nodata.falls.empty(),
          "STATUS 0x%08x while the outage lasts", status_held);

  // STATUS.LOS through the first cycle with data, then SETTLE and TR again without a restart
  const uint64_t back = b.cycle() + 8;
  b.run(8);
  b.set_adc_drop(0);
  const uint64_t data = back + kFeNodataDelay;
  const std::vector<Sample> after = exact_accesses(t, reg::kStatus, spaced(data - 2 + phase, 3), 0, 0, 0);
  REQUIRE(nodata.falls.size() == 1 && nodata.falls[0] == data, "fe_nodata fell in cycle %llu, expected %llu",
          static_cast<unsigned long long>(nodata.falls.empty() ? 0 : nodata.falls[0]),
          static_cast<unsigned long long>(data));
  for (const Sample &s : after)
    REQUIRE(((s.value & kStatusLos) != 0) == (s.cycle <= data), "STATUS 0x%08x in cycle %llu, first cycle with data %llu",
            s.value, static_cast<unsigned long long>(s.cycle), static_cast<unsigned long long>(data));
  t.wait_state(kStateTr, 16 * kTimeUnit, "after the outage");
  REQUIRE(t.read(reg::kSeqInfo) == want_seq, "SEQ_INFO 0x%08x after the outage", t.read(reg::kSeqInfo));
  info("one loss of signal for a run of %llu cycles, restart in cycle %llu, IRQ_STATUS.LOS from %llu, STATUS.LOS up "
       "to cycle %llu",
       static_cast<unsigned long long>(data - first), static_cast<unsigned long long>(declared + 1),
       static_cast<unsigned long long>(declared + 2), static_cast<unsigned long long>(data));
}

// TR_TO written below the time already spent in TR: the time-out in the first cycle with the new
// value, then every later visit to TR ends at TR_TO x U
void timeout_below_timer(const Options &opt) {
  const uint64_t seed = static_cast<uint64_t>(opt.num("seed", 1));
  const uint64_t budget = 40 * kTimeUnit + 4000;
  Traffic t(seed, traffic_config(seed, kQpsk, 14.0), budget);
  const ChannelOutput noise = noise_record(seed, budget);
  Bench &b = *t.bench;
  b.feed(&noise);
  LevelLog tr_en(b, "seq_tr_en");
  REQUIRE(tr_en.ok(), "no public wire seq_tr_en in sbr_top");
  IrqLog irq(b);
  b.on_sample = [&] {
    tr_en.sample();
    irq.sample();
  };
  b.reset(8);
  start_on_noise(t, t.read(reg::kLosCfg), kIrqAcqTimeout);
  REQUIRE(tr_en.rises.size() == 1 && tr_en.falls.empty(), "seq_tr_en rose %zu and fell %zu times before TR",
          tr_en.rises.size(), tr_en.falls.size());
  const uint64_t entry = tr_en.rises[0];
  const uint32_t restarts = t.read(reg::kSeqInfo) >> 16;

  // 3 to 6 units in TR when the write applies
  const uint64_t applies = entry + 3 * kTimeUnit + t.rng.below(3 * kTimeUnit + 1);
  t.run(entry + 2 * kTimeUnit - std::min(entry + 2 * kTimeUnit, b.cycle()));
  t.write_ok(reg::kIrqStatus, kIrqAll);
  t.run(4);
  REQUIRE(t.state() == kStateTr && !b.top()->irq, "state %s, irq %d before the write", reg::state_name(t.state()),
          b.top()->irq);
  irq.rises.clear();
  const uint64_t phase = seed % 3;
  const std::vector<Sample> status =
      exact_accesses(t, reg::kStatus, spaced(applies - 1 + phase, 3), reg::kSeqTo1, 1u << 16, applies - 1);
  info("TR entered in cycle %llu, TR_TO = 1 (%llu cycles) applies in cycle %llu with the timer at %llu",
       static_cast<unsigned long long>(entry), static_cast<unsigned long long>(kTimeUnit),
       static_cast<unsigned long long>(applies), static_cast<unsigned long long>(applies - entry));
  b.run(8);
  t.check();

  // the time-out in `applies`, the gap toward SETTLE from the next cycle
  REQUIRE(!tr_en.falls.empty(), "no time-out after TR_TO was written below the step timer");
  REQUIRE(tr_en.falls[0] == applies + 1, "seq_tr_en fell in cycle %llu, expected %llu",
          static_cast<unsigned long long>(tr_en.falls[0]), static_cast<unsigned long long>(applies + 1));
  REQUIRE(irq.rises.size() == 1 && irq.rises[0] == applies + 3,
          "irq for IRQ_STATUS.ACQ_TIMEOUT rose in cycle %llu, expected %llu",
          static_cast<unsigned long long>(irq.rises.empty() ? 0 : irq.rises[0]),
          static_cast<unsigned long long>(applies + 3));
  for (const Sample &s : status) {
    const uint32_t state = s.value & reg::kStatusStateMask;
    const uint32_t want = s.cycle >= applies + 1 ? kStateSettle : kStateTr;
    REQUIRE(state == want, "STATUS 0x%08x in cycle %llu, time-out in %llu", s.value,
            static_cast<unsigned long long>(s.cycle), static_cast<unsigned long long>(applies));
  }
  uint32_t seq = t.read(reg::kSeqInfo);
  uint32_t want_seq = (restarts + 1) << 16 | kStateSettle << 8 | kStateTr << 4 | kCauseTimeout;
  REQUIRE(seq == want_seq, "SEQ_INFO 0x%08x after the time-out, expected 0x%08x", seq, want_seq);
  const uint32_t irq_status = t.read(reg::kIrqStatus);
  REQUIRE((irq_status & (kIrqAcqTimeout | kIrqAcqRestart)) == (kIrqAcqTimeout | kIrqAcqRestart),
          "IRQ_STATUS 0x%04x after the time-out", irq_status);

  // 8 more units, and on to the end of a second visit where the dispersion load in CD takes longer
  // (P = 64): each later visit lasts TR_TO x U + 1 cycles
  t.run(8 * kTimeUnit);
  const uint64_t more = b.cycle();
  while (tr_en.falls.size() < 2 && b.cycle() - more < 32 * kTimeUnit) t.run(16);
  size_t visits = 0;
  for (size_t i = 1; i < tr_en.rises.size(); ++i) {
    if (i >= tr_en.falls.size()) break;
    const uint64_t length = tr_en.falls[i] - tr_en.rises[i];
    REQUIRE(length == kTimeUnit + 1, "visit %zu to TR lasted %llu cycles, expected %llu", i,
            static_cast<unsigned long long>(length), static_cast<unsigned long long>(kTimeUnit + 1));
    visits++;
  }
  REQUIRE(visits >= 1, "no visit to TR after the time-out ended within 40 units");
  seq = t.read(reg::kSeqInfo);
  // a restart shows in SEQ_INFO in the cycle in which seq_tr_en falls
  const uint64_t read_at = b.ar_edge + 1;
  const uint32_t timeouts =
      static_cast<uint32_t>(std::count_if(tr_en.falls.begin(), tr_en.falls.end(), [&](uint64_t c) { return c <= read_at; }));
  want_seq = (restarts + timeouts) << 16 | kStateSettle << 8 | kStateTr << 4 | kCauseTimeout;
  REQUIRE(seq == want_seq, "SEQ_INFO 0x%08x after %u time-outs, expected 0x%08x", seq, timeouts, want_seq);
  info("time-out in the first cycle with TR_TO = 1, then %zu visits of %llu cycles each", visits,
       static_cast<unsigned long long>(kTimeUnit + 1));
}

// A forced divergence in TRACK with CMA_TO = 1: the rollback clears eqa_sts_converged, and the
// restart from TRACK to CMA (cause 9) comes when the flag has been low for CMA_TO x U cycles
void unconverged_track(const Options &opt) {
  const uint64_t seed = static_cast<uint64_t>(opt.num("seed", 1));
  const int mu_bad = static_cast<int>(opt.num("mu_track", 0));
  const uint32_t cma_to = static_cast<uint32_t>(opt.num("cma_to", 1));
  const uint64_t budget = 3 * (1 << 19) / kP + 80 * kFrameCycles;
  Traffic t(seed, traffic_config(seed, kQpsk, opt.num("esn0", 16.0)), budget);
  Bench &b = *t.bench;
  t.account->max_frame_errors = 1 << 20;
  Probe converged(b.context(), "eqa_sts_converged");
  Probe gear(b.context(), "seq_eqa_track");
  LevelLog fs_en(b, "seq_fs_en");
  PulseLog eqa_init(b, "seq_eqa_init");
  PulseLog diverge(b, "eqa_evt_diverge");
  REQUIRE(converged.ok() && gear.ok() && fs_en.ok() && eqa_init.ok() && diverge.ok(),
          "no public wires eqa_sts_converged, seq_eqa_track, seq_fs_en, seq_eqa_init or eqa_evt_diverge in sbr_top");

  // the run of cycles with the flag low while the state is TRACK, from the cycle TRACK is read
  const uint64_t limit = static_cast<uint64_t>(cma_to) * kTimeUnit;
  bool watching = false;
  uint64_t low_run = 0, first_low = 0, run_start = 0, reached = 0, left = 0;
  b.on_sample = [&] {
    fs_en.sample();
    eqa_init.sample();
    diverge.sample();
    if (!watching || b.in_reset()) return;
    if (!fs_en.falls.empty() && fs_en.falls.back() == b.cycle()) {
      left = b.cycle();
      watching = false;
      return;
    }
    if (converged.value()) {
      low_run = 0;
      return;
    }
    if (++low_run == 1) {
      run_start = b.cycle();
      if (first_low == 0) first_low = b.cycle();
    }
    if (low_run == limit && reached == 0) reached = b.cycle();
  };
  b.reset(8);
  t.acquire(kQpsk);
  t.wait_state(reg::kStateTrack, (1 << 19) / kP, "acquisition");
  t.wait_frames(2, "frames after acquisition");
  const uint64_t shift_limit = b.cycle() + 16 * kFrameCycles;
  while (!gear.value()) {
    REQUIRE(b.cycle() < shift_limit, "no tracking step within 16 frames of TRACK");
    t.run(64);
  }
  t.wait_frames(8, "frames after the gear shift");
  REQUIRE(t.read(reg::kStatus) & kStatusEqaConv, "STATUS without EQA_CONV after 8 frames of tracking");

  // CMA_TO = 1, then the bad step for a frame
  const uint32_t seq_to2 = t.read(reg::kSeqTo2);
  const uint32_t seq_to4 = t.read(reg::kSeqTo4);
  t.write_ok(reg::kIrqStatus, kIrqAll);
  t.write_ok(reg::kSeqTo2, (seq_to2 & 0xffff0000u) | cma_to);
  const uint32_t restarts = t.read(reg::kSeqInfo) >> 16;
  const size_t falls_before = fs_en.falls.size();
  REQUIRE(t.state() == reg::kStateTrack && converged.value(), "TRACK with the flag high before the bad step");
  watching = true;
  const int mu_acq = reg::mu_acq_reset(kP);
  const uint16_t bad_frame = static_cast<uint16_t>(t.frame_number() + 3);
  expect_on_time(commit_and_wait(t, reg::shadow(0, kNtaps, mu_acq, mu_bad), bad_frame, "bad step"), bad_frame,
                 "bad step");
  t.account->pause();
  const uint64_t applied = b.cycle();
  while (watching) {
    REQUIRE(b.cycle() - applied < 64 * kFrameCycles, "TRACK not left within 64 frames of MU_TRACK = %d (flag low "
            "since cycle %llu)", mu_bad, static_cast<unsigned long long>(first_low));
    t.run(1);
  }

  // CMA_TO back before the CMA step can time out, and no tracking step until the good step is active
  t.write_ok(reg::kSeqTo2, seq_to2);
  t.write_ok(reg::kSeqTo4, (seq_to4 & 0xffffu) | 0xffff0000u);
  REQUIRE(b.cycle() < left + 4 + kTimeUnit * cma_to, "CMA_TO restored in cycle %llu, CMA entered in %llu",
          static_cast<unsigned long long>(b.cycle()), static_cast<unsigned long long>(left + 4));
  const uint32_t seq = t.read(reg::kSeqInfo);
  const uint32_t irq_status = t.read(reg::kIrqStatus);
  info("MU_TRACK %d applied by cycle %llu, %zu rollbacks from cycle %llu, flag low first in cycle %llu and from "
       "cycle %llu on, run of %llu reached in %llu, TRACK left in %llu, SEQ_INFO 0x%08x, IRQ_STATUS 0x%04x",
       mu_bad, static_cast<unsigned long long>(applied), diverge.cycles.size(),
       static_cast<unsigned long long>(diverge.cycles.empty() ? 0 : diverge.cycles.front()),
       static_cast<unsigned long long>(first_low), static_cast<unsigned long long>(run_start),
       static_cast<unsigned long long>(limit),
       static_cast<unsigned long long>(reached), static_cast<unsigned long long>(left), seq, irq_status);
  REQUIRE(fs_en.falls.size() == falls_before + 1, "seq_fs_en fell %zu times", fs_en.falls.size() - falls_before);
  REQUIRE((seq & 0xfff) == (kStateCma << 8 | reg::kStateTrack << 4 | kCauseUnconverged) && (seq >> 16) == restarts + 1,
          "SEQ_INFO 0x%08x, expected one restart from TRACK to CMA with cause 9", seq);
  REQUIRE(reached != 0 && left == reached + 1,
          "TRACK left in cycle %llu, the run of %llu cycles with the flag low was reached in %llu", 
          static_cast<unsigned long long>(left), static_cast<unsigned long long>(limit),
          static_cast<unsigned long long>(reached));
  bool entry_pulse = false;
  for (uint64_t c : eqa_init.cycles) entry_pulse |= c == left + kRestartGap;
  REQUIRE(entry_pulse, "no seq_eqa_init in cycle %llu, after the restart gap", 
          static_cast<unsigned long long>(left + kRestartGap));
  REQUIRE((irq_status & kIrqAcqRestart) && !(irq_status & kIrqAcqTimeout), "IRQ_STATUS 0x%04x after cause 9",
          irq_status);

  // Relock, the good step by a commit under the grid, then the tracking step again. CMA can
  // converge with a polarization skew, which FS answers with its time-out and a restart from CMA,
  // so time-outs are allowed on the way.
  t.wait_state(reg::kStateTrack, (1 << 20) / kP, "relock after cause 9");
  const uint32_t seq_relock = t.read(reg::kSeqInfo);
  const uint32_t relock_restarts = (seq_relock >> 16) - (seq >> 16);
  REQUIRE(seq_relock == seq || ((seq_relock & 0xf) == kCauseTimeout && relock_restarts <= 2),
          "SEQ_INFO 0x%08x after relock, 0x%08x after cause 9", seq_relock, seq);
  info("relock after %u time-outs, SEQ_INFO 0x%08x, IRQ_STATUS 0x%04x", relock_restarts, seq_relock,
       t.read(reg::kIrqStatus));
  const uint32_t good = reg::shadow(0, kNtaps, mu_acq, reg::kMuTrackReset);
  const uint16_t good_frame = static_cast<uint16_t>(t.frame_number() + 3);
  expect_on_time(commit_and_wait(t, good, good_frame, "good step"), good_frame, "good step");
  t.write_ok(reg::kSeqTo4, seq_to4);
  const uint64_t restored = b.cycle();
  while (!gear.value()) {
    REQUIRE(b.cycle() - restored < 16 * kFrameCycles, "no tracking step within 16 frames of the good step");
    t.run(64);
  }
  const uint64_t sink_frames = b.sink().frames();
  while (b.sink().frames() < sink_frames + 2) {
    REQUIRE(b.cycle() - restored < 48 * kFrameCycles, "no frame on the port after the good step");
    t.run(64);
  }
  t.account->resume();
  const uint32_t slips = read_slips(b);
  const uint64_t frames = t.account->frames();
  const uint64_t gaps = t.account->gaps();
  t.wait_frames(4, "frames after relock");
  REQUIRE(read_slips(b) == slips, "%u cycle slips after relock", read_slips(b) - slips);
  REQUIRE(t.account->gaps() <= gaps + 1 && t.account->frames() >= frames + 3, "%llu frames and %llu gaps after relock",
          static_cast<unsigned long long>(t.account->frames() - frames),
          static_cast<unsigned long long>(t.account->gaps() - gaps));
  const uint32_t seq_end = t.read(reg::kSeqInfo);
  REQUIRE(seq_end == seq_relock && t.state() == reg::kStateTrack && (t.read(reg::kStatus) & kStatusEqaConv),
          "SEQ_INFO 0x%08x, state %s after relock", seq_end, reg::state_name(t.state()));
  info("relocked with the good step, %llu frames in sequence, %llu bit errors in %llu bits",
       static_cast<unsigned long long>(t.account->frames() - frames),
       static_cast<unsigned long long>(t.account->bit_errors()), static_cast<unsigned long long>(t.account->bits()));
}

const std::map<std::string, std::function<void(const Options &)>> &tests() {
  static const std::map<std::string, std::function<void(const Options &)>> table = {
      {"reset_traffic", reset_traffic}, {"soft_reset", soft_reset},       {"mod_switch", modulation_switch},
      {"reset_pulse_dmap", reset_pulse_dmap},
      {"taps_step", taps_and_step},     {"cd_change", dispersion_change}, {"commit_corners", commit_corners},
      {"acquisition", acquisition},     {"relock", relock},               {"monitors", monitors},
      {"conv_kept_fs", convergence_kept},
      {"interrupts", interrupts},
      {"long_cycle_swap", long_cycle_swap},
      {"cd_sweep", dispersion_sweep},
      {"divergence", divergence},
      {"irq_sources", irq_sources},
      {"irq_pol_skew", irq_pol_skew},
      {"irq_slip", irq_slip},
      {"adc_drops", adc_drops},
      {"adc_drops_acq", adc_drops_acquisition},
      {"commit_long_outage", commit_long_outage},
      {"acq_stall", acquisition_stall},
      {"health", health},
      {"health_enable", health_enable},
      {"los_below_run", los_below_run},
      {"timeout_below_timer", timeout_below_timer},
      {"unconverged_track", unconverged_track},
  };
  return table;
}

}  // namespace

bool is_control_test(const std::string &test) { return tests().count(test) != 0; }

int run_control_test(const std::string &test, const std::string &name, int argc, char **argv) {
  g_argc = argc;
  g_argv = argv;
  const Options opt(argc, argv);
  try {
    tests().at(test)(opt);
  } catch (const Failure &f) {
    std::printf("FAIL %s (%s)\n", name.c_str(), f.what());
    return 1;
  }
  std::printf("PASS %s\n", name.c_str());
  return 0;
}

}  // namespace sbr
