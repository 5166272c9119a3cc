#pragma once
#include <map>
#include <set>

#include "common.h"

namespace sbr_model {

struct CdcIn {
  const SampleWord *fe = nullptr;
  bool wr_en = false;
  int wr_addr = 0;
  int wr_re = 0;
  int wr_im = 0;
  bool swap_req = false;
};

class Cdc {
 public:
  explicit Cdc(int p);
  void reset();
  void present();
  void clock(const CdcIn &in);

  // 256-point overlap-save block: x holds 256 complex samples per polarization, result 256 points
  static void filter_block(const std::array<Cplx, 256> &x, const std::array<Cplx, 256> &coef,
                           std::array<Cplx, 256> &y);
  static int latency(int p);

  SampleWord out;
  bool active_bank = false;
  bool swap_ack = false;
  bool bank = false;

  std::array<std::array<Cplx, 256>, 2> banks;  // no reset

 private:
  struct OutWord {
    bool valid = false;
    bool bank = false;
    std::array<std::vector<int>, 4> lane;
  };
  int p_, t_, k_, lat_;
  i64 cyc_ = 0;
  std::vector<std::array<int, 4>> hist_;  // samples by stream index offset
  i64 hist_base_ = 0;                     // stream index of hist_[0]
  std::vector<bool> word_ok_;             // per input cycle: arrived after reset with fe_valid
  std::map<i64, std::pair<bool, bool>> tag_;  // block -> bank and bank loaded at its feed
  std::map<i64, OutWord> outq_;           // output cycle -> word
  i64 next_block_ = 0;
  bool pending_ = false;
  bool bank_loaded_ = false;
  std::set<i64> acks_;  // cycles of pending acknowledges, one per toggle
};

}  // namespace sbr_model
