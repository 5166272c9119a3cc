#include "tests_corner.h"

#include <cmath>
#include <complex>
#include <cstdint>
#include <cstdio>
#include <memory>
#include <string>
#include <vector>

#include "ber.h"
#include "bench.h"
#include "channel/channel.h"
#include "eqa.h"
#include "model_check.h"
#include "plusargs.h"
#include "probe.h"
#include "regs.h"
#include "verilated.h"

#include "build.h"

namespace sbr {
namespace {

constexpr uint32_t kIrqDiverge = 1u << 8;
constexpr uint32_t kIrqSing = 1u << 9;
constexpr uint32_t kIrqSlip = 1u << 10;
constexpr int kModeCma = 1;
constexpr int kCauseNotCured = 6;
constexpr uint32_t kStateCma = 4;

using Options = PlusArgs;

ChannelConfig corner_config(const Options &o, uint64_t seed, double esn0_db) {
  ChannelConfig cfg;
  cfg.seed = seed;
  cfg.mod = kQpsk;
  cfg.first_frame = static_cast<uint16_t>(0x2000 + seed * 53);
  cfg.start_position = static_cast<int>((seed * 2311) % kFrameLen);
  cfg.awgn_on = true;
  cfg.esn0_db = o.num("esn0", esn0_db);
  cfg.rms_codes = 32.0;
  return cfg;
}

// the parts of one run that both tests share: channel, bench, closed-loop model, BER meter
struct Run {
  explicit Run(const ChannelConfig &config, uint64_t cycles, int argc, char **argv)
      : cfg(config), stream(Channel(config).run((cycles + 200) * kP)), context(std::make_unique<VerilatedContext>()) {
    context->commandArgs(argc, argv);
    context->fatalOnError(false);
    bench = std::make_unique<Bench>(context.get(), kP, config.seed);
    bench->watchdog = cycles + 5000;
    chain = std::make_unique<ChainCheck>(*bench, kP, SBR_VARIANT);
    meter = std::make_unique<BerMeter>(stream.frames, 1);
    bus = std::make_unique<BusReader>(*bench, kP, kNtaps);
  }

  std::string failure() const {
    if (bench->failed()) return bench->failure();
    if (chain->failed()) return "LLR port differs from the model: " + chain->failure();
    return "";
  }

  uint32_t state() { return bench->read(reg::kStatus) & reg::kStatusStateMask; }

