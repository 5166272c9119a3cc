#pragma once
#include <map>

#include "common.h"

namespace sbr_model {

struct EqaIn {
  const TrBeat *tr = nullptr;
  const SymBeat *eq = nullptr;
  const SymBeat *fb = nullptr;
  int mode = 0;
  bool init = false;
  bool track = false;
  const Grid *grid = nullptr;
  const CommitBus *cmt = nullptr;
  bool swap_ack = false;
  int div_thresh = 0x4000;
  bool align_req = false;
  int align_skew = 0;  // four bits, two's complement
  int cd_target = 0;   // ctl_cd_target, signed ps/nm, read by campus only
};

// campus dispersion tables, 32 rows of 16 distances from the centre tap
using CdStartTable = std::array<std::array<Cplx, 16>, 32>;
using CdKernelTable = std::array<std::array<Cplx, 31>, 32>;

class Eqa {
 public:
  Eqa(int p, int ntaps);
  void reset();
  // init is seq_eqa_init of the cycle, which acknowledges a code -8 rebuild that it ends
  void present(bool init = false);
  void clock(const EqaIn &in);

  // conjugated error of one symbol (CMA, RDE) and of a decision (DD)
  static Cplx blind_error(int mode, int mod, int yi, int yq);
  static Cplx dd_error(int gi, int gq, int di, int dq);
  // step shift of a block from the settings stored with its input beat
  static int step_shift(bool tracking, int mod, int mu, int mu_track, int ntaps);
  // matched-filter start m(d) by distance from the centre tap
  static int matched_tap(int ntaps, int d);
  // start set gain k for the level shift n, and a start tap part v scaled by it
  static int start_gain(int n);
  static int scale_start(i64 v, int n);

  // campus start S and rebuild kernel K, computed from their definition in double precision
  static const CdStartTable &start_table();
  static const CdKernelTable &kernel_table();
  static int cd_row(int cd);
  // start tap at distance d for a dispersion setting, conjugated for a negative setting
  static Cplx start_tap(int cd, int d);
  static Cplx kernel_tap(int cd, int d);
  // Y taps (yx, yy) rebuilt from the X taps (xx, xy) with the kernel of a setting, in tap units
  static void rebuild_y(const std::vector<Cplx> &hxx, const std::vector<Cplx> &hxy, int cd, std::vector<Cplx> &hyx,
                        std::vector<Cplx> &hyy);
  static constexpr int kRebuildCycles = 128;

  TapSet taps;
  bool taps_load = false;
  bool cmt_ack = false;
  int sts_err_power = 0;
  bool sts_converged = false;
  int sts_rollback_count = 0;
  bool evt_diverge = false;
  int sts_sing_count = 0;
  bool evt_sing = false;
  bool align_ack = false;
  uint32_t align_index = 0;
  i64 used_blocks = 0;
  i64 skipped_blocks = 0;
  int dd_gain = 16384;  // G after the last cycle
  int last_shift = 0;   // step shift of the latest used block
  long period_ends = 0;     // error power periods judged since reset
  int period_power = 0;     // error power of the latest judged period
  bool period_good = false;  // that period was converged and at most the threshold
  long snapshots = 0;        // snapshots taken since reset
  long snapshot_period = 0;  // period_ends when the latest snapshot was taken
  int period_blocks() const { return period_count_; }  // used blocks in the open period
  int cd_held() const { return cd_held_; }
  int level_shift() const { return level_shift_; }  // n, from the latest completed level window
  int peak() const { return peak_pipe_[2]; }        // c, the X peak used by a metro rebuild
  // step shift added for the mean square M of the input, per component
  static int level_class(i64 mean_square);
  bool rebuilding() const { return in_rebuild(cyc_); }
  long rebuilds = 0;   // rebuild writes since reset
  long abandoned = 0;  // rebuilds abandoned by seq_eqa_init
  long unjudged = 0;   // period ends in a rebuild window
  long stale_shifts = 0;       // requests taken as d = 0 after a detected window
  long restored_rebuilds = 0;  // rebuilds from X taps restored in the cycle before
  long kicks = 0;              // kicks since reset
  long odd_kicks = 0;          // odd ones among them
  long level_starts = 0;       // initializations by the first level after seq_eqa_init, at most one
  long separation_verdicts = 0;
  bool settled() const { return sep_.settled; }
  bool separated() const { return sep_.separated; }
  bool deep() const { return sep_.deep; }
  bool odd() const { return sep_.odd; }
  int stable_count() const { return stable_run_; }
  bool converged() const { return conv_; }
  // K, T and c_re^2 + c_im^2 of the latest completed separation window
  i64 window_cumulant = 0;
  i64 window_power = 0;
  i64 window_coherence = 0;
  // mu, mv, qx, qy, Kx and Ky of the same window
  i64 window_mu = 0;
  i64 window_mv = 0;
  i64 window_qx = 0;
  i64 window_qy = 0;
  i64 window_kx = 0;
  i64 window_ky = 0;
  // r of the same window
  i64 window_r = 0;
  i64 cycle() const { return cyc_; }
  i64 sing_due() const { return sing_at_; }

