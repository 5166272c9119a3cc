#pragma once
#include <array>
#include <cstdint>
#include <deque>
#include <vector>

#include "prim.h"

namespace sbr::model {

struct CdcInputs {
  bool fe_valid = false;
  std::array<std::vector<int>, 4> fe;  // 2P samples per lane
  bool wr_en = false;
  int wr_addr = 0, wr_re = 0, wr_im = 0;
  bool swap_req = false;
};

struct CdcOutputs {
  bool valid = false;
  bool known = false;  // the block's bank was written completely since reset
  int bank = 0;
  std::array<std::vector<int>, 4> lanes;
  int active_bank = 0;
};

// bulk dispersion compensator, one call per clock cycle from the first cycle after reset
class DispersionComp {
 public:
  explicit DispersionComp(int p);
  CdcOutputs step(const CdcInputs &in);

 private:
  void transform(int64_t b, int bank, bool loaded);

  int p_, t_, k_, lat_;
  int64_t cycle_ = 0;
  std::array<std::vector<Cplx>, 2> samples_;  // per polarization, from cycle 0
  std::vector<bool> word_valid_;
  std::array<std::array<Cplx, 256>, 2> banks_{};
  std::array<std::array<bool, 256>, 2> written_{};
  int active_ = 0;
  bool pending_ = false;
  std::vector<int> block_bank_;
  std::vector<bool> block_loaded_;  // a swap had taken effect before the block was fed
  bool bank_loaded_ = false;
  std::deque<std::pair<int64_t, CdcOutputs>> out_;
};

}  // namespace sbr::model
