#pragma once
#include <deque>

#include "common.h"

namespace sbr_model {

struct FeIn {
  const std::array<std::vector<int>, 4> *adc = nullptr;  // 2P codes per lane
  bool adc_valid = false;
  uint32_t skew_int = 0;   // 4 x 6 bits
  uint32_t skew_frac = 0;  // 4 x 5 bits
  int dc_shift = 0;
  bool gs_en = false;
  int gs_shift = 0;
  bool ovr_clear = false;
};

class Fe {
 public:
  explicit Fe(int p);
  void reset();
  void present();
  void clock(const FeIn &in);

  SampleWord out;
  bool nodata = false;
  std::array<uint16_t, 4> ovr_count{};

  static const int kTaps[32][4];

 private:
  struct Block {
    bool nodata = false;
    int ovr[4] = {0, 0, 0, 0};
    std::array<std::vector<i64>, 4> x, y, res;
    i64 sum[4] = {0, 0, 0, 0};
    std::vector<i64> q1[2];
    i64 ec[2] = {0, 0};
    i64 eg[2] = {0, 0};
  };
  Block &blk(i64 n) { return ring_[static_cast<size_t>(n % kRing)]; }
  static constexpr int kRing = 32;

  int p_, n2_, k_, dc_gear_;
  i64 cyc_ = 0;
  std::array<std::vector<int>, 4> hist_;  // raw codes, newest last
  std::array<Block, kRing> ring_;

  int dc_shift_reg_ = 0, gs_shift_reg_ = 0;
  bool gs_en_reg_ = false;
  i64 m_[4], e_[4], mr_[4];
  i64 dc_count_ = 0;
  bool dc_settled_ = false;
  i64 c_[2], g_[2], c16_[2], g16_[2], dc_reg_[2], dg_reg_[2];
  uint32_t ovr_[4];
};

}  // namespace sbr_model
