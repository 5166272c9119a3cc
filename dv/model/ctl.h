#pragma once
#include <cstdint>
#include <vector>

namespace sbr_model {

// register map of the control unit, for one build (variant 0 metro, 1 campus)
enum class Access { kRw, kRo, kW1c, kCmt };

struct Register {
  uint32_t offset = 0;
  Access access = Access::kRo;
  uint32_t reset = 0;
  uint32_t write_mask = 0;  // bits that an accepted write stores, or clears for W1C
};

class Ctl {
 public:
  static std::vector<Register> register_map(int p, int variant);
  // MON_SNR field of a noise variance, 1/16 dB as a 16-bit two's complement value
  static int snr_of(int nvar);
};

}  // namespace sbr_model
