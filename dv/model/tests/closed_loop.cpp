#include <cmath>
#include <complex>
#include <cstdio>
#include <cstdlib>
#include <sstream>
#include <string>

#include "channel/channel.h"
#include "ctl.h"
#include "eqa.h"
#include "loop_wires.h"
#include "sbr_model.h"

// The receiver model and the control unit model in a closed loop on a harness channel, as
// dispersion_test drives the campus build: CD_TARGET, then ACQ_START. Prints the state changes
// with the error power and the frequency word, singularities, kicks, tap shifts and skews, and the
// cycle in which TRACK is entered. QUIET 2 adds every separation verdict (K / T, the fourth moment
// of each output over its squared power, 2 K / (Kx + Ky), r / T and the flags), every judged error power
// period and every change of the level shift. ROTATION 1 puts the random Jones matrix of the
// seed ahead of the receiver, and 2 gives the channel of the harness acquisition test with
// +random_static=1 (frame alignment, drawn timing and carrier phases and record of that test).
// JONES_T, JONES_A and JONES_B set the fixed matrix of the harness options +jones_t, +jones_a and
// +jones_b, or one argument of eight comma-separated numbers gives the whole matrix (real and
// imaginary parts, row by row, as the harness prints it), and the two phases are those of
// +timing_phase and +carrier_phase.
// usage: closed_loop VARIANT CD_PS_NM SEED [DGD_PS] [CYCLES] [QUIET] [P] [MOD ESN0_DB RMS_CODES ROTATION]
//        [JONES_T JONES_A JONES_B | MATRIX [TIMING_PHASE CARRIER_PHASE]]

using namespace sbr;
using namespace sbr_model;

