#include "eq.h"

namespace sbr_model {

int eq_latency(int ntaps) { return 10 + ceil_log2(2 * ntaps); }

int eq_out_shift(int ntaps) { return ntaps > 15 ? 7 : 6; }

Eq::Eq(int p, int ntaps) : p_(p), w_(p + 1), ntaps_(ntaps) {
  lat_ = eq_latency(ntaps);
  reset();
}

void Eq::reset() {
  cyc_ = 0;
  win_.init(ntaps_, w_);
  taps_ = spike_taps(ntaps_);
  new_set_ = false;
  counter_ = 0;
  active_ = ntaps_;
  pend_ = false;
  held_ = false;
  outq_.clear();
  ackq_.clear();
  out.valid = false;
  out.index = 0;
  out.resize(w_);
  tapset = 0;
  cmt_ack = false;
}

void Eq::present() {
  auto it = outq_.find(cyc_);
  if (it != outq_.end()) {
    out = it->second.beat;
    tapset = it->second.tapset;
    outq_.erase(it);
  } else {
    out.valid = false;
    out.index = 0;
    out.resize(w_);
  }
  cmt_ack = ackq_.count(cyc_) > 0;
  ackq_.erase(cyc_);
}

void Eq::clock(const EqIn &in) {
  const i64 t = cyc_;
  if (in.taps_load) {
    taps_ = *in.taps;
    new_set_ = true;
  }
  if (in.cmt->now) {
    active_ = in.cmt->ntaps;
    pend_ = false;
  }
  if (in.cmt->valid) {
    pend_ = true;
    pend_frame_ = in.cmt->frame;
    pend_ntaps_ = in.cmt->ntaps;
  }

  if (held_) {
    const TrBeat &b = held_beat_;
    if (held_grid_.valid && pend_) {
      uint32_t off = b.index - held_grid_.start;
      uint16_t fr = static_cast<uint16_t>(held_grid_.frame + ((off >> 12) & 0xffff));
      if (static_cast<uint16_t>(fr - pend_frame_) < 0x8000) {
        active_ = pend_ntaps_;
        pend_ = false;
        ackq_[t - 1 + 3] = true;
      }
    }
    if (new_set_) {
      counter_ = (counter_ + 1) & 255;
      new_set_ = false;
    }
    std::array<std::vector<int>, 4> win = win_.take(b);
    Out o;
    o.tapset = counter_;
    o.beat.valid = true;
    o.beat.index = b.index;
    o.beat.resize(w_);
    const int shift = eq_out_shift(ntaps_);
    const i64 round = i64(1) << (shift - 1);
    for (int m = 0; m < w_; m++) {
      i64 sxr = 0, sxi = 0, syr = 0, syi = 0;
      for (int tp = 0; tp < ntaps_; tp++) {
        if (!tap_active(tp, ntaps_, active_)) continue;
        int k = 2 * m + ntaps_ - 1 - tp;
        i64 xr = win[0][k], xi = win[1][k], yr = win[2][k], yi = win[3][k];
        const auto &h = taps_[tp];
        sxr += h[0].re * xr - h[0].im * xi + h[1].re * yr - h[1].im * yi;
        sxi += h[0].re * xi + h[0].im * xr + h[1].re * yi + h[1].im * yr;
        syr += h[2].re * xr - h[2].im * xi + h[3].re * yr - h[3].im * yi;
        syi += h[2].re * xi + h[2].im * xr + h[3].re * yi + h[3].im * yr;
      }
      o.beat.xi[m] = static_cast<int>(sat_sym((sxr + round) >> shift, 12));
      o.beat.xq[m] = static_cast<int>(sat_sym((sxi + round) >> shift, 12));
      o.beat.yi[m] = static_cast<int>(sat_sym((syr + round) >> shift, 12));
      o.beat.yq[m] = static_cast<int>(sat_sym((syi + round) >> shift, 12));
    }
    outq_[t - 1 + lat_] = o;
    held_ = false;
  }

  if (in.tr->valid) {
    held_ = true;
    held_beat_ = *in.tr;
    held_grid_ = *in.grid;
  }
  cyc_++;
}

}  // namespace sbr_model
