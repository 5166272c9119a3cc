#include <memory>
#include <vector>

#include "../../model/ctl.h"

namespace {

std::vector<sbr_model::Register> map;
std::unique_ptr<sbr_model::CtlUnit> unit;
sbr_model::CtlIn in;

}  // namespace

extern "C" {

int ctl_dpi_registers(int p, int variant) {
  map = sbr_model::Ctl::register_map(p, variant);
  return static_cast<int>(map.size());
}

void ctl_dpi_register(int i, int *offset, int *access, int *reset, int *write_mask) {
  const sbr_model::Register &r = map[i];
  *offset = static_cast<int>(r.offset);
  *access = static_cast<int>(r.access);
  *reset = static_cast<int>(r.reset);
  *write_mask = static_cast<int>(r.write_mask);
}

// cycle model
void ctl_dpi_new(int p, int variant) {
  unit = std::make_unique<sbr_model::CtlUnit>(p, variant);
  in = sbr_model::CtlIn();
}

void ctl_dpi_reset() { unit->reset(); }

void ctl_dpi_axi(int awaddr, int awvalid, int wdata, int wstrb, int wvalid, int bready, int araddr, int arvalid,
                 int rready) {
  in.awaddr = static_cast<uint32_t>(awaddr);
  in.awvalid = awvalid != 0;
  in.wdata = static_cast<uint32_t>(wdata);
  in.wstrb = static_cast<uint32_t>(wstrb);
  in.wvalid = wvalid != 0;
  in.bready = bready != 0;
  in.araddr = static_cast<uint32_t>(araddr);
  in.arvalid = arvalid != 0;
  in.rready = rready != 0;
}

void ctl_dpi_front(int nodata, int ovr_xi, int ovr_xq, int ovr_yi, int ovr_yq, int cd_current, int cd_busy,
                   int scan_busy, int scan_done, int scan_best, int swap_ack) {
  in.fe_nodata = nodata != 0;
  in.ovr_count = {static_cast<uint32_t>(ovr_xi), static_cast<uint32_t>(ovr_xq), static_cast<uint32_t>(ovr_yi),
                  static_cast<uint32_t>(ovr_yq)};
  in.cd_current = static_cast<uint32_t>(cd_current);
  in.cd_busy = cd_busy != 0;
  in.scan_busy = scan_busy != 0;
  in.scan_done = scan_done != 0;
  in.scan_best = static_cast<uint32_t>(scan_best);
  in.swap_ack = swap_ack != 0;
}

void ctl_dpi_loops(int tr_valid, int tr_index, int tr_lock, int tr_freq, int err_power, int converged,
                   int rollback_count, int sing_count, int evt_diverge, int evt_sing, int foe_freq, int coarse_done,
                   int cpr_lock, int slip_count, int evt_slip) {
  in.tr_valid = tr_valid != 0;
  in.tr_index = static_cast<uint32_t>(tr_index);
  in.tr_lock = tr_lock != 0;
  in.tr_freq = static_cast<uint32_t>(tr_freq);
  in.err_power = static_cast<uint32_t>(err_power);
  in.converged = converged != 0;
  in.rollback_count = static_cast<uint32_t>(rollback_count);
  in.sing_count = static_cast<uint32_t>(sing_count);
  in.evt_diverge = evt_diverge != 0;
  in.evt_sing = evt_sing != 0;
  in.foe_freq = static_cast<uint32_t>(foe_freq);
  in.coarse_done = coarse_done != 0;
  in.cpr_lock = cpr_lock != 0;
  in.slip_count = static_cast<uint32_t>(slip_count);
  in.evt_slip = evt_slip != 0;
}

void ctl_dpi_frame_sync(int fs_lock, int frnum_ok, int check_fail, int evt_lost, int pol_skew, int grid_valid,
                        int grid_start, int grid_frame, int grid_swap, int grid_conj, int grid_quad_x, int grid_quad_y,
                        int nvar_x, int nvar_y, int acks) {
  in.fs_lock = fs_lock != 0;
  in.frnum_ok = frnum_ok != 0;
  in.check_fail = static_cast<uint32_t>(check_fail);
  in.evt_lost = evt_lost != 0;
  in.pol_skew = static_cast<uint32_t>(pol_skew);
  in.grid_valid = grid_valid != 0;
  in.grid_start = static_cast<uint32_t>(grid_start);
  in.grid_frame = static_cast<uint32_t>(grid_frame);
  in.grid_swap = grid_swap != 0;
  in.grid_conj = grid_conj != 0;
  in.grid_quad_x = static_cast<uint32_t>(grid_quad_x);
  in.grid_quad_y = static_cast<uint32_t>(grid_quad_y);
  in.nvar_x = static_cast<uint32_t>(nvar_x);
  in.nvar_y = static_cast<uint32_t>(nvar_y);
  in.acks = static_cast<uint32_t>(acks);
}

void ctl_dpi_present() { unit->present(in); }

void ctl_dpi_clock() { unit->clock(in); }

void ctl_dpi_port(int *awready, int *wready, int *bvalid, int *bresp, int *arready, int *rvalid, int *rdata,
                  int *rresp, int *irq, int *dp_rst_n) {
  const sbr_model::CtlOut &o = unit->out();
  *awready = o.awready;
  *wready = o.wready;
  *bvalid = o.bvalid;
  *bresp = static_cast<int>(o.bresp);
  *arready = o.arready;
  *rvalid = o.rvalid;
  *rdata = static_cast<int>(o.rdata);
  *rresp = static_cast<int>(o.rresp);
  *irq = o.irq;
  *dp_rst_n = o.dp_rst_n;
}

void ctl_dpi_config(int *skew_int, int *skew_frac, int *dc_shift, int *gs_en, int *gs_shift, int *ovr_clear,
                    int *cd_target, int *cd_step_max, int *cd_step_gap, int *scan_start, int *scan_stop,
                    int *scan_step, int *scan_dwell, int *tr_kp, int *tr_ki, int *div_thresh, int *log2n,
                    int *fine_shift, int *slip_n, int *lock_n, int *unlock_n) {
  const sbr_model::CtlOut &o = unit->out();
  *skew_int = static_cast<int>(o.fe_skew_int);
  *skew_frac = static_cast<int>(o.fe_skew_frac);
  *dc_shift = static_cast<int>(o.fe_dc_shift);
  *gs_en = o.fe_gs_en;
  *gs_shift = static_cast<int>(o.fe_gs_shift);
  *ovr_clear = o.fe_ovr_clear;
  *cd_target = static_cast<int>(o.cd_target);
  *cd_step_max = static_cast<int>(o.cd_step_max);
  *cd_step_gap = static_cast<int>(o.cd_step_gap);
  *scan_start = static_cast<int>(o.scan_start);
  *scan_stop = static_cast<int>(o.scan_stop);
  *scan_step = static_cast<int>(o.scan_step);
  *scan_dwell = static_cast<int>(o.scan_dwell);
  *tr_kp = static_cast<int>(o.tr_kp);
  *tr_ki = static_cast<int>(o.tr_ki);
  *div_thresh = static_cast<int>(o.eqa_div_thresh);
  *log2n = static_cast<int>(o.foe_log2n);
  *fine_shift = static_cast<int>(o.foe_fine_shift);
  *slip_n = static_cast<int>(o.cpr_slip_n);
  *lock_n = static_cast<int>(o.fs_lock_n);
  *unlock_n = static_cast<int>(o.fs_unlock_n);
}

void ctl_dpi_sequencer(int *cd_load, int *scan_go, int *tr_en, int *eqa_mode, int *eqa_init, int *eqa_track,
                       int *foe_go, int *foe_fine_en, int *cpr_en, int *fs_en) {
  const sbr_model::CtlOut &o = unit->out();
  *cd_load = o.cd_load;
  *scan_go = o.scan_go;
  *tr_en = o.tr_en;
  *eqa_mode = static_cast<int>(o.eqa_mode);
  *eqa_init = o.eqa_init;
  *eqa_track = o.eqa_track;
  *foe_go = o.foe_go;
  *foe_fine_en = o.foe_fine_en;
  *cpr_en = o.cpr_en;
  *fs_en = o.fs_en;
}

void ctl_dpi_commit(int *valid, int *now, int *frame, int *mod, int *ntaps, int *mu, int *mu_track) {
  const sbr_model::CtlOut &o = unit->out();
  *valid = o.cmt_valid;
  *now = o.cmt_now;
  *frame = static_cast<int>(o.cmt_frame);
  *mod = static_cast<int>(o.cmt_mod);
  *ntaps = static_cast<int>(o.cmt_ntaps);
  *mu = static_cast<int>(o.cmt_mu);
  *mu_track = static_cast<int>(o.cmt_mu_track);
}

// model state that the stimulus waits on
int ctl_dpi_state() { return unit->state(); }
int ctl_dpi_gap() { return unit->in_gap(); }
int ctl_dpi_timer() { return static_cast<int>(unit->timer()); }
int ctl_dpi_pending() { return unit->pending(); }
int ctl_dpi_sent() { return unit->sent(); }
int ctl_dpi_frame_known() { return unit->frame_known(); }
int ctl_dpi_irq_status() { return static_cast<int>(unit->irq_status()); }
long long ctl_dpi_restart_events() { return static_cast<long long>(unit->restart_events()); }
int ctl_dpi_low_count() { return static_cast<int>(unit->low_count()); }
long long ctl_dpi_low_events() { return static_cast<long long>(unit->low_events()); }
int ctl_dpi_tick_pending() { return unit->tick_pending(); }

}  // extern "C"
