#include "fe.h"

namespace sbr_model {

const int Fe::kTaps[32][4] = {
    {0, 0, 1024, 0},     {-5, 32, 1007, -10},  {-11, 66, 988, -19},  {-16, 100, 968, -28},
    {-21, 135, 945, -35}, {-26, 171, 920, -41}, {-31, 207, 895, -47}, {-36, 243, 869, -52},
    {-40, 280, 840, -56}, {-44, 317, 810, -59}, {-48, 354, 780, -62}, {-52, 392, 748, -64},
    {-55, 429, 715, -65}, {-58, 466, 682, -66}, {-60, 503, 647, -66}, {-62, 540, 611, -65},
    {-64, 576, 576, -64}, {-65, 612, 539, -62}, {-66, 647, 503, -60}, {-66, 681, 467, -58},
    {-65, 715, 429, -55}, {-64, 748, 392, -52}, {-62, 780, 354, -48}, {-59, 810, 317, -44},
    {-56, 840, 280, -40}, {-52, 868, 244, -36}, {-47, 895, 207, -31}, {-41, 921, 170, -26},
    {-35, 945, 135, -21}, {-28, 967, 101, -16}, {-19, 988, 66, -11},  {-10, 1007, 32, -5}};

Fe::Fe(int p) : p_(p), n2_(2 * p) {
  k_ = 8;
  dc_gear_ = 7 - ceil_log2(n2_);
  reset();
}

void Fe::reset() {
  cyc_ = 0;
  for (auto &h : hist_) h.assign(70, 0);
  for (auto &b : ring_) b = Block();
  dc_shift_reg_ = gs_shift_reg_ = 0;
  dc_count_ = 0;
  dc_settled_ = false;
  gs_en_reg_ = false;
  for (int l = 0; l < 4; l++) m_[l] = e_[l] = mr_[l] = 0, ovr_[l] = 0;
  for (int q = 0; q < 2; q++) {
    c_[q] = 0;
    g_[q] = i64(1) << 30;
    c16_[q] = 0;
    g16_[q] = 16384;
    dc_reg_[q] = dg_reg_[q] = 0;
  }
  out.valid = false;
  for (auto &l : out.lane) l.assign(n2_, 0);
  nodata = false;
  ovr_count = {0, 0, 0, 0};
}

void Fe::present() {
  for (int l = 0; l < 4; l++) ovr_count[l] = static_cast<uint16_t>(ovr_[l]);
  if (cyc_ < 11) {
    out.valid = false;
    nodata = false;
    for (auto &l : out.lane) l.assign(n2_, 0);
    return;
  }
  Block &b = blk(cyc_ - 11);
  out.valid = true;
  nodata = b.nodata;
  for (int l = 0; l < 4; l++)
    for (int j = 0; j < n2_; j++) out.lane[l][j] = static_cast<int>(b.res[l][j]);
}

void Fe::clock(const FeIn &in) {
  const i64 k = cyc_;

  // new block: zero on invalid, deskew, overrange count
  {
    Block &b = blk(k);
    b = Block();
    b.nodata = !in.adc_valid;
    for (int l = 0; l < 4; l++) {
      int d = (in.skew_int >> (6 * l)) & 63;
      int f = (in.skew_frac >> (5 * l)) & 31;
      std::vector<int> &h = hist_[l];
      for (int j = 0; j < n2_; j++) {
        int code = in.adc_valid ? (*in.adc)[l][j] : 0;
        h.push_back(code);
        if (code == -128 || code == 127) b.ovr[l]++;
      }
      // h now ends with sample t = 2Pk + 2P - 1
      int hs = static_cast<int>(h.size());
      b.x[l].resize(n2_);
      for (int j = 0; j < n2_; j++) {
        int idx = hs - n2_ + j;  // position of sample t
        i64 u0 = h[idx - d - 3], u1 = h[idx - d - 2], u2 = h[idx - d - 1], u3 = h[idx - d];
        i64 acc = kTaps[f][0] * u0 + kTaps[f][1] * u1 + kTaps[f][2] * u2 + kTaps[f][3] * u3;
        b.x[l][j] = (acc + 32) >> 6;
        b.sum[l] += b.x[l][j];
      }
      h.erase(h.begin(), h.begin() + n2_);
    }
  }

  // stage 5: dc removal with mr during cycle n + 4
  if (k >= 4) {
    Block &b = blk(k - 4);
    for (int l = 0; l < 4; l++) {
      b.y[l].resize(n2_);
      for (int j = 0; j < n2_; j++) b.y[l][j] = clamp(b.x[l][j] - mr_[l], -4096, 4095);
    }
  }

  // stages 6 to 8 with c16 during cycle n + 5
  if (k >= 5) {
    Block &b = blk(k - 5);
    for (int q = 0; q < 2; q++) {
      b.q1[q].resize(n2_);
      i64 ec = 0;
      for (int j = 0; j < n2_; j++) {
        i64 iv = b.y[2 * q][j];
        i64 pc = c16_[q] * iv;
        i64 qr = (pc + (1 << 13)) >> 14;
        i64 q1 = clamp(b.y[2 * q + 1][j] - qr, -4096, 4095);
        b.q1[q][j] = q1;
        ec += (q1 == 0 || iv == 0) ? 0 : ((q1 > 0) == (iv > 0) ? 512 : -512);
      }
      b.ec[q] = ec;
    }
  }

  // stages 9 to 11 with g16 during cycle n + 8
  if (k >= 8) {
    Block &b = blk(k - 8);
    for (int q = 0; q < 2; q++) {
      b.res[2 * q].resize(n2_);
      b.res[2 * q + 1].resize(n2_);
      i64 eg = 0;
      for (int j = 0; j < n2_; j++) {
        i64 iv = b.y[2 * q][j];
        i64 pg = g16_[q] * b.q1[q][j];
        i64 qo = clamp((pg + (1 << 13)) >> 14, -4096, 4095);
        eg += (iv < 0 ? -iv : iv) - (qo < 0 ? -qo : qo);
        b.res[2 * q][j] = clamp((iv + 2) >> 2, -512, 511);
        b.res[2 * q + 1][j] = clamp((qo + 2) >> 2, -512, 511);
      }
      b.eg[q] = eg;
    }
  }

  // dc loop, geared down after 2^(s + 3) cycles
  const int s = dc_shift_reg_;
  const int step_shift = s + (dc_settled_ ? dc_gear_ : 0);
  const bool count_done = dc_count_ >= (i64(1) << (s + 3));
  for (int l = 0; l < 4; l++) {
    i64 bn = (k >= 7) ? blk(k - 7).sum[l] * (i64(1) << (16 - ceil_log2(n2_))) : 0;
    i64 e_next = (s == 0 || k < 7) ? 0 : sext(bn - m_[l], 32);
    i64 m_next = (s == 0) ? 0 : sext(m_[l] + (e_[l] >> step_shift), 32);
    i64 mr_next = sext((m_[l] + (1 << 15)) >> 16, 16);
    e_[l] = e_next;
    m_[l] = m_next;
    mr_[l] = mr_next;
  }
  dc_settled_ = s != 0 && count_done;
  dc_count_ = (s == 0) ? 0 : (count_done ? dc_count_ : dc_count_ + 1);

  // gram-schmidt loop
  for (int q = 0; q < 2; q++) {
    i64 c_next = gs_en_reg_ ? clamp(c_[q] + dc_reg_[q], -(i64(1) << 31), (i64(1) << 31) - 1) : 0;
    i64 g_next = gs_en_reg_ ? clamp(g_[q] + dg_reg_[q], 0, (i64(1) << 31) - 1) : (i64(1) << 30);
    i64 c16_next = c_[q] >> 16;
    i64 g16_next = g_[q] >> 16;
    i64 dc_next = (k >= 12) ? asr(blk(k - 12).ec[q], -(k_ - gs_shift_reg_)) : 0;
    i64 dg_next = (k >= 14) ? asr(blk(k - 14).eg[q], -(k_ - gs_shift_reg_)) : 0;
    c_[q] = c_next;
    g_[q] = g_next;
    c16_[q] = c16_next;
    g16_[q] = g16_next;
    dc_reg_[q] = dc_next;
    dg_reg_[q] = dg_next;
  }

  // overrange counters
  for (int l = 0; l < 4; l++) {
    if (in.ovr_clear) {
      ovr_[l] = 0;
    } else if (k >= 4) {
      uint32_t v = ovr_[l] + blk(k - 4).ovr[l];
      ovr_[l] = v > 65535 ? 65535 : v;
    }
  }

  dc_shift_reg_ = in.dc_shift & 15;
  gs_shift_reg_ = in.gs_shift & 15;
  gs_en_reg_ = in.gs_en;
  cyc_++;
}

}  // namespace sbr_model
