#include <memory>
#include <vector>

#include "../../model/eqa.h"

namespace {

struct Instance {
  Instance(int p, int ntaps) : unit(p, ntaps) {
    tr.lane.fill(std::vector<int>(2 * (p + 1), 0));
    eq.resize(p + 1);
    fb.resize(p + 1);
  }
  sbr_model::Eqa unit;
  sbr_model::TrBeat tr;
  sbr_model::SymBeat eq;
  sbr_model::SymBeat fb;
  sbr_model::Grid grid;
  sbr_model::CommitBus commit;
  sbr_model::EqaIn in;
};

std::vector<std::unique_ptr<Instance>> instances;

sbr_model::SymBeat &beat(int handle, int feedback) {
  Instance &i = *instances[handle];
  return feedback ? i.fb : i.eq;
}

std::vector<int> &lane_of(sbr_model::SymBeat &b, int lane) {
  switch (lane) {
    case 0: return b.xi;
    case 1: return b.xq;
    case 2: return b.yi;
    default: return b.yq;
  }
}

}  // namespace

extern "C" {

int eqa_dpi_new(int p, int ntaps) {
  instances.push_back(std::make_unique<Instance>(p, ntaps));
  return static_cast<int>(instances.size()) - 1;
}

void eqa_dpi_reset(int h) { instances[h]->unit.reset(); }

void eqa_dpi_present(int h, int init) { instances[h]->unit.present(init != 0); }

int eqa_dpi_taps_load(int h) { return instances[h]->unit.taps_load; }
int eqa_dpi_tap(int h, int filter, int tap, int part) {
  const sbr_model::Cplx &c = instances[h]->unit.taps[tap][filter];
  return static_cast<int>(part ? c.im : c.re);
}
int eqa_dpi_commit_ack(int h) { return instances[h]->unit.cmt_ack; }
int eqa_dpi_err_power(int h) { return instances[h]->unit.sts_err_power; }
int eqa_dpi_converged(int h) { return instances[h]->unit.sts_converged; }
int eqa_dpi_rollback_count(int h) { return instances[h]->unit.sts_rollback_count; }
int eqa_dpi_diverge(int h) { return instances[h]->unit.evt_diverge; }
int eqa_dpi_sing_count(int h) { return instances[h]->unit.sts_sing_count; }
int eqa_dpi_sing(int h) { return instances[h]->unit.evt_sing; }
int eqa_dpi_align_ack(int h) { return instances[h]->unit.align_ack; }
int eqa_dpi_align_index(int h) { return static_cast<int>(instances[h]->unit.align_index); }

int eqa_dpi_gain(int h) { return instances[h]->unit.dd_gain; }
int eqa_dpi_level_shift(int h) { return instances[h]->unit.level_shift(); }
int eqa_dpi_period_ends(int h) { return static_cast<int>(instances[h]->unit.period_ends); }
int eqa_dpi_period_power(int h) { return instances[h]->unit.period_power; }
int eqa_dpi_period_good(int h) { return instances[h]->unit.period_good; }
int eqa_dpi_period_blocks(int h) { return instances[h]->unit.period_blocks(); }
int eqa_dpi_snapshots(int h) { return static_cast<int>(instances[h]->unit.snapshots); }
int eqa_dpi_snapshot_period(int h) { return static_cast<int>(instances[h]->unit.snapshot_period); }
int eqa_dpi_cd_held(int h) { return instances[h]->unit.cd_held(); }
int eqa_dpi_rebuilding(int h) { return instances[h]->unit.rebuilding(); }
int eqa_dpi_rebuilds(int h) { return static_cast<int>(instances[h]->unit.rebuilds); }
int eqa_dpi_abandoned(int h) { return static_cast<int>(instances[h]->unit.abandoned); }
int eqa_dpi_unjudged(int h) { return static_cast<int>(instances[h]->unit.unjudged); }
int eqa_dpi_stale_shifts(int h) { return static_cast<int>(instances[h]->unit.stale_shifts); }
int eqa_dpi_restored_rebuilds(int h) { return static_cast<int>(instances[h]->unit.restored_rebuilds); }
int eqa_dpi_cycle(int h) { return static_cast<int>(instances[h]->unit.cycle()); }
int eqa_dpi_sing_due(int h) { return static_cast<int>(instances[h]->unit.sing_due()); }
int eqa_dpi_kicks(int h) { return static_cast<int>(instances[h]->unit.kicks); }

// beats: the sample lanes of the input, the output and the decision beat
void eqa_dpi_tr(int h, int valid, int index) {
  instances[h]->tr.valid = valid != 0;
  instances[h]->tr.index = static_cast<uint32_t>(index);
}
void eqa_dpi_tr_sample(int h, int lane, int k, int value) { instances[h]->tr.lane[lane][k] = value; }
void eqa_dpi_beat(int h, int feedback, int valid, int index) {
  beat(h, feedback).valid = valid != 0;
  beat(h, feedback).index = static_cast<uint32_t>(index);
}
void eqa_dpi_beat_symbol(int h, int feedback, int lane, int m, int value) {
  lane_of(beat(h, feedback), lane)[m] = value;
}

void eqa_dpi_grid(int h, int valid, int start, int frame) {
  sbr_model::Grid &g = instances[h]->grid;
  g.valid = valid != 0;
  g.start = static_cast<uint32_t>(start);
  g.frame = static_cast<uint16_t>(frame);
}

void eqa_dpi_commit(int h, int valid, int now, int frame, int ntaps, int mu, int mu_track, int mod) {
  sbr_model::CommitBus &c = instances[h]->commit;
  c.valid = valid != 0;
  c.now = now != 0;
  c.frame = static_cast<uint16_t>(frame);
  c.ntaps = ntaps;
  c.mu = mu;
  c.mu_track = mu_track;
  c.mod = mod;
}

void eqa_dpi_clock(int h, int mode, int init, int track, int swap_ack, int div_thresh, int align_req,
                   int align_skew, int cd_target) {
  Instance &i = *instances[h];
  i.in.tr = &i.tr;
  i.in.eq = &i.eq;
  i.in.fb = &i.fb;
  i.in.grid = &i.grid;
  i.in.cmt = &i.commit;
  i.in.mode = mode;
  i.in.init = init != 0;
  i.in.track = track != 0;
  i.in.swap_ack = swap_ack != 0;
  i.in.div_thresh = div_thresh;
  i.in.align_req = align_req != 0;
  i.in.align_skew = align_skew;
  i.in.cd_target = cd_target;
  i.unit.clock(i.in);
}

}  // extern "C"
