#pragma once
#include <cstdint>

namespace sbr::model {

struct CdgInputs {
  int target = 0, step_max = 0, step_gap = 0;
  bool load = false, scan_go = false;
  bool swap_ack = false;
};

struct CdgOutputs {
  bool wr_en = false;
  int wr_addr = 0, wr_re = 0, wr_im = 0;
  bool swap_req = false;
  int cd_current = 0;
  bool busy = false;
};

// dispersion coefficient generator (loads and steps; the blind scan is not modelled)
class CoefGen {
 public:
  CoefGen() = default;
  CdgOutputs step(const CdgInputs &in);

 private:
  enum State { kIdle, kFill, kWaitGap, kWaitAck };
  int64_t cycle_ = 0;
  State state_ = kIdle;
  int target_ = 0, current_ = 0, next_ = 0;
  int64_t plan_ = 0;        // cycle in which the next step is planned
  int64_t fill_start_ = 0;  // cycle in which the current step was planned
  int64_t request_at_ = 0;
  int64_t last_ack_ = -(int64_t{1} << 40);
  bool busy_ = false;
  bool plan_pending_ = false;
  uint32_t phi_ = 0, delta_ = 0, g2_ = 0;
  uint32_t issued_[2] = {0, 0};  // phases issued two cycles before the write
  int issued_bin_[2] = {0, 0};
  bool finish_pending_ = false;
};

}  // namespace sbr::model
