#pragma once
#include <map>

#include "common.h"

namespace sbr_model {

struct FoeIn {
  const SymBeat *eq = nullptr;
  bool phase_valid = false;
  int phase_x = 0;
  int phase_y = 0;
  bool go = false;
  bool fine_en = false;
  int log2n = 0;
  int fine_shift = 0;
};

class Foe {
 public:
  explicit Foe(int p);
  void reset();
  void present();
  void clock(const FoeIn &in);

  // angle of x + jy in 2^-24 turn by the 16-step cordic
  static i64 cordic24(i64 x0, i64 y0);

  SymBeat out;
  std::vector<int> phase;  // per lane, 16 bits
  int32_t sts_freq = 0;
  bool sts_coarse_done = false;

 private:
  struct Out {
    SymBeat beat;
    std::vector<int> phase;
  };
  int p_, w_, r_log2_;
  i64 cyc_ = 0;
  i64 f_ = 0, base_ = 0;
  i64 f_prev_[2] = {0, 0};  // value during the previous two cycles
  Cplx last_[2];
  std::map<i64, Out> outq_;

  bool running_ = false;
  bool started_ = false;
  i64 go_cycle_ = 0;
  int l_ = 0;
  uint32_t s0_ = 0;
  i64 acc_a_ = 0, acc_b_ = 0;
  i64 word_at_ = -1;
  i64 word_ = 0;
  bool done_ = false;

  bool first_ = true;
  int px_ = 0, py_ = 0;
  i64 fine_at_ = -1;
  i64 fine_delta_ = 0;
};

}  // namespace sbr_model
