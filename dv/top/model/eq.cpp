#include "eq.h"

#include <algorithm>
#include <cstdlib>

namespace sbr::model {

Equalizer::Equalizer(int p, int ntaps, int load_lead, int latency)
    : p_(p), w_(p + 1), ntaps_(ntaps), hist_len_(ntaps - 2), load_lead_(load_lead), active_ntaps_(ntaps) {
  int levels = 0;
  while ((1 << levels) < 2 * ntaps) ++levels;
  latency_ = latency ? latency : 11 + levels;
  for (auto &h : history_) h.assign(hist_len_, 0);
  taps_.assign(8 * ntaps, 0);
  const int c = (ntaps - 1) / 2;
  taps_[2 * (0 * ntaps + c)] = 256;
  taps_[2 * (3 * ntaps + c)] = 256;
}

void Equalizer::filter(const EqInputs &beat, EqBeat &out) {
  // tap count: immediate, or pending until the first beat in the committed frame
  if (pending_ && beat.grid_valid) {
    const uint32_t offset = beat.tr_index - beat.grid_start;
    const uint16_t frame = static_cast<uint16_t>(beat.grid_frame + ((offset >> 12) & 0xffff));
    if (static_cast<uint16_t>(frame - pending_frame_) < 0x8000) {
      active_ntaps_ = pending_ntaps_;
      pending_ = false;
      out.cmt_ack = true;
    }
  }

  const int c = (ntaps_ - 1) / 2;
  const int half = active_ntaps_ / 2;
  std::array<std::vector<int64_t>, 4> window;
  for (int lane = 0; lane < 4; ++lane) {
    window[lane].assign(history_[lane].begin(), history_[lane].end());
    window[lane].insert(window[lane].end(), beat.tr[lane].begin(), beat.tr[lane].end());
  }
  for (auto &o : out.out) o.assign(w_, 0);
  for (int m = 0; m < w_; ++m) {
    int64_t sx_re = 0, sx_im = 0, sy_re = 0, sy_im = 0;
    for (int t = 0; t < ntaps_; ++t) {
      if (std::abs(t - c) > half) continue;
      const int k = 2 * m + ntaps_ - 1 - t;
      const int64_t xr = window[0][k], xi = window[1][k], yr = window[2][k], yi = window[3][k];
      auto tap = [&](int f, int part) { return static_cast<int64_t>(taps_[2 * (f * ntaps_ + t) + part]); };
      sx_re += tap(0, 0) * xr - tap(0, 1) * xi + tap(1, 0) * yr - tap(1, 1) * yi;
      sx_im += tap(0, 0) * xi + tap(0, 1) * xr + tap(1, 0) * yi + tap(1, 1) * yr;
      sy_re += tap(2, 0) * xr - tap(2, 1) * xi + tap(3, 0) * yr - tap(3, 1) * yi;
      sy_im += tap(2, 0) * xi + tap(2, 1) * xr + tap(3, 0) * yi + tap(3, 1) * yr;
    }
    auto fin = [](int64_t s) { return static_cast<int>(std::min<int64_t>(std::max<int64_t>((s + 32) >> 6, -2047), 2047)); };
    out.out[0][m] = fin(sx_re);
    out.out[1][m] = fin(sx_im);
    out.out[2][m] = fin(sy_re);
    out.out[3][m] = fin(sy_im);
  }
  for (int lane = 0; lane < 4; ++lane)
    history_[lane].assign(window[lane].begin() + 2 * w_, window[lane].begin() + 2 * w_ + hist_len_);
}

EqBeat Equalizer::step(const EqInputs &in) {
  const int64_t t = cycle_;

  if (in.cmt_now || in.cmt_valid) commits_.emplace_back(t, in);
  if (in.taps_load) loads_.emplace_back(t, in.taps);
  if (in.tr_valid) beats_.emplace_back(t, in);

  // a beat presented in cycle b uses every load up to cycle b + load_lead
  while (!beats_.empty() && beats_.front().first + load_lead_ <= t) {
    const int64_t b = beats_.front().first;

    // commit pulses act on the beats presented after them
    while (!commits_.empty() && commits_.front().first < b) {
      const EqInputs &c = commits_.front().second;
      if (c.cmt_now) {
        active_ntaps_ = c.cmt_ntaps;
        pending_ = false;
      }
      if (c.cmt_valid) {
        pending_ = true;
        pending_frame_ = c.cmt_frame;
        pending_ntaps_ = c.cmt_ntaps;
      }
      commits_.pop_front();
    }

    bool newer = false;
    while (!loads_.empty() && loads_.front().first <= b + load_lead_) {
      taps_ = loads_.front().second;
      loads_.pop_front();
      newer = true;
    }
    if (newer) tapset_ = (tapset_ + 1) & 0xff;
    EqBeat beat;
    beat.valid = true;
    beat.index = beats_.front().second.tr_index;
    beat.tapset = tapset_;
    filter(beats_.front().second, beat);
    out_.emplace_back(b + latency_, beat);
    beats_.pop_front();
  }

  EqBeat out;
  while (!out_.empty() && out_.front().first <= t) {
    if (out_.front().first == t) out = out_.front().second;
    out_.pop_front();
  }
  ++cycle_;
  return out;
}

}  // namespace sbr::model
