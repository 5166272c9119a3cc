#include "dmap.h"

#include <cmath>

namespace sbr_model {

Gains Dmap::gains_of(int nvar) {
  i64 n = nvar < 32 ? 32 : nvar;
  int e = 0;
  while ((i64(1) << (e + 1)) <= n) e++;
  i64 mq = n << (15 - e);
  int i = static_cast<int>((mq / 512) % 64);
  i64 t = static_cast<i64>(std::lround(65536.0 / (129 + 2 * i)));
  i64 c = (i64(1) << 25) - mq * t;
  i64 r = (t * c) >> 18;
  if (r > 65535) r = 65535;
  Gains g;
  g.gq = std::min<i64>((i64(1) << 20) - 1, (362 * r) >> (e - 1));
  g.gm = std::min<i64>((i64(1) << 20) - 1, (162 * r) >> (e - 1));
  g.om = std::min<i64>((i64(1) << 26) - 1, 162 * g.gm);
  return g;
}

int Dmap::nvar_of(uint64_t sum) {
  uint64_t v = ((sum / 4096) * 34362) >> 18;
  return v > 65535 ? 65535 : static_cast<int>(v);
}

int Dmap::llr(i64 u, bool hard_one) {
  i64 l = clamp((u + 32768) >> 16, -31, 31);
  if (l == 0) l = hard_one ? -1 : 1;
  return static_cast<int>(l);
}

void Dmap::component_llrs(int v, int mod, const Gains &g, int *l_sign, int *l_level) {
  if (mod == 0) {
    i64 z = i64(v) * g.gq;
    *l_sign = llr(z, v < 0);
    *l_level = 0;
    return;
  }
  i64 z = i64(v) * g.gm;
  i64 u;
  if (v > 324) {
    u = 2 * z - 2 * g.om;
  } else if (v < -324) {
    u = 2 * z + 2 * g.om;
  } else {
    u = z;
  }
  *l_sign = llr(u, v < 0);
  i64 az = z < 0 ? -z : z;
  *l_level = llr(az - 2 * g.om, v <= 324 && v >= -324);
}

Dmap::Dmap(int p) : p_(p), w_(p + 1) {
  nbeats_ = (kDataLen + p - 1) / p;
  reset();
}

void Dmap::reset() {
  cyc_ = 0;
  held_ = false;
  active_mod_ = 0;
  pend_ = false;
  ackq_.clear();
  in_frame_ = emit_ = false;
  frame_mod_ = 0;
  for (int q = 0; q < 2; q++) cur_[q] = aside_[q] = latest_[q] = Gains();
  nsum_[0] = nsum_[1] = 0;
  building_ = LlrBeat();
  building_index_ = -1;
  queue_.clear();
  last_out_ = -1;
  nvar_at_.clear();
  out = LlrBeat();
  out.slot.assign(p_, 0);
  cmt_ack = false;
  sts_nvar_x = sts_nvar_y = 0;
}

void Dmap::present() {
  out = LlrBeat();
  out.slot.assign(p_, 0);
  if (!queue_.empty() && queue_.front().ready <= cyc_ && last_out_ < cyc_) {
    out = queue_.front().beat;
    queue_.pop_front();
    last_out_ = cyc_;
  }
  cmt_ack = ackq_.count(cyc_) > 0;
  ackq_.erase(cyc_);
  auto it = nvar_at_.find(cyc_);
  if (it != nvar_at_.end()) {
    sts_nvar_x = it->second.first;
    sts_nvar_y = it->second.second;
    nvar_at_.erase(it);
  }
}

void Dmap::clock(const DmapIn &in) {
  const i64 t = cyc_;
  if (in.cmt->now) {
    active_mod_ = in.cmt->mod;
    frame_mod_ = in.cmt->mod;
    pend_ = false;
  }
  if (in.cmt->valid) {
    pend_ = true;
    pend_frame_ = in.cmt->frame;
    pend_mod_ = in.cmt->mod;
  }

  if (in.fs->valid && held_) {
    const SymBeat &b = *in.fs;
    for (int m = 0; m < w_; m++) {
      uint32_t off = b.index + m - start_;
      int pos = off & 4095;
      if (pos == 0) {
        uint16_t fnum = static_cast<uint16_t>(frame_ + ((off >> 12) & 0xffff));
        if (pend_ && static_cast<uint16_t>(fnum - pend_frame_) < 0x8000) {
          active_mod_ = pend_mod_;
          pend_ = false;
          ackq_[t + 2] = true;
        }
        frame_mod_ = active_mod_;
        in_frame_ = true;
        if (in.grid->valid) {
          emit_ = true;
          cur_[0] = aside_[0];
          cur_[1] = aside_[1];
          nsum_[0] = nsum_[1] = 0;
          building_index_ = -1;
        } else {
          emit_ = false;
          held_ = false;
        }
        continue;
      }
      if (!in_frame_ || !emit_) continue;
      if (pos < 64 || (pos & 31) == 0) continue;
      int d = pos - 63 - pos / 32;
      int bi = d / p_, si = d % p_;
      if (bi != building_index_) {
        building_ = LlrBeat();
        building_.slot.assign(p_, 0);
        building_index_ = bi;
      }
      int comp[2][2] = {{b.xi[m], b.xq[m]}, {b.yi[m], b.yq[m]}};
      uint64_t slot = 0;
      for (int q = 0; q < 2; q++) {
        int l0, l2, l1, l3;
        component_llrs(comp[q][0], frame_mod_, cur_[q], &l0, &l2);
        component_llrs(comp[q][1], frame_mod_, cur_[q], &l1, &l3);
        int l[4] = {l0, l1, l2, l3};
        for (int k = 0; k < 4; k++) slot |= static_cast<uint64_t>(l[k] & 63) << (24 * q + 6 * k);
        for (int c = 0; c < 2; c++) {
          i64 v = comp[q][c];
          i64 lvl;
          if (frame_mod_ == 0) {
            lvl = v >= 0 ? 362 : -362;
          } else {
            lvl = v > 324 ? 486 : (v >= 0 ? 162 : (v >= -324 ? -162 : -486));
          }
          i64 e = v - lvl;
          if (e < 0) e = -e;
          if (e > 511) e = 511;
          nsum_[q] += static_cast<uint64_t>(e * e);
        }
      }
      building_.slot[si] = slot;
      bool last = d == kDataLen - 1;
      if (si == p_ - 1 || last) {
        building_.valid = true;
        building_.last = last;
        int filled = si + 1;
        building_.tuser = (bi == 0 ? 1 : 0) | (frame_mod_ << 1) | (filled << 2);
        queue_.push_back(Pending{t + 9, building_});
        building_index_ = -1;
      }
      if (last) {
        aside_[0] = latest_[0];
        aside_[1] = latest_[1];
        int nx = nvar_of(nsum_[0]), ny = nvar_of(nsum_[1]);
        nvar_at_[t + 15] = {nx, ny};
        latest_[0] = gains_of(nx);
        latest_[1] = gains_of(ny);
        in_frame_ = false;
        emit_ = false;
        frames_emitted++;
      }
    }
  }

  if (!held_ && in.grid->valid) {
    held_ = true;
    start_ = in.grid->start;
    frame_ = in.grid->frame;
  }
  cyc_++;
}

}  // namespace sbr_model
