#include <cstdio>
#include <cstdlib>
#include <string>
#include <vector>

#include "ber.h"
#include "channel/channel.h"
#include "ctl.h"
#include "llr_sink.h"
#include "loop_wires.h"
#include "sbr_model.h"

// The receiver and control models in a closed loop on the channel of the harness AWGN tests
// (top_awgn_qpsk, top_awgn_16qam), driven as those tests drive the design, for a range of seeds.
// Prints the BER and penalty of each run over FRAMES frames after the first, then the pooled BER
// of each frame position and of all runs.
// usage: awgn_frames FIRST LAST MOD ESN0_DB [FRAMES] [P] [VARIANT] [FE_CFG]

using namespace sbr;
using namespace sbr_model;

namespace {

struct Run {
  long track = -1;
  std::vector<uint64_t> errors;
  std::vector<uint64_t> bits;
};

Run run_seed(uint64_t seed, Modulation mod, double esn0, int frames, int p, int variant, long fe_cfg) {
  ChannelConfig cfg;
  cfg.seed = seed;
  cfg.mod = mod;
  cfg.first_frame = static_cast<uint16_t>(0x1000 + seed * 77);
  cfg.start_position = static_cast<int>((seed * 1237) % sbr::kFrameLen);
  cfg.awgn_on = true;
  cfg.esn0_db = esn0;
  cfg.rms_codes = 32.0;
  const long acq_cycles = ((1 << 18) + 16000) / p;
  const long total = acq_cycles + static_cast<long>(frames + 3) * sbr::kFrameLen / p + 2000;
  Channel channel(cfg);
  const auto stream = channel.run(static_cast<size_t>(total + 200) * p);

  Run run;
  BerMeter meter(stream.frames, 1);
  LlrSink sink(p);
  sink.on_frame = [&](const RxFrame &f) {
    const uint64_t errors = meter.errors(), bits = meter.bits();
    meter.frame(f);
    if (meter.bits() != bits) {
      run.errors.push_back(meter.errors() - errors);
      run.bits.push_back(meter.bits() - bits);
    }
  };

  // FE_CFG if given, then ACQ_START, or for 16QAM SHADOW and an immediate commit
  std::vector<std::pair<uint32_t, uint32_t>> writes;
  if (fe_cfg >= 0) writes.emplace_back(0x018, static_cast<uint32_t>(fe_cfg));
  if (mod == kQpsk) {
    writes.emplace_back(0x008, 2);
  } else {
    const uint32_t mu = static_cast<uint32_t>(p >= 64 ? 9 : p >= 32 ? 8 : p >= 16 ? 7 : 6);
    writes.emplace_back(0x080, 1u | (variant ? 31u : 15u) << 8 | mu << 16 | 10u << 20);
    writes.emplace_back(0x084, 1u << 16);
  }

  Receiver rx(p, variant);
  CtlUnit ctl(p, variant);
  ctl.reset();
  CtlIn in;
  size_t write = 0;
  int phase = 0;
  size_t pos = 0;
  std::array<std::vector<int>, 4> adc;
  for (auto &lane : adc) lane.resize(2 * p);
  for (long c = 0; c < total && static_cast<int>(meter.frames_measured()) < frames; ++c) {
    in.awvalid = in.wvalid = false;
    in.bready = true;
    if (write < writes.size() && phase == 0 && ctl.out().awready) {
      in.awaddr = writes[write].first;
      in.wdata = writes[write].second;
      in.wstrb = 0xf;
      in.awvalid = in.wvalid = true;
      phase = 1;
    }
    ctl.present(in);
    wire_controls(ctl.out(), rx.ctl);
    for (int l = 0; l < 4; ++l)
      for (int i = 0; i < 2 * p; ++i) adc[l][i] = stream.lanes[l][pos + i];
    pos += 2 * p;
    rx.step(adc, true);
    const Outputs &u = rx.out();
    wire_status(u, in);
    if (ctl.state() == CtlUnit::kTrack && run.track < 0) run.track = c;
    if (u.m_axis.valid) {
      const auto words = Receiver::pack_tdata(u.m_axis, p);
      sink.beat(words.data(), u.m_axis.last, static_cast<uint32_t>(u.m_axis.tuser), static_cast<uint64_t>(c));
    }
    ctl.clock(in);

    if (phase == 1) {
      phase = 2;
    } else if (phase == 2 && ctl.out().bvalid) {
      phase = 3;
    } else if (phase == 3) {
      ++write;
      phase = 0;
    }
  }
  if (!sink.error().empty()) std::printf("seed %llu: %s\n", static_cast<unsigned long long>(seed), sink.error().c_str());
  if (meter.unmatched() || meter.sequence_breaks())
    std::printf("seed %llu: %s\n", static_cast<unsigned long long>(seed), meter.note().c_str());
  return run;
}

}  // namespace

