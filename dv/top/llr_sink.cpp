#include "llr_sink.h"

#include <cstdio>

namespace sbr {

void LlrSink::fail(uint64_t cycle, const std::string &what) {
  if (!error_.empty()) return;
  char buf[64];
  std::snprintf(buf, sizeof buf, " at cycle %llu", static_cast<unsigned long long>(cycle));
  error_ = what + buf;
}

int LlrSink::field(const uint32_t *tdata, int lsb) const {
  uint32_t v = tdata[lsb / 32] >> (lsb % 32);
  if (lsb % 32 > 26) v |= tdata[lsb / 32 + 1] << (32 - lsb % 32);
  v &= 0x3f;
  return (v & 0x20) ? static_cast<int>(v) - 64 : static_cast<int>(v);
}

void LlrSink::beat(const uint32_t *tdata, bool tlast, uint32_t tuser, uint64_t cycle) {
  ++beats_;
  const bool sof = tuser & 1;
  const int mod = (tuser >> 1) & 1;
  const int count = static_cast<int>((tuser >> 2) & 0xff);

  if (count < 1 || count > p_) fail(cycle, "filled slot count " + std::to_string(count) + " out of 1..P");
  if (sof && in_frame_) fail(cycle, "frame start inside a frame after " + std::to_string(symbols_) + " symbols");
  if (!sof && !in_frame_) fail(cycle, "beat outside a frame");
  if (sof) {
    if (frames_ == 0 && !in_frame_) first_sof_cycle_ = cycle;
    in_frame_ = true;
    symbols_ = 0;
    current_ = RxFrame();
    current_.mod = mod;
    current_.first_cycle = cycle;
    current_.start_lane = start_lane_;
    start_lane_ = -1;
  } else if (in_frame_ && mod != current_.mod) {
    fail(cycle, "modulation changes inside a frame");
  }

  const int remaining = kDataLen - symbols_;
  const int expect = remaining < p_ ? remaining : p_;
  if (in_frame_ && count != expect)
    fail(cycle, "slot count " + std::to_string(count) + ", expected " + std::to_string(expect));

  const int bps = current_.mod ? 4 : 2;
  for (int slot = 0; slot < p_; ++slot) {
    for (int pol = 0; pol < 2; ++pol) {
      for (int k = 0; k < 4; ++k) {
        const int v = field(tdata, 48 * slot + 24 * pol + 6 * k);
        const bool used = slot < count && k < bps;
        if (!used && v != 0) fail(cycle, "unused LLR field not zero (slot " + std::to_string(slot) + ")");
        if (used && v == 0) fail(cycle, "used LLR is zero (slot " + std::to_string(slot) + ")");
        if (used && in_frame_) current_.llr[pol].push_back(static_cast<int8_t>(v));
      }
    }
  }
  if (in_frame_) symbols_ += count;

  const bool complete = in_frame_ && symbols_ >= kDataLen;
  if (tlast != complete) fail(cycle, tlast ? "TLAST before the end of the frame" : "TLAST missing at frame end");
  if (complete || tlast) {
    current_.last_cycle = cycle;
    if (in_frame_ && symbols_ == kDataLen) {
      ++frames_;
      if (on_frame) on_frame(current_);
    }
    in_frame_ = false;
  }
  last_beat_cycle_ = cycle;
}

// a frame starts 4096 symbols after the previous one, far more than the pipeline to the port, so
// the last frame start seen belongs to the next frame on the port
void LlrSink::symbol_beat(uint32_t index, bool grid_valid, uint32_t grid_start) {
  if (!grid_valid) return;
  const uint32_t lane = (grid_start - index) % kFrameLen;
  if (lane <= static_cast<uint32_t>(p_)) start_lane_ = static_cast<int>(lane);
}

void LlrSink::idle(uint64_t cycle, bool outputs_zero) {
  if (!outputs_zero) fail(cycle, "TDATA, TUSER or TLAST not zero without TVALID");
  // a frame in progress never pauses for longer than two frames of input
  if (in_frame_ && cycle - last_beat_cycle_ > static_cast<uint64_t>(2 * kFrameLen / p_ + 64))
    fail(cycle, "frame stalls in mid-frame");
}

}  // namespace sbr
