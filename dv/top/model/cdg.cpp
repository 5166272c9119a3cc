#include "cdg.h"

#include "prim.h"

namespace sbr::model {

namespace {

constexpr int64_t kCq = 64964331;

}  // namespace

CdgOutputs CoefGen::step(const CdgInputs &in) {
  const int64_t t = cycle_;
  CdgOutputs out;

  // the cycle after an acknowledge shows the new setting and ends the load or plans the next step
  if (finish_pending_) {
    finish_pending_ = false;
    current_ = next_;
    state_ = kIdle;
    if (next_ == target_) {
      busy_ = false;
    } else {
      plan_pending_ = true;
      plan_ = t;
    }
  }

  if (plan_pending_ && plan_ == t) {
    plan_pending_ = false;
    const int diff = target_ - current_;
    const int step = static_cast<int16_t>(in.step_max);
    if (step <= 0 || (diff <= step && diff >= -step))
      next_ = target_;
    else
      next_ = diff > step ? current_ + step : current_ - step;
    const int64_t g = (static_cast<int64_t>(static_cast<int16_t>(next_)) * kCq + (1 << 15)) >> 16;
    const uint32_t gu = static_cast<uint32_t>(g);
    phi_ = gu << 14;
    delta_ = gu - (gu << 8);
    g2_ = 2 * gu;
    state_ = kFill;
    fill_start_ = t;
  }

  if (state_ == kFill || state_ == kWaitGap) {
    const int64_t k = t - fill_start_ - 4;
    const int64_t wk = t - fill_start_ - 6;
    if (wk >= 0 && wk < 256) {
      const Cplx cs = sincos(issued_[wk & 1] >> 16);
      out.wr_en = true;
      out.wr_addr = issued_bin_[wk & 1];
      out.wr_re = static_cast<int>(cs.re);
      out.wr_im = static_cast<int>(cs.im);
    }
    if (k >= 0 && k < 256) {
      issued_[k & 1] = phi_;
      issued_bin_[k & 1] = static_cast<int>((k + 128) & 0xff);
      phi_ += delta_;
      delta_ += g2_;
    }
    if (t >= fill_start_ + 261 && t - last_ack_ >= in.step_gap) {
      state_ = kWaitAck;
      request_at_ = t + 1;
    }
  } else if (state_ == kWaitAck) {
    if (t == request_at_) out.swap_req = true;
    if (in.swap_ack && t > request_at_) {
      last_ack_ = t;
      finish_pending_ = true;
    }
  }

  out.cd_current = current_;
  out.busy = busy_;

  // a load pulse latches the target; the first step is planned in the next cycle
  if (in.load) {
    target_ = static_cast<int16_t>(in.target);
    if (!busy_) {
      busy_ = true;
      plan_pending_ = true;
      plan_ = t + 1;
    }
  }
  ++cycle_;
  return out;
}

}  // namespace sbr::model
