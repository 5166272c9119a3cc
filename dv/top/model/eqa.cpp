#include "eqa.h"

#include <algorithm>
#include <cstdlib>

namespace sbr::model {

namespace {

int64_t clamp(int64_t v, int64_t lo, int64_t hi) { return std::min(std::max(v, lo), hi); }

}  // namespace

Adaptation::Adaptation(int p, int ntaps)
    : p_(p), w_(p + 1), ntaps_(ntaps), ne_(p / 8 + 1), active_ntaps_(ntaps) {
  lv_ = 0;
  while ((1 << lv_) < ne_) ++lv_;
  for (auto &h : history_) h.assign(ntaps - 2, 0);
  store_.resize(64);
  spike();
}

void Adaptation::spike() {
  acc_.assign(8 * ntaps_, 8192);
  const int c = (ntaps_ - 1) / 2;
  acc_[2 * (0 * ntaps_ + c)] = 4202496;
  acc_[2 * (3 * ntaps_ + c)] = 4202496;
}

int Adaptation::slots(uint32_t tag, std::vector<int> &lanes) const {
  lanes.clear();
  const int m0 = static_cast<int>((8 - (tag & 7)) & 7);
  for (int m = m0; m < w_; m += 8) lanes.push_back(m);
  return static_cast<int>(lanes.size());
}

void Adaptation::update(const Block &b, int64_t t) {
  const Stored &s = store_[static_cast<size_t>(b.entry)];
  if (s.tag != b.tag) return;
  if (b.dd && (!s.y_written || s.y_tag != b.fb_tag)) return;
  std::vector<int> lanes;
  const int n = slots(b.tag, lanes);

  // conjugated errors per slot and output polarization
  std::vector<std::array<int64_t, 4>> c(static_cast<size_t>(n));
  for (int j = 0; j < n; ++j) {
    for (int pol = 0; pol < 2; ++pol) {
      const int64_t yi = s.y[j][2 * pol], yq = s.y[j][2 * pol + 1];
      int64_t cre, cim;
      if (b.dd) {
        cre = 4 * (yi - b.d[j][2 * pol]);
        cim = 4 * (b.d[j][2 * pol + 1] - yq);
      } else {
        const int64_t p = yi * yi + yq * yq;
        int64_t r = 262144;
        if (s.mod == 1) {
          if (mode_of_block_ == 1)
            r = 346030;
          else
            r = p < 157287 ? 52429 : (p < 367002 ? 262144 : 471859);
        }
        const int64_t e = (p - r + 256) >> 9;
        cre = clamp((e * yi + 64) >> 7, -32767, 32767);
        cim = clamp((e * (-yq) + 64) >> 7, -32767, 32767);
      }
      c[j][2 * pol] = cre;
      c[j][2 * pol + 1] = cim;
    }
  }

  // blind blocks take a step four times larger than the committed one
  const int shift = b.dd ? s.mu : std::max(s.mu - 2, 0);
  const int centre = (ntaps_ - 1) / 2;
  const int half = active_ntaps_ / 2;
  for (int f = 0; f < 4; ++f) {
    const int err = f / 2, inp = f % 2;
    for (int tap = 0; tap < ntaps_; ++tap) {
      int64_t &are = acc_[2 * (f * ntaps_ + tap)];
      int64_t &aim = acc_[2 * (f * ntaps_ + tap) + 1];
      if (std::abs(tap - centre) > half) {
        are = aim = 8192;
        continue;
      }
      int64_t ure = 0, uim = 0;
      for (int j = 0; j < n; ++j) {
        const int64_t cr = c[j][2 * err], ci = c[j][2 * err + 1];
        const int64_t xr = s.x[j * ntaps_ + tap][inp][0], xi = s.x[j * ntaps_ + tap][inp][1];
        ure += cr * xr - ci * xi;
        uim += cr * xi + ci * xr;
      }
      const int64_t rnd = shift > 0 ? int64_t{1} << (shift - 1) : 0;
      const int64_t dre = clamp((ure + rnd) >> shift, -(int64_t{1} << 24), (int64_t{1} << 24) - 1);
      const int64_t dim = clamp((uim + rnd) >> shift, -(int64_t{1} << 24), (int64_t{1} << 24) - 1);
      are = clamp(are - dre, -8372224, 8388607);
      aim = clamp(aim + dim, -8372224, 8388607);
    }
  }
  std::vector<int> taps(acc_.size());
  for (size_t i = 0; i < acc_.size(); ++i) taps[i] = static_cast<int>(acc_[i] >> 14);
  loads_.emplace_back(t + 9 + lv_, taps);

  // error power of slot 0
  int64_t q = 0;
  for (int k = 0; k < 4; ++k) {
    const int64_t v = c[0][k] >> 4;
    q += v * v;
  }
  period_sum_ += q >> 6;
  if (++period_blocks_ == 1024) {
    const int64_t a = std::min<int64_t>(65535, period_sum_ >> 5);
    err_power_ = static_cast<int>(a);
    if (have_prev_) {
      const int64_t prev = prev_power_;
      if (std::llabs(a - prev) <= (prev >> 3)) {
        if (a <= 16384 && ++stable_ >= 3) converged_ = true;
      } else {
        stable_ = 0;
      }
      if (a > prev + (prev >> 1)) converged_ = false;
    }
    have_prev_ = true;
    prev_power_ = a;
    period_sum_ = 0;
    period_blocks_ = 0;
  }
}

EqaOutputs Adaptation::step(const EqaInputs &in) {
  const int64_t t = cycle_;
  EqaOutputs out;
  out.cmt_ack = ack_next_;
  ack_next_ = false;

  // loads due now
  while (!loads_.empty() && loads_.front().first <= t) {
    if (loads_.front().first == t) {
      out.taps_load = true;
      out.taps = loads_.front().second;
    }
    loads_.pop_front();
  }

  if (in.init) {
    spike();
    blocks_.clear();
    loads_.clear();
    loads_.emplace_back(t + 1, std::vector<int>());
    for (size_t i = 0; i < acc_.size(); ++i) loads_.back().second.push_back(static_cast<int>(acc_[i] >> 14));
    converged_ = false;
    stable_ = 0;
    have_prev_ = false;
    period_sum_ = 0;
    period_blocks_ = 0;
  }

  // commit pulses of this cycle act on the input beat of the previous cycle and later
  if (in.cmt_now) {
    active_ntaps_ = in.cmt_ntaps;
    active_mu_ = in.cmt_mu;
    active_mod_ = in.cmt_mod;
    pending_ = false;
  }
  if (in.cmt_valid) {
    pending_ = true;
    pending_frame_ = in.cmt_frame;
    pending_ntaps_ = in.cmt_ntaps;
    pending_mu_ = in.cmt_mu;
    pending_mod_ = in.cmt_mod;
  }
  while (!pending_in_.empty() && pending_in_.front().first <= t) {
    EqaInputs beat = pending_in_.front().second;
    pending_in_.pop_front();
    if (pending_ && beat.grid_valid) {
      const uint32_t offset = beat.tr_index - beat.grid_start;
      const uint16_t frame = static_cast<uint16_t>(beat.grid_frame + ((offset >> 12) & 0xffff));
      if (static_cast<uint16_t>(frame - pending_frame_) < 0x8000) {
        active_ntaps_ = pending_ntaps_;
        active_mu_ = pending_mu_;
        active_mod_ = pending_mod_;
        pending_ = false;
        ack_next_ = true;
      }
    }
    Stored s;
    s.tag = beat.tr_index;
    s.mu = active_mu_;
    s.mod = active_mod_;
    std::array<std::vector<int>, 4> window;
    for (int lane = 0; lane < 4; ++lane) {
      window[lane] = history_[lane];
      window[lane].insert(window[lane].end(), beat.tr[lane].begin(), beat.tr[lane].end());
      history_[lane].assign(window[lane].begin() + 2 * w_, window[lane].begin() + 2 * w_ + (ntaps_ - 2));
    }
    std::vector<int> lanes;
    slots(s.tag, lanes);
    s.x.resize(lanes.size() * ntaps_);
    for (size_t j = 0; j < lanes.size(); ++j)
      for (int tap = 0; tap < ntaps_; ++tap) {
        const int k = 2 * lanes[j] + ntaps_ - 1 - tap;
        for (int pol = 0; pol < 2; ++pol)
          s.x[j * ntaps_ + tap][pol] = {window[2 * pol][k], window[2 * pol + 1][k]};
      }
    store_[static_cast<size_t>(in_entry_)] = s;
    in_entry_ = (in_entry_ + 1) & 63;
  }
  if (in.tr_valid) pending_in_.emplace_back(t + 1, in);

  // equalizer output beat: store the error symbols, and a CMA or RDE block reads five cycles later
  if (in.eq.valid) {
    Stored &s = store_[static_cast<size_t>(out_entry_)];
    std::vector<int> lanes;
    slots(in.eq.index, lanes);
    s.y.assign(lanes.size(), {0, 0, 0, 0});
    for (size_t j = 0; j < lanes.size(); ++j)
      for (int k = 0; k < 4; ++k) s.y[j][k] = in.eq.lanes[k][lanes[j]];
    s.y_tag = in.eq.index;
    s.y_written = true;
    if (in.mode == 1 || in.mode == 2) {
      Block b;
      b.read_cycle = t + 5;
      b.dd = false;
      b.tag = in.eq.index;
      b.entry = out_entry_;
      b.mode = in.mode;
      blocks_.push_back(b);
    }
    out_entry_ = (out_entry_ + 1) & 63;
  }
  if (in.fb.valid) {
    if (in.mode == 3) {
      Block b;
      b.read_cycle = t + 1;
      b.dd = true;
      b.tag = in.fb.index;
      b.fb_tag = in.fb.index;
      b.entry = fb_entry_;
      std::vector<int> lanes;
      slots(in.fb.index, lanes);
      b.d.assign(lanes.size(), {0, 0, 0, 0});
      for (size_t j = 0; j < lanes.size(); ++j)
        for (int k = 0; k < 4; ++k) b.d[j][k] = in.fb.lanes[k][lanes[j]];
      blocks_.push_back(b);
    }
    fb_entry_ = (fb_entry_ + 1) & 63;
  }

  // reads of this cycle: a DD block wins over a CMA or RDE block
  const Block *dd = nullptr;
  const Block *blind = nullptr;
  for (const auto &b : blocks_)
    if (b.read_cycle == t) (b.dd ? dd : blind) = &b;
  const Block *use = dd ? dd : blind;
  if (use && !in.init) {
    mode_of_block_ = use->mode;
    update(*use, t);
  }
  while (!blocks_.empty() && blocks_.front().read_cycle <= t) blocks_.pop_front();
  std::deque<Block> keep;
  for (auto &b : blocks_)
    if (b.read_cycle > t) keep.push_back(b);
  blocks_.swap(keep);

  out.err_power = err_power_;
  out.converged = converged_;
  ++cycle_;
  return out;
}

}  // namespace sbr::model
