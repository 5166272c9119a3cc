#include "cdc.h"
#include "cdg.h"
#include "cpr.h"
#include "dmap.h"
#include "eq.h"
#include "eqa.h"
#include "fe.h"
#include "foe.h"
#include "fs.h"
#include "sbr_model.h"
#include "tr.h"

namespace sbr_model {

struct Receiver::Units {
  Units(int p, int ntaps, bool campus)
      : fe(p), cdc(p), cdg(p), tr(p, campus), eq(p, ntaps), eqa(p, ntaps), foe(p), cpr(p), fs(p, ntaps), dmap(p) {}
  Fe fe;
  Cdc cdc;
  Cdg cdg;
  Tr tr;
  Eq eq;
  Eqa eqa;
  Foe foe;
  Cpr cpr;
  Fs fs;
  Dmap dmap;

  void reset() {
    fe.reset();
    cdc.reset();
    cdg.reset();
    tr.reset();
    eq.reset();
    eqa.reset();
    foe.reset();
    cpr.reset();
    fs.reset();
    dmap.reset();
  }
};

Receiver::Receiver(int p, int variant) : p_(p), variant_(variant) {
  u_ = std::make_unique<Units>(p, ntaps(), variant != 0);
  ctl.cmt_mu = 6 + ceil_log2(p / 8);
}

Receiver::~Receiver() = default;

std::vector<int> Receiver::unpack(const uint32_t *words, int width, int count) {
  std::vector<int> v(count);
  for (int k = 0; k < count; k++) {
    int64_t x = 0;
    for (int b = 0; b < width; b++) {
      int pos = width * k + b;
      x |= static_cast<int64_t>((words[pos / 32] >> (pos % 32)) & 1) << b;
    }
    v[k] = static_cast<int>(sext(x, width));
  }
  return v;
}

std::vector<uint32_t> Receiver::pack_taps(const TapSet &taps) { return sbr_model::pack_taps(taps); }

long Receiver::eqa_used_blocks() const { return static_cast<long>(u_->eqa.used_blocks); }
long Receiver::tr_det_steps() const { return u_->tr.det_steps; }
int Receiver::tr_lag() const { return u_->tr.lag; }
long Receiver::eqa_skipped_blocks() const { return static_cast<long>(u_->eqa.skipped_blocks); }
long Receiver::eqa_kicks() const { return u_->eqa.kicks; }


std::vector<uint32_t> Receiver::pack_tdata(const LlrBeat &beat, int p) {
  std::vector<uint32_t> v((48 * p + 31) / 32, 0);
  for (int s = 0; s < p && s < static_cast<int>(beat.slot.size()); s++)
    for (int b = 0; b < 48; b++)
      if ((beat.slot[s] >> b) & 1) v[(48 * s + b) / 32] |= 1u << ((48 * s + b) % 32);
  return v;
}

void Receiver::step(const std::array<std::vector<int>, 4> &adc, bool adc_valid) {
  Units &u = *u_;
  const bool metro = variant_ == 0;
  if (!ctl.dp_rst_n) u.reset();

  u.fe.present();
  if (metro) {
    u.cdc.present();
    u.cdg.present();
  }
  u.tr.present();
  u.eq.present();
  u.eqa.present(ctl.seq_eqa_init);
  u.foe.present();
  u.cpr.present();
  u.fs.present();
  u.dmap.present();

  Outputs &o = out_;
  o.fe = u.fe.out;
  o.fe_nodata = u.fe.nodata;
  o.fe_sts_ovr_count = u.fe.ovr_count;
  if (metro) {
    o.cdc = u.cdc.out;
    o.cdc_active_bank = u.cdc.active_bank;
    o.cdc_swap_ack = u.cdc.swap_ack;
    o.cdc_bank = u.cdc.bank;
    o.cdg_wr_en = u.cdg.wr_en;
    o.cdg_wr_addr = u.cdg.wr_addr;
    o.cdg_wr_re = u.cdg.wr_re;
    o.cdg_wr_im = u.cdg.wr_im;
    o.cdg_swap_req = u.cdg.swap_req;
    o.cdg_sts_cd_current = u.cdg.sts_cd_current;
    o.cdg_sts_busy = u.cdg.sts_busy;
    o.cdg_sts_scan_busy = u.cdg.sts_scan_busy;
    o.cdg_sts_scan_done = u.cdg.sts_scan_done;
    o.cdg_sts_scan_best = u.cdg.sts_scan_best;
  } else {
    o.cdc = u.fe.out;
  }
  o.tr = u.tr.out;
  o.tr_tone_valid = u.tr.tone_valid;
  o.tr_tone_mag = u.tr.tone_mag;
  o.tr_sts_lock = u.tr.sts_lock;
  o.tr_sts_freq = u.tr.sts_freq;
  o.eq = u.eq.out;
  o.eq_tapset = u.eq.tapset;
  o.eq_cmt_ack = u.eq.cmt_ack;
  o.eqa_taps = u.eqa.taps;
  o.eqa_taps_load = u.eqa.taps_load;
  o.eqa_cmt_ack = u.eqa.cmt_ack;
  o.eqa_sts_err_power = u.eqa.sts_err_power;
  o.eqa_sts_converged = u.eqa.sts_converged;
  o.eqa_sts_rollback_count = u.eqa.sts_rollback_count;
  o.eqa_evt_diverge = u.eqa.evt_diverge;
  o.eqa_sts_sing_count = u.eqa.sts_sing_count;
  o.eqa_evt_sing = u.eqa.evt_sing;
  o.eqa_align_ack = u.eqa.align_ack;
  o.eqa_align_index = u.eqa.align_index;
  o.foe = u.foe.out;
  o.foe_phase = u.foe.phase;
  o.foe_sts_freq = u.foe.sts_freq;
  o.foe_sts_coarse_done = u.foe.sts_coarse_done;
  o.cpr = u.cpr.out;
  o.cpr_fb = u.cpr.fb;
  o.cpr_phase_valid = u.cpr.phase_valid;
  o.cpr_phase_x = u.cpr.phase_x;
  o.cpr_phase_y = u.cpr.phase_y;
  o.cpr_sts_lock = u.cpr.sts_lock;
  o.cpr_sts_slip_count = u.cpr.sts_slip_count;
  o.cpr_evt_slip = u.cpr.evt_slip;
  o.cpr_cmt_ack = u.cpr.cmt_ack;
  o.fs = u.fs.out;
  o.grid = u.fs.grid;
  o.fs_sts_lock = u.fs.sts_lock;
  o.fs_sts_frnum_ok = u.fs.sts_frnum_ok;
  o.fs_sts_check_fail = u.fs.sts_check_fail;
  o.fs_sts_pol_skew = u.fs.sts_pol_skew;
  o.fs_evt_lost = u.fs.evt_lost;
  o.fs_align_req = u.fs.align_req;
  o.fs_align_skew = u.fs.align_skew;
  o.m_axis = u.dmap.out;
  o.dmap_cmt_ack = u.dmap.cmt_ack;
  o.dmap_sts_nvar_x = u.dmap.sts_nvar_x;
  o.dmap_sts_nvar_y = u.dmap.sts_nvar_y;

  if (!ctl.dp_rst_n) {
    cycle_++;
    return;
  }

  CommitBus cmt;
  cmt.valid = ctl.cmt_valid;
  cmt.now = ctl.cmt_now;
  cmt.frame = ctl.cmt_frame;
  cmt.mod = ctl.cmt_mod;
  cmt.ntaps = ctl.cmt_ntaps;
  cmt.mu = ctl.cmt_mu;
  cmt.mu_track = ctl.cmt_mu_track;

  FeIn fi;
  fi.adc = &adc;
  fi.adc_valid = adc_valid;
  fi.skew_int = ctl.ctl_fe_skew_int;
  fi.skew_frac = ctl.ctl_fe_skew_frac;
  fi.dc_shift = ctl.ctl_fe_dc_shift;
  fi.gs_en = ctl.ctl_fe_gs_en;
  fi.gs_shift = ctl.ctl_fe_gs_shift;
  fi.ovr_clear = ctl.ctl_fe_ovr_clear;

  CdcIn ci;
  CdgIn gi;
  if (metro) {
    ci.fe = &o.fe;
    ci.wr_en = o.cdg_wr_en;
    ci.wr_addr = o.cdg_wr_addr;
    ci.wr_re = o.cdg_wr_re;
    ci.wr_im = o.cdg_wr_im;
    ci.swap_req = o.cdg_swap_req;
    gi.cd_target = ctl.ctl_cd_target;
    gi.cd_step_max = ctl.ctl_cd_step_max;
    gi.cd_step_gap = ctl.ctl_cd_step_gap;
    gi.scan_start = ctl.ctl_scan_start;
    gi.scan_stop = ctl.ctl_scan_stop;
    gi.scan_step = ctl.ctl_scan_step;
    gi.scan_dwell = ctl.ctl_scan_dwell;
    gi.cd_load = ctl.seq_cd_load;
    gi.scan_go = ctl.seq_scan_go;
    gi.tone_valid = o.tr_tone_valid;
    gi.tone_mag = o.tr_tone_mag;
    gi.swap_ack = o.cdc_swap_ack;
  }

  TrIn ti;
  ti.in = &o.cdc;
  ti.kp = ctl.ctl_tr_kp;
  ti.ki = ctl.ctl_tr_ki;
  ti.enable = ctl.seq_tr_en;
  ti.cd_target = ctl.ctl_cd_target;

  EqIn ei;
  ei.tr = &o.tr;
  ei.taps = &o.eqa_taps;
  ei.taps_load = o.eqa_taps_load;
  ei.grid = &o.grid;
  ei.cmt = &cmt;

  EqaIn ai;
  ai.tr = &o.tr;
  ai.eq = &o.eq;
  ai.fb = &o.cpr_fb;
  ai.mode = ctl.seq_eqa_mode;
  ai.init = ctl.seq_eqa_init;
  ai.track = ctl.seq_eqa_track;
  ai.grid = &o.grid;
  ai.cmt = &cmt;
  ai.swap_ack = o.cdc_swap_ack;
  ai.div_thresh = ctl.ctl_eqa_div_thresh;
  ai.align_req = o.fs_align_req;
  ai.align_skew = o.fs_align_skew;
  if (!metro) ai.cd_target = ctl.ctl_cd_target;

  FoeIn oi;
  oi.eq = &o.eq;
  oi.phase_valid = o.cpr_phase_valid;
  oi.phase_x = o.cpr_phase_x;
  oi.phase_y = o.cpr_phase_y;
  oi.go = ctl.seq_foe_go;
  oi.fine_en = ctl.seq_foe_fine_en;
  oi.log2n = ctl.ctl_foe_log2n;
  oi.fine_shift = ctl.ctl_foe_fine_shift;

  CprIn pi;
  pi.foe = &o.foe;
  pi.foe_phase = &o.foe_phase;
  pi.grid = &o.grid;
  pi.cmt = &cmt;
  pi.enable = ctl.seq_cpr_en;
  pi.slip_n = ctl.ctl_cpr_slip_n;

  FsIn si;
  si.cpr = &o.cpr;
  si.enable = ctl.seq_fs_en;
  si.lock_n = ctl.ctl_fs_lock_n;
  si.unlock_n = ctl.ctl_fs_unlock_n;
  si.align_ack = o.eqa_align_ack;
  si.align_index = o.eqa_align_index;

  DmapIn di;
  di.fs = &o.fs;
  di.grid = &o.grid;
  di.cmt = &cmt;

  u.fe.clock(fi);
  if (metro) {
    u.cdc.clock(ci);
    u.cdg.clock(gi);
  }
  u.tr.clock(ti);
  u.eq.clock(ei);
  u.eqa.clock(ai);
  u.foe.clock(oi);
  u.cpr.clock(pi);
  u.fs.clock(si);
  u.dmap.clock(di);
  cycle_++;
}

}  // namespace sbr_model
