#include "eqa.h"

#include <algorithm>
#include <cmath>
#include <complex>

namespace sbr_model {

namespace {
constexpr i64 kAccMin = -8372224;
constexpr i64 kAccMax = 8388607;
constexpr i64 kZero = 8192;
}  // namespace

Eqa::Eqa(int p, int ntaps) : p_(p), w_(p + 1), ntaps_(ntaps) {
  campus_ = ntaps > 15;
  ne_ = p / 8 + 1;
  lv_ = ceil_log2(ne_);
  lp_ = p > 16 ? 1 : 0;
  mu_reset_ = 6 + ceil_log2(p / 8);
  reset();
}

void Eqa::reset() {
  cyc_ = 0;
  win_.init(ntaps_, w_);
  in_ctr_ = out_ctr_ = fb_ctr_ = 0;
  for (auto &e : in_store_) e = InEntry();
  for (auto &e : out_store_) e = OutEntry();
  acc_.assign(ntaps_, {});
  int c = (ntaps_ - 1) / 2;
  for (int t = 0; t < ntaps_; t++)
    for (int f = 0; f < 4; f++) acc_[t][f] = Cplx{kZero, kZero};
  acc_[c][0].re = i64(spike_tap(ntaps_)) * 16384 + kZero;
  acc_[c][3].re = acc_[c][0].re;
  active_n_ = ntaps_;
  zero_n_ = ntaps_;
  zero_n_at_.clear();
  active_mu_ = mu_reset_;
  active_mu_track_ = 10;
  active_mod_ = 0;
  pend_ = false;
  held_ = false;
  reads_.clear();
  updates_.clear();
  ackq_.clear();
  powers_.clear();
  judgements_.clear();
  div_thresh_prev_ = div_thresh_ = 0x4000;
  period_sum_ = 0;
  period_count_ = 0;
  period_all_dd_ = true;
  have_prev_ = false;
  periods_since_start_ = 0;
  stable_run_ = 0;
  snap_.clear();
  snap_valid_ = false;
  swap_hold_ = false;
  gain_ = 16384;
  dd_gain = 16384;
  scale_entry_ = -1;
  last_used_ = 0;
  last_shift = 0;
  period_ends = 0;
  period_power = 0;
  period_good = false;
  snapshots = 0;
  snapshot_period = 0;
  snap_at_ = rollback_at_ = no_snap_until_ = -1;
  sts_rollback_count = 0;
  evt_diverge = false;
  sts_sing_count = 0;
  evt_sing = false;
  sing_at_ = -1;
  sep_at_ = -1;
  kick_at_ = -1;
  kick_odd_ = false;
  kicks = 0;
  odd_kicks = 0;
  separation_verdicts = 0;
  window_cumulant = window_power = window_coherence = 0;
  window_mu = window_mv = window_qx = window_qy = window_kx = window_ky = 0;
  window_r = 0;
  shift_next_ = false;
  shift_skew_ = 0;
  rebuild_ = false;
  next_tag_ = 0;
  cd_held_ = 0;
  level_sum_ = 0;
  level_beats_ = 0;
  level_gap_ = false;
  level_shift_ = 0;
  level_at_.clear();
  level_set_ = false;
  init_seen_ = false;
  level_starts = 0;
  peak_pipe_.fill((ntaps_ - 1) / 2);
  rebuild_start_ = rebuild_end_ = -1;
  rebuild_write_ = false;
  rebuild_req_ = false;
  stale_req_ = false;
  ack_only_ = false;
  taken_skew_ = 0;
  rebuilt_.clear();
  rebuilds = 0;
  abandoned = 0;
  unjudged = 0;
  stale_shifts = 0;
  restored_rebuilds = 0;
  last_rollback_ = -1;
  align_ack = false;
  align_index = 0;
  restart_window();
  taps = spike_taps(ntaps_);
  taps_load = false;
  cmt_ack = false;
  sts_err_power = 0;
  sts_converged = false;
  power_ = 0;
  conv_ = false;
}

Cplx Eqa::blind_error(int mode, int mod, int yi, int yq) {
  i64 p = i64(yi) * yi + i64(yq) * yq;
  i64 r;
  if (mod == 0) {
    r = 262144;
  } else if (mode == 1) {
    r = 346030;
  } else {
    r = p < 157287 ? 52429 : (p < 367002 ? 262144 : 471859);
  }
  i64 e = (p - r + 256) >> 9;
  Cplx c;
  c.re = sat_sym((e * yi + 64) >> 7, 16);
  c.im = sat_sym((e * -i64(yq) + 64) >> 7, 16);
  return c;
}

Cplx Eqa::dd_error(int gi, int gq, int di, int dq) { return Cplx{4 * i64(gi - di), 4 * i64(dq - gq)}; }

int Eqa::step_shift(bool tracking, int mod, int mu, int mu_track, int ntaps) {
  if (!tracking) return mu;
  if (mod == 0) return mu_track;
  const int lead = ntaps > 15 ? 1 : 2;
  return std::max(mu_track - lead, std::min(mu, mu_track));
}

int Eqa::level_class(i64 mean_square) {
  if (mean_square >= 46341) return 2;
  if (mean_square >= 23170) return 1;
  if (mean_square >= 11585) return 0;
  return -1;
}

// first tap of the largest L1 magnitude over xx and xy
int Eqa::x_peak() const {
  int best = -1, at = 0;
  for (int tp = 0; tp < ntaps_; tp++) {
    const i64 v = std::abs(acc_[tp][0].re >> 14) + std::abs(acc_[tp][0].im >> 14) + std::abs(acc_[tp][1].re >> 14) +
                  std::abs(acc_[tp][1].im >> 14);
    if (v > best) {
      best = static_cast<int>(v);
      at = tp;
    }
  }
  return at;
}

int Eqa::matched_tap(int ntaps, int d) {
  static const int k15[8] = {139, 83, -7, -24, 6, 11, -5, -5};
  static const int k31[16] = {269, 160, -13, -47, 12, 22, -10, -10, 7, 3, -4, 0, 2, -2, 0, 2};
  if (d < 0 || d > (ntaps - 1) / 2) return 0;
  return ntaps == 15 ? k15[d] : k31[d];
}

int Eqa::start_gain(int n) {
  static const int gain[4] = {362, 256, 181, 128};
  return gain[n + 1];
}

int Eqa::scale_start(i64 v, int n) { return static_cast<int>(clamp((v * start_gain(n) + 128) >> 8, -511, 511)); }

void Eqa::matched_start(int n) {
  int c = (ntaps_ - 1) / 2;
  for (int t = 0; t < ntaps_; t++) {
    for (int f = 0; f < 4; f++) acc_[t][f] = Cplx{kZero, kZero};
    i64 m = i64(scale_start(matched_tap(ntaps_, t > c ? t - c : c - t), n)) * 16384 + kZero;
    acc_[t][0].re = m;
    acc_[t][3].re = m;
  }
}

namespace {

constexpr double kCdA = 2.3079967e-7;  // turns per ps/nm per bin^2

// (1/256) sum over k = -127..127 of w(k) exp(j 2 pi D A k^2) exp(j 2 pi k n / 256)
std::complex<double> cd_response(double cd, const std::vector<double> &weight, int n) {
  std::complex<double> v = 0;
  for (int k = -127; k <= 127; k++) {
    const double turns = cd * kCdA * k * k + k * n / 256.0;
    v += weight[k + 127] * std::polar(1.0, 2 * M_PI * (turns - std::floor(turns)));
  }
  return v / 256.0;
}

i64 round_clamp(double v, i64 limit) {
  return clamp(static_cast<i64>(std::round(v)), -limit, limit);
}

template <typename Table>
Table make_table(bool kernel) {
  std::vector<double> weight(255);
  for (int k = -127; k <= 127; k++) {
    double w = 0;
    if (kernel) {
      w = std::abs(k) <= 80 ? 1.0 : 0.0;
    } else {
      for (int n = -15; n <= 15; n++) w += Eqa::matched_tap(31, std::abs(n)) * std::cos(2 * M_PI * k * n / 256.0);
    }
    weight[k + 127] = w;
  }
  Table t;
  for (int i = 0; i < 32; i++)
    for (int d = 0; d < static_cast<int>(t[i].size()); d++) {
      const std::complex<double> v = kernel ? 2048.0 * cd_response(64.0 * i, weight, d) : cd_response(32.0 * i, weight, d);
      const i64 limit = kernel ? 2047 : 511;
      t[i][d] = Cplx{round_clamp(v.real(), limit), round_clamp(v.imag(), limit)};
    }
  return t;
}

}  // namespace

const CdStartTable &Eqa::start_table() {
  static const CdStartTable table = make_table<CdStartTable>(false);
  return table;
}

const CdKernelTable &Eqa::kernel_table() {
  static const CdKernelTable table = make_table<CdKernelTable>(true);
  return table;
}

int Eqa::cd_row(int cd) {
  const i64 a = std::abs(static_cast<i64>(sext(cd & 0xffff, 16)));
  return static_cast<int>(std::min<i64>((a + 16) >> 5, 31));
}

Cplx Eqa::start_tap(int cd, int d) {
  Cplx v = start_table()[cd_row(cd)][d];
  if (sext(cd & 0xffff, 16) < 0) v.im = -v.im;
  return v;
}

Cplx Eqa::kernel_tap(int cd, int d) {
  Cplx v = kernel_table()[cd_row(cd)][d];
  if (sext(cd & 0xffff, 16) < 0) v.im = -v.im;
  return v;
}

// conjugate-reversed X taps filtered with twice the inverse dispersion
void Eqa::rebuild_y(const std::vector<Cplx> &hxx, const std::vector<Cplx> &hxy, int cd, std::vector<Cplx> &hyx,
                    std::vector<Cplx> &hyy) {
  const int n = 31;
  std::vector<Cplx> gyx(n), gyy(n);
  for (int u = 0; u < n; u++) {
    gyx[u] = Cplx{-hxy[n - 1 - u].re, hxy[n - 1 - u].im};
    gyy[u] = Cplx{hxx[n - 1 - u].re, -hxx[n - 1 - u].im};
  }
  hyx.assign(n, Cplx{0, 0});
  hyy.assign(n, Cplx{0, 0});
  for (int t = 0; t < n; t++) {
    i64 vyx_re = 0, vyx_im = 0, vyy_re = 0, vyy_im = 0;
    for (int u = 0; u < n; u++) {
      const Cplx k = kernel_tap(cd, std::abs(t - u));
      vyx_re += gyx[u].re * k.re - gyx[u].im * k.im;
      vyx_im += gyx[u].re * k.im + gyx[u].im * k.re;
      vyy_re += gyy[u].re * k.re - gyy[u].im * k.im;
      vyy_im += gyy[u].re * k.im + gyy[u].im * k.re;
    }
    hyx[t] = Cplx{clamp((vyx_re + 1024) >> 11, -511, 511), clamp((vyx_im + 1024) >> 11, -511, 511)};
    hyy[t] = Cplx{clamp((vyy_re + 1024) >> 11, -511, 511), clamp((vyy_im + 1024) >> 11, -511, 511)};
  }
}

// campus start: the matched filter with the inverse dispersion of the setting
void Eqa::dispersion_start(int cd, int n) {
  int c = (ntaps_ - 1) / 2;
  for (int t = 0; t < ntaps_; t++) {
    for (int f = 0; f < 4; f++) acc_[t][f] = Cplx{kZero, kZero};
    const Cplx v = start_tap(cd, t > c ? t - c : c - t);
    const Cplx a{i64(scale_start(v.re, n)) * 16384 + kZero, i64(scale_start(v.im, n)) * 16384 + kZero};
    acc_[t][0] = a;
    acc_[t][3] = a;
  }
}

// campus singularity: the Y set is formed from the X taps of this cycle and written LR cycles later
void Eqa::start_rebuild() {
  std::vector<Cplx> hxx(ntaps_), hxy(ntaps_), hyx, hyy;
  for (int t = 0; t < ntaps_; t++) {
    hxx[t] = Cplx{acc_[t][0].re >> 14, acc_[t][0].im >> 14};
    hxy[t] = Cplx{acc_[t][1].re >> 14, acc_[t][1].im >> 14};
  }
  rebuild_y(hxx, hxy, cd_held_, hyx, hyy);
  rebuilt_.assign(ntaps_, {});
  for (int t = 0; t < ntaps_; t++) rebuilt_[t] = {hyx[t], hyy[t]};
  rebuild_start_ = cyc_;
  rebuild_end_ = cyc_ + kRebuildCycles;
  rebuild_write_ = true;
  rebuild_req_ = rebuild_;
}

void Eqa::zero_inactive() {
  for (int t = 0; t < ntaps_; t++)
    if (!tap_active(t, ntaps_, zero_n_))
      for (int f = 0; f < 4; f++) acc_[t][f] = Cplx{kZero, kZero};
}

// the lagging output advances by a symbols, and above R the leading one is delayed by b
void Eqa::shift_taps(int d) {
  if (d == 0 || d > 7 || d < -7) return;
  const int mag = d > 0 ? d : -d;
  const int reach = (ntaps_ - 1) / 4;
  const int a = mag <= reach ? mag : (mag + 1) >> 1;
  const int b = mag <= reach ? 0 : mag >> 1;
  const int lag = d > 0 ? 2 : 0;
  const int lead = d > 0 ? 0 : 2;
  for (int f = lag; f < lag + 2; f++)
    for (int t = 0; t < ntaps_; t++) acc_[t][f] = t + 2 * a < ntaps_ ? acc_[t + 2 * a][f] : Cplx{kZero, kZero};
  if (b == 0) return;
  for (int f = lead; f < lead + 2; f++)
    for (int t = ntaps_ - 1; t >= 0; t--) acc_[t][f] = t >= 2 * b ? acc_[t - 2 * b][f] : Cplx{kZero, kZero};
}

void Eqa::apply(const Update &u) {
  if (!u.restore) {
    for (int t = 0; t < ntaps_; t++)
      for (int f = 0; f < 4; f++) {
        acc_[t][f].re = clamp(acc_[t][f].re - u.delta[t][f].re, kAccMin, kAccMax);
        acc_[t][f].im = clamp(acc_[t][f].im + u.delta[t][f].im, kAccMin, kAccMax);
      }
  }
  // the zeroing of inactive taps in the write cycle overrides a block update
  if (!u.restore) zero_inactive();
  for (int t = 0; t < ntaps_; t++)
    for (int f = 0; f < 4; f++) taps[t][f] = Cplx{acc_[t][f].re >> 14, acc_[t][f].im >> 14};
}

// a used block reaches the error power in cycle r + 4 + lp_ and the 8192 / P-th closes the period
void Eqa::add_power(const Power &v) {
  // a block of another error type than the last used one opens a new period without b, and the
  // flag keeps its value because this is not a flush
  if (last_used_ != 0 && v.kind != last_used_) {
    period_sum_ = 0;
    period_count_ = 0;
    period_all_dd_ = true;
    have_prev_ = false;
    periods_since_start_ = 0;
  }
  last_used_ = v.kind;
  period_sum_ += v.v;
  period_all_dd_ = period_all_dd_ && v.kind == 3;
  if (++period_count_ < 8192 / p_) return;
  i64 a = period_sum_ >> 5;
  if (a > 65535) a = 65535;
  Judgement j;
  j.a = a;
  j.b = power_;
  j.have_prev = have_prev_;
  j.rise_test = periods_since_start_ >= 3;
  j.all_dd = period_all_dd_;
  j.qam = v.qam;
  judgements_[cyc_ + 2] = j;
  power_ = static_cast<int>(a);
  have_prev_ = true;
  if (periods_since_start_ < 3) periods_since_start_++;
  period_sum_ = 0;
  period_count_ = 0;
  period_all_dd_ = true;
}

// half sum and difference of the X and Y filters at tap precision, Y turned by j in an odd kick
void Eqa::kick_taps() {
  for (int tp = 0; tp < ntaps_; tp++)
    for (int f = 0; f < 2; f++) {
      const i64 xr = acc_[tp][f].re >> 14, xi = acc_[tp][f].im >> 14;
      const i64 yr = acc_[tp][f + 2].re >> 14, yi = acc_[tp][f + 2].im >> 14;
      Cplx x, y;
      if (kick_odd_) {
        x = Cplx{(xr - yi) >> 1, (xi + yr) >> 1};
        y = Cplx{(yr - xi) >> 1, (yi + xr) >> 1};
      } else {
        x = Cplx{(xr + yr) >> 1, (xi + yi) >> 1};
        y = Cplx{(yr - xr) >> 1, (yi - xi) >> 1};
      }
      acc_[tp][f] = Cplx{x.re * 16384 + kZero, x.im * 16384 + kZero};
      acc_[tp][f + 2] = Cplx{y.re * 16384 + kZero, y.im * 16384 + kZero};
    }
}

void Eqa::judge(const Judgement &j, bool init) {
  if (j.have_prev) {
    i64 d = j.a - j.b;
    if (d < 0) d = -d;
    const i64 limit = j.qam ? 12288 : 20480;
    if (d <= (j.b >> 2) && j.a <= limit) {
      stable_run_ = stable_run_ < 3 ? stable_run_ + 1 : 3;
    } else {
      stable_run_ = 0;
    }
    // a blind plateau on outputs close to an even mixture kicks the taps instead of converging
    const bool plateau = stable_run_ == 3;
    const bool rollback = j.a > div_thresh_prev_ && snap_valid_;
    if (plateau && sep_.deep && !conv_ && !j.all_dd && !rollback && !init) {
      kick_at_ = cyc_ + 1;
      kick_odd_ = sep_.odd;
    }
    if (plateau && sep_.separated) conv_ = true;
    if (j.rise_test && j.a > j.b + (j.b >> 1)) conv_ = false;
  } else {
    stable_run_ = 0;
  }
  if (verdict_clears()) conv_ = false;
  period_ends++;
  period_power = static_cast<int>(j.a);
  period_good = conv_ && j.a <= div_thresh_prev_;
  if (conv_ && j.a <= div_thresh_prev_ && !swap_hold_) snap_at_ = cyc_ + 1;
  if (j.a > div_thresh_prev_ && snap_valid_ && !init) rollback_at_ = cyc_ + 1;
  swap_hold_ = false;

  if (j.all_dd) gain_ = j.a >= 8192 ? 8192 : 16384 - j.a;
}

// seq_eqa_init, a rollback or a singularity: blocks in flight and the period restart
void Eqa::flush() {
  reads_.clear();
  updates_.clear();
  powers_.erase(powers_.lower_bound(cyc_), powers_.end());
  judgements_.erase(judgements_.upper_bound(cyc_), judgements_.end());
  conv_ = false;
  stable_run_ = 0;
  period_sum_ = 0;
  period_count_ = 0;
  period_all_dd_ = true;
  last_used_ = 0;
  have_prev_ = false;
  periods_since_start_ = 0;
  restart_window();
}

void Eqa::present(bool init) {
  init = init || level_start(cyc_);
  sts_err_power = power_;
  sts_converged = conv_;
  taps_load = false;
  evt_diverge = rollback_at_ == cyc_;
  const bool kicking = kick_at_ == cyc_;
  if (sing_at_ == cyc_ && (evt_diverge || kicking)) sing_at_ = -1;
  // a verdict formed in a rebuild window is dropped
  if (sing_at_ == cyc_ && campus_ && in_rebuild(cyc_ - 1)) sing_at_ = -1;
  evt_sing = sing_at_ == cyc_;
  // a shift request waits out a rebuild window
  const bool window = campus_ && in_rebuild(cyc_);
  const bool take = shift_next_ && !evt_diverge && !kicking && !evt_sing && !window;
  // the first request after a detected window moves nothing, because it was raised on the old Y output
  taken_skew_ = stale_req_ ? 0 : shift_skew_;
  align_ack = take;
  align_index = next_tag_;
  // a request for one source is a singularity taken in the shift cycle
  rebuild_ = take && taken_skew_ == -kAlignOneSource;
  evt_sing = evt_sing || rebuild_;
  // in campus a code -8 rebuild is acknowledged at its write, or by seq_eqa_init that ends it
  ack_only_ = false;
  if (campus_) {
    if (rebuild_) align_ack = ack_only_ = init;
    const bool pending = window && rebuild_req_ && rebuild_write_;
    if (pending && (cyc_ == rebuild_end_ || init)) {
      align_ack = true;
      ack_only_ = true;
    }
  }
  auto it = updates_.find(cyc_);
  if (it != updates_.end()) {
    apply(it->second);
    taps_load = true;
    updates_.erase(it);
  }
  cmt_ack = ackq_.count(cyc_) > 0;
  ackq_.erase(cyc_);
}

void Eqa::clock(const EqaIn &in) {
  const i64 t = cyc_;
  if (sep_at_ == t) {
    sep_ = sep_next_;
    sep_at_ = -1;
    separation_verdicts++;
  }
  const int peak_now = campus_ ? (ntaps_ - 1) / 2 : x_peak();
  // the first level after an initialization initializes again with the new n
  const bool restart = level_start(t);
  const bool init = in.init || restart;
  if (restart) level_starts++;
  auto lv = level_at_.find(t);
  if (lv != level_at_.end()) {
    level_shift_ = lv->second;
    level_at_.erase(lv);
    level_set_ = true;
  }
  div_thresh_prev_ = div_thresh_;
  div_thresh_ = in.div_thresh & 0xffff;
  auto zn = zero_n_at_.find(t);
  if (zn != zero_n_at_.end()) {
    zero_n_ = zn->second;
    zero_n_at_.erase(zn);
  }

  // configuration on the tr stream, as in the equalizer
  if (in.cmt->now) {
    active_n_ = in.cmt->ntaps;
    active_mu_ = in.cmt->mu;
    active_mu_track_ = in.cmt->mu_track;
    active_mod_ = in.cmt->mod;
    pend_ = false;
    zero_n_at_.erase(zero_n_at_.upper_bound(t), zero_n_at_.end());
    zero_n_at_[t + 1] = in.cmt->ntaps;
  }
  if (in.cmt->valid) {
    pend_ = true;
    pend_frame_ = in.cmt->frame;
    pend_n_ = in.cmt->ntaps;
    pend_mu_ = in.cmt->mu;
    pend_mu_track_ = in.cmt->mu_track;
    pend_mod_ = in.cmt->mod;
  }
  if (held_) {
    const TrBeat &b = held_beat_;
    if (held_grid_.valid && pend_) {
      uint32_t off = b.index - held_grid_.start;
      uint16_t fr = static_cast<uint16_t>(held_grid_.frame + ((off >> 12) & 0xffff));
      if (static_cast<uint16_t>(fr - pend_frame_) < 0x8000) {
        active_n_ = pend_n_;
        active_mu_ = pend_mu_;
        active_mu_track_ = pend_mu_track_;
        active_mod_ = pend_mod_;
        pend_ = false;
        ackq_[t - 1 + 3] = true;
        zero_n_at_[t - 1 + 3] = pend_n_;
      }
    }
    std::array<std::vector<int>, 4> win = win_.take(b);
    InEntry &e = in_store_[in_ctr_];
    in_ctr_ = (in_ctr_ + 1) & 63;
    e.tag = b.index;
    e.mu = active_mu_;
    e.mu_track = active_mu_track_;
    e.mod = active_mod_;
    e.x.assign(ne_, std::vector<std::array<Cplx, 2>>(ntaps_));
    int m0 = static_cast<int>((0u - b.index) & 7u);
    for (int j = 0; j < ne_; j++) {
      int m = m0 + 8 * j;
      for (int tp = 0; tp < ntaps_; tp++) {
        if (m > w_ - 1) {
          e.x[j][tp] = {Cplx{0, 0}, Cplx{0, 0}};
          continue;
        }
        int k = 2 * m + ntaps_ - 1 - tp;
        e.x[j][tp][0] = Cplx{win[0][k], win[1][k]};
        e.x[j][tp][1] = Cplx{win[2][k], win[3][k]};
      }
    }
    held_ = false;
  }
  if (in.tr->valid) {
    held_ = true;
    held_beat_ = *in.tr;
    held_grid_ = *in.grid;
  }
  // output and decision beats
  if (in.eq->valid) {
    int entry = out_ctr_;
    out_ctr_ = (out_ctr_ + 1) & 63;
    OutEntry &o = out_store_[entry];
    o.tag = in.eq->index;
    o.y.assign(ne_, {Cplx{0, 0}, Cplx{0, 0}});
    int m0 = static_cast<int>((0u - in.eq->index) & 7u);
    for (int j = 0; j < ne_; j++) {
      int m = m0 + 8 * j;
      if (m > w_ - 1) continue;
      o.y[j][0] = Cplx{in.eq->xi[m], in.eq->xq[m]};
      o.y[j][1] = Cplx{in.eq->yi[m], in.eq->yq[m]};
    }
    scale_entry_ = entry;
    if (in.mode != 0) {
      i64 ar = in.eq->xi[m0] >> 4, ai = in.eq->xq[m0] >> 4;
      i64 br = in.eq->yi[m0] >> 4, bi = in.eq->yq[m0] >> 4;
      sing_cre_ += ar * br + ai * bi;
      sing_cim_ += ai * br - ar * bi;
      sing_px_ += ar * ar + ai * ai;
      sing_py_ += br * br + bi * bi;
      if (++sing_beats_ == 1024) {
        i64 cre = sing_cre_ >> 10, cim = sing_cim_ >> 10, px = sing_px_ >> 10, py = sing_py_ >> 10;
        if (2 * (cre * cre + cim * cim) > px * py) sing_at_ = t + 8;
        restart_sing();
      }

      // separation: cross and auto cumulants of the two outputs over 256 beats
      const i64 u = ar * ar + ai * ai, v = br * br + bi * bi;
      const i64 pre = ar * br + ai * bi, pim = ai * br - ar * bi;
      sep_u_ += u;
      sep_v_ += v;
      sep_uu_ += u * u;
      sep_vv_ += v * v;
      sep_uv_ += u * v;
      sep_cre_ += pre;
      sep_cim_ += pim;
      sep_mre_ += ar * br - ai * bi;
      sep_mim_ += ar * bi + ai * br;
      sep_w_ += pre * pre - pim * pim;
      if (++sep_beats_ == 256) {
        const i64 mu = sep_u_ >> 8, mv = sep_v_ >> 8;
        const i64 power = mu * mv;
        const i64 cre = sep_cre_ >> 8, cim = sep_cim_ >> 8, mre = sep_mre_ >> 8, mim = sep_mim_ >> 8;
        const i64 cum = (sep_uv_ >> 8) - (cre * cre + cim * cim + mre * mre) - (mim * mim + power);
        const i64 qx = sep_uu_ >> 8, qy = sep_vv_ >> 8;
        const i64 kx = qx - 2 * mu * mu, ky = qy - 2 * mv * mv;
        const bool coherent = 2 * (cre * cre + cim * cim) > power;
        sep_next_.settled = 2 * qx < 3 * mu * mu && 2 * qy < 3 * mv * mv;
        sep_next_.separated = sep_next_.settled && 8 * cum >= kx + ky;
        // deep: 2 K / (Kx + Ky) above 5/8 and a mean auto cumulant below -1/8 of the power
        sep_next_.deep = 16 * cum < 5 * (kx + ky) && 4 * (kx + ky) + mu * mu + mv * mv < 0 && !coherent;
        // r < 0 where the even kick separates an even mixture, r >= 0 where the odd one does
        const i64 r = (sep_w_ >> 8) - 2 * (cre * cre - cim * cim);
        sep_next_.odd = r >= 0;
        window_r = r;
        window_cumulant = cum;
        window_power = power;
        window_coherence = cre * cre + cim * cim;
        window_mu = mu;
        window_mv = mv;
        window_qx = qx;
        window_qy = qy;
        window_kx = kx;
        window_ky = ky;
        sep_at_ = t + 8;
        sep_beats_ = 0;
        sep_u_ = sep_v_ = sep_uu_ = sep_vv_ = sep_uv_ = sep_cre_ = sep_cim_ = sep_mre_ = sep_mim_ = sep_w_ = 0;
      }
    }
    if (in.mode == 1 || in.mode == 2) {
      Read r;
      r.kind = in.mode;
      r.entry = entry;
      r.tag = in.eq->index;
      if (!reads_.count(t + 5)) reads_[t + 5] = r;
    }
  }
  if (in.fb->valid) {
    int entry = fb_ctr_;
    fb_ctr_ = (fb_ctr_ + 1) & 63;
    if (in.mode == 3) {
      Read r;
      r.kind = 3;
      r.track = in.track;
      r.entry = entry;
      r.tag = in.fb->index;
      r.d.assign(ne_, {Cplx{0, 0}, Cplx{0, 0}});
      int m0 = static_cast<int>((0u - in.fb->index) & 7u);
      for (int j = 0; j < ne_; j++) {
        int m = m0 + 8 * j;
        if (m > w_ - 1) continue;
        r.d[j][0] = Cplx{in.fb->xi[m], in.fb->xq[m]};
        r.d[j][1] = Cplx{in.fb->yi[m], in.fb->yq[m]};
      }
      reads_[t + 1] = r;  // a decision block wins over a blind block read in the same cycle
    }
  }

  // read of a block
  auto rd = reads_.find(t);
  if (rd != reads_.end()) {
    const Read &r = rd->second;
    const InEntry &ie = in_store_[r.entry];
    const OutEntry &oe = out_store_[r.entry];
    bool ok = ie.tag == r.tag && !ie.x.empty() && !oe.y.empty();
    if (r.kind == 3) ok = ok && oe.tag == r.tag;
    if (!ok) {
      skipped_blocks++;
    } else {
      used_blocks++;
      std::vector<std::array<Cplx, 2>> c(ne_);
      int m0 = static_cast<int>((0u - r.tag) & 7u);
      for (int j = 0; j < ne_; j++)
        for (int o = 0; o < 2; o++) {
          if (m0 + 8 * j > w_ - 1) {
            c[j][o] = Cplx{0, 0};
            continue;
          }
          const Cplx &y = oe.y[j][o];
          if (r.kind == 3) {
            const Cplx &g = oe.g[j][o];
            c[j][o] = dd_error(static_cast<int>(g.re), static_cast<int>(g.im), static_cast<int>(r.d[j][o].re),
                               static_cast<int>(r.d[j][o].im));
          } else {
            c[j][o] = blind_error(r.kind, ie.mod, static_cast<int>(y.re), static_cast<int>(y.im));
          }
        }
      Update u;
      u.delta.assign(ntaps_, {});
      int shift = std::clamp(step_shift(r.kind == 3 && r.track, ie.mod, ie.mu, ie.mu_track, ntaps_) + level_shift_, 0, 15);
      last_shift = shift;
      i64 rr = shift > 0 ? (i64(1) << (shift - 1)) : 0;
      const int gain = ntaps_ > 15 ? 1 : 0;
      for (int tp = 0; tp < ntaps_; tp++)
        for (int f = 0; f < 4; f++) {
          int o = f >> 1, ip = f & 1;
          i64 ure = 0, uim = 0;
          for (int j = 0; j < ne_; j++) {
            const Cplx &cc = c[j][o];
            const Cplx &x = ie.x[j][tp][ip];
            ure += cc.re * x.re - cc.im * x.im;
            uim += cc.re * x.im + cc.im * x.re;
          }
          const i64 lo = -(i64(1) << 24), hi = (i64(1) << 24) - 1;
          ure *= i64(1) << gain;
          uim *= i64(1) << gain;
          u.delta[tp][f] = Cplx{clamp((ure + rr) >> shift, lo, hi), clamp((uim + rr) >> shift, lo, hi)};
        }
      i64 q = 0;
      for (int j = 0; j < p_ / 8; j++)
        for (int o = 0; o < 2; o++) {
          i64 a = c[j][o].re >> 4, b = c[j][o].im >> 4;
          q += a * a + b * b;
        }
      powers_[t + 4 + lp_] = Power{q >> 6, r.kind, ie.mod != 0};
      i64 due = t + 9 + lv_;
      if (!updates_.count(due)) updates_[due] = u;
    }
    reads_.erase(rd);
  }

  // period end, judged before a flush of the same cycle clears the flag
  auto jd = judgements_.find(t);
  if (jd != judgements_.end()) {
    // a period ending in a campus singularity cycle or rebuild window is not judged, but sets G
    if (!(campus_ && (evt_sing || in_rebuild(t)))) {
      judge(jd->second, init || align_ack);
    } else {
      unjudged++;
      if (jd->second.all_dd) gain_ = jd->second.a >= 8192 ? 8192 : 16384 - jd->second.a;
    }
    judgements_.erase(jd);
  }

  // singularity: the y filters become orthogonal to the x filters
  bool sing = sing_at_ == t || rebuild_;
  if (sing && campus_) {
    sing_at_ = -1;
    if (sts_sing_count < 65535) sts_sing_count++;
    if (last_rollback_ == t - 1) restored_rebuilds++;
    start_rebuild();
    snap_valid_ = false;
    flush();
  } else if (sing) {
    if (sing_at_ == t) sing_at_ = -1;
    if (sts_sing_count < 65535) sts_sing_count++;
    const int c = peak_pipe_[2];
    for (int tp = 0; tp < ntaps_; tp++) {
      const int src = 2 * c - tp;
      if (src < 0 || src > ntaps_ - 1) {
        acc_[tp][2] = acc_[tp][3] = Cplx{kZero, kZero};
        continue;
      }
      const Cplx &hxy = acc_[src][1];
      const Cplx &hxx = acc_[src][0];
      i64 xyr = hxy.re >> 14, xyi = hxy.im >> 14, xxr = hxx.re >> 14, xxi = hxx.im >> 14;
      acc_[tp][2] = Cplx{-xyr * 16384 + kZero, xyi * 16384 + kZero};
      acc_[tp][3] = Cplx{xxr * 16384 + kZero, -xxi * 16384 + kZero};
    }
    zero_inactive();
    flush();
    Update u;
    u.restore = true;
    updates_[t + 1] = u;
  }

  // every cycle of a rebuild window is a flush, and its last writes the new Y filters
  bool rebuild_written = false;
  if (campus_ && in_rebuild(t) && t > rebuild_start_) {
    flush();
    sing_at_ = -1;
    if (t == rebuild_end_ && rebuild_write_ && !init) {
      stale_req_ = !rebuild_req_ && in.align_req;
      for (int tp = 0; tp < ntaps_; tp++)
        for (int k = 0; k < 2; k++) {
          const Cplx &h = rebuilt_[tp][k];
          acc_[tp][2 + k] = Cplx{h.re * 16384 + kZero, h.im * 16384 + kZero};
        }
      zero_inactive();
      rebuild_write_ = false;
      rebuilds++;
      rebuild_written = true;
      Update u;
      u.restore = true;
      updates_[t + 1] = u;
    }
  }

  // rollback to the snapshot
  bool rollback = rollback_at_ == t;
  if (rollback) {
    rollback_at_ = -1;
    last_rollback_ = t;
    if (sts_rollback_count < 65535) sts_rollback_count++;
    acc_ = snap_;
    zero_inactive();
    flush();
    if (sing_at_ >= t + 2) sing_at_ = -1;
    Update u;
    u.restore = true;
    updates_[t + 1] = u;
  }

  // kick through the rollback path
  const bool kick = kick_at_ == t;
  if (kick) {
    kick_at_ = -1;
    kicks++;
    if (kick_odd_) odd_kicks++;
    kick_taps();
    zero_inactive();
    flush();
    if (sing_at_ >= t + 2) sing_at_ = -1;
    Update u;
    u.restore = true;
    updates_[t + 1] = u;
  }

  // tap shift for the polarization alignment, through the rollback path
  if (align_ack && !ack_only_) {
    if (stale_req_) stale_shifts++;
    stale_req_ = false;
    shift_taps(taken_skew_);
    zero_inactive();
    flush();
    if (sing_at_ >= t + 2) sing_at_ = -1;
    Update u;
    u.restore = true;
    updates_[t + 1] = u;
  }
  shift_next_ = in.align_req && !align_ack && !init;
  shift_skew_ = static_cast<int>(sext(in.align_skew, 4));

  // snapshot, not taken in the cycle of a dispersion swap, an initialization or a shift, or the
  // cycle after
  bool stale = in.swap_ack || init || align_ack || kick;
  if (snap_at_ == t) {
    if (!stale && t > no_snap_until_ && !(campus_ && in_rebuild(t))) {
      snap_ = acc_;
      snap_valid_ = true;
      snapshots++;
      snapshot_period = period_ends;
    }
    snap_at_ = -1;
  }
  if (stale) {
    snap_valid_ = false;
    no_snap_until_ = t + 1;
  }
  if (in.swap_ack) swap_hold_ = true;

  // initialization drops every block in flight
  if (init) {
    if (campus_ && in_rebuild(t)) {
      if (rebuild_write_) abandoned++;
      rebuild_write_ = false;
      rebuild_end_ = t;
    }
    sing_at_ = -1;
    if (campus_) {
      dispersion_start(in.cd_target, level_shift_);
    } else {
      matched_start(level_shift_);
    }
    zero_inactive();
    flush();
    gain_ = 16384;
    kick_at_ = -1;
    Update u;
    u.restore = true;
    updates_[t + 1] = u;
  }

  // inactive taps read zero, unless the accumulators are written as a whole in this cycle
  const bool written =
      (sing && !campus_) || rollback || kick || init || (align_ack && !ack_only_) || rebuild_written;
  if (!written)
    for (int tp = 0; tp < ntaps_; tp++)
      if (!tap_active(tp, ntaps_, zero_n_))
        for (int f = 0; f < 4; f++) {
          acc_[tp][f] = Cplx{kZero, kZero};
          taps[tp][f] = Cplx{0, 0};
        }

  // error power of the block read 4 + lp_ cycles ago
  auto pw = powers_.find(t);
  if (pw != powers_.end()) {
    add_power(pw->second);
    powers_.erase(pw);
  }

  // the output beat of this cycle is scaled with the gain of the next
  if (scale_entry_ >= 0) {
    OutEntry &o = out_store_[scale_entry_];
    o.g = o.y;
    for (auto &slot : o.g)
      for (Cplx &v : slot) v = Cplx{(v.re * gain_ + 8192) >> 14, (v.im * gain_ + 8192) >> 14};
    scale_entry_ = -1;
  }
  if (in.tr->valid) next_tag_ = in.tr->index + static_cast<uint32_t>(w_);
  if (init) cd_held_ = static_cast<int>(sext(in.cd_target & 0xffff, 16));
  if (in.init) init_seen_ = true;

  // input level over 2048 / P beats, lane 0 of each, class due four cycles after the last beat;
  // a window with a beat of eight zero samples leaves n
  if (in.tr->valid) {
    i64 q = 0;
    for (int l = 0; l < 4; l++)
      for (int k = 0; k < 2; k++) q += i64(in.tr->lane[l][k]) * in.tr->lane[l][k];
    level_sum_ += q;
    level_gap_ = level_gap_ || q == 0;
    if (++level_beats_ == 2048 / p_) {
      int log2p = 0;
      while ((1 << log2p) < p_) log2p++;
      if (!level_gap_) level_at_[t + 4] = level_class(level_sum_ >> (14 - log2p));
      level_sum_ = 0;
      level_beats_ = 0;
      level_gap_ = false;
    }
  }
  peak_pipe_ = {peak_now, peak_pipe_[0], peak_pipe_[1]};
  dd_gain = static_cast<int>(gain_);
  if (verdict_clears()) conv_ = false;
  cyc_++;
}

}  // namespace sbr_model
