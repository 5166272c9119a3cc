#pragma once
#include <array>
#include <cstdint>
#include <deque>
#include <vector>

#include "foe.h"

namespace sbr::model {

struct EqaInputs {
  bool tr_valid = false;
  uint32_t tr_index = 0;
  std::array<std::vector<int>, 4> tr;  // 2W samples per lane
  SymbolBeat eq;
  SymbolBeat fb;
  int mode = 0;
  bool init = false;
  bool grid_valid = false;
  uint32_t grid_start = 0;
  uint16_t grid_frame = 0;
  bool cmt_valid = false, cmt_now = false;
  uint16_t cmt_frame = 0;
  int cmt_ntaps = 15, cmt_mu = 8, cmt_mod = 0;
};

struct EqaOutputs {
  bool taps_load = false;
  std::vector<int> taps;  // 8 NTAPS fields
  int err_power = 0;
  bool converged = false;
  bool cmt_ack = false;
};

// equalizer adaptation, one call per clock cycle from the first cycle after reset
class Adaptation {
 public:
  Adaptation(int p, int ntaps);
  EqaOutputs step(const EqaInputs &in);

 private:
  struct Stored {
    uint32_t tag = 0;
    int mu = 8, mod = 0;
    std::vector<std::array<std::array<int64_t, 2>, 2>> x;  // per slot and tap: [pol][re, im]
    std::vector<std::array<int64_t, 4>> y;                 // equalizer output per slot
    uint32_t y_tag = 0;
    bool y_written = false;
  };
  struct Block {
    int64_t read_cycle = 0;
    bool dd = false;
    int mode = 0;
    uint32_t tag = 0;
    int entry = 0;
    std::vector<std::array<int64_t, 4>> d;  // decisions per slot
    uint32_t fb_tag = 0;
  };
  void spike();
  void update(const Block &b, int64_t t);
  int slots(uint32_t tag, std::vector<int> &lanes) const;

  int p_, w_, ntaps_, ne_, lv_;
  int64_t cycle_ = 0;
  std::array<std::vector<int>, 4> history_;
  std::vector<Stored> store_;
  int in_entry_ = 0, out_entry_ = 0, fb_entry_ = 0;
  std::deque<std::pair<int64_t, EqaInputs>> pending_in_;  // input beats waiting one cycle for the commit pulses
  std::deque<Block> blocks_;
  std::vector<int64_t> acc_;  // 8 NTAPS accumulators
  std::deque<std::pair<int64_t, std::vector<int>>> loads_;
  int active_ntaps_, active_mu_ = 8, active_mod_ = 0;
  bool pending_ = false;
  uint16_t pending_frame_ = 0;
  int pending_ntaps_ = 0, pending_mu_ = 0, pending_mod_ = 0;
  bool ack_next_ = false;
  std::deque<std::pair<int64_t, EqaInputs>> commits_;

  // error power and convergence
  int64_t period_sum_ = 0;
  int period_blocks_ = 0;
  int err_power_ = 0;
  bool have_prev_ = false;
  int64_t prev_power_ = 0;
  int stable_ = 0;
  bool converged_ = false;
  int mode_of_block_ = 1;
};

}  // namespace sbr::model
