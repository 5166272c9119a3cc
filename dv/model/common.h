#pragma once
#include <array>
#include <cstddef>
#include <cstdint>
#include <vector>

namespace sbr_model {

using i64 = int64_t;
using std::size_t;

inline i64 asr(i64 v, int s) { return s >= 0 ? (v >> s) : (v * (i64(1) << -s)); }
inline i64 clamp(i64 v, i64 lo, i64 hi) { return v < lo ? lo : (v > hi ? hi : v); }
inline i64 sat_sym(i64 v, int w) {
  i64 m = (i64(1) << (w - 1)) - 1;
  return clamp(v, -m, m);
}
inline i64 rnd(i64 v, int sh) { return sh > 0 ? ((v + (i64(1) << (sh - 1))) >> sh) : v; }
inline i64 sext(i64 v, int bits) {
  i64 m = i64(1) << bits;
  v &= m - 1;
  return (v & (m >> 1)) ? v - m : v;
}

struct Cplx {
  i64 re = 0;
  i64 im = 0;
};

// shared complex multiply: round half up, symmetric saturation
Cplx cmul(Cplx a, Cplx b, int shift, int out_width);

// shared sine table: 12-bit cos and sin of (phase[15:6] + 0.5) * 2pi / 1024
struct SinCos {
  int c;
  int s;
};
SinCos sincos16(uint32_t phase);
int quarter_sine(int i);

// frame format
constexpr int kFrameLen = 4096;
constexpr int kTrainLen = 64;
constexpr int kPilotCount = 126;
constexpr int kDataLen = 3906;
uint8_t crc8(uint16_t f);
uint32_t frame_codeword(uint16_t f);  // bit k is c[k]
// bit pairs (b0, b1) of the known sequences
const std::vector<std::array<int, 2>> &training_bits(int pol);
const std::vector<std::array<int, 2>> &pilot_bits(int pol);
std::vector<int> lfsr_outputs(uint16_t seed, int count);

// fs_align_skew code -8, outside the skew range of both variants: the two equalizer outputs
// carry one source, and the y filters are rebuilt instead of shifted
constexpr int kAlignOneSource = 8;

// lane-wise streams
struct SampleWord {
  bool valid = false;
  std::array<std::vector<int>, 4> lane;  // xi, xq, yi, yq
};

struct SymBeat {
  bool valid = false;
  uint32_t index = 0;
  std::vector<int> xi, xq, yi, yq;
  void resize(int w) {
    xi.assign(w, 0);
    xq.assign(w, 0);
    yi.assign(w, 0);
    yq.assign(w, 0);
  }
};

struct TrBeat {
  bool valid = false;
  uint32_t index = 0;
  std::array<std::vector<int>, 4> lane;  // 2W samples per lane
};

// tap set: taps[t][f] for filters xx, xy, yx, yy
using TapSet = std::vector<std::array<Cplx, 4>>;

// tap sets and the sample window, shared by the equalizer and the adaptation
TapSet spike_taps(int ntaps);
// centre tap of the spike: 256, or 511 on the finer grid of 31 taps, where 512 is out of range
int spike_tap(int ntaps);
bool tap_active(int t, int ntaps, int active_count);
std::vector<uint32_t> pack_taps(const TapSet &taps);  // eqa_taps bit vector, 32-bit words

class SampleWindow {
 public:
  void init(int ntaps, int w) {
    ntaps_ = ntaps;
    w_ = w;
    for (auto &h : hist_) h.assign(ntaps - 2, 0);
  }
  void clear() {
    for (auto &h : hist_) h.assign(ntaps_ - 2, 0);
  }
  // window of history plus the beat; returns element arrays per lane
  std::array<std::vector<int>, 4> take(const TrBeat &beat);

 private:
  int ntaps_ = 15, w_ = 9;
  std::array<std::vector<int>, 4> hist_;
};

struct LlrBeat {
  bool valid = false;
  bool last = false;
  int tuser = 0;
  std::vector<uint64_t> slot;  // 48 bits each
};

struct Grid {
  bool valid = false;
  bool load = false;
  uint32_t start = 0;
  uint16_t frame = 0;
  bool swap = false;
  bool conj = false;
  int quad_x = 0;
  int quad_y = 0;
};

struct CommitBus {
  bool valid = false;
  bool now = false;
  uint16_t frame = 0;
  int mod = 0;
  int ntaps = 0;
  int mu = 6;
  int mu_track = 10;
};

inline int ceil_log2(int v) {
  int l = 0;
  while ((1 << l) < v) l++;
  return l;
}

}  // namespace sbr_model
