#pragma once
#include <array>
#include <cstdint>
#include <deque>
#include <vector>

#include "foe.h"

namespace sbr::model {

struct DmapInputs {
  SymbolBeat fs;
  bool grid_valid = false;
  uint32_t grid_start = 0;
  uint16_t grid_frame = 0;
  bool cmt_valid = false, cmt_now = false;
  uint16_t cmt_frame = 0;
  int cmt_mod = 0;
};

struct LlrBeat {
  bool valid = false;
  bool last = false;
  uint32_t user = 0;
  std::vector<int> llr;  // P slots x 8 fields: X b0..b3, Y b0..b3
};

struct DmapOutputs {
  LlrBeat beat;
  bool cmt_ack = false;
  int nvar_x = 0, nvar_y = 0;
};

// soft demapper, one call per clock cycle from the first cycle after reset
class Demapper {
 public:
  explicit Demapper(int p);
  DmapOutputs step(const DmapInputs &in);

  struct Gains {
    int64_t gq, gm, om;
  };
  static Gains gains(int nvar);

 private:
  void finish_beat(int64_t ready_cycle);

  int p_, w_;
  int64_t cycle_ = 0;
  bool held_ = false;
  uint32_t start_ = 0;
  uint16_t frame_ = 0;
  int active_mod_ = 0;
  bool pending_ = false;
  uint16_t pending_frame_ = 0;
  int pending_mod_ = 0;
  bool ack_next_ = false;

  bool emitting_ = false;
  int frame_mod_ = 0;
  Gains frame_gains_[2];
  Gains set_aside_[2];
  Gains latest_[2];
  int64_t sum_[2] = {0, 0};
  int nvar_[2] = {0, 0};
  std::deque<std::pair<int64_t, std::array<int, 2>>> estimates_;

  LlrBeat building_;
  int building_beat_ = -1;
  int filled_ = 0;
  std::deque<std::pair<int64_t, LlrBeat>> ready_;
  int64_t next_out_ = 0;
};

}  // namespace sbr::model
