#include "dmap.h"

#include <cstdlib>

namespace sbr::model {

namespace {

int64_t floor_div(int64_t a, int64_t b) { return a >= 0 ? a / b : -((-a + b - 1) / b); }

}  // namespace

Demapper::Gains Demapper::gains(int nvar) {
  const int64_t n = std::max(nvar, 32);
  int e = 0;
  while ((int64_t{1} << (e + 1)) <= n) ++e;
  const int64_t mq = n << (15 - e);
  const int64_t i = (mq / 512) % 64;
  const int64_t t = (65536 * 2 + (129 + 2 * i)) / (2 * (129 + 2 * i));
  const int64_t c = (int64_t{1} << 25) - mq * t;
  const int64_t r = std::min<int64_t>(65535, (t * c) >> 18);
  Gains g;
  g.gq = std::min<int64_t>((int64_t{1} << 20) - 1, (362 * r) >> (e - 1));
  g.gm = std::min<int64_t>((int64_t{1} << 20) - 1, (162 * r) >> (e - 1));
  g.om = std::min<int64_t>((int64_t{1} << 26) - 1, 162 * g.gm);
  return g;
}

Demapper::Demapper(int p) : p_(p), w_(p + 1) {
  for (int pol = 0; pol < 2; ++pol) latest_[pol] = set_aside_[pol] = frame_gains_[pol] = Gains{7239, 3239, 524718};
}

void Demapper::finish_beat(int64_t ready_cycle) {
  if (building_beat_ < 0) return;
  building_.user |= static_cast<uint32_t>(filled_) << 2;
  ready_.emplace_back(ready_cycle, building_);
  building_beat_ = -1;
}

DmapOutputs Demapper::step(const DmapInputs &in) {
  const int64_t t = cycle_;
  DmapOutputs out;
  out.cmt_ack = ack_next_;
  ack_next_ = false;

  // estimates shown from this cycle
  while (!estimates_.empty() && estimates_.front().first <= t) {
    nvar_[0] = estimates_.front().second[0];
    nvar_[1] = estimates_.front().second[1];
    estimates_.pop_front();
  }
  out.nvar_x = nvar_[0];
  out.nvar_y = nvar_[1];

  if (in.cmt_now) {
    active_mod_ = in.cmt_mod;
    frame_mod_ = in.cmt_mod;
    pending_ = false;
  }
  if (in.cmt_valid) {
    pending_ = true;
    pending_frame_ = in.cmt_frame;
    pending_mod_ = in.cmt_mod;
  }

  if (in.fs.valid && held_) {
    for (int m = 0; m < w_ && held_; ++m) {
      const uint32_t offset = in.fs.index + static_cast<uint32_t>(m) - start_;
      const int pos = static_cast<int>(offset & 0xfff);
      const uint16_t fnum = static_cast<uint16_t>(frame_ + ((offset >> 12) & 0xffff));
      if (pos == 0) {
        if (pending_ && static_cast<uint16_t>(fnum - pending_frame_) < 0x8000) {
          active_mod_ = pending_mod_;
          pending_ = false;
          ack_next_ = true;
        }
        if (in.grid_valid) {
          emitting_ = true;
          frame_mod_ = active_mod_;
          frame_gains_[0] = set_aside_[0];
          frame_gains_[1] = set_aside_[1];
          sum_[0] = sum_[1] = 0;
        } else {
          emitting_ = false;
          held_ = false;
        }
        continue;
      }
      if (!emitting_ || pos < 64 || pos % 32 == 0) continue;
      const int d = pos - 63 - pos / 32;
      const int beat = d / p_, slot = d % p_;
      if (beat != building_beat_) {
        building_ = LlrBeat();
        building_.valid = true;
        building_.llr.assign(8 * p_, 0);
        building_.user = (beat == 0 ? 1u : 0u) | (static_cast<uint32_t>(frame_mod_) << 1);
        building_beat_ = beat;
        filled_ = 0;
      }
      for (int pol = 0; pol < 2; ++pol) {
        const Gains &g = frame_gains_[pol];
        const int64_t comp[2] = {in.fs.lanes[2 * pol][m], in.fs.lanes[2 * pol + 1][m]};
        for (int q = 0; q < 2; ++q) {
          const int64_t v = comp[q];
          int64_t level, u_sign, u_level = 0;
          if (frame_mod_ == 0) {
            level = v >= 0 ? 362 : -362;
            u_sign = v * g.gq;
          } else {
            level = v > 324 ? 486 : (v >= 0 ? 162 : (v >= -324 ? -162 : -486));
            const int64_t z = v * g.gm;
            u_sign = std::llabs(v) <= 324 ? z : (v > 324 ? 2 * z - 2 * g.om : 2 * z + 2 * g.om);
            u_level = std::llabs(z) - 2 * g.om;
          }
          const int64_t err = std::min<int64_t>(std::llabs(v - level), 511);
          sum_[pol] += err * err;
          auto quant = [](int64_t u, bool hard_one) {
            int64_t l = floor_div(u + 32768, 65536);
            l = std::min<int64_t>(std::max<int64_t>(l, -31), 31);
            if (l == 0) l = hard_one ? -1 : 1;
            return static_cast<int>(l);
          };
          building_.llr[8 * slot + 4 * pol + q] = quant(u_sign, v < 0);
          if (frame_mod_ == 1) building_.llr[8 * slot + 4 * pol + 2 + q] = quant(u_level, std::llabs(v) <= 324);
        }
      }
      filled_ = slot + 1;
      if (slot == p_ - 1 || d == 3905) {
        if (d == 3905) building_.last = true;
        finish_beat(t + 9);
      }
      if (d == 3905) {
        std::array<int, 2> nv;
        for (int pol = 0; pol < 2; ++pol)
          nv[pol] = static_cast<int>(std::min<int64_t>(65535, ((sum_[pol] / 4096) * 34362) >> 18));
        estimates_.emplace_back(t + 15, nv);
        // the estimate of the frame before is set aside at the end of this frame
        for (int pol = 0; pol < 2; ++pol) {
          set_aside_[pol] = latest_[pol];
          latest_[pol] = gains(nv[pol]);
        }
        emitting_ = false;
      }
    }
  }
  if (!held_ && in.grid_valid) {
    held_ = true;
    start_ = in.grid_start;
    frame_ = in.grid_frame;
  }

  if (!ready_.empty() && ready_.front().first <= t && next_out_ <= t) {
    out.beat = ready_.front().second;
    ready_.pop_front();
    next_out_ = t + 1;
  }
  ++cycle_;
  return out;
}

}  // namespace sbr::model
