#pragma once
#include <array>
#include <cstdint>
#include <deque>
#include <vector>

#include "foe.h"

namespace sbr::model {

struct CprInputs {
  SymbolBeat foe;
  std::vector<int> foe_phase;  // W lane phases
  bool grid_valid = false, grid_load = false;
  uint32_t grid_start = 0;
  uint16_t grid_frame = 0;
  bool grid_swap = false, grid_conj = false;
  int grid_quad_x = 0, grid_quad_y = 0;
  bool cmt_valid = false, cmt_now = false;
  uint16_t cmt_frame = 0;
  int cmt_mod = 0;
  bool enable = false;
  int slip_n = 3;
};

struct CprOutputs {
  SymbolBeat beat;
  SymbolBeat fb;
  bool phase_valid = false;
  int phase_x = 0, phase_y = 0;
  bool lock = false;
  int slip_count = 0;
  bool evt_slip = false;
  bool cmt_ack = false;
};

// carrier phase recovery, one call per clock cycle from the first cycle after reset
class CarrierPhase {
 public:
  explicit CarrierPhase(int p, int out_latency = 19);
  CprOutputs step(const CprInputs &in);

 private:
  struct Beat {
    int64_t cycle = 0;
    CprInputs in;
    std::vector<int> mod;
    std::array<std::vector<int>, 2> qc_read;
    std::array<std::vector<bool>, 2> entry_valid;
    CprOutputs out;
  };
  struct WindowDone {
    int64_t write_cycle = 0;
    uint32_t w = 0;
    bool clean = false;
    std::array<int, 2> n{};
  };
  int search(int pol) const;
  void write_window(const WindowDone &d, CprOutputs &status, int qc_snapshot[2], bool enable);
  void derotate(Beat &b);
  void compare_pilots(Beat &b, CprOutputs &now, bool enable);

  int p_, w_, r_, out_latency_;
  int64_t cycle_ = 0;
  int active_mod_ = 0;
  bool pend_ = false;
  uint16_t pend_frame_ = 0;
  int pend_mod_ = 0;
  bool ack_next_ = false;

  uint32_t cur_window_ = 0xffffffff;
  int collected_ = 0;
  std::array<std::vector<std::array<int, 2>>, 2> win_u_;
  std::vector<int> win_mod_;

  std::array<std::array<int, 8>, 2> hist_n_{}, hist_qu_{};
  std::array<std::array<bool, 8>, 2> hist_valid_{};
  std::array<int, 2> qu_{}, qc_{}, n_prev_{};
  std::array<bool, 2> has_prev_{};
  int good_ = 0, bad_ = 0;
  bool lock_ = false;
  int slip_count_ = 0;
  bool slip_evt_next_ = false;
  std::array<int, 2> run_{}, run_off_{};

  std::deque<WindowDone> windows_;
  std::deque<Beat> derot_, compare_, out_, out_main_;
  std::deque<std::pair<int64_t, std::array<int, 2>>> reports_;
};

}  // namespace sbr::model
