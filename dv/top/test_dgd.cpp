#include <cstdio>
#include <cstdlib>
#include <map>
#include <memory>
#include <string>

#include "ber.h"
#include "bench.h"
#include "channel/channel.h"
#include "model_check.h"
#include "probe.h"
#include "regs.h"
#include "verilated.h"

#include "build.h"

namespace sbr {

namespace {

double arg(int argc, char **argv, const std::string &key, double fallback) {
  const std::string prefix = "+" + key + "=";
  for (int i = 1; i < argc; ++i)
    if (std::string(argv[i]).rfind(prefix, 0) == 0) return std::atof(argv[i] + prefix.size());
  return fallback;
}

// a link with differential group delay: the grid must come up, aligning the equalizer outputs
// when they settle on different symbol delays, and frames must arrive in sequence
std::string dgd_run(int argc, char **argv) {
  const uint64_t seed = static_cast<uint64_t>(arg(argc, argv, "seed", 1));
  const double dgd_ps = arg(argc, argv, "dgd_ps", 40.0);
  const double esn0 = arg(argc, argv, "esn0", 12.0);
  const int frames = static_cast<int>(arg(argc, argv, "frames", 12));
  // a sanity bound, theory gives 3.4e-5 for QPSK at 12 dB
  const double max_ber = arg(argc, argv, "max_ber", 1e-3);
  const uint64_t acq_cycles = (uint64_t{1} << 18) / kP + 2000;
  const uint64_t total = acq_cycles + static_cast<uint64_t>(frames + 3) * kFrameLen / kP + 2000;

  auto context = std::make_unique<VerilatedContext>();
  context->commandArgs(argc, argv);
  context->fatalOnError(false);
  Bench b(context.get(), kP, seed);
  b.watchdog = total + 5000;

  ChannelConfig cfg;
  cfg.seed = seed;
  cfg.mod = kQpsk;
  cfg.first_frame = static_cast<uint16_t>(0x2000 + seed * 31);
  cfg.start_position = static_cast<int>((seed * 2711) % kFrameLen);
  cfg.dgd_on = true;
  cfg.dgd_ps = dgd_ps;
  cfg.unitary_on = true;
  cfg.awgn_on = true;
  cfg.esn0_db = esn0;
  cfg.rms_codes = 32.0;
  Channel ch(cfg);
  const auto stream = ch.run((total + 200) * kP);
  BerMeter meter(stream.frames, 1);
  b.sink().on_frame = [&](const RxFrame &f) { meter.frame(f); };

  // skews seen by frame sync and shifts made by the adaptation unit
  Probe ack(context.get(), "eqa_align_ack");
  Probe skew(context.get(), "fs_sts_pol_skew");
  if (!ack.ok() || !skew.ok()) return "no public alignment wires in sbr_top";
  int shifts = 0;
  int64_t last_skew = 0;
  bool skew_seen = false;

  // +chain=1 runs the closed-loop model on the design's ADC samples and compares every LLR beat
  std::unique_ptr<ChainCheck> chain;
  if (arg(argc, argv, "chain", 0) != 0) chain = std::make_unique<ChainCheck>(b, kP, kCampus ? 1 : 0);
  b.on_sample = [&] {
    if (chain) chain->sample();
    if (b.in_reset()) return;
    const int64_t s = skew.field(0, 12);
    skew_seen = skew_seen || s != 0;
    if (s != last_skew && s != 0)
      std::printf("INFO cycle %llu skew %lld\n", static_cast<unsigned long long>(b.cycle()),
                  static_cast<long long>(s));
    last_skew = s;
    if (ack.value()) {
      ++shifts;
      std::printf("INFO cycle %llu taps shifted\n", static_cast<unsigned long long>(b.cycle()));
    }
  };

  b.feed(&stream);
  b.reset(8);
  if (b.write(reg::kCtrl, reg::kCtrlAcqStart) != reg::kRespOkay) return "CTRL write refused";
  const uint64_t start = b.cycle();
  std::printf("INFO dgd %.1f ps (%.2f symbols), es/n0 %.1f dB\n", dgd_ps, dgd_ps * 30.72e-3, esn0);

  uint32_t state = 99;
  while (!b.failed() && static_cast<int>(meter.frames_measured()) < frames) {
    b.run(256);
    const uint32_t status = b.read(reg::kStatus);
    if ((status & reg::kStatusStateMask) != state) {
      state = status & reg::kStatusStateMask;
      std::printf("INFO cycle %llu state %s\n", static_cast<unsigned long long>(b.cycle() - start),
                  reg::state_name(state));
    }
    if (b.sink().frames() == 0 && b.cycle() - start > acq_cycles) {
      std::string model;
      if (chain && chain->failed()) {
        model = ", model chain: " + chain->failure();
      } else if (chain) {
        const int64_t tr_cycle = chain->first_difference("tr");
        model = tr_cycle < 0 ? ", timing output equal to the model"
                             : ", timing output differs from the model from datapath cycle " + std::to_string(tr_cycle);
        model += chain->model().tr_sts_lock ? ", model timing locked" : ", model timing unlocked";
      }
      char buf[128];
      std::snprintf(buf, sizeof buf, "no LLR frame within 2^18 symbols (state %s, %d shifts, skew %lld",
                    reg::state_name(state), shifts, static_cast<long long>(last_skew));
      return buf + model + ")";
    }
    if (b.cycle() - start > total) break;
  }
  if (chain)
    std::printf("INFO model chain: %llu beats and %llu frames equal%s%s\n", static_cast<unsigned long long>(chain->beats()),
                static_cast<unsigned long long>(chain->frames()), chain->failed() ? ", " : "", chain->failure().c_str());
  if (b.failed()) return b.failure();
  if (chain && chain->failed()) return "model chain: " + chain->failure();
  const bool skew_irq = (b.read(reg::kIrqStatus) >> 13 & 1) != 0;
  if (skew_irq != skew_seen)
    return skew_seen ? "IRQ_STATUS.POL_SKEW clear after a skew" : "IRQ_STATUS.POL_SKEW set without a skew";
  if (meter.unmatched() || meter.sequence_breaks()) return meter.note();
  if (static_cast<int>(meter.frames_measured()) < frames)
    return "only " + std::to_string(meter.frames_measured()) + " frames measured";
  if (chain && chain->frames() < static_cast<uint64_t>(frames))
    return "model chain compared " + std::to_string(chain->frames()) + " of " + std::to_string(frames) + " frames";
  std::printf("INFO first frame at %.0f symbols, %d shifts, BER %.3e over %llu bits\n",
              static_cast<double>(b.sink().first_sof_cycle() - start) * kP, shifts, meter.ber(),
              static_cast<unsigned long long>(meter.bits()));
  if (meter.ber() > max_ber) {
    char buf[128];
    std::snprintf(buf, sizeof buf, "BER %.3e above %.1e", meter.ber(), max_ber);
    return buf;
  }
  return "";
}

}  // namespace

int dgd_test(int argc, char **argv, const std::string &name) {
  const std::string err = dgd_run(argc, argv);
  if (err.empty())
    std::printf("PASS %s\n", name.c_str());
  else
    std::printf("FAIL %s (%s)\n", name.c_str(), err.c_str());
  return err.empty() ? 0 : 1;
}

}  // namespace sbr
