#include <algorithm>
#include <cmath>
#include <complex>
#include <cstdlib>
#include <cstring>
#include <cstdio>
#include <functional>
#include <map>
#include <random>
#include <string>

#include "../cdc.h"
#include "../cdg.h"
#include "../cpr.h"
#include "../ctl.h"
#include "../dmap.h"
#include "../eq.h"
#include "../eqa.h"
#include "../fe.h"
#include "../foe.h"
#include "../fs.h"
#include "../sbr_model.h"
#include "../tr.h"

using namespace sbr_model;

namespace {

int failures = 0;
int passes = 0;
std::string detail;

#define EXPECT(cond)                                                      \
  do {                                                                    \
    if (!(cond)) {                                                        \
      char buf[256];                                                      \
      std::snprintf(buf, sizeof buf, "%s:%d: %s", __FILE__, __LINE__, #cond); \
      detail = buf;                                                       \
      return false;                                                       \
    }                                                                     \
  } while (0)

void run(const char *name, const std::function<bool()> &f) {
  if (getenv("MODEL_ONLY") && !std::strstr(name, getenv("MODEL_ONLY"))) return;
  detail.clear();
  bool ok = f();
  std::printf("%s %s%s%s\n", ok ? "PASS" : "FAIL", name, ok ? "" : "  ", ok ? "" : detail.c_str());
  (ok ? passes : failures)++;
}

// frame crc examples and known sequences
bool test_frame_crc() {
  EXPECT(crc8(0x0001) == 0x07);
  EXPECT(crc8(0x1234) == 0xF1);
  EXPECT(crc8(0x0000) == 0x00);
  uint32_t c = frame_codeword(0x8001);
  EXPECT((c & 1) == 1);               // c[0] = F[15]
  EXPECT(((c >> 15) & 1) == 1);       // c[15] = F[0]
  EXPECT(((c >> 23) & 1) == (crc8(0x8001) & 1));
  EXPECT(((c >> 16) & 1) == ((crc8(0x8001) >> 7) & 1));
  return true;
}

bool test_sequences() {
  // the register never locks up and has the full period 2^15 - 1
  std::vector<int> o = lfsr_outputs(0x6B35, 32767 * 2);
  for (int i = 0; i < 32767; i++) EXPECT(o[i] == o[i + 32767]);
  EXPECT(training_bits(0).size() == 64 && training_bits(1).size() == 64);
  EXPECT(pilot_bits(0).size() == 126 && pilot_bits(1).size() == 126);
  // the first step of seed 0x6B35: s[14] ^ s[13] = 0 ^ 1
  EXPECT(lfsr_outputs(0x6B35, 1)[0] == 0);
  EXPECT(lfsr_outputs(0x1234, 2)[1] == 1);
  std::vector<int> t = lfsr_outputs(0x6B35, 128);
  for (int n = 0; n < 64; n++) EXPECT(training_bits(0)[n][0] == t[2 * n] && training_bits(0)[n][1] == t[2 * n + 1]);
  // training sequences correlate weakly with each other
  long cross = 0, self = 0;
  for (int n = 0; n < 64; n++) {
    int ax = 1 - 2 * training_bits(0)[n][0], ay = 1 - 2 * training_bits(1)[n][0];
    cross += ax * ay;
    self += ax * ax;
  }
  EXPECT(self == 64 && std::labs(cross) < 32);
  return true;
}

bool test_sine_table() {
  SinCos a = sincos16(0);
  EXPECT(a.c == 2047 && a.s == 6);
  for (uint32_t ph = 0; ph < 65536; ph += 64) {
    SinCos s = sincos16(ph);
    double ang = ((ph >> 6) + 0.5) * 2.0 * M_PI / 1024.0;
    EXPECT(s.c == std::lround(2047 * std::cos(ang)));
    EXPECT(s.s == std::lround(2047 * std::sin(ang)));
    SinCos m = sincos16((65536 - ph - 64) & 0xffff);
    EXPECT(m.c == s.c && m.s == -s.s);
  }
  return true;
}

bool test_search_tables() {
  // spot entries of the documented tables
  EXPECT(Cpr::search_cos(128) == 255 && Cpr::search_sin(128) == 3);
  EXPECT(Cpr::search_cos(128 * 33) == 234 && Cpr::search_sin(128 * 33) == 100);
  EXPECT(Cpr::search_cos(128 * 63) == 183 && Cpr::search_sin(128 * 63) == 178);
  EXPECT(Cpr::search_cos(1024) == 254 && Cpr::search_sin(1024) == 25);
  EXPECT(Cpr::search_cos(7168) == 197 && Cpr::search_sin(7168) == 162);
  EXPECT(Cpr::fine_cos(0) == 255 && Cpr::fine_sin(0) == -22);
  EXPECT(Cpr::fine_cos(2) == 256 && Cpr::fine_sin(2) == -9);
  EXPECT(Cpr::fine_cos(5) == 256 && Cpr::fine_sin(5) == 9);
  EXPECT(Cpr::fine_cos(6) == 256 && Cpr::fine_sin(6) == 16);
  EXPECT(Cpr::rot_cos(32) == 2047 && Cpr::rot_sin(32) == 25);
  EXPECT(Cpr::rot_cos(63) == 1465 && Cpr::rot_sin(63) == 1430);
  EXPECT(Cpr::rot_cos(54) == 1743 && Cpr::rot_sin(54) == 1074);
  EXPECT(Cpr::rot_cos(0) == 1465 && Cpr::rot_sin(0) == -1430);
  return true;
}

bool test_fe_taps() {
  for (int f = 0; f < 32; f++) {
    double x = 2.0 - f / 32.0;
    double l0 = -(x - 1) * (x - 2) * (x - 3) / 6, l1 = x * (x - 2) * (x - 3) / 2, l3 = x * (x - 1) * (x - 2) / 6;
    EXPECT(Fe::kTaps[f][0] == std::floor(l0 * 1024 + 0.5));
    EXPECT(Fe::kTaps[f][1] == std::floor(l1 * 1024 + 0.5));
    EXPECT(Fe::kTaps[f][3] == std::floor(l3 * 1024 + 0.5));
    EXPECT(Fe::kTaps[f][0] + Fe::kTaps[f][1] + Fe::kTaps[f][2] + Fe::kTaps[f][3] == 1024);
  }
  return true;
}

// fe with deskew 0, no dc removal and no adaptation: output = 4 * code one sample later
bool test_fe_transparent() {
  for (int p : {8, 64}) {
    Fe fe(p);
    std::mt19937 rng(1);
    std::vector<int> stream;
    FeIn in;
    in.dc_shift = 0;
    in.gs_en = false;
    in.gs_shift = 0;
    for (int c = 0; c < 40; c++) {
      std::array<std::vector<int>, 4> adc;
      for (auto &l : adc) l.resize(2 * p);
      for (int j = 0; j < 2 * p; j++) {
        int v = static_cast<int>(rng() % 256) - 128;
        stream.push_back(v);
        for (auto &l : adc) l[j] = v;
      }
      in.adc = &adc;
      in.adc_valid = true;
      fe.present();
      EXPECT(fe.out.valid == (c >= 11));
      if (fe.out.valid) {
        for (int j = 0; j < 2 * p; j++) {
          long t = 2L * p * (c - 11) + j;
          int expect = t >= 1 ? stream[t - 1] * 4 : 0;
          if (expect > 511) expect = 511;
          EXPECT(fe.out.lane[0][j] == expect);
          EXPECT(fe.out.lane[1][j] == expect);
        }
      }
      fe.clock(in);
    }
    EXPECT(fe.ovr_count[0] > 0);
  }
  return true;
}

// dc removal and gram-schmidt converge on an offset, skewed and unbalanced lane pair
bool test_fe_adaptation() {
  int p = 8;
  Fe fe(p);
  std::mt19937 rng(12);
  std::normal_distribution<double> nd(0, 25);
  FeIn in;
  in.dc_shift = 6;
  in.gs_en = true;
  in.gs_shift = 2;
  double sii = 0, sqq = 0, siq = 0, si = 0, sq = 0;
  long n = 0;
  // the loop gain is set per sample, about 2,600 cycles a time constant at P = 8 and s = 2
  for (long c = 0; c < 40000; c++) {
    fe.present();
    if (c > 30000 && fe.out.valid)
      for (int j = 0; j < 2 * p; j++) {
        double i = fe.out.lane[0][j], q = fe.out.lane[1][j];
        sii += i * i;
        sqq += q * q;
        siq += i * q;
        si += i;
        sq += q;
        n++;
      }
    std::array<std::vector<int>, 4> adc;
    for (auto &l : adc) l.resize(2 * p);
    for (int j = 0; j < 2 * p; j++) {
      double a = nd(rng), b = nd(rng);
      adc[0][j] = static_cast<int>(clamp(std::lround(a + 6), -128, 127));
      adc[1][j] = static_cast<int>(clamp(std::lround(0.7 * b + 0.3 * a - 4), -128, 127));
      adc[2][j] = static_cast<int>(clamp(std::lround(a), -128, 127));
      adc[3][j] = static_cast<int>(clamp(std::lround(b), -128, 127));
    }
    in.adc = &adc;
    in.adc_valid = true;
    fe.clock(in);
  }
  double mi = si / n, mq = sq / n;
  double vi = sii / n - mi * mi, vq = sqq / n - mq * mq, cov = siq / n - mi * mq;
  if (getenv("MODEL_DEBUG")) std::printf("fe means %.2f %.2f powers %.0f %.0f correlation %.3f\n", mi, mq, vi, vq, cov / std::sqrt(vi * vq));
  EXPECT(std::fabs(mi) < 1.5 && std::fabs(mq) < 1.5);
  EXPECT(std::fabs(cov / std::sqrt(vi * vq)) < 0.05);
  EXPECT(std::fabs(vq / vi - 1) < 0.15);
  return true;
}

// D = 0 writes (2047, 6) to every bin and a step follows the documented cycle table
bool test_cdg_zero_and_timing() {
  Cdg g(8);
  CdgIn in;
  in.cd_target = 0;
  in.cd_step_max = 100;
  in.cd_step_gap = 0;
  int writes = 0;
  long first_wr = -1, req = -1;
  std::vector<bool> seen(256, false);
  for (long c = 0; c < 400; c++) {
    g.present();
    if (g.wr_en) {
      if (first_wr < 0) first_wr = c;
      EXPECT(g.wr_re == 2047 && g.wr_im == 6);
      EXPECT(!seen[g.wr_addr]);
      seen[g.wr_addr] = true;
      if (writes == 0) EXPECT(g.wr_addr == 128);
      writes++;
    }
    if (g.swap_req) req = c;
    in.cd_load = c == 10;
    in.swap_ack = c == 300;
    g.clock(in);
    if (c == 299) EXPECT(g.sts_busy);
    if (c == 301) EXPECT(!g.sts_busy);
  }
  g.present();
  EXPECT(writes == 256);
  EXPECT(first_wr == 11 + 6);
  EXPECT(req == 11 + 262);
  EXPECT(!g.sts_busy);
  // a second load in two steps of at most 700
  in.cd_target = 1234;
  in.cd_step_max = 700;
  std::vector<int> steps;
  writes = 0;
  long ack = -1;
  for (long c = 0; c < 1200; c++) {
    g.present();
    if (g.wr_en) {
      int d = steps.empty() ? 700 : 1234;
      SinCos sc = sincos16(Cdg::phase_of(d, g.wr_addr) >> 16);
      EXPECT(g.wr_re == sc.c && g.wr_im == sc.s);
      writes++;
    }
    if (g.swap_req) ack = c + 5;
    in.cd_load = c == 0;
    in.swap_ack = c == ack;
    g.clock(in);
    if (c == ack) steps.push_back(g.sts_cd_current);
  }
  EXPECT(writes == 512);
  EXPECT(steps.size() == 2 && steps[0] == 700 && steps[1] == 1234);
  // a load and a scan request in one idle cycle: the load starts, the scan is ignored
  {
    Cdg h(8);
    CdgIn hi;
    hi.cd_target = 300;
    hi.scan_start = -100;
    hi.scan_stop = 100;
    hi.scan_step = 100;
    hi.scan_dwell = 16;
    long hack = -1;
    bool scan_seen = false, busy_next = false;
    for (long c = 0; c < 600; c++) {
      h.present();
      if (h.sts_scan_busy) scan_seen = true;
      if (c == 6) busy_next = h.sts_busy;
      if (h.swap_req && hack < 0) hack = c + 3;
      hi.cd_load = hi.scan_go = c == 5;
      hi.swap_ack = c == hack;
      h.clock(hi);
    }
    h.present();
    EXPECT(busy_next && !scan_seen && h.sts_cd_current == 300 && !h.sts_busy);
  }
  // phase recurrence with its slope steps at i = 39 and 215 against the closed form
  for (int d : {1, -1, 100, 5000, -5000, 32767, -32768}) {
    int64_t gg = Cdg::g_of(d);
    uint32_t phi = static_cast<uint32_t>(14784 * gg);
    uint32_t delta = static_cast<uint32_t>(-176 * gg);
    for (int i = 0; i < 256; i++) {
      EXPECT(phi == Cdg::phase_of(d, (i - 128) & 255));
      phi += delta;
      if (i >= 40 && i <= 214) delta += static_cast<uint32_t>(2 * gg);
      if (i == 39 || i == 215) delta += static_cast<uint32_t>(gg);
    }
  }
  // written coefficients stay close to the float law
  for (int d : {1000, -5000, 32767}) {
    for (int k = 0; k < 256; k++) {
      double kp = k < 128 ? k : k - 256;
      double c = std::fabs(kp) <= 88 ? kp * kp : 2 * 88 * std::fabs(kp) - 88 * 88;
      double ph = 2 * M_PI * d * c * 2.3079967e-7;
      SinCos sc = sincos16(Cdg::phase_of(d, k) >> 16);
      double er = std::hypot(sc.c - 2047 * std::cos(ph), sc.s - 2047 * std::sin(ph));
      EXPECT(er <= 7.5);
    }
  }
  return true;
}

// blind scan: every candidate is filled, swapped and measured, the best one is loaded at the end
bool test_cdg_scan() {
  Cdg g(8);
  CdgIn in;
  in.cd_step_gap = 20;
  in.scan_start = -500;
  in.scan_stop = 500;
  in.scan_step = 170;
  in.scan_dwell = 64;
  std::vector<int> applied;
  long ack_at = -1, last_ack = -1000;
  int writes = 0;
  for (long c = 0; c < 10000; c++) {
    g.present();
    if (g.wr_en) writes++;
    if (g.swap_req) {
      EXPECT(c - last_ack >= 21);
      ack_at = c + 12;
    }
    in.scan_go = c == 5;
    in.swap_ack = c == ack_at;
    if (in.swap_ack) last_ack = c;
    in.tone_valid = (c % 8) == 0;
    in.tone_mag = 5000 - std::abs(g.sts_cd_current - 340);
    if (c == 6) EXPECT(g.sts_busy && g.sts_scan_busy && !g.sts_scan_done);
    bool before = g.sts_scan_done;
    g.clock(in);
    if (in.swap_ack) applied.push_back(g.sts_cd_current);
    if (!before && g.sts_scan_done) EXPECT(c == last_ack);
  }
  g.present();
  std::vector<int> expect = {-500, -330, -160, 10, 180, 350, 350};
  EXPECT(applied == expect);
  EXPECT(writes == 256 * 7);
  EXPECT(g.sts_scan_done && !g.sts_busy && !g.sts_scan_busy && g.sts_scan_best == 350);
  return true;
}

// reset scan registers at P = 8 and 64 against the compensator's swap timing (toggle at the block
// boundary, acknowledge T + 40 cycles later): each window opens the settle time after its
// acknowledge, the next fill runs inside settle time and window, so a request follows its
// acknowledge after max(263, settle + dwell + 2) cycles, and the scan takes the cycles of the
// generator document (Scan budget)
bool test_cdg_scan_budget() {
  struct Budget {
    int p;
    long settle, per_candidate, scan;
  };
  for (const Budget &want : {Budget{8, 138, 2240, 132738}, Budget{64, 74, 373, 22572}}) {
    const int p = want.p;
    const long t = 64 / p;
    const long k = p == 8 ? 5 : (p == 16 ? 3 : 2);
    Cdg g(p);
    CdgIn in;
    in.cd_step_gap = 256;
    in.scan_start = -5000;
    in.scan_stop = 5000;
    in.scan_step = 170;
    in.scan_dwell = 16384 / p;
    const long settle = Cdg::settle(p);
    EXPECT(settle == want.settle);
    const long lead = std::max(263L, settle + in.scan_dwell + 2);
    bool pending = false;
    long ack_at = -1, last_ack = -1, go = 10, done = -1;
    long first_req = -1, swaps = 0, wait_sum = 0, second_ack = -1;
    long counted = 0, first_count = -1, last_count = -1;
    for (long c = 0; c < 400000 && done < 0; c++) {
      g.present();
      if (g.swap_req) {
        // the final load waits for the last judgement
        if (swaps > 0 && swaps < 59) EXPECT(c - last_ack == lead);
        if (swaps == 59) EXPECT(c - last_ack == settle + in.scan_dwell + 263);
        if (first_req < 0) first_req = c;
        pending = true;
      }
      if (pending && ((c - k) % t + t) % t == t - 1) {
        pending = false;
        ack_at = c + t + 40;
      }
      in.scan_go = c == go;
      in.swap_ack = c == ack_at;
      in.tone_valid = true;
      in.tone_mag = 1000;
      g.clock(in);
      // every cycle of the window counts, and no cycle outside it
      if (g.tone_counted) {
        EXPECT(swaps > 0 && swaps < 60 && c - last_ack >= settle && c - last_ack < settle + in.scan_dwell);
        if (first_count < 0) first_count = c - last_ack;
        last_count = c - last_ack;
        counted++;
      }
      if (in.swap_ack) {
        if (swaps > 0 && swaps < 59) wait_sum += c - last_ack - lead;
        if (swaps == 1) second_ack = c;
        last_ack = c;
        swaps++;
      }
      if (g.sts_scan_done) done = c;
    }
    EXPECT(done > 0 && swaps == 60 && done == last_ack);
    EXPECT(first_count == settle && last_count == settle + in.scan_dwell - 1 && counted == 59L * in.scan_dwell);
    const long total = done - go;
    const long per_candidate = lead + wait_sum / 58;
    EXPECT(wait_sum % 58 == 0 && per_candidate == want.per_candidate && total == want.scan);
    if (getenv("MODEL_DEBUG"))
      std::printf("p %d first request %ld settle %ld window %d request after ack %ld swap wait %.1f per candidate %ld "
                  "scan %ld cycles %ld symbols (second ack %ld)\n",
                  p, first_req - go, settle, in.scan_dwell + 1, lead, wait_sum / 58.0, per_candidate, total, total * p,
                  second_ack - go);
  }
  return true;
}

// unit impulse through the overlap-save filter with all bins (2047, 6)
bool test_cdc_impulse() {
  std::array<Cplx, 256> coef, x, y;
  for (auto &c : coef) c = Cplx{2047, 6};
  for (int pos : {64, 100, 191}) {
    for (auto &v : x) v = Cplx{0, 0};
    x[pos] = Cplx{400, -200};
    Cdc::filter_block(x, coef, y);
    for (int q = 64; q < 192; q++) {
      if (q == pos) {
        EXPECT(std::labs(y[q].re - 400) <= 1 && std::labs(y[q].im + 200) <= 2);
      } else {
        EXPECT(std::labs(y[q].re) <= 1 && std::labs(y[q].im) <= 1);
      }
    }
  }
  // full-scale random data keeps the noise figure of the specification
  std::mt19937 rng(7);
  double noise = 0;
  int count = 0;
  for (auto &c : coef) c = Cplx{2047, 0};
  for (int b = 0; b < 50; b++) {
    for (auto &v : x) v = Cplx{static_cast<int64_t>(rng() % 1023) - 511, static_cast<int64_t>(rng() % 1023) - 511};
    Cdc::filter_block(x, coef, y);
    for (int q = 64; q < 192; q++) {
      double er = y[q].re - x[q].re * 2047.0 / 2048, ei = y[q].im - x[q].im * 2047.0 / 2048;
      noise += er * er + ei * ei;
      count += 2;
    }
  }
  EXPECT(noise / count < 0.2);
  return true;
}

// the compensator unit at D = 0: output word equals the input one latency later, and the output
// turns valid only after the first swap since reset
bool test_cdc_unit_latency() {
  for (int p : {8, 16, 32, 64}) {
    Cdc cdc(p);
    Cdg cdg(p);
    CdgIn gi;
    gi.cd_step_gap = 0;
    std::vector<std::array<std::vector<int>, 4>> words;
    std::mt19937 rng(3);
    int lat = Cdc::latency(p);
    int t = 64 / p;
    int k = p == 8 ? 5 : (p == 16 ? 3 : 2);
    int rise = p == 8 ? 104 : (p == 16 ? 95 : (p == 32 ? 90 : 88));
    EXPECT(rise == lat + 1 - k);
    // phase 0 from power-up with a load, phase 1 after a reset with full banks and a late request,
    // phase 2 after a reset with a request in the first cycle
    for (int phase = 0; phase < 3; phase++) {
      long first_valid = -1, swap_cycle = -1, ack_cycle = -1;
      long base = static_cast<long>(words.size());
      if (phase > 0) cdc.reset();
      for (long c = 0; c < 1200; c++) {
        cdc.present();
        cdg.present();
        if (cdc.out.valid && first_valid < 0) first_valid = c;
        if (cdc.out.valid && cdc.bank && c - lat >= 0) {
          for (int l = 0; l < 4; l++)
            for (int j = 0; j < 2 * p; j++) {
              int ref = words[base + c - lat][l][j];
              if (std::abs(cdc.out.lane[l][j] - ref) > 2) {
                std::printf("p %d c %ld l %d j %d got %d ref %d\n", p, c, l, j, cdc.out.lane[l][j], ref);
                return false;
              }
            }
        }
        if (cdc.swap_ack && ack_cycle < 0) ack_cycle = c;
        SampleWord w;
        w.valid = true;
        for (auto &l : w.lane) {
          l.resize(2 * p);
          for (auto &v : l) v = static_cast<int>(rng() % 400) - 200;
        }
        words.push_back(w.lane);
        CdcIn ci;
        ci.fe = &w;
        if (phase == 0) {
          ci.wr_en = cdg.wr_en;
          ci.wr_addr = cdg.wr_addr;
          ci.wr_re = cdg.wr_re;
          ci.wr_im = cdg.wr_im;
          ci.swap_req = cdg.swap_req;
        } else {
          ci.swap_req = c == (phase == 1 ? 600 : 0);
        }
        gi.cd_load = phase == 0 && c == 0;
        gi.swap_ack = cdc.swap_ack;
        bool bank_before = cdc.active_bank;
        cdc.clock(ci);
        if (phase == 0) cdg.clock(gi);
        if (cdc.active_bank != bank_before && swap_cycle < 0) swap_cycle = c;
      }
      EXPECT(swap_cycle >= 0 && ack_cycle == swap_cycle + t + 40);
      long expect = std::max<long>(swap_cycle + rise, t + lat);
      if (first_valid != expect)
        std::printf("     p %d phase %d: swap in cycle %ld, first valid %ld, expected %ld\n", p, phase, swap_cycle,
                    first_valid, expect);
      EXPECT(first_valid == expect);
      if (phase == 2) EXPECT(first_valid == t + lat);
    }
  }
  return true;
}

// raised-cosine shaped random symbols at two samples per symbol, time t in samples
struct ShapedSource {
  std::vector<int> a[4];
  explicit ShapedSource(size_t n) {
    std::mt19937 rng(17);
    for (auto &v : a) {
      v.resize(n);
      for (auto &x : v) x = (rng() & 1) ? 1 : -1;
    }
  }
  static double rc(double x) {
    const double beta = 0.5;
    double s = std::fabs(x) < 1e-9 ? 1.0 : std::sin(M_PI * x) / (M_PI * x);
    double d = 1 - 4 * beta * beta * x * x;
    double c = std::fabs(d) < 1e-9 ? M_PI / 4 : std::cos(M_PI * beta * x) / d;
    return s * c;
  }
  double value(int lane, double t) const {
    double ts = t / 2;
    long k0 = static_cast<long>(std::floor(ts));
    double v = 0;
    for (long k = k0 - 8; k <= k0 + 8; k++)
      if (k >= 0 && k < static_cast<long>(a[lane].size())) v += a[lane][k] * rc(ts - k);
    return v;
  }
};

// symbols are conserved through the interpolator and elastic buffer at a sampling offset, and the
// loop locks with the documented sign of the frequency word
bool test_tr_conservation() {
  for (int p : {8, 64}) {
    for (double ppm : {0.0, 200.0, -200.0}) {
      Tr tr(p);
      int w = p + 1;
      long cycles = p == 8 ? 6000 : 1500;
      ShapedSource src(static_cast<size_t>(cycles * p * 1.001 + 64));
      long symbols_in = 0, symbols_out = 0;
      uint32_t next_index = 0;
      long first_beat = -1;
      for (long c = 0; c < cycles; c++) {
        tr.present();
        if (tr.out.valid) {
          if (first_beat < 0) first_beat = c;
          EXPECT(tr.out.index == next_index);
          next_index += w;
          symbols_out += w;
        }
        SampleWord s;
        s.valid = true;
        for (auto &l : s.lane) l.resize(2 * p);
        for (int j = 0; j < 2 * p; j++) {
          double t = (2.0 * p * c + j) * (1.0 + ppm * 1e-6) + 0.5;
          for (int l = 0; l < 4; l++) s.lane[l][j] = static_cast<int>(std::lround(180 * src.value(l, t)));
        }
        TrIn in;
        in.in = &s;
        in.kp = 3;
        in.ki = 9;
        in.enable = c > 20;
        tr.clock(in);
        int n = tr.last_symbols;
        EXPECT(n >= p - 1 && n <= p + 1);
        symbols_in += n;
      }
      if (getenv("MODEL_DEBUG")) std::printf("p %d ppm %.0f lock %d freq %d\n", p, ppm, tr.sts_lock, tr.sts_freq);
      long fill = symbols_in - symbols_out;
      // blocks of the last 9 cycles are still in the pipeline
      EXPECT(fill >= 0 && fill <= 2 * w - 1 + 9 * (p + 1));
      EXPECT(first_beat == 11);
      EXPECT(tr.sts_lock);
      double expect = -ppm / 200.0 * 859000;
      EXPECT(std::fabs(tr.sts_freq - expect) < 120000);
    }
  }
  return true;
}

// noise alone keeps the lock indicator near its idle value and the lock bit low, and a low enable
// holds the error sum at its idle value
bool test_tr_lock_noise() {
  for (int p : {8, 64}) {
    Tr tr(p);
    std::mt19937 rng(29);
    std::normal_distribution<double> noise(0.0, 32.0);
    long cycles = 32768 / p + 64;
    double sum = 0;
    long n = 0;
    for (long c = 0; c < cycles; c++) {
      tr.present();
      EXPECT(!tr.sts_lock);
      if (c <= 20) EXPECT(tr.err_sum == 262144);
      if (c > 2000 / p) {
        sum += tr.err_sum;
        n++;
      }
      SampleWord s;
      s.valid = true;
      for (auto &l : s.lane) {
        l.resize(2 * p);
        for (auto &v : l) v = 4 * static_cast<int>(clamp(std::lround(noise(rng)), -128, 127));
      }
      TrIn in;
      in.in = &s;
      in.kp = 3;
      in.ki = 9;
      in.enable = c > 20;
      tr.clock(in);
    }
    double mean = sum / n;
    if (getenv("MODEL_DEBUG")) std::printf("p %d noise error sum mean %.0f\n", p, mean);
    EXPECT(mean > 196608 && mean < 330000);
  }
  return true;
}

// the loop pulls in on the acquisition gains and tracks on the programmed ones from the loop block
// after the lock bit rose, and the second step keeps the gains of the first step's cycle
bool test_tr_gear_shift() {
  for (int p : {8, 64}) {
    Tr tr(p);
    long cycles = p == 8 ? 6000 : 1500;
    ShapedSource src(static_cast<size_t>(cycles * p * 1.001 + 64));
    bool lock_shown = false, prev_lock_shown = false;
    long wide = 0, narrow = 0, updates = 0;
    for (long c = 0; c < cycles; c++) {
      tr.present();
      prev_lock_shown = lock_shown;
      lock_shown = tr.sts_lock;
      SampleWord s;
      s.valid = true;
      for (auto &l : s.lane) l.resize(2 * p);
      for (int j = 0; j < 2 * p; j++) {
        double t = (2.0 * p * c + j) * (1.0 + 200e-6) + 0.25;
        for (int l = 0; l < 4; l++) s.lane[l][j] = static_cast<int>(std::lround(180 * src.value(l, t)));
      }
      TrIn in;
      in.in = &s;
      in.kp = 3;
      in.ki = 9;
      // second steps at P = 8 fall in cycles 23 + 8B
      if (p == 8 && c % 8 == 7) {
        in.kp = 6;
        in.ki = 12;
      }
      in.enable = c > 20;
      tr.clock(in);
      if (tr.loop_updates == updates) continue;
      updates = tr.loop_updates;
      EXPECT(p != 8 || c % 8 == 7);
      bool acquire = p <= 32 && !prev_lock_shown;
      EXPECT(tr.gain_kp == (acquire ? 2 : 3));
      EXPECT(tr.gain_ki == (acquire ? 7 : 9));
      (acquire ? wide : narrow)++;
    }
    EXPECT(tr.sts_lock && narrow > 0);
    EXPECT(p == 64 ? wide == 0 : wide > 0);
  }
  return true;
}

// nominal rate with the loop off: interpolants are the input samples
bool test_tr_nominal() {
  int p = 8;
  Tr tr(p);
  std::vector<int> stream;
  std::mt19937 rng(9);
  uint32_t checked = 0;
  for (long c = 0; c < 100; c++) {
    tr.present();
    if (tr.out.valid) {
      for (int k = 0; k < 2 * (p + 1); k++) {
        long idx = 2L * tr.out.index + k;
        EXPECT(tr.out.lane[0][k] == stream[idx]);
      }
      checked++;
    }
    SampleWord s;
    s.valid = true;
    for (auto &l : s.lane) l.resize(2 * p);
    for (int j = 0; j < 2 * p; j++) {
      int v = static_cast<int>(rng() % 1024) - 512;
      stream.push_back(v);
      for (auto &l : s.lane) l[j] = v;
    }
    TrIn in;
    in.in = &s;
    tr.clock(in);
    EXPECT(tr.last_symbols == p);
  }
  EXPECT(checked > 70);
  return true;
}

// the campus lag against the rounding of |D| * 62 / 4096 in floating point and the table values
bool test_tr_campus_lag() {
  for (int d = -32768; d <= 32767; d++) {
    const double rounded = std::floor(std::fabs(static_cast<double>(d)) * 62.0 / 4096.0 + 0.5);
    EXPECT(Tr::lag_of(d) == static_cast<int>(std::min(rounded, 15.0)));
    EXPECT(Tr::lag_of(d & 0xffff) == Tr::lag_of(d));
  }
  EXPECT(Tr::lag_of(33) == 0 && Tr::lag_of(-33) == 0 && Tr::lag_of(34) == 1);
  EXPECT(Tr::lag_of(500) == 8 && Tr::lag_of(-500) == 8);
  EXPECT(Tr::lag_of(957) == 14 && Tr::lag_of(958) == 15 && Tr::lag_of(1000) == 15);
  EXPECT(Tr::lag_of(-32768) == 15);
  return true;
}

// detector sums of every block against the lagged products of the emitted stream, with the lag
// loaded from ctl_cd_target only while the loop is held; metro keeps the plain detector
bool tr_detector_stream(int p, bool campus) {
  Tr tr(p, campus);
  const int w = p + 1;
  const long cycles = p == 8 ? 9000 : 2000;
  ShapedSource src(static_cast<size_t>(cycles * p * 1.003 + 64));
  std::mt19937 rng(p * 7 + campus);
  std::vector<int> symbols, targets;
  std::vector<bool> enables;
  std::vector<std::array<int, 4>> stream;
  std::map<long, std::array<i64, 2>> sums;
  for (long c = 0; c < cycles; c++) {
    tr.present();
    if (tr.out.valid) {
      EXPECT(tr.out.index == stream.size() / 2);
      for (int k = 0; k < 2 * w; k++)
        stream.push_back({tr.out.lane[0][k] >> 2, tr.out.lane[1][k] >> 2, tr.out.lane[2][k] >> 2,
                          tr.out.lane[3][k] >> 2});
    }
    SampleWord s;
    s.valid = true;
    for (auto &l : s.lane) l.resize(2 * p);
    for (int j = 0; j < 2 * p; j++) {
      double t = (2.0 * p * c + j) * (1.0 + 2500e-6) + 0.5;
      for (int l = 0; l < 4; l++) s.lane[l][j] = static_cast<int>(std::lround(180 * src.value(l, t)));
    }
    // the loop runs in stretches, and the setting changes in and out of them
    TrIn in;
    in.in = &s;
    in.enable = c % (cycles / 4) > 40;
    if (rng() % 9 == 0) in.cd_target = static_cast<int>(rng() % 2400) - 1200;
    else in.cd_target = targets.empty() ? 0 : targets.back();
    tr.clock(in);
    symbols.push_back(tr.last_symbols);
    targets.push_back(in.cd_target);
    enables.push_back(in.enable);
    if (tr.det_block == c - 7) sums[c - 7] = {tr.det_r, tr.det_q};
  }

  auto u = [&](long i, int l) -> i64 { return i < 0 ? 0 : stream[static_cast<size_t>(i)][l]; };
  long position = 0, checked = 0, odd_blocks = 0, lagged = 0;
  int lag = 0;
  std::vector<int> lag_in_cycle(cycles + 8, 0);
  for (long t = 1; t + 1 < static_cast<long>(lag_in_cycle.size()); t++) {
    if (t < cycles && campus && !enables[t]) {
      const double a = std::fabs(static_cast<double>(targets[t - 1]));
      lag = static_cast<int>(std::min(std::floor(a * 62.0 / 4096.0 + 0.5), 15.0));
    }
    lag_in_cycle[t + 1] = lag;
  }
  for (long c = 0; c < cycles - 7; c++) {
    const int n2 = 2 * symbols[c];
    if (position + n2 > static_cast<long>(stream.size())) break;
    const int l0 = lag_in_cycle[c + 7];
    i64 r = 0, q = 0;
    for (int k = 0; k < n2; k++) {
      const long i = position + k;
      for (int l = 0; l < 4; l++) {
        const i64 mate_r = l0 == 0 ? u(i, l) : u(i - l0, l) - u(i - l0 - 2, l);
        const i64 mate_q = l0 == 0 ? u(i - 1, l) : u(i - l0 - 1, l) - u(i - l0 + 1, l);
        const i64 prod_r = u(i, l) * mate_r;
        const i64 prod_q = u(i, l) * mate_q;
        r += ((i - l0) % 2 == 0) ? prod_r : -prod_r;
        q += ((i - l0 - 1) % 2 == 0) ? prod_q : -prod_q;
      }
    }
    auto it = sums.find(c);
    EXPECT(it != sums.end());
    if (it->second[0] != r || it->second[1] != q) {
      char buf[160];
      std::snprintf(buf, sizeof buf, "p %d block %ld lag %d: model R %lld Q %lld, stream R %lld Q %lld", p, c, l0,
                    static_cast<long long>(it->second[0]), static_cast<long long>(it->second[1]),
                    static_cast<long long>(r), static_cast<long long>(q));
      detail = buf;
      return false;
    }
    position += n2;
    checked++;
    if (n2 != 2 * p) odd_blocks++;
    if (l0 > 1) lagged++;
  }
  if (getenv("MODEL_DEBUG"))
    std::printf("p %d campus %d: %ld blocks, %ld with P +- 1 symbols, %ld with a lag over 1\n", p, campus, checked,
                odd_blocks, lagged);
  EXPECT(checked > cycles - 40);
  EXPECT(odd_blocks > 3);
  EXPECT(campus ? lagged > checked / 2 : lagged == 0);
  EXPECT(campus || tr.lag == 0);
  return true;
}

bool test_tr_campus_detector() {
  for (int p : {8, 64})
    for (bool campus : {true, false})
      if (!tr_detector_stream(p, campus)) return false;
  return true;
}

// power parts RXX, RYY, QXX and QYY of every campus block against the lagged products of the emitted
// stream split by polarization, on random samples at a fixed dispersion setting
bool tr_campus_parts_stream(int p, int cd_target) {
  Tr tr(p, true);
  const int lag = std::min((std::abs(cd_target) * 62 + 2048) >> 12, 15);
  const long cycles = 1500;
  std::mt19937 rng(p * 31 + lag);
  std::uniform_int_distribution<int> level(-400, 400);
  std::vector<int> symbols;
  std::vector<std::array<int, 4>> stream;
  std::map<long, std::array<i64, 8>> parts;
  for (long c = 0; c < cycles; c++) {
    tr.present();
    if (tr.out.valid)
      for (int k = 0; k < 2 * (p + 1); k++)
        stream.push_back({tr.out.lane[0][k] >> 2, tr.out.lane[1][k] >> 2, tr.out.lane[2][k] >> 2,
                          tr.out.lane[3][k] >> 2});
    SampleWord s;
    s.valid = true;
    for (auto &l : s.lane) {
      l.resize(2 * p);
      for (int &x : l) x = level(rng);
    }
    TrIn in;
    in.in = &s;
    in.enable = c > 20;
    in.cd_target = cd_target;
    tr.clock(in);
    symbols.push_back(tr.last_symbols);
    if (tr.det_block == c - 7) parts[c - 7] = tr.det_parts;
  }
  EXPECT(tr.lag == lag);

  auto u = [&](long i, int l) -> i64 { return i < 0 ? 0 : stream[static_cast<size_t>(i)][l]; };
  long position = 0, checked = 0;
  for (long c = 0; c < cycles - 8; c++) {
    const int n2 = 2 * symbols[c];
    if (position + n2 > static_cast<long>(stream.size())) break;
    i64 expected[8] = {};
    for (int k = 0; k < n2; k++) {
      const long i = position + k;
      const i64 sign = ((k + lag) & 1) ? -1 : 1;
      for (int l = 0; l < 4; l++) {
        const i64 mr = lag == 0 ? u(i, l) : u(i - lag, l) - u(i - lag - 2, l);
        const i64 mq = lag == 0 ? u(i - 1, l) : u(i - lag - 1, l) - u(i - lag + 1, l);
        expected[l / 2] += sign * u(i, l) * mr;
        expected[4 + l / 2] -= sign * u(i, l) * mq;
      }
    }
    position += n2;
    auto it = parts.find(c);
    EXPECT(it != parts.end());
    for (int k : {0, 1, 4, 5})
      if (it->second[k] != expected[k]) {
        char buf[160];
        std::snprintf(buf, sizeof buf, "p %d lag %d block %ld part %d: model %lld, stream %lld", p, lag, c, k,
                      static_cast<long long>(it->second[k]), static_cast<long long>(expected[k]));
        detail = buf;
        return false;
      }
    checked++;
  }
  EXPECT(checked > cycles - 40);
  return true;
}

bool test_tr_campus_parts() {
  for (int p : {8, 64})
    for (int cd_target : {0, -529, 1000})
      if (!tr_campus_parts_stream(p, cd_target)) return false;
  return true;
}

void fft(std::vector<std::complex<double>> &a, bool inverse) {
  const size_t n = a.size();
  for (size_t i = 1, j = 0; i < n; i++) {
    size_t bit = n >> 1;
    for (; j & bit; bit >>= 1) j ^= bit;
    j ^= bit;
    if (i < j) std::swap(a[i], a[j]);
  }
  for (size_t len = 2; len <= n; len <<= 1) {
    const double ang = 2 * M_PI / static_cast<double>(len) * (inverse ? 1 : -1);
    const std::complex<double> step(std::cos(ang), std::sin(ang));
    for (size_t i = 0; i < n; i += len) {
      std::complex<double> w(1);
      for (size_t k = 0; k < len / 2; k++) {
        const auto x = a[i + k], y = a[i + k + len / 2] * w;
        a[i + k] = x + y;
        a[i + k + len / 2] = x - y;
        w *= step;
      }
    }
  }
  if (inverse)
    for (auto &x : a) x /= static_cast<double>(n);
}

// DP-QPSK with a raised-cosine spectrum of roll-off 0.2 at two samples per symbol, delayed by a
// fraction of a symbol, dispersed at 1550 nm and 30.72 GBd, and with a differential group delay
// between principal axes turned by a given angle, as 10-bit samples of rms 96
std::vector<std::array<int, 4>> shaped_qpsk(int n, double cd_ps_nm, double delay, uint32_t seed, double dgd = 0,
                                            double axis = 0) {
  std::mt19937 rng(seed);
  std::vector<std::array<int, 4>> out(n);
  const double baud = 30.72e9, wavelength = 1550e-9, light = 299792458.0;
  std::vector<std::complex<double>> pol[2];
  for (auto &a : pol) {
    a.assign(n, 0.0);
    for (int k = 0; k < n / 2; k++) a[2 * k] = {(rng() & 1) ? 1.0 : -1.0, (rng() & 1) ? 1.0 : -1.0};
    fft(a, false);
  }
  const double ca = std::cos(axis), sa = std::sin(axis);
  for (int m = 0; m < n; m++) {
    const double f = 2.0 * (m < n / 2 ? m : m - n) / n;  // in symbol rates
    const double af = std::fabs(f);
    double h = af <= 0.4 ? 1.0 : (af < 0.6 ? 0.5 * (1 + std::cos(M_PI / 0.2 * (af - 0.4))) : 0.0);
    const double phase = M_PI * wavelength * wavelength / light * cd_ps_nm * 1e-3 * (f * baud) * (f * baud) -
                         2 * M_PI * f * delay;
    const std::complex<double> common = h * std::complex<double>(std::cos(phase), std::sin(phase));
    const std::complex<double> slow(std::cos(2 * M_PI * f * dgd), -std::sin(2 * M_PI * f * dgd));
    const std::complex<double> fast = ca * pol[0][m] + sa * pol[1][m];
    const std::complex<double> late = (-sa * pol[0][m] + ca * pol[1][m]) * slow;
    pol[0][m] = common * (ca * fast - sa * late);
    pol[1][m] = common * (sa * fast + ca * late);
  }
  for (int k = 0; k < 2; k++) {
    auto &a = pol[k];
    fft(a, true);
    double power = 0;
    for (const auto &x : a) power += std::norm(x);
    const double scale = 96.0 / std::sqrt(power / (2.0 * n));
    for (int j = 0; j < n; j++) {
      out[j][2 * k] = static_cast<int>(clamp(std::lround(scale * a[j].real()), -512, 511));
      out[j][2 * k + 1] = static_cast<int>(clamp(std::lround(scale * a[j].imag()), -512, 511));
    }
  }
  return out;
}

struct ToneRun {
  long lock_cycle = -1;
  bool held = true;
  double tone = 0;
  long det_steps = 0;
};

ToneRun tone_run(bool campus, int cd, double delay) {
  const int p = 8, cycles = 4096;
  const auto x = shaped_qpsk(2 * p * cycles, cd, delay, 11);
  Tr tr(p, campus);
  ToneRun r;
  long tones = 0;
  for (int c = 0; c < cycles; c++) {
    tr.present();
    if (tr.sts_lock && r.lock_cycle < 0) r.lock_cycle = c;
    if (!tr.sts_lock && r.lock_cycle >= 0) r.held = false;
    if (tr.tone_valid && c >= cycles / 2) {
      r.tone += tr.tone_mag;
      tones++;
    }
    SampleWord s;
    s.valid = true;
    for (int l = 0; l < 4; l++) {
      s.lane[l].resize(2 * p);
      for (int j = 0; j < 2 * p; j++) s.lane[l][j] = x[2 * p * c + j][l];
    }
    TrIn in;
    in.in = &s;
    in.enable = c > 20;
    in.cd_target = cd;
    tr.clock(in);
  }
  r.tone /= tones;
  r.det_steps = tr.det_steps;
  return r;
}

// the lagged tone at +-1,000 ps/nm locks and has about the size of the plain tone without
// dispersion, where the plain tone nearly vanishes
bool test_tr_campus_tone() {
  const ToneRun plain = tone_run(false, 0, 0.5);
  const ToneRun plain_cd = tone_run(false, 1000, 0.5);
  if (getenv("MODEL_DEBUG"))
    std::printf("plain tone %.0f at 0 ps/nm (lock at cycle %ld), %.0f at 1000 ps/nm\n", plain.tone,
                plain.lock_cycle, plain_cd.tone);
  EXPECT(plain.lock_cycle >= 0 && plain.held);
  EXPECT(plain_cd.tone < 0.3 * plain.tone);
  for (int cd : {1000, -1000, 500})
    for (double delay : {0.0, 0.5}) {
      const ToneRun lagged = tone_run(true, cd, delay);
      if (getenv("MODEL_DEBUG"))
        std::printf("lagged tone %.0f at %d ps/nm, start %.1f symbol, lock at cycle %ld, %ld determinant steps\n",
                    lagged.tone, cd, delay, lagged.lock_cycle, lagged.det_steps);
      EXPECT(lagged.lock_cycle >= 0 && lagged.lock_cycle < 16384 / 8 && lagged.held);
      EXPECT(lagged.tone > 0.5 * plain.tone && lagged.tone < 2 * plain.tone);
    }
  return true;
}

struct Gauss {
  i64 re = 0, im = 0;
  Gauss operator+(const Gauss &o) const { return {re + o.re, im + o.im}; }
  Gauss operator-(const Gauss &o) const { return {re - o.re, im - o.im}; }
  Gauss operator*(const Gauss &o) const { return {re * o.re - im * o.im, re * o.im + im * o.re}; }
  Gauss operator*(i64 k) const { return {re * k, im * k}; }
  Gauss conj() const { return {re, -im}; }
  Gauss times_i() const { return {-im, re}; }
};

// determinant of every loop block against the tone matrix formed from the emitted stream (with the
// cross term in its half-multiplier form), and the mode bit against the votes of the windows
bool tr_determinant_stream(int p, double dgd) {
  Tr tr(p);
  const int nb = p >= 64 ? 1 : 64 / p, t_off = p > 32 ? 16 : 15;
  const int cycles = 131072 / (2 * p);
  const auto x = shaped_qpsk(2 * p * cycles, 0, 0.25, 5, dgd, 0.5);
  std::vector<int> symbols;
  std::vector<bool> modes;
  std::vector<std::array<Gauss, 2>> stream;  // x and y of each detector sample
  std::map<long, std::array<i64, 2>> dets;
  for (int c = 0; c < cycles; c++) {
    tr.present();
    if (tr.out.valid)
      for (int k = 0; k < 2 * (p + 1); k++)
        stream.push_back({Gauss{tr.out.lane[0][k] >> 2, tr.out.lane[1][k] >> 2},
                          Gauss{tr.out.lane[2][k] >> 2, tr.out.lane[3][k] >> 2}});
    SampleWord s;
    s.valid = true;
    for (int l = 0; l < 4; l++) {
      s.lane[l].resize(2 * p);
      for (int j = 0; j < 2 * p; j++) s.lane[l][j] = x[2 * p * c + j][l];
    }
    TrIn in;
    in.in = &s;
    in.enable = c > 20;
    tr.clock(in);
    symbols.push_back(tr.last_symbols);
    modes.push_back(tr.det_mode);
    if (tr.det_block == c - 7 && (c - 7) % nb == nb - 1) dets[(c - 7) / nb] = {tr.last_d_re, tr.last_d_im};
  }

  auto mag = [](i64 w) { return w >= 0 ? w : -1 - w; };
  auto norm1 = [&](const Gauss &g) { return mag(g.re) + mag(g.im); };
  long position = 0, det_blocks = 0;
  Gauss rxy, qxy, cd, ct, u_prev, t_prev;
  i64 rxx = 0, ryy = 0, qxx = 0, qyy = 0, ad = 0, at = 0;
  int count = 0;
  bool mode = false;
  std::map<long, bool> changes;
  long checked_until = 0;
  for (int c = 0; c < cycles - 8; c++) {
    const int n2 = 2 * symbols[c];
    if (position + n2 > static_cast<long>(stream.size())) break;
    auto sample = [&](int j) -> std::array<Gauss, 2> {
      if (j >= n2) return {Gauss{}, Gauss{}};
      if (position + j < 0) return {Gauss{}, Gauss{}};
      return stream[static_cast<size_t>(position + j)];
    };
    qxy = qxy - sample(-1)[0] * sample(0)[1].conj();
    for (int j = 0; j <= 2 * p + 1; j++) {
      const i64 sign = (j & 1) ? -1 : 1;
      const Gauss xj = sample(j)[0], yj = sample(j)[1];
      rxx += sign * (xj * xj.conj()).re;
      ryy += sign * (yj * yj.conj()).re;
      rxy = rxy + xj * yj.conj() * sign;
      const Gauss y_next = j + 1 <= 2 * p + 1 ? sample(j + 1)[1] : Gauss{};
      qxy = qxy + xj * (y_next - sample(j - 1)[1]).conj() * sign;
    }
    for (int j = -1; j <= 2 * p; j++) {
      const i64 sign = (j & 1) ? -1 : 1;
      qxx += sign * (sample(j)[0] * sample(j + 1)[0].conj()).re;
      qyy += sign * (sample(j)[1] * sample(j + 1)[1].conj()).re;
    }
    position += n2;
    if (c % nb != nb - 1) continue;

    const i64 v[8] = {rxx, ryy, rxy.re, rxy.im, qxx, qyy, qxy.re >> 1, qxy.im >> 1};
    int shift = 0;
    for (; shift < 17; shift++) {
      bool fits = true;
      for (i64 k : v) fits = fits && (k >> shift) >= -1024 && (k >> shift) <= 1023;
      if (fits) break;
    }
    i64 n[8];
    for (int k = 0; k < 8; k++) n[k] = v[k] >> shift;
    const Gauss txx{n[0], n[4]}, tyy{n[1], n[5]};
    const Gauss r_xy{n[2], n[3]}, q_xy{n[6], n[7]};
    const Gauss txy = r_xy + q_xy.times_i(), tyx = r_xy.conj() + q_xy.conj().times_i();
    const Gauss det = txx * tyy - txy * tyx;
    auto it = dets.find(c / nb);
    EXPECT(it != dets.end());
    if (it->second[0] != det.re || it->second[1] != det.im) {
      char buf[160];
      std::snprintf(buf, sizeof buf, "p %d loop block %d: model D %lld %lld, matrix D %lld %lld", p, c / nb,
                    static_cast<long long>(it->second[0]), static_cast<long long>(it->second[1]),
                    static_cast<long long>(det.re), static_cast<long long>(det.im));
      detail = buf;
      return false;
    }
    det_blocks++;
    rxx = ryy = qxx = qyy = 0;
    rxy = qxy = Gauss{};

    const Gauss u{det.re >> 13, det.im >> 13}, t = txx + tyy;
    const Gauss pd = u * u_prev.conj(), pt = t * t_prev.conj();
    u_prev = u;
    t_prev = t;
    cd = cd + pd;
    ad += norm1(pd);
    ct = ct + pt;
    at += norm1(pt);
    if ((c / nb) % 32 != 31) continue;
    const bool vote_det = 2 * norm1(cd) >= ad && 8 * norm1(ct) < 3 * at;
    const bool vote_sum = 2 * norm1(ct) >= at;
    if (vote_det) count = std::min(count + 1, 3);
    else if (vote_sum || !mode) count = std::max(count - 1, 0);
    if (count == 3) mode = true;
    if (count == 0) mode = false;
    changes[c + t_off + 7] = mode;
    checked_until = c + t_off + 7;
    cd = ct = Gauss{};
    ad = at = 0;
  }

  bool expected = false;
  long det_cycles = 0;
  for (long t = 0; t <= checked_until && t < cycles; t++) {
    auto ch = changes.find(t);
    if (ch != changes.end()) expected = ch->second;
    if (modes[t] != expected) {
      char buf[120];
      std::snprintf(buf, sizeof buf, "p %d cycle %ld: mode bit %d, votes give %d", p, t, static_cast<int>(modes[t]),
                    static_cast<int>(expected));
      detail = buf;
      return false;
    }
    det_cycles += expected;
  }
  if (getenv("MODEL_DEBUG"))
    std::printf("p %d dgd %.2f: %ld loop blocks, %ld of %ld cycles in determinant mode, lock %d\n", p, dgd,
                det_blocks, det_cycles, checked_until, static_cast<int>(tr.sts_lock));
  EXPECT(det_blocks > cycles / nb - 40);
  EXPECT(dgd == 0.5 ? det_cycles > checked_until / 2 : det_cycles == 0);
  return true;
}

bool test_tr_determinant() {
  for (int p : {8, 64})
    for (double dgd : {0.5, 0.0})
      if (!tr_determinant_stream(p, dgd)) return false;
  return true;
}

// the loop locks on the determinant where differential group delay cancels the summed tone, and
// stays on the summed tone elsewhere
bool test_tr_dgd_lock() {
  const int p = 8, cycles = 8192;
  for (double dgd : {0.5, 2.5, 0.0, 1.23}) {
    const auto x = shaped_qpsk(2 * p * cycles, 0, 0.25, 13, dgd, 0.5);
    Tr tr(p);
    long lock = -1, lost = 0;
    for (int c = 0; c < cycles; c++) {
      tr.present();
      if (tr.sts_lock && lock < 0) lock = c;
      if (!tr.sts_lock && lock >= 0 && c > cycles / 2) lost++;
      SampleWord s;
      s.valid = true;
      for (int l = 0; l < 4; l++) {
        s.lane[l].resize(2 * p);
        for (int j = 0; j < 2 * p; j++) s.lane[l][j] = x[2 * p * c + j][l];
      }
      TrIn in;
      in.in = &s;
      in.enable = c > 20;
      tr.clock(in);
    }
    const bool half_odd = dgd == 0.5 || dgd == 2.5;
    if (getenv("MODEL_DEBUG"))
      std::printf("dgd %.2f: lock at cycle %ld, %ld unlocked cycles in the second half, mode %d, %ld determinant steps\n",
                  dgd, lock, lost, static_cast<int>(tr.det_mode), tr.det_steps);
    EXPECT(lock >= 0 && lost == 0 && tr.sts_lock);
    EXPECT(tr.det_mode == half_odd);
    EXPECT(half_odd ? tr.det_steps > 0 : tr.det_steps == 0);
  }
  return true;
}

// campus at the lag of +-1,000 ps/nm locks on the determinant where differential group delay of 2.5
// symbols cancels the summed tone, with the principal states at 45 degrees, where the determinant
// of lagged power parts alone vanishes too
bool test_tr_campus_dgd_lock() {
  const int p = 8, cycles = 8192;
  for (int cd : {1000, -1000})
    for (double axis : {M_PI / 4, M_PI / 8}) {
      const auto x = shaped_qpsk(2 * p * cycles, cd, 0.25, 17, 2.5, axis);
      Tr tr(p, true);
      long lock = -1, lost = 0;
      for (int c = 0; c < cycles; c++) {
        tr.present();
        if (tr.sts_lock && lock < 0) lock = c;
        if (!tr.sts_lock && lock >= 0) lost++;
        SampleWord s;
        s.valid = true;
        for (int l = 0; l < 4; l++) {
          s.lane[l].resize(2 * p);
          for (int j = 0; j < 2 * p; j++) s.lane[l][j] = x[2 * p * c + j][l];
        }
        TrIn in;
        in.in = &s;
        in.enable = c > 20;
        in.cd_target = cd & 0xffff;
        tr.clock(in);
      }
      if (getenv("MODEL_DEBUG"))
        std::printf("cd %d axis %.3f: lag %d, lock at cycle %ld, %ld unlocked cycles after it, mode %d, %ld determinant steps\n",
                    cd, axis, tr.lag, lock, lost, static_cast<int>(tr.det_mode), tr.det_steps);
      EXPECT(tr.lag == 15);
      EXPECT(lock >= 0 && lock < 32768 / p && lost == 0);
      EXPECT(tr.det_mode && tr.det_steps > 0);
    }
  return true;
}

// the centre spike passes the on-time samples with a gain of 4 (511 / 128 on the finer grid of 31
// taps) and a delay of D symbols
bool test_eq_spike() {
  for (int ntaps : {15, 31}) {
    int p = 8, w = 9;
    Eq eq(p, ntaps);
    int d = (ntaps - 3) / 4;
    int lat = eq_latency(ntaps);
    const int shift = eq_out_shift(ntaps);
    auto gain = [&](int v) { return (spike_tap(ntaps) * v + (1 << (shift - 1))) >> shift; };
    std::map<uint32_t, int> sym;
    std::map<long, uint32_t> sent;
    Grid g;
    CommitBus cmt;
    TapSet none;
    std::mt19937 rng(11);
    uint32_t index = 0;
    int seen = 0;
    for (long c = 0; c < 60; c++) {
      eq.present();
      if (eq.out.valid) {
        EXPECT(sent.count(c - lat) && sent[c - lat] == eq.out.index);
        for (int m = 0; m < w; m++) {
          long s = static_cast<long>(eq.out.index) + m - d;
          int ref = s >= 0 ? gain(sym[static_cast<uint32_t>(s)]) : 0;
          EXPECT(eq.out.xi[m] == ref);
          EXPECT(eq.out.yq[m] == ref);
          EXPECT(eq.out.xq[m] == (s >= 0 ? gain(sym[static_cast<uint32_t>(s)]) : 0));
        }
        seen++;
      }
      TrBeat b;
      b.valid = (c % 5) != 3;
      b.index = index;
      for (auto &l : b.lane) l.assign(2 * w, 0);
      if (b.valid) {
        for (int m = 0; m < w; m++) {
          int v = static_cast<int>(rng() % 1000) - 500;
          sym[index + m] = v;
          for (auto &l : b.lane) {
            l[2 * m] = v;
            l[2 * m + 1] = static_cast<int>(rng() % 1000) - 500;
          }
        }
        sent[c] = index;
        index += w;
      }
      EqIn in;
      in.tr = &b;
      in.taps = &none;
      in.grid = &g;
      in.cmt = &cmt;
      eq.clock(in);
    }
    EXPECT(seen > 30);
    EXPECT(eq.tapset == 0);
  }
  return true;
}

bool test_eqa_errors() {
  // a unit-energy QPSK point has no CMA error
  Cplx c = Eqa::blind_error(1, 0, 362, 362);
  EXPECT(std::labs(c.re) <= 3 && std::labs(c.im) <= 3);
  // a point at twice the radius pushes outward with the documented scale
  c = Eqa::blind_error(1, 0, 724, 0);
  int64_t e = (724LL * 724 - 262144 + 256) >> 9;
  EXPECT(c.re == ((e * 724 + 64) >> 7) && c.im == 0);
  // saturation is symmetric
  c = Eqa::blind_error(1, 1, 2047, -2047);
  EXPECT(c.re == 32767 && c.im == 32767);
  c = Eqa::dd_error(370, -350, 362, -362);
  EXPECT(c.re == 32 && c.im == -48);
  return true;
}

// a singular window (both outputs on one source) pulses the event 8 cycles after its last beat
bool test_eqa_singularity() {
  for (int same = 0; same < 2; same++) {
    int p = 8, w = 9;
    Eqa eqa(p, 15);
    Grid g;
    CommitBus cmt;
    std::mt19937 rng(4);
    TrBeat tr;
    tr.valid = false;
    for (auto &l : tr.lane) l.assign(2 * w, 0);
    SymBeat none;
    none.resize(w);
    long last_beat = -1, evt = -1, load = -1, window_end = -1, verdict = -1;
    bool separated = false;
    int beats = 0;
    for (long c = 0; c < 1100; c++) {
      eqa.present();
      if (eqa.evt_sing) evt = c;
      if (eqa.taps_load && evt >= 0 && load < 0) load = c;
      SymBeat eq;
      eq.resize(w);
      eq.valid = c >= 2 && beats < 1024;
      eq.index = static_cast<uint32_t>(beats * w);
      for (int m = 0; m < w; m++) {
        eq.xi[m] = static_cast<int>(rng() % 2) ? 362 : -362;
        eq.xq[m] = static_cast<int>(rng() % 2) ? 362 : -362;
        eq.yi[m] = same ? eq.xi[m] : (static_cast<int>(rng() % 2) ? 362 : -362);
        eq.yq[m] = same ? eq.xq[m] : (static_cast<int>(rng() % 2) ? 362 : -362);
      }
      if (eq.valid) {
        beats++;
        last_beat = c;
        if (beats == 256) window_end = c;
      }
      EqaIn in;
      in.tr = &tr;
      in.eq = &eq;
      in.fb = &none;
      in.mode = 1;
      in.grid = &g;
      in.cmt = &cmt;
      eqa.clock(in);
      if (eqa.separation_verdicts == 1 && verdict < 0) {
        verdict = c;
        separated = eqa.separated();
      }
    }
    // the first separation verdict holds from cycle E + 8 of its 256-beat window
    EXPECT(verdict == window_end + 8 && separated == !same);
    if (same) {
      EXPECT(evt == last_beat + 8 && load == last_beat + 9 && eqa.sts_sing_count == 1);
    } else {
      EXPECT(evt < 0 && eqa.sts_sing_count == 0);
    }
  }
  return true;
}

// the matched-filter start is the roll-off 0.2 root-raised-cosine pulse at half-symbol offsets,
// scaled to a sum of 256, and an initialization loads it with the active count applied
bool test_eqa_matched_start() {
  auto rrc = [](double t) {
    const double b = 0.2;
    if (std::fabs(t) < 1e-12) return 1 - b + 4 * b / M_PI;
    if (std::fabs(std::fabs(t) - 1 / (4 * b)) < 1e-12)
      return b / std::sqrt(2.0) * ((1 + 2 / M_PI) * std::sin(M_PI / (4 * b)) + (1 - 2 / M_PI) * std::cos(M_PI / (4 * b)));
    return (std::sin(M_PI * t * (1 - b)) + 4 * b * t * std::cos(M_PI * t * (1 + b))) /
           (M_PI * t * (1 - (4 * b * t) * (4 * b * t)));
  };
  for (int ntaps : {15, 31}) {
    int c = (ntaps - 1) / 2;
    double sum = 0;
    for (int t = 0; t < ntaps; t++) sum += rrc((t - c) / 2.0);
    const double unit = ntaps > 15 ? 512 : 256;
    for (int d = 0; d <= c; d++) EXPECT(Eqa::matched_tap(ntaps, d) == std::lround(unit * rrc(d / 2.0) / sum));

    int p = 8, w = 9;
    Eqa eqa(p, ntaps);
    Grid g;
    SymBeat none;
    none.resize(w);
    TrBeat tr;
    for (auto &l : tr.lane) l.assign(2 * w, 0);
    long load = -1;
    for (long cyc = 0; cyc < 10; cyc++) {
      eqa.present();
      if (eqa.taps_load) {
        load = cyc;
        for (int t = 0; t < ntaps; t++) {
          bool on = tap_active(t, ntaps, 9);
          EXPECT(eqa.taps[t][0].re == (on ? Eqa::matched_tap(ntaps, std::abs(t - c)) : 0));
          EXPECT(eqa.taps[t][3].re == eqa.taps[t][0].re);
          for (int f = 0; f < 4; f++) EXPECT(eqa.taps[t][f].im == 0 && (f == 0 || f == 3 || eqa.taps[t][f].re == 0));
        }
      }
      CommitBus cmt;
      cmt.now = cyc == 2;
      cmt.ntaps = 9;
      EqaIn in;
      in.tr = &tr;
      in.eq = &none;
      in.fb = &none;
      in.init = cyc == 5;
      in.grid = &g;
      in.cmt = &cmt;
      eqa.clock(in);
    }
    EXPECT(load == 6);
  }
  return true;
}

// an input beat of random samples from -amplitude to amplitude - 1
void fill_random(TrBeat &tr, uint32_t index, int w, int amplitude, std::mt19937 &rng) {
  tr.valid = true;
  tr.index = index;
  for (auto &l : tr.lane) {
    l.resize(2 * w);
    for (auto &v : l) v = static_cast<int>(rng() % (2 * amplitude)) - amplitude;
  }
}

// random interpolator beats, equalizer beats of random QPSK-like points 15 cycles later, and
// their decisions fed back 26 cycles after that, for the decision-directed tests. Samples of
// +-200 give a mean square of about 13,300, where n = 0.
struct DdFeed {
  DdFeed(int width, unsigned seed, int amplitude = 200) : w(width), a(amplitude), rng(seed) {}

  void beats(long c, TrBeat &tr, SymBeat &eq, SymBeat &fb) {
    fill_random(tr, static_cast<uint32_t>(c * w), w, a, rng);
    sent_tr[c] = tr.index;
    eq.resize(w);
    fb.resize(w);
    eq.valid = c >= 15;
    if (eq.valid) {
      eq.index = sent_tr[c - 15];
      for (int m = 0; m < w; m++) {
        eq.xi[m] = (rng() & 1) ? 300 : -300;
        eq.xq[m] = (rng() & 1) ? 300 : -300;
        eq.yi[m] = (rng() & 1) ? 340 : -340;
        eq.yq[m] = (rng() & 1) ? 340 : -340;
      }
      sent_eq[c] = eq;
    }
    if (sent_eq.count(c - 26)) {
      fb = sent_eq[c - 26];
      for (auto *v : {&fb.xi, &fb.xq, &fb.yi, &fb.yq})
        for (int &x : *v) x = x > 0 ? 362 : -362;
      sent_eq.erase(c - 26);
    }
  }

  int w, a;
  std::mt19937 rng;
  std::map<long, uint32_t> sent_tr;
  std::map<long, SymBeat> sent_eq;
};

// the gain follows the error power of DD periods only, every change of error type opens a new
// period, and DD blocks take the tracking step while seq_eqa_track is high
bool test_eqa_dd_gain() {
  int p = 8, w = 9;
  Eqa eqa(p, 15);
  Grid g;
  CommitBus cmt;
  DdFeed feed(w, 12);
  int last_power = 0, judged = 0;
  long power_change = -1;
  int gain_before = 16384;
  long third_close = -1;
  for (long c = 0; c < 3900; c++) {
    eqa.present();
    if (eqa.sts_err_power != last_power) {
      power_change = c;
      gain_before = eqa.dd_gain;
      last_power = eqa.sts_err_power;
    }
    TrBeat tr;
    SymBeat eq, fb;
    feed.beats(c, tr, eq, fb);
    EqaIn in;
    in.tr = &tr;
    in.eq = &eq;
    in.fb = &fb;
    in.mode = c >= 1500 && c < 2700 ? 1 : 3;
    in.track = c >= 3000;
    in.grid = &g;
    in.cmt = &cmt;
    eqa.clock(in);

    if (c > 1200 && c < 1400) EXPECT(eqa.last_shift == 6);
    if (c > 3010) EXPECT(eqa.last_shift == 10);
    if (power_change >= 0 && c == power_change) EXPECT(eqa.dd_gain == gain_before);
    if (power_change >= 0 && c == power_change + 1) {
      int expect = last_power >= 8192 ? 8192 : 16384 - last_power;
      // the second period is the CMA one and leaves the gain
      if (judged == 2) third_close = power_change;
      if (judged == 1) {
        EXPECT(expect != gain_before && eqa.dd_gain == gain_before);
      } else {
        EXPECT(eqa.dd_gain == expect);
      }
      judged++;
    }
  }
  // the DD period open at the switch to CMA is dropped, and the CMA blocks read from cycle 1505
  // close one period. The first DD block is read in cycle 2701, and its period shows 1,023 reads
  // and 5 cycles later.
  EXPECT(judged == 3 && third_close == 2701 + 1023 + 5 && eqa.dd_gain < 16384);
  return true;
}

// CMA converges on separated constant-modulus outputs, then RDE from cycle 4622 and DD from cycle
// 7000. Each change of error type opens a new period and keeps the flag. The DD errors grow
// fourfold from period to period, so every DD period reads as a rise, and only the fourth clears
// the flag.
bool test_eqa_type_change() {
  const int p = 8, w = 9;
  const long rde_from = 4622, dd_from = 7000;
  Eqa eqa(p, 15);
  Grid g;
  CommitBus cmt;
  std::mt19937 rng(31);
  std::map<long, TrBeat> sent;
  std::map<long, SymBeat> outputs;
  std::vector<long> rises, falls, judged;
  std::vector<int> dd_powers;
  bool before = false;
  long periods = 0;
  for (long c = 0; c < dd_from + 4096 + 100; c++) {
    eqa.present();
    if (eqa.sts_converged != before) (eqa.sts_converged ? rises : falls).push_back(c);
    before = eqa.sts_converged;
    TrBeat tr;
    fill_random(tr, static_cast<uint32_t>(c * w), w, 100, rng);
    sent[c] = tr;
    SymBeat eq, fb;
    eq.resize(w);
    fb.resize(w);
    eq.valid = c >= 15;
    if (eq.valid) {
      eq.index = sent[c - 15].index;
      sent.erase(c - 15);
      for (int m = 0; m < w; m++) {
        eq.xi[m] = (rng() & 1) ? 362 : -362;
        eq.xq[m] = (rng() & 1) ? 362 : -362;
        eq.yi[m] = (rng() & 1) ? 362 : -362;
        eq.yq[m] = (rng() & 1) ? 362 : -362;
      }
      outputs[c] = eq;
    }

    // decisions 26 cycles after the output, 16, 32, 64 and 128 below it in DD periods 1 to 4
    if (outputs.count(c - 26)) {
      fb = outputs[c - 26];
      const int offset = c >= dd_from ? 16 << std::min<long>((c - dd_from) / 1024, 3) : 0;
      for (auto *v : {&fb.xi, &fb.xq, &fb.yi, &fb.yq})
        for (int &x : *v) x = x > 0 ? 362 - offset : offset - 362;
      outputs.erase(c - 26);
    }
    EqaIn in;
    in.tr = &tr;
    in.eq = &eq;
    in.fb = &fb;
    in.mode = c < rde_from ? 1 : c < dd_from ? 2 : 3;
    in.grid = &g;
    in.cmt = &cmt;
    in.div_thresh = 0x4000;
    eqa.clock(in);
    if (eqa.period_ends != periods) {
      periods = eqa.period_ends;
      judged.push_back(c);
      if (c > dd_from) dd_powers.push_back(eqa.period_power);
    }
  }
  if (getenv("MODEL_DEBUG")) {
    for (long r : rises) std::printf("converged rises in cycle %ld\n", r);
    for (long f : falls) std::printf("converged falls in cycle %ld\n", f);
    for (long j : judged) std::printf("period judged in cycle %ld\n", j);
    for (int v : dd_powers) std::printf("DD period error power %d\n", v);
  }
  EXPECT(eqa.sts_rollback_count == 0 && eqa.kicks == 0 && eqa.sts_sing_count == 0);

  // CMA blocks are read from cycle 20 and the fourth period is the first plateau
  EXPECT(rises.size() == 1 && rises[0] == 20 + 4 * 1024 - 1 + 7);

  // the CMA period open at the switch is dropped, and the first RDE period closes 1,024 RDE
  // blocks after the first, read in cycle rde_from + 5
  auto next_judged = [&](long from) {
    for (long j : judged)
      if (j >= from) return j;
    return -1L;
  };
  EXPECT(next_judged(rde_from) == rde_from + 5 + 1023 + 6);

  // the RDE period open at the switch to DD is dropped, and the DD periods follow from cycle dd_from + 1
  EXPECT(next_judged(dd_from) == dd_from + 1 + 1023 + 6);
  EXPECT(dd_powers.size() == 4);
  for (size_t k = 1; k < dd_powers.size(); k++) EXPECT(dd_powers[k] > dd_powers[k - 1] + (dd_powers[k - 1] >> 1));
  EXPECT(falls.size() == 1 && falls[0] == dd_from + 1 + 4 * 1024 - 1 + 7);
  return true;
}

// a 16QAM tracking block steps two shifts below mu_track (one with 31 taps) but not below
// min(mu, mu_track), and the settings are those stored with the input beat, not those active at
// the read
bool test_eqa_tracking_step() {
  EXPECT(Eqa::step_shift(false, 0, 6, 10, 15) == 6);
  EXPECT(Eqa::step_shift(false, 1, 6, 10, 15) == 6);
  EXPECT(Eqa::step_shift(true, 0, 6, 10, 15) == 10);
  EXPECT(Eqa::step_shift(true, 0, 9, 7, 15) == 7);
  EXPECT(Eqa::step_shift(true, 1, 6, 10, 15) == 8);
  EXPECT(Eqa::step_shift(true, 1, 9, 10, 15) == 9);
  EXPECT(Eqa::step_shift(true, 1, 6, 7, 15) == 6);
  EXPECT(Eqa::step_shift(true, 1, 12, 10, 15) == 10);
  EXPECT(Eqa::step_shift(true, 1, 15, 15, 15) == 15);
  EXPECT(Eqa::step_shift(true, 1, 0, 1, 15) == 0);
  EXPECT(Eqa::step_shift(true, 0, 6, 10, 31) == 10);
  EXPECT(Eqa::step_shift(true, 1, 6, 10, 31) == 9);
  EXPECT(Eqa::step_shift(true, 1, 9, 10, 31) == 9);
  EXPECT(Eqa::step_shift(true, 1, 6, 7, 31) == 6);
  EXPECT(Eqa::step_shift(true, 1, 0, 1, 31) == 0);

  // settings changed with cmt_now while DD blocks run
  struct Phase {
    long from;
    int mod, mu, mu_track;
  };
  const Phase phases[] = {{0, 1, 6, 10}, {800, 1, 9, 10}, {1200, 0, 6, 10}, {1600, 1, 6, 7}, {2000, 1, 7, 15}};
  int p = 8, w = 9;
  Eqa eqa(p, 15);
  Grid g;
  DdFeed feed(w, 31);
  long checked = 0;
  for (long c = 0; c < 2400; c++) {
    eqa.present();
    CommitBus cmt;
    for (const Phase &ph : phases)
      if (ph.from == c) {
        cmt.now = true;
        cmt.mod = ph.mod;
        cmt.ntaps = 15;
        cmt.mu = ph.mu;
        cmt.mu_track = ph.mu_track;
      }
    TrBeat tr;
    SymBeat eq, fb;
    feed.beats(c, tr, eq, fb);
    EqaIn in;
    in.tr = &tr;
    in.eq = &eq;
    in.fb = &fb;
    in.mode = 3;
    in.track = c >= 300;
    in.grid = &g;
    in.cmt = &cmt;
    i64 used = eqa.used_blocks;
    eqa.clock(in);
    if (eqa.used_blocks == used) continue;

    // a block read in cycle c has the input beat of cycle c - 42
    int expect = -1;
    if (c > 100 && c < 290) expect = 6;
    if (c > 345 && c < 840) expect = 8;
    if (c > 850 && c < 1240) expect = 9;
    if (c > 1250 && c < 1640) expect = 10;
    if (c > 1650 && c < 2040) expect = 6;
    if (c > 2050) expect = 13;
    if (expect < 0) continue;
    EXPECT(eqa.last_shift == expect);
    checked++;
  }
  EXPECT(checked > 2000);
  return true;
}

// the level window sums the squares of symbol lane 0 over 2048 / P beats, and n follows four
// cycles after the last beat
bool test_eqa_input_level() {
  EXPECT(Eqa::level_class(11584) == -1 && Eqa::level_class(11585) == 0);
  EXPECT(Eqa::level_class(23169) == 0 && Eqa::level_class(23170) == 1);
  EXPECT(Eqa::level_class(46340) == 1 && Eqa::level_class(46341) == 2);
  struct Case {
    int p, low, high, raised, expect;
  };
  // 444 samples of 153 among 2048 give M = 23,170 and 443 give 23,169, 69 of 216 among 256
  // give 46,341 and 68 give 46,339, 1,296 of 108 among 2048 give 11,585 and 1,295 give 11,584
  for (Case k : {Case{8, 152, 153, 444, 1}, Case{8, 152, 153, 443, 0}, Case{64, 215, 216, 69, 2},
                 Case{64, 215, 216, 68, 1}, Case{8, 107, 108, 1296, 0}, Case{8, 107, 108, 1295, -1},
                 Case{16, 100, 100, 0, -1}}) {
    const int w = k.p + 1, beats = 2048 / k.p;
    Eqa eqa(k.p, 15);
    Grid g;
    CommitBus cmt;
    SymBeat none;
    none.resize(w);
    int sent = 0, samples = 0;
    long last = -1;
    for (long c = 0; c < 3 * beats; c++) {
      eqa.present();
      TrBeat tr;
      tr.valid = c % 4 != 2 && sent < beats;
      tr.index = static_cast<uint32_t>(sent * w);
      for (int l = 0; l < 4; l++) {
        tr.lane[l].assign(2 * w, 500);
        for (int s = 0; s < 2; s++) tr.lane[l][s] = (samples + 2 * l + s < k.raised ? k.high : k.low) * (s ? -1 : 1);
      }
      if (tr.valid) {
        samples += 8;
        if (++sent == beats) last = c;
      }
      EqaIn in;
      in.tr = &tr;
      in.eq = &none;
      in.fb = &none;
      in.grid = &g;
      in.cmt = &cmt;
      eqa.clock(in);
      EXPECT(eqa.level_shift() == (last >= 0 && c >= last + 4 ? k.expect : 0));
    }
  }
  return true;
}

// a window with a beat of eight zero samples leaves n as it was
bool test_eqa_level_gap() {
  const int p = 8, w = 9, beats = 2048 / p;
  Eqa eqa(p, 15);
  Grid g;
  CommitBus cmt;
  SymBeat none;
  none.resize(w);
  for (long c = 0; c < 2 * beats + 8; c++) {
    eqa.present();
    TrBeat tr;
    tr.valid = c < 2 * beats;
    tr.index = static_cast<uint32_t>(c * w);
    const int value = c == beats + 44 ? 0 : c < beats ? 100 : 216;
    for (int l = 0; l < 4; l++) {
      tr.lane[l].assign(2 * w, 500);
      tr.lane[l][0] = value;
      tr.lane[l][1] = -value;
    }
    EqaIn in;
    in.tr = &tr;
    in.eq = &none;
    in.fb = &none;
    in.grid = &g;
    in.cmt = &cmt;
    eqa.clock(in);
    EXPECT(eqa.level_shift() == (c >= beats + 3 ? -1 : 0));
  }
  return true;
}

// below the n = 0 band a block takes one shift less, and a step of 0 stays 0
bool test_eqa_level_low() {
  int p = 8, w = 9;
  Eqa eqa(p, 15);
  Grid g;
  DdFeed feed(w, 12, 100);
  long checked = 0;
  for (long c = 0; c < 1600; c++) {
    eqa.present();
    CommitBus cmt;
    if (c == 0 || c == 800) {
      cmt.now = true;
      cmt.ntaps = 15;
      cmt.mu = c == 0 ? 6 : 0;
      cmt.mu_track = 10;
    }
    TrBeat tr;
    SymBeat eq, fb;
    feed.beats(c, tr, eq, fb);
    EqaIn in;
    in.tr = &tr;
    in.eq = &eq;
    in.fb = &fb;
    in.mode = 3;
    in.grid = &g;
    in.cmt = &cmt;
    i64 used = eqa.used_blocks;
    eqa.clock(in);
    if (eqa.used_blocks == used) continue;

    // the first window ends with the beat of cycle 255, and n is -1 from cycle 259
    int expect = -1;
    if (c > 100 && c < 259) expect = 6;
    if (c > 259 && c < 840) expect = 5;
    if (c > 850) expect = 0;
    if (expect < 0) continue;
    EXPECT(eqa.level_shift() == (c < 259 ? 0 : -1));
    EXPECT(eqa.last_shift == expect);
    checked++;
  }
  EXPECT(checked > 1400);
  return true;
}

// seq_eqa_init scales the start set by the level shift of its own cycle, in metro and in campus
// (there after the conjugation of a negative setting); at P = 8 samples of A on lane 0 give M = A^2
bool test_eqa_level_start() {
  const int p = 8, w = 9, beats = 2048 / p;
  const int cd = -700;
  struct Level {
    int n, amplitude, gain;
  };
  for (int ntaps : {15, 31}) {
    const int c = (ntaps - 1) / 2;
    for (Level lv : {Level{-1, 100, 362}, Level{0, 128, 256}, Level{1, 180, 181}, Level{2, 250, 128}}) {
      EXPECT(lv.gain == std::lround(256 * std::pow(2.0, -lv.n / 2.0)) && Eqa::start_gain(lv.n) == lv.gain);
      auto scaled = [](i64 v, int gain) { return clamp(static_cast<i64>(std::floor((v * gain + 128) / 256.0)), -511, 511); };
      auto start = [&](int d) {
        return ntaps == 15 ? Cplx{Eqa::matched_tap(15, d), 0} : Eqa::start_tap(cd, d);
      };
      Eqa eqa(p, ntaps);
      Grid g;
      CommitBus cmt;
      SymBeat none;
      none.resize(w);
      // the last beat of the window is presented in cycle 255, so n changes in cycle 259
      const long first_init = beats + 2;
      int loads = 0, rounding_differs = 0;
      for (long cyc = 0; cyc < beats + 8; cyc++) {
        eqa.present();
        if (eqa.taps_load) {
          EXPECT(cyc == first_init + 1 || cyc == first_init + 2);
          const int gain = cyc == first_init + 1 ? 256 : lv.gain;
          for (int t = 0; t < ntaps; t++) {
            const Cplx v = start(std::abs(t - c));
            const Cplx want{scaled(v.re, gain), scaled(v.im, gain)};
            EXPECT(eqa.taps[t][0].re == want.re && eqa.taps[t][0].im == want.im);
            EXPECT(eqa.taps[t][3].re == want.re && eqa.taps[t][3].im == want.im);
            for (int f : {1, 2}) EXPECT(eqa.taps[t][f].re == 0 && eqa.taps[t][f].im == 0);
            if (ntaps == 31 && want.im != -scaled(-v.im, gain)) rounding_differs++;
          }
          loads++;
        }
        TrBeat tr;
        tr.valid = cyc < beats;
        tr.index = static_cast<uint32_t>(cyc * w);
        for (int l = 0; l < 4; l++) {
          tr.lane[l].assign(2 * w, 500);
          tr.lane[l][0] = lv.amplitude;
          tr.lane[l][1] = -lv.amplitude;
        }
        EqaIn in;
        in.tr = &tr;
        in.eq = &none;
        in.fb = &none;
        in.grid = &g;
        in.cmt = &cmt;
        in.init = cyc == first_init || cyc == first_init + 1;
        in.cd_target = cd & 0xffff;
        eqa.clock(in);
        EXPECT(eqa.level_shift() == (cyc >= beats + 3 ? lv.n : 0));
      }
      EXPECT(loads == 2);
      // at n = 2 an odd imaginary part rounds differently when conjugated after the scaling
      if (ntaps == 31 && lv.n == 2) EXPECT(rounding_differs > 0);
    }
  }
  return true;
}

// the first level after seq_eqa_init initializes again with the new n, once after reset: the
// first window (beats of cycles 0 to 255, n = 1) sets n in cycle 259 and the second (n = 2) in 515
struct FirstLevelCase {
  const char *name;
  std::vector<long> inits;
  long reset;  // cycle of a reset, -1 for none
  bool cma;    // CMA blocks from cycle 20
  std::vector<std::pair<long, int>> loads;  // start set loads and the n of each
};

bool first_level_run(int ntaps, const FirstLevelCase &k) {
  const int p = 8, w = 9, first_level = 259, second_level = 515;
  const int c = (ntaps - 1) / 2;
  auto scaled = [](i64 v, int n) {
    return clamp(static_cast<i64>(std::floor((v * Eqa::start_gain(n) + 128) / 256.0)), -511, 511);
  };
  auto setting = [](long cyc) { return cyc < 200 ? -700 : 500; };
  const bool before_level = !k.inits.empty() && k.inits.front() < first_level && k.reset < 0;
  Eqa eqa(p, ntaps);
  Grid g;
  CommitBus cmt;
  std::mt19937 rng(7);
  std::map<long, uint32_t> sent;
  int starts = 0;
  long offset = 0, block_load = -1;
  for (long cyc = 0; cyc < 700; cyc++) {
    if (cyc == k.reset) {
      eqa.reset();
      offset = cyc;
    }
    const long local = cyc - offset;
    const bool init = std::count(k.inits.begin(), k.inits.end(), cyc) > 0;
    eqa.present(init);
    if (eqa.taps_load) {
      auto want = std::find_if(k.loads.begin(), k.loads.end(), [&](const auto &l) { return l.first == cyc; });
      if (want == k.loads.end()) {
        // otherwise only blocks load, the first 15 cycles after an initialization
        EXPECT(k.cma);
        for (const auto &l : k.loads) EXPECT(cyc < l.first || cyc >= l.first + 15);
        if (cyc > first_level && block_load < 0) block_load = cyc;
      } else {
        // the start set of the n and the setting of the cycle before
        for (int t = 0; t < ntaps; t++) {
          const int d = std::abs(t - c);
          const Cplx v = ntaps == 15 ? Cplx{Eqa::matched_tap(15, d), 0} : Eqa::start_tap(setting(cyc - 1), d);
          EXPECT(eqa.taps[t][0].re == scaled(v.re, want->second) && eqa.taps[t][0].im == scaled(v.im, want->second));
          EXPECT(eqa.taps[t][3].re == eqa.taps[t][0].re && eqa.taps[t][3].im == eqa.taps[t][0].im);
          for (int f : {1, 2}) EXPECT(eqa.taps[t][f].re == 0 && eqa.taps[t][f].im == 0);
        }
        starts++;
      }
    }

    // lane 0 at +-180 and then +-250 gives M = 32,400 (n = 1) and 62,500 (n = 2)
    TrBeat tr;
    fill_random(tr, static_cast<uint32_t>(cyc * w), w, 400, rng);
    const int a = local < 256 ? 180 : 250;
    for (int l = 0; l < 4; l++) {
      tr.lane[l][0] = a;
      tr.lane[l][1] = -a;
    }
    sent[cyc] = tr.index;
    SymBeat eq, none;
    eq.resize(w);
    none.resize(w);
    eq.valid = cyc >= 15;
    if (eq.valid) {
      eq.index = sent[cyc - 15];
      for (auto *v : {&eq.xi, &eq.xq, &eq.yi, &eq.yq})
        for (int &x : *v) x = (rng() & 1) ? 300 : -300;
    }
    EqaIn in;
    in.tr = &tr;
    in.eq = &eq;
    in.fb = &none;
    in.mode = k.cma && cyc >= 20 ? 1 : 0;
    in.grid = &g;
    in.cmt = &cmt;
    in.init = init;
    in.cd_target = setting(cyc) & 0xffff;
    const int open = eqa.period_blocks();
    eqa.clock(in);

    // the level start flushes the open period and takes cd_held like seq_eqa_init
    if (k.cma && cyc == first_level) EXPECT(open > 0 && eqa.period_blocks() == 0);
    if (ntaps == 31 && before_level && cyc >= first_level) EXPECT(eqa.cd_held() == 500);
    EXPECT(eqa.level_shift() == (local >= second_level ? 2 : local >= first_level ? 1 : 0));
  }
  EXPECT(starts == static_cast<int>(k.loads.size()));
  EXPECT(eqa.level_starts == (before_level ? 1 : 0));
  if (k.cma) EXPECT(block_load == first_level + 16);
  return true;
}

bool test_eqa_first_level() {
  const long level = 259;
  const std::vector<FirstLevelCase> cases = {
      {"init before", {100}, -1, false, {{101, 0}, {level + 1, 1}}},
      {"no init", {}, -1, false, {}},
      {"init after", {300}, -1, false, {{301, 1}}},
      {"init before and in L", {100, level}, -1, false, {{101, 0}, {level + 1, 1}}},
      {"init only in L", {level}, -1, false, {{level + 1, 1}}},
      {"reset after init", {100}, 150, false, {{101, 0}}},
      {"init before, CMA", {100}, -1, true, {{101, 0}, {level + 1, 1}}},
  };
  for (int ntaps : {15, 31})
    for (const FirstLevelCase &k : cases)
      if (!first_level_run(ntaps, k)) {
        detail += std::string(" (") + k.name + ", " + std::to_string(ntaps) + " taps)";
        return false;
      }
  return true;
}

// moves of the lagging and the leading output for a skew d, from the table of the alignment
std::pair<int, int> shift_moves(int ntaps, int d) {
  const int mag = std::abs(d);
  if (mag == 0 || mag > 7) return {0, 0};
  if (mag <= (ntaps - 1) / 4) return {mag, 0};
  return {(mag + 1) >> 1, mag >> 1};
}

// a request is taken in the cycle after it is seen, moves both filters of the lagging output by
// 2a taps towards tap 0 and both of the leading one by 2b taps away from it, and is acknowledged
// once with the tag of the next beat
bool test_eqa_tap_shift() {
  struct Case {
    int ntaps, d;
  };
  std::vector<Case> cases = {{15, 0}, {31, 7}, {31, -7}, {31, 5}, {31, -4}, {31, 1}};
  for (int d = -7; d <= 7; d++)
    if (d != 0) cases.push_back(Case{15, d});
  for (Case k : cases) {
    int p = 8, w = 9;
    Eqa eqa(p, k.ntaps);
    Grid g;
    CommitBus cmt;
    SymBeat none;
    none.resize(w);
    const TapSet before = spike_taps(k.ntaps);
    const long req_from = 20;
    long ack = -1, load = -1;
    int acks = 0;
    uint32_t last_tag = 0;
    bool req = false;
    for (long c = 0; c < 40; c++) {
      eqa.present();
      if (eqa.align_ack) {
        ack = c;
        acks++;
        EXPECT(eqa.align_index == last_tag + w);
      }
      // the metro peak follows the X taps three cycles late, and campus keeps the centre
      const auto [a, b] = shift_moves(k.ntaps, k.d);
      const int x_move = k.d < 0 ? -2 * a : 2 * b;
      const bool x_moved = k.ntaps == 15 && ack >= 0 && c >= ack + 4;
      // a spike moved out of the span leaves zero taps, whose peak is tap 0
      const int x_at = (k.ntaps - 1) / 2 + (x_moved ? x_move : 0);
      EXPECT(eqa.peak() == (x_at >= 0 && x_at < k.ntaps ? x_at : 0));
      if (eqa.taps_load) {
        load = c;
        for (int t = 0; t < k.ntaps; t++)
          for (int f = 0; f < 4; f++) {
            const bool lagging = k.d != 0 && (k.d > 0) == (f >= 2);
            const int from = lagging ? t + 2 * a : t - 2 * b;
            const Cplx ref = from >= 0 && from < k.ntaps ? before[from][f] : Cplx{0, 0};
            EXPECT(eqa.taps[t][f].re == ref.re && eqa.taps[t][f].im == ref.im);
          }
      }
      if (c == req_from) req = true;
      if (ack >= 0 && c == ack + 1) req = false;
      TrBeat tr;
      tr.valid = c % 3 != 1;
      tr.index = static_cast<uint32_t>(c * w);
      for (auto &l : tr.lane) l.assign(2 * w, 0);
      if (tr.valid) last_tag = tr.index;
      EqaIn in;
      in.tr = &tr;
      in.eq = &none;
      in.fb = &none;
      in.grid = &g;
      in.cmt = &cmt;
      in.align_req = req;
      in.align_skew = k.d & 15;
      eqa.clock(in);
    }
    EXPECT(acks == 1 && ack == req_from + 1 && load == ack + 1);
  }
  return true;
}

// a shift applies the active count in its own write, and an initialization in the shift cycle
// loads the matched-filter start and is still acknowledged
bool test_eqa_shift_active_count() {
  for (bool init_in_shift : {false, true}) {
    const int p = 8, w = 9, ntaps = 15, active = 9, d = 3;
    const int c = (ntaps - 1) / 2;
    Eqa eqa(p, ntaps);
    Grid g;
    SymBeat none;
    none.resize(w);
    TrBeat tr;
    for (auto &l : tr.lane) l.assign(2 * w, 0);
    const long req_from = 10;
    long ack = -1, load = -1;
    TapSet start = eqa.taps;
    for (long cyc = 0; cyc < 30; cyc++) {
      eqa.present();
      if (eqa.align_ack) ack = cyc;
      if (eqa.taps_load && cyc == 6) start = eqa.taps;
      if (eqa.taps_load && ack >= 0 && cyc == ack + 1) {
        load = cyc;
        const int n = 2 * d;
        for (int t = 0; t < ntaps; t++)
          for (int f = 0; f < 4; f++) {
            Cplx ref = start[t][f];
            if (!init_in_shift && f >= 2) ref = t + n < ntaps ? start[t + n][f] : Cplx{0, 0};
            if (!tap_active(t, ntaps, active)) ref = Cplx{0, 0};
            EXPECT(eqa.taps[t][f].re == ref.re && eqa.taps[t][f].im == ref.im);
          }
        if (init_in_shift) EXPECT(eqa.taps[c][0].re == Eqa::matched_tap(ntaps, 0));
      }
      CommitBus cmt;
      cmt.now = cyc == 2;
      cmt.ntaps = active;
      EqaIn in;
      in.tr = &tr;
      in.eq = &none;
      in.fb = &none;
      in.init = cyc == 5 || (init_in_shift && ack == cyc);
      in.grid = &g;
      in.cmt = &cmt;
      in.align_req = cyc >= req_from && ack < 0;
      in.align_skew = d & 15;
      eqa.clock(in);
    }
    EXPECT(ack == req_from + 1 && load == ack + 1);
  }
  return true;
}

// converged periods take a snapshot, a period above the threshold rolls back to it
bool test_eqa_rollback() {
  int p = 8, w = 9;
  Eqa eqa(p, 15);
  Grid g;
  CommitBus cmt;
  std::mt19937 rng(8);
  SymBeat none;
  none.resize(w);
  std::map<long, TrBeat> sent;
  long evt = -1, restore = -1;
  TapSet before_bad;
  bool converged_seen = false;
  const long bad_from = 6 * 1024 + 40;
  long first_conv = -1, first_power = -1;
  for (long c = 0; c < 8 * 1024; c++) {
    eqa.present();
    if (eqa.sts_converged) converged_seen = true;
    if (eqa.sts_converged && first_conv < 0) first_conv = c;
    if (eqa.sts_err_power != 0 && first_power < 0) first_power = c;
    if (eqa.evt_diverge) evt = c;
    if (eqa.taps_load && evt >= 0 && c == evt + 1) {
      restore = c;
      for (int t = 0; t < 15; t++)
        for (int f = 0; f < 4; f++)
          if (eqa.taps[t][f].re != before_bad[t][f].re || eqa.taps[t][f].im != before_bad[t][f].im) restore = -2;
    }
    if (c == bad_from) before_bad = eqa.taps;
    TrBeat tr;
    fill_random(tr, static_cast<uint32_t>(c * w), w, 100, rng);
    sent[c] = tr;
    SymBeat eq;
    eq.resize(w);
    eq.valid = c >= 15;
    if (eq.valid) {
      eq.index = sent[c - 15].index;
      sent.erase(c - 15);
      int amp = c >= bad_from ? 700 : 362;
      for (int m = 0; m < w; m++) {
        eq.xi[m] = (rng() & 1) ? amp : -amp;
        eq.xq[m] = (rng() & 1) ? amp : -amp;
        eq.yi[m] = (rng() & 1) ? amp : -amp;
        eq.yq[m] = (rng() & 1) ? amp : -amp;
      }
    }
    EqaIn in;
    in.tr = &tr;
    in.eq = &eq;
    in.fb = &none;
    in.mode = 1;
    in.grid = &g;
    in.cmt = &cmt;
    in.div_thresh = 0x4000;
    eqa.clock(in);
  }
  EXPECT(converged_seen);
  EXPECT(eqa.sts_rollback_count == 1);
  EXPECT(evt > bad_from && restore == evt + 1);
  // one used block per beat from cycle 15: the beat in cycle E closing period k is read in
  // E + 5, shows its power from E + 10, is judged in E + 11 and rolls back in E + 12
  auto closing = [](int k) { return 15L + 1024L * k - 1; };
  EXPECT(first_conv == closing(4) + 12);
  EXPECT(first_power == closing(7) + 10);
  EXPECT(evt == closing(7) + 12);
  EXPECT(!eqa.sts_converged);
  return true;
}

// separation verdict of every window against the exact sums of its beats, on outputs from separated
// to an even mixture of QPSK or 16QAM sources in noise, and on Gaussian outputs
bool test_eqa_separation_verdict() {
  const int p = 8, w = 9;
  Eqa eqa(p, 15);
  Grid g;
  CommitBus cmt;
  TrBeat tr;
  tr.valid = false;
  for (auto &l : tr.lane) l.assign(2 * w, 0);
  SymBeat none;
  none.resize(w);
  std::mt19937 rng(21);
  std::normal_distribution<double> normal(0.0, 1.0);
  struct Expected {
    bool settled, separated, deep, odd;
  };
  std::vector<Expected> expected;
  i64 su = 0, sv = 0, suu = 0, svv = 0, suv = 0, scre = 0, scim = 0, smre = 0, smim = 0, sw = 0;
  int beats = 0, kind = 0;
  long checked = 0, seen_settled = 0, seen_separated = 0, seen_deep = 0, seen_odd = 0, seen_deep_odd = 0;
  const double shares[] = {0.0, 0.05, 0.11, 0.2, 0.26, 0.35, 0.5};
  double share = 0, noise = 0, turn = 0;
  bool qam = false;
  for (long c = 0; c < 256 * 120 + 20; c++) {
    eqa.present();
    if (beats == 0) {
      kind = static_cast<int>(rng() % 8);
      share = shares[rng() % 7];
      qam = rng() & 1;
      noise = (rng() % 4) * 0.12;
      turn = (rng() % 16) * M_PI / 8;
    }
    SymBeat eq;
    eq.resize(w);
    eq.valid = true;
    eq.index = static_cast<uint32_t>(c * w);
    for (int m = 0; m < w; m++) {
      auto level = [&]() -> double {
        if (!qam) return (rng() & 1) ? 1.0 : -1.0;
        return (static_cast<int>(rng() % 4) * 2 - 3) / std::sqrt(5.0);
      };
      std::complex<double> s1(level(), level()), s2(level(), level());
      const double cs = std::sqrt(1 - share), sn = std::sqrt(share);
      std::complex<double> x = cs * s1 + sn * s2, y = std::polar(1.0, turn) * (-sn * s1 + cs * s2);
      if (kind == 0) {
        x = {normal(rng), normal(rng)};
        y = {normal(rng), normal(rng)};
      }
      x += noise * std::complex<double>(normal(rng), normal(rng));
      y += noise * std::complex<double>(normal(rng), normal(rng));
      auto code = [](double v) { return static_cast<int>(clamp(std::lround(256 * v), -2047, 2047)); };
      eq.xi[m] = code(x.real());
      eq.xq[m] = code(x.imag());
      eq.yi[m] = code(y.real());
      eq.yq[m] = code(y.imag());
    }
    const int m0 = static_cast<int>((0u - eq.index) & 7u);
    const i64 ar = eq.xi[m0] >> 4, ai = eq.xq[m0] >> 4, br = eq.yi[m0] >> 4, bi = eq.yq[m0] >> 4;
    const i64 u = ar * ar + ai * ai, v = br * br + bi * bi;
    su += u;
    sv += v;
    suu += u * u;
    svv += v * v;
    suv += u * v;
    scre += ar * br + ai * bi;
    scim += ai * br - ar * bi;
    smre += ar * br - ai * bi;
    smim += ar * bi + ai * br;
    sw += (ar * br + ai * bi) * (ar * br + ai * bi) - (ai * br - ar * bi) * (ai * br - ar * bi);
    if (++beats == 256) {
      const i64 mu = su >> 8, mv = sv >> 8, t = mu * mv;
      const i64 cre = scre >> 8, cim = scim >> 8, mre = smre >> 8, mim = smim >> 8;
      const i64 k = (suv >> 8) - (cre * cre + cim * cim + mre * mre) - (mim * mim + t);
      const i64 kx = (suu >> 8) - 2 * mu * mu, ky = (svv >> 8) - 2 * mv * mv;
      Expected e;
      e.settled = 2 * (suu >> 8) < 3 * mu * mu && 2 * (svv >> 8) < 3 * mv * mv;
      e.separated = e.settled && 8 * k >= kx + ky;
      e.deep = 16 * k < 5 * (kx + ky) && 4 * (kx + ky) + mu * mu + mv * mv < 0 && 2 * (cre * cre + cim * cim) <= t;
      e.odd = (sw >> 8) - 2 * (cre * cre - cim * cim) >= 0;
      expected.push_back(e);
      su = sv = suu = svv = suv = scre = scim = smre = smim = sw = 0;
      beats = 0;
    }
    EqaIn in;
    in.tr = &tr;
    in.eq = &eq;
    in.fb = &none;
    in.mode = 1;
    in.grid = &g;
    in.cmt = &cmt;
    const long before = eqa.separation_verdicts;
    eqa.clock(in);
    if (eqa.separation_verdicts != before) {
      EXPECT(eqa.separation_verdicts == static_cast<long>(checked) + 1 && checked < static_cast<long>(expected.size()));
      const Expected &e = expected[static_cast<size_t>(checked)];
      if (eqa.settled() != e.settled || eqa.separated() != e.separated || eqa.deep() != e.deep || eqa.odd() != e.odd) {
        char buf[160];
        std::snprintf(buf, sizeof buf, "window %ld: model %d %d %d %d, sums %d %d %d %d", checked, eqa.settled(),
                      eqa.separated(), eqa.deep(), eqa.odd(), e.settled, e.separated, e.deep, e.odd);
        detail = buf;
        return false;
      }
      seen_settled += e.settled;
      seen_separated += e.separated;
      seen_deep += e.deep;
      seen_odd += e.odd;
      seen_deep_odd += e.deep && e.odd;
      checked++;
    }
  }
  if (getenv("MODEL_DEBUG"))
    std::printf("%ld windows, %ld settled, %ld separated, %ld deep, %ld odd, %ld deep and odd\n", checked, seen_settled,
                seen_separated, seen_deep, seen_odd, seen_deep_odd);
  EXPECT(checked == 120);
  EXPECT(seen_separated > 10 && seen_settled > seen_separated && seen_deep > 10 && checked - seen_settled > 10);
  EXPECT(seen_odd > 10 && checked - seen_odd > 10 && seen_deep_odd > 3 && seen_deep - seen_deep_odd > 3);
  return true;
}

// a verdict that is not separated clears the convergence flag at the end of the cycle in which it
// arrives, and wins over the set of a plateau judged in that cycle
bool test_eqa_verdict_clears_converged() {
  const int p = 8, w = 9;
  Eqa eqa(p, 15);
  Grid g;
  CommitBus cmt;
  std::mt19937 rng(12);
  SymBeat none;
  none.resize(w);
  std::map<long, TrBeat> sent;
  // the first 252 output beats carry no stored input, so every fourth window ends four beats
  // after a period closes and its verdict arrives in the cycle in which that period is judged
  const long skipped = 252;
  auto beat_cycle = [](long n) { return 15 + n; };
  auto closing = [&](int k) { return beat_cycle(skipped + 1024L * k - 1); };
  auto window_end = [&](int j) { return beat_cycle(256L * j - 1); };
  std::vector<long> rises, falls;
  bool before = false;
  long first_snapshot = -1;
  for (long c = 0; c < beat_cycle(skipped + 1024L * 8); c++) {
    eqa.present();
    if (eqa.sts_converged != before) (eqa.sts_converged ? rises : falls).push_back(c);
    before = eqa.sts_converged;
    if (eqa.snapshots == 1 && first_snapshot < 0) first_snapshot = eqa.snapshot_period;
    TrBeat tr;
    fill_random(tr, static_cast<uint32_t>(c * w), w, 100, rng);
    sent[c] = tr;
    SymBeat eq;
    eq.resize(w);
    eq.valid = c >= 15;
    if (eq.valid) {
      const long n = c - 15;
      eq.index = n < skipped ? 0x80000000u + static_cast<uint32_t>(n * w) : sent[c - 15].index;
      sent.erase(c - 15);
      // windows 17 and 26 carry one source on both outputs (y = j x), at the same error power
      const long window = n / 256 + 1;
      const bool one_source = window == 17 || window == 26;
      for (int m = 0; m < w; m++) {
        eq.xi[m] = (rng() & 1) ? 362 : -362;
        eq.xq[m] = (rng() & 1) ? 362 : -362;
        eq.yi[m] = one_source ? -eq.xq[m] : ((rng() & 1) ? 362 : -362);
        eq.yq[m] = one_source ? eq.xi[m] : ((rng() & 1) ? 362 : -362);
      }
    }
    EqaIn in;
    in.tr = &tr;
    in.eq = &eq;
    in.fb = &none;
    in.mode = 1;
    in.grid = &g;
    in.cmt = &cmt;
    in.div_thresh = 0x4000;
    eqa.clock(in);
  }
  if (getenv("MODEL_DEBUG")) {
    for (long r : rises) std::printf("converged rises in cycle %ld\n", r);
    for (long f : falls) std::printf("converged falls in cycle %ld\n", f);
  }
  // period 4 is the first plateau, judged in closing(4) + 11 = window_end(17) + 7
  EXPECT(closing(4) + 11 == window_end(17) + 7);
  EXPECT(eqa.sts_sing_count == 0 && eqa.kicks == 0 && eqa.sts_rollback_count == 0);
  EXPECT(rises.size() == 2 && falls.size() == 1);
  EXPECT(rises[0] == closing(5) + 12);
  // the overruled plateau is not a good period, so the first snapshot follows period 5
  EXPECT(first_snapshot == 5);
  EXPECT(falls[0] == window_end(26) + 8);
  EXPECT(rises[1] == closing(7) + 12);
  return true;
}

// CMA from the matched-filter start on an even mixture of two QPSK sources whose Y output is turned
// by d against the X output: the plateau reads deep, and one kick, even near d = 0 and odd near
// d = pi/2, separates the outputs, which then converge. The input carries the symbols on the even
// samples and zero on the odd ones, so the taps at even distances from the centre act alone.
bool test_eqa_kick_choice() {
  const int p = 8, w = 9, ntaps = 15, c = 7;
  for (double d : {0.1, M_PI / 2 - 0.1, -0.15, M_PI / 2 + 0.15}) {
    const bool odd = std::cos(2 * d) < 0;
    Eq eq(p, ntaps);
    Eqa eqa(p, ntaps);
    Grid g;
    CommitBus cmt;
    SymBeat none;
    none.resize(w);
    std::mt19937 rng(31);
    std::normal_distribution<double> normal(0.0, 1.0);
    const std::complex<double> turn = std::polar(1.0, d);
    const double amplitude = 181 / std::sqrt(2.0), sigma = 8;
    const long init = 300, cycles = init + 20 * 1024;
    // the step of P = 64 keeps CMA on the plateau until it is judged, where a step of 6 or 7 leaves it
    const int mu = 9;
    long kick = -1, converged = -1;
    for (long cyc = 0; cyc < cycles; cyc++) {
      eq.present();
      eqa.present(cyc == init);
      if (eqa.sts_converged && converged < 0) converged = cyc;
      TrBeat tr;
      tr.valid = true;
      tr.index = static_cast<uint32_t>(cyc * w);
      for (auto &l : tr.lane) l.assign(2 * w, 0);
      for (int m = 0; m < w; m++) {
        auto qpsk = [&]() { return std::complex<double>((rng() & 1) ? 1 : -1, (rng() & 1) ? 1 : -1); };
        const std::complex<double> s1 = qpsk(), s2 = qpsk();
        const std::complex<double> x = amplitude * (s1 + s2), y = amplitude * turn * (s1 - s2);
        const double parts[4] = {x.real(), x.imag(), y.real(), y.imag()};
        for (int l = 0; l < 4; l++) tr.lane[l][2 * m] = static_cast<int>(std::lround(parts[l] + sigma * normal(rng)));
      }
      EqIn ei;
      ei.tr = &tr;
      ei.taps = &eqa.taps;
      ei.taps_load = eqa.taps_load;
      ei.grid = &g;
      ei.cmt = &cmt;
      cmt.now = cyc == 0;
      cmt.ntaps = ntaps;
      cmt.mu = mu;
      cmt.mu_track = 10;
      EqaIn ai;
      ai.tr = &tr;
      ai.eq = &eq.out;
      ai.fb = &none;
      ai.mode = cyc >= init ? 1 : 0;
      ai.init = cyc == init;
      ai.grid = &g;
      ai.cmt = &cmt;
      const long kicks = eqa.kicks;
      eq.clock(ei);
      eqa.clock(ai);
      if (eqa.kicks != kicks && kick < 0) kick = cyc;
    }

    // share of the first source in each output, from the taps at even distances
    std::complex<double> h[4];
    for (int t = 0; t < ntaps; t++)
      if ((t - c) % 2 == 0)
        for (int f = 0; f < 4; f++) h[f] += std::complex<double>(eqa.taps[t][f].re, eqa.taps[t][f].im);
    auto share = [&](int o) {
      const std::complex<double> first = h[2 * o] + h[2 * o + 1] * turn, second = h[2 * o] - h[2 * o + 1] * turn;
      return std::norm(first) / (std::norm(first) + std::norm(second));
    };
    if (getenv("MODEL_DEBUG"))
      std::printf("d %+.3f: %ld kicks (%ld odd), first in cycle %ld, converged from cycle %ld, shares %.3f %.3f\n", d,
                  eqa.kicks, eqa.odd_kicks, kick, converged, share(0), share(1));
    EXPECT(eqa.kicks == 1 && eqa.odd_kicks == (odd ? 1 : 0));
    EXPECT(converged > kick && eqa.sts_converged && eqa.separated());
    EXPECT(std::fabs(share(0) - 0.5) > 0.45 && std::fabs(share(1) - 0.5) > 0.45 && (share(0) > 0.5) != (share(1) > 0.5));
  }
  return true;
}

// the outputs of the kick traffic of the adaptation unit bench, (s1 + s2, s1 - s2) of two QPSK
// sources, give r < 0 in every window, so every kick is even; separated outputs are not kicked
bool test_eqa_kick_bench_traffic() {
  const int p = 8, w = 9, period = 1024;
  Eqa eqa(p, 15);
  Grid g;
  SymBeat none;
  none.resize(w);
  std::mt19937 rng(5);
  std::map<long, uint32_t> sent;
  long beat = 0, odd_windows = 0;
  const long before = eqa.separation_verdicts;
  std::vector<long> kicks;
  for (int phase = 0; phase < 2; phase++) {
    const bool mixed = phase == 0;
    const long beats = (mixed ? 9 : 6) * period;
    for (long b = 0; b < beats + 16; b++) {
      eqa.present();
      CommitBus cmt;
      cmt.now = beat == 0 && b == 0;
      cmt.mu = 9;
      cmt.ntaps = 15;
      TrBeat tr;
      fill_random(tr, static_cast<uint32_t>((beat + b) * w), w, 200, rng);
      tr.valid = b < beats;
      SymBeat eq;
      eq.resize(w);
      eq.valid = b >= 16;
      if (eq.valid) {
        eq.index = static_cast<uint32_t>((beat + b - 16) * w);
        for (int m = 0; m < w; m++) {
          const int xr = (rng() & 1) ? 1 : -1, xi = (rng() & 1) ? 1 : -1, yr = (rng() & 1) ? 1 : -1, yi = (rng() & 1) ? 1 : -1;
          eq.xi[m] = mixed ? 256 * (xr + yr) : 362 * xr;
          eq.xq[m] = mixed ? 256 * (xi + yi) : 362 * xi;
          eq.yi[m] = mixed ? 256 * (xr - yr) : 362 * yr;
          eq.yq[m] = mixed ? 256 * (xi - yi) : 362 * yi;
        }
      }
      EqaIn in;
      in.tr = &tr;
      in.eq = &eq;
      in.fb = &none;
      in.mode = 1;
      in.grid = &g;
      in.cmt = &cmt;
      const long k = eqa.kicks, v = eqa.separation_verdicts;
      eqa.clock(in);
      if (eqa.kicks != k) kicks.push_back(beat + b);
      if (mixed && eqa.separation_verdicts != v) {
        odd_windows += eqa.odd();
        EXPECT(eqa.window_r < 0);
      }
    }
    beat += beats + 16;
    if (mixed) EXPECT(kicks.size() == 2 && eqa.odd_kicks == 0 && !eqa.sts_converged);
  }
  if (getenv("MODEL_DEBUG"))
    for (long k : kicks) std::printf("kick at beat %ld\n", k);
  EXPECT(eqa.separation_verdicts - before > 30 && odd_windows == 0);
  EXPECT(kicks.size() == 2 && eqa.odd_kicks == 0 && eqa.sts_converged);
  return true;
}

// a period holds 8192 / P used blocks and sums the errors of slots 0 to P / 8 - 1, so the last
// slot of a beat with m0 = 0 is left out of the error power
bool test_eqa_power_period(int p) {
  const int w = p + 1;
  const int blocks = 8192 / p;
  Eqa eqa(p, 15);
  Grid g;
  CommitBus cmt;
  SymBeat none;
  none.resize(w);
  std::map<long, TrBeat> sent;
  std::mt19937 rng(p);

  // squared error of one symbol by the error rules, after the shift by 4
  auto power_of = [](int yi, int yq) {
    const int64_t e = (int64_t(yi) * yi + int64_t(yq) * yq - 262144 + 256) >> 9;
    auto sat = [](int64_t v) { return std::max<int64_t>(-32767, std::min<int64_t>(32767, v)); };
    const int64_t re = sat((e * yi + 64) >> 7) >> 4, im = sat((e * -yq + 64) >> 7) >> 4;
    return re * re + im * im;
  };

  // random signs keep the outputs uncorrelated, and the last slot of a beat has a larger amplitude
  std::vector<int64_t> sums;
  long first_power = -1, first_conv = -1;
  int power = 0;
  for (long c = 0; c < 15 + 5L * blocks + 40; c++) {
    eqa.present();
    if (eqa.sts_err_power != 0 && first_power < 0) {
      first_power = c;
      power = eqa.sts_err_power;
    }
    if (eqa.sts_converged && first_conv < 0) first_conv = c;
    TrBeat tr;
    tr.valid = true;
    tr.index = static_cast<uint32_t>(c * w);
    for (auto &l : tr.lane) l.assign(2 * w, 50);
    sent[c] = tr;
    SymBeat eq;
    eq.resize(w);
    eq.valid = c >= 15;
    if (eq.valid) {
      eq.index = sent[c - 15].index;
      sent.erase(c - 15);
      const int m0 = static_cast<int>((8 - eq.index % 8) % 8);
      int64_t z = 0;
      for (int m = 0; m < w; m++) {
        const int amp = m0 == 0 && m == p ? 900 : 400;
        auto sign = [&] { return (rng() & 1) ? amp : -amp; };
        eq.xi[m] = sign();
        eq.xq[m] = sign();
        eq.yi[m] = sign();
        eq.yq[m] = sign();
        if ((m - m0) % 8 == 0 && m < m0 + p) z += power_of(eq.xi[m], eq.xq[m]) + power_of(eq.yi[m], eq.yq[m]);
      }
      sums.push_back(z >> 6);
    }
    EqaIn in;
    in.tr = &tr;
    in.eq = &eq;
    in.fb = &none;
    in.mode = 1;
    in.grid = &g;
    in.cmt = &cmt;
    in.div_thresh = 0xffff;
    eqa.clock(in);
  }
  int64_t first_sum = 0;
  for (int k = 0; k < blocks; k++) first_sum += sums[k];
  auto closing = [&](int k) { return 15L + long(blocks) * k - 1; };
  // the squares are added in groups of eight and the groups one cycle later above P = 16
  const long extra = p > 16 ? 1 : 0;
  EXPECT(first_power == closing(1) + 10 + extra);
  EXPECT(power == std::min<int64_t>(65535, first_sum >> 5));
  EXPECT(first_conv == closing(4) + 12 + extra);
  return true;
}

// a commit recorded in cycle t switches the beat of cycle t + 2 at the earliest, and cmt_now in
// the switching cycle suppresses the acknowledge
bool test_cpr_commit_timing() {
  int p = 8, w = 9;
  for (int variant = 0; variant < 3; variant++) {
    Cpr cpr(p);
    Grid g;
    g.valid = true;
    g.start = 0;
    g.frame = 10;
    std::vector<int> phase(w, 0);
    long ack = -1;
    const long t_cmt = 40;
    for (long c = 0; c < 80; c++) {
      cpr.present();
      if (cpr.cmt_ack && ack < 0) ack = c;
      SymBeat b;
      b.resize(w);
      b.valid = true;
      b.index = static_cast<uint32_t>(c * w);
      for (int m = 0; m < w; m++) b.xi[m] = b.xq[m] = b.yi[m] = b.yq[m] = 362;
      CommitBus cmt;
      cmt.valid = c == t_cmt;
      cmt.frame = 10;  // already under way, so the next beat that may switch does
      cmt.mod = 1;
      // variant 1: a second record in the cycle after blocks the switch for one more cycle
      if (variant == 1 && c == t_cmt + 1) cmt.valid = true;
      // variant 2: cmt_now in the switching cycle
      if (variant == 2 && c == t_cmt + 2) {
        cmt.now = true;
        cmt.mod = 0;
      }
      Grid gi = g;
      CprIn in;
      in.foe = &b;
      in.foe_phase = &phase;
      in.grid = &gi;
      in.cmt = &cmt;
      in.enable = true;
      cpr.clock(in);
    }
    if (variant == 0) EXPECT(ack == t_cmt + 3);
    if (variant == 1) EXPECT(ack == t_cmt + 4);
    if (variant == 2) EXPECT(ack < 0);
  }
  return true;
}

bool test_llr_values() {
  Gains g = Dmap::gains_of(3277);
  EXPECT(g.gq == 7239 && g.gm == 3239 && g.om == 524718);
  Gains d;
  EXPECT(d.gq == 7239 && d.gm == 3239 && d.om == 524718);
  int l0, l2;
  Dmap::component_llrs(100, 0, g, &l0, &l2);
  EXPECT(l0 == 11 && l2 == 0);  // 100 * 7239 / 65536 = 11.05
  Dmap::component_llrs(-100, 0, g, &l0, &l2);
  EXPECT(l0 == -11);
  Dmap::component_llrs(362, 0, g, &l0, &l2);
  EXPECT(l0 == 31);
  Dmap::component_llrs(0, 0, g, &l0, &l2);
  EXPECT(l0 == 1);
  Dmap::component_llrs(-4, 0, g, &l0, &l2);
  EXPECT(l0 == -1);
  // 16qam: inner point at 162, outer at 486
  Dmap::component_llrs(162, 1, g, &l0, &l2);
  EXPECT(l0 == (162 * 3239 + 32768) >> 16);
  EXPECT(l2 == ((162 * 3239 - 2 * 524718 + 32768) >> 16));
  EXPECT(l2 < 0);
  Dmap::component_llrs(486, 1, g, &l0, &l2);
  EXPECT(l0 == std::min<int64_t>(31, (2 * 486 * 3239 - 2 * 524718 + 32768) >> 16));
  EXPECT(l2 == ((486 * 3239 - 2 * 524718 + 32768) >> 16) && l2 > 0);
  // noise variance of an ideal frame is zero, unit error power reads 32768
  EXPECT(Dmap::nvar_of(0) == 0);
  EXPECT(std::abs(Dmap::nvar_of(3906ULL * 262144) - 32768) <= 32);
  // sign always matches the hard decision, up to the largest gains
  for (int nvar : {0, 32, 3277, 65535}) {
    Gains gn = Dmap::gains_of(nvar);
    for (int mod = 0; mod < 2; mod++)
      for (int v = -2047; v <= 2047; v++) {
        Dmap::component_llrs(v, mod, gn, &l0, &l2);
        EXPECT(l0 != 0 && ((l0 < 0) == (v < 0)));
        if (mod) EXPECT(l2 != 0 && ((l2 < 0) == (v <= 324 && v >= -324)));
      }
  }
  return true;
}

bool test_foe_cordic() {
  // input that is zero throughout turns every step the same way
  EXPECT(Foe::cordic24(0, 0) == 4654801);
  EXPECT((Foe::cordic24(0, 0) >> 2) == 1163700);
  for (int a = -180; a < 180; a += 7) {
    double ang = a * M_PI / 180;
    int64_t z = Foe::cordic24(std::lround(3e6 * std::cos(ang)), std::lround(3e6 * std::sin(ang)));
    double expect = a / 360.0 * 16777216.0;
    double diff = std::fabs(static_cast<double>(z) - expect);
    if (diff > 8388608) diff = 16777216 - diff;
    EXPECT(diff < 300);
  }
  return true;
}

bool test_fs_correlator() {
  std::vector<std::array<int, 2>> q(64);
  for (int k = 0; k < 4; k++)
    for (int s = 0; s < 2; s++)
      for (int cj = 0; cj < 2; cj++) {
        for (int n = 0; n < 64; n++) {
          int a = 1 - 2 * training_bits(s)[n][0], b = 1 - 2 * training_bits(s)[n][1];
          if (cj) b = -b;
          int re = a, im = b;
          for (int r = 0; r < k; r++) {
            int t = re;
            re = -im;
            im = t;
          }
          q[n] = {Fs::quantize(362 * re), Fs::quantize(362 * im)};
        }
        Fs::Corr c = Fs::correlate(q.data());
        EXPECT(c.hit && c.s == s && c.c == cj && c.k == k && c.metric == 768);
      }
  return true;
}

bool test_packing() {
  TapSet taps(15);
  for (int t = 0; t < 15; t++)
    for (int f = 0; f < 4; f++) taps[t][f] = Cplx{t * 7 - 50 + f, -t * 3 + 2 * f};
  std::vector<uint32_t> w = Receiver::pack_taps(taps);
  EXPECT(w.size() == (4 * 15 * 20 + 31) / 32u);
  std::vector<int> v = Receiver::unpack(w.data(), 10, 4 * 15 * 2);
  for (int f = 0; f < 4; f++)
    for (int t = 0; t < 15; t++) {
      EXPECT(v[2 * (f * 15 + t)] == taps[t][f].re);
      EXPECT(v[2 * (f * 15 + t) + 1] == taps[t][f].im);
    }
  LlrBeat b;
  b.slot = {0x123456789abcULL, 0xfedcba987654ULL};
  std::vector<uint32_t> d = Receiver::pack_tdata(b, 2);
  EXPECT(d.size() == 3 && d[0] == 0x56789abcu && d[1] == 0x76541234u && d[2] == 0xfedcba98u);
  return true;
}

// ideal transmitter at two samples per symbol
struct Tx {
  int p;
  int amp = 23;        // qpsk component in adc codes
  int amp1 = 10;       // 16qam inner level
  int amp3 = 30;       // 16qam outer level
  uint16_t frame0;
  int qam_from = -1;   // first frame index sent as 16qam
  bool swap = false;   // received x carries transmitted y
  bool conj = false;
  int quad[2] = {0, 0};  // quarter turns on received x and y
  double turns_per_symbol = 0;  // carrier frequency offset
  long jump_at = -1;            // quarter-turn phase jump of x from this symbol on
  int kill_training_from = -1;  // frames from this index on carry data in place of training
  int pol_delay = 0;            // symbols by which y lags x (x lags y when negative)
  std::mt19937 rng{21};
  std::vector<std::array<int, 4>> sym;                   // xi, xq, yi, yq per symbol
  std::vector<std::vector<std::array<int, 8>>> databits;  // per frame, per data symbol: x b0..b3, y b0..b3
  void make_frames(int n) {
    for (int f = 0; f < n; f++) {
      bool qam = qam_from >= 0 && f >= qam_from;
      uint16_t fr = static_cast<uint16_t>(frame0 + f);
      uint32_t cw = frame_codeword(fr);
      std::vector<std::array<int, 8>> bits;
      for (int pos = 0; pos < kFrameLen; pos++) {
        std::array<int, 4> s;
        int known = qam ? amp3 : amp;
        if (pos < 64 && kill_training_from >= 0 && f >= kill_training_from) {
          for (int q = 0; q < 4; q++) s[q] = known * ((rng() & 1) ? 1 : -1);
        } else if (pos < 64) {
          for (int q = 0; q < 2; q++) {
            s[2 * q] = known * (1 - 2 * training_bits(q)[pos][0]);
            s[2 * q + 1] = known * (1 - 2 * training_bits(q)[pos][1]);
          }
        } else if ((pos & 31) == 0) {
          int k = (pos - 64) / 32;
          int sg = (k < 24 && ((cw >> k) & 1)) ? -1 : 1;
          for (int q = 0; q < 2; q++) {
            s[2 * q] = known * sg * (1 - 2 * pilot_bits(q)[k][0]);
            s[2 * q + 1] = known * sg * (1 - 2 * pilot_bits(q)[k][1]);
          }
        } else {
          std::array<int, 8> b{};
          for (int i = 0; i < 8; i++) b[i] = static_cast<int>(rng() & 1);
          if (!qam) b[2] = b[3] = b[6] = b[7] = 0;
          bits.push_back(b);
          for (int q = 0; q < 2; q++) {
            const int *bb = &b[4 * q];
            if (qam) {
              s[2 * q] = (1 - 2 * bb[0]) * (bb[2] ? amp1 : amp3);
              s[2 * q + 1] = (1 - 2 * bb[1]) * (bb[3] ? amp1 : amp3);
            } else {
              s[2 * q] = amp * (1 - 2 * bb[0]);
              s[2 * q + 1] = amp * (1 - 2 * bb[1]);
            }
          }
        }
        // channel ambiguities: swap, conjugation, quarter turns
        std::array<int, 4> r = s;
        if (swap) r = {s[2], s[3], s[0], s[1]};
        for (int q = 0; q < 2; q++) {
          if (conj) r[2 * q + 1] = -r[2 * q + 1];
          for (int k = 0; k < quad[q]; k++) {
            int re = r[2 * q];
            r[2 * q] = -r[2 * q + 1];
            r[2 * q + 1] = re;
          }
        }
        if (jump_at >= 0 && static_cast<long>(sym.size()) >= jump_at) {
          int re = r[0];
          r[0] = -r[1];
          r[1] = re;
        }
        if (turns_per_symbol != 0) {
          double ang = 2 * M_PI * turns_per_symbol * static_cast<double>(sym.size());
          double c = std::cos(ang), sn = std::sin(ang);
          for (int q = 0; q < 2; q++) {
            double re = r[2 * q], im = r[2 * q + 1];
            r[2 * q] = static_cast<int>(std::lround(re * c - im * sn));
            r[2 * q + 1] = static_cast<int>(std::lround(re * sn + im * c));
          }
        }
        sym.push_back(r);
      }
      databits.push_back(bits);
    }
  }
  double ppm = 0;
  bool shaped = false;
  double cd = 0;  // dispersion in ps/nm
  double echo = 0;  // echo one symbol later, rotated by a quarter turn
  std::vector<std::array<int, 4>> rendered;
  // shaped samples with dispersion, computed once
  void render(long n) {
    std::vector<std::array<double, 4>> v(n);
    for (long j = 0; j < n; j++) {
      double ts = (j + 0.3) * (1.0 + ppm * 1e-6) / 2;
      long k0 = static_cast<long>(std::floor(ts));
      std::array<double, 4> a{};
      for (long k = k0 - 8; k <= k0 + 8; k++)
        if (k >= 0 && k < static_cast<long>(sym.size()))
          for (int l = 0; l < 4; l++) a[l] += sym[k][l] * ShapedSource::rc(ts - k);
      v[j] = a;
    }
    if (echo != 0) {
      for (long j = n - 1; j >= 2; j--) {
        v[j][0] -= echo * v[j - 2][1];
        v[j][1] += echo * v[j - 2][0];
        v[j][2] += echo * v[j - 2][2];
        v[j][3] += echo * v[j - 2][3];
      }
    }
    if (cd != 0) {
      // fibre response exp(-j 2 pi D k'^2 A) on a 256-point grid, applied as a circular-free fir
      const double a = 2.3079967e-7;
      std::vector<std::complex<double>> h(256);
      for (int n2 = 0; n2 < 256; n2++) {
        std::complex<double> acc = 0;
        for (int k = 0; k < 256; k++) {
          double kp = k < 128 ? k : k - 256;
          acc += std::polar(1.0, -2 * M_PI * cd * kp * kp * a + 2 * M_PI * k * n2 / 256.0);
        }
        h[n2] = acc / 256.0;
      }
      std::vector<std::array<double, 4>> o(n);
      for (long j = 0; j < n; j++) {
        std::complex<double> sx = 0, sy = 0;
        for (int m = -100; m <= 100; m++) {
          long i = j - m;
          if (i < 0 || i >= n) continue;
          std::complex<double> hm = h[(m + 256) % 256];
          sx += hm * std::complex<double>(v[i][0], v[i][1]);
          sy += hm * std::complex<double>(v[i][2], v[i][3]);
        }
        o[j] = {sx.real(), sx.imag(), sy.real(), sy.imag()};
      }
      v = o;
    }
    rendered.resize(n);
    for (long j = 0; j < n; j++)
      for (int l = 0; l < 4; l++) rendered[j][l] = static_cast<int>(clamp(std::lround(v[j][l]), -128, 127));
  }
  // adc sample j: odd samples are on time one symbol ahead, so that the front end's fixed delay of
  // one sample puts symbol k on sample 2k
  int sample(long j, int lane) const {
    if ((lane >= 2 && pol_delay > 0) || (lane < 2 && pol_delay < 0)) {
      j -= 2L * std::abs(pol_delay);
      if (j < 0) return 0;
    }
    if (!rendered.empty()) return j < static_cast<long>(rendered.size()) ? rendered[j][lane] : 0;
    if (shaped) {
      double ts = (j + 0.3) * (1.0 + ppm * 1e-6) / 2;
      long k0 = static_cast<long>(std::floor(ts));
      double v = 0;
      for (long k = k0 - 8; k <= k0 + 8; k++)
        if (k >= 0 && k < static_cast<long>(sym.size())) v += sym[k][lane] * ShapedSource::rc(ts - k);
      return static_cast<int>(clamp(std::lround(v), -128, 127));
    }
    long k = (j + 1) / 2;
    if (k >= static_cast<long>(sym.size()) - 1) return 0;
    if (j & 1) return sym[k][lane];
    long a = j / 2;
    return (sym[a][lane] + sym[a + 1][lane]) / 2;
  }
};

struct LinkOptions {
  int p = 8;
  int variant = 0;
  int mode = 0;
  bool commit = false;       // tap count and step size commit under traffic
  bool qam_commit = false;   // scheduled switch to 16qam
  bool swap = false, conj = false;
  int quad_x = 0, quad_y = 0;
  long dp_reset_at = -1;     // datapath soft reset in mid-traffic
  int frames = 9;
  bool shaped = false;       // raised-cosine pulses sampled with an offset, timing loop on
  double ppm = 0;
  double offset_hz = 0;      // carrier offset, coarse and fine frequency estimation on
  int cd = 0;                // dispersion in the channel and in the compensator setting
  double echo = 0;           // inter-symbol interference for the adaptation
  long dd_after = -1;        // cycle from which the adaptation runs decision directed
  long rde_after = -1;       // cycle from which the adaptation runs radius directed
  long track_after = -1;     // cycle from which DD blocks take the tracking step
  long jump_at = -1;         // symbol of a quarter-turn phase jump on x
  int max_bit_errors = 0;
  int kill_training_from = -1;
  int skip_frames = 0;       // emitted frames allowed to carry errors while the taps converge
  int pol_delay = 0;         // symbols by which y lags x
};

struct LinkResult {
  double eq_error = 0;  // rms distance of the equalizer output components from the qpsk level
  long eqa_used = 0, eqa_skipped = 0;
  int slips = 0;
  int emitted = 0;
  int bit_errors = 0;
  int lost_events = 0;
  int shifts = 0;
  bool grid_at_end = false;
};

bool run_link(const LinkOptions &opt, LinkResult *res = nullptr) {
  const int p = opt.p;
  Receiver rx(p, opt.variant);
  Tx tx;
  tx.p = p;
  tx.frame0 = 0xfffd;
  tx.swap = opt.swap;
  tx.conj = opt.conj;
  tx.quad[0] = opt.quad_x;
  tx.quad[1] = opt.quad_y;
  tx.shaped = opt.shaped;
  tx.turns_per_symbol = opt.offset_hz / 30.72e9;
  tx.jump_at = opt.jump_at;
  tx.kill_training_from = opt.kill_training_from;
  tx.pol_delay = opt.pol_delay;
  tx.ppm = opt.ppm;
  const int nframes = opt.frames;
  int qam_frame = -1;
  Controls &c = rx.ctl;
  c.ctl_fe_dc_shift = 0;
  c.ctl_fe_gs_en = false;
  c.ctl_cd_target = opt.cd;
  c.ctl_cd_step_max = 0;
  c.ctl_cd_step_gap = 0;
  c.seq_tr_en = opt.shaped;
  c.ctl_tr_kp = 3;
  c.ctl_tr_ki = 9;
  c.seq_cpr_en = true;
  c.seq_fs_en = true;
  c.seq_eqa_mode = opt.mode;
  c.ctl_fs_lock_n = 2;
  std::vector<std::vector<int>> llr_frames;
  std::vector<int> frame_mod;
  std::vector<int> cur;
  bool in_frame = false;
  long grid_cycle = -1;
  int acks = 0;
  bool cmt_sent = false;
  long restart = 2;
  double evm = 0, cdc_pow = 0, qam_err = 0;
  long qam_n = 0;
  long evm_n = 0, cdc_n = 0;
  tx.make_frames(nframes);
  tx.cd = opt.cd;
  tx.echo = opt.echo;
  long cycles = static_cast<long>(tx.sym.size() / (1 + opt.ppm * 1e-6)) / p - 4;
  Tx ref = tx;
  if (opt.cd != 0 || opt.echo != 0) {
    tx.render(2 * p * cycles);
    ref.cd = 0;
    if (getenv("MODEL_DEBUG")) ref.render(2 * p * cycles);
  }
  double cderr = 0;
  long cderr_n = 0;
  for (long cyc = 0; cyc < cycles; cyc++) {
    std::array<std::vector<int>, 4> adc;
    for (int l = 0; l < 4; l++) {
      adc[l].resize(2 * p);
      for (int j = 0; j < 2 * p; j++) adc[l][j] = tx.sample(2L * p * cyc + j, l);
    }
    c.clear_pulses();
    bool in_reset = cyc < 2 || (opt.dp_reset_at >= 0 && cyc >= opt.dp_reset_at && cyc < opt.dp_reset_at + 16);
    c.dp_rst_n = !in_reset;
    if (opt.dp_reset_at >= 0 && cyc == opt.dp_reset_at + 16) {
      restart = cyc;
      in_frame = false;
      grid_cycle = -1;
    }
    if (cyc == restart) {
      c.cmt_now = true;
      c.cmt_ntaps = rx.ntaps();
      c.cmt_mu = 6 + ceil_log2(p / 8);
      c.cmt_mu_track = 10;
      c.cmt_mod = 0;
    }
    if (cyc == restart + 1) c.seq_cd_load = true;
    // the matched-filter start is meant for adaptation, so a held equalizer keeps the reset spike
    const bool adapts = opt.mode != 0 || opt.dd_after >= 0 || opt.rde_after >= 0;
    if (cyc == restart + 2 && adapts) c.seq_eqa_init = true;
    if (opt.dd_after >= 0) c.seq_eqa_mode = cyc >= opt.dd_after ? 3 : opt.mode;
    if (opt.rde_after >= 0 && cyc >= opt.rde_after && (opt.dd_after < 0 || cyc < opt.dd_after)) c.seq_eqa_mode = 2;
    c.seq_eqa_track = opt.track_after >= 0 && cyc >= opt.track_after;
    if (opt.offset_hz != 0) {
      c.ctl_foe_log2n = 12;
      // the fine loop delay spans 6 reports at P = 8 and 12 above, so the gain must fall with P
      c.ctl_foe_fine_shift = p == 8 ? 3 : 6;
      // the estimate must start once the compensator bank holds the loaded setting
      if (cyc == restart + 600) c.seq_foe_go = true;
      c.seq_foe_fine_en = rx.out().foe_sts_coarse_done;
    }
    const Outputs &o = rx.out();
    if ((opt.commit || opt.qam_commit) && grid_cycle >= 0 && !cmt_sent && cyc > grid_cycle + 50 && o.tr.valid) {
      uint16_t cur_frame = static_cast<uint16_t>(o.grid.frame + ((o.tr.index - o.grid.start) >> 12));
      c.cmt_valid = true;
      c.cmt_frame = static_cast<uint16_t>(cur_frame + 2);
      c.cmt_mod = opt.qam_commit ? 1 : 0;
      c.cmt_ntaps = opt.commit ? 9 : rx.ntaps();
      c.cmt_mu = 9;
      cmt_sent = true;
      if (opt.qam_commit) {
        // rebuild the transmission with 16qam from that frame on; earlier frames do not change
        int fidx = static_cast<uint16_t>(c.cmt_frame - tx.frame0);
        qam_frame = fidx;
        Tx t2 = tx;
        t2.sym.clear();
        t2.databits.clear();
        t2.rng = std::mt19937(21);
        t2.qam_from = fidx;
        t2.make_frames(nframes);
        if (!tx.rendered.empty()) t2.render(static_cast<long>(tx.rendered.size()));
        tx = t2;
      }
    }
    rx.step(adc, true);
    const Outputs &r = rx.out();
    if (getenv("MODEL_DEBUG") && r.cpr.valid && opt.qam_commit && cyc > cycles - 1500) {
      auto lv = [](int v) { return v > 324 ? 486 : (v >= 0 ? 162 : (v >= -324 ? -162 : -486)); };
      for (int m = 0; m < p + 1; m++) {
        double e1 = r.cpr.xi[m] - lv(r.cpr.xi[m]), e2 = r.cpr.xq[m] - lv(r.cpr.xq[m]);
        qam_err += e1 * e1 + e2 * e2;
        qam_n += 2;
      }
    }
    if (r.eq.valid && cyc > cycles - 2000) {
      for (int m = 0; m < p + 1; m++) {
        double e1 = std::abs(std::abs(r.eq.xi[m]) - 368), e2 = std::abs(std::abs(r.eq.xq[m]) - 368);
        evm += e1 * e1 + e2 * e2;
        evm_n += 2;
      }
    }
    if (getenv("MODEL_DEBUG") && r.cdc.valid && opt.cd != 0 && r.cdc_bank && cyc > 400) {
      for (int j = 0; j < 2 * p; j++) {
        long i = 2L * p * (static_cast<long>(rx.cycle()) - 1 - 11 - Cdc::latency(p)) + j - 1;
        if (i < 0) continue;
        double e = r.cdc.lane[0][j] - 4 * ref.rendered[i][0];
        cderr += e * e;
        cderr_n++;
      }
    }
    if (getenv("MODEL_DEBUG") && r.cdc.valid && cyc > cycles - 2000) {
      for (int j = 0; j < 2 * p; j++) cdc_pow += double(r.cdc.lane[0][j]) * r.cdc.lane[0][j];
      cdc_n += 2 * p;
    }
    if (r.grid.load) grid_cycle = static_cast<long>(rx.cycle());
    acks += r.eq_cmt_ack + r.eqa_cmt_ack + r.cpr_cmt_ack + r.dmap_cmt_ack;
    if (getenv("MODEL_SLIPS") && (r.eq_cmt_ack || r.eqa_cmt_ack || r.cpr_cmt_ack || r.dmap_cmt_ack))
      std::printf("ack at cycle %ld: eq %d eqa %d cpr %d dmap %d\n", cyc, r.eq_cmt_ack, r.eqa_cmt_ack, r.cpr_cmt_ack,
                  r.dmap_cmt_ack);
    if (getenv("MODEL_SLIPS") && c.cmt_valid)
      std::printf("commit at cycle %ld for frame %d (grid frame %d start %u, tr index %u valid %d)\n", cyc, c.cmt_frame,
                  o.grid.frame, o.grid.start, o.tr.index, o.tr.valid);
    if (getenv("MODEL_SLIPS") && r.cpr_evt_slip)
      std::printf("slip at cycle %ld (grid %ld, commit sent %d, tr index %u)\n", cyc, grid_cycle, cmt_sent, r.tr.index);
    if (res) {
      res->slips = r.cpr_sts_slip_count;
      res->lost_events += r.fs_evt_lost;
      res->shifts += r.eqa_align_ack;
      res->grid_at_end = r.grid.valid;
    }
    if (r.m_axis.valid) {
      int filled = (r.m_axis.tuser >> 2) & 255;
      if (r.m_axis.tuser & 1) {
        cur.clear();
        in_frame = true;
      }
      for (int s = 0; s < filled; s++)
        for (int k = 0; k < 8; k++) {
          int v = static_cast<int>((r.m_axis.slot[s] >> (6 * k)) & 63);
          cur.push_back(v >= 32 ? v - 64 : v);
        }
      if (r.m_axis.last && in_frame) {
        llr_frames.push_back(cur);
        frame_mod.push_back((r.m_axis.tuser >> 1) & 1);
        in_frame = false;
      }
    }
  }
  if (getenv("MODEL_DEBUG"))
    std::printf("cd %d bank %d grid %ld frames %zu slips %d tr lock %d freq %d foe %d\n", rx.out().cdg_sts_cd_current, rx.out().cdc_bank, grid_cycle, llr_frames.size(),
                rx.out().cpr_sts_slip_count, rx.out().tr_sts_lock, rx.out().tr_sts_freq, rx.out().foe_sts_freq);
  if (getenv("MODEL_DEBUG") && qam_n) std::printf("16qam rms error at the carrier phase output %.1f\n", std::sqrt(qam_err / qam_n));
  if (getenv("MODEL_DEBUG")) std::printf("eqa used %ld skipped %ld\n", rx.eqa_used_blocks(), rx.eqa_skipped_blocks());
  if (getenv("MODEL_DEBUG") && evm_n)
    std::printf("eq rms error %.1f cdc rms %.1f cdc error %.2f\n", std::sqrt(evm / evm_n), std::sqrt(cdc_pow / cdc_n),
                cderr_n ? std::sqrt(cderr / cderr_n) : 0.0);
  if (getenv("MODEL_DEBUG"))
    std::printf("grid quad %d %d swap %d conj %d\n", rx.out().grid.quad_x, rx.out().grid.quad_y, rx.out().grid.swap,
                rx.out().grid.conj);
  EXPECT(llr_frames.size() >= 2);
  // find the transmitted frame of the first emitted frame, then every later one follows it
  int first = -1;
  if (opt.skip_frames) {
    llr_frames.erase(llr_frames.begin(), llr_frames.begin() + opt.skip_frames);
    frame_mod.erase(frame_mod.begin(), frame_mod.begin() + opt.skip_frames);
  }
  EXPECT(!llr_frames.empty());
  for (int f = 0; f < nframes && first < 0; f++) {
    bool match = true;
    for (int d = 0; d < kDataLen && match; d++)
      for (int b : {0, 1, 4, 5}) {
        int l = llr_frames[0][8 * d + b];
        if ((l < 0) != (tx.databits[f][d][b] == 1)) match = false;
      }
    if (match) first = f;
  }
  EXPECT(first >= 0);
  int bit_errors = 0;
  for (size_t k = 0; k < llr_frames.size(); k++) {
    int f = first + static_cast<int>(k);
    if (opt.dp_reset_at >= 0 && k > 0) {
      // frames after the reset restart the count
      bool match = false;
      for (int g = f; g < nframes && !match; g++) {
        bool ok = true;
        for (int d = 0; d < 64 && ok; d++)
          if ((llr_frames[k][8 * d] < 0) != (tx.databits[g][d][0] == 1)) ok = false;
        if (ok) {
          match = true;
          first += g - f;
          f = g;
        }
      }
      EXPECT(match);
    }
    bool qam = qam_frame >= 0 && f >= qam_frame;
    EXPECT(frame_mod[k] == (qam ? 1 : 0));
    EXPECT(llr_frames[k].size() == 8u * kDataLen);
    for (int d = 0; d < kDataLen; d++)
      for (int b = 0; b < 8; b++) {
        int l = llr_frames[k][8 * d + b];
        int bit = tx.databits[f][d][b];
        if (!qam && (b & 2)) {
          EXPECT(l == 0);
          continue;
        }
        EXPECT(l != 0);
        if ((l < 0) != (bit == 1)) bit_errors++;
      }
  }
  if (res) res->bit_errors = bit_errors;
  if (getenv("MODEL_DEBUG")) std::printf("bit errors %d\n", bit_errors);
  EXPECT(bit_errors <= opt.max_bit_errors);
  if (opt.commit || opt.qam_commit) EXPECT(acks == 4);
  if (res) {
    res->emitted = static_cast<int>(llr_frames.size());
    res->eq_error = evm_n ? std::sqrt(evm / evm_n) : 0;
    res->eqa_used = rx.eqa_used_blocks();
    res->eqa_skipped = rx.eqa_skipped_blocks();
  }
  return true;
}

// the compensator removes the channel dispersion of a shaped stream
bool test_cdc_dispersion(int d) {
  int p = 8;
  Tx a, b;
  a.p = b.p = p;
  a.frame0 = b.frame0 = 0;
  a.shaped = b.shaped = true;
  a.make_frames(2);
  b.make_frames(2);
  b.cd = d;
  long n = 2L * p * 600;
  a.render(n);
  b.render(n);
  Cdc cdc(p);
  for (int k = 0; k < 256; k++) {
    SinCos sc = sincos16(Cdg::phase_of(d, k) >> 16);
    cdc.banks[1][k] = Cplx{sc.c, sc.s};
  }
  int lat = Cdc::latency(p);
  double err = 0;
  long cnt = 0;
  for (long c = 0; c < 600; c++) {
    cdc.present();
    if (cdc.out.valid && c > 150)
      for (int j = 0; j < 2 * p; j++) {
        long i = 2L * p * (c - lat) + j;
        double e = cdc.out.lane[0][j] - 4 * a.rendered[i][0];
        err += e * e;
        cnt++;
      }
    SampleWord w;
    w.valid = true;
    for (int l = 0; l < 4; l++) {
      w.lane[l].resize(2 * p);
      for (int j = 0; j < 2 * p; j++) w.lane[l][j] = 4 * b.rendered[2L * p * c + j][l];
    }
    CdcIn ci;
    ci.fe = &w;
    ci.swap_req = c == 0;
    cdc.clock(ci);
  }
  EXPECT(cnt > 0 && std::sqrt(err / cnt) < 2.5);
  return true;
}

bool link(int p, int variant, int mode) {
  LinkOptions o;
  o.p = p;
  o.variant = variant;
  o.mode = mode;
  o.frames = p > 8 ? 16 : 9;
  return run_link(o);
}

// beat c of the transmitted symbols, w symbols wide
SymBeat tx_beat(const Tx &tx, long c, int w) {
  SymBeat b;
  b.resize(w);
  b.valid = true;
  b.index = static_cast<uint32_t>(c * w);
  for (int m = 0; m < w; m++) {
    const auto &v = tx.sym[c * w + m];
    b.xi[m] = v[0];
    b.xq[m] = v[1];
    b.yi[m] = v[2];
    b.yq[m] = v[3];
  }
  return b;
}

// a restart withdraws the grid at the next frame start, and the grid of the relock that follows
// stays published, because the wait for a withdrawal ends with it
bool test_fs_relock_after_withdrawal() {
  const int p = 8, w = p + 1;
  Tx tx;
  tx.p = p;
  tx.amp = 362;
  tx.frame0 = 500;
  tx.make_frames(16);
  Fs fs(p, 15);
  const long off_from = 6 * kFrameLen / w, off_until = off_from + 200;
  int loads = 0, falls = 0, lost = 0;
  bool was_valid = false;
  long relock_load = -1;
  for (long c = 0; (c + 1) * w <= static_cast<long>(tx.sym.size()); c++) {
    fs.present();
    loads += fs.grid.load;
    lost += fs.evt_lost;
    if (was_valid && !fs.grid.valid) falls++;
    if (fs.grid.load && c > off_until) relock_load = c;
    was_valid = fs.grid.valid;
    SymBeat b = tx_beat(tx, c, w);
    FsIn in;
    in.cpr = &b;
    in.enable = c < off_from || c >= off_until;
    fs.clock(in);
  }
  EXPECT(loads == 2 && falls == 1 && lost == 0);
  EXPECT(relock_load > 0 && fs.grid.valid);
  EXPECT(fs.grid.frame == static_cast<uint16_t>(tx.frame0 + (fs.grid.start / kFrameLen)));
  return true;
}

// an acknowledge without a request holds the trackers from its own cycle, which shows in their
// states one cycle later, so a frame start in the cycle of the acknowledge does not end the grid
// and the next frame start does
bool test_fs_loss_seen_in_tracker_states() {
  const int p = 8, w = p + 1;
  Tx tx;
  tx.p = p;
  tx.amp = 362;
  tx.frame0 = 900;
  tx.make_frames(12);
  Fs fs(p, 15);
  long ack = -1, fall = -1;
  int lost = 0, loads = 0;
  bool was_valid = false;
  for (long c = 0; (c + 1) * w <= static_cast<long>(tx.sym.size()); c++) {
    fs.present();
    loads += fs.grid.load;
    if (fall < 0) lost += fs.evt_lost;
    if (was_valid && !fs.grid.valid && fall < 0) fall = c;
    was_valid = fs.grid.valid;
    SymBeat b = tx_beat(tx, c, w);
    FsIn in;
    in.cpr = &b;
    in.enable = true;
    if (ack < 0 && fs.grid.valid && b.index > fs.grid.start + kFrameLen &&
        ((fs.grid.start - b.index) & (kFrameLen - 1)) <= static_cast<uint32_t>(p)) {
      ack = c;
      in.align_ack = true;
      in.align_index = b.index + w;
    }
    fs.clock(in);
  }
  const long frame_cycles = kFrameLen / w;
  EXPECT(loads >= 1 && ack > 0);
  EXPECT(fall >= ack + frame_cycles && fall <= ack + frame_cycles + 3);
  EXPECT(lost == 1);
  return true;
}

// both trackers locked on the two trainings at positions d apart request a shift of d for every
// |d| up to 7 in both variants, one training on both inputs requests the code -8, and a skew of 8
// is only reported
bool test_fs_skew_request() {
  const int p = 8, w = p + 1;
  for (int ntaps : {15, 31})
    for (int d = -8; d <= 9; d++) {
      const bool one_source = d == 9;
      Tx tx;
      tx.p = p;
      tx.amp = 362;
      tx.frame0 = 700;
      tx.make_frames(6);
      if (one_source)
        for (auto &v : tx.sym) v[2] = v[0], v[3] = v[1];
      Fs fs(p, ntaps);
      int first = -100, requests = 0;
      bool req_was = false;
      int reported = 0;
      const int skew = one_source ? 0 : d;
      for (long c = 0; (c + 1) * w + 16 <= static_cast<long>(tx.sym.size()); c++) {
        fs.present();
        if (fs.align_req && !req_was) {
          requests++;
          if (first == -100) first = static_cast<int>(sext(fs.align_skew, 4));
        }
        req_was = fs.align_req;
        if (fs.sts_pol_skew != 0) reported = static_cast<int>(sext(fs.sts_pol_skew, 12));
        SymBeat b = tx_beat(tx, c + 8, w);
        // the y output carries every symbol d symbols late
        for (int m = 0; m < w; m++) {
          const auto &v = tx.sym[(c + 8) * w + m - skew];
          b.yi[m] = v[2];
          b.yq[m] = v[3];
        }
        FsIn in;
        in.cpr = &b;
        in.enable = true;
        fs.clock(in);
      }
      bool ok;
      if (one_source)
        ok = requests >= 1 && first == -kAlignOneSource;
      else if (d == 0 || std::abs(d) > 7)
        ok = requests == 0 && reported == d;
      else
        ok = requests == 1 && first == d && reported == d;
      if (!ok) {
        detail = std::to_string(ntaps) + " taps, skew " + std::to_string(d) + ": " + std::to_string(requests) +
                 " requests, first " + std::to_string(first) + ", reported " + std::to_string(reported);
        return false;
      }
    }
  return true;
}

// campus dispersion start and rebuild

constexpr double kCdTurns = 2.3079967e-7;

double mf_response(int k) {
  double v = 0;
  for (int n = -15; n <= 15; n++) v += Eqa::matched_tap(31, std::abs(n)) * std::cos(2 * M_PI * k * n / 256.0);
  return v;
}

// one tap row as a centre-referenced frequency response
std::complex<double> row_response(const std::vector<Cplx> &h, int k) {
  std::complex<double> v = 0;
  for (int t = 0; t < 31; t++) v += std::complex<double>(h[t].re, h[t].im) * std::polar(1.0, -2 * M_PI * k * (t - 15) / 256.0);
  return v;
}

std::vector<Cplx> start_row(int cd) {
  std::vector<Cplx> h(31);
  for (int t = 0; t < 31; t++) h[t] = Eqa::start_tap(cd, std::abs(t - 15));
  return h;
}

Cplx round_away(std::complex<double> v) {
  auto r = [](double x) { return static_cast<i64>(x < 0 ? -std::floor(-x + 0.5) : std::floor(x + 0.5)); };
  return Cplx{r(v.real()), r(v.imag())};
}

// row 0 is the matched filter, the sign conjugates, and the response of every row is that of the
// unrounded 31 taps of the matched filter with the inverse dispersion of its setting, within the
// rounding of the taps
bool test_eqa_cd_start() {
  for (int d = 0; d < 16; d++) EXPECT(Eqa::start_table()[0][d].re == Eqa::matched_tap(31, d) && Eqa::start_table()[0][d].im == 0);
  for (int d = 0; d < 31; d++) EXPECT(Eqa::kernel_table()[0][d].im == 0);
  EXPECT(Eqa::cd_row(0) == 0 && Eqa::cd_row(15) == 0 && Eqa::cd_row(16) == 1 && Eqa::cd_row(-16) == 1);
  EXPECT(Eqa::cd_row(975) == 30 && Eqa::cd_row(976) == 31 && Eqa::cd_row(1000) == 31 && Eqa::cd_row(-1000) == 31);
  EXPECT(Eqa::cd_row(-32768) == 31 && Eqa::cd_row(32767) == 31);
  for (int cd : {-1000, -529, 300, 1000}) {
    for (int d = 0; d < 16; d++)
      EXPECT(Eqa::start_tap(cd, d).re == Eqa::start_tap(-cd, d).re && Eqa::start_tap(cd, d).im == -Eqa::start_tap(-cd, d).im);
    for (int d = 0; d < 31; d++)
      EXPECT(Eqa::kernel_tap(cd, d).re == Eqa::kernel_tap(-cd, d).re && Eqa::kernel_tap(cd, d).im == -Eqa::kernel_tap(-cd, d).im);
  }
  std::vector<double> mf(256);
  for (int k = -128; k < 128; k++) mf[k + 128] = k == -128 ? 0 : mf_response(k);
  for (int i = 0; i < 32; i++)
    for (int sign : {1, -1}) {
      const int cd = sign * 32 * i;
      std::vector<std::complex<double>> exact(31);
      for (int t = 0; t < 31; t++) {
        for (int k = -127; k <= 127; k++)
          exact[t] += mf[k + 128] * std::polar(1.0, 2 * M_PI * (cd * kCdTurns * k * k + k * (t - 15) / 256.0));
        exact[t] /= 256.0;
      }
      const std::vector<Cplx> h = start_row(cd);
      for (int k = -76; k <= 76; k++) {
        std::complex<double> want = 0;
        for (int t = 0; t < 31; t++) want += exact[t] * std::polar(1.0, -2 * M_PI * k * (t - 15) / 256.0);
        EXPECT(std::abs(row_response(h, k) - want) <= 31 * std::sqrt(0.5));
      }
    }
  return true;
}

// a rebuild of an X row made from the start set and a polarization rotation gives a Y row that is
// orthogonal to it over the signal band and carries the same dispersion
bool test_eqa_cd_rebuild() {
  for (int i : {0, 8, 16, 24, 31})
    for (int sign : {1, -1})
      for (double theta : {0.0, 0.6, 1.2}) {
        const int cd = sign * 32 * i;
        const std::complex<double> a = std::polar(std::cos(theta), 0.3 + theta), b = std::polar(std::sin(theta), -1.1 * theta);
        const std::vector<Cplx> s = start_row(cd);
        std::vector<Cplx> hxx(31), hxy(31), hyx, hyy;
        for (int t = 0; t < 31; t++) {
          const std::complex<double> v(s[t].re, s[t].im);
          hxx[t] = round_away(a * v);
          hxy[t] = round_away(b * v);
        }
        Eqa::rebuild_y(hxx, hxy, cd, hyx, hyy);
        double cross = 0, norm = 0;
        std::vector<std::complex<double>> ryx, ryy;
        for (int k = -76; k <= 76; k++) {
          const auto xx = row_response(hxx, k), xy = row_response(hxy, k);
          const auto yx = row_response(hyx, k), yy = row_response(hyy, k);
          cross += std::norm(xx * std::conj(yx) + xy * std::conj(yy));
          norm += (std::norm(xx) + std::norm(xy)) * (std::norm(yx) + std::norm(yy));
          ryx.push_back(yx);
          ryy.push_back(yy);
        }
        EXPECT(10 * std::log10(cross / norm + 1e-30) <= -30);
        // dispersion of the Y row: the setting whose ideal row, with a free complex gain, fits it best
        double best_err = 1e30;
        int best_cd = 0;
        for (int trial = -1100; trial <= 1100; trial += 4) {
          std::complex<double> dot = 0;
          double ref_energy = 0, y_energy = 0;
          std::vector<std::complex<double>> ref;
          for (int k = -76; k <= 76; k++) {
            const auto e = mf_response(k) * std::polar(1.0, 2 * M_PI * trial * kCdTurns * k * k);
            const auto fx = -std::conj(b) * e, fy = std::conj(a) * e;
            dot += std::conj(fx) * ryx[k + 76] + std::conj(fy) * ryy[k + 76];
            ref_energy += std::norm(fx) + std::norm(fy);
            y_energy += std::norm(ryx[k + 76]) + std::norm(ryy[k + 76]);
          }
          const double err = 1 - std::norm(dot) / (ref_energy * y_energy);
          if (err < best_err) best_err = err, best_cd = trial;
        }
        if (getenv("MODEL_DEBUG"))
          std::printf("rebuild at %d ps/nm, theta %.1f: cross %.1f dB, Y row fits %d ps/nm with %.1f dB\n", cd, theta,
                      10 * std::log10(cross / norm + 1e-30), best_cd, 10 * std::log10(best_err));
        EXPECT(std::abs(best_cd - cd) <= 32);
      }
  return true;
}

// campus singularity timing: the event and count in cycle e, flushes to e + 128, the Y filters
// written in e + 128 and loaded in e + 129, shift requests held to e + 129, seq_eqa_init in the
// window abandons the rebuild, and the active count of the write cycle applies
bool test_eqa_campus_window() {
  const int p = 8, w = 9, n = 31, lr = Eqa::kRebuildCycles;
  struct Step {
    bool init = false;
    int cd = 0;
    bool req = false;
    int skew = 0;
    int ntaps = 0;
    bool same = false;  // equal X and Y outputs for the singularity detector
  };
  struct Seen {
    std::vector<long> loads, sing, acks;
    std::map<long, TapSet> sets;
    int count = 0, cd_held = 0;
  };
  auto run_case = [&](long cycles, const std::function<Step(long, const Seen &)> &drive) {
    Eqa eqa(p, n);
    Seen seen;
    Grid g;
    SymBeat none;
    none.resize(w);
    TrBeat tr;
    for (auto &l : tr.lane) l.assign(2 * w, 0);
    std::mt19937 rng(9);
    for (long c = 0; c < cycles; c++) {
      const Step s = drive(c, seen);
      eqa.present(s.init);
      if (eqa.taps_load) {
        seen.loads.push_back(c);
        seen.sets[c] = eqa.taps;
      }
      if (eqa.evt_sing) seen.sing.push_back(c);
      if (eqa.align_ack) seen.acks.push_back(c);
      SymBeat eq;
      eq.resize(w);
      eq.valid = s.same;
      eq.index = static_cast<uint32_t>(c * w);
      for (int m = 0; m < w; m++) {
        eq.xi[m] = eq.yi[m] = (rng() & 1) ? 362 : -362;
        eq.xq[m] = eq.yq[m] = (rng() & 1) ? 362 : -362;
      }
      CommitBus cmt;
      cmt.now = s.ntaps > 0;
      cmt.ntaps = s.ntaps;
      EqaIn in;
      in.tr = &tr;
      in.eq = &eq;
      in.fb = &none;
      in.mode = 1;
      in.grid = &g;
      in.cmt = &cmt;
      in.init = s.init;
      in.cd_target = s.cd;
      in.align_req = s.req;
      in.align_skew = s.skew & 15;
      eqa.clock(in);
    }
    seen.count = eqa.sts_sing_count;
    seen.cd_held = eqa.cd_held();
    return seen;
  };
  auto same_taps = [](const TapSet &a, const TapSet &b) {
    for (size_t t = 0; t < a.size(); t++)
      for (int f = 0; f < 4; f++)
        if (a[t][f].re != b[t][f].re || a[t][f].im != b[t][f].im) return false;
    return true;
  };
  // the expected set after a rebuild from the start set of a setting, with an active count
  auto expected = [&](int cd_x, int cd_kernel, int active) {
    const std::vector<Cplx> x = start_row(cd_x);
    std::vector<Cplx> zero(n, Cplx{0, 0}), hyx, hyy;
    Eqa::rebuild_y(x, zero, cd_kernel, hyx, hyy);
    TapSet set(n);
    for (int t = 0; t < n; t++) {
      const bool on = tap_active(t, n, active);
      set[t][0] = on ? x[t] : Cplx{0, 0};
      set[t][1] = Cplx{0, 0};
      set[t][2] = on ? hyx[t] : Cplx{0, 0};
      set[t][3] = on ? hyy[t] : Cplx{0, 0};
    }
    return set;
  };
  auto start_set = [&](int cd) {
    TapSet set(n);
    for (int t = 0; t < n; t++) {
      set[t][0] = set[t][3] = Eqa::start_tap(cd, std::abs(t - 15));
      set[t][1] = set[t][2] = Cplx{0, 0};
    }
    return set;
  };

  // code -8, acknowledged at the write, then a shift request
  {
    Seen s = run_case(200, [&](long c, const Seen &seen) {
      Step st;
      st.init = c == 2;
      st.cd = 1000;
      if (c >= 20 && seen.acks.empty()) st.req = true, st.skew = -8;
      if (c >= 160 && seen.acks.size() < 2) st.req = true, st.skew = 2;
      return st;
    });
    const long e = 21;
    EXPECT(s.sing.size() == 1 && s.sing[0] == e && s.count == 1);
    EXPECT(s.acks.size() == 2 && s.acks[0] == e + lr && s.acks[1] == 161);
    EXPECT(s.loads.size() == 3 && s.loads[0] == 3 && s.loads[1] == e + lr + 1 && s.loads[2] == 162);
    EXPECT(same_taps(s.sets[3], start_set(1000)));
    EXPECT(same_taps(s.sets[e + lr + 1], expected(1000, 1000, n)));
    TapSet shifted = expected(1000, 1000, n);
    for (int t = 0; t < n; t++)
      for (int f = 2; f < 4; f++) shifted[t][f] = t + 4 < n ? shifted[t + 4][f] : Cplx{0, 0};
    EXPECT(same_taps(s.sets[162], shifted));
  }

  // seq_eqa_init in the window, at its first cycle and at its last cycle, ends the window and
  // acknowledges the request; a later rebuild uses the setting held by that initialization
  for (long at : {21L + 60, 21L, 21L + 128}) {
    Seen s = run_case(420, [&](long c, const Seen &seen) {
      Step st;
      st.init = c == 2 || c == at;
      st.cd = c == 2 ? 1000 : -500;
      if ((c >= 20 && seen.acks.empty()) || (c >= 250 && seen.acks.size() < 2)) st.req = true, st.skew = -8;
      return st;
    });
    EXPECT(s.sing.size() == 2 && s.sing[0] == 21 && s.sing[1] == 251 && s.count == 2);
    EXPECT(s.acks.size() == 2 && s.acks[0] == at && s.acks[1] == 251 + lr);
    EXPECT(s.loads.size() == 3 && s.loads[0] == 3 && s.loads[1] == at + 1 && s.loads[2] == 251 + lr + 1);
    EXPECT(same_taps(s.sets[at + 1], start_set(-500)));
    EXPECT(same_taps(s.sets[251 + lr + 1], expected(-500, -500, n)));
    EXPECT(s.cd_held == -500);
  }

  // a tap count that becomes active in the window applies to the written set
  {
    long ack8 = -1;
    Seen s = run_case(200, [&](long c, const Seen &seen) {
      Step st;
      st.init = c == 2;
      st.cd = -1000;
      if (!seen.acks.empty() && ack8 < 0) ack8 = seen.acks[0];
      if (c >= 20 && ack8 < 0) st.req = true, st.skew = -8;
      if (c == 80) st.ntaps = 21;
      return st;
    });
    EXPECT(s.loads.size() == 2 && s.loads[1] == 21 + lr + 1);
    EXPECT(same_taps(s.sets[21 + lr + 1], expected(-1000, -1000, 21)));
  }

  // a detected singularity: event 8 cycles after the last beat of the window, load LR + 1 later
  {
    Seen s = run_case(1300, [&](long c, const Seen &) {
      Step st;
      st.init = c == 2;
      st.cd = 600;
      st.same = c >= 4 && c < 4 + 1024;
      return st;
    });
    const long e = 4 + 1023 + 8;
    EXPECT(s.sing.size() == 1 && s.sing[0] == e && s.count == 1);
    EXPECT(s.loads.size() == 2 && s.loads[1] == e + lr + 1);
    EXPECT(same_taps(s.sets[e + lr + 1], expected(600, 600, n)));
  }

  // a request raised in a detected window is taken after it and moves nothing
  {
    const long e = 4 + 1023 + 8;
    Seen s = run_case(1300, [&](long c, const Seen &seen) {
      Step st;
      st.init = c == 2;
      st.cd = -300;
      st.same = c >= 4 && c < 4 + 1024;
      if (c >= e + 5 && seen.acks.empty()) st.req = true, st.skew = 3;
      return st;
    });
    EXPECT(s.acks.size() == 1 && s.acks[0] == e + lr + 1);
    EXPECT(s.loads.size() == 3 && s.loads[1] == e + lr + 1 && s.loads[2] == e + lr + 2);
    EXPECT(same_taps(s.sets[e + lr + 2], expected(-300, -300, n)));
  }
  return true;
}

}  // namespace

// SNR monitor within 0.5 dB of 10 log10(2^15 / N), and the build-dependent reset values
bool test_ctl_map() {
  EXPECT(Ctl::snr_of(0) == 0x7fff);
  for (int n = 1; n < 65536; n++) {
    const double exact = 10.0 * std::log10(32768.0 / n);
    EXPECT(std::fabs(Ctl::snr_of(n) / 16.0 - exact) <= 0.5);
  }
  for (int variant = 0; variant < 2; variant++)
    for (int p : {8, 16, 64}) {
      const auto map = Ctl::register_map(p, variant);
      auto find = [&](uint32_t offset) -> const Register * {
        for (const auto &r : map)
          if (r.offset == offset) return &r;
        return nullptr;
      };
      EXPECT(map.size() == 44);
      EXPECT(find(0x050)->reset == static_cast<uint32_t>(p / 2) << 16);
      EXPECT(find(0x054)->reset == 8u << 16 && find(0x054)->write_mask == 0x01ffffffu);
      EXPECT(((find(0x180)->write_mask >> 14) & 1) && ((find(0x184)->write_mask >> 14) & 1));
      EXPECT(find(0x000)->reset == 0x53420100u);
      EXPECT(find(0x004)->reset == (static_cast<uint32_t>(p) | (variant << 8) | ((variant ? 31u : 15u) << 16)));
      EXPECT(find(0x080)->reset == find(0x090)->reset);
      EXPECT(((find(0x080)->reset >> 16) & 15) == static_cast<uint32_t>(6 + ceil_log2(p / 8)));
      EXPECT(find(0x144)->reset == 0x7fff7fffu);
      EXPECT(find(0x084)->access == Access::kCmt && find(0x180)->access == Access::kW1c);
      const bool campus = variant != 0;
      EXPECT((find(0x024)->write_mask == 0) == campus);
      EXPECT((find(0x02c)->reset == 0) == campus);
      EXPECT(((find(0x184)->write_mask >> 11) & 1) != campus);
      EXPECT(((find(0x008)->write_mask >> 9) & 1) != campus);
    }
  return true;
}

// drives the register port of the control cycle model
struct CtlBench {
  CtlUnit unit;
  CtlIn in;
  int cycles = 0;

