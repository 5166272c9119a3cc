#include "fe.h"

#include <algorithm>

namespace sbr::model {

namespace {

const int kTaps[32][4] = {
    {0, 0, 1024, 0},       {-5, 32, 1007, -10},   {-11, 66, 988, -19},   {-16, 100, 968, -28},
    {-21, 135, 945, -35},  {-26, 171, 920, -41},  {-31, 207, 895, -47},  {-36, 243, 869, -52},
    {-40, 280, 840, -56},  {-44, 317, 810, -59},  {-48, 354, 780, -62},  {-52, 392, 748, -64},
    {-55, 429, 715, -65},  {-58, 466, 682, -66},  {-60, 503, 647, -66},  {-62, 540, 611, -65},
    {-64, 576, 576, -64},  {-65, 612, 539, -62},  {-66, 647, 503, -60},  {-66, 681, 467, -58},
    {-65, 715, 429, -55},  {-64, 748, 392, -52},  {-62, 780, 354, -48},  {-59, 810, 317, -44},
    {-56, 840, 280, -40},  {-52, 868, 244, -36},  {-47, 895, 207, -31},  {-41, 921, 170, -26},
    {-35, 945, 135, -21},  {-28, 967, 101, -16},  {-19, 988, 66, -11},   {-10, 1007, 32, -5},
};

int64_t sat(int64_t v, int64_t lo, int64_t hi) { return std::min(std::max(v, lo), hi); }
int64_t sat13(int64_t v) { return sat(v, -4096, 4095); }
int64_t sat10(int64_t v) { return sat(v, -512, 511); }

// floor(v * 2^sh) for either sign of sh
int64_t scale(int64_t v, int sh) { return sh >= 0 ? v * (int64_t{1} << sh) : v >> (-sh); }

}  // namespace

FrontEnd::FrontEnd(int p) : p_(p), n2_(2 * p) {
  int log2n = 0;
  while ((1 << log2n) < n2_) ++log2n;
  k_ = 16 - log2n;
  for (auto &h : hist_) h.assign(66, 0);
}

FeOutput FrontEnd::step(const std::array<std::vector<int>, 4> &adc, bool adc_valid, const FeConfig &cfg,
                        bool ovr_clear) {
  const int64_t k = cycle_;
  const int lanes_n = n2_;

  // stage 1-4: deskew of block k with the skew at the port this cycle
  Block &cur = at(k);
  cur = Block();
  cur.nodata = !adc_valid;
  for (int lane = 0; lane < 4; ++lane) {
    auto &h = hist_[lane];
    // h holds the newest 66 codes before this block, oldest first; append the block
    std::vector<int64_t> a(h);
    for (int j = 0; j < lanes_n; ++j) {
      const int code = adc_valid ? adc[lane][j] : 0;
      a.push_back(code);
      if (adc_valid && (code == 127 || code == -128)) ++cur.ovr[lane];
    }
    const int d = cfg.skew_int[lane];
    const int f = cfg.skew_frac[lane];
    cur.x[lane].resize(lanes_n);
    int64_t sum = 0;
    for (int j = 0; j < lanes_n; ++j) {
      const int t = 66 + j;  // position of a[2Pn + j] in a
      int64_t acc = 0;
      for (int i = 0; i < 4; ++i) acc += kTaps[f][i] * a[t - d - 3 + i];
      cur.x[lane][j] = (acc + 32) >> 6;
      sum += cur.x[lane][j];
    }
    cur.sum[lane] = sum;
    h.assign(a.end() - 66, a.end());
  }

  // stage 5: dc removal of block k - 4 with mr during this cycle
  if (k >= 4) {
    Block &b = at(k - 4);
    for (int lane = 0; lane < 4; ++lane) {
      b.y[lane].resize(lanes_n);
      for (int j = 0; j < lanes_n; ++j) b.y[lane][j] = sat13(b.x[lane][j] - mr_[lane]);
    }
  }

  // stages 6-8: correlation of block k - 5 with c16 during this cycle
  if (k >= 5) {
    Block &b = at(k - 5);
    for (int pol = 0; pol < 2; ++pol) {
      const auto &i_lane = b.y[2 * pol];
      const auto &q_lane = b.y[2 * pol + 1];
      b.q1[pol].resize(lanes_n);
      int64_t ec = 0;
      for (int j = 0; j < lanes_n; ++j) {
        const int64_t pc = c16_[pol] * i_lane[j];
        const int64_t qr = (pc + (1 << 13)) >> 14;
        const int64_t q1 = sat13(q_lane[j] - qr);
        b.q1[pol][j] = q1;
        ec += q1 > 0 ? i_lane[j] : (q1 < 0 ? -i_lane[j] : 0);
      }
      b.ec[pol] = ec;
    }
  }

  // stages 9-11: gain of block k - 8 with g16 during this cycle
  if (k >= 8) {
    Block &b = at(k - 8);
    for (int pol = 0; pol < 2; ++pol) {
      const auto &i_lane = b.y[2 * pol];
      b.qo[pol].resize(lanes_n);
      b.out[2 * pol].resize(lanes_n);
      b.out[2 * pol + 1].resize(lanes_n);
      int64_t eg = 0;
      for (int j = 0; j < lanes_n; ++j) {
        const int64_t pg = g16_[pol] * b.q1[pol][j];
        const int64_t qo = sat13((pg + (1 << 13)) >> 14);
        b.qo[pol][j] = qo;
        eg += std::abs(i_lane[j]) - std::abs(qo);
        b.out[2 * pol][j] = sat10((i_lane[j] + 2) >> 2);
        b.out[2 * pol + 1][j] = sat10((qo + 2) >> 2);
      }
      b.eg[pol] = eg;
    }
  }

  // output of block k - 11
  FeOutput out;
  if (k >= 11) {
    Block &b = at(k - 11);
    out.valid = true;
    out.nodata = b.nodata;
    for (int lane = 0; lane < 4; ++lane) {
      out.lanes[lane].resize(lanes_n);
      for (int j = 0; j < lanes_n; ++j) out.lanes[lane][j] = static_cast<int>(b.out[lane][j]);
    }
  }

  // register updates at the end of cycle k
  const int s_dc = cfg_reg_.dc_shift;
  for (int lane = 0; lane < 4; ++lane) {
    const int64_t m = m_[lane], e = e_[lane];
    const int64_t b_mean = k >= 7 ? scale(at(k - 7).sum[lane], k_) : 0;
    e_[lane] = (s_dc == 0 || k < 7) ? 0 : b_mean - m;
    m_[lane] = s_dc == 0 ? 0 : m + (e >> s_dc);
    mr_[lane] = (m + (1 << 15)) >> 16;
  }

  const bool gs_en = cfg_reg_.gs_en;
  int64_t dc_next[2], dg_next[2];
  for (int pol = 0; pol < 2; ++pol) {
    // dc register of block k - 12 (written now, s of this cycle); dg of block k - 14
    dc_next[pol] = k >= 12 ? scale(at(k - 12).ec[pol], k_ - cfg_reg_.gs_shift) : 0;
    dg_next[pol] = k >= 14 ? scale(at(k - 14).eg[pol], k_ - cfg_reg_.gs_shift) : 0;
    const int64_t c_old = c_acc_[pol], g_old = g_acc_[pol];
    c_acc_[pol] = gs_en ? sat(c_old + dc_reg_[pol], -(int64_t{1} << 31), (int64_t{1} << 31) - 1) : 0;
    g_acc_[pol] = gs_en ? sat(g_old + dg_reg_[pol], 0, (int64_t{1} << 31) - 1) : (int64_t{1} << 30);
    c16_[pol] = c_old >> 16;
    g16_[pol] = g_old >> 16;
    dc_reg_[pol] = dc_next[pol];
    dg_reg_[pol] = dg_next[pol];
  }

  // overrange counters: block k - 2 is added now unless a clear is on the port
  for (int lane = 0; lane < 4; ++lane) {
    if (ovr_clear) {
      ovr_[lane] = 0;
    } else if (k >= 2) {
      ovr_[lane] = static_cast<uint32_t>(std::min<int64_t>(65535, int64_t{ovr_[lane]} + at(k - 2).ovr[lane]));
    }
  }

  cfg_reg_ = cfg;
  ++cycle_;
  return out;
}

}  // namespace sbr::model
