#pragma once
#include <array>
#include <complex>
#include <cstdint>
#include <vector>

#include "prng.h"

namespace sbr {

constexpr int kFrameLen = 4096;
constexpr int kTrainLen = 64;
constexpr int kPilotSpacing = 32;
constexpr int kPilotCount = 126;
constexpr int kDataLen = 3906;
constexpr int kFrameNumberPilots = 24;

enum Modulation { kQpsk = 0, kQam16 = 1 };

inline int bits_per_symbol(Modulation mod) { return mod == kQpsk ? 2 : 4; }

enum SymbolKind { kTraining = 0, kPilot = 1, kData = 2 };

SymbolKind symbol_kind(int position);
int pilot_number(int position);  // -1 when not a pilot
int data_number(int position);   // -1 when not data

// 15-bit lfsr x^15 + x^14 + 1, outputs one bit per step
std::vector<int> lfsr_bits(uint16_t seed, int count);
uint8_t frame_crc8(uint16_t frame);
std::array<int, 24> frame_codeword(uint16_t frame);

std::complex<double> map_qpsk(int b0, int b1);
std::complex<double> map_qam16(int b0, int b1, int b2, int b3);
// known symbols sit on the outer corners in 16QAM frames
std::complex<double> map_known(int b0, int b1, Modulation mod);

struct KnownSequences {
  std::array<std::complex<double>, kTrainLen> training[2];
  std::array<int, 2 * kTrainLen> training_bits[2];
  std::array<int, 2 * kPilotCount> pilot_bits[2];
  static const KnownSequences &get();
};

// one frame on both polarizations
struct Frame {
  uint16_t number = 0;
  Modulation mod = kQpsk;
  std::vector<std::complex<double>> symbols[2];  // 4096 each, unit average energy
  std::vector<uint8_t> data_bits[2];             // kDataLen * bits_per_symbol, b0 first
};

Frame build_frame(uint16_t number, Modulation mod, Prng &data_rng);

// pilot value at pilot number k of polarization pol, including the frame-number sign
std::complex<double> pilot_symbol(int pol, int k, uint16_t frame, Modulation mod);

}  // namespace sbr
