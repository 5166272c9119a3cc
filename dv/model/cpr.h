#pragma once
#include <map>

#include "common.h"

namespace sbr_model {

struct CprIn {
  const SymBeat *foe = nullptr;
  const std::vector<int> *foe_phase = nullptr;
  const Grid *grid = nullptr;
  const CommitBus *cmt = nullptr;
  bool enable = false;
  int slip_n = 3;
};

class Cpr {
 public:
  explicit Cpr(int p);
  void reset();
  void present();
  void clock(const CprIn &in);

  // joint phase search of one window on both polarizations, Y offset by k coarse steps (k of 32
  // per turn, searched with its low 3 bits)
  struct Estimate {
    int n = 0;
    int n_y = 0;
    int quad_y = 0;  // quarter turns of c + k
    int coarse_x = 0;
    int coarse_y = 0;
  };
  static Estimate search(const std::array<Cplx, 32> &x, const std::array<Cplx, 32> &y,
                         const std::array<int, 32> &mod, int k);
  static int search_cos(int t);
  static int search_sin(int t);
  // fine offset 128 (2j - 7) from the coarse phase, amplitude 256
  static int fine_cos(int j);
  static int fine_sin(int j);
  static int rot_cos(int n);  // 2047 cos(theta(n))
  static int rot_sin(int n);

  SymBeat out;
  SymBeat fb;
  bool phase_valid = false;
  int phase_x = 0;
  int phase_y = 0;
  bool sts_lock = false;
  int sts_slip_count = 0;
  bool evt_slip = false;
  bool cmt_ack = false;

  // Y offset K, its accumulator A and its window count
  int offset() const { return offset_; }
  int offset_acc() const { return offset_acc_; }
  int offset_count() const { return offset_count_; }

 private:
  struct Lane {
    int mod = 0;
    bool pilot[2] = {false, false};
    int exp_quad[2] = {0, 0};
    bool used_valid[2] = {false, false};
    int qc_read[2] = {0, 0};
    Cplx y[2];
    Cplx o[2];
    Cplx f[2];
  };
  struct BeatRec {
    uint32_t index = 0;
    int gen[2] = {0, 0};
    bool held = false;
    std::vector<Lane> lane;
    std::vector<int> foe_phase;
  };
  struct Window {
    int count = 0;
    std::array<Cplx, 32> sym[2];
    std::array<int, 32> mod;
  };
  struct Done {
    i64 w;
    bool valid;
    Estimate est;
  };
  struct Entry {
    bool valid = false;
    int n = 0;
    int qu = 0;
  };

  int p_, w_, r_;
  i64 cyc_ = 0;
  std::map<i64, BeatRec> beats_;
  std::map<i64, Window> windows_;
  std::map<i64, std::vector<Done>> done_;
  std::map<i64, std::pair<int, int>> reports_;
  std::map<i64, bool> slip_evt_;
  Entry hist_[2][8];
  int qu_ = 0, qc_[2] = {0, 0};
  bool have_prev_ = false;
  int n_prev_ = 0;
  int offset_ = 0, offset_acc_ = 0, offset_count_ = 0;
  int good_ = 0, bad_ = 0;
  bool lock_ = false;
  int run_[2] = {0, 0}, run_off_[2] = {0, 0};
  int slips_ = 0;
  int hold_;
  int gen_[2] = {0, 0};
  int run_start_[2] = {0, 0};
  struct SlipRecord {
    bool valid = false;
    int gen = 0, s = 0, o = 0;
  };
  SlipRecord rec_[2][2];  // newest first

  int active_mod_ = 0;
  bool pend_ = false;
  uint16_t pend_frame_ = 0;
  int pend_mod_ = 0;
  bool sw_ok_ = false;
  uint32_t isw_ = 0;
  i64 ack_at_ = -1;
};

}  // namespace sbr_model
