#include "foe.h"

namespace sbr::model {

namespace {

const int64_t kAtan[16] = {2097152, 1238021, 654136, 332050, 166669, 83416, 41718, 20860,
                           10430,   5215,    2608,   1304,   652,    326,   163,   81};

int64_t sext(int64_t v, int bits) {
  v &= (int64_t{1} << bits) - 1;
  return (v >> (bits - 1)) ? v - (int64_t{1} << bits) : v;
}

int clog2(int v) {
  int n = 0;
  while ((1 << n) < v) ++n;
  return n;
}

}  // namespace

FreqOffset::FreqOffset(int p) : p_(p), w_(p + 1), log2r_(p <= 16 ? 0 : (p == 32 ? 1 : 2)) {
  freq_hist_.assign(3, 0);
}

FoeOutputs FreqOffset::step(const FoeInputs &in) {
  const int64_t t = cycle_;

  // word and done flag shown in this cycle
  while (!coarse_words_.empty() && coarse_words_.front().first <= t) {
    freq_ = coarse_words_.front().second & 0xffffff;
    done_ = true;
    have_prev_report_ = false;
    coarse_words_.pop_front();
  }
  while (!fine_steps_.empty() && fine_steps_.front().first <= t) {
    freq_ = static_cast<uint32_t>(freq_ + fine_steps_.front().second) & 0xffffff;
    fine_steps_.pop_front();
  }
  freq_hist_.push_back(freq_);
  freq_hist_.pop_front();  // front is now the value of cycle t - 2

  FoeOutputs result;
  result.freq = static_cast<int32_t>(sext(freq_, 24));
  result.coarse_done = done_;

  // derotation with the word of cycle t - 2
  if (in.eq.valid) {
    const uint32_t f = freq_hist_.front();
    FoeOutputs o;
    o.beat.valid = true;
    o.beat.index = in.eq.index;
    o.phase.resize(w_);
    for (auto &l : o.beat.lanes) l.resize(w_);
    for (int m = 0; m < w_; ++m) {
      const uint32_t phi = (base_ + static_cast<uint32_t>(m) * f) & 0xffffff;
      const uint32_t ph16 = phi >> 8;
      o.phase[m] = static_cast<int>(ph16);
      const Cplx cs = sincos(ph16);
      const Cplx rot{cs.re, -cs.im};
      for (int pol = 0; pol < 2; ++pol) {
        const Cplx y{in.eq.lanes[2 * pol][m], in.eq.lanes[2 * pol + 1][m]};
        const Cplx z = cmul(y, rot, 11, 12);
        o.beat.lanes[2 * pol][m] = static_cast<int>(z.re);
        o.beat.lanes[2 * pol + 1][m] = static_cast<int>(z.im);
      }
    }
    base_ = (base_ + static_cast<uint32_t>(w_) * f) & 0xffffff;
    out_.emplace_back(t + 7, o);
  }

  // coarse estimate on the input of the derotator
  if (in.go) {
    running_ = true;
    started_ = false;
    log2n_ = std::min(in.log2n, 16);
    acc_a_ = acc_b_ = 0;
    coarse_words_.clear();
  }
  if (in.eq.valid) {
    for (int m = 0; m < w_; ++m) {
      Cplx cur[2];
      for (int pol = 0; pol < 2; ++pol) cur[pol] = {in.eq.lanes[2 * pol][m], in.eq.lanes[2 * pol + 1][m]};
      if (running_ && !in.go) {
        if (!started_ && m == 0) {
          started_ = true;
          s0_ = in.eq.index;
        }
        if (started_) {
          const uint32_t off = in.eq.index + static_cast<uint32_t>(m) - s0_;
          const uint32_t n = uint32_t{1} << log2n_;
          if (off < n) {
            for (int pol = 0; pol < 2; ++pol) {
              const Cplx conj_prev{prev_[pol].re, -prev_[pol].im};
              const Cplx z1 = cmul(cur[pol], conj_prev, 6, 15);
              const Cplx z2 = cmul(z1, z1, 12, 15);
              const Cplx z4 = cmul(z2, z2, 12, 17);
              acc_a_ += z4.re;
              acc_b_ += z4.im;
            }
            if (off == n - 1) {
              const int s = std::max(log2n_ - 7, 0);
              int64_t x0 = sext(acc_a_, 36) >> s, y0 = sext(acc_b_, 36) >> s;
              int64_t x, y, z;
              if (x0 >= 0) {
                x = x0, y = y0, z = 0;
              } else if (y0 >= 0) {
                x = y0, y = -x0, z = int64_t{1} << 22;
              } else {
                x = -y0, y = x0, z = -(int64_t{1} << 22);
              }
              for (int i = 0; i < 16; ++i) {
                const int64_t xs = x >> i, ys = y >> i;
                if (y >= 0) {
                  x += ys, y -= xs, z += kAtan[i];
                } else {
                  x -= ys, y += xs, z -= kAtan[i];
                }
              }
              coarse_words_.emplace_back(t + 34 + clog2(2 * w_), static_cast<uint32_t>(z >> 2) & 0xffffff);
              running_ = false;
            }
          }
        }
      }
      prev_[0] = cur[0];
      prev_[1] = cur[1];
    }
  }
  if (in.go) done_ = false;

  // fine tracking from the window phase reports
  if (in.fine_en && !fine_prev_) have_prev_report_ = false;
  fine_prev_ = in.fine_en;
  if (in.phase_valid && in.fine_en && !running_) {
    if (have_prev_report_) {
      const int64_t dx = sext(in.phase_x - px_, 14), dy = sext(in.phase_y - py_, 14);
      const int64_t e = dx + dy;
      const int64_t step = (e * (int64_t{1} << (2 - log2r_))) >> in.fine_shift;
      fine_steps_.emplace_back(t + 2, static_cast<int32_t>(step));
    }
    px_ = in.phase_x;
    py_ = in.phase_y;
    have_prev_report_ = true;
  }

  while (!out_.empty() && out_.front().first <= t) {
    if (out_.front().first == t) {
      result.beat = out_.front().second.beat;
      result.phase = out_.front().second.phase;
    }
    out_.pop_front();
  }
  ++cycle_;
  return result;
}

}  // namespace sbr::model
