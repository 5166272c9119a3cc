#include "fs.h"

#include <cstdlib>

#include "../channel/frame.h"

namespace sbr::model {

namespace {

constexpr int kThresh = 448;

}  // namespace

FrameSync::FrameSync(int p) : p_(p), w_(p + 1), nfill_((63 + p) / (p + 1)) {}

bool FrameSync::frame_lock(const std::array<Tracker, 2> &t) const {
  return t[0].state == kLocked && t[1].state == kLocked && t[0].pos == t[1].pos && t[0].s != t[1].s &&
         t[0].c == t[1].c;
}

void FrameSync::track(Tracker &tr, const std::vector<LaneHit> &hits, uint32_t index, int lock_n, int unlock_n) {
  lock_n = std::max(lock_n, 1);
  unlock_n = std::max(unlock_n, 1);
  if (tr.state == kHunt) {
    for (int m = 0; m < w_; ++m) {
      if (!hits[m].hit) continue;
      tr.pos = static_cast<int>((index + static_cast<uint32_t>(m) - 63) & 0xfff);
      tr.s = hits[m].s, tr.c = hits[m].c, tr.k = hits[m].k;
      tr.good = 1;
      tr.fails = 0;
      tr.state = tr.good >= lock_n ? kLocked : kVerify;
      return;
    }
    return;
  }
  int lane = -1;
  for (int m = 0; m < w_; ++m)
    if (static_cast<int>((index + static_cast<uint32_t>(m) - 63) & 0xfff) == tr.pos) lane = m;
  if (lane < 0) return;
  const LaneHit &h = hits[lane];
  if (tr.state == kVerify) {
    if (h.hit && h.s == tr.s && h.c == tr.c && h.k == tr.k) {
      if (++tr.good >= lock_n) tr.state = kLocked;
    } else {
      tr.state = kHunt;
    }
    return;
  }
  if (h.hit && h.s == tr.s && h.c == tr.c) {
    tr.fails = 0;
    tr.k = h.k;
  } else if (++tr.fails >= unlock_n) {
    tr.state = kHunt;
  }
}

FsOutputs FrameSync::step(const FsInputs &in) {
  const int64_t t = cycle_;
  const auto &seq = KnownSequences::get();

  // tracker states visible in this cycle and in the next (the reader's view)
  std::array<Tracker, 2> visible = trk_;
  while (!trk_hist_.empty() && trk_hist_.front().first <= t) {
    visible = trk_hist_.front().second;
    trk_hist_.pop_front();
  }
  std::array<Tracker, 2> next_view = visible;
  if (!trk_hist_.empty() && trk_hist_.front().first == t + 1) next_view = trk_hist_.front().second;

  FsOutputs out = grid_;
  out.grid_load = false;
  out.evt_lost = false;

  // publication and reads decided for this cycle
  while (!reads_.empty() && reads_.front().first <= t) {
    const bool good = reads_.front().second.first;
    const FsOutputs &r = reads_.front().second.second;
    if (!published_) {
      if (good) {
        published_ = true;
        grid_ = r;
        grid_.grid_valid = true;
        grid_.frnum_ok = true;
        out = grid_;
        out.grid_load = true;
        apply_changes_.emplace_back(t + 1, std::array<int, 2>{r.grid_swap ? 1 : 0, r.grid_conj ? 1 : 0});
        for (auto &tr : trk_) tr.k = 0;
        for (auto &h : trk_hist_) h.second[0].k = h.second[1].k = 0;
      }
    } else {
      const uint32_t offset = r.grid_start - 4096 - grid_.grid_start;
      const uint16_t predicted = static_cast<uint16_t>(grid_.grid_frame + ((offset >> 12) & 0xffff));
      if (good && r.grid_frame == static_cast<uint16_t>(predicted + 1)) {
        grid_.frnum_ok = true;
      } else {
        grid_.frnum_ok = false;
        grid_.check_fail = std::min(grid_.check_fail + 1, 65535);
      }
      out.frnum_ok = grid_.frnum_ok;
      out.check_fail = grid_.check_fail;
    }
    reads_.pop_front();
  }
  while (!drops_.empty() && drops_.front().first <= t) {
    if (published_) {
      published_ = false;
      out.evt_lost = drops_.front().second == 0;
      grid_.grid_valid = false;
      grid_.frnum_ok = false;
      out.grid_valid = false;
      out.frnum_ok = false;
    }
    drops_.pop_front();
  }
  out.lock = frame_lock(visible);
  out.pol_skew = visible[0].state == kLocked && visible[1].state == kLocked && visible[0].pos != visible[1].pos
                     ? ((visible[1].pos - visible[0].pos) & 0xfff)
                     : 0;

  // input beat: correlator, tracker, reader, loss watch
  if (in.cpr.valid) {
    std::array<std::vector<LaneHit>, 2> hits;
    const bool fill = valid_beats_ < nfill_;
    ++valid_beats_;
    for (int pol = 0; pol < 2; ++pol) {
      hits[pol].resize(w_);
      for (int m = 0; m < w_; ++m) {
        auto q = [](int r) { return std::min(std::max((r + 32) >> 6, -7), 7); };
        hist_[pol].push_back({q(in.cpr.lanes[2 * pol][m]), q(in.cpr.lanes[2 * pol + 1][m])});
        while (hist_[pol].size() > 64) hist_[pol].pop_front();
        if (hist_[pol].size() < 64 || fill) continue;
        int best_metric = -1;
        LaneHit best;
        for (int s = 0; s < 2; ++s) {
          int64_t a = 0, b = 0, c = 0, d = 0;
          for (int n = 0; n < 64; ++n) {
            const int an = 1 - 2 * seq.training_bits[s][2 * n], bn = 1 - 2 * seq.training_bits[s][2 * n + 1];
            const int qi = hist_[pol][n][0], qq = hist_[pol][n][1];
            a += an * qi, b += bn * qq, c += an * qq, d += bn * qi;
          }
          for (int cj = 0; cj < 2; ++cj) {
            const int64_t re = cj ? a - b : a + b, im = cj ? c + d : c - d;
            const int64_t metric = std::max(std::llabs(re), std::llabs(im));
            int k;
            if (std::llabs(re) >= std::llabs(im))
              k = re >= 0 ? 0 : 2;
            else
              k = im >= 0 ? 1 : 3;
            if (metric > best_metric) {
              best_metric = static_cast<int>(metric);
              best = {false, s, cj, k};
            }
          }
        }
        best.hit = best_metric >= kThresh;
        hits[pol][m] = best;
      }
    }
    std::array<Tracker, 2> updated = trk_;
    for (int pol = 0; pol < 2; ++pol) {
      if (!in.enable)
        updated[pol] = Tracker();
      else
        track(updated[pol], hits[pol], in.cpr.index, in.lock_n, in.unlock_n);
    }
    trk_ = updated;
    trk_hist_.emplace_back(t + 8, updated);

    // frame-number reader with the tracker states of the next cycle
    const Tracker &tx = next_view[0];
    for (int m = 0; m < w_; ++m) {
      const int p = static_cast<int>((in.cpr.index + static_cast<uint32_t>(m) - static_cast<uint32_t>(tx.pos)) & 0xfff);
      if (p == 64) {
        reading_ = true;
        read_pos_ = tx.pos;
        codeword_ = 0;
      }
      if (p < 64 || p > 800 || p % 32) continue;
      const int i = p / 32 - 2;
      int64_t v = 0;
      for (int pol = 0; pol < 2; ++pol) {
        const Tracker &tr = next_view[pol];
        const int64_t a = 1 - 2 * seq.pilot_bits[tr.s][2 * i], b = 1 - 2 * seq.pilot_bits[tr.s][2 * i + 1];
        const int64_t ri = in.cpr.lanes[2 * pol][m], rq = in.cpr.lanes[2 * pol + 1][m];
        const int64_t tb = tr.c ? b : -b;
        const int64_t wr = ri * a - rq * tb, wi = ri * tb + rq * a;
        const int64_t vals[4] = {wr, wi, -wr, -wi};
        v += vals[tr.k & 3];
      }
      if (v < 0) codeword_ |= 1u << i;
      if (p == 800) {
        uint16_t f = 0;
        uint8_t crc = 0;
        for (int b2 = 0; b2 < 16; ++b2) f = static_cast<uint16_t>(f | (((codeword_ >> b2) & 1) << (15 - b2)));
        for (int b2 = 0; b2 < 8; ++b2) crc = static_cast<uint8_t>(crc | (((codeword_ >> (16 + b2)) & 1) << (7 - b2)));
        const bool valid = reading_ && read_pos_ == tx.pos;
        const bool good = valid && frame_crc8(f) == crc && frame_lock(next_view) && in.enable;
        const uint32_t p0 = (in.cpr.index - static_cast<uint32_t>(tx.pos)) & 0xfff;
        FsOutputs r;
        r.grid_start = in.cpr.index - p0 + 4096;
        r.grid_frame = static_cast<uint16_t>(f + 1);
        r.grid_swap = next_view[0].s != 0;
        r.grid_conj = next_view[0].c != 0;
        const int kx = next_view[r.grid_swap ? 1 : 0].k, ky = next_view[r.grid_swap ? 0 : 1].k;
        r.grid_quad_x = r.grid_conj ? kx : (-kx) & 3;
        r.grid_quad_y = r.grid_conj ? ky : (-ky) & 3;
        reads_.emplace_back(t + 7, std::make_pair(published_ ? (valid && frame_crc8(f) == crc) : good, r));
        reading_ = false;
      }
    }

    // loss of lock: the grid falls at the next frame start by the grid
    const bool left = published_ && (!(next_view[0].state == kLocked && next_view[1].state == kLocked) || !in.enable);
    if (left && !lost_wait_) {
      lost_wait_ = true;
      lost_silent_ = !in.enable;
    }
    if (lost_wait_ && published_) {
      for (int m = 0; m < w_; ++m)
        if (((in.cpr.index + static_cast<uint32_t>(m) - grid_.grid_start) & 0xfff) == 0) {
          drops_.emplace_back(t + 2, lost_silent_ ? 1 : 0);
          lost_wait_ = false;
          break;
        }
    }
    if (!published_) lost_wait_ = false;

    // output path with the swap and conjugation in force when the beat leaves
    out_.emplace_back(t + 2, in.cpr);
  }

  while (!apply_changes_.empty() && apply_changes_.front().first <= t) {
    apply_swap_ = apply_changes_.front().second[0];
    apply_conj_ = apply_changes_.front().second[1];
    apply_changes_.pop_front();
  }
  while (!out_.empty() && out_.front().first <= t) {
    if (out_.front().first == t) {
      SymbolBeat b = out_.front().second;
      if (apply_swap_) {
        std::swap(b.lanes[0], b.lanes[2]);
        std::swap(b.lanes[1], b.lanes[3]);
      }
      if (apply_conj_)
        for (int lane : {1, 3})
          for (int &v : b.lanes[lane]) v = v == -2048 ? 2047 : -v;
      out.beat = b;
    }
    out_.pop_front();
  }
  ++cycle_;
  return out;
}

}  // namespace sbr::model
