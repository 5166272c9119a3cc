#include "channel.h"

#include <algorithm>
#include <cmath>
#include <cstdio>
#include <stdexcept>

namespace sbr {

bool serial_ge(uint16_t a, uint16_t b) { return static_cast<uint16_t>(a - b) < 0x8000; }

Modulation frame_modulation(const ChannelConfig &cfg, uint16_t number) {
  Modulation mod = cfg.mod;
  if (cfg.switch_enable && serial_ge(number, cfg.switch_frame)) mod = cfg.switch_mod;
  for (uint16_t toggle : cfg.toggle_frames)
    if (serial_ge(number, toggle)) mod = mod == kQpsk ? kQam16 : kQpsk;
  return mod;
}

std::vector<double> rrc_taps(double rolloff, int span_symbols) {
  const int sps = 2;
  const int half = span_symbols * sps;
  std::vector<double> h(2 * half + 1);
  const double b = rolloff;
  for (int n = -half; n <= half; ++n) {
    const double t = static_cast<double>(n) / sps;
    double v;
    if (n == 0) {
      v = 1.0 - b + 4.0 * b / M_PI;
    } else if (std::fabs(std::fabs(4.0 * b * t) - 1.0) < 1e-12) {
      v = b / std::sqrt(2.0) *
          ((1.0 + 2.0 / M_PI) * std::sin(M_PI / (4.0 * b)) + (1.0 - 2.0 / M_PI) * std::cos(M_PI / (4.0 * b)));
    } else {
      v = (std::sin(M_PI * t * (1.0 - b)) + 4.0 * b * t * std::cos(M_PI * t * (1.0 + b))) /
          (M_PI * t * (1.0 - 16.0 * b * b * t * t));
    }
    h[n + half] = v;
  }
  double energy = 0.0;
  for (double v : h) energy += v * v;
  const double norm = 1.0 / std::sqrt(energy);
  for (double &v : h) v *= norm;
  return h;
}

static std::vector<cplx> filter_same(const std::vector<cplx> &in, const std::vector<double> &taps) {
  const int half = static_cast<int>(taps.size() / 2);
  const int n = static_cast<int>(in.size());
  std::vector<cplx> out(n);
  for (int i = 0; i < n; ++i) {
    cplx acc = 0.0;
    const int lo = std::max(0, i - half);
    const int hi = std::min(n - 1, i + half);
    for (int k = lo; k <= hi; ++k) acc += in[k] * taps[i - k + half];
    out[i] = acc;
  }
  return out;
}

static std::vector<cplx> upsample_shape(const std::vector<cplx> &sym, const std::vector<double> &taps) {
  const int half = static_cast<int>(taps.size() / 2);
  const int n = static_cast<int>(sym.size()) * 2;
  std::vector<cplx> out(n);
  for (int i = 0; i < n; ++i) {
    cplx acc = 0.0;
    // sample i collects symbol k at offset i - 2k
    const int k_lo = i - half > 0 ? (i - half + 1) / 2 : 0;
    const int k_hi = std::min(static_cast<int>(sym.size()) - 1, (i + half) / 2);
    for (int k = k_lo; k <= k_hi; ++k) {
      const int d = i - 2 * k;
      if (d < -half || d > half) continue;
      acc += sym[k] * taps[d + half];
    }
    out[i] = acc;
  }
  return out;
}

TwoPol shape_pulses(const TwoPol &symbols, const std::vector<double> &taps) {
  return {upsample_shape(symbols.x, taps), upsample_shape(symbols.y, taps)};
}

TwoPol matched_filter(const TwoPol &samples, const std::vector<double> &taps) {
  return {filter_same(samples.x, taps), filter_same(samples.y, taps)};
}

Jones identity_jones() { return {cplx(1.0), cplx(0.0), cplx(0.0), cplx(1.0)}; }

Jones random_unitary(Prng &rng) {
  double v[4];
  double norm = 0.0;
  for (double &x : v) {
    x = rng.normal();
    norm += x * x;
  }
  norm = std::sqrt(norm);
  const cplx a(v[0] / norm, v[1] / norm);
  const cplx b(v[2] / norm, v[3] / norm);
  const cplx phase = std::polar(1.0, 2.0 * M_PI * rng.uniform());
  return {a * phase, -std::conj(b) * phase, b * phase, std::conj(a) * phase};
}

static Jones adjoint(const Jones &m) { return {std::conj(m[0]), std::conj(m[2]), std::conj(m[1]), std::conj(m[3])}; }

static Jones multiply(const Jones &a, const Jones &b) {
  return {a[0] * b[0] + a[1] * b[2], a[0] * b[1] + a[1] * b[3], a[2] * b[0] + a[3] * b[2],
          a[2] * b[1] + a[3] * b[3]};
}

void apply_dispersion_dgd(TwoPol &s, double cd_ps_nm, double dgd_ps, const Jones &dgd_axes) {
  const size_t n = s.x.size();
  // zero padding keeps the circular wrap off the record
  const size_t pad = 4096;
  const size_t len = next_pow2(n + pad);
  std::vector<cplx> fx(len, 0.0), fy(len, 0.0);
  std::copy(s.x.begin(), s.x.end(), fx.begin());
  std::copy(s.y.begin(), s.y.end(), fy.begin());
  fft(fx, false);
  fft(fy, false);

  const double d_si = cd_ps_nm * 1e-3;  // ps/nm to s/m^2
  const double tau = dgd_ps * 1e-12;
  const Jones axes_inv = adjoint(dgd_axes);
  for (size_t k = 0; k < len; ++k) {
    const double f = (k < len / 2 ? static_cast<double>(k) : static_cast<double>(k) - static_cast<double>(len)) *
                     kSampleRate / static_cast<double>(len);
    const cplx cd = std::polar(1.0, -M_PI * kWavelength * kWavelength * d_si * f * f / kLightSpeed);
    const Jones delay = {std::polar(1.0, -M_PI * f * tau), cplx(0.0), cplx(0.0), std::polar(1.0, M_PI * f * tau)};
    const Jones h = multiply(axes_inv, multiply(delay, dgd_axes));
    const cplx x = fx[k];
    const cplx y = fy[k];
    fx[k] = cd * (h[0] * x + h[1] * y);
    fy[k] = cd * (h[2] * x + h[3] * y);
  }
  fft(fx, true);
  fft(fy, true);
  std::copy(fx.begin(), fx.begin() + static_cast<long>(n), s.x.begin());
  std::copy(fy.begin(), fy.begin() + static_cast<long>(n), s.y.begin());
}

void apply_dispersion_schedule(TwoPol &s, const std::vector<std::pair<size_t, double>> &schedule) {
  const size_t n = s.x.size();
  // longer than the impulse response at the largest dispersion of the range
  const size_t margin = 1024;
  TwoPol out;
  out.x.assign(n, 0.0);
  out.y.assign(n, 0.0);
  for (size_t i = 0; i < schedule.size(); ++i) {
    const size_t begin = i == 0 ? 0 : std::min(schedule[i].first, n);
    const size_t end = i + 1 < schedule.size() ? std::min(schedule[i + 1].first, n) : n;
    if (begin >= end) continue;
    const size_t lo = begin > margin ? begin - margin : 0;
    const size_t hi = std::min(n, end + margin);
    TwoPol part;
    part.x.assign(s.x.begin() + static_cast<long>(lo), s.x.begin() + static_cast<long>(hi));
    part.y.assign(s.y.begin() + static_cast<long>(lo), s.y.begin() + static_cast<long>(hi));
    apply_dispersion_dgd(part, schedule[i].second, 0.0, identity_jones());
    std::copy(part.x.begin() + static_cast<long>(begin - lo), part.x.begin() + static_cast<long>(end - lo),
              out.x.begin() + static_cast<long>(begin));
    std::copy(part.y.begin() + static_cast<long>(begin - lo), part.y.begin() + static_cast<long>(end - lo),
              out.y.begin() + static_cast<long>(begin));
  }
  s = out;
}

namespace {

constexpr int kResampleHalf = 32;
constexpr double kKaiserBeta = 9.0;
constexpr int kWindowSteps = 4096;

double bessel_i0(double x) {
  double sum = 1.0, term = 1.0;
  for (int k = 1; k < 60; ++k) {
    term *= (x / (2.0 * k)) * (x / (2.0 * k));
    sum += term;
    if (term < 1e-18 * sum) break;
  }
  return sum;
}

const std::vector<double> &kaiser_table() {
  static const std::vector<double> table = [] {
    std::vector<double> t(kWindowSteps + 2);
    const double denom = bessel_i0(kKaiserBeta);
    for (int i = 0; i <= kWindowSteps + 1; ++i) {
      const double r = std::min(1.0, static_cast<double>(i) / kWindowSteps);
      t[i] = bessel_i0(kKaiserBeta * std::sqrt(std::max(0.0, 1.0 - r * r))) / denom;
    }
    return t;
  }();
  return table;
}

double kaiser(double x) {
  const double r = std::fabs(x) / kResampleHalf * kWindowSteps;
  if (r >= kWindowSteps) return 0.0;
  const int i = static_cast<int>(r);
  const double frac = r - i;
  const auto &t = kaiser_table();
  return t[i] + (t[i + 1] - t[i]) * frac;
}

}  // namespace

std::vector<cplx> resample(const std::vector<cplx> &in, double step, double first, size_t count) {
  std::vector<cplx> out(count, 0.0);
  const long n_in = static_cast<long>(in.size());
  for (size_t n = 0; n < count; ++n) {
    const double u = first + step * static_cast<double>(n);
    const long base = static_cast<long>(std::floor(u));
    const double frac = u - static_cast<double>(base);
    const double s = std::sin(M_PI * frac);
    cplx acc = 0.0;
    for (long k = base - kResampleHalf + 1; k <= base + kResampleHalf; ++k) {
      if (k < 0 || k >= n_in) continue;
      const double d = u - static_cast<double>(k);
      double sinc;
      if (std::fabs(d) < 1e-12) {
        sinc = 1.0;
      } else {
        // sin(pi*(frac - m)) = (-1)^m sin(pi*frac) with m = k - base
        const long m = k - base;
        sinc = ((m & 1) ? -s : s) / (M_PI * d);
      }
      acc += in[k] * (sinc * kaiser(d));
    }
    out[n] = acc;
  }
  return out;
}

Jones rotation_jones(double angle, double phase) {
  const double c = std::cos(angle), sn = std::sin(angle);
  const cplx e = std::polar(1.0, phase);
  return {cplx(c), -sn * std::conj(e), sn * e, cplx(c)};
}

void apply_phase_steps(TwoPol &symbols, const std::vector<PhaseStep> &steps) {
  static const cplx turns[4] = {cplx(1.0, 0.0), cplx(0.0, 1.0), cplx(-1.0, 0.0), cplx(0.0, -1.0)};
  for (const auto &step : steps) {
    const cplx rot = turns[step.quarters & 3];
    const size_t end = step.length ? std::min(symbols.x.size(), step.first + step.length) : symbols.x.size();
    for (size_t i = step.first; i < end; ++i) {
      if (step.pols & 1) symbols.x[i] *= rot;
      if (step.pols & 2) symbols.y[i] *= rot;
    }
  }
}

void apply_y_phase(TwoPol &symbols, size_t first, double rate, double peak) {
  for (size_t i = first; i < symbols.y.size(); ++i) {
    double phase = rate * static_cast<double>(i - first);
    if (peak > 0.0) {
      phase = std::fmod(phase, 2.0 * peak);
      if (phase > peak) phase = 2.0 * peak - phase;
    }
    symbols.y[i] *= std::polar(1.0, phase);
  }
}

void apply_sop(TwoPol &s, double rad_s, const Jones &start) {
  const double step = rad_s / kSampleRate;
  for (size_t n = 0; n < s.x.size(); ++n) {
    const double theta = step * static_cast<double>(n);
    const double c = std::cos(theta), sn = std::sin(theta);
    const cplx x = start[0] * s.x[n] + start[1] * s.y[n];
    const cplx y = start[2] * s.x[n] + start[3] * s.y[n];
    s.x[n] = c * x - sn * y;
    s.y[n] = sn * x + c * y;
  }
}

void apply_carrier(TwoPol &s, double freq_hz, double linewidth_hz, Prng &rng) {
  const double sigma = std::sqrt(2.0 * M_PI * linewidth_hz / kSampleRate);
  const double step = 2.0 * M_PI * freq_hz / kSampleRate;
  double phase_noise = 0.0;
  for (size_t n = 0; n < s.x.size(); ++n) {
    const double phase = std::fmod(step * static_cast<double>(n), 2.0 * M_PI) + phase_noise;
    const cplx rot = std::polar(1.0, phase);
    s.x[n] *= rot;
    s.y[n] *= rot;
    if (linewidth_hz > 0.0) phase_noise += sigma * rng.normal();
  }
}

void add_awgn(TwoPol &s, double esn0_db, Prng &rng) {
  // unit-energy pulse taps and unit-energy symbols: es/n0 = 1 / complex noise variance per sample
  const double sigma = std::sqrt(0.5 * std::pow(10.0, -esn0_db / 10.0));
  for (size_t n = 0; n < s.x.size(); ++n) {
    s.x[n] += cplx(sigma * rng.normal(), sigma * rng.normal());
    s.y[n] += cplx(sigma * rng.normal(), sigma * rng.normal());
  }
}

void add_awgn_schedule(TwoPol &s, double esn0_db, const std::vector<std::pair<size_t, double>> &schedule, Prng &rng) {
  size_t next = 0;
  double sigma = std::sqrt(0.5 * std::pow(10.0, -esn0_db / 10.0));
  for (size_t n = 0; n < s.x.size(); ++n) {
    while (next < schedule.size() && schedule[next].first <= n) {
      sigma = std::sqrt(0.5 * std::pow(10.0, -schedule[next].second / 10.0));
      ++next;
    }
    s.x[n] += cplx(sigma * rng.normal(), sigma * rng.normal());
    s.y[n] += cplx(sigma * rng.normal(), sigma * rng.normal());
  }
}

void apply_link(TwoPol &s, bool swap, bool conj, int quadrant) {
  static const cplx turns[4] = {cplx(1.0, 0.0), cplx(0.0, 1.0), cplx(-1.0, 0.0), cplx(0.0, -1.0)};
  const cplx rot = turns[quadrant & 3];
  if (swap) std::swap(s.x, s.y);
  for (auto *pol : {&s.x, &s.y})
    for (auto &v : *pol) v = (conj ? std::conj(v) : v) * rot;
}

double lane_rms(const TwoPol &s) {
  double sum = 0.0;
  for (size_t n = 0; n < s.x.size(); ++n) sum += std::norm(s.x[n]) + std::norm(s.y[n]);
  return std::sqrt(sum / (4.0 * static_cast<double>(s.x.size())));
}

uint64_t quantize(const TwoPol &s, double gain, std::array<std::vector<int8_t>, 4> &lanes) {
  uint64_t clipped = 0;
  const size_t n = s.x.size();
  for (auto &lane : lanes) lane.resize(n);
  auto code = [&](double v) -> int8_t {
    double r = std::nearbyint(v * gain);
    if (r > 127.0) {
      r = 127.0;
      ++clipped;
    } else if (r < -128.0) {
      r = -128.0;
      ++clipped;
    }
    return static_cast<int8_t>(r);
  };
  for (size_t i = 0; i < n; ++i) {
    lanes[0][i] = code(s.x[i].real());
    lanes[1][i] = code(s.x[i].imag());
    lanes[2][i] = code(s.y[i].real());
    lanes[3][i] = code(s.y[i].imag());
  }
  return clipped;
}

ChannelOutput Channel::run(size_t num_symbols) {
  ChannelOutput out;
  Prng data_rng(cfg_.seed * 0x100000001b3ull + 11);
  Prng noise_rng(cfg_.seed * 0x100000001b3ull + 23);
  Prng phase_rng(cfg_.seed * 0x100000001b3ull + 37);
  Prng axes_rng(cfg_.seed * 0x100000001b3ull + 41);

  // transmitted symbols, with margin for the sampling offset
  const double drift = cfg_.sampling_on ? cfg_.ppm * 1e-6 : 0.0;
  const size_t margin = static_cast<size_t>(std::ceil(std::fabs(drift) * num_symbols)) + 2 * cfg_.rrc_span + 64;
  const size_t tx_len = num_symbols + margin;
  out.start_position = cfg_.start_position;
  out.tx_symbols.x.resize(tx_len);
  out.tx_symbols.y.resize(tx_len);
  uint16_t number = cfg_.first_frame;
  int pos = cfg_.start_position;
  Frame current = build_frame(number, frame_modulation(cfg_, number), data_rng);
  out.frames.push_back(current);
  for (size_t i = 0; i < tx_len; ++i) {
    if (pos == kFrameLen) {
      pos = 0;
      ++number;
      current = build_frame(number, frame_modulation(cfg_, number), data_rng);
      out.frames.push_back(current);
    }
    out.tx_symbols.x[i] = current.symbols[0][pos];
    out.tx_symbols.y[i] = current.symbols[1][pos];
    ++pos;
  }

  // one source on both inputs, then the phase steps, on the symbols sent but not on the record
  TwoPol sent = out.tx_symbols;
  for (size_t i = cfg_.shared_from; i < std::min(cfg_.shared_until, tx_len); ++i) sent.y[i] = sent.x[i];
  apply_phase_steps(sent, cfg_.phase_steps);
  if (cfg_.y_phase_on) apply_y_phase(sent, cfg_.y_phase_from, cfg_.y_phase_rate, cfg_.y_phase_peak);

  const auto taps = rrc_taps(cfg_.rolloff, cfg_.rrc_span);
  TwoPol sig = shape_pulses(sent, taps);
  if (cfg_.link_swap || cfg_.link_conj || (cfg_.link_quadrant & 3))
    apply_link(sig, cfg_.link_swap, cfg_.link_conj, cfg_.link_quadrant);

  Jones dgd_axes = random_unitary(axes_rng);
  Jones start = cfg_.unitary_on ? random_unitary(axes_rng) : identity_jones();
  if (cfg_.jones_on) start = rotation_jones(cfg_.jones_angle, cfg_.jones_phase);
  if (cfg_.pol_phase_on) {
    const Jones diagonal = {std::polar(1.0, cfg_.carrier_phase + 0.5 * cfg_.pol_phase), cplx(0.0), cplx(0.0),
                            std::polar(1.0, cfg_.carrier_phase - 0.5 * cfg_.pol_phase)};
    start = multiply(diagonal, start);
  }
  out.unitary = start;
  const bool scheduled = cfg_.cd_on && !cfg_.cd_schedule.empty();
  if (scheduled) {
    // the schedule counts adc samples, the dispersion acts on transmitter samples
    std::vector<std::pair<size_t, double>> tx_schedule;
    for (const auto &entry : cfg_.cd_schedule)
      tx_schedule.emplace_back(static_cast<size_t>(std::llround(static_cast<double>(entry.first) * (1.0 + drift))),
                               entry.second);
    apply_dispersion_schedule(sig, tx_schedule);
  }
  if ((cfg_.cd_on && !scheduled) || cfg_.dgd_on)
    apply_dispersion_dgd(sig, cfg_.cd_on && !scheduled ? cfg_.cd_ps_nm : 0.0, cfg_.dgd_on ? cfg_.dgd_ps : 0.0,
                         dgd_axes);

  // adc sample n sits at transmitter sample n * (1 + ppm)
  const size_t n_out = 2 * num_symbols;
  if (cfg_.sampling_on) {
    const double step = 1.0 + drift;
    sig.x = resample(sig.x, step, 0.0, n_out);
    sig.y = resample(sig.y, step, 0.0, n_out);
  } else {
    sig.x.resize(n_out);
    sig.y.resize(n_out);
  }

  if (cfg_.sop_on || cfg_.unitary_on || cfg_.jones_on || cfg_.pol_phase_on) apply_sop(sig, cfg_.sop_on ? cfg_.sop_rad_s : 0.0, start);
  if (cfg_.sop_jump_symbol) {
    const double c = std::cos(cfg_.sop_jump_rad), sn = std::sin(cfg_.sop_jump_rad);
    for (size_t n = 2 * cfg_.sop_jump_symbol; n < n_out; ++n) {
      const cplx x = sig.x[n], y = sig.y[n];
      sig.x[n] = c * x - sn * y;
      sig.y[n] = sn * x + c * y;
    }
  }
  if (cfg_.freq_on || cfg_.phase_noise_on)
    apply_carrier(sig, cfg_.freq_on ? cfg_.freq_hz : 0.0, cfg_.phase_noise_on ? cfg_.linewidth_hz : 0.0, phase_rng);

  // gain from the clean signal power plus the known noise power
  const size_t n_gain = cfg_.gain_symbols ? std::min(n_out, 2 * cfg_.gain_symbols) : n_out;
  double power = 0.0;
  for (size_t n = 0; n < n_gain; ++n) power += std::norm(sig.x[n]) + std::norm(sig.y[n]);
  power /= 4.0 * static_cast<double>(n_gain);
  if (cfg_.awgn_on) {
    power += 0.5 * std::pow(10.0, -cfg_.esn0_db / 10.0);
    if (cfg_.esn0_schedule.empty()) {
      add_awgn(sig, cfg_.esn0_db, noise_rng);
    } else {
      add_awgn_schedule(sig, cfg_.esn0_db, cfg_.esn0_schedule, noise_rng);
    }
  }
  out.gain = cfg_.rms_codes / std::sqrt(power);
  out.clipped = quantize(sig, out.gain, out.lanes);
  return out;
}

ChannelOutput Channel::run_extended(size_t base_symbols, size_t num_symbols) {
  if (num_symbols <= base_symbols) return run(num_symbols);
  const ChannelOutput base = run(base_symbols);
  ChannelConfig longer = cfg_;
  longer.gain_symbols = base_symbols;
  ChannelOutput out = Channel(longer).run(num_symbols);
  for (int lane = 0; lane < 4; ++lane) std::copy(base.lanes[lane].begin(), base.lanes[lane].end(), out.lanes[lane].begin());
  out.gain = base.gain;
  return out;
}

bool write_record(const std::string &prefix, const ChannelConfig &cfg, const ChannelOutput &out) {
  FILE *f = std::fopen((prefix + ".adc").c_str(), "wb");
  if (!f) return false;
  for (size_t i = 0; i < out.lanes[0].size(); ++i)
    for (int lane = 0; lane < 4; ++lane) std::fputc(static_cast<uint8_t>(out.lanes[lane][i]), f);
  std::fclose(f);

  f = std::fopen((prefix + ".frames").c_str(), "wb");
  if (!f) return false;
  for (const auto &fr : out.frames) {
    const uint8_t head[4] = {static_cast<uint8_t>(fr.number & 0xff), static_cast<uint8_t>(fr.number >> 8),
                             static_cast<uint8_t>(fr.mod), 0};
    std::fwrite(head, 1, 4, f);
    for (int pol = 0; pol < 2; ++pol) {
      std::string bits(static_cast<size_t>(kDataLen) * 4, '\0');
      for (size_t i = 0; i < fr.data_bits[pol].size(); ++i) bits[i] = static_cast<char>(fr.data_bits[pol][i]);
      std::fwrite(bits.data(), 1, bits.size(), f);
    }
  }
  std::fclose(f);

  f = std::fopen((prefix + ".txt").c_str(), "w");
  if (!f) return false;
  std::fprintf(f, "samples=%zu\nframes=%zu\nstart_position=%d\nfirst_frame=%u\nmod=%d\nesn0=%g\ncd=%g\n",
               out.lanes[0].size(), out.frames.size(), out.start_position, cfg.first_frame, cfg.mod,
               cfg.awgn_on ? cfg.esn0_db : 100.0, cfg.cd_on ? cfg.cd_ps_nm : 0.0);
  std::fprintf(f, "gain=%.9g\nclipped=%llu\n", out.gain, static_cast<unsigned long long>(out.clipped));
  std::fclose(f);
  return true;
}

const Frame *Channel::find_frame(const ChannelOutput &out, uint16_t number) const {
  for (const auto &f : out.frames)
    if (f.number == number) return &f;
  return nullptr;
}

}  // namespace sbr