int main(int argc, char **argv) {
  if (argc < 4) {
    std::fprintf(stderr,
                 "usage: %s VARIANT CD_PS_NM SEED [DGD_PS] [CYCLES] [QUIET] [P] [MOD ESN0_DB RMS_CODES ROTATION] "
                 "[JONES_T JONES_A JONES_B | MATRIX [TIMING_PHASE CARRIER_PHASE]]\n",
                 argv[0]);
    return 2;
  }
  const int variant = std::atoi(argv[1]);
  const double cd = std::atof(argv[2]);
  const uint64_t seed = static_cast<uint64_t>(std::atoll(argv[3]));
  const double dgd = argc > 4 ? std::atof(argv[4]) : 81.4;
  const long cycles = argc > 5 ? std::atol(argv[5]) : 40000;
  const int verbosity = argc > 6 ? std::atoi(argv[6]) : 0;
  const bool quiet = verbosity == 1;
  const bool trace = verbosity == 2;
  const int p = argc > 7 ? std::atoi(argv[7]) : 8;
  const bool qam = argc > 8 && std::atoi(argv[8]) != 0;
  const double esn0 = argc > 9 ? std::atof(argv[9]) : 12.0;
  const double rms = argc > 10 ? std::atof(argv[10]) : 32.0;
  const int rotation = argc > 11 ? std::atoi(argv[11]) : 0;
  const bool matrix = argc > 12 && std::string(argv[12]).find(',') != std::string::npos;
  const bool jones = matrix || argc > 14;
  const int phases = matrix ? 13 : 15;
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
  cfg.unitary_on = rotation != 0;
  long record = (1 << 18) / p + 2000 + 7 * 4096 / p + 2000 + 200;
  if (rotation == 2) {
    // the acquisition test: traffic alignment, random_static draws and its record length
    cfg.first_frame = static_cast<uint16_t>(0x2000 + seed * 131);
    cfg.start_position = static_cast<int>((seed * 2741) % sbr::kFrameLen);
    Prng draw(seed * 0x9e3779b97f4a7c15ull + 59);
    cfg.timing_phase = 2.0 * draw.uniform();
    cfg.carrier_phase = 2.0 * M_PI * draw.uniform();
    record = (1 << 18) / p + 8 * sbr::kFrameLen / p + 400;
  }
  if (matrix) {
    // m = w [[u, -conj(v)], [v, conj(u)]] with |u|^2 + |v|^2 = 1; the common phase w joins the carrier
    double m[8];
    std::stringstream list(argv[12]);
    std::string item;
    for (double &x : m) {
      if (!std::getline(list, item, ',')) {
        std::fprintf(stderr, "MATRIX needs eight comma-separated numbers\n");
        return 2;
      }
      x = std::atof(item.c_str());
    }
    const std::complex<double> m00(m[0], m[1]), m10(m[4], m[5]), m11(m[6], m[7]), m01(m[2], m[3]);
    const std::complex<double> w = std::sqrt(m00 * m11 - m01 * m10);
    const std::complex<double> u = m00 / w, v = m10 / w;
    cfg.jones_on = true;
    cfg.jones_angle = std::atan2(std::abs(v), std::abs(u));
    cfg.jones_diagonal = std::arg(u);
    cfg.jones_phase = std::arg(v);
    cfg.carrier_phase += std::arg(w);
  } else if (jones) {
    cfg.jones_on = true;
    cfg.jones_angle = std::atof(argv[12]);
    cfg.jones_diagonal = std::atof(argv[13]);
    cfg.jones_phase = std::atof(argv[14]);
  }
  if (argc > phases + 1) {
    cfg.timing_phase = std::atof(argv[phases]);
    cfg.carrier_phase = std::atof(argv[phases + 1]) + (matrix ? cfg.carrier_phase : 0.0);
  }
  cfg.cd_on = cd != 0;
  cfg.cd_ps_nm = cd;
  if (dgd > 0) {
    cfg.dgd_on = true;
    cfg.dgd_ps = dgd;
    cfg.unitary_on = true;
  }
  Channel channel(cfg);
  const auto stream =
      channel.run_extended(static_cast<size_t>(record) * p, static_cast<size_t>(std::max(record, cycles + 1)) * p);
  if (trace)
    std::printf("channel Jones [[%.4f%+.4fj, %.4f%+.4fj], [%.4f%+.4fj, %.4f%+.4fj]], timing phase %.3f, carrier phase "
                "%.3f rad, gain %.4f\n",
                stream.unitary[0].real(), stream.unitary[0].imag(), stream.unitary[1].real(), stream.unitary[1].imag(),
                stream.unitary[2].real(), stream.unitary[2].imag(), stream.unitary[3].real(), stream.unitary[3].imag(),
                cfg.timing_phase, cfg.carrier_phase, stream.gain);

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
  std::string shifts;
  long kicks = 0, odd_kicks = 0, verdicts = 0, periods = 0;
  int level = 0;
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
    if (trace) {
      const Eqa &e = rx.eqa();
      // share of the first source in each output, from the tap sums and the channel matrix
      auto shares = [&]() {
        std::complex<double> h[4];
        for (const auto &tap : u.eqa_taps)
          for (int f = 0; f < 4; ++f) h[f] += std::complex<double>(static_cast<double>(tap[f].re), static_cast<double>(tap[f].im));
        const auto &j = stream.unitary;
        const std::complex<double> g[4] = {h[0] * j[0] + h[1] * j[2], h[0] * j[1] + h[1] * j[3], h[2] * j[0] + h[3] * j[2],
                                           h[2] * j[1] + h[3] * j[3]};
        char text[96];
        std::snprintf(text, sizeof text, " share %.3f %.3f", std::norm(g[0]) / (std::norm(g[0]) + std::norm(g[1])),
                      std::norm(g[2]) / (std::norm(g[2]) + std::norm(g[3])));
        return std::string(text);
      };
      if (e.separation_verdicts != verdicts) {
        verdicts = e.separation_verdicts;
        const double power = static_cast<double>(e.window_power);
        auto ratio = [](double a, double b) { return b != 0 ? a / b : 0.0; };
        const double mu = static_cast<double>(e.window_mu), mv = static_cast<double>(e.window_mv);
        std::printf("cycle %ld verdict K/T %+.3f coherence %.3f T %lld, q/m^2 %.3f %.3f, 2K/(Kx+Ky) %+.3f, r/T %+.3f%s%s%s%s%s\n",
                    c, ratio(static_cast<double>(e.window_cumulant), power),
                    ratio(2.0 * static_cast<double>(e.window_coherence), power), static_cast<long long>(e.window_power),
                    ratio(static_cast<double>(e.window_qx), mu * mu), ratio(static_cast<double>(e.window_qy), mv * mv),
                    ratio(2.0 * static_cast<double>(e.window_cumulant), static_cast<double>(e.window_kx + e.window_ky)),
                    ratio(static_cast<double>(e.window_r), power), e.settled() ? " settled" : "",
                    e.separated() ? " separated" : "", e.deep() ? " deep" : "", e.odd() ? " odd" : "", shares().c_str());
      }
      if (e.period_ends != periods) {
        periods = e.period_ends;
        std::printf("cycle %ld period %ld error power %d stable %d%s%s\n", c, periods, e.period_power, e.stable_count(),
                    e.converged() ? " converged" : "", shares().c_str());
      }
      if (e.level_shift() != level) {
        level = e.level_shift();
        std::printf("cycle %ld level shift %d\n", c, level);
      }
    }
    if (rx.eqa_kicks() != kicks) {
      kicks = rx.eqa_kicks();
      if (!quiet) std::printf("cycle %ld kick%s\n", c, rx.eqa().odd_kicks == odd_kicks ? "" : " odd");
      odd_kicks = rx.eqa().odd_kicks;
    }
    if (!quiet && u.eqa_evt_sing) std::printf("cycle %ld singularity\n", c);
    if (u.eqa_align_ack) {
      const int code = static_cast<int>(sext(u.fs_align_skew, 4));
      shifts += " " + std::to_string(code);
      if (!quiet) std::printf("cycle %ld tap shift, skew code %d\n", c, code);
    }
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
  std::printf("variant %d cd %.0f seed %llu, kicks %ld, shifts%s, %.1f MHz at CPR entry: TRACK %s%ld, first frame %s%ld\n",
              variant, cd, static_cast<unsigned long long>(seed), kicks, shifts.empty() ? " none" : shifts.c_str(), cpr_mhz,
              track < 0 ? "not reached by cycle " : "at cycle ", track < 0 ? cycles : track,
              sof < 0 ? "not by cycle " : "at cycle ", sof < 0 ? cycles : sof);
  return 0;
}