  ChannelConfig cfg;
  ChannelOutput stream;
  std::unique_ptr<VerilatedContext> context;
  std::unique_ptr<Bench> bench;
  std::unique_ptr<ChainCheck> chain;
  std::unique_ptr<BerMeter> meter;
  std::unique_ptr<BusReader> bus;
};

std::string fmt(const char *format, long long a = 0, long long b = 0, long long c = 0, long long d = 0) {
  char buf[240];
  std::snprintf(buf, sizeof buf, format, a, b, c, d);
  return buf;
}

// Y filters of a singularity set: h_yx[t] = -conj(h_xy[N-1-t]), h_yy[t] = conj(h_xx[N-1-t])
bool orthogonal_y(const sbr_model::TapSet &taps) {
  const int n = static_cast<int>(taps.size());
  for (int t = 0; t < n; ++t) {
    const auto &mirror = taps[n - 1 - t];
    if (taps[t][2].re != -mirror[1].re || taps[t][2].im != mirror[1].im) return false;
    if (taps[t][3].re != mirror[0].re || taps[t][3].im != -mirror[0].im) return false;
  }
  return true;
}

// campus: the rebuilt Y row is orthogonal to the X row over the signal band (|k| <= 76 of 256
// bins at two samples per symbol), as the cross term of the two rows against their powers in dB
double row_cross_db(const sbr_model::TapSet &taps) {
  const int n = static_cast<int>(taps.size());
  double cross = 0, norm = 0;
  for (int k = -76; k <= 76; ++k) {
    std::complex<double> h[4];
    for (int t = 0; t < n; ++t)
      for (int f = 0; f < 4; ++f)
        h[f] += std::complex<double>(static_cast<double>(taps[t][f].re), static_cast<double>(taps[t][f].im)) *
                std::polar(1.0, -2 * M_PI * k * t / 256.0);
    cross += std::norm(h[0] * std::conj(h[2]) + h[1] * std::conj(h[3]));
    norm += (std::norm(h[0]) + std::norm(h[1])) * (std::norm(h[2]) + std::norm(h[3]));
  }
  return 10 * std::log10(cross / norm + 1e-30);
}

bool same_x(const sbr_model::TapSet &a, const sbr_model::TapSet &b) {
  for (size_t t = 0; t < a.size(); ++t)
    for (int f = 0; f < 2; ++f)
      if (a[t][f].re != b[t][f].re || a[t][f].im != b[t][f].im) return false;
  return true;
}

// polarization singularity during CMA, from a fixed rotation of the channel or from one source
// sent on both inputs for the first symbols
std::string sing_test(const Options &o, int argc, char **argv) {
  const uint64_t seed = static_cast<uint64_t>(o.num("seed", 1));
  const uint64_t cycles = static_cast<uint64_t>(o.num("cycles", 60000));
  const uint64_t frames = static_cast<uint64_t>(o.num("frames", 4));
  ChannelConfig cfg = corner_config(o, seed, 14.0);
  cfg.jones_on = true;
  cfg.jones_angle = o.num("angle", 45.0) * M_PI / 180.0;
  cfg.jones_phase = o.num("phase", 0.0) * M_PI / 180.0;
  cfg.shared_from = static_cast<size_t>(o.num("shared_from", 0));
  cfg.shared_until = static_cast<size_t>(o.num("shared", 0));
  if (o.has("sop")) {
    cfg.sop_on = true;
    cfg.sop_rad_s = o.num("sop", 0);
  }
  Run run(cfg, cycles, argc, argv);
  Bench &b = *run.bench;
  BusReader &bus = *run.bus;

  // one source on both inputs from the entry to CMA for shared_cma cycles: the adc then reads
  // a record that differs only in the Y symbols sent, and the own record again after it
  const uint64_t shared_cma = static_cast<uint64_t>(o.num("shared_cma", 0));
  const uint64_t sing_within = static_cast<uint64_t>(o.num("sing_within", 0));
  ChannelOutput shared_stream;
  if (shared_cma) {
    ChannelConfig one_source = cfg;
    one_source.shared_from = 0;
    one_source.shared_until = SIZE_MAX;
    shared_stream = Channel(one_source).run((cycles + 200) * kP);
  }
  uint64_t cma_entry = 0, shared_end = 0;

  // every singularity: in CMA, the next cycle loads the x taps of its own cycle and the
  // orthogonal y filters, and irq rises two cycles after the first. In campus the load comes at
  // the end of the rebuild window, and a seq_eqa_init in the window replaces it.
  const int64_t load_delay = kCampus ? sbr_model::Eqa::kRebuildCycles + 1 : 1;
  std::string seen_failure;
  uint64_t pulses = 0, pulses_in_cma = 0, checked_sets = 0;
  uint64_t first_pulse = 0, irq_high_at = 0;
  int64_t check_at = -1;
  bool init_at_pulse = false;
  sbr_model::TapSet before;
  b.sink().on_frame = [&](const RxFrame &f) { run.meter->frame(f); };
  b.on_sample = [&] {
    run.chain->sample();
    if (b.in_reset() || !seen_failure.empty()) return;
    const uint64_t c = b.cycle();
    if (b.top()->irq && !irq_high_at) irq_high_at = c;
    if (!cma_entry && bus.number("seq_eqa_mode") == kModeCma) {
      cma_entry = c;
      if (shared_cma) b.feed(&shared_stream, b.sample_pos());
    }
    if (shared_cma && cma_entry && !shared_end && c == cma_entry + shared_cma) {
      shared_end = c;
      b.feed(&run.stream, b.sample_pos());
    }
    if (check_at >= 0 && static_cast<int64_t>(c) < check_at && bus.flag("seq_eqa_init")) init_at_pulse = true;
    if (check_at >= 0 && static_cast<int64_t>(c) < check_at && bus.flag("eqa_taps_load") && !init_at_pulse)
      seen_failure = fmt("tap load in cycle %lld of the rebuild window of cycle %lld", c - (check_at - load_delay),
                         check_at - load_delay);
    if (static_cast<int64_t>(c) == check_at) {
      const auto loaded = bus.taps();
      const int64_t event = c - load_delay;
      if (init_at_pulse)
        ;
      else if (!bus.flag("eqa_taps_load"))
        seen_failure = fmt("no tap load %lld cycles after the singularity of cycle %lld", load_delay, event);
      else if (!same_x(loaded, before))
        seen_failure = fmt("x filters changed by the singularity of cycle %lld", event);
      else if (!kCampus && !orthogonal_y(loaded))
        seen_failure = fmt("y filters loaded in cycle %lld are not orthogonal to the x filters", c);
      else if (kCampus && row_cross_db(loaded) > -20)
        seen_failure = fmt("y filters loaded in cycle %lld are not orthogonal to the x filters over the band", c);
      else
        ++checked_sets;
      check_at = -1;
    }
    if (!bus.flag("eqa_evt_sing")) return;
    if (!pulses) first_pulse = c;
    ++pulses;
    if (bus.number("seq_eqa_mode") == kModeCma) ++pulses_in_cma;
    before = bus.taps();
    init_at_pulse = bus.flag("seq_eqa_init");
    check_at = static_cast<int64_t>(c) + load_delay;
  };

  b.feed(&run.stream);
  b.reset(8);
  if (b.write(reg::kIrqEnable, kIrqSing) != reg::kRespOkay) return "IRQ_ENABLE write refused";
  if (b.write(reg::kCtrl, reg::kCtrlIrqEn | reg::kCtrlAcqStart) != reg::kRespOkay) return "CTRL write refused";
  const uint64_t start = b.cycle();

  uint32_t state = 99;
  bool cleared = false;
  uint64_t pulses_at_clear = 0;
  while (run.failure().empty() && seen_failure.empty() && b.cycle() - start < cycles) {
    b.run(256);
    const uint32_t now = run.state();
    if (now != state) {
      state = now;
      std::printf("INFO cycle %llu state %s, %llu singularities\n", static_cast<unsigned long long>(b.cycle() - start),
                  reg::state_name(state), static_cast<unsigned long long>(pulses));
    }

    // the status bit is cleared once, after lock
    if (!cleared && pulses && state == reg::kStateTrack) {
      const uint32_t status = b.read(reg::kIrqStatus);
      if (!(status & kIrqSing)) return fmt("IRQ_STATUS 0x%04llx after a singularity, SING clear", status);
      if (!b.top()->irq) return "irq low with IRQ_STATUS.SING set and enabled";
      pulses_at_clear = pulses;
      if (b.write(reg::kIrqStatus, kIrqSing) != reg::kRespOkay) return "IRQ_STATUS write refused";
      b.run(2);
      const uint32_t after = b.read(reg::kIrqStatus);
      if (pulses == pulses_at_clear && ((after & kIrqSing) || b.top()->irq))
        return fmt("IRQ_STATUS 0x%04llx and irq %lld after writing one to SING", after, b.top()->irq);
      cleared = true;
    }
    if ((cleared || !pulses) && state == reg::kStateTrack && run.chain->frames() >= frames) break;
  }
  std::printf("INFO %llu singularities (%llu in CMA, %llu tap sets checked), first at cycle %llu, irq from cycle %llu\n",
              static_cast<unsigned long long>(pulses), static_cast<unsigned long long>(pulses_in_cma),
              static_cast<unsigned long long>(checked_sets), static_cast<unsigned long long>(first_pulse),
              static_cast<unsigned long long>(irq_high_at));
  std::printf("INFO model chain: %llu beats and %llu frames equal\n",
              static_cast<unsigned long long>(run.chain->beats()), static_cast<unsigned long long>(run.chain->frames()));
  if (cma_entry)
    std::printf("INFO CMA entered at cycle %llu, first singularity %lld cycles after it\n",
                static_cast<unsigned long long>(cma_entry),
                pulses ? static_cast<long long>(first_pulse) - static_cast<long long>(cma_entry) : -1ll);
  if (shared_cma)
    std::printf("INFO adc inputs on one source from cycle %llu to cycle %llu\n",
                static_cast<unsigned long long>(cma_entry + 1), static_cast<unsigned long long>(shared_end));
  if (!run.failure().empty()) return run.failure();
  if (!seen_failure.empty()) return seen_failure;
  if (shared_cma && !shared_end) return "the inputs never left the shared source (CMA entry or its end not reached)";
  if (sing_within) {
    if (!cma_entry) return "no cycle with seq_eqa_mode at CMA";
    if (pulses && (first_pulse < cma_entry || first_pulse - cma_entry > sing_within))
      return fmt("first singularity %lld cycles after the entry to CMA in cycle %lld, limit %lld",
                 static_cast<long long>(first_pulse) - static_cast<long long>(cma_entry), cma_entry, sing_within);
  }

  const uint32_t count = b.read(reg::kCntEqa) >> 16;
  const int64_t wire_count = bus.number("eqa_sts_sing_count");
  if (!pulses) return "no singularity";
  if (run.chain->first_difference("eqa") >= 0)
    return fmt("tap loads differ from the model from datapath cycle %lld", run.chain->first_difference("eqa"));
  if (run.chain->model().eqa_sts_sing_count != static_cast<int>(pulses))
    return fmt("%lld singularities, the model counts %lld", pulses, run.chain->model().eqa_sts_sing_count);
  if (pulses_in_cma != pulses) return fmt("%lld of %lld singularities outside CMA", pulses - pulses_in_cma, pulses);
  if (count != pulses || wire_count != static_cast<int64_t>(pulses))
    return fmt("CNT_EQA.SING %lld, eqa_sts_sing_count %lld, %lld eqa_evt_sing pulses", count, wire_count, pulses);
  if (irq_high_at != first_pulse + 2) return fmt("irq rose in cycle %lld, singularity in cycle %lld", irq_high_at, first_pulse);
  if (!cleared) return fmt("TRACK not reached (state %lld)", state);
  if (run.chain->frames() < frames) return fmt("%lld of %lld frames by the end of the run", run.chain->frames(), frames);
  if (run.meter->unmatched() || run.meter->sequence_breaks()) return run.meter->note();
  std::printf("INFO BER %.3e over %llu bits\n", run.meter->ber(), static_cast<unsigned long long>(run.meter->bits()));
  return "";
}

// transmitted symbol index of position pos in frame k of the record
size_t symbol_at(const ChannelConfig &cfg, int frame, int pos) {
  return static_cast<size_t>(frame * kFrameLen - cfg.start_position + pos);
}

// quarter-turn steps on a pilot and just before one, and a single turned pilot
std::string slip_test(const Options &o, int argc, char **argv) {
  const uint64_t seed = static_cast<uint64_t>(o.num("seed", 1));
  const int slip_frame = static_cast<int>(o.num("slip_frame", 56));
  const int pilot_on = static_cast<int>(o.num("pilot_on", 40));
  const int pilot_before = static_cast<int>(o.num("pilot_before", 70));
  const int pilot_bad = static_cast<int>(o.num("pilot_bad", 30));
  ChannelConfig cfg = corner_config(o, seed, 16.0);
  const uint64_t cycles = static_cast<uint64_t>(o.num("cycles", (slip_frame + 6) * kFrameLen / kP + 2000));

  // frame F: x turned from pilot pilot_on, frame F + 1: y turned back from the symbol before
  // pilot pilot_before, frame F + 2: pilot pilot_bad alone turned on both polarizations, frame
  // F + 3: two pilots in a row turned, one short of the run that declares a slip
  struct Event {
    int frame;
    int pos;
    PhaseStep step;
  };
  const int pos_on = kTrainLen + kPilotSpacing * pilot_on;
  const int pos_before = kTrainLen + kPilotSpacing * pilot_before - 1;
  const int pos_bad = kTrainLen + kPilotSpacing * pilot_bad;
  const Event events[] = {
      {slip_frame, pos_on, {symbol_at(cfg, slip_frame, pos_on), 0, 1, 1}},
      {slip_frame + 1, pos_before, {symbol_at(cfg, slip_frame + 1, pos_before), 0, 3, 2}},
      {slip_frame + 2, pos_bad, {symbol_at(cfg, slip_frame + 2, pos_bad), 1, 1, 3}},
      {slip_frame + 3, pos_bad, {symbol_at(cfg, slip_frame + 3, pos_bad), 1, 1, 3}},
      {slip_frame + 3, pos_bad + kPilotSpacing, {symbol_at(cfg, slip_frame + 3, pos_bad + kPilotSpacing), 1, 1, 3}},
  };
  for (const auto &e : events) cfg.phase_steps.push_back(e.step);

  Run run(cfg, cycles, argc, argv);
  Bench &b = *run.bench;
  BusReader &bus = *run.bus;
  const uint16_t number0 = run.stream.frames.front().number;
  auto record_index = [&](uint16_t number) { return static_cast<int>(static_cast<uint16_t>(number - number0)); };

  // slips seen on the wires, and the count when each frame left the port
  uint64_t pulses = 0;
  std::vector<std::pair<int, uint64_t>> frame_pulses;
  b.on_sample = [&] {
    run.chain->sample();
    if (b.in_reset()) return;
    if (bus.flag("cpr_evt_slip")) ++pulses;
  };

  // data symbols in error per frame, in the polarization order with fewer errors
  struct FrameErrors {
    int index;
    std::vector<int> positions[2];
  };
  std::vector<FrameErrors> errors;
  b.sink().on_frame = [&](const RxFrame &f) {
    const size_t logged = run.meter->frame_log.size();
    run.meter->frame(f);
    if (run.meter->frame_log.size() == logged) return;
    const int index = record_index(run.meter->frame_log.back().first);
    frame_pulses.emplace_back(index, pulses);
    if (index < 0 || index >= static_cast<int>(run.stream.frames.size())) return;
    const Frame &tx = run.stream.frames[index];
    FrameErrors fe[2];
    size_t total[2] = {0, 0};
    for (int order = 0; order < 2; ++order) {
      fe[order].index = index;
      for (int pol = 0; pol < 2; ++pol) {
        const auto &bits = tx.data_bits[order ? 1 - pol : pol];
        const int bps = bits_per_symbol(tx.mod);
        for (int pos = 0; pos < kFrameLen; ++pos) {
          const int d = data_number(pos);
          if (d < 0 || static_cast<size_t>((d + 1) * bps) > f.llr[pol].size()) continue;
          bool wrong = false;
          for (int k = 0; k < bps; ++k) wrong |= (f.llr[pol][d * bps + k] < 0) != (bits[d * bps + k] != 0);
          if (wrong) fe[order].positions[pol].push_back(pos);
        }
        total[order] += fe[order].positions[pol].size();
      }
    }
    errors.push_back(fe[total[1] < total[0] ? 1 : 0]);
  };

  b.feed(&run.stream);
  b.reset(8);
  if (b.write(reg::kIrqEnable, kIrqSlip) != reg::kRespOkay) return "IRQ_ENABLE write refused";
  if (b.write(reg::kCtrl, reg::kCtrlIrqEn | reg::kCtrlAcqStart) != reg::kRespOkay) return "CTRL write refused";
  const uint64_t start = b.cycle();
  uint32_t state = 99;
  auto done = [&] { return !errors.empty() && errors.back().index >= slip_frame + 4; };
  while (run.failure().empty() && !done() && b.cycle() - start < cycles) {
    b.run(256);
    const uint32_t now = run.state();
    if (now != state) {
      state = now;
      std::printf("INFO cycle %llu state %s\n", static_cast<unsigned long long>(b.cycle() - start),
                  reg::state_name(state));
    }
  }
  const uint32_t irq_status = b.read(reg::kIrqStatus);
  const uint32_t count = b.read(reg::kCntCprFs) & 0xffff;
  std::printf("INFO %llu slips, CNT_CPR_FS.SLIP %u, IRQ_STATUS 0x%04x, model chain %llu frames equal\n",
              static_cast<unsigned long long>(pulses), count, irq_status,
              static_cast<unsigned long long>(run.chain->frames()));
  for (const auto &fp : frame_pulses)
    if (fp.first >= slip_frame - 1)
      std::printf("INFO frame %d left the port after %llu slips\n", fp.first, static_cast<unsigned long long>(fp.second));
  for (const auto &fe : errors)
    for (int pol = 0; pol < 2; ++pol)
      if (!fe.positions[pol].empty())
        std::printf("INFO frame %d pol %d: %zu data symbols wrong, positions %d to %d\n", fe.index, pol,
                    fe.positions[pol].size(), fe.positions[pol].front(), fe.positions[pol].back());
  if (!run.failure().empty()) return run.failure();
  if (!done()) return fmt("frame %lld not received by the end of the run (state %lld)", slip_frame + 4, state);

  // lock ahead of the first step, one slip per step and none for the single pilot
  bool before_seen = false;
  for (const auto &fp : frame_pulses) {
    before_seen |= fp.first == slip_frame - 1;
    const uint64_t expect = fp.first < slip_frame ? 0 : fp.first == slip_frame ? 1 : 2;
    if (fp.second != expect)
      return fmt("%lld slips when frame %lld left the port, expected %lld", fp.second, fp.first, expect);
  }
  if (!before_seen) return fmt("frame %lld, ahead of the first step, not received", slip_frame - 1);
  if (pulses != 2 || count != 2) return fmt("%lld cpr_evt_slip pulses and CNT_CPR_FS.SLIP %lld, expected 2", pulses, count);
  if (!(irq_status & kIrqSlip)) return "IRQ_STATUS.SLIP clear after the slips";
  if (run.chain->model().cpr_sts_slip_count != 2)
    return fmt("the model counts %lld slips", run.chain->model().cpr_sts_slip_count);
  if (run.chain->first_difference("cpr") >= 0)
    return fmt("carrier-phase output differs from the model from datapath cycle %lld", run.chain->first_difference("cpr"));

  // errors only in the window of the deciding pilot ahead of each step: that part is turned back
  // with the rest, so its data symbols are wrong in one unbroken run up to the step. When the
  // deciding pilot opens its window, the step symbol alone stays turned instead.
  for (const auto &fe : errors) {
    for (int pol = 0; pol < 2; ++pol) {
      const std::vector<int> &wrong = fe.positions[pol];
      const Event *step = nullptr;
      for (const auto &e : events)
        if (e.frame == fe.index && e.step.length == 0 && (e.step.pols >> pol & 1)) step = &e;
      if (!step) {
        if (!wrong.empty()) return fmt("frame %lld pol %lld: data symbol at position %lld wrong", fe.index, pol, wrong[0]);
        continue;
      }
      if (wrong.empty()) continue;
      if (wrong.size() == 1 && wrong[0] == step->pos && data_number(step->pos) >= 0) continue;
      std::vector<int> run_expected;
      for (int pos = wrong.front(); pos < step->pos; ++pos)
        if (data_number(pos) >= 0) run_expected.push_back(pos);
      if (wrong != run_expected || step->pos - wrong.front() > kPilotSpacing - 1)
        return fmt("frame %lld pol %lld: %lld wrong data symbols from position %lld, not one run up to the step",
                   fe.index, pol, static_cast<long long>(wrong.size()), wrong.front());
    }
  }
  return "";
}

// a polarization transient in TRACK with a divergence threshold above the tracking error power:
// the adaptation rolls back, and a second divergence inside the window restarts from CMA
std::string diverge_test(const Options &o, int argc, char **argv) {
  const uint64_t seed = static_cast<uint64_t>(o.num("seed", 1));
  const int jump_frame = static_cast<int>(o.num("jump_frame", 46));
  const uint32_t div_thresh = static_cast<uint32_t>(o.num("div_thresh", 4096));
  const uint32_t div_window = 16;
  const int frames_after = static_cast<int>(o.num("frames_after", 3));
  ChannelConfig cfg = corner_config(o, seed, 16.0);
  cfg.sop_jump_symbol = symbol_at(cfg, jump_frame, 2000);
  cfg.sop_jump_rad = o.num("jump_angle", 45.0) * M_PI / 180.0;
  const uint64_t cycles = static_cast<uint64_t>(o.num("cycles", 60000));
  Run run(cfg, cycles, argc, argv);
  Bench &b = *run.bench;
  BusReader &bus = *run.bus;
  const uint16_t number0 = run.stream.frames.front().number;

  std::vector<uint64_t> pulses;
  std::vector<int> frames_seen;
  uint64_t pulses_before_jump = 0;

  // frames sent after the transient until the grid is published again carry the disturbed link,
  // which the frame-sync document allows; every other frame must match a transmitted one
  bool jump_passed = false;
  bool withdrawn = false;
  bool republished = false;
  bool grid_was_valid = false;
  uint64_t transient_unmatched = 0;

  // every unit model on the design's own input bus as well, to name the unit that differs first
  ModelCheck units(b, kP, kNtaps, SBR_VARIANT == 0);
  b.on_sample = [&] {
    run.chain->sample();
    units.sample();
    if (!b.in_reset() && bus.flag("eqa_evt_diverge")) pulses.push_back(b.cycle());
    const bool grid_valid = !b.in_reset() && bus.flag("grid_valid");
    if (jump_passed && grid_was_valid && !grid_valid) withdrawn = true;
    if (withdrawn && !grid_was_valid && grid_valid) republished = true;
    grid_was_valid = grid_valid;
  };
  b.sink().on_frame = [&](const RxFrame &f) {
    const size_t logged = run.meter->frame_log.size();
    const uint64_t unmatched = run.meter->unmatched();
    run.meter->frame(f);
    if (run.meter->unmatched() != unmatched && jump_passed && !republished) ++transient_unmatched;
    if (run.meter->frame_log.size() == logged) return;
    const int index = static_cast<uint16_t>(run.meter->frame_log.back().first - number0);
    frames_seen.push_back(index);
    if (index == jump_frame - 1) {
      pulses_before_jump = pulses.size();
      jump_passed = true;
    }
  };

  b.feed(&run.stream);
  b.reset(8);
  if (b.write(reg::kEqaCfg, div_thresh | div_window << 16) != reg::kRespOkay) return "EQA_CFG write refused";
  if (b.write(reg::kIrqEnable, kIrqDiverge) != reg::kRespOkay) return "IRQ_ENABLE write refused";
  if (b.write(reg::kCtrl, reg::kCtrlIrqEn | reg::kCtrlAcqStart) != reg::kRespOkay) return "CTRL write refused";
  const uint64_t start = b.cycle();
  uint32_t state = 99;
  auto after = [&] {
    int n = 0;
    for (int f : frames_seen) n += f > jump_frame;
    return n;
  };
  while (run.failure().empty() && after() < frames_after && b.cycle() - start < cycles) {
    b.run(256);
    const uint32_t now = run.state();
    if (now != state) {
      state = now;
      std::printf("INFO cycle %llu state %s, %zu rollbacks\n", static_cast<unsigned long long>(b.cycle() - start),
                  reg::state_name(state), pulses.size());
    }
  }
  const uint32_t irq_status = b.read(reg::kIrqStatus);
  const uint32_t seq_info = b.read(reg::kSeqInfo);
  const uint32_t count = b.read(reg::kCntEqa) & 0xffff;
  std::printf("INFO %zu rollbacks, CNT_EQA.ROLLBACK %u, IRQ_STATUS 0x%04x, SEQ_INFO 0x%08x, model chain %llu frames "
              "equal\n",
              pulses.size(), count, irq_status, seq_info, static_cast<unsigned long long>(run.chain->frames()));
  for (size_t k = 0; k < pulses.size(); ++k)
    std::printf("INFO rollback at cycle %llu\n", static_cast<unsigned long long>(pulses[k]));
  for (const auto &u : units.units())
    std::printf("INFO unit %s: %llu beats, %s\n", u.name.c_str(), static_cast<unsigned long long>(u.beats),
                u.failure.empty() ? "equal" : u.failure.c_str());
  for (const auto &u : units.units())
    if (!u.failure.empty()) return "unit " + u.name + " differs from its model: " + u.failure;
  if (!run.failure().empty()) return run.failure();

  bool before_seen = false;
  for (int f : frames_seen) before_seen |= f == jump_frame - 1;
  if (!before_seen) return fmt("frame %lld, ahead of the transient, not received", jump_frame - 1);
  if (pulses_before_jump) return fmt("%lld rollbacks ahead of the transient", pulses_before_jump);
  if (pulses.empty()) return "no rollback";
  if (count != pulses.size() || run.chain->model().eqa_sts_rollback_count != static_cast<int>(pulses.size()))
    return fmt("CNT_EQA.ROLLBACK %lld, the model %lld, %lld eqa_evt_diverge pulses", count,
               run.chain->model().eqa_sts_rollback_count, static_cast<long long>(pulses.size()));
  if (run.chain->first_difference("eqa") >= 0)
    return fmt("tap loads differ from the model from datapath cycle %lld", run.chain->first_difference("eqa"));
  if (!(irq_status & kIrqDiverge) || !b.top()->irq) return fmt("IRQ_STATUS 0x%04llx and irq %lld after a rollback", irq_status, b.top()->irq);
  if ((seq_info & 0xf) == kCauseNotCured && (seq_info >> 8 & 0xf) != kStateCma)
    return fmt("SEQ_INFO 0x%08llx, cause 6 must restart from CMA", seq_info);
  if (after() < frames_after) return fmt("%lld frames after the transient by the end of the run", after());
  std::printf("INFO %llu unmatched frames between the transient and the relock\n",
              static_cast<unsigned long long>(transient_unmatched));
  if (!withdrawn) return "no grid withdrawal after the transient";
  if (run.meter->unmatched() != transient_unmatched)
    return fmt("%lld unmatched frames outside the transient: ", static_cast<long long>(run.meter->unmatched() - transient_unmatched)) +
           run.meter->note();
  return "";
}

}  // namespace

bool is_corner_test(const std::string &test) { return test == "sing" || test == "slip" || test == "diverge"; }

int run_corner_test(const std::string &test, const std::string &name, int argc, char **argv) {
  const Options o(argc, argv);
  const std::string err = test == "sing"    ? sing_test(o, argc, argv)
                          : test == "slip" ? slip_test(o, argc, argv)
                                           : diverge_test(o, argc, argv);
  if (err.empty())
    std::printf("PASS %s\n", name.c_str());
  else
    std::printf("FAIL %s (%s)\n", name.c_str(), err.c_str());
  return err.empty() ? 0 : 1;
}

}  // namespace sbr
