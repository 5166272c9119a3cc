#pragma once
#include "common.h"

namespace sbr_model {

struct CdgIn {
  int cd_target = 0;
  int cd_step_max = 0;
  int cd_step_gap = 0;
  int scan_start = 0;
  int scan_stop = 0;
  int scan_step = 0;
  int scan_dwell = 0;
  bool cd_load = false;
  bool scan_go = false;
  bool tone_valid = false;
  int tone_mag = 0;
  bool swap_ack = false;
};

class Cdg {
 public:
  explicit Cdg(int p) : p_(p) { reset(); }
  void reset();
  void present();
  void clock(const CdgIn &in);

  static constexpr int kBandEdge = 88;
  static int64_t g_of(int d);
  static int64_t law(int kp);              // c(k'), the phase of bin k' in units of G
  static uint32_t phase_of(int d, int k);  // phase word of bin k for setting d
  static int settle(int p);                // cycles from a swap acknowledge to the metric window

  bool wr_en = false;
  int wr_addr = 0;
  int wr_re = 0;
  int wr_im = 0;
  bool swap_req = false;
  int sts_cd_current = 0;
  bool sts_busy = false;
  bool sts_scan_busy = false;
  bool sts_scan_done = false;
  int sts_scan_best = 0;

  // the tone of the last clock entered the metric of the candidate being measured
  bool tone_counted = false;
  int window_cd = 0;

 private:
  enum State { kIdle, kStep, kWaitAck, kDwell, kPlan };
  void plan_step(int step_max);

  int p_;
  State st_ = kIdle;
  i64 cyc_ = 0;
  i64 rel_ = 0;       // cycle within the step
  bool gap_ok_ = true;  // no ack seen since reset
  i64 last_ack_ = 0;
  int target_ = 0;
  int next_ = 0;
  bool req_sent_ = false;
  i64 g_ = 0;
  bool scan_ = false;
  int scan_stop_ = 0, scan_step_ = 0, scan_dwell_ = 0;
  int cand_ = 0;
  bool final_load_ = false;
  bool window_ = false;  // settle time, metric window or judgement in progress
  i64 settle_left_ = 0;
  i64 dwell_left_ = 0;
  uint32_t metric_ = 0, best_metric_ = 0;
  bool have_best_ = false;
  int best_ = 0;
};

}  // namespace sbr_model