 private:
  struct InEntry {
    uint32_t tag = 0;
    int mu = 6;
    int mu_track = 10;
    int mod = 0;
    std::vector<std::vector<std::array<Cplx, 2>>> x;  // [slot][tap][input pol]
  };
  struct OutEntry {
    uint32_t tag = 0;
    std::vector<std::array<Cplx, 2>> y;  // [slot][pol]
    std::vector<std::array<Cplx, 2>> g;  // y scaled by the gain
  };
  struct Read {
    int kind = 0;  // 1 CMA, 2 RDE, 3 DD
    bool track = false;
    int entry = 0;
    uint32_t tag = 0;
    std::vector<std::array<Cplx, 2>> d;  // decisions per slot for DD
  };
  struct Update {
    bool restore = false;
    std::vector<std::array<Cplx, 4>> delta;  // [tap][filter]
  };
  struct Judgement {
    i64 a = 0;
    i64 b = 0;
    bool have_prev = false;
    bool rise_test = false;  // the fourth period after a start or later
    bool all_dd = false;
    bool qam = false;  // modulation of the closing block
  };
  struct Power {
    i64 v = 0;
    int kind = 0;  // error type, 1 CMA, 2 RDE, 3 DD
    bool qam = false;
  };
  void apply(const Update &u);
  void add_power(const Power &v);
  void matched_start(int n);
  void dispersion_start(int cd, int n);
  void start_rebuild();
  void zero_inactive();
  void judge(const Judgement &j, bool init);
  void flush();

