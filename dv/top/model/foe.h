#pragma once
#include <array>
#include <cstdint>
#include <deque>
#include <vector>

#include "prim.h"

namespace sbr::model {

struct SymbolBeat {
  bool valid = false;
  uint32_t index = 0;
  std::array<std::vector<int>, 4> lanes;  // W symbols per component XI, XQ, YI, YQ
};

struct FoeInputs {
  SymbolBeat eq;
  bool phase_valid = false;
  int phase_x = 0, phase_y = 0;
  bool go = false, fine_en = false;
  int log2n = 16, fine_shift = 8;
};

struct FoeOutputs {
  SymbolBeat beat;
  std::vector<int> phase;  // W lane phases
  int32_t freq = 0;
  bool coarse_done = false;
};

// frequency offset unit, one call per clock cycle from the first cycle after reset
class FreqOffset {
 public:
  explicit FreqOffset(int p);
  FoeOutputs step(const FoeInputs &in);

 private:
  int p_, w_, log2r_;
  int64_t cycle_ = 0;
  uint32_t freq_ = 0;  // 24 bits, value during this cycle
  bool done_ = false;
  std::deque<uint32_t> freq_hist_;  // values of the last cycles, newest last
  uint32_t base_ = 0;
  std::deque<std::pair<int64_t, FoeOutputs>> out_;

  // coarse estimate
  bool running_ = false, started_ = false;
  int log2n_ = 16;
  uint32_t s0_ = 0;
  int64_t acc_a_ = 0, acc_b_ = 0;
  Cplx prev_[2];
  std::deque<std::pair<int64_t, uint32_t>> coarse_words_;  // cycle shown, word
  std::deque<std::pair<int64_t, int32_t>> fine_steps_;     // cycle shown, step
  bool have_prev_report_ = false;
  int px_ = 0, py_ = 0;
  bool fine_prev_ = false;
};

}  // namespace sbr::model
