#pragma once
#include <array>
#include <cstdint>
#include <deque>
#include <vector>

#include "foe.h"

namespace sbr::model {

struct FsInputs {
  SymbolBeat cpr;
  bool enable = false;
  int lock_n = 3, unlock_n = 4;
};

struct FsOutputs {
  SymbolBeat beat;
  bool grid_valid = false, grid_load = false;
  uint32_t grid_start = 0;
  uint16_t grid_frame = 0;
  bool grid_swap = false, grid_conj = false;
  int grid_quad_x = 0, grid_quad_y = 0;
  bool lock = false, frnum_ok = false;
  int check_fail = 0;
  int pol_skew = 0;
  bool evt_lost = false;
};

// frame sync, one call per clock cycle from the first cycle after reset
class FrameSync {
 public:
  explicit FrameSync(int p);
  FsOutputs step(const FsInputs &in);

 private:
  enum TrackState { kHunt, kVerify, kLocked };
  struct Tracker {
    TrackState state = kHunt;
    int pos = 0, s = 0, c = 0, k = 0, good = 0, fails = 0;
  };
  struct LaneHit {
    bool hit = false;
    int s = 0, c = 0, k = 0;
  };
  void track(Tracker &tr, const std::vector<LaneHit> &hits, uint32_t index, int lock_n, int unlock_n);
  bool frame_lock(const std::array<Tracker, 2> &t) const;

  int p_, w_, nfill_;
  int64_t cycle_ = 0;
  int valid_beats_ = 0;
  std::array<std::deque<std::array<int, 2>>, 2> hist_;  // newest 63 quantized symbols
  std::array<Tracker, 2> trk_;                          // state after the latest decided beat
  std::deque<std::pair<int64_t, std::array<Tracker, 2>>> trk_hist_;  // state visible from a cycle

  // frame-number reader
  bool reading_ = false;
  int read_pos_ = -1;
  uint32_t codeword_ = 0;
  std::deque<std::pair<int64_t, std::pair<bool, FsOutputs>>> reads_;

  FsOutputs grid_;  // published grid and status
  bool published_ = false;
  bool lost_wait_ = false, lost_silent_ = false;
  bool prev_enable_ = false;
  std::deque<std::pair<int64_t, int>> drops_;  // cycle, silent
  int apply_swap_ = 0, apply_conj_ = 0;
  std::deque<std::pair<int64_t, std::array<int, 2>>> apply_changes_;
  std::deque<std::pair<int64_t, SymbolBeat>> out_;
};

}  // namespace sbr::model
