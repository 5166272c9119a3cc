#include "ctl.h"

#include "common.h"

namespace sbr_model {

namespace {

struct Field {
  uint32_t offset;
  int lsb;
  int width;
  Access access;
  uint32_t reset;
  bool metro_only;
};

}  // namespace

std::vector<Register> Ctl::register_map(int p, int variant) {
  const bool campus = variant != 0;
  const uint32_t ntaps = campus ? 31 : 15;
  const uint32_t mu_acq = 6 + ceil_log2(p / 8);
  const Access rw = Access::kRw, ro = Access::kRo;
  const Field fields[] = {
      // identification and control; W1P bits read as zero and store nothing
      {0x000, 0, 32, ro, 0x53420100, false},
      {0x004, 0, 8, ro, static_cast<uint32_t>(p), false},
      {0x004, 8, 1, ro, static_cast<uint32_t>(variant), false},
      {0x004, 16, 6, ro, ntaps, false},
      {0x008, 0, 4, ro, 0, false},
      {0x008, 8, 1, rw, 0, false},
      {0x008, 9, 1, rw, 0, true},

      // unit configuration
      {0x010, 0, 6, rw, 0, false},
      {0x010, 8, 6, rw, 0, false},
      {0x010, 16, 6, rw, 0, false},
      {0x010, 24, 6, rw, 0, false},
      {0x014, 0, 5, rw, 0, false},
      {0x014, 8, 5, rw, 0, false},
      {0x014, 16, 5, rw, 0, false},
      {0x014, 24, 5, rw, 0, false},
      {0x018, 0, 4, rw, 10, false},
      {0x018, 4, 1, rw, 1, false},
      {0x018, 8, 4, rw, 2, false},
      {0x01c, 0, 16, rw, 256, false},
      {0x020, 0, 16, rw, 0, false},
      {0x024, 0, 16, rw, 50, true},
      {0x024, 16, 16, rw, 256, true},
      {0x028, 0, 16, rw, 0xec78, true},
      {0x028, 16, 16, rw, 0x1388, true},
      {0x02c, 0, 16, rw, 170, true},
      {0x02c, 16, 16, rw, static_cast<uint32_t>(16384 / p), true},
      {0x030, 0, 4, rw, 3, false},
      {0x030, 8, 4, rw, 9, false},
      {0x034, 0, 16, rw, 0x8000, false},
      {0x034, 16, 16, rw, 16, false},
      {0x038, 0, 5, rw, 16, false},
      {0x038, 8, 4, rw, 6, false},
      {0x03c, 0, 3, rw, 3, false},
      {0x03c, 8, 4, rw, 3, false},
      {0x03c, 12, 4, rw, 4, false},

      // sequencer time-outs
      {0x040, 0, 16, rw, 4, false},
      {0x040, 16, 16, rw, 256, true},
      {0x044, 0, 16, rw, 2048, true},
      {0x044, 16, 16, rw, 32, false},
      {0x048, 0, 16, rw, 128, false},
      {0x048, 16, 16, rw, 128, false},
      {0x04c, 0, 16, rw, 64, false},
      {0x04c, 16, 16, rw, 64, false},
      {0x050, 0, 16, rw, 0, false},
      {0x050, 16, 16, rw, static_cast<uint32_t>(p / 2), false},

      // low-SNR health condition
      {0x054, 0, 16, rw, 0, false},
      {0x054, 16, 8, rw, 8, false},
      {0x054, 24, 1, rw, 0, false},

      // shadow set and commit
      {0x080, 0, 1, rw, 0, false},
      {0x080, 8, 6, rw, ntaps, false},
      {0x080, 16, 4, rw, mu_acq, false},
      {0x080, 20, 4, rw, 10, false},
      {0x084, 0, 17, Access::kCmt, 0, false},
      {0x088, 0, 24, ro, 0, false},
      {0x08c, 0, 18, ro, 0, false},
      {0x090, 0, 1, ro, 0, false},
      {0x090, 8, 6, ro, ntaps, false},
      {0x090, 16, 4, ro, mu_acq, false},
      {0x090, 20, 4, ro, 10, false},

      // status, counters and monitors
      {0x100, 0, 21, ro, 0, false},
      {0x104, 0, 18, ro, 0, false},
      {0x108, 0, 32, ro, 0, false},
      {0x10c, 0, 24, ro, 0, false},
      {0x120, 0, 32, ro, 0, false},
      {0x124, 0, 32, ro, 0, false},
      {0x128, 0, 32, ro, 0, false},
      {0x12c, 0, 32, ro, 0, false},
      {0x130, 0, 32, ro, 0, false},
      {0x134, 0, 16, ro, 0, true},
      {0x140, 0, 32, ro, 0, false},
      {0x144, 0, 16, ro, 0x7fff, false},
      {0x144, 16, 16, ro, 0x7fff, false},
      {0x148, 0, 32, ro, 0, true},
      {0x14c, 0, 32, ro, 0, false},
      {0x150, 0, 32, ro, 0, false},
      {0x154, 0, 16, ro, 0, false},

      // interrupts, bit 11 (SCAN_DONE) metro only
      {0x180, 0, 11, Access::kW1c, 0, false},
      {0x180, 11, 1, Access::kW1c, 0, true},
      {0x180, 12, 3, Access::kW1c, 0, false},
      {0x184, 0, 11, rw, 0, false},
      {0x184, 11, 1, rw, 0, true},
      {0x184, 12, 3, rw, 0, false},
  };

  std::vector<Register> map;
  for (const Field &f : fields) {
    if (map.empty() || map.back().offset != f.offset) {
      Register r;
      r.offset = f.offset;
      r.access = f.access;
      map.push_back(r);
    }
    Register &r = map.back();
    if (f.access == Access::kRw || f.access == Access::kW1c || f.access == Access::kCmt) r.access = f.access;

    // campus reads these fields as zero and ignores writes to them
    if (campus && f.metro_only) continue;
    const uint32_t mask = f.width == 32 ? 0xffffffffu : ((1u << f.width) - 1u) << f.lsb;
    r.reset |= (f.reset << f.lsb) & mask;
    if (f.access != Access::kRo) r.write_mask |= mask;
  }
  return map;
}

int Ctl::snr_of(int nvar) {
  const int n = nvar & 0xffff;
  if (n == 0) return 0x7fff;
  int e = 0;
  for (int i = 0; i < 16; i++)
    if ((n >> i) & 1) e = i;
  const int m = ((16 * n) >> e) - 16;
  const int x = 16 * 15 - (16 * e + m);
  return static_cast<int>(sext((771 * x + 128) >> 8, 16));
}

}  // namespace sbr_model