  CtlBench(int p, int variant) : unit(p, variant) {}
  void tick() {
    unit.clock(in);
    cycles++;
  }
  // address and data complete at one edge; returns the cycle of that edge
  int write(uint32_t addr, uint32_t data) {
    in.awaddr = addr;
    in.awvalid = true;
    in.wdata = data;
    in.wstrb = 0xf;
    in.wvalid = true;
    tick();
    const int edge = cycles;
    in.awvalid = in.wvalid = false;
    while (!unit.out().bvalid) tick();
    in.bready = true;
    tick();
    in.bready = false;
    return edge;
  }
  // runs a sequencer start and returns once SETTLE is entered after its gap
  void start_settle() {
    write(0x008, 2);
    while (unit.state() != CtlUnit::kSettle || unit.in_gap()) tick();
  }
  // fe_nodata per cycle from the first cycle of SETTLE; returns the index of its last cycle
  int settle(const std::vector<bool> &pattern) {
    int k = 0;
    while (unit.state() == CtlUnit::kSettle && k < 100000) {
      in.fe_nodata = k < static_cast<int>(pattern.size()) && pattern[k];
      tick();
      k++;
    }
    in.fe_nodata = false;
    return k - 1;
  }
};

std::vector<bool> runs(std::initializer_list<std::pair<bool, int>> parts) {
  std::vector<bool> v;
  for (const auto &part : parts) v.insert(v.end(), part.second, part.first);
  return v;
}

// port timing, soft reset and the polarization-skew interrupt as the control document times them
bool test_ctl_cycle_port() {
  CtlBench b(8, 0);
  EXPECT(!b.unit.out().awready && !b.unit.out().dp_rst_n);
  b.tick();
  EXPECT(b.unit.out().awready && b.unit.out().wready && b.unit.out().arready);
  EXPECT(b.unit.out().dp_rst_n && b.unit.out().cmt_now);
  b.tick();
  EXPECT(!b.unit.out().cmt_now);

  // a write with AW and W at edge n takes effect and answers at edge n + 1
  b.in.awaddr = 0x020;
  b.in.awvalid = true;
  b.in.wdata = 0x1234;
  b.in.wstrb = 0xf;
  b.in.wvalid = true;
  b.tick();
  b.in.awvalid = b.in.wvalid = false;
  EXPECT(!b.unit.out().bvalid && b.unit.out().cd_target == 0);
  b.tick();
  EXPECT(b.unit.out().bvalid && b.unit.out().bresp == 0 && b.unit.out().cd_target == 0x1234);
  b.in.bready = true;
  b.tick();
  b.in.bready = false;

  // soft reset: 16 cycles low from the end of the write cycle, cmt_now in the first cycle high
  const int edge = b.write(0x008, 1);
  int low = 0, first_high = 0;
  for (int i = 0; i < 40; i++) {
    if (!b.unit.out().dp_rst_n) low++;
    if (b.unit.out().cmt_now) first_high = b.cycles;
    b.tick();
  }
  // the write executes in the cycle after the edge, and write() returns one cycle into the reset
  EXPECT(low == 16 - 1);
  EXPECT(first_high == edge + 1 + 16);
  EXPECT((b.unit.irq_status() >> 12) & 1);

  // skew: the bit reads set two cycles after the first non-zero value
  b.write(0x180, 0xffffffffu);
  b.in.pol_skew = 5;
  b.tick();
  EXPECT(((b.unit.irq_status() >> 13) & 1) == 0);
  b.tick();
  EXPECT((b.unit.irq_status() >> 13) & 1);
  return true;
}

// the worked examples of the settle time and the step timing
bool test_ctl_cycle_sequencer() {
  struct Case {
    int los;
    bool gap_nodata;
    std::vector<bool> pattern;
    int last;
  };
  const std::vector<Case> cases = {
      {100, false, runs({{false, 200}, {true, 99}}), 299},
      {100, false, runs({{false, 200}, {true, 100}}), 299 + 257},
      {100, false, runs({{false, 200}, {true, 1000}}), 1199 + 257},
      {100, true, runs({{true, 95}}), 256},
      {100, true, runs({{true, 96}}), 95 + 257},
      {0, false, runs({{false, 200}, {true, 1000}}), 1200},
      {0, true, runs({{true, 10}}), 256},
  };
  for (const Case &c : cases) {
    CtlBench b(8, 0);
    b.tick();
    b.write(0x040, (4u << 16) | 1u);
    b.write(0x01c, static_cast<uint32_t>(c.los));
    b.write(0x008, 2);
    // the start pulse and the gap
    while (b.unit.state() != CtlUnit::kSettle || !b.unit.in_gap()) b.tick();
    b.in.fe_nodata = c.gap_nodata;
    while (b.unit.in_gap()) b.tick();
    EXPECT(b.settle(c.pattern) == c.last);
    EXPECT(b.unit.state() == CtlUnit::kCd && !b.unit.in_gap());
  }

  // a step whose condition holds on entry lasts exactly 17 cycles, RDE lasts RDE_DWELL x U + 1 with
  // U = 2048 / P cycles, and SETTLE ends at SETTLE x U
  for (int p : {8, 64}) {
    const int unit = 2048 / p;
    CtlBench b(p, 0);
    b.tick();
    b.write(0x080, 0x00a60f01u);  // 16QAM
    b.write(0x084, 1u << 16);     // immediate
    b.write(0x050, (4u << 16) | 2u);
    b.write(0x008, 2);
    b.in.tr_lock = b.in.converged = b.in.coarse_done = b.in.cpr_lock = b.in.fs_lock = b.in.frnum_ok = true;
    std::vector<int> length(10, 0);
    for (int i = 0; i < 4000 && b.unit.state() != CtlUnit::kTrack; i++) {
      if (!b.unit.in_gap()) length[b.unit.state()]++;
      b.tick();
    }
    EXPECT(b.unit.state() == CtlUnit::kTrack);
    EXPECT(length[CtlUnit::kTr] == 17 && length[CtlUnit::kCpr] == 17 && length[CtlUnit::kFs] == 17);
    EXPECT(length[CtlUnit::kRde] == 2 * unit + 1);
    EXPECT(length[CtlUnit::kSettle] == 4 * unit + 1);
    // ACQ_LOCKED reads set from the second cycle of TRACK
    EXPECT(((b.unit.irq_status() >> 3) & 1) == 0);
    b.tick();
    EXPECT((b.unit.irq_status() >> 3) & 1);
  }

  // a time-out T fires at the end of the cycle in which the step timer reaches T x U
  for (int p : {8, 64}) {
    const uint32_t unit = 2048u / static_cast<uint32_t>(p);
    CtlBench b(p, 0);
    b.tick();
    b.write(0x048, (3u << 16) | 5u);  // FOE_TO 3, CMA_TO 5
    b.write(0x008, 2);
    b.in.tr_lock = true;
    while (b.unit.state() != CtlUnit::kCma || b.unit.in_gap()) b.tick();
    uint32_t cycles = 0;
    while (b.unit.state() == CtlUnit::kCma && !b.unit.in_gap()) {
      b.tick();
      cycles++;
    }
    EXPECT(cycles == 5 * unit + 1 && b.unit.state() == CtlUnit::kTr && b.unit.in_gap());
  }
  return true;
}

// the low-SNR count on frame ticks in TRACK, its event, interrupt and restart from CMA
bool test_ctl_low_snr() {
  for (int restart : {0, 1}) {
    const int p = 8;
    CtlBench b(p, 0);
    b.tick();
    b.write(0x054, (static_cast<uint32_t>(restart) << 24) | (3u << 16) | 160u);  // 10 dB, 3 frames
    b.write(0x008, 2);
    b.in.tr_lock = b.in.converged = b.in.coarse_done = b.in.cpr_lock = b.in.fs_lock = b.in.frnum_ok = true;
    b.in.nvar_x = b.in.nvar_y = 1024;  // 15 dB
    while (b.unit.state() != CtlUnit::kTrack) b.tick();

    // beats of P + 1 symbols from frame 0x100 on
    uint32_t index = 0;
    int phase = 0;
    auto step = [&]() {
      phase += p;
      b.in.tr_valid = phase >= p + 1;
      if (b.in.tr_valid) {
        phase -= p + 1;
        index += p + 1;
      }
      b.in.tr_index = index;
      b.tick();
    };
    b.in.grid_valid = true;
    b.in.grid_start = 0;
    b.in.grid_frame = 0x100;
    const int frame_cycles = 4096 / p;
    for (int i = 0; i < 4 * frame_cycles; i++) step();
    EXPECT(b.unit.low_count() == 0);

    // two frames low, one good frame, then three low frames make the event
    b.in.nvar_x = 16384;  // 3 dB
    for (int i = 0; i < 2 * frame_cycles + 20; i++) step();
    EXPECT(b.unit.low_count() == 2);
    b.in.nvar_x = 1024;
    for (int i = 0; i < frame_cycles; i++) step();
    EXPECT(b.unit.low_count() == 0);
    b.in.nvar_y = 16384;
    const uint64_t restarts = b.unit.restart_events();
    while (b.unit.low_events() == 0) step();
    EXPECT(b.unit.low_count() == 0);
    EXPECT(((b.unit.irq_status() >> 14) & 1) == 0);
    step();
    EXPECT((b.unit.irq_status() >> 14) & 1);
    EXPECT(b.unit.restart_events() == restarts + static_cast<uint64_t>(restart));
    if (restart) {
      EXPECT(b.unit.state() == CtlUnit::kCma && b.unit.in_gap());
      EXPECT((b.unit.read(0x108, b.in) & 0xfffu) == ((4u << 8) | (9u << 4) | 8u));
    } else {
      EXPECT(b.unit.state() == CtlUnit::kTrack);
      // a held low SNR raises the event again FRAMES frames later
      for (int i = 0; i < 3 * frame_cycles + 20; i++) step();
      EXPECT(b.unit.low_events() == 2);
      // the count clears without a grid
      for (int i = 0; i < frame_cycles; i++) step();
      b.in.grid_valid = false;
      step();
      step();
      EXPECT(b.unit.low_count() == 0);
    }
  }
  return true;
}

// FRAMES written at or below a running count: the event comes at the next low frame tick
bool test_ctl_low_snr_frames_write() {
  for (int restart : {0, 1}) {
    const int p = 8;
    CtlBench b(p, 0);
    b.tick();
    b.write(0x054, 0x7000u);  // SNR_MIN above every reading, FRAMES = 0
    b.write(0x008, 2);
    b.in.tr_lock = b.in.converged = b.in.coarse_done = b.in.cpr_lock = b.in.fs_lock = b.in.frnum_ok = true;
    b.in.nvar_x = b.in.nvar_y = 103;  // 25 dB
    while (b.unit.state() != CtlUnit::kTrack) b.tick();

    // beats of P + 1 symbols, with the frame ticks counted and the last one kept
    uint32_t index = 0;
    int phase = 0, ticks = 0, last_tick = -1;
    auto step = [&]() {
      phase += p;
      b.in.tr_valid = phase >= p + 1;
      if (b.in.tr_valid) {
        phase -= p + 1;
        index += p + 1;
      }
      b.in.tr_index = index;
      if (b.in.grid_valid && b.unit.tick_pending()) {
        ticks++;
        last_tick = b.cycles;
      }
      b.tick();
    };
    auto run_ticks = [&](int n) {
      const int target = ticks + n;
      while (ticks < target) step();
    };
    // a write whose AW and W complete at one edge, under traffic; returns the cycle it executes in
    auto write = [&](uint32_t addr, uint32_t data) {
      b.in.awaddr = addr;
      b.in.awvalid = b.in.wvalid = true;
      b.in.wdata = data;
      b.in.wstrb = 0xf;
      step();
      const int executes = b.cycles;
      b.in.awvalid = b.in.wvalid = false;
      while (!b.unit.out().bvalid) step();
      b.in.bready = true;
      step();
      b.in.bready = false;
      return executes;
    };
    const uint32_t health = (static_cast<uint32_t>(restart) << 24) | 0x7000u;
    b.in.grid_valid = true;
    b.in.grid_start = 0;
    b.in.grid_frame = 0x100;
    const int frame_cycles = 4096 / p;

    // the count runs with FRAMES = 0 and gives no event
    run_ticks(10);
    EXPECT(b.unit.low_count() == 10 && b.unit.low_events() == 0);
    EXPECT(((b.unit.irq_status() >> 14) & 1) == 0);

    // FRAMES = 8 written mid-frame at a count of 10
    for (int i = 0; i < frame_cycles / 2; i++) step();
    const uint64_t restarts = b.unit.restart_events();
    const int executes = write(0x054, health | (8u << 16));
    const int ticks_at_write = ticks;
    while (b.unit.low_events() == 0 && b.cycles < executes + 2 * frame_cycles) step();
    EXPECT(b.unit.low_events() == 1 && ticks == ticks_at_write + 1 && last_tick > executes);
    EXPECT(b.cycles == last_tick + 1 && b.unit.low_count() == 0);
    EXPECT(((b.unit.irq_status() >> 14) & 1) == 0);
    step();
    EXPECT((b.unit.irq_status() >> 14) & 1);
    EXPECT(b.unit.restart_events() == restarts + static_cast<uint64_t>(restart));
    if (restart) {
      EXPECT(b.unit.state() == CtlUnit::kCma && b.unit.in_gap());
      EXPECT((b.unit.read(0x108, b.in) & 0xfffu) == ((4u << 8) | (9u << 4) | 8u));
      continue;
    }

    // the count restarts from zero, so a held low SNR gives the next event FRAMES ticks later
    run_ticks(7);
    EXPECT(b.unit.low_count() == 7 && b.unit.low_events() == 1);
    run_ticks(1);
    step();
    EXPECT(b.unit.low_count() == 0 && b.unit.low_events() == 2);

    // FRAMES written one above the count and equal to it fire at the next tick, above it later
    for (uint32_t above : {1u, 0u, 2u}) {
      write(0x054, health);
      run_ticks(5);
      EXPECT(b.unit.low_count() == 5);
      const uint64_t events = b.unit.low_events();
      write(0x054, health | ((5u + above) << 16));
      run_ticks(1);
      step();
      EXPECT(b.unit.low_events() == events + (above <= 1 ? 1 : 0));
      if (above > 1) {
        run_ticks(1);
        step();
        EXPECT(b.unit.low_events() == events + 1 && b.unit.low_count() == 0);
      }
    }

    // a good frame after the write clears the count and gives no event
    write(0x054, health);
    run_ticks(5);
    write(0x054, health | (3u << 16));
    b.in.nvar_x = b.in.nvar_y = 0;  // MON_SNR 0x7fff, not below SNR_MIN
    const uint64_t events = b.unit.low_events();
    run_ticks(1);
    step();
    EXPECT(b.unit.low_count() == 0 && b.unit.low_events() == events);
  }
  return true;
}

// sequencer with every unit status high, in TRACK
CtlBench track_bench(int p) {
  CtlBench b(p, 0);
  b.tick();
  b.write(0x008, 2);
  b.in.tr_lock = b.in.converged = b.in.coarse_done = b.in.cpr_lock = b.in.fs_lock = b.in.frnum_ok = true;
  while (b.unit.state() != CtlUnit::kTrack) b.tick();
  return b;
}

// restart cause, state and restart state of SEQ_INFO
uint32_t seq_info(const CtlBench &b) { return b.unit.read(0x108, b.in) & 0xfffu; }

// LOS_CFG written below a running count declares once, in the first cycle with the new value
bool test_ctl_los_write_below_run() {
  for (uint32_t before : {0u, 2000u}) {
    CtlBench b = track_bench(8);
    b.write(0x01c, before);
    b.write(0x180, 0xffffffffu);
    b.in.fe_nodata = true;
    for (int i = 0; i < 600; i++) b.tick();
    const uint64_t restarts = b.unit.restart_events();

    // the write executes in cycle e and applies from e + 1, which declares; write() returns in e + 2
    const int edge = b.write(0x01c, 300);
    EXPECT(b.cycles == edge + 2);
    EXPECT(b.unit.state() == CtlUnit::kTrack && b.unit.restart_events() == restarts);
    EXPECT((b.unit.read(0x100, b.in) >> 19) & 1);
    EXPECT(((b.unit.irq_status() >> 7) & 1) == 0);
    b.tick();
    EXPECT(b.unit.state() == CtlUnit::kSettle && b.unit.in_gap());
    EXPECT(seq_info(b) == ((1u << 8) | (9u << 4) | 7u));
    EXPECT((b.unit.irq_status() >> 7) & 1);
    EXPECT(b.unit.restart_events() == restarts + 1);

    // the run declares nothing more, also after a lower write
    b.write(0x180, 1u << 7);
    for (int i = 0; i < 1000; i++) b.tick();
    b.write(0x01c, 100);
    for (int i = 0; i < 1000; i++) b.tick();
    EXPECT(((b.unit.irq_status() >> 7) & 1) == 0 && b.unit.restart_events() == restarts + 1);
    EXPECT((b.unit.read(0x100, b.in) >> 19) & 1);
    EXPECT(b.unit.state() == CtlUnit::kSettle && b.unit.timer() == 0);

    // STATUS.LOS clears after the first cycle with data, and a new run declares again
    b.in.fe_nodata = false;
    b.tick();
    EXPECT(((b.unit.read(0x100, b.in) >> 19) & 1) == 0);
    b.in.fe_nodata = true;
    for (int i = 0; i < 100; i++) b.tick();
    EXPECT(((b.unit.irq_status() >> 7) & 1) == 0);
    b.tick();
    EXPECT((b.unit.irq_status() >> 7) & 1);
  }
  return true;
}

// a time-out written below the step timer fires in the first cycle with the new value
bool test_ctl_timeout_write_below_timer() {
  for (int p : {8, 64}) {
    const int unit = 2048 / p;
    CtlBench b(p, 0);
    b.tick();
    b.write(0x044, 0);
    b.write(0x008, 2);
    while (b.unit.state() != CtlUnit::kTr || b.unit.in_gap()) b.tick();
    for (int i = 0; i < 4 * unit; i++) b.tick();
    b.write(0x180, 0xffffffffu);
    const uint64_t restarts = b.unit.restart_events();
    const int edge = b.write(0x044, 1u << 16);
    EXPECT(b.cycles == edge + 2);
    EXPECT(b.unit.state() == CtlUnit::kSettle && b.unit.in_gap());
    EXPECT(seq_info(b) == ((1u << 8) | (3u << 4) | 4u));
    EXPECT(b.unit.restart_events() == restarts + 1);
    b.tick();
    EXPECT(((b.unit.irq_status() >> 4) & 3) == 3);
  }
  return true;
}

// FS completes only with the convergence flag high as well, and otherwise times out to CMA
bool test_ctl_fs_needs_converged() {
  const int unit = 256;
  CtlBench b(8, 0);
  b.tick();
  b.write(0x04c, (2u << 16) | 64u);  // FS_TO 2
  b.write(0x008, 2);
  b.in.tr_lock = b.in.converged = b.in.coarse_done = b.in.cpr_lock = true;
  while (b.unit.state() != CtlUnit::kFs || b.unit.in_gap()) b.tick();
  b.in.converged = false;
  b.in.fs_lock = b.in.frnum_ok = true;
  int cycles = 0;
  while (b.unit.state() == CtlUnit::kFs && !b.unit.in_gap()) {
    b.tick();
    cycles++;
  }
  EXPECT(cycles == 2 * unit + 1 && b.unit.state() == CtlUnit::kCma && b.unit.in_gap());
  EXPECT(seq_info(b) == ((4u << 8) | (7u << 4) | 4u));

  // with the flag back the step takes its 17 cycles
  b.in.converged = true;
  while (b.unit.state() != CtlUnit::kFs || b.unit.in_gap()) b.tick();
  cycles = 0;
  while (b.unit.state() == CtlUnit::kFs) {
    b.tick();
    cycles++;
  }
  EXPECT(cycles == 17 && b.unit.state() == CtlUnit::kTrack);
  return true;
}

// TRACK restarts from CMA when the convergence flag stays low for CMA_TO x U cycles
bool test_ctl_unconverged_in_track() {
  for (int p : {8, 64}) {
    const uint32_t unit = 2048u / static_cast<uint32_t>(p);
    CtlBench b = track_bench(p);
    b.write(0x048, (128u << 16) | 2u);  // CMA_TO 2
    b.write(0x180, 0xffffffffu);
    const uint64_t restarts = b.unit.restart_events();

    // a run one short, broken by one cycle with the flag, and CMA_TO = 0
    b.in.converged = false;
    for (uint32_t i = 0; i < 2 * unit - 1; i++) b.tick();
    EXPECT(b.unit.unconverged_run() == 2 * unit - 1);
    b.in.converged = true;
    b.tick();
    EXPECT(b.unit.unconverged_run() == 0);
    b.write(0x048, 128u << 16);
    b.in.converged = false;
    for (uint32_t i = 0; i < 3 * unit; i++) b.tick();
    EXPECT(b.unit.state() == CtlUnit::kTrack && b.unit.restart_events() == restarts);

    // CMA_TO written below the run takes the fault in the first cycle with the new value
    const int edge = b.write(0x048, (128u << 16) | 1u);
    EXPECT(b.cycles == edge + 2 && b.unit.state() == CtlUnit::kCma && b.unit.in_gap());
    EXPECT(seq_info(b) == ((4u << 8) | (9u << 4) | 9u));
    b.tick();
    EXPECT(((b.unit.irq_status() >> 4) & 3) == 1);
    EXPECT(b.unit.restart_events() == restarts + 1);

    // from the first cycle low, the fault is taken at the end of cycle CMA_TO x U
    b.in.converged = true;
    while (b.unit.state() != CtlUnit::kTrack) b.tick();
    for (int i = 0; i < 100; i++) b.tick();
    b.in.converged = false;
    uint32_t cycles = 0;
    while (b.unit.state() == CtlUnit::kTrack) {
      b.tick();
      cycles++;
    }
    EXPECT(cycles == unit && b.unit.state() == CtlUnit::kCma && seq_info(b) == ((4u << 8) | (9u << 4) | 9u));
    b.tick();
    EXPECT(b.unit.unconverged_run() == 0);
    b.in.converged = true;
    while (b.unit.state() != CtlUnit::kTrack) b.tick();
    EXPECT(b.unit.restart_events() == restarts + 2);
  }

  // an uncured divergence wins over it, and it wins over a low SNR
  struct Beats {
    uint32_t index = 0;
    int phase = 0;
    void step(CtlBench &b) {
      phase += 8;
      b.in.tr_valid = phase >= 9;
      if (b.in.tr_valid) {
        phase -= 9;
        index += 9;
      }
      b.in.tr_index = index;
      b.tick();
    }
  };
  for (int other : {6, 8}) {
    const uint32_t unit = 256;
    CtlBench b = track_bench(8);
    Beats beats;
    b.write(0x048, (128u << 16) | 1u);
    if (other == 6) {
      b.in.evt_diverge = true;
      beats.step(b);
      b.in.evt_diverge = false;
      b.in.converged = false;
      for (uint32_t i = 0; i < unit - 1; i++) beats.step(b);
      EXPECT(b.unit.unconverged_run() == unit - 1);
      b.in.evt_diverge = true;
      beats.step(b);
      EXPECT(seq_info(b) == ((4u << 8) | (9u << 4) | 6u));
    } else {
      // every frame low; FRAMES = 1 is written just after a tick, so the next tick gives the event
      const uint32_t health = (1u << 24) | 0x7000u;
      b.write(0x054, health);
      b.in.nvar_x = b.in.nvar_y = 1024;
      b.in.grid_valid = true;
      b.in.grid_frame = 0x100;
      for (int ticks = 0; ticks < 2;) {
        if (b.unit.tick_pending()) ticks++;
        beats.step(b);
      }
      b.write(0x054, health | (1u << 16));
      EXPECT(b.unit.low_count() >= 1 && b.unit.low_events() == 0);
      CtlBench probe = b;
      Beats probe_beats = beats;
      uint32_t until = 0;
      while (!probe.unit.tick_pending()) {
        probe_beats.step(probe);
        until++;
      }
      EXPECT(until >= unit);
      for (uint32_t i = 0; i < until - unit + 1; i++) beats.step(b);
      b.in.converged = false;
      for (uint32_t i = 0; i < unit - 1; i++) beats.step(b);
      EXPECT(b.unit.tick_pending() && b.unit.unconverged_run() == unit - 1);
      beats.step(b);
      EXPECT(seq_info(b) == ((4u << 8) | (9u << 4) | 9u) && b.unit.low_events() == 1);
    }
    EXPECT(b.unit.state() == CtlUnit::kCma && b.unit.in_gap());
  }
  return true;
}

// blind scan at P = 64 in the closed loop, noiseless shaped pulses: eight candidates around the
// channel's dispersion with the reset window and gap, the choice within one step
bool test_scan_closed_loop_p64() {
  const int p = 64;
  for (int cd : {-3700, 1200, 4900}) {
    Receiver rx(p, 0);
    Tx tx;
    tx.p = p;
    tx.frame0 = 0xfffd;
    tx.shaped = true;
    const long cycles = 10 * 400;
    tx.make_frames(static_cast<int>(cycles * p / kFrameLen) + 2);
    tx.cd = cd;
    tx.render(2 * p * cycles);
    Controls &c = rx.ctl;
    c.ctl_fe_dc_shift = 0;
    c.ctl_fe_gs_en = false;
    c.ctl_cd_step_max = 0;
    c.ctl_cd_step_gap = 256;
    c.ctl_scan_start = cd - 700;
    c.ctl_scan_stop = cd + 500;
    c.ctl_scan_step = 170;
    c.ctl_scan_dwell = 16384 / p;
    // bank generation of each timing-recovery input word, and the windows of the generator
    // document: every tone update counted must read words of its candidate's generation only
    const long settle = Cdg::settle(p), dwell = c.ctl_scan_dwell;
    const long tone_t = 16, sub_block = 8, candidates = 8;
    std::vector<long> generation_of;
    long generation = 0, acks = 0, counted = 0, foreign = 0;
    bool have_tag = false, tag = false;
    std::vector<std::pair<long, long>> windows;
    std::vector<bool> ack_bank;
    bool done = false;
    for (long cyc = 0; cyc < cycles && !done; cyc++) {
      std::array<std::vector<int>, 4> adc;
      for (int l = 0; l < 4; l++) {
        adc[l].resize(2 * p);
        for (int j = 0; j < 2 * p; j++) adc[l][j] = tx.sample(2L * p * cyc + j, l);
      }
      c.clear_pulses();
      c.dp_rst_n = cyc >= 2;
      if (cyc == 2) {
        c.cmt_now = true;
        c.cmt_ntaps = rx.ntaps();
        c.cmt_mu = 6 + ceil_log2(p / 8);
        c.cmt_mu_track = 10;
        c.cmt_mod = 0;
      }
      c.seq_scan_go = cyc == 3;
      rx.step(adc, true);
      const Outputs &o = rx.out();
      if (o.cdc_swap_ack) ack_bank.push_back(o.cdc_active_bank);
      if (o.cdc.valid) {
        // no block is valid before the first swap, so the first valid word belongs to the last
        // acknowledged swap of its bank
        if (!have_tag)
          for (long k = static_cast<long>(ack_bank.size()); k >= 1 && generation == 0; k--)
            if (ack_bank[k - 1] == o.cdc_bank) generation = k;
        if (have_tag && o.cdc_bank != tag) generation++;
        have_tag = true;
        tag = o.cdc_bank;
      }
      generation_of.push_back(o.cdc.valid ? generation : -1);
      if (o.cdc_swap_ack) {
        acks++;
        if (o.cdg_sts_scan_busy && static_cast<long>(windows.size()) < candidates) windows.push_back({cyc, acks});
      }
      if (o.tr_tone_valid && !windows.empty()) {
        const long a = windows.back().first;
        if (cyc >= a + settle && cyc < a + settle + dwell) {
          counted++;
          bool clean = true;
          for (long k = cyc - tone_t - 3 - sub_block; k <= cyc - tone_t - 2; k++)
            clean = clean && k >= 0 && generation_of[k] == windows.back().second;
          if (!clean) foreign++;
        }
      }
      done = o.cdg_sts_scan_done;
    }
    const int best = rx.out().cdg_sts_scan_best;
    if (getenv("MODEL_DEBUG"))
      std::printf("p %d dispersion %d scan best %d, %ld tone updates in %zu windows, %ld from another bank\n", p, cd,
                  best, counted, windows.size(), foreign);
    EXPECT(done);
    EXPECT(static_cast<long>(windows.size()) == candidates);
    EXPECT(counted == candidates * dwell / sub_block && foreign == 0);
    EXPECT(std::abs(best - cd) <= 170);
  }
  return true;
}

int main() {
  run("frame_crc", test_frame_crc);
  run("ctl_register_map", test_ctl_map);
  run("ctl_cycle_port", test_ctl_cycle_port);
  run("ctl_cycle_sequencer", test_ctl_cycle_sequencer);
  run("frame_sequences", test_sequences);
  run("sine_table", test_sine_table);
  run("cpr_constant_tables", test_search_tables);
  run("fe_deskew_taps", test_fe_taps);
  run("fe_transparent", test_fe_transparent);
  run("fe_dc_and_orthogonalization", test_fe_adaptation);
  run("cdg_zero_and_step_timing", test_cdg_zero_and_timing);
  run("cdg_scan", test_cdg_scan);
  run("cdg_scan_budget", test_cdg_scan_budget);
  run("cdc_impulse_d0", test_cdc_impulse);
  run("cdc_unit_latency", test_cdc_unit_latency);
  run("tr_nominal", test_tr_nominal);
  run("tr_elastic_conservation", test_tr_conservation);
  run("tr_lock_noise", test_tr_lock_noise);
  run("tr_gear_shift", test_tr_gear_shift);
  run("tr_campus_lag", test_tr_campus_lag);
  run("tr_campus_detector_stream", test_tr_campus_detector);
  run("tr_campus_determinant_parts", test_tr_campus_parts);
  run("tr_campus_tone_1000", test_tr_campus_tone);
  run("tr_determinant_stream", test_tr_determinant);
  run("tr_dgd_lock", test_tr_dgd_lock);
  run("tr_campus_dgd_lock", test_tr_campus_dgd_lock);
  run("eq_spike", test_eq_spike);
  run("eqa_errors", test_eqa_errors);
  run("eqa_singularity", test_eqa_singularity);
  run("eqa_rollback", test_eqa_rollback);
  run("eqa_separation_verdict", test_eqa_separation_verdict);
  run("eqa_verdict_clears_converged", test_eqa_verdict_clears_converged);
  run("eqa_kick_choice", test_eqa_kick_choice);
  run("eqa_kick_bench_traffic", test_eqa_kick_bench_traffic);
  run("eqa_power_period_p8", [] { return test_eqa_power_period(8); });
  run("eqa_power_period_p64", [] { return test_eqa_power_period(64); });
  run("eqa_matched_start", test_eqa_matched_start);
  run("eqa_dd_gain", test_eqa_dd_gain);
  run("eqa_type_change", test_eqa_type_change);
  run("eqa_tracking_step", test_eqa_tracking_step);
  run("eqa_input_level", test_eqa_input_level);
  run("eqa_level_gap", test_eqa_level_gap);
  run("eqa_level_low", test_eqa_level_low);
  run("eqa_level_start", test_eqa_level_start);
  run("eqa_first_level", test_eqa_first_level);
  run("eqa_tap_shift", test_eqa_tap_shift);
  run("eqa_shift_active_count", test_eqa_shift_active_count);
  run("eqa_cd_start", test_eqa_cd_start);
  run("eqa_cd_rebuild", test_eqa_cd_rebuild);
  run("eqa_campus_window", test_eqa_campus_window);
  run("cpr_commit_timing", test_cpr_commit_timing);
  run("dmap_llr_values", test_llr_values);
  run("foe_cordic", test_foe_cordic);
  run("bus_packing", test_packing);
  run("fs_correlator", test_fs_correlator);
  run("fs_relock_after_withdrawal", test_fs_relock_after_withdrawal);
  run("fs_loss_seen_in_tracker_states", test_fs_loss_seen_in_tracker_states);
  run("fs_skew_request", test_fs_skew_request);
  run("cdc_dispersion_stream_2000", [] { return test_cdc_dispersion(2000); });
  run("cdc_dispersion_stream_-4000", [] { return test_cdc_dispersion(-4000); });
  run("link_metro_p8_hold", [] { return link(8, 0, 0); });
  run("link_campus_p8_cma", [] { return link(8, 1, 1); });
  run("link_metro_p64_hold", [] { return link(64, 0, 0); });
  run("link_campus_p16_cma", [] { return link(16, 1, 1); });
  run("link_metro_p8_tap_commit", [] {
    LinkOptions o;
    o.commit = true;
    o.frames = 16;
    return run_link(o);
  });
  run("link_metro_p8_qam_commit", [] {
    LinkOptions o;
    o.qam_commit = true;
    o.frames = 16;
    return run_link(o);
  });
  run("link_metro_p8_qam_rde_dd", [] {
    LinkOptions o;
    o.qam_commit = true;
    o.shaped = true;
    o.echo = 0.15;
    o.mode = 1;
    o.rde_after = 4000;
    o.dd_after = 6000;
    o.frames = 18;
    o.skip_frames = 4;
    LinkResult r;
    if (!run_link(o, &r)) return false;
    std::printf("     16qam from a scheduled frame under cma, rde and dd: %d frames checked, %d slips\n", r.emitted,
                r.slips);
    EXPECT(r.slips == 0);
    return true;
  });
  run("link_metro_p8_dp_reset", [] {
    LinkOptions o;
    o.frames = 20;
    o.dp_reset_at = 4000;
    return run_link(o);
  });
  for (double ppm : {200.0, -200.0}) {
    std::string name = std::string("link_metro_p8_timing_") + (ppm > 0 ? "plus" : "minus") + "200ppm";
    run(name.c_str(), [ppm] {
      LinkOptions o;
      o.shaped = true;
      o.ppm = ppm;
      o.frames = 16;
      return run_link(o);
    });
  }
  run("link_campus_p64_timing_200ppm", [] {
    LinkOptions o;
    o.p = 64;
    o.variant = 1;
    o.shaped = true;
    o.ppm = 200;
    o.frames = 24;
    return run_link(o);
  });
  run("link_metro_p8_loss_of_frame_lock", [] {
    LinkOptions o;
    o.frames = 16;
    o.kill_training_from = 8;
    LinkResult r;
    EXPECT(run_link(o, &r));
    std::printf("     training removed from frame 8: %d frames emitted, %d loss events\n", r.emitted, r.lost_events);
    EXPECT(r.lost_events == 1 && !r.grid_at_end);
    EXPECT(r.emitted <= 9);
    return true;
  });
  for (int delay : {2, -5, 5, -6}) {
    const int variant = delay == -5 ? 1 : 0;
    std::string name = std::string(variant ? "link_campus" : "link_metro") + "_p8_pol_skew_" + std::to_string(delay);
    run(name.c_str(), [delay, variant] {
      LinkOptions o;
      o.variant = variant;
      o.frames = 14;
      o.pol_delay = delay;
      LinkResult r;
      EXPECT(run_link(o, &r));
      std::printf("     y behind x by %d symbols: %d shifts, %d frames emitted\n", delay, r.shifts, r.emitted);
      EXPECT(r.shifts == 1 && r.emitted >= 4);
      return true;
    });
  }
  run("link_metro_p8_phase_jump", [] {
    LinkOptions o;
    o.frames = 16;
    o.jump_at = 9 * 4096 + 1234;
    o.max_bit_errors = 64;
    LinkResult r;
    EXPECT(run_link(o, &r));
    std::printf("     quarter-turn jump on x: %d slips, %d bit errors\n", r.slips, r.bit_errors);
    EXPECT(r.slips == 1);
    return true;
  });
  for (double hz : {1.0e9, -2.4e9}) {
    std::string name = std::string("link_metro_p8_offset_") + (hz > 0 ? "plus1ghz" : "minus2g4");
    run(name.c_str(), [hz] {
      LinkOptions o;
      o.offset_hz = hz;
      o.frames = 16;
      LinkResult r;
      bool ok = run_link(o, &r);
      return ok;
    });
  }
  for (int mode : {1, 3}) {
    std::string name = std::string("link_metro_p8_echo_") + (mode == 1 ? "cma" : "cma_then_dd");
    run(name.c_str(), [mode] {
      LinkOptions o;
      o.shaped = true;
      o.echo = 0.3;
      o.mode = 0;
      o.frames = 20;
      LinkResult hold, adapt;
      EXPECT(run_link(o, &hold));
      o.mode = 1;
      o.dd_after = mode == 3 ? 6000 : -1;
      o.track_after = mode == 3 ? 9000 : -1;
      o.skip_frames = 1;
      EXPECT(run_link(o, &adapt));
      std::printf("     echo 0.3: output error %.1f without adaptation, %.1f with it, %ld blocks used\n",
                  hold.eq_error, adapt.eq_error, adapt.eqa_used);
      EXPECT(adapt.eq_error < 0.6 * hold.eq_error);
      EXPECT(adapt.eqa_used > 5000 && adapt.eqa_skipped == 0);
      return true;
    });
  }
  for (int cd : {2000, -4000}) {
    std::string name = std::string("link_metro_p8_dispersion_") + std::to_string(cd);
    run(name.c_str(), [cd] {
      LinkOptions o;
      o.shaped = true;
      o.cd = cd;
      o.frames = 16;
      return run_link(o);
    });
  }
  run("link_metro_p32_dispersion_timing", [] {
    LinkOptions o;
    o.p = 32;
    o.shaped = true;
    o.ppm = -200;
    o.cd = 1000;
    o.frames = 20;
    return run_link(o);
  });
  run("link_metro_p16_offset_2ghz", [] {
    LinkOptions o;
    o.p = 16;
    o.offset_hz = 2.0e9;
    o.frames = 16;
    return run_link(o);
  });
  run("link_campus_p64_offset_minus2g5", [] {
    LinkOptions o;
    o.p = 64;
    o.variant = 1;
    o.offset_hz = -2.5e9;
    o.frames = 24;
    return run_link(o);
  });
  run("scan_closed_loop_p64", test_scan_closed_loop_p64);
  run("ctl_low_snr", test_ctl_low_snr);
  run("ctl_low_snr_frames_write", test_ctl_low_snr_frames_write);
  run("ctl_los_write_below_run", test_ctl_los_write_below_run);
  run("ctl_timeout_write_below_timer", test_ctl_timeout_write_below_timer);
  run("ctl_fs_needs_converged", test_ctl_fs_needs_converged);
  run("ctl_unconverged_in_track", test_ctl_unconverged_in_track);
  run("link_ambiguity_swap_conj_quadrant", [] {
    LinkOptions o;
    o.swap = true;
    o.conj = true;
    o.quad_x = 1;
    o.quad_y = 2;
    o.frames = 16;
    LinkResult r;
    EXPECT(run_link(o, &r));
    EXPECT(r.slips == 0);
    return true;
  });
  std::printf("%d passed, %d failed\n", passes, failures);
  return failures ? 1 : 0;
}