int main(int argc, char **argv) {
  if (argc < 5) {
    std::fprintf(stderr, "usage: %s FIRST LAST MOD ESN0_DB [FRAMES] [P] [VARIANT] [FE_CFG]\n", argv[0]);
    return 2;
  }
  const uint64_t first = static_cast<uint64_t>(std::atoll(argv[1]));
  const uint64_t last = static_cast<uint64_t>(std::atoll(argv[2]));
  const Modulation mod = std::atoi(argv[3]) ? kQam16 : kQpsk;
  const double esn0 = std::atof(argv[4]);
  const int frames = argc > 5 ? std::atoi(argv[5]) : 16;
  const int p = argc > 6 ? std::atoi(argv[6]) : 8;
  const int variant = argc > 7 ? std::atoi(argv[7]) : 0;
  const long fe_cfg = argc > 8 ? std::strtol(argv[8], nullptr, 0) : -1;
  if (p < 8 || p > 64 || (p & (p - 1)) != 0) {
    std::fprintf(stderr, "P must be 8, 16, 32 or 64\n");
    return 2;
  }

  std::vector<uint64_t> frame_errors(frames, 0), frame_bits(frames, 0);
  uint64_t errors = 0, bits = 0;
  int short_runs = 0;
  for (uint64_t seed = first; seed <= last; ++seed) {
    const Run run = run_seed(seed, mod, esn0, frames, p, variant, fe_cfg);
    uint64_t e = 0, n = 0;
    for (size_t k = 0; k < run.bits.size(); ++k) {
      e += run.errors[k];
      n += run.bits[k];
      frame_errors[k] += run.errors[k];
      frame_bits[k] += run.bits[k];
    }
    errors += e;
    bits += n;
    if (static_cast<int>(run.bits.size()) < frames) ++short_runs;
    const double ber = n ? static_cast<double>(e) / static_cast<double>(n) : 1.0;
    std::printf("seed %llu: TRACK at cycle %ld, %zu frames, BER %.4e, penalty %.3f dB\n",
                static_cast<unsigned long long>(seed), run.track, run.bits.size(), ber,
                esn0 - theory_esn0_db(mod, ber));
  }
  for (int k = 0; k < frames; ++k) {
    if (!frame_bits[k]) continue;
    const double ber = static_cast<double>(frame_errors[k]) / static_cast<double>(frame_bits[k]);
    std::printf("frame %d: BER %.4e, penalty %.3f dB\n", k + 1, ber, esn0 - theory_esn0_db(mod, ber));
  }
  const double ber = bits ? static_cast<double>(errors) / static_cast<double>(bits) : 1.0;
  std::printf("pooled over seeds %llu to %llu: BER %.4e, penalty %.3f dB, %d runs short of %d frames\n",
              static_cast<unsigned long long>(first), static_cast<unsigned long long>(last), ber,
              esn0 - theory_esn0_db(mod, ber), short_runs, frames);
  return short_runs ? 1 : 0;
}
