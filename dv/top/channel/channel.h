#pragma once
#include <array>
#include <complex>
#include <cstdint>
#include <string>
#include <vector>

#include "fft.h"
#include "frame.h"
#include "prng.h"

namespace sbr {

constexpr double kSymbolRate = 30.72e9;
constexpr double kSampleRate = 2.0 * kSymbolRate;
constexpr double kWavelength = 1550e-9;
constexpr double kLightSpeed = 299792458.0;

using Jones = std::array<cplx, 4>;  // row major 2x2

// turn of the transmitted symbols by quarter turns, from symbol first for length symbols (0: to
// the end), on the polarizations of pols (bit 0 X, bit 1 Y)
struct PhaseStep {
  size_t first = 0;
  size_t length = 0;
  int quarters = 1;
  int pols = 3;
};

struct ChannelConfig {
  uint64_t seed = 1;

  // transmitter
  Modulation mod = kQpsk;
  uint16_t first_frame = 0;
  int start_position = 0;  // frame position of the first transmitted symbol
  bool switch_enable = false;
  uint16_t switch_frame = 0;  // first frame sent with switch_mod
  Modulation switch_mod = kQam16;
  std::vector<uint16_t> toggle_frames;  // each listed frame and the ones after it change modulation
  double rolloff = 0.2;
  int rrc_span = 64;  // symbols on each side of the peak

  // impairments
  bool cd_on = false;
  double cd_ps_nm = 0.0;
  // (adc sample, ps/nm): the dispersion from that sample on, in place of cd_ps_nm
  std::vector<std::pair<size_t, double>> cd_schedule;
  bool dgd_on = false;
  double dgd_ps = 0.0;
  bool sop_on = false;
  double sop_rad_s = 0.0;
  bool unitary_on = false;  // fixed random Jones matrix ahead of the rotation
  bool jones_on = false;     // fixed rotation by jones_angle with phase jones_phase instead
  double jones_angle = 0.0;
  double jones_phase = 0.0;
  // static carrier phases, diag(e^(j (c + f)), e^(j (c - f))) with c = carrier_phase and 2f = pol_phase
  bool pol_phase_on = false;
  double pol_phase = 0.0;
  double carrier_phase = 0.0;
  size_t shared_from = 0;   // Y sends the X symbols from this transmitted symbol
  size_t shared_until = 0;  // up to this one
  size_t sop_jump_symbol = 0;  // polarization transient: a rotation by sop_jump_rad from here on
  double sop_jump_rad = 0.0;
  std::vector<PhaseStep> phase_steps;
  // phase of the transmitted Y symbols against X from symbol y_phase_from on: a rise of
  // y_phase_rate rad per symbol up to y_phase_peak rad and back to zero, repeated, or a steady
  // ramp when y_phase_peak is zero
  bool y_phase_on = false;
  size_t y_phase_from = 0;
  double y_phase_rate = 0.0;
  double y_phase_peak = 0.0;
  bool phase_noise_on = false;
  double linewidth_hz = 0.0;
  bool freq_on = false;
  double freq_hz = 0.0;
  bool sampling_on = false;
  double ppm = 0.0;  // positive: transmitter clock fast
  bool awgn_on = false;
  double esn0_db = 100.0;
  // (adc sample, dB): the Es/N0 from that sample on; the adc gain stays that of esn0_db
  std::vector<std::pair<size_t, double>> esn0_schedule;

  // link ambiguity at the transmitter output: polarization swap, then conjugation, then j^quadrant
  bool link_swap = false;
  bool link_conj = false;
  int link_quadrant = 0;

  // adc
  double rms_codes = 32.0;  // rms of each lane before rounding
  size_t gain_symbols = 0;  // the gain is measured over this many leading symbols, 0 for all
};

struct TwoPol {
  std::vector<cplx> x;
  std::vector<cplx> y;
};

// building blocks, each usable alone
std::vector<double> rrc_taps(double rolloff, int span_symbols);  // 2 sps, unit energy, odd length
TwoPol shape_pulses(const TwoPol &symbols, const std::vector<double> &taps);
TwoPol matched_filter(const TwoPol &samples, const std::vector<double> &taps);
Jones random_unitary(Prng &rng);
Jones identity_jones();
Jones rotation_jones(double angle, double phase);
void apply_phase_steps(TwoPol &symbols, const std::vector<PhaseStep> &steps);
void apply_y_phase(TwoPol &symbols, size_t first, double rate, double peak);
void apply_dispersion_dgd(TwoPol &s, double cd_ps_nm, double dgd_ps, const Jones &dgd_axes);
// segments between (sample, ps/nm) entries, each dispersed with its own value
void apply_dispersion_schedule(TwoPol &s, const std::vector<std::pair<size_t, double>> &schedule);
std::vector<cplx> resample(const std::vector<cplx> &in, double step, double first, size_t count);
void apply_sop(TwoPol &s, double rad_s, const Jones &start);
void apply_carrier(TwoPol &s, double freq_hz, double linewidth_hz, Prng &rng);
void add_awgn(TwoPol &s, double esn0_db, Prng &rng);
void add_awgn_schedule(TwoPol &s, double esn0_db, const std::vector<std::pair<size_t, double>> &schedule, Prng &rng);
void apply_link(TwoPol &s, bool swap, bool conj, int quadrant);
// returns clipped sample count; lanes XI, XQ, YI, YQ
uint64_t quantize(const TwoPol &s, double gain, std::array<std::vector<int8_t>, 4> &lanes);
double lane_rms(const TwoPol &s);

struct ChannelOutput {
  std::array<std::vector<int8_t>, 4> lanes;
  std::vector<Frame> frames;  // every frame touched by the transmitted stream
  TwoPol tx_symbols;          // transmitted symbol stream
  int start_position = 0;
  uint64_t clipped = 0;
  double gain = 0.0;
  Jones unitary{};
};

class Channel {
 public:
  explicit Channel(const ChannelConfig &cfg) : cfg_(cfg) {}
  ChannelOutput run(size_t num_symbols);
  // A record whose first base_symbols symbols are exactly those of run(base_symbols), continued
  // at the same gain. The dispersion filter and the gain depend on the record length, so a plain
  // longer run differs from the shorter one by a code in a few samples.
  ChannelOutput run_extended(size_t base_symbols, size_t num_symbols);
  const Frame *find_frame(const ChannelOutput &out, uint16_t number) const;

 private:
  ChannelConfig cfg_;
};

Modulation frame_modulation(const ChannelConfig &cfg, uint16_t number);
// PREFIX.adc (int8 XI XQ YI YQ per sample), PREFIX.frames (fixed records) and PREFIX.txt
bool write_record(const std::string &prefix, const ChannelConfig &cfg, const ChannelOutput &out);
bool serial_ge(uint16_t a, uint16_t b);

}  // namespace sbr
