#include <memory>

#include "../../model/cdc.h"
#include "../../model/cdg.h"

namespace {

std::unique_ptr<sbr_model::Cdc> unit;
sbr_model::SampleWord input;

}  // namespace

extern "C" {

void cdc_dpi_new(int p) {
  unit = std::make_unique<sbr_model::Cdc>(p);
  for (auto &lane : input.lane) lane.assign(2 * p, 0);
}

void cdc_dpi_reset() { unit->reset(); }

void cdc_dpi_present() { unit->present(); }

int cdc_dpi_valid() { return unit->out.valid; }
int cdc_dpi_sample(int lane, int k) { return unit->out.lane[lane][k]; }
int cdc_dpi_active_bank() { return unit->active_bank; }
int cdc_dpi_swap_ack() { return unit->swap_ack; }
int cdc_dpi_bank() { return unit->bank; }

void cdc_dpi_input(int lane, int k, int value) { input.lane[lane][k] = value; }

void cdc_dpi_clock(int valid, int wr_en, int wr_addr, int wr_re, int wr_im, int swap_req) {
  input.valid = valid != 0;
  sbr_model::CdcIn in;
  in.fe = &input;
  in.wr_en = wr_en != 0;
  in.wr_addr = wr_addr;
  in.wr_re = wr_re;
  in.wr_im = wr_im;
  in.swap_req = swap_req != 0;
  unit->clock(in);
}

// coefficient of bin k that the coefficient generator writes for a setting in ps/nm
void cdc_dpi_generator(int setting, int k, int *re, int *im) {
  const sbr_model::SinCos sc = sbr_model::sincos16(sbr_model::Cdg::phase_of(setting, k) >> 16);
  *re = sc.c;
  *im = sc.s;
}

}  // extern "C"
