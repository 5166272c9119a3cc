#pragma once
#include <map>

#include "common.h"

namespace sbr_model {

struct TrIn {
  const SampleWord *in = nullptr;
  int kp = 3;
  int ki = 9;
  bool enable = false;
  int cd_target = 0;  // ctl_cd_target, read by the campus detector only
};

class Tr {
 public:
  explicit Tr(int p, bool campus = false);
  void reset();
  void present();
  void clock(const TrIn &in);

  // 6- or 8-step vectoring cordic of the timing loop: angle in 2^-16 turn, final x
  static void cordic(i64 x, i64 y, int steps, int *angle, i64 *mag);
  static int farrow(int sm1, int s0, int s1, int s2, int mu);
  // campus detector lag in half-symbol samples for a dispersion setting in ps/nm
  static int lag_of(int cd_target);

  TrBeat out;
  bool tone_valid = false;
  int tone_mag = 0;
  bool sts_lock = false;
  int32_t sts_freq = 0;
  int err_sum = 0;  // lock indicator sum A after the last cycle
  int drift = 0;    // frequency condition B - C after the last cycle
  int last_symbols = 0;  // symbols of the latest nco block
  i64 nco_phase = 0;  // phase of the next nco block, 2^-24 sample
  i64 nco_step = 0;   // spacing word f of the latest nco block
  long loop_updates = 0;  // second steps since reset
  int lag = 0;  // campus lag register after the last cycle
  bool det_mode = false;  // detector mode bit after the last cycle (0 sum, 1 determinant)
  long det_steps = 0;     // first steps taken on a determinant error since reset
  int last_ed = 0;        // determinant error of the latest loop block
  i64 last_d_re = 0, last_d_im = 0;
  long det_count = 0;  // loop blocks through the determinant since reset
  i64 det_block = -1;  // latest nco block through the detector, with its sums R_c and Q_c
  i64 det_r = 0;
  i64 det_q = 0;
  i64 tone_r = 0;  // the same sums turned by the lag, as the loop takes them
  i64 tone_q = 0;
  std::array<i64, 8> det_parts{};  // the eight determinant parts of that block
  int gain_kp = 0;  // kp_s and ki_s of the latest second step
  int gain_ki = 0;

 private:
  struct Symbol {
    int v[8];  // on-time and half sample of xi, xq, yi, yq
  };
  struct NcoBlock {
    i64 phase = 0;
    i64 f = 0;
    int n = 0;
    std::vector<Symbol> sym;
    std::vector<std::array<int, 4>> v;  // detector samples, zero past the valid ones
  };
  i64 sample(int lane, i64 idx) const;

  void detect(const NcoBlock &b, i64 c);

  int p_, w_, nb_;
  bool campus_;
  i64 cyc_ = 0;
  std::array<std::vector<int>, 4> x_;
  i64 x_base_ = 0;
  i64 phase_ = 0;
  std::map<i64, NcoBlock> blocks_;
  static constexpr int kLagDepth = 17;
  std::vector<std::array<int, 4>> history_;  // latest detector stream samples, the newest last
  int lag_ = 0;
  int target_ = 0;  // ctl_cd_target of the cycle before

  // loop filter
  i64 X_ = 0, I_ = 0, u_ = 0;
  static constexpr i64 kErrSumIdle = 262144;
  static constexpr i64 kLockRise = 98304;
  static constexpr i64 kLockFall = 196608;
  static constexpr i64 kLockFallLong = 229376;  // at P = 64
  bool lock_ = false;
  i64 err_sum_ = kErrSumIdle;
  int below_ = 0;  // consecutive first steps with A below the rise threshold
  // frequency condition: leaky mean of X, its lagged copy, second steps since X was at its limit
  static constexpr i64 kDriftLimit = 98304;
  static constexpr int kSlipHold = 48;
  i64 x_mean_ = 0, x_lag_ = 0;
  int since_limit_ = 0;
  int t_ = 15;
  std::map<i64, int> step1_;      // sum errors by arrival cycle
  std::map<i64, int> step1_det_;  // determinant errors by arrival cycle
  std::map<i64, std::array<int, 3>> step2_;  // kp_s, ki_s and the mode of the first step
  std::map<i64, bool> mode_change_;  // mode bit by the cycle from which it applies
  bool mode_ = false;
  int mode_count_ = 0;

  // determinant detector: loop block sums RXX, RYY, RXY re and im, QXX, QYY, QXY re and im, the
  // determinant and trace of the loop block before, and the window sums CD, AD, CT and AT
  std::array<i64, 8> parts_{};
  i64 u_prev_re_ = 0, u_prev_im_ = 0, t_prev_re_ = 0, t_prev_im_ = 0;
  i64 cd_re_ = 0, cd_im_ = 0, ad_ = 0, ct_re_ = 0, ct_im_ = 0, at_ = 0;
  void determinant(i64 c);

  // detector
  i64 rb_ = 0, qb_ = 0, rs_ = 0, qs_ = 0;
  std::map<i64, int> tone_out_;

  // elastic buffer
  std::vector<Symbol> buf_;
  uint32_t index_ = 0;
  std::map<i64, TrBeat> beats_;
};

}  // namespace sbr_model
