#include "frame.h"

#include <cmath>

namespace sbr {

SymbolKind symbol_kind(int position) {
  if (position < kTrainLen) return kTraining;
  if (position % kPilotSpacing == 0) return kPilot;
  return kData;
}

int pilot_number(int position) {
  if (symbol_kind(position) != kPilot) return -1;
  return (position - kTrainLen) / kPilotSpacing;
}

int data_number(int position) {
  if (symbol_kind(position) != kData) return -1;
  const int after_training = position - kTrainLen;
  return after_training - (after_training / kPilotSpacing) - 1;
}

std::vector<int> lfsr_bits(uint16_t seed, int count) {
  std::vector<int> out(count);
  uint16_t state = seed & 0x7fff;
  for (int i = 0; i < count; ++i) {
    const int b = ((state >> 14) ^ (state >> 13)) & 1;
    state = static_cast<uint16_t>(((state << 1) | b) & 0x7fff);
    out[i] = b;
  }
  return out;
}

uint8_t frame_crc8(uint16_t frame) {
  uint8_t crc = 0;
  for (int i = 15; i >= 0; --i) {
    const int feedback = ((crc >> 7) ^ (frame >> i)) & 1;
    crc = static_cast<uint8_t>(crc << 1);
    if (feedback) crc ^= 0x07;
  }
  return crc;
}

std::array<int, 24> frame_codeword(uint16_t frame) {
  std::array<int, 24> c{};
  const uint8_t crc = frame_crc8(frame);
  for (int k = 0; k < 16; ++k) c[k] = (frame >> (15 - k)) & 1;
  for (int k = 0; k < 8; ++k) c[16 + k] = (crc >> (7 - k)) & 1;
  return c;
}

std::complex<double> map_qpsk(int b0, int b1) {
  const double a = 1.0 / std::sqrt(2.0);
  return {(1 - 2 * b0) * a, (1 - 2 * b1) * a};
}

std::complex<double> map_qam16(int b0, int b1, int b2, int b3) {
  const double a = 1.0 / std::sqrt(10.0);
  return {(1 - 2 * b0) * (3 - 2 * b2) * a, (1 - 2 * b1) * (3 - 2 * b3) * a};
}

std::complex<double> map_known(int b0, int b1, Modulation mod) {
  if (mod == kQpsk) return map_qpsk(b0, b1);
  return map_qam16(b0, b1, 0, 0);
}

const KnownSequences &KnownSequences::get() {
  static const KnownSequences seq = [] {
    KnownSequences s;
    const uint16_t train_seed[2] = {0x6b35, 0x1d2c};
    const uint16_t pilot_seed[2] = {0x1234, 0x4321};
    for (int pol = 0; pol < 2; ++pol) {
      const auto t = lfsr_bits(train_seed[pol], 2 * kTrainLen);
      for (int i = 0; i < 2 * kTrainLen; ++i) s.training_bits[pol][i] = t[i];
      for (int n = 0; n < kTrainLen; ++n) s.training[pol][n] = map_qpsk(t[2 * n], t[2 * n + 1]);
      const auto p = lfsr_bits(pilot_seed[pol], 2 * kPilotCount);
      for (int i = 0; i < 2 * kPilotCount; ++i) s.pilot_bits[pol][i] = p[i];
    }
    return s;
  }();
  return seq;
}

std::complex<double> pilot_symbol(int pol, int k, uint16_t frame, Modulation mod) {
  const auto &seq = KnownSequences::get();
  std::complex<double> value = map_known(seq.pilot_bits[pol][2 * k], seq.pilot_bits[pol][2 * k + 1], mod);
  if (k < kFrameNumberPilots && frame_codeword(frame)[k]) value = -value;
  return value;
}

Frame build_frame(uint16_t number, Modulation mod, Prng &data_rng) {
  const auto &seq = KnownSequences::get();
  Frame f;
  f.number = number;
  f.mod = mod;
  const int bps = bits_per_symbol(mod);
  for (int pol = 0; pol < 2; ++pol) {
    f.symbols[pol].resize(kFrameLen);
    f.data_bits[pol].resize(static_cast<size_t>(kDataLen) * bps);
  }
  for (int pos = 0; pos < kFrameLen; ++pos) {
    for (int pol = 0; pol < 2; ++pol) {
      std::complex<double> s;
      switch (symbol_kind(pos)) {
        case kTraining:
          s = map_known(seq.training_bits[pol][2 * pos], seq.training_bits[pol][2 * pos + 1], mod);
          break;
        case kPilot:
          s = pilot_symbol(pol, pilot_number(pos), number, mod);
          break;
        default: {
          uint8_t *b = &f.data_bits[pol][static_cast<size_t>(data_number(pos)) * bps];
          for (int i = 0; i < bps; ++i) b[i] = static_cast<uint8_t>(data_rng.bit());
          s = mod == kQpsk ? map_qpsk(b[0], b[1]) : map_qam16(b[0], b[1], b[2], b[3]);
          break;
        }
      }
      f.symbols[pol][pos] = s;
    }
  }
  return f;
}

}  // namespace sbr
