#include <memory>

#include "../../model/tr.h"

namespace {

std::unique_ptr<sbr_model::Tr> unit;
sbr_model::SampleWord input;

}  // namespace

extern "C" {

void tr_dpi_new(int p, int campus) {
  unit = std::make_unique<sbr_model::Tr>(p, campus != 0);
  for (auto &lane : input.lane) lane.assign(2 * p, 0);
}

void tr_dpi_reset() { unit->reset(); }

void tr_dpi_present() { unit->present(); }

int tr_dpi_valid() { return unit->out.valid; }
int tr_dpi_index() { return static_cast<int>(unit->out.index); }
int tr_dpi_sample(int lane, int k) { return unit->out.lane[lane][k]; }
int tr_dpi_tone_valid() { return unit->tone_valid; }
int tr_dpi_tone_mag() { return unit->tone_mag; }
int tr_dpi_lock() { return unit->sts_lock; }
int tr_dpi_freq() { return unit->sts_freq; }
int tr_dpi_symbols() { return unit->last_symbols; }
long long tr_dpi_phase() { return unit->nco_phase; }
int tr_dpi_lag() { return unit->lag; }
long long tr_dpi_detector_block() { return unit->det_block; }
long long tr_dpi_detector_r() { return unit->det_r; }
long long tr_dpi_detector_q() { return unit->det_q; }
long long tr_dpi_det_count() { return unit->det_count; }
long long tr_dpi_det_re() { return unit->last_d_re; }
long long tr_dpi_det_im() { return unit->last_d_im; }

void tr_dpi_input(int lane, int k, int value) { input.lane[lane][k] = value; }

void tr_dpi_clock(int valid, int enable, int kp, int ki, int cd_target) {
  input.valid = valid != 0;
  sbr_model::TrIn in;
  in.in = &input;
  in.kp = kp;
  in.ki = ki;
  in.enable = enable != 0;
  in.cd_target = cd_target;
  unit->clock(in);
}

}  // extern "C"
