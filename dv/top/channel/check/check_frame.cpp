#include <cmath>

#include "../channel.h"
#include "check.h"

using namespace sbr;

int main() {
  Checker c("channel_frame");

  // check code examples of the frame format
  c.expect(frame_crc8(0x0001) == 0x07, "crc of 0x0001");
  c.expect(frame_crc8(0x1234) == 0xf1, "crc of 0x1234");
  const auto word = frame_codeword(0x0001);
  c.expect(word[0] == 0 && word[15] == 1, "codeword frame bits msb first");
  c.expect(word[21] == 1 && word[22] == 1 && word[23] == 1 && word[20] == 0 && word[16] == 0, "codeword crc bits");

  // positions
  int training = 0, pilots = 0, data = 0, last_data = -1;
  bool data_in_order = true;
  for (int pos = 0; pos < kFrameLen; ++pos) {
    switch (symbol_kind(pos)) {
      case kTraining:
        ++training;
        break;
      case kPilot:
        c.expect(pilot_number(pos) == pilots, "pilot numbering");
        ++pilots;
        break;
      default:
        data_in_order &= data_number(pos) == last_data + 1;
        last_data = data_number(pos);
        ++data;
    }
  }
  c.expect(training == 64 && pilots == 126 && data == 3906, "position counts");
  c.expect(data_in_order, "data numbering");

  // lfsr is maximal length
  const auto bits = lfsr_bits(0x0001, 2 * 32767);
  bool periodic = true;
  for (int i = 0; i < 32767; ++i) periodic &= bits[i] == bits[i + 32767];
  int ones = 0;
  for (int i = 0; i < 32767; ++i) ones += bits[i];
  c.expect(periodic && ones == 16384, "lfsr period 32767");
  const auto train = lfsr_bits(0x6b35, 4);
  uint16_t s = 0x6b35;
  for (int i = 0; i < 4; ++i) {
    const int b = ((s >> 14) ^ (s >> 13)) & 1;
    s = static_cast<uint16_t>(((s << 1) | b) & 0x7fff);
    c.expect(train[i] == b, "lfsr step rule");
  }

  // symbol maps and energies
  Prng rng(5);
  for (Modulation mod : {kQpsk, kQam16}) {
    const Frame f = build_frame(0x1234, mod, rng);
    double energy = 0.0;
    for (int pos = 0; pos < kFrameLen; ++pos)
      if (symbol_kind(pos) == kData) energy += std::norm(f.symbols[0][pos]) + std::norm(f.symbols[1][pos]);
    c.near(energy / (2.0 * kDataLen), 1.0, 0.06, "data energy");
    const double known = mod == kQpsk ? 1.0 / std::sqrt(2.0) : 3.0 / std::sqrt(10.0);
    bool corners = true;
    for (int pos = 0; pos < kFrameLen; ++pos)
      if (symbol_kind(pos) != kData)
        for (int pol = 0; pol < 2; ++pol)
          corners &= std::fabs(std::fabs(f.symbols[pol][pos].real()) - known) < 1e-12 &&
                     std::fabs(std::fabs(f.symbols[pol][pos].imag()) - known) < 1e-12;
    c.expect(corners, "known symbols on the corners");

    // frame number signs on pilots 0..23
    const auto cw = frame_codeword(0x1234);
    const auto &seq = KnownSequences::get();
    for (int k = 0; k < 30; ++k) {
      auto plain = map_known(seq.pilot_bits[1][2 * k], seq.pilot_bits[1][2 * k + 1], mod);
      const int sign = (k < 24 && cw[k]) ? -1 : 1;
      c.expect(std::abs(f.symbols[1][64 + 32 * k] - static_cast<double>(sign) * plain) < 1e-12, "pilot sign");
    }

    // data map matches the bits
    bool mapped = true;
    for (int pos = 0; pos < kFrameLen; ++pos) {
      const int d = data_number(pos);
      if (d < 0) continue;
      const uint8_t *b = &f.data_bits[0][static_cast<size_t>(d) * bits_per_symbol(mod)];
      const auto expect = mod == kQpsk ? map_qpsk(b[0], b[1]) : map_qam16(b[0], b[1], b[2], b[3]);
      mapped &= std::abs(expect - f.symbols[0][pos]) < 1e-12;
    }
    c.expect(mapped, "data map");
  }

  // frame numbers advance, modulation switches at the programmed frame
  ChannelConfig cfg;
  cfg.first_frame = 0xfffe;
  cfg.start_position = 4000;
  cfg.switch_enable = true;
  cfg.switch_frame = 0x0001;
  Channel ch(cfg);
  const auto out = ch.run(3 * kFrameLen);
  c.expect(out.frames.size() >= 4, "frames touched");
  for (size_t i = 0; i < out.frames.size(); ++i) {
    const uint16_t n = static_cast<uint16_t>(0xfffe + i);
    c.expect(out.frames[i].number == n, "frame number sequence");
    c.expect(out.frames[i].mod == (i >= 3 ? kQam16 : kQpsk), "modulation switch frame");
  }
  c.expect(std::abs(out.tx_symbols.x[96] - out.frames[1].symbols[0][0]) < 1e-12, "stream start position");
  return c.finish();
}
