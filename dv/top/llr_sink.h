#pragma once
#include <cstdint>
#include <functional>
#include <string>
#include <vector>

#include "channel/frame.h"

namespace sbr {

struct RxFrame {
  int mod = 0;
  uint64_t first_cycle = 0;
  uint64_t last_cycle = 0;
  int start_lane = -1;  // lane of the frame-sync beat that holds the first symbol, -1 if not seen
  std::vector<int8_t> llr[2];  // per polarization, bits_per_symbol LLRs per data symbol, b0 first
};

// checks the stream rules of the LLR port and collects whole frames
class LlrSink {
 public:
  explicit LlrSink(int p) : p_(p) {}

  void beat(const uint32_t *tdata, bool tlast, uint32_t tuser, uint64_t cycle);
  void idle(uint64_t cycle, bool outputs_zero);
  // a beat of P + 1 symbols on the frame-sync output, tagged with the index of lane 0
  void symbol_beat(uint32_t index, bool grid_valid, uint32_t grid_start);
  void reset() {
    in_frame_ = false;
    symbols_ = 0;
    start_lane_ = -1;
  }

  std::function<void(const RxFrame &)> on_frame;
  const std::string &error() const { return error_; }
  uint64_t beats() const { return beats_; }
  uint64_t frames() const { return frames_; }
  uint64_t first_sof_cycle() const { return first_sof_cycle_; }
  bool in_frame() const { return in_frame_; }

 private:
  void fail(uint64_t cycle, const std::string &what);
  int field(const uint32_t *tdata, int lsb) const;

  int p_;
  bool in_frame_ = false;
  int symbols_ = 0;
  int start_lane_ = -1;
  RxFrame current_;
  uint64_t beats_ = 0;
  uint64_t frames_ = 0;
  uint64_t first_sof_cycle_ = 0;
  uint64_t last_beat_cycle_ = 0;
  std::string error_;
};

}  // namespace sbr
