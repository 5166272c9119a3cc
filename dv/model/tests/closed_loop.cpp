#include <cstdio>
#include <cstdlib>
#include <string>

#include "channel/channel.h"
#include "ctl.h"
#include "loop_wires.h"
#include "sbr_model.h"

// The receiver model and the control unit model in a closed loop on a harness channel, as
// dispersion_test drives the campus build: CD_TARGET, then ACQ_START. Prints the state changes
// with the error power and the frequency word, singularities, kicks, tap shifts and skews, and the
// cycle in which TRACK is entered. JONES_T, JONES_A and JONES_B set the fixed matrix of the harness
// options +jones_t, +jones_a and +jones_b, and the two phases those of +timing_phase and
// +carrier_phase.
// usage: closed_loop VARIANT CD_PS_NM SEED [DGD_PS] [CYCLES] [QUIET] [P] [MOD ESN0_DB RMS_CODES ROTATION]
//        [JONES_T JONES_A JONES_B [TIMING_PHASE CARRIER_PHASE]]

using namespace sbr;
using namespace sbr_model;

int main(int argc, char **argv) {
  if (argc < 4) {
    std::fprintf(stderr,
                 "usage: %s VARIANT CD_PS_NM SEED [DGD_PS] [CYCLES] [QUIET] [P] [MOD ESN0_DB RMS_CODES ROTATION] "
                 "[JONES_T JONES_A JONES_B [TIMING_PHASE CARRIER_PHASE]]\n",
                 argv[0]);
    return 2;
  }
  const int variant = std::atoi(argv[1]);
  const double cd = std::atof(argv[2]);
  const uint64_t seed = static_cast<uint64_t>(std::atoll(argv[3]));
  const double dgd = argc > 4 ? std::atof(argv[4]) : 81.4;
  const long cycles = argc > 5 ? std::atol(argv[5]) : 40000;
  const bool quiet = argc > 6 && std::atoi(argv[6]) != 0;
  const int p = argc > 7 ? std::atoi(argv[7]) : 8;
  const bool qam = argc > 8 && std::atoi(argv[8]) != 0;
  const double esn0 = argc > 9 ? std::atof(argv[9]) : 12.0;
  const double rms = argc > 10 ? std::atof(argv[10]) : 32.0;
  const bool rotation = argc > 11 && std::atoi(argv[11]) != 0;
  const bool jones = argc > 14;
  if (p < 8 || p > 64 || (p & (p - 1)) != 0) {
    std::fprintf(stderr, "P must be 8, 16, 32 or 64\n");
    return 2;
  }

  // the channel of dispersion_test; a longer run repeats the four-frame record and continues it
  ChannelConfig cfg;
  cfg.seed = seed;
  cfg.mod = qam ? kQam16 : kQpsk;
  cfg.first_frame = static_cast<uint16_t>(0x2000 + seed * 53);
  cfg.start_position = static_cast<int>((seed * 1237) % 4096);
  cfg.awgn_on = true;
  cfg.esn0_db = esn0;
  cfg.rms_codes = rms;
  cfg.unitary_on = rotation;
  if (jones) {
    cfg.jones_on = true;
    cfg.jones_angle = std::atof(argv[12]);
    cfg.jones_diagonal = std::atof(argv[13]);
    cfg.jones_phase = std::atof(argv[14]);
  }
  if (argc > 16) {
    cfg.timing_phase = std::atof(argv[15]);
    cfg.carrier_phase = std::atof(argv[16]);
  }
  cfg.cd_on = cd != 0;
  cfg.cd_ps_nm = cd;
  if (dgd > 0) {
    cfg.dgd_on = true;
    cfg.dgd_ps = dgd;
    cfg.unitary_on = true;
  }
  const long record = (1 << 18) / p + 2000 + 7 * 4096 / p + 2000 + 200;
  Channel channel(cfg);
  const auto stream =
      channel.run_extended(static_cast<size_t>(record) * p, static_cast<size_t>(std::max(record, cycles + 1)) * p);

  Receiver rx(p, variant);
  CtlUnit ctl(p, variant);
  ctl.reset();
  CtlIn in;
  // CD_TARGET, then ACQ_START, or for 16QAM SHADOW and an immediate commit
  const uint32_t mu = static_cast<uint32_t>(p >= 64 ? 9 : p >= 32 ? 8 : p >= 16 ? 7 : 6);
  const uint32_t ntaps = variant ? 31u : 15u;
  uint32_t writes[3][2] = {{0x020, static_cast<uint32_t>(static_cast<int>(cd)) & 0xffffu}, {0x008, 2}, {0, 0}};
  int count = 2;
  if (qam) {
    writes[1][0] = 0x080;
    writes[1][1] = 1u | ntaps << 8 | mu << 16 | 10u << 20;
    writes[2][0] = 0x084;
    writes[2][1] = 1u << 16;
    count = 3;
  }
  int write = 0, phase = 0;
  int state = -1, skew = 0;
  long kicks = 0;
  double cpr_mhz = 0.0;
  bool cpr_seen = false;
  long track = -1, sof = -1;
  size_t pos = 0;
  std::array<std::vector<int>, 4> adc;
  for (auto &lane : adc) lane.resize(2 * p);

  for (long c = 0; c < cycles && (track < 0 || sof < 0); ++c) {
    // register writes, one at a time
    in.awvalid = in.wvalid = false;
    in.bready = true;
    if (write < count && phase == 0 && ctl.out().awready) {
      in.awaddr = writes[write][0];
      in.wdata = writes[write][1];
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

    if (ctl.state() != state) {
      state = ctl.state();
      const int word = static_cast<int>(sext(static_cast<uint32_t>(u.foe_sts_freq) & 0xffffffu, 24));
      if (!quiet)
        std::printf("cycle %ld state %d, error power %d, frequency word %d (%.1f MHz)\n", c, state,
                    u.eqa_sts_err_power, word, word * 30.72e3 / 16777216.0);
      if (state == CtlUnit::kCpr && !cpr_seen) {
        cpr_seen = true;
        cpr_mhz = word * 30.72e3 / 16777216.0;
      }
    }
    if (rx.eqa_kicks() != kicks) {
      kicks = rx.eqa_kicks();
      if (!quiet) std::printf("cycle %ld kick\n", c);
    }
    if (!quiet && u.eqa_evt_sing) std::printf("cycle %ld singularity\n", c);
    if (!quiet && u.eqa_align_ack)
      std::printf("cycle %ld tap shift, skew code %d\n", c, static_cast<int>(sext(u.fs_align_skew, 4)));
    if (u.fs_sts_pol_skew != skew) {
      skew = u.fs_sts_pol_skew;
      if (!quiet) std::printf("cycle %ld skew %d\n", c, static_cast<int>(sext(skew, 12)));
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
    if (state == CtlUnit::kTrack && track < 0) track = c;
    if (u.m_axis.valid && (u.m_axis.tuser & 1) && sof < 0) sof = c;
  }
  std::printf("variant %d cd %.0f seed %llu, kicks %ld, %.1f MHz at CPR entry: TRACK %s%ld, first frame %s%ld\n",
              variant, cd, static_cast<unsigned long long>(seed), kicks, cpr_mhz,
              track < 0 ? "not reached by cycle " : "at cycle ", track < 0 ? cycles : track,
              sof < 0 ? "not by cycle " : "at cycle ", sof < 0 ? cycles : sof);
  return 0;
}
