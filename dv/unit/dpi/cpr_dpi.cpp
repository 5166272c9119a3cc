#include <memory>

#include "../../model/cpr.h"

namespace {

std::unique_ptr<sbr_model::Cpr> unit;
sbr_model::SymBeat foe;
std::vector<int> foe_phase;
sbr_model::Grid grid;
sbr_model::CommitBus commit;

const sbr_model::SymBeat &beat(int feedback) { return feedback ? unit->fb : unit->out; }

template <typename Beat>
auto &lane_of(Beat &b, int lane) {
  switch (lane) {
    case 0: return b.xi;
    case 1: return b.xq;
    case 2: return b.yi;
    default: return b.yq;
  }
}

}  // namespace

extern "C" {

void cpr_dpi_new(int p) {
  unit = std::make_unique<sbr_model::Cpr>(p);
  foe.resize(p + 1);
  foe_phase.assign(p + 1, 0);
}

void cpr_dpi_reset() { unit->reset(); }

void cpr_dpi_present() { unit->present(); }

int cpr_dpi_valid(int feedback) { return beat(feedback).valid; }
int cpr_dpi_index(int feedback) { return static_cast<int>(beat(feedback).index); }
int cpr_dpi_symbol(int feedback, int lane, int m) {
  return lane_of(beat(feedback), lane)[m];
}
int cpr_dpi_phase_valid() { return unit->phase_valid; }
int cpr_dpi_phase(int pol) { return pol ? unit->phase_y : unit->phase_x; }
int cpr_dpi_lock() { return unit->sts_lock; }
int cpr_dpi_slip_count() { return unit->sts_slip_count; }
int cpr_dpi_slip_event() { return unit->evt_slip; }
int cpr_dpi_commit_ack() { return unit->cmt_ack; }
int cpr_dpi_offset(int which) {
  switch (which) {
    case 0: return unit->offset();
    case 1: return unit->offset_acc();
    default: return unit->offset_count();
  }
}

void cpr_dpi_input(int lane, int m, int value) { lane_of(foe, lane)[m] = value; }
void cpr_dpi_input_phase(int m, int value) { foe_phase[m] = value; }

void cpr_dpi_grid(int valid, int load, int start, int frame, int swap, int conj, int quad_x, int quad_y) {
  grid.valid = valid != 0;
  grid.load = load != 0;
  grid.start = static_cast<uint32_t>(start);
  grid.frame = static_cast<uint16_t>(frame);
  grid.swap = swap != 0;
  grid.conj = conj != 0;
  grid.quad_x = quad_x;
  grid.quad_y = quad_y;
}

void cpr_dpi_commit(int valid, int now, int frame, int mod) {
  commit.valid = valid != 0;
  commit.now = now != 0;
  commit.frame = static_cast<uint16_t>(frame);
  commit.mod = mod;
}

void cpr_dpi_clock(int valid, int index, int enable, int slip_n) {
  foe.valid = valid != 0;
  foe.index = static_cast<uint32_t>(index);
  sbr_model::CprIn in;
  in.foe = &foe;
  in.foe_phase = &foe_phase;
  in.grid = &grid;
  in.cmt = &commit;
  in.enable = enable != 0;
  in.slip_n = slip_n;
  unit->clock(in);
}

}  // extern "C"
