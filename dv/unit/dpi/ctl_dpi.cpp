#include <vector>

#include "../../model/ctl.h"

namespace {

std::vector<sbr_model::Register> map;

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

int ctl_dpi_snr(int nvar) { return sbr_model::Ctl::snr_of(nvar); }

}  // extern "C"
