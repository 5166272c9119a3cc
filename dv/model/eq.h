#pragma once
#include <map>

#include "common.h"

namespace sbr_model {

int eq_latency(int ntaps);
// output shift: 6, or 7 on the finer tap grid of 31 taps
int eq_out_shift(int ntaps);

struct EqIn {
  const TrBeat *tr = nullptr;
  const TapSet *taps = nullptr;
  bool taps_load = false;
  const Grid *grid = nullptr;
  const CommitBus *cmt = nullptr;
};

class Eq {
 public:
  Eq(int p, int ntaps);
  void reset();
  void present();
  void clock(const EqIn &in);

  SymBeat out;
  int tapset = 0;
  bool cmt_ack = false;
  int active_count() const { return active_; }

 private:
  struct Out {
    SymBeat beat;
    int tapset;
  };
  int p_, w_, ntaps_, lat_;
  i64 cyc_ = 0;
  SampleWindow win_;
  TapSet taps_;
  bool new_set_ = false;
  int counter_ = 0;
  int active_ = 0;
  bool pend_ = false;
  uint16_t pend_frame_ = 0;
  int pend_ntaps_ = 0;
  bool held_ = false;
  TrBeat held_beat_;
  Grid held_grid_;
  std::map<i64, Out> outq_;
  std::map<i64, bool> ackq_;
};

}  // namespace sbr_model
