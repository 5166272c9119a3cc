#include "cdg.h"

#include "cdc.h"

namespace sbr_model {

namespace {
constexpr int64_t kCQ = 64964331;
}

int64_t Cdg::g_of(int d) { return (static_cast<int64_t>(d) * kCQ + (1 << 15)) >> 16; }

// parabola inside the band edge, its tangent outside
int64_t Cdg::law(int kp) {
  const int64_t a = kp < 0 ? -kp : kp;
  return a <= kBandEdge ? a * a : 2 * kBandEdge * a - kBandEdge * kBandEdge;
}

uint32_t Cdg::phase_of(int d, int k) {
  const int kp = k < 128 ? k : k - 256;
  return static_cast<uint32_t>(static_cast<uint64_t>(g_of(d)) * static_cast<uint64_t>(law(kp)));
}

// first new-bank output word F cycles after the acknowledge, then the sub-block of the tone
// detector that reads only words from that cycle on
int Cdg::settle(int p) {
  const int blocks = 64 / p;
  const int feed_phase = p == 8 ? 5 : (p == 16 ? 3 : 2);
  const int first_word = Cdc::latency(p) - feed_phase + 1 - blocks - 40;
  const int tone_offset = p > 32 ? 16 : 15;
  const int sub_block = 8 * (blocks > 1 ? blocks : 1);
  return first_word + tone_offset + 3 + sub_block;
}

void Cdg::reset() {
  st_ = kIdle;
  cyc_ = 0;
  rel_ = 0;
  gap_ok_ = true;
  last_ack_ = 0;
  target_ = next_ = 0;
  req_sent_ = false;
  scan_ = false;
  final_load_ = false;
  window_ = false;
  settle_left_ = 0;
  dwell_left_ = 0;
  have_best_ = false;
  best_ = 0;
  metric_ = best_metric_ = 0;
  wr_en = false;
  wr_addr = wr_re = wr_im = 0;
  swap_req = false;
  sts_cd_current = 0;
  sts_busy = sts_scan_busy = sts_scan_done = false;
  sts_scan_best = 0;
  tone_counted = false;
  window_cd = 0;
}

void Cdg::present() {
  wr_en = false;
  swap_req = false;
  if (st_ == kStep && rel_ >= 6 && rel_ <= 261) {
    int i = static_cast<int>(rel_ - 6);
    int kp = i - 128;
    uint32_t phi = static_cast<uint32_t>(static_cast<uint64_t>(g_) * static_cast<uint64_t>(law(kp)));
    SinCos sc = sincos16(phi >> 16);
    wr_en = true;
    wr_addr = kp & 255;
    wr_re = sc.c;
    wr_im = sc.s;
  }
  if (st_ == kStep && req_sent_) swap_req = true;
}

void Cdg::plan_step(int step_max) {
  int diff = target_ - sts_cd_current;
  if (scan_ && !final_load_) {
    next_ = cand_;
  } else if (final_load_) {
    next_ = best_;
  } else if (step_max <= 0 || (diff >= 0 ? diff : -diff) <= step_max) {
    next_ = target_;
  } else if (diff > step_max) {
    next_ = sts_cd_current + step_max;
  } else {
    next_ = sts_cd_current - step_max;
  }
  g_ = g_of(next_);
  st_ = kStep;
  rel_ = 0;
  req_sent_ = false;
}

void Cdg::clock(const CdgIn &in) {
  const i64 c = cyc_;
  bool plan_now = false;
  int16_t step_max = static_cast<int16_t>(in.cd_step_max);

  // metric window, which runs alongside the fill of the next candidate
  const bool window_busy = window_;
  bool judged = false;
  tone_counted = false;
  if (window_) {
    if (settle_left_ > 0) {
      settle_left_--;
    } else if (dwell_left_ > 0) {
      if (in.tone_valid) {
        tone_counted = true;
        window_cd = sts_cd_current;
        uint64_t m = static_cast<uint64_t>(metric_) + static_cast<uint32_t>(in.tone_mag & 0xffff);
        metric_ = m > 0xffffffffull ? 0xffffffffu : static_cast<uint32_t>(m);
      }
      dwell_left_--;
    } else {
      if (!have_best_ || metric_ > best_metric_) {
        have_best_ = true;
        best_metric_ = metric_;
        best_ = sts_cd_current;
        sts_scan_best = best_;
      }
      window_ = false;
      judged = true;
    }
  }

  switch (st_) {
    case kIdle:
      if (in.cd_load) {
        target_ = static_cast<int16_t>(in.cd_target);
        sts_busy = true;
        st_ = kPlan;
      } else if (in.scan_go) {
        scan_ = true;
        final_load_ = false;
        have_best_ = false;
        scan_stop_ = static_cast<int16_t>(in.scan_stop);
        scan_step_ = static_cast<int16_t>(in.scan_step);
        scan_dwell_ = in.scan_dwell & 0xffff;
        cand_ = static_cast<int16_t>(in.scan_start);
        sts_scan_busy = true;
        sts_busy = true;
        sts_scan_done = false;
        st_ = kPlan;
      }
      break;
    case kPlan:
      plan_now = true;
      break;
    case kStep:
      if (!scan_ && in.cd_load) target_ = static_cast<int16_t>(in.cd_target);
      if (req_sent_) {
        st_ = kWaitAck;
      } else if (rel_ >= 261 && !window_busy && (gap_ok_ || c - last_ack_ >= (in.cd_step_gap & 0xffff))) {
        req_sent_ = true;  // request shows in the next cycle
      }
      rel_++;
      break;
    case kWaitAck:
      if (!scan_ && in.cd_load) target_ = static_cast<int16_t>(in.cd_target);
      if (in.swap_ack) {
        sts_cd_current = next_;
        if (scan_ && !final_load_) {
          window_ = true;
          settle_left_ = settle(p_) - 1;
          dwell_left_ = scan_dwell_;
          metric_ = 0;
          int nxt = cand_ + scan_step_;
          bool done = scan_step_ == 0 || (scan_step_ > 0 ? nxt > scan_stop_ : nxt < scan_stop_);
          if (done) {
            final_load_ = true;
            st_ = kDwell;
          } else {
            cand_ = nxt;
            st_ = kPlan;
          }
        } else if (scan_) {
          sts_scan_best = best_;
          sts_scan_done = true;
          sts_busy = false;
          sts_scan_busy = false;
          scan_ = false;
          final_load_ = false;
          st_ = kIdle;
        } else if (next_ == target_) {
          sts_busy = false;
          st_ = kIdle;
        } else {
          st_ = kPlan;
        }
      }
      break;
    case kDwell:
      if (judged) st_ = kPlan;
      break;
  }

  if (in.swap_ack) {
    gap_ok_ = false;
    last_ack_ = c;
  }

  if (plan_now) {
    plan_step(step_max);
    rel_ = 1;  // the planning cycle is step cycle 0
    if (!scan_ && in.cd_load) target_ = static_cast<int16_t>(in.cd_target);
  }
  cyc_++;
}

}  // namespace sbr_model
