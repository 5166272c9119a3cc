#pragma once
#include <deque>
#include <map>

#include "common.h"

namespace sbr_model {

struct DmapIn {
  const SymBeat *fs = nullptr;
  const Grid *grid = nullptr;
  const CommitBus *cmt = nullptr;
};

struct Gains {
  i64 gq = 7239;
  i64 gm = 3239;
  i64 om = 524718;
};

class Dmap {
 public:
  explicit Dmap(int p);
  void reset();
  void present();
  void clock(const DmapIn &in);

  static Gains gains_of(int nvar);
  static int nvar_of(uint64_t sum);
  static int llr(i64 u, bool hard_one);
  // LLRs of one component: bits (b_sign, b_level) for I (b0, b2) or Q (b1, b3)
  static void component_llrs(int v, int mod, const Gains &g, int *l_sign, int *l_level);

  LlrBeat out;
  bool cmt_ack = false;
  int sts_nvar_x = 0;
  int sts_nvar_y = 0;

  uint64_t frames_emitted = 0;

 private:
  struct Pending {
    i64 ready;
    LlrBeat beat;
  };
  int p_, w_, nbeats_;
  i64 cyc_ = 0;
  bool held_ = false;
  uint32_t start_ = 0;
  uint16_t frame_ = 0;
  int active_mod_ = 0;
  bool pend_ = false;
  uint16_t pend_frame_ = 0;
  int pend_mod_ = 0;
  std::map<i64, bool> ackq_;

  bool in_frame_ = false;
  bool emit_ = false;
  int frame_mod_ = 0;
  Gains cur_[2], aside_[2], latest_[2];
  uint64_t nsum_[2] = {0, 0};
  LlrBeat building_;
  int building_index_ = -1;
  std::deque<Pending> queue_;
  i64 last_out_ = -1;
  std::map<i64, std::pair<int, int>> nvar_at_;
};

}  // namespace sbr_model
