#pragma once
#include <array>
#include <cstdint>
#include <deque>
#include <vector>

namespace sbr::model {

struct TrBeat {
  bool valid = false;
  uint32_t index = 0;
  std::array<std::vector<int>, 4> lanes;  // 2W samples per lane
};

struct TrStatus {
  bool tone_valid = false;
  int tone_mag = 0;
  bool lock = false;
  int32_t freq = 0;
};

// timing recovery, one call per clock cycle from the first cycle after reset
class TimingRecovery {
 public:
  explicit TimingRecovery(int p);
  TrBeat step(const std::array<std::vector<int>, 4> &in, bool in_valid, int kp, int ki, bool enable);
  const TrStatus &status() const { return status_; }
  int symbols_of_last_block() const { return last_n_; }

 private:
  struct Symbol {
    std::array<int, 8> v;  // on-time and half samples of XI, XQ, YI, YQ
  };
  struct NcoBlock {
    int n = 0;
    std::vector<Symbol> symbols;
  };
  void loop_filter(int64_t t, bool enable, int kp, int ki);
  int64_t sample(int lane, int64_t i) const;
  NcoBlock interpolate(int64_t c);

  int p_, w_, nb_;
  int64_t cycle_ = 0;
  std::array<std::vector<int>, 4> samples_;  // whole input stream per lane
  int64_t phase_ = 0;                         // phase of the next nco block
  int64_t u_ = 0, integ_ = 0, x_ = 0;
  int64_t second_at_ = -1;
  std::array<int64_t, 4> prev_v_{};
  int good_ = 0, bad_ = 0;
  int last_n_ = 0;

  int64_t rb_ = 0, qb_ = 0, rs_ = 0, qs_ = 0;
  std::deque<std::pair<int64_t, int>> errors_;  // cycle of use, phase error
  std::deque<std::pair<int64_t, int>> tones_;   // cycle of output, magnitude
  std::vector<std::array<int64_t, 2>> nco_;     // phase and spacing word per nco block

  std::vector<Symbol> buffer_;
  std::deque<std::pair<int64_t, TrBeat>> beats_;  // cycle of output, beat
  uint32_t index_ = 0;
  TrStatus status_;
};

// angle of x + jy by the cordic of the timing loop, in 2^-16 turn; also returns the magnitude
int cordic8(int64_t x, int64_t y, int64_t *magnitude, int iterations);

}  // namespace sbr::model
