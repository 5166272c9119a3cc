#pragma once
#include <deque>
#include <map>

#include "common.h"

namespace sbr_model {

struct FsIn {
  const SymBeat *cpr = nullptr;
  bool enable = false;
  int lock_n = 3;
  int unlock_n = 4;
  bool align_ack = false;
  uint32_t align_index = 0;
};

class Fs {
 public:
  Fs(int p, int ntaps);
  void reset();
  void present();
  void clock(const FsIn &in);

  enum TrackState { kHunt = 0, kVerify = 1, kLocked = 2 };
  struct Corr {
    bool hit = false;
    int s = 0, c = 0, k = 0, metric = 0;
  };
  // correlator over 64 quantized symbols (I, Q pairs), earliest first
  static Corr correlate(const std::array<int, 2> *q64);
  static int quantize(int r);

  SymBeat out;
  Grid grid;
  bool sts_lock = false;
  bool sts_frnum_ok = false;
  int sts_check_fail = 0;
  int sts_pol_skew = 0;
  bool evt_lost = false;
  bool align_req = false;
  int align_skew = 0;  // four bits, two's complement

  int tracker_state(int pol) const { return trk_[pol].state; }
  int tracker_pos(int pol) const { return trk_[pol].pos; }

 private:
  struct Tracker {
    int state = kHunt;
    int pos = 0;
    int s = 0, c = 0, k = 0;
    int good = 0, fail = 0;
  };
  struct CorrBeat {
    uint32_t index = 0;
    std::vector<Corr> lane[2];
  };
  struct Publish {
    bool good = false;  // valid with the right CRC
    uint16_t frame = 0;
    uint32_t start = 0;  // first symbol of the frame read
  };
  void tracker_step(Tracker &tr, const CorrBeat &cb, int pol, bool enable, int lock_n, int unlock_n);
  bool frame_lock() const;

  int p_, w_, ntaps_, nfill_;
  i64 cyc_ = 0;
  std::map<i64, SymBeat> outq_;
  std::deque<std::array<int, 2>> qhist_[2];
  int valid_beats_ = 0;
  std::map<i64, CorrBeat> corr_;
  Tracker trk_[2];

  // reader
  bool rd_active_ = false;
  int rd_pos64_ = 0;
  uint32_t rd_bits_ = 0;
  std::map<i64, Publish> pub_;

  bool published_ = false;
  bool lose_pending_ = false;
  bool lose_silent_ = false;
  std::map<i64, bool> drop_at_;  // cycle -> raise event
  bool applied_swap_ = false, applied_conj_ = false;
  i64 apply_at_ = -1;
  i64 kzero_at_ = -1;
  bool next_swap_ = false, next_conj_ = false;
  Grid grid_;
  bool load_next_ = false;
  int check_fail_ = 0;
  bool frnum_ok_ = false;

  // registered status and the alignment handshake
  bool lock_reg_ = false;
  int skew_reg_ = 0;
  bool req_ = false;
  int req_skew_ = 0;
  bool shift_pending_ = false;
  uint32_t fence_ = 0;
  i64 hold_until_ = -1;
};

}  // namespace sbr_model
