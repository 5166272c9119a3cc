#include "cpr.h"

#include <cmath>

namespace sbr_model {

namespace {

int quadrant(i64 i, i64 q) {
  if (i >= 0 && q >= 0) return 0;
  if (i < 0 && q >= 0) return 1;
  if (i < 0) return 2;
  return 3;
}

i64 comp_err(i64 r, int mod) {
  i64 a = r < 0 ? -r : r;
  i64 l = mod == 0 ? 181 : (a >= 162 ? 243 : 81);
  i64 e = a - l;
  if (e < 0) e = -e;
  return e > 255 ? 255 : e;
}

struct Rotated {
  std::array<i64, 32> i, q;
};

Rotated coarse_rotate(const std::array<Cplx, 32> &sym, int t) {
  i64 c = Cpr::search_cos(t), s = Cpr::search_sin(t);
  Rotated r;
  for (int k = 0; k < 32; k++) {
    i64 ui = sym[k].re >> 2, uq = sym[k].im >> 2;
    r.i[k] = (ui * c + uq * s + 64) >> 7;
    r.q[k] = (uq * c - ui * s + 64) >> 7;
  }
  return r;
}

Rotated fine_rotate(const Rotated &in, int j) {
  i64 c = Cpr::fine_cos(j), s = Cpr::fine_sin(j);
  Rotated r;
  for (int k = 0; k < 32; k++) {
    r.i[k] = (in.i[k] * c + in.q[k] * s + 128) >> 8;
    r.q[k] = (in.q[k] * c - in.i[k] * s + 128) >> 8;
  }
  return r;
}

i64 metric(const Rotated &r, const std::array<int, 32> &mod) {
  i64 sum = 0;
  for (int k = 0; k < 32; k++) {
    i64 ei = comp_err(r.i[k], mod[k]), eq = comp_err(r.q[k], mod[k]);
    sum += ei * ei + eq * eq;
  }
  return sum;
}

int level_decision(i64 v, int mod) {
  i64 a = v < 0 ? -v : v;
  int lvl = mod == 0 ? 362 : (a >= 324 ? 486 : 162);
  return v < 0 ? -lvl : lvl;
}

}  // namespace

int Cpr::search_cos(int t) { return static_cast<int>(std::lround(255.0 * std::cos(2.0 * M_PI * t / 65536.0))); }
int Cpr::search_sin(int t) { return static_cast<int>(std::lround(255.0 * std::sin(2.0 * M_PI * t / 65536.0))); }
int Cpr::fine_cos(int j) {
  return static_cast<int>(std::lround(256.0 * std::cos(2.0 * M_PI * 128.0 * (2 * j - 7) / 65536.0)));
}
int Cpr::fine_sin(int j) {
  return static_cast<int>(std::lround(256.0 * std::sin(2.0 * M_PI * 128.0 * (2 * j - 7) / 65536.0)));
}
int Cpr::rot_cos(int n) {
  return static_cast<int>(std::lround(2047.0 * std::cos(2.0 * M_PI * 128.0 * (2 * n - 63) / 65536.0)));
}
int Cpr::rot_sin(int n) {
  return static_cast<int>(std::lround(2047.0 * std::sin(2.0 * M_PI * 128.0 * (2 * n - 63) / 65536.0)));
}

Cpr::Estimate Cpr::search(const std::array<Cplx, 32> &x, const std::array<Cplx, 32> &y,
                          const std::array<int, 32> &mod, int k) {
  Estimate est;
  Rotated rx[8], ry[8];
  i64 mx[8], my[8];
  for (int c = 0; c < 8; c++) {
    rx[c] = coarse_rotate(x, 1024 * (2 * c - 7));
    ry[c] = coarse_rotate(y, 1024 * (2 * c - 7));
    mx[c] = metric(rx[c], mod);
    my[c] = metric(ry[c], mod);
  }

  // own coarse winners, for the offset
  for (int c = 1; c < 8; c++) {
    if (mx[c] < mx[est.coarse_x]) est.coarse_x = c;
    if (my[c] < my[est.coarse_y]) est.coarse_y = c;
  }

  int best_c = 0;
  i64 best = -1;
  for (int c = 0; c < 8; c++) {
    i64 m = mx[c] + my[(c + k) & 7];
    if (best < 0 || m < best) {
      best = m;
      best_c = c;
    }
  }
  int cy = best_c + (k & 31);
  est.quad_y = (cy >> 3) & 3;
  cy &= 7;

  int best_j = 0;
  best = -1;
  for (int j = 0; j < 8; j++) {
    i64 m = metric(fine_rotate(rx[best_c], j), mod) + metric(fine_rotate(ry[cy], j), mod);
    if (best < 0 || m < best) {
      best = m;
      best_j = j;
    }
  }
  est.n = 8 * best_c + best_j;
  est.n_y = 8 * cy + best_j;
  return est;
}

Cpr::Cpr(int p) : p_(p), w_(p + 1) {
  r_ = p <= 16 ? 1 : (p == 32 ? 2 : 4);
  hold_ = 256 / p + 4;
  reset();
}

void Cpr::reset() {
  cyc_ = 0;
  beats_.clear();
  windows_.clear();
  done_.clear();
  reports_.clear();
  slip_evt_.clear();
  for (auto &h : hist_)
    for (auto &e : h) e = Entry();
  qu_ = 0;
  have_prev_ = false;
  n_prev_ = 0;
  offset_ = offset_acc_ = offset_count_ = 0;
  for (int q = 0; q < 2; q++) {
    qc_[q] = 0;
    run_[q] = run_off_[q] = 0;
  }
  good_ = bad_ = 0;
  lock_ = false;
  slips_ = 0;
  for (int q = 0; q < 2; q++) {
    gen_[q] = 0;
    run_start_[q] = 0;
    rec_[q][0] = rec_[q][1] = SlipRecord();
  }
  active_mod_ = 0;
  pend_ = false;
  sw_ok_ = false;
  isw_ = 0;
  ack_at_ = -1;
  out.valid = false;
  out.index = 0;
  out.resize(w_);
  fb = out;
  phase_valid = false;
  phase_x = phase_y = 0;
  sts_lock = false;
  sts_slip_count = 0;
  evt_slip = false;
  cmt_ack = false;
}

void Cpr::present() {
  out.valid = false;
  out.index = 0;
  out.resize(w_);
  fb.valid = false;
  fb.index = 0;
  fb.resize(w_);
  auto it = beats_.find(cyc_ - 19);
  if (it != beats_.end()) {
    const BeatRec &b = it->second;
    fb.valid = true;
    fb.index = b.index;
    for (int m = 0; m < w_; m++) {
      fb.xi[m] = static_cast<int>(b.lane[m].f[0].re);
      fb.xq[m] = static_cast<int>(b.lane[m].f[0].im);
      fb.yi[m] = static_cast<int>(b.lane[m].f[1].re);
      fb.yq[m] = static_cast<int>(b.lane[m].f[1].im);
    }
  }
  it = beats_.find(cyc_ - 20 - hold_);
  if (it != beats_.end()) {
    const BeatRec &b = it->second;
    out.valid = true;
    out.index = b.index;
    for (int m = 0; m < w_; m++) {
      out.xi[m] = static_cast<int>(b.lane[m].o[0].re);
      out.xq[m] = static_cast<int>(b.lane[m].o[0].im);
      out.yi[m] = static_cast<int>(b.lane[m].o[1].re);
      out.yq[m] = static_cast<int>(b.lane[m].o[1].im);
    }
    beats_.erase(it);
  }
  auto rp = reports_.find(cyc_);
  phase_valid = rp != reports_.end();
  phase_x = phase_valid ? rp->second.first : 0;
  phase_y = phase_valid ? rp->second.second : 0;
  if (phase_valid) reports_.erase(rp);
  sts_lock = lock_;
  sts_slip_count = slips_;
  evt_slip = slip_evt_.count(cyc_) > 0;
  slip_evt_.erase(cyc_);
  cmt_ack = ack_at_ == cyc_;
}

void Cpr::clock(const CprIn &in) {
  const i64 t = cyc_;
  const int offset_now = offset_;

  // hold buffer: undo slips declared after the beat's history read
  {
    auto it = beats_.find(t - 19 - hold_);
    if (it != beats_.end()) {
      BeatRec &b = it->second;
      for (int m = 0; m < w_; m++) {
        int w = static_cast<int>(((b.index + m) >> 5) & 255);
        for (int q = 0; q < 2; q++) {
          int sum = 0;
          for (const SlipRecord &r : rec_[q]) {
            if (!r.valid) continue;
            int ahead = (r.gen - b.gen[q]) & 3;
            if ((ahead == 1 || ahead == 2) && ((w - r.s) & 255) < 128) sum += r.o;
          }
          Cplx &o = b.lane[m].o[q];
          switch (sum & 3) {
            case 1: o = Cplx{o.im, -o.re}; break;
            case 2: o = Cplx{-o.re, -o.im}; break;
            case 3: o = Cplx{-o.im, o.re}; break;
            default: break;
          }
        }
      }
    }
  }

  // derotation of the beat presented 13 cycles ago
  {
    auto it = beats_.find(t - 13);
    if (it != beats_.end()) {
      BeatRec &b = it->second;
      b.gen[0] = gen_[0];
      b.gen[1] = gen_[1];
      for (int m = 0; m < w_; m++) {
        Lane &ln = b.lane[m];
        uint32_t i = b.index + m;
        i64 w = i >> 5;
        for (int q = 0; q < 2; q++) {
          const Entry &e = hist_[q][(w - 1) & 7];
          i64 cc = 2047, ss = 0, phi = 0;
          if (e.valid) {
            int qq = (e.qu + qc_[q]) & 3;
            i64 kc = rot_cos(e.n), ks = rot_sin(e.n);
            switch (qq) {
              case 0: cc = kc, ss = ks; break;
              case 1: cc = -ks, ss = kc; break;
              case 2: cc = -kc, ss = -ks; break;
              default: cc = ks, ss = -kc; break;
            }
            phi = (128 * (2 * e.n - 63) + 16384 * qq) & 0xffff;
          }
          ln.used_valid[q] = e.valid;
          ln.qc_read[q] = qc_[q];
          Cplx o = cmul(ln.y[q], Cplx{cc, -ss}, 11, 12);
          ln.o[q] = o;
          i64 di = level_decision(o.re, ln.mod), dq = level_decision(o.im, ln.mod);
          SinCos sc = sincos16(static_cast<uint32_t>((phi + b.foe_phase[m]) & 0xffff));
          ln.f[q] = Cplx{(di * sc.c - dq * sc.s + 1024) >> 11, (di * sc.s + dq * sc.c + 1024) >> 11};
        }
      }
    }
  }

  // pilot checks of the beat presented 19 cycles ago
  {
    bool slip = false;
    auto it = beats_.find(t - 19);
    if (!in.enable) {
      run_[0] = run_[1] = 0;
    } else if (it != beats_.end()) {
      BeatRec &b = it->second;
      int nslip = in.slip_n < 3 ? 3 : in.slip_n;
      for (int q = 0; q < 2; q++) {
        bool declared = false;
        for (int m = 0; m < w_; m++) {
          Lane &ln = b.lane[m];
          if (!ln.pilot[q] || !ln.used_valid[q]) continue;
          int o = (quadrant(ln.o[q].re, ln.o[q].im) - ln.exp_quad[q] - (qc_[q] - ln.qc_read[q])) & 3;
          if (o == 0) {
            run_[q] = 0;
          } else if (run_[q] > 0 && o == run_off_[q]) {
            run_[q]++;
          } else {
            run_[q] = 1;
            run_off_[q] = o;
            run_start_[q] = static_cast<int>(((b.index + m) >> 5) & 255);
          }
          if (run_[q] >= nslip && !declared) {
            declared = true;
            qc_[q] = (qc_[q] + o) & 3;
            run_[q] = 0;
            if (slips_ < 65535) slips_++;
            slip = true;
            gen_[q] = (gen_[q] + 1) & 3;
            rec_[q][1] = rec_[q][0];
            rec_[q][0] = SlipRecord{true, gen_[q], run_start_[q], o};
          }
        }
      }
    }
    if (slip) slip_evt_[t + 1] = true;
  }

  // window estimates of the beat presented 12 cycles ago
  {
    auto it = done_.find(t - 12);
    if (it != done_.end()) {
      // every window of the beat is measured against the offset held before it
      const int offset_beat = offset_;
      for (const Done &d : it->second) {
        hist_[0][d.w & 7] = Entry();
        hist_[1][d.w & 7] = Entry();
        if (!in.enable || !d.valid) continue;

        // shared unwrap
        const Estimate &est = d.est;
        bool judged = have_prev_, good = true;
        if (have_prev_) {
          int diff = est.n - n_prev_;
          int step = 0;
          if (diff > 32) step = -1;
          if (diff < -32) step = 1;
          qu_ = (qu_ + step) & 3;
          int dp = diff + 64 * step;
          good = dp >= -8 && dp <= 8;
        }
        have_prev_ = true;
        n_prev_ = est.n;
        hist_[0][d.w & 7] = Entry{true, est.n, qu_};
        hist_[1][d.w & 7] = Entry{true, est.n_y, (qu_ + est.quad_y) & 3};

        if (judged) {
          if (good) {
            bad_ = 0;
            if (good_ < 16) good_++;
            if (good_ >= 16) lock_ = true;
          } else {
            good_ = 0;
            if (bad_ < 8) bad_++;
            if (bad_ >= 8) lock_ = false;
          }
        }

        // offset of Y, moved by the rounded mean residual of 64 windows
        offset_acc_ += ((est.coarse_y - est.coarse_x - offset_beat + 4) & 7) - 4;
        if (++offset_count_ == 64) {
          offset_ = (offset_ + ((offset_acc_ + 32) >> 6)) & 31;
          offset_acc_ = 0;
          offset_count_ = 0;
        }

        if ((d.w % r_) == 0) {
          int ph = static_cast<int>((128 * (2 * est.n - 63) + 16384 * qu_) & 0xffff);
          reports_[t + 1] = {ph, ph};
        }
      }
      done_.erase(it);
    }
  }
  if (!in.enable) {
    lock_ = false;
    good_ = bad_ = 0;
    qu_ = 0;
    have_prev_ = false;
    n_prev_ = 0;
    offset_ = offset_acc_ = offset_count_ = 0;
    qc_[0] = qc_[1] = 0;
  }

  // quadrant load, lost while the unit is disabled
  if (in.grid->load && in.enable) {
    qc_[0] = (qc_[0] + in.grid->quad_x) & 3;
    qc_[1] = (qc_[1] + in.grid->quad_y) & 3;
  }

  // new beat
  if (in.foe->valid) {
    BeatRec b;
    b.index = in.foe->index;
    b.foe_phase = *in.foe_phase;
    b.lane.resize(w_);
    bool switched = false;
    for (int m = 0; m < w_; m++) {
      Lane &ln = b.lane[m];
      uint32_t i = b.index + m;
      bool use_pend = pend_ && sw_ok_ && static_cast<int32_t>(i - isw_) >= 0;
      ln.mod = use_pend ? pend_mod_ : active_mod_;
      if (use_pend) switched = true;
      ln.y[0] = Cplx{in.foe->xi[m], in.foe->xq[m]};
      ln.y[1] = Cplx{in.foe->yi[m], in.foe->yq[m]};
      if (in.grid->valid) {
        uint32_t off = i - in.grid->start;
        int pos = off & 4095;
        uint16_t fr = static_cast<uint16_t>(in.grid->frame + ((off >> 12) & 0xffff));
        if (pos >= 64 && (pos & 31) == 0) {
          int k = (pos - 64) / 32;
          uint32_t cw = frame_codeword(fr);
          for (int q = 0; q < 2; q++) {
            int src = in.grid->swap ? 1 - q : q;
            const auto &bits = pilot_bits(src)[k];
            int si = 1 - 2 * bits[0], sq = 1 - 2 * bits[1];
            if (in.grid->conj) sq = -sq;
            if (k < 24 && ((cw >> k) & 1)) si = -si, sq = -sq;
            ln.pilot[q] = true;
            ln.exp_quad[q] = quadrant(si, sq);
          }
        }
      }
      // window collection
      i64 w = i >> 5;
      Window &win = windows_[w];
      win.sym[0][i & 31] = ln.y[0];
      win.sym[1][i & 31] = ln.y[1];
      win.mod[i & 31] = ln.mod;
      win.count++;
      if ((i & 31) == 31) {
        Done d;
        d.w = w;
        d.valid = win.count == 32;
        if (d.valid) d.est = search(win.sym[0], win.sym[1], win.mod, offset_now);
        done_[t].push_back(d);
        windows_.erase(w);
      }
    }
    if (switched) {
      active_mod_ = pend_mod_;
      pend_ = false;
      ack_at_ = t + 1;
    }
    beats_[t] = b;
  }

  // commit bus
  // switch index for the beat of the next cycle, from the pending frame and grid of this one
  sw_ok_ = in.grid->valid && !in.cmt->valid && !in.cmt->now && !in.grid->load;
  isw_ = in.grid->start + 4096u * static_cast<uint32_t>(static_cast<int32_t>(static_cast<int16_t>(pend_frame_ - in.grid->frame)));
  if (in.cmt->now) {
    active_mod_ = in.cmt->mod;
    pend_ = false;
    if (ack_at_ == t + 1) ack_at_ = -1;
  }
  if (in.cmt->valid) {
    pend_ = true;
    pend_frame_ = in.cmt->frame;
    pend_mod_ = in.cmt->mod;
  }
  cyc_++;
}

}  // namespace sbr_model
