#include "cpr.h"

#include <cmath>
#include <cstdlib>

#include "../channel/frame.h"

namespace sbr::model {

namespace {

// search constants (c, s) at amplitude 255 and derotation constants at 2047 for a 16-bit phase
Cplx search_const(int t) {
  const double a = 2.0 * M_PI * t / 65536.0;
  return {std::lround(255.0 * std::cos(a)), std::lround(255.0 * std::sin(a))};
}

Cplx derot_const(int t) {
  const double a = 2.0 * M_PI * t / 65536.0;
  return {std::lround(2047.0 * std::cos(a)), std::lround(2047.0 * std::sin(a))};
}

int theta(int n) { return 128 * (2 * n - 63); }

int quadrant(int64_t i, int64_t q) {
  if (i >= 0 && q >= 0) return 0;
  if (i < 0 && q >= 0) return 1;
  if (i < 0) return 2;
  return 3;
}

int64_t component_error(int64_t r, int mod) {
  const int64_t a = std::llabs(r);
  const int64_t level = mod == 0 ? 181 : (a >= 162 ? 243 : 81);
  return std::min<int64_t>(std::llabs(a - level), 255);
}

}  // namespace

CarrierPhase::CarrierPhase(int p, int out_latency)
    : p_(p), w_(p + 1), r_(p <= 16 ? 1 : (p == 32 ? 2 : 4)), out_latency_(out_latency) {}

int CarrierPhase::search(int pol) const {
  auto metric = [&](int t) {
    const Cplx cs = search_const(t);
    int64_t sum = 0;
    for (int i = 0; i < 32; ++i) {
      const int64_t ui = win_u_[pol][i][0], uq = win_u_[pol][i][1];
      const int64_t ri = (ui * cs.re + uq * cs.im + 64) >> 7;
      const int64_t rq = (uq * cs.re - ui * cs.im + 64) >> 7;
      const int64_t ei = component_error(ri, win_mod_[i]), eq = component_error(rq, win_mod_[i]);
      sum += ei * ei + eq * eq;
    }
    return sum;
  };
  int best_c = 0;
  int64_t best = INT64_MAX;
  for (int c = 0; c < 8; ++c) {
    const int64_t m = metric(1024 * (2 * c - 7));
    if (m < best) best = m, best_c = c;
  }
  int best_j = 0;
  best = INT64_MAX;
  for (int j = 0; j < 8; ++j) {
    const int64_t m = metric(theta(8 * best_c + j));
    if (m < best) best = m, best_j = j;
  }
  return 8 * best_c + best_j;
}

// history write of a completed window in cycle 12 after its beat: unwrap, lock, report
void CarrierPhase::write_window(const WindowDone &d, CprOutputs &status, int qc_snapshot[2], bool enable) {
  const int slot = static_cast<int>(d.w % 8);
  if (!enable) {
    for (int pol = 0; pol < 2; ++pol) {
      hist_valid_[pol][slot] = false;
      qu_[pol] = qc_[pol] = 0;
      has_prev_[pol] = false;
    }
    good_ = bad_ = 0;
    lock_ = false;
    return;
  }
  if (!d.clean) {
    for (int pol = 0; pol < 2; ++pol) hist_valid_[pol][slot] = false;
    return;
  }
  bool both_prev = has_prev_[0] && has_prev_[1];
  bool good = true;
  for (int pol = 0; pol < 2; ++pol) {
    const int n = d.n[pol];
    int step = 0;
    if (has_prev_[pol]) {
      const int diff = n - n_prev_[pol];
      if (diff > 32) step = -1;
      if (diff < -32) step = 1;
      qu_[pol] = (qu_[pol] + step) & 3;
      const int unwrapped = diff + 64 * step;
      good = good && unwrapped >= -8 && unwrapped <= 8;
    }
    n_prev_[pol] = n;
    has_prev_[pol] = true;
    hist_valid_[pol][slot] = true;
    hist_n_[pol][slot] = n;
    hist_qu_[pol][slot] = qu_[pol];
  }
  if (both_prev) {
    if (good) {
      ++good_;
      bad_ = 0;
    } else {
      ++bad_;
      good_ = 0;
    }
    if (good_ >= 16) lock_ = true;
    if (bad_ >= 8) lock_ = false;
  }
  if (d.w % static_cast<uint32_t>(r_) == 0) {
    std::array<int, 2> ph;
    for (int pol = 0; pol < 2; ++pol)
      ph[pol] = (theta(d.n[pol]) + 16384 * (qu_[pol] + qc_snapshot[pol])) & 0xffff;
    reports_.emplace_back(d.write_cycle + 1, ph);
  }
  (void)status;
}

void CarrierPhase::derotate(Beat &b) {
  b.out.beat.valid = b.out.fb.valid = true;
  b.out.beat.index = b.out.fb.index = b.in.foe.index;
  for (auto &l : b.out.beat.lanes) l.assign(w_, 0);
  for (auto &l : b.out.fb.lanes) l.assign(w_, 0);
  for (int pol = 0; pol < 2; ++pol) {
    b.qc_read[pol].assign(w_, 0);
    b.entry_valid[pol].assign(w_, false);
  }
  for (int m = 0; m < w_; ++m) {
    const uint32_t idx = b.in.foe.index + static_cast<uint32_t>(m);
    const int slot = static_cast<int>(((idx >> 5) - 1) % 8);
    for (int pol = 0; pol < 2; ++pol) {
      int64_t c = 2047, s = 0;
      int phi = 0;
      const bool valid = hist_valid_[pol][slot];
      if (valid) {
        const int n = hist_n_[pol][slot];
        const int q = (hist_qu_[pol][slot] + qc_[pol]) & 3;
        const Cplx k = derot_const(theta(n));
        const int64_t kc = k.re, ks = k.im;
        switch (q) {
          case 0: c = kc, s = ks; break;
          case 1: c = -ks, s = kc; break;
          case 2: c = -kc, s = -ks; break;
          default: c = ks, s = -kc; break;
        }
        phi = (theta(n) + 16384 * q) & 0xffff;
      }
      b.qc_read[pol][m] = qc_[pol];
      b.entry_valid[pol][m] = valid;
      const Cplx y{b.in.foe.lanes[2 * pol][m], b.in.foe.lanes[2 * pol + 1][m]};
      const Cplx z = cmul(y, {c, -s}, 11, 12);
      b.out.beat.lanes[2 * pol][m] = static_cast<int>(z.re);
      b.out.beat.lanes[2 * pol + 1][m] = static_cast<int>(z.im);

      // decision rotated back into the equalizer output frame
      auto level = [&](int64_t v) -> int64_t {
        const int64_t mag = b.mod[m] == 0 ? 362 : (std::llabs(v) >= 324 ? 486 : 162);
        return v >= 0 ? mag : -mag;
      };
      const int64_t di = level(z.re), dq = level(z.im);
      const uint32_t phib = static_cast<uint32_t>(phi + b.in.foe_phase[m]) & 0xffff;
      const Cplx cb = sincos(phib);
      b.out.fb.lanes[2 * pol][m] = static_cast<int>((di * cb.re - dq * cb.im + 1024) >> 11);
      b.out.fb.lanes[2 * pol + 1][m] = static_cast<int>((di * cb.im + dq * cb.re + 1024) >> 11);
    }
  }
}

void CarrierPhase::compare_pilots(Beat &b, CprOutputs &now, bool enable) {
  if (!b.in.grid_valid || !enable) return;
  const auto &seq = KnownSequences::get();
  bool slipped = false;
  for (int m = 0; m < w_; ++m) {
    const uint32_t idx = b.in.foe.index + static_cast<uint32_t>(m);
    const uint32_t offset = idx - b.in.grid_start;
    const int pos = static_cast<int>(offset & 0xfff);
    if (pos < 64 || pos % 32) continue;
    const int k = (pos - 64) / 32;
    const uint16_t frame = static_cast<uint16_t>(b.in.grid_frame + ((offset >> 12) & 0xffff));
    const auto cw = frame_codeword(frame);
    for (int pol = 0; pol < 2; ++pol) {
      if (!b.entry_valid[pol][m]) continue;
      const int src = b.in.grid_swap ? 1 - pol : pol;
      int64_t ei = 1 - 2 * seq.pilot_bits[src][2 * k], eq = 1 - 2 * seq.pilot_bits[src][2 * k + 1];
      if (b.in.grid_conj) eq = -eq;
      if (k < 24 && cw[k]) ei = -ei, eq = -eq;
      const int qr = quadrant(b.out.beat.lanes[2 * pol][m], b.out.beat.lanes[2 * pol + 1][m]);
      const int qe = quadrant(ei, eq);
      const int o = (qr - qe - (qc_[pol] - b.qc_read[pol][m])) & 3;
      if (o == 0) {
        run_[pol] = 0;
      } else if (run_[pol] && o == run_off_[pol]) {
        ++run_[pol];
      } else {
        run_[pol] = 1;
        run_off_[pol] = o;
      }
      if (run_[pol] >= std::max(b.in.slip_n, 3)) {
        qc_[pol] = (qc_[pol] + o) & 3;
        run_[pol] = 0;
        slip_count_ = std::min(slip_count_ + 1, 65535);
        slipped = true;
      }
    }
  }
  if (slipped) slip_evt_next_ = true;
  (void)now;
}

CprOutputs CarrierPhase::step(const CprInputs &in) {
  const int64_t t = cycle_;
  CprOutputs now;
  now.cmt_ack = ack_next_;
  ack_next_ = false;
  now.evt_slip = slip_evt_next_;
  slip_evt_next_ = false;

  // status registered before this cycle's updates
  const bool lock_now = lock_;
  const int slips_now = slip_count_;
  int qc_snapshot[2] = {qc_[0], qc_[1]};

  // reads of this cycle: derotation (cycle 13), pilot comparison (cycle 18)
  while (!derot_.empty() && derot_.front().cycle + 13 <= t) {
    derotate(derot_.front());
    compare_.push_back(derot_.front());
    derot_.pop_front();
  }
  while (!compare_.empty() && compare_.front().cycle + 18 <= t) {
    compare_pilots(compare_.front(), now, in.enable);
    out_.push_back(compare_.front());
    compare_.pop_front();
  }

  // history writes at the end of this cycle, reports in the next
  while (!windows_.empty() && windows_.front().write_cycle <= t) {
    write_window(windows_.front(), now, qc_snapshot, in.enable);
    windows_.pop_front();
  }
  if (!in.enable) {
    run_[0] = run_[1] = 0;
    good_ = bad_ = 0;
    lock_ = false;
  }
  if (in.grid_load) {
    qc_[0] = (qc_[0] + in.grid_quad_x) & 3;
    qc_[1] = (qc_[1] + in.grid_quad_y) & 3;
  }

  // commit bus, then the new beat
  if (in.cmt_now) {
    active_mod_ = in.cmt_mod;
    pend_ = false;
  }
  if (in.cmt_valid) {
    pend_ = true;
    pend_frame_ = in.cmt_frame;
    pend_mod_ = in.cmt_mod;
  }
  if (in.foe.valid) {
    Beat b;
    b.cycle = t;
    b.in = in;
    b.mod.assign(w_, active_mod_);
    bool switched = false;
    if (pend_ && in.grid_valid) {
      const uint32_t i_sw = in.grid_start + 4096u * static_cast<uint32_t>(static_cast<int32_t>(
                                                       static_cast<int16_t>(pend_frame_ - in.grid_frame)));
      for (int m = 0; m < w_; ++m)
        if (static_cast<int32_t>(in.foe.index + static_cast<uint32_t>(m) - i_sw) >= 0) {
          b.mod[m] = pend_mod_;
          switched = true;
        }
    }
    if (switched) {
      active_mod_ = pend_mod_;
      pend_ = false;
      ack_next_ = true;
    }
    for (int m = 0; m < w_; ++m) {
      const uint32_t idx = in.foe.index + static_cast<uint32_t>(m);
      const uint32_t w = idx >> 5;
      if (w != cur_window_) {
        cur_window_ = w;
        collected_ = 0;
        win_u_[0].clear();
        win_u_[1].clear();
        win_mod_.clear();
      }
      const bool clean = (idx & 31) == static_cast<uint32_t>(collected_);
      for (int pol = 0; pol < 2; ++pol)
        win_u_[pol].push_back({in.foe.lanes[2 * pol][m] >> 2, in.foe.lanes[2 * pol + 1][m] >> 2});
      win_mod_.push_back(b.mod[m]);
      collected_ = clean ? collected_ + 1 : -1000;
      if ((idx & 31) == 31) {
        WindowDone d;
        d.write_cycle = t + 12;
        d.w = w;
        d.clean = collected_ == 32;
        if (d.clean)
          for (int pol = 0; pol < 2; ++pol) d.n[pol] = search(pol);
        windows_.push_back(d);
      }
    }
    derot_.push_back(b);
  }

  // outputs of this cycle
  while (!reports_.empty() && reports_.front().first <= t) {
    if (reports_.front().first == t) {
      now.phase_valid = true;
      now.phase_x = reports_.front().second[0];
      now.phase_y = reports_.front().second[1];
    }
    reports_.pop_front();
  }
  // decisions leave after 19 cycles, the corrected symbols after the output latency
  while (!out_.empty() && out_.front().cycle + 19 <= t) {
    if (out_.front().cycle + 19 == t) now.fb = out_.front().out.fb;
    out_main_.push_back(out_.front());
    out_.pop_front();
  }
  while (!out_main_.empty() && out_main_.front().cycle + out_latency_ <= t) {
    if (out_main_.front().cycle + out_latency_ == t) now.beat = out_main_.front().out.beat;
    out_main_.pop_front();
  }
  now.lock = lock_now;
  now.slip_count = slips_now;
  ++cycle_;
  return now;
}

}  // namespace sbr::model
