#pragma once
#include "ctl.h"
#include "sbr_model.h"

// the wires between the control unit model and the receiver model, as sbr_top connects them
namespace sbr_model {

inline void wire_controls(const CtlOut &o, Controls &k) {
  k.dp_rst_n = o.dp_rst_n;
  k.ctl_fe_skew_int = o.fe_skew_int;
  k.ctl_fe_skew_frac = o.fe_skew_frac;
  k.ctl_fe_dc_shift = static_cast<int>(o.fe_dc_shift);
  k.ctl_fe_gs_en = o.fe_gs_en;
  k.ctl_fe_gs_shift = static_cast<int>(o.fe_gs_shift);
  k.ctl_fe_ovr_clear = o.fe_ovr_clear;
  k.ctl_cd_target = static_cast<int>(sext(o.cd_target, 16));
  k.ctl_cd_step_max = static_cast<int>(sext(o.cd_step_max, 16));
  k.ctl_cd_step_gap = static_cast<int>(o.cd_step_gap);
  k.ctl_scan_start = static_cast<int>(sext(o.scan_start, 16));
  k.ctl_scan_stop = static_cast<int>(sext(o.scan_stop, 16));
  k.ctl_scan_step = static_cast<int>(o.scan_step);
  k.ctl_scan_dwell = static_cast<int>(o.scan_dwell);
  k.seq_cd_load = o.cd_load;
  k.seq_scan_go = o.scan_go;
  k.ctl_tr_kp = static_cast<int>(o.tr_kp);
  k.ctl_tr_ki = static_cast<int>(o.tr_ki);
  k.seq_tr_en = o.tr_en;
  k.seq_eqa_mode = static_cast<int>(o.eqa_mode);
  k.seq_eqa_init = o.eqa_init;
  k.seq_eqa_track = o.eqa_track;
  k.ctl_eqa_div_thresh = static_cast<int>(o.eqa_div_thresh);
  k.seq_foe_go = o.foe_go;
  k.seq_foe_fine_en = o.foe_fine_en;
  k.ctl_foe_log2n = static_cast<int>(o.foe_log2n);
  k.ctl_foe_fine_shift = static_cast<int>(o.foe_fine_shift);
  k.seq_cpr_en = o.cpr_en;
  k.ctl_cpr_slip_n = static_cast<int>(o.cpr_slip_n);
  k.seq_fs_en = o.fs_en;
  k.ctl_fs_lock_n = static_cast<int>(o.fs_lock_n);
  k.ctl_fs_unlock_n = static_cast<int>(o.fs_unlock_n);
  k.cmt_valid = o.cmt_valid;
  k.cmt_now = o.cmt_now;
  k.cmt_frame = static_cast<uint16_t>(o.cmt_frame);
  k.cmt_mod = static_cast<int>(o.cmt_mod);
  k.cmt_ntaps = static_cast<int>(o.cmt_ntaps);
  k.cmt_mu = static_cast<int>(o.cmt_mu);
  k.cmt_mu_track = static_cast<int>(o.cmt_mu_track);
}

inline void wire_status(const Outputs &u, CtlIn &in) {
  in.fe_nodata = u.fe_nodata;
  in.cd_current = static_cast<uint32_t>(u.cdg_sts_cd_current) & 0xffffu;
  in.cd_busy = u.cdg_sts_busy;
  in.scan_busy = u.cdg_sts_scan_busy;
  in.scan_done = u.cdg_sts_scan_done;
  in.scan_best = static_cast<uint32_t>(u.cdg_sts_scan_best) & 0xffffu;
  in.swap_ack = u.cdc_swap_ack;
  in.tr_valid = u.tr.valid;
  in.tr_index = u.tr.index;
  in.tr_lock = u.tr_sts_lock;
  in.tr_freq = static_cast<uint32_t>(u.tr_sts_freq) & 0xffffffu;
  in.err_power = static_cast<uint32_t>(u.eqa_sts_err_power);
  in.converged = u.eqa_sts_converged;
  in.rollback_count = static_cast<uint32_t>(u.eqa_sts_rollback_count);
  in.sing_count = static_cast<uint32_t>(u.eqa_sts_sing_count);
  in.evt_diverge = u.eqa_evt_diverge;
  in.evt_sing = u.eqa_evt_sing;
  in.foe_freq = static_cast<uint32_t>(u.foe_sts_freq) & 0xffffffu;
  in.coarse_done = u.foe_sts_coarse_done;
  in.cpr_lock = u.cpr_sts_lock;
  in.slip_count = static_cast<uint32_t>(u.cpr_sts_slip_count);
  in.evt_slip = u.cpr_evt_slip;
  in.fs_lock = u.fs_sts_lock;
  in.frnum_ok = u.fs_sts_frnum_ok;
  in.check_fail = static_cast<uint32_t>(u.fs_sts_check_fail);
  in.evt_lost = u.fs_evt_lost;
  in.pol_skew = static_cast<uint32_t>(u.fs_sts_pol_skew) & 0xfffu;
  in.grid_valid = u.grid.valid;
  in.grid_start = u.grid.start;
  in.grid_frame = u.grid.frame;
  in.grid_swap = u.grid.swap;
  in.grid_conj = u.grid.conj;
  in.grid_quad_x = static_cast<uint32_t>(u.grid.quad_x);
  in.grid_quad_y = static_cast<uint32_t>(u.grid.quad_y);
  in.nvar_x = static_cast<uint32_t>(u.dmap_sts_nvar_x);
  in.nvar_y = static_cast<uint32_t>(u.dmap_sts_nvar_y);
  in.acks = (u.eq_cmt_ack ? 1u : 0u) | (u.eqa_cmt_ack ? 2u : 0u) | (u.cpr_cmt_ack ? 4u : 0u) | (u.dmap_cmt_ack ? 8u : 0u);
}

}  // namespace sbr_model
