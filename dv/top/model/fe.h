#pragma once
#include <array>
#include <cstddef>
#include <cstdint>
#include <vector>

namespace sbr::model {

struct FeConfig {
  std::array<int, 4> skew_int{};   // 0..63 per lane XI, XQ, YI, YQ
  std::array<int, 4> skew_frac{};  // 0..31 per lane
  int dc_shift = 10;
  bool gs_en = true;
  int gs_shift = 10;
};

struct FeOutput {
  bool valid = false;
  bool nodata = false;
  std::array<std::vector<int>, 4> lanes;  // 2P samples each, 10 bits
};

// lane front end, one call per clock cycle from the first cycle after reset
class FrontEnd {
 public:
  explicit FrontEnd(int p);
  FeOutput step(const std::array<std::vector<int>, 4> &adc, bool adc_valid, const FeConfig &cfg, bool ovr_clear);
  const std::array<uint32_t, 4> &overrange() const { return ovr_; }

 private:
  static constexpr int kRing = 64;
  struct Block {
    bool nodata = false;
    std::array<std::vector<int64_t>, 4> x, y, q1, qo, out;
    int64_t sum[4] = {0, 0, 0, 0};
    int64_t ec[2] = {0, 0};
    int64_t eg[2] = {0, 0};
    int ovr[4] = {0, 0, 0, 0};
  };
  Block &at(int64_t n) { return blocks_[static_cast<size_t>(n % kRing)]; }

  int p_;
  int n2_;  // samples per block
  int k_;   // log2 scale of the block sum
  int64_t cycle_ = 0;
  std::array<std::vector<int64_t>, 4> hist_;  // last 66 input codes per lane
  std::array<Block, kRing> blocks_;

  // registered configuration (value during the current cycle)
  FeConfig cfg_reg_{};

  // loops
  int64_t m_[4] = {0, 0, 0, 0}, e_[4] = {0, 0, 0, 0}, mr_[4] = {0, 0, 0, 0};
  int64_t c_acc_[2] = {0, 0}, g_acc_[2] = {1ll << 30, 1ll << 30};
  int64_t c16_[2] = {0, 0}, g16_[2] = {16384, 16384};
  int64_t dc_reg_[2] = {0, 0}, dg_reg_[2] = {0, 0};
  std::array<uint32_t, 4> ovr_{};
};

}  // namespace sbr::model
