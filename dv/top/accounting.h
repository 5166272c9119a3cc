#pragma once
#include <cstdint>
#include <functional>
#include <string>
#include <vector>

#include "bench.h"
#include "channel/channel.h"
#include "llr_sink.h"

namespace sbr {

// frame-by-frame symbol accounting of the LLR port against the transmitter
class SymbolAccount {
 public:
  explicit SymbolAccount(const std::vector<Frame> &tx) : tx_(tx) {}

  void frame(const RxFrame &rx);

  // the next frame may be any later one (after a reset or a loss of lock)
  void allow_gap() { gap_allowed_ = true; }

  // frames that overlap an outage carry no transmitted data and are dropped unchecked
  void pause() { paused_ = true; }
  void resume() {
    paused_ = false;
    gap_allowed_ = true;
  }
  uint64_t dropped() const { return dropped_; }

  // bit errors tolerated in one frame before it counts as a failure; a frame whose errors a
  // symbol shift explains fails whatever this limit
  int max_frame_errors = 0;

  // sorts frames by number into a reference window (0) and a window with changes (1), or neither (-1)
  std::function<int(uint16_t)> window_of;
  uint64_t window_bits[2][2] = {{0, 0}, {0, 0}};    // [window][modulation]
  uint64_t window_errors[2][2] = {{0, 0}, {0, 0}};  // [window][modulation]

  bool failed() const { return !error_.empty(); }
  const std::string &error() const { return error_; }
  uint64_t frames() const { return frames_; }
  uint64_t bits() const { return bits_; }
  uint64_t bit_errors() const { return bit_errors_; }
  uint64_t gaps() const { return gaps_; }
  int last_number() const { return last_index_ >= 0 ? tx_[last_index_].number : -1; }
  int last_mod() const { return last_index_ >= 0 ? static_cast<int>(tx_[last_index_].mod) : -1; }
  uint64_t frames_of_mod(int mod) const { return mod_frames_[mod & 1]; }
  std::vector<uint16_t> numbers;

 private:
  void fail(const std::string &what);
  int search(const RxFrame &rx) const;
  std::string describe(const RxFrame &rx, const Frame &tx, int *shift = nullptr) const;

  const std::vector<Frame> &tx_;
  int last_index_ = -1;
  bool gap_allowed_ = true;
  bool paused_ = false;
  uint64_t dropped_ = 0;
  uint64_t frames_ = 0;
  uint64_t bits_ = 0;
  uint64_t bit_errors_ = 0;
  uint64_t gaps_ = 0;
  uint64_t mod_frames_[2] = {0, 0};
  std::string error_;
};

// slip counter of the carrier-phase unit (CNT_CPR_FS.SLIP)
uint32_t read_slips(Bench &b);

}  // namespace sbr
