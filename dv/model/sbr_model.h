#pragma once
#include <array>
#include <cstdint>
#include <memory>
#include <vector>

#include "common.h"

namespace sbr_model {

// Configuration inputs of the datapath, named like the wires of sbr_top. Levels hold their value
// until changed. Pulses (seq_cd_load, seq_scan_go, seq_eqa_init, seq_foe_go, ctl_fe_ovr_clear,
// cmt_valid, cmt_now) are high for the cycles in which they are set; clear_pulses() drops them.
struct Controls {
  bool dp_rst_n = true;

  uint32_t ctl_fe_skew_int = 0;
  uint32_t ctl_fe_skew_frac = 0;
  int ctl_fe_dc_shift = 10;
  bool ctl_fe_gs_en = true;
  int ctl_fe_gs_shift = 10;
  bool ctl_fe_ovr_clear = false;

  int ctl_cd_target = 0;
  int ctl_cd_step_max = 100;
  int ctl_cd_step_gap = 256;
  int ctl_scan_start = -5000;
  int ctl_scan_stop = 5000;
  int ctl_scan_step = 170;
  int ctl_scan_dwell = 2048;
  bool seq_cd_load = false;
  bool seq_scan_go = false;

  int ctl_tr_kp = 6;
  int ctl_tr_ki = 12;
  bool seq_tr_en = false;

  int seq_eqa_mode = 0;
  bool seq_eqa_init = false;
  bool seq_eqa_track = false;
  int ctl_eqa_div_thresh = 0x4000;

  bool seq_foe_go = false;
  bool seq_foe_fine_en = false;
  int ctl_foe_log2n = 16;
  int ctl_foe_fine_shift = 8;

  bool seq_cpr_en = false;
  int ctl_cpr_slip_n = 3;

  bool seq_fs_en = false;
  int ctl_fs_lock_n = 3;
  int ctl_fs_unlock_n = 4;

  bool cmt_valid = false;
  bool cmt_now = false;
  uint16_t cmt_frame = 0;
  int cmt_mod = 0;
  int cmt_ntaps = 0;
  int cmt_mu = 6;  // the receiver sets the reset value of its P
  int cmt_mu_track = 10;

  void clear_pulses() {
    seq_cd_load = seq_scan_go = seq_eqa_init = seq_foe_go = false;
    ctl_fe_ovr_clear = cmt_valid = cmt_now = false;
  }
};

// Unit outputs during the cycle of the last step(), named like the wires of sbr_top.
struct Outputs {
  SampleWord fe;  // fe_valid, fe_xi .. fe_yq
  bool fe_nodata = false;
  std::array<uint16_t, 4> fe_sts_ovr_count{};

  SampleWord cdc;  // cdc_valid, cdc_* (the tr input, pre_*, in the campus variant)
  bool cdc_active_bank = false;
  bool cdc_swap_ack = false;
  bool cdc_bank = false;
  bool cdg_wr_en = false;
  int cdg_wr_addr = 0;
  int cdg_wr_re = 0;
  int cdg_wr_im = 0;
  bool cdg_swap_req = false;
  int cdg_sts_cd_current = 0;
  bool cdg_sts_busy = false;
  bool cdg_sts_scan_busy = false;
  bool cdg_sts_scan_done = false;
  int cdg_sts_scan_best = 0;

  TrBeat tr;  // tr_valid, tr_index, tr_xi .. tr_yq
  bool tr_tone_valid = false;
  int tr_tone_mag = 0;
  bool tr_sts_lock = false;
  int32_t tr_sts_freq = 0;

  SymBeat eq;
  int eq_tapset = 0;
  bool eq_cmt_ack = false;

  TapSet eqa_taps;
  bool eqa_taps_load = false;
  bool eqa_cmt_ack = false;
  int eqa_sts_err_power = 0;
  bool eqa_sts_converged = false;
  int eqa_sts_rollback_count = 0;
  bool eqa_evt_diverge = false;
  int eqa_sts_sing_count = 0;
  bool eqa_evt_sing = false;
  bool eqa_align_ack = false;
  uint32_t eqa_align_index = 0;

  SymBeat foe;
  std::vector<int> foe_phase;
  int32_t foe_sts_freq = 0;
  bool foe_sts_coarse_done = false;

  SymBeat cpr;
  SymBeat cpr_fb;
  bool cpr_phase_valid = false;
  int cpr_phase_x = 0;
  int cpr_phase_y = 0;
  bool cpr_sts_lock = false;
  int cpr_sts_slip_count = 0;
  bool cpr_evt_slip = false;
  bool cpr_cmt_ack = false;

  SymBeat fs;
  Grid grid;
  bool fs_sts_lock = false;
  bool fs_sts_frnum_ok = false;
  int fs_sts_check_fail = 0;
  int fs_sts_pol_skew = 0;
  bool fs_evt_lost = false;
  bool fs_align_req = false;
  int fs_align_skew = 0;

  LlrBeat m_axis;  // m_axis_tvalid, tlast, tuser, tdata as P 48-bit slots
  bool dmap_cmt_ack = false;
  int dmap_sts_nvar_x = 0;
  int dmap_sts_nvar_y = 0;
};

// Bit-accurate model of the datapath of sbr_top. step() is one clock cycle: ctl holds the wire values
// during that cycle, and out() returns the unit outputs during the same cycle, before its closing
// edge. A cycle with ctl.dp_rst_n low holds every unit in reset, and the first cycle with it high
// is cycle 0 of every unit document.
class Receiver {
 public:
  // variant 0 metro, 1 campus
  Receiver(int p, int variant);
  ~Receiver();

  Controls ctl;

  // one clock cycle: 2P codes per lane (xi, xq, yi, yq), sample 0 the earliest
  void step(const std::array<std::vector<int>, 4> &adc, bool adc_valid);
  const Outputs &out() const { return out_; }

  // signed elements of a packed bus (element k at bits [width*k +: width]) held in 32-bit words
  static std::vector<int> unpack(const uint32_t *words, int width, int count);
  // eqa_taps as 32-bit words
  static std::vector<uint32_t> pack_taps(const TapSet &taps);
  uint64_t cycle() const { return cycle_; }

  // adaptation blocks used and skipped (tag mismatch) since construction
  long eqa_used_blocks() const;
  long eqa_skipped_blocks() const;
  long eqa_kicks() const;
  // loop steps steered by the determinant detector since reset, and the campus lag in use
  long tr_det_steps() const;
  int tr_lag() const;

  // m_axis_tdata as 32-bit words, bit 48s + k of slot s
  static std::vector<uint32_t> pack_tdata(const LlrBeat &beat, int p);

  int p() const { return p_; }
  int variant() const { return variant_; }
  int ntaps() const { return variant_ ? 31 : 15; }

 private:
  struct Units;
  int p_;
  int variant_;
  uint64_t cycle_ = 0;
  std::unique_ptr<Units> u_;
  Outputs out_;
};

}  // namespace sbr_model