  int p_, w_, ntaps_, ne_, lv_;
  int lp_;  // extra error-power stage where the squares are added in more than one group
  i64 cyc_ = 0;
  SampleWindow win_;
  int in_ctr_ = 0, out_ctr_ = 0, fb_ctr_ = 0;
  std::array<InEntry, 64> in_store_;
  std::array<OutEntry, 64> out_store_;
  std::vector<std::array<Cplx, 4>> acc_;  // [tap][filter]
  int mu_reset_ = 6;
  int active_n_ = 0, active_mu_ = 6, active_mu_track_ = 10, active_mod_ = 0;
  int zero_n_ = 0;                 // tap count active in the cycle being clocked
  std::map<i64, int> zero_n_at_;  // cycle -> tap count active from that cycle
  bool pend_ = false;
  uint16_t pend_frame_ = 0;
  int pend_n_ = 0, pend_mu_ = 6, pend_mu_track_ = 10, pend_mod_ = 0;
  bool held_ = false;
  TrBeat held_beat_;
  Grid held_grid_;
  std::map<i64, Read> reads_;
  std::map<i64, Update> updates_;
  std::map<i64, bool> ackq_;
  std::map<i64, Power> powers_;        // cycle r + 4 + lp_ -> contribution of the block read in r
  std::map<i64, Judgement> judgements_;  // cycle q -> period end
  int div_thresh_prev_ = 0x4000;
  i64 period_sum_ = 0;
  int period_count_ = 0;
  bool period_all_dd_ = true;
  int last_used_ = 0;  // error type of the last block that reached the error power since a flush
  bool have_prev_ = false;
  int periods_since_start_ = 0;  // periods closed since a flush or a change of error type, up to 3
  int stable_run_ = 0;
  int power_ = 0;
  bool conv_ = false;
  int div_thresh_ = 0x4000;
  std::vector<std::array<Cplx, 4>> snap_;
  bool snap_valid_ = false;
  bool swap_hold_ = false;
  i64 gain_ = 16384;
  int scale_entry_ = -1;
  i64 snap_at_ = -1;
  i64 rollback_at_ = -1;
  i64 no_snap_until_ = -1;
  int sing_beats_ = 0;
  i64 sing_cre_ = 0, sing_cim_ = 0, sing_px_ = 0, sing_py_ = 0;
  i64 sing_at_ = -1;
  // separation windows and the latest verdict, none after a flush
  struct Separation {
    bool settled = false;
    bool separated = false;
    bool deep = false;
    bool odd = false;
  };
  int sep_beats_ = 0;
  i64 sep_u_ = 0, sep_v_ = 0, sep_uu_ = 0, sep_vv_ = 0, sep_uv_ = 0, sep_cre_ = 0, sep_cim_ = 0, sep_mre_ = 0,
      sep_mim_ = 0, sep_w_ = 0;
  Separation sep_;
  Separation sep_next_;
  i64 sep_at_ = -1;
  // a verdict that is not separated clears the flag in the cycle in which it becomes the latest
  bool verdict_clears() const { return sep_at_ == cyc_ + 1 && !sep_next_.separated; }
  i64 kick_at_ = -1;
  bool kick_odd_ = false;  // odd flag of the verdict that judged the kicking period
  void kick_taps();
  bool shift_next_ = false;
  int shift_skew_ = 0;
  bool rebuild_ = false;
  uint32_t next_tag_ = 0;
  // campus rebuild window (cycles rebuild_start_ to rebuild_end_) and the Y set it writes
  bool campus_ = false;
  int cd_held_ = 0;
  // input level: window sum, beats in it, a beat of zero samples in it, the class and its due cycles
  i64 level_sum_ = 0;
  int level_beats_ = 0;
  bool level_gap_ = false;
  int level_shift_ = 0;
  std::map<i64, int> level_at_;
  bool level_set_ = false;   // the first level window has set n
  bool init_seen_ = false;   // seq_eqa_init came since reset
  // cycle t is the level start: the first n takes effect in it after an initialization
  bool level_start(i64 t) const { return !level_set_ && init_seen_ && level_at_.count(t) > 0; }
  // X peak of cycles t - 1, t - 2 and t - 3
  std::array<int, 3> peak_pipe_{};
  int x_peak() const;
  i64 rebuild_start_ = -1;
  i64 rebuild_end_ = -1;
  bool rebuild_write_ = false;
  bool rebuild_req_ = false;   // the window was started by a code -8 request
  bool stale_req_ = false;     // a request was high at the end of a detected window
  bool ack_only_ = false;      // eqa_align_ack of a code -8 rebuild, no shift
  int taken_skew_ = 0;
  i64 last_rollback_ = -1;
  std::vector<std::array<Cplx, 2>> rebuilt_;  // [tap][yx, yy] in tap units
  void shift_taps(int d);
  bool in_rebuild(i64 t) const { return rebuild_end_ >= 0 && t >= rebuild_start_ && t <= rebuild_end_; }
  void restart_sing() {
    sing_beats_ = 0;
    sing_cre_ = sing_cim_ = sing_px_ = sing_py_ = 0;
  }
  void restart_window() {
    restart_sing();
    sep_beats_ = 0;
    sep_u_ = sep_v_ = sep_uu_ = sep_vv_ = sep_uv_ = sep_cre_ = sep_cim_ = sep_mre_ = sep_mim_ = sep_w_ = 0;
    sep_ = Separation();
    if (sep_at_ > cyc_) sep_at_ = -1;
  }
};

}  // namespace sbr_model
