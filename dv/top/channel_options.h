#pragma once
#include <cmath>
#include <cstdint>
#include <cstdio>

#include "channel/channel.h"
#include "plusargs.h"

namespace sbr {

// static polarization, timing and carrier state and the adc level from the command line
inline void apply_static_options(const PlusArgs &o, ChannelConfig &cfg) {
  // random draws come from their own stream, so that the data and noise of a seed stay the same
  if (o.num("random_static", 0) != 0) {
    Prng draw(cfg.seed * 0x9e3779b97f4a7c15ull + 59);
    cfg.unitary_on = true;
    cfg.timing_phase = 2.0 * draw.uniform();
    cfg.carrier_phase = 2.0 * M_PI * draw.uniform();
  }
  if (o.has("jones_t") || o.has("jones_a") || o.has("jones_b") || o.has("pol_phase_deg")) {
    cfg.jones_on = true;
    cfg.jones_angle = o.num("jones_t", 0.0);
    cfg.jones_phase = o.num("jones_b", 0.0);
    // Y lags X by 2a when t = 0
    cfg.jones_diagonal = o.has("jones_a") ? o.num("jones_a", 0.0) : o.num("pol_phase_deg", 0.0) * M_PI / 360.0;
  }
  cfg.timing_phase = o.num("timing_phase", cfg.timing_phase);
  cfg.carrier_phase = o.num("carrier_phase", cfg.carrier_phase);
  cfg.rms_codes = o.num("rms_codes", cfg.rms_codes);
}

inline void print_static_options(const ChannelConfig &cfg, const ChannelOutput &out) {
  const Jones &m = out.unitary;
  std::printf("INFO channel Jones [[%.4f%+.4fj, %.4f%+.4fj], [%.4f%+.4fj, %.4f%+.4fj]], timing phase %.3f samples, "
              "carrier phase %.3f rad, %.1f codes rms, %llu samples clipped\n",
              m[0].real(), m[0].imag(), m[1].real(), m[1].imag(), m[2].real(), m[2].imag(), m[3].real(), m[3].imag(),
              cfg.timing_phase, cfg.carrier_phase, cfg.rms_codes, static_cast<unsigned long long>(out.clipped));
}

}  // namespace sbr
