#pragma once
#include <array>
#include <cstdint>
#include <deque>
#include <vector>

namespace sbr::model {

struct EqInputs {
  bool tr_valid = false;
  uint32_t tr_index = 0;
  std::array<std::vector<int>, 4> tr;  // 2W samples per lane
  bool taps_load = false;
  std::vector<int> taps;  // 2 * 4 * NTAPS fields, packed order of the shared definitions
  bool grid_valid = false;
  uint32_t grid_start = 0;
  uint16_t grid_frame = 0;
  bool cmt_valid = false, cmt_now = false;
  uint16_t cmt_frame = 0;
  int cmt_ntaps = 0;
};

struct EqBeat {
  bool valid = false;
  uint32_t index = 0;
  int tapset = 0;
  std::array<std::vector<int>, 4> out;  // W symbols per component XI, XQ, YI, YQ
  bool cmt_ack = false;
};

// mimo equalizer, one call per clock cycle from the first cycle after reset
class Equalizer {
 public:
  Equalizer(int p, int ntaps, int load_lead, int latency = 0);
  EqBeat step(const EqInputs &in);

 private:
  void filter(const EqInputs &beat, EqBeat &out);

  int p_, w_, ntaps_, hist_len_, latency_, load_lead_;
  int64_t cycle_ = 0;
  std::array<std::vector<int>, 4> history_;
  std::vector<int> taps_;
  std::vector<int> staged_taps_;
  bool staged_ = false;
  int tapset_ = 0;
  int active_ntaps_;
  bool pending_ = false;
  uint16_t pending_frame_ = 0;
  int pending_ntaps_ = 0;
  std::deque<std::pair<int64_t, EqInputs>> beats_;  // beats waiting for the tap load window
  std::deque<std::pair<int64_t, std::vector<int>>> loads_;
  std::deque<std::pair<int64_t, EqInputs>> commits_;
  std::deque<std::pair<int64_t, EqBeat>> out_;
};

}  // namespace sbr::model
