#include "model_check.h"

#include <algorithm>
#include <cstdio>

namespace sbr {

namespace {

const char *const kLane[4] = {"xi", "xq", "yi", "yq"};

}  // namespace

Probe &BusReader::probe(const std::string &name) {
  auto it = probes_.find(name);
  if (it == probes_.end()) it = probes_.emplace(name, Probe(bench_.context(), name)).first;
  return it->second;
}

std::string BusReader::missing(std::initializer_list<const char *> names) {
  for (const char *n : names)
    if (!probe(n).ok()) return std::string("no public wire ") + n + " in sbr_top";
  return "";
}

std::array<std::vector<int>, 4> BusReader::lanes(const std::string &prefix, int count, int width) {
  std::array<std::vector<int>, 4> out;
  for (int lane = 0; lane < 4; ++lane) {
    const Probe &pr = probe(prefix + kLane[lane]);
    out[lane].resize(count);
    for (int k = 0; k < count; ++k) out[lane][k] = static_cast<int>(pr.field(k, width));
  }
  return out;
}

sbr_model::SampleWord BusReader::samples(const std::string &prefix) {
  sbr_model::SampleWord s;
  s.valid = probe(prefix + "valid").value() != 0;
  s.lane = lanes(prefix, 2 * p_, 10);
  return s;
}

sbr_model::TrBeat BusReader::tr_beat() {
  sbr_model::TrBeat b;
  b.valid = flag("tr_valid");
  b.index = static_cast<uint32_t>(number("tr_index"));
  b.lane = lanes("tr_", 2 * w_, 10);
  return b;
}

sbr_model::SymBeat BusReader::symbols(const std::string &prefix) {
  sbr_model::SymBeat b;
  b.valid = probe(prefix + "valid").value() != 0;
  b.index = static_cast<uint32_t>(probe(prefix + "index").value());
  const auto l = lanes(prefix, w_, 12);
  b.xi = l[0];
  b.xq = l[1];
  b.yi = l[2];
  b.yq = l[3];
  return b;
}

sbr_model::Grid BusReader::grid() {
  sbr_model::Grid g;
  g.valid = flag("grid_valid");
  g.load = flag("grid_load");
  g.start = static_cast<uint32_t>(number("grid_start"));
  g.frame = static_cast<uint16_t>(number("grid_frame"));
  g.swap = flag("grid_swap");
  g.conj = flag("grid_conj");
  g.quad_x = static_cast<int>(number("grid_quad_x"));
  g.quad_y = static_cast<int>(number("grid_quad_y"));
  return g;
}

sbr_model::CommitBus BusReader::commit() {
  sbr_model::CommitBus c;
  c.valid = flag("cmt_valid");
  c.now = flag("cmt_now");
  c.frame = static_cast<uint16_t>(number("cmt_frame"));
  c.mod = static_cast<int>(number("cmt_mod"));
  c.ntaps = static_cast<int>(number("cmt_ntaps"));
  c.mu = static_cast<int>(number("cmt_mu"));
  c.mu_track = static_cast<int>(number("cmt_mu_track"));
  return c;
}

sbr_model::TapSet BusReader::taps() {
  sbr_model::TapSet t(ntaps_);
  const Probe &pr = probe("eqa_taps");
  for (int f = 0; f < 4; ++f)
    for (int k = 0; k < ntaps_; ++k) {
      t[k][f].re = pr.field(2 * (f * ntaps_ + k), 10);
      t[k][f].im = pr.field(2 * (f * ntaps_ + k) + 1, 10);
    }
  return t;
}

std::vector<int> BusReader::foe_phase() {
  std::vector<int> v(w_);
  for (int m = 0; m < w_; ++m) v[m] = static_cast<int>(probe("foe_phase").field(m, 16, false));
  return v;
}

sbr_model::LlrBeat BusReader::llr_beat() {
  sbr_model::LlrBeat b;
  b.valid = flag("m_axis_tvalid");
  b.last = flag("m_axis_tlast");
  b.tuser = static_cast<int>(number("m_axis_tuser"));
  b.slot.assign(p_, 0);
  for (int s = 0; s < p_; ++s) b.slot[s] = static_cast<uint64_t>(probe("m_axis_tdata").field(s, 48, false));
  return b;
}

int BusReader::llr_field(const sbr_model::LlrBeat &beat, int k) {
  if (k / 8 >= static_cast<int>(beat.slot.size())) return 0;
  return static_cast<int>(sbr_model::sext(static_cast<int64_t>(beat.slot[k / 8] >> (6 * (k % 8))), 6));
}

ModelCheck::ModelCheck(Bench &bench, int p, int ntaps, bool metro)
    : bench_(bench), bus_(bench, p, ntaps), p_(p), w_(p + 1), ntaps_(ntaps), metro_(metro) {
  units_ = {{"fe"}, {"tr"}, {"eq"}, {"foe"}, {"dmap"}, {"cpr"}, {"fs"}, {"eqa"}, {"cdc"}, {"cdg"}};
  if (!metro) units_.resize(8);
}

const ModelCheck::Unit *ModelCheck::unit(const std::string &name) const {
  for (const auto &u : units_)
    if (u.name == name) return &u;
  return nullptr;
}

void ModelCheck::select(std::initializer_list<const char *> names) {
  for (auto &u : units_) {
    bool keep = false;
    for (const char *n : names) keep = keep || u.name == n;
    u.active = keep;
  }
}

void ModelCheck::select(const std::vector<std::string> &names) {
  for (auto &u : units_) u.active = std::find(names.begin(), names.end(), u.name) != names.end();
}

bool ModelCheck::need(Unit &u, std::initializer_list<const char *> names) {
  const std::string gap = bus_.missing(names);
  if (gap.empty()) return true;
  if (u.failure.empty()) u.failure = gap;
  u.active = false;
  return false;
}

void ModelCheck::mismatch(Unit &u, const std::string &what, int64_t expected, int64_t seen, bool stop) {
  if (stop) u.active = false;
  char buf[256];
  std::snprintf(buf, sizeof buf, "%s at datapath cycle %llu, expected %lld, seen %lld", what.c_str(),
                static_cast<unsigned long long>(cycle_), static_cast<long long>(expected),
                static_cast<long long>(seen));
  if (u.failure.empty())
    u.failure = buf;
  else if (u.notes.size() < 4)
    u.notes.push_back(buf);
}

bool ModelCheck::compare_lanes(Unit &u, const char *probe_prefix, const char *name_prefix, const char *item,
                               int count, int width, const std::array<std::vector<int>, 4> &expected) {
  const auto seen = bus_.lanes(probe_prefix, count, width);
  for (int lane = 0; lane < 4; ++lane)
    for (int k = 0; k < count; ++k)
      if (seen[lane][k] != expected[lane][k]) {
        mismatch(u, std::string(name_prefix) + kLane[lane] + " " + item + " " + std::to_string(k), expected[lane][k],
                 seen[lane][k]);
        return false;
      }
  return true;
}

bool ModelCheck::compare_symbols(Unit &u, const char *prefix, const sbr_model::SymBeat &expected) {
  if (static_cast<uint32_t>(bus_.number((std::string(prefix) + "index").c_str())) != expected.index) {
    mismatch(u, std::string(prefix) + "index", expected.index, bus_.number((std::string(prefix) + "index").c_str()));
    return false;
  }
  return compare_lanes(u, prefix, prefix, "symbol", w_, 12, {expected.xi, expected.xq, expected.yi, expected.yq});
}

void ModelCheck::sample() {
  if (!need(units_[0], {"dp_rst_n"})) {
    for (auto &u : units_)
      if (u.failure.empty()) u.failure = units_[0].failure, u.active = false;
    return;
  }

  // the models start in the first cycle after a datapath reset that the bench saw
  if (bench_.in_reset() || !bus_.flag("dp_rst_n")) {
    running_ = false;
    seen_reset_ = seen_reset_ || !bench_.in_reset() || bench_.cycle() > 2;
    return;
  }
  if (!running_ && !seen_reset_) return;
  if (!running_) {
    running_ = true;
    cycle_ = 0;
    fe_ = std::make_unique<sbr_model::Fe>(p_);
    cdc_ = std::make_unique<sbr_model::Cdc>(p_);
    cdg_ = std::make_unique<sbr_model::Cdg>(p_);
    tr_ = std::make_unique<sbr_model::Tr>(p_, !metro_);
    eq_ = std::make_unique<sbr_model::Eq>(p_, ntaps_);
    eqa_ = std::make_unique<sbr_model::Eqa>(p_, ntaps_);
    foe_ = std::make_unique<sbr_model::Foe>(p_);
    cpr_ = std::make_unique<sbr_model::Cpr>(p_);
    fs_ = std::make_unique<sbr_model::Fs>(p_, ntaps_);
    dmap_ = std::make_unique<sbr_model::Dmap>(p_);
    for (auto &bank : written_) bank.fill(false);
    complete_at_ = {-1, -1};
  }
  if (units_[0].active) check_fe(units_[0]);
  if (units_[1].active) check_tr(units_[1]);
  if (units_[2].active) check_eq(units_[2]);
  if (units_[3].active) check_foe(units_[3]);
  if (units_[4].active) check_dmap(units_[4]);
  if (units_[5].active) check_cpr(units_[5]);
  if (units_[6].active) check_fs(units_[6]);
  if (units_[7].active) check_eqa(units_[7]);
  if (metro_ && units_[8].active) check_cdc(units_[8]);
  if (metro_ && units_[9].active) check_cdg(units_[9]);
  ++cycle_;
}

void ModelCheck::check_fe(Unit &u) {
  if (!need(u, {"adc_xi", "adc_valid", "ctl_fe_skew_int", "ctl_fe_skew_frac", "ctl_fe_dc_shift", "ctl_fe_gs_en",
                "ctl_fe_gs_shift", "ctl_fe_ovr_clear", "fe_valid", "fe_xi", "fe_xq", "fe_yi", "fe_yq", "fe_nodata"}))
    return;
  fe_->present();
  const auto &out = fe_->out;
  const bool valid = bus_.flag("fe_valid");
  if (valid != out.valid) return mismatch(u, "fe_valid", out.valid, valid);
  if (valid) {
    ++u.beats;
    if (bus_.flag("fe_nodata") != fe_->nodata) return mismatch(u, "fe_nodata", fe_->nodata, !fe_->nodata);
    if (!compare_lanes(u, "fe_", "fe_", "sample", 2 * p_, 10, out.lane)) return;
  }

  const auto adc = bus_.lanes("adc_", 2 * p_, 8);
  sbr_model::FeIn in;
  in.adc = &adc;
  in.adc_valid = bus_.flag("adc_valid");
  in.skew_int = static_cast<uint32_t>(bus_.number("ctl_fe_skew_int"));
  in.skew_frac = static_cast<uint32_t>(bus_.number("ctl_fe_skew_frac"));
  in.dc_shift = static_cast<int>(bus_.number("ctl_fe_dc_shift"));
  in.gs_en = bus_.flag("ctl_fe_gs_en");
  in.gs_shift = static_cast<int>(bus_.number("ctl_fe_gs_shift"));
  in.ovr_clear = bus_.flag("ctl_fe_ovr_clear");
  fe_->clock(in);
}

void ModelCheck::check_cdc(Unit &u) {
  if (!need(u, {"fe_valid", "fe_xi", "cdg_wr_en", "cdg_wr_addr", "cdg_wr_re", "cdg_wr_im", "cdg_swap_req",
                "pre_valid", "pre_xi", "pre_xq", "pre_yi", "pre_yq", "cdc_bank", "cdc_active_bank"}))
    return;
  cdc_->present();
  const auto &out = cdc_->out;
  if (bus_.flag("cdc_active_bank") != cdc_->active_bank)
    return mismatch(u, "cdc_active_bank", cdc_->active_bank, !cdc_->active_bank);
  const bool valid = bus_.flag("pre_valid");
  if (valid != out.valid) return mismatch(u, "cdc_valid", out.valid, valid);
  if (valid) {
    if (bus_.flag("cdc_bank") != cdc_->bank) return mismatch(u, "cdc_bank", cdc_->bank, !cdc_->bank);
    // the banks have no reset, so only blocks from a bank that was complete when they were
    // transformed are compared
    const int64_t done = complete_at_[cdc_->bank ? 1 : 0];
    if (done >= 0 && done + sbr_model::Cdc::latency(p_) <= static_cast<int64_t>(cycle_)) {
      ++u.beats;
      if (!compare_lanes(u, "pre_", "cdc_", "sample", 2 * p_, 10, out.lane)) return;
    }
  }

  const auto fe = bus_.samples("fe_");
  sbr_model::CdcIn in;
  in.fe = &fe;
  in.wr_en = bus_.flag("cdg_wr_en");
  in.wr_addr = static_cast<int>(bus_.number("cdg_wr_addr"));
  in.wr_re = static_cast<int>(bus_.probe("cdg_wr_re").field(0, 12));
  in.wr_im = static_cast<int>(bus_.probe("cdg_wr_im").field(0, 12));
  in.swap_req = bus_.flag("cdg_swap_req");
  if (in.wr_en) {
    const int bank = cdc_->active_bank ? 0 : 1;
    written_[bank][in.wr_addr & 255] = true;
    bool all = true;
    for (bool w : written_[bank]) all = all && w;
    if (all && complete_at_[bank] < 0) complete_at_[bank] = static_cast<int64_t>(cycle_);
  }
  cdc_->clock(in);
}

void ModelCheck::check_cdg(Unit &u) {
  if (!need(u, {"ctl_cd_target", "ctl_cd_step_max", "ctl_cd_step_gap", "ctl_scan_start", "ctl_scan_stop",
                "ctl_scan_step", "ctl_scan_dwell", "seq_cd_load", "seq_scan_go", "tr_tone_valid", "tr_tone_mag",
                "cdc_swap_ack", "cdg_wr_en", "cdg_wr_addr", "cdg_wr_re", "cdg_wr_im", "cdg_swap_req",
                "cdg_sts_cd_current", "cdg_sts_busy"}))
    return;
  cdg_->present();
  if (bus_.flag("cdg_sts_busy") != cdg_->sts_busy) return mismatch(u, "cdg_sts_busy", cdg_->sts_busy, !cdg_->sts_busy);
  if (bus_.signed_number("cdg_sts_cd_current") != cdg_->sts_cd_current)
    return mismatch(u, "cdg_sts_cd_current", cdg_->sts_cd_current, bus_.signed_number("cdg_sts_cd_current"));
  if (bus_.flag("cdg_swap_req") != cdg_->swap_req)
    return mismatch(u, "cdg_swap_req", cdg_->swap_req, !cdg_->swap_req);
  const bool wr = bus_.flag("cdg_wr_en");
  if (wr != cdg_->wr_en) return mismatch(u, "cdg_wr_en", cdg_->wr_en, wr);
  if (wr) {
    ++u.beats;
    if (bus_.number("cdg_wr_addr") != cdg_->wr_addr)
      return mismatch(u, "cdg_wr_addr", cdg_->wr_addr, bus_.number("cdg_wr_addr"));
    if (bus_.signed_number("cdg_wr_re") != cdg_->wr_re)
      return mismatch(u, "cdg_wr_re bin " + std::to_string(cdg_->wr_addr), cdg_->wr_re,
                      bus_.signed_number("cdg_wr_re"));
    if (bus_.signed_number("cdg_wr_im") != cdg_->wr_im)
      return mismatch(u, "cdg_wr_im bin " + std::to_string(cdg_->wr_addr), cdg_->wr_im,
                      bus_.signed_number("cdg_wr_im"));
  }

  sbr_model::CdgIn in;
  in.cd_target = static_cast<int>(bus_.signed_number("ctl_cd_target"));
  in.cd_step_max = static_cast<int>(bus_.signed_number("ctl_cd_step_max"));
  in.cd_step_gap = static_cast<int>(bus_.number("ctl_cd_step_gap"));
  in.scan_start = static_cast<int>(bus_.signed_number("ctl_scan_start"));
  in.scan_stop = static_cast<int>(bus_.signed_number("ctl_scan_stop"));
  in.scan_step = static_cast<int>(bus_.number("ctl_scan_step"));
  in.scan_dwell = static_cast<int>(bus_.number("ctl_scan_dwell"));
  in.cd_load = bus_.flag("seq_cd_load");
  in.scan_go = bus_.flag("seq_scan_go");
  in.tone_valid = bus_.flag("tr_tone_valid");
  in.tone_mag = static_cast<int>(bus_.number("tr_tone_mag"));
  in.swap_ack = bus_.flag("cdc_swap_ack");
  cdg_->clock(in);
}

void ModelCheck::check_tr(Unit &u) {
  if (!need(u, {"pre_valid", "pre_xi", "ctl_cd_target", "ctl_tr_kp", "ctl_tr_ki", "seq_tr_en", "tr_valid", "tr_index", "tr_xi",
                "tr_xq", "tr_yi", "tr_yq", "tr_tone_valid", "tr_tone_mag", "tr_sts_lock", "tr_sts_freq"}))
    return;
  tr_->present();
  const auto &beat = tr_->out;
  const bool valid = bus_.flag("tr_valid");
  if (valid != beat.valid) return mismatch(u, "tr_valid", beat.valid, valid);
  if (bus_.flag("tr_tone_valid") != tr_->tone_valid)
    return mismatch(u, "tr_tone_valid", tr_->tone_valid, !tr_->tone_valid);
  // a tone magnitude mismatch is reported, and the beats are still compared
  if (tr_->tone_valid && bus_.number("tr_tone_mag") != tr_->tone_mag && !tone_reported_++)
    mismatch(u, "tr_tone_mag", tr_->tone_mag, bus_.number("tr_tone_mag"), false);
  if (bus_.signed_number("tr_sts_freq") != tr_->sts_freq)
    return mismatch(u, "tr_sts_freq", tr_->sts_freq, bus_.signed_number("tr_sts_freq"));
  if (valid) {
    ++u.beats;
    if (static_cast<uint32_t>(bus_.number("tr_index")) != beat.index)
      return mismatch(u, "tr_index", beat.index, bus_.number("tr_index"));
    if (!compare_lanes(u, "tr_", "tr_", "sample", 2 * w_, 10, beat.lane)) return;
  }

  const auto pre = bus_.samples("pre_");
  sbr_model::TrIn in;
  in.in = &pre;
  in.kp = static_cast<int>(bus_.number("ctl_tr_kp"));
  in.ki = static_cast<int>(bus_.number("ctl_tr_ki"));
  in.enable = bus_.flag("seq_tr_en");
  in.cd_target = static_cast<int>(bus_.signed_number("ctl_cd_target"));
  tr_->clock(in);
}

void ModelCheck::check_eq(Unit &u) {
  if (!need(u, {"tr_valid", "tr_index", "eqa_taps", "eqa_taps_load", "grid_valid", "grid_load", "grid_start",
                "grid_frame", "grid_swap", "grid_conj", "grid_quad_x", "grid_quad_y", "cmt_valid", "cmt_now",
                "cmt_frame", "cmt_mod", "cmt_ntaps", "cmt_mu", "eq_valid", "eq_index", "eq_xi", "eq_xq", "eq_yi",
                "eq_yq", "eq_tapset"}))
    return;
  eq_->present();
  const bool valid = bus_.flag("eq_valid");
  if (valid != eq_->out.valid) return mismatch(u, "eq_valid", eq_->out.valid, valid);
  if (valid) {
    ++u.beats;
    if (bus_.number("eq_tapset") != eq_->tapset) return mismatch(u, "eq_tapset", eq_->tapset, bus_.number("eq_tapset"));
    if (!compare_symbols(u, "eq_", eq_->out)) return;
  }

  const auto tr = bus_.tr_beat();
  const auto taps = bus_.taps();
  const auto grid = bus_.grid();
  const auto cmt = bus_.commit();
  sbr_model::EqIn in;
  in.tr = &tr;
  in.taps = &taps;
  in.taps_load = bus_.flag("eqa_taps_load");
  in.grid = &grid;
  in.cmt = &cmt;
  eq_->clock(in);
}

void ModelCheck::check_eqa(Unit &u) {
  if (!need(u, {"tr_valid", "tr_index", "tr_xi", "eq_valid", "eq_index", "eq_xi", "cpr_fb_valid", "cpr_fb_index",
                "cpr_fb_xi", "seq_eqa_mode", "seq_eqa_init", "seq_eqa_track", "ctl_eqa_div_thresh", "cdc_swap_ack",
                "grid_valid", "grid_start", "grid_frame", "cmt_valid", "cmt_now", "cmt_frame", "cmt_ntaps", "cmt_mu",
                "cmt_mu_track", "cmt_mod", "eqa_taps", "eqa_taps_load", "fs_align_req", "fs_align_skew",
                "eqa_align_ack", "eqa_align_index"}))
    return;
  if (!metro_ && !need(u, {"ctl_cd_target"})) return;
  eqa_->present(bus_.flag("seq_eqa_init"));
  if (bus_.probe("eqa_evt_diverge").ok() && bus_.flag("eqa_evt_diverge") != eqa_->evt_diverge)
    return mismatch(u, "eqa_evt_diverge", eqa_->evt_diverge, !eqa_->evt_diverge);
  const bool load = bus_.flag("eqa_taps_load");
  if (load != eqa_->taps_load) return mismatch(u, "eqa_taps_load", eqa_->taps_load, load);
  const bool align = bus_.flag("eqa_align_ack");
  if (align != eqa_->align_ack) return mismatch(u, "eqa_align_ack", eqa_->align_ack, align);
  if (align && static_cast<uint32_t>(bus_.number("eqa_align_index")) != eqa_->align_index)
    return mismatch(u, "eqa_align_index", eqa_->align_index, bus_.number("eqa_align_index"));

  // optional delay of the mode, to tell a timing offset from an arithmetic mismatch
  mode_history_.push_back(static_cast<int>(bus_.number("seq_eqa_mode")));
  while (static_cast<int>(mode_history_.size()) > eqa_mode_delay + 1) mode_history_.pop_front();
  const int mode = mode_history_.front();

  if (load) {
    ++u.beats;
    const auto seen = bus_.taps();
    int differ = 0, first = -1;
    int64_t expected_first = 0, seen_first = 0;
    for (int f = 0; f < 4; ++f)
      for (int k = 0; k < ntaps_; ++k)
        for (int part = 0; part < 2; ++part) {
          const int64_t e = part ? eqa_->taps[k][f].im : eqa_->taps[k][f].re;
          const int64_t s = part ? seen[k][f].im : seen[k][f].re;
          if (e == s) continue;
          const int field = 2 * (f * ntaps_ + k) + part;
          if (first < 0 || field < first) first = field, expected_first = e, seen_first = s;
          ++differ;
        }
    if (differ)
      return mismatch(u,
                      "eqa_taps field " + std::to_string(first) + " (" + std::to_string(differ) +
                          " fields differ, mode " + std::to_string(mode) + ")",
                      expected_first, seen_first);
  }

  const auto tr = bus_.tr_beat();
  const auto eq = bus_.symbols("eq_");
  const auto fb = bus_.symbols("cpr_fb_");
  const auto grid = bus_.grid();
  const auto cmt = bus_.commit();
  sbr_model::EqaIn in;
  in.tr = &tr;
  in.eq = &eq;
  in.fb = &fb;
  in.mode = mode;
  in.init = bus_.flag("seq_eqa_init");
  in.track = bus_.flag("seq_eqa_track");
  in.grid = &grid;
  in.cmt = &cmt;
  in.swap_ack = bus_.flag("cdc_swap_ack");
  in.div_thresh = static_cast<int>(bus_.number("ctl_eqa_div_thresh"));
  in.align_req = bus_.flag("fs_align_req");
  in.align_skew = static_cast<int>(bus_.number("fs_align_skew"));
  if (!metro_) in.cd_target = static_cast<int>(bus_.signed_number("ctl_cd_target"));
  eqa_->clock(in);
}

void ModelCheck::check_foe(Unit &u) {
  if (!need(u, {"eq_valid", "eq_index", "eq_xi", "cpr_phase_valid", "cpr_phase_x", "cpr_phase_y", "seq_foe_go",
                "seq_foe_fine_en", "ctl_foe_log2n", "ctl_foe_fine_shift", "foe_valid", "foe_index", "foe_xi",
                "foe_xq", "foe_yi", "foe_yq", "foe_phase", "foe_sts_freq", "foe_sts_coarse_done"}))
    return;
  foe_->present();
  if (bus_.signed_number("foe_sts_freq") != foe_->sts_freq)
    return mismatch(u, "foe_sts_freq", foe_->sts_freq, bus_.signed_number("foe_sts_freq"));
  if (bus_.flag("foe_sts_coarse_done") != foe_->sts_coarse_done)
    return mismatch(u, "foe_sts_coarse_done", foe_->sts_coarse_done, !foe_->sts_coarse_done);
  const bool valid = bus_.flag("foe_valid");
  if (valid != foe_->out.valid) return mismatch(u, "foe_valid", foe_->out.valid, valid);
  if (valid) {
    ++u.beats;
    if (static_cast<uint32_t>(bus_.number("foe_index")) != foe_->out.index)
      return mismatch(u, "foe_index", foe_->out.index, bus_.number("foe_index"));
    const auto phase = bus_.foe_phase();
    for (int m = 0; m < w_; ++m)
      if (phase[m] != foe_->phase[m])
        return mismatch(u, "foe_phase lane " + std::to_string(m), foe_->phase[m], phase[m]);
    if (!compare_lanes(u, "foe_", "foe_", "symbol", w_, 12,
                       {foe_->out.xi, foe_->out.xq, foe_->out.yi, foe_->out.yq}))
      return;
  }

  const auto eq = bus_.symbols("eq_");
  sbr_model::FoeIn in;
  in.eq = &eq;
  in.phase_valid = bus_.flag("cpr_phase_valid");
  in.phase_x = static_cast<int>(bus_.number("cpr_phase_x"));
  in.phase_y = static_cast<int>(bus_.number("cpr_phase_y"));
  in.go = bus_.flag("seq_foe_go");
  in.fine_en = bus_.flag("seq_foe_fine_en");
  in.log2n = static_cast<int>(bus_.number("ctl_foe_log2n"));
  in.fine_shift = static_cast<int>(bus_.number("ctl_foe_fine_shift"));
  foe_->clock(in);
}

void ModelCheck::check_cpr(Unit &u) {
  if (!need(u, {"foe_valid", "foe_index", "foe_xi", "foe_phase", "grid_valid", "grid_load", "grid_start",
                "grid_frame", "grid_swap", "grid_conj", "grid_quad_x", "grid_quad_y", "cmt_valid", "cmt_now",
                "cmt_frame", "cmt_mod", "cmt_ntaps", "cmt_mu", "seq_cpr_en", "ctl_cpr_slip_n", "cpr_valid",
                "cpr_index", "cpr_xi", "cpr_fb_valid", "cpr_fb_index", "cpr_fb_xi", "cpr_phase_valid", "cpr_phase_x",
                "cpr_phase_y", "cpr_sts_lock", "cpr_sts_slip_count", "cpr_evt_slip"}))
    return;
  cpr_->present();
  if (bus_.flag("cpr_sts_lock") != cpr_->sts_lock) return mismatch(u, "cpr_sts_lock", cpr_->sts_lock, !cpr_->sts_lock);
  if (bus_.number("cpr_sts_slip_count") != cpr_->sts_slip_count)
    return mismatch(u, "cpr_sts_slip_count", cpr_->sts_slip_count, bus_.number("cpr_sts_slip_count"));
  if (bus_.flag("cpr_evt_slip") != cpr_->evt_slip) return mismatch(u, "cpr_evt_slip", cpr_->evt_slip, !cpr_->evt_slip);
  const bool phase_valid = bus_.flag("cpr_phase_valid");
  if (phase_valid != cpr_->phase_valid) return mismatch(u, "cpr_phase_valid", cpr_->phase_valid, phase_valid);
  if (phase_valid && bus_.number("cpr_phase_x") != cpr_->phase_x)
    return mismatch(u, "cpr_phase_x", cpr_->phase_x, bus_.number("cpr_phase_x"));
  if (phase_valid && bus_.number("cpr_phase_y") != cpr_->phase_y)
    return mismatch(u, "cpr_phase_y", cpr_->phase_y, bus_.number("cpr_phase_y"));
  const bool valid = bus_.flag("cpr_valid");
  if (valid != cpr_->out.valid) return mismatch(u, "cpr_valid", cpr_->out.valid, valid);
  const bool fb_valid = bus_.flag("cpr_fb_valid");
  if (fb_valid != cpr_->fb.valid) return mismatch(u, "cpr_fb_valid", cpr_->fb.valid, fb_valid);
  if (valid) {
    ++u.beats;
    if (!compare_symbols(u, "cpr_", cpr_->out)) return;
  }
  if (fb_valid && !compare_symbols(u, "cpr_fb_", cpr_->fb)) return;

  const auto foe = bus_.symbols("foe_");
  const auto phase = bus_.foe_phase();
  const auto grid = bus_.grid();
  const auto cmt = bus_.commit();
  sbr_model::CprIn in;
  in.foe = &foe;
  in.foe_phase = &phase;
  in.grid = &grid;
  in.cmt = &cmt;
  in.enable = bus_.flag("seq_cpr_en");
  in.slip_n = static_cast<int>(bus_.number("ctl_cpr_slip_n"));
  cpr_->clock(in);
}

void ModelCheck::check_fs(Unit &u) {
  if (!need(u, {"cpr_valid", "cpr_index", "cpr_xi", "seq_fs_en", "ctl_fs_lock_n", "ctl_fs_unlock_n", "fs_valid",
                "fs_index", "fs_xi", "fs_xq", "fs_yi", "fs_yq", "grid_valid", "grid_load", "grid_start", "grid_frame",
                "grid_swap", "grid_conj", "grid_quad_x", "grid_quad_y", "fs_sts_lock", "fs_sts_frnum_ok",
                "fs_sts_check_fail", "fs_sts_pol_skew", "fs_evt_lost", "fs_align_req", "fs_align_skew",
                "eqa_align_ack", "eqa_align_index"}))
    return;
  fs_->present();
  const auto &g = fs_->grid;
  auto same = [&](const char *name, bool expected) {
    const bool seen = bus_.flag(name);
    if (seen != expected) mismatch(u, name, expected, seen);
    return seen == expected;
  };
  if (!same("fs_sts_lock", fs_->sts_lock) || !same("grid_valid", g.valid) || !same("grid_load", g.load) ||
      !same("fs_sts_frnum_ok", fs_->sts_frnum_ok) || !same("fs_evt_lost", fs_->evt_lost))
    return;
  if (bus_.number("fs_sts_check_fail") != fs_->sts_check_fail)
    return mismatch(u, "fs_sts_check_fail", fs_->sts_check_fail, bus_.number("fs_sts_check_fail"));
  if (bus_.number("fs_sts_pol_skew") != fs_->sts_pol_skew)
    return mismatch(u, "fs_sts_pol_skew", fs_->sts_pol_skew, bus_.number("fs_sts_pol_skew"));
  if (!same("fs_align_req", fs_->align_req)) return;
  if (fs_->align_req && bus_.number("fs_align_skew") != fs_->align_skew)
    return mismatch(u, "fs_align_skew", fs_->align_skew, bus_.number("fs_align_skew"));
  if (g.valid) {
    if (static_cast<uint32_t>(bus_.number("grid_start")) != g.start)
      return mismatch(u, "grid_start", g.start, bus_.number("grid_start"));
    if (bus_.number("grid_frame") != g.frame) return mismatch(u, "grid_frame", g.frame, bus_.number("grid_frame"));
    if (!same("grid_swap", g.swap) || !same("grid_conj", g.conj)) return;
    if (bus_.number("grid_quad_x") != g.quad_x) return mismatch(u, "grid_quad_x", g.quad_x, bus_.number("grid_quad_x"));
    if (bus_.number("grid_quad_y") != g.quad_y) return mismatch(u, "grid_quad_y", g.quad_y, bus_.number("grid_quad_y"));
  }
  const bool valid = bus_.flag("fs_valid");
  if (valid != fs_->out.valid) return mismatch(u, "fs_valid", fs_->out.valid, valid);
  if (valid) {
    ++u.beats;
    if (!compare_symbols(u, "fs_", fs_->out)) return;
  }

  const auto cpr = bus_.symbols("cpr_");
  sbr_model::FsIn in;
  in.cpr = &cpr;
  in.enable = bus_.flag("seq_fs_en");
  in.lock_n = static_cast<int>(bus_.number("ctl_fs_lock_n"));
  in.unlock_n = static_cast<int>(bus_.number("ctl_fs_unlock_n"));
  in.align_ack = bus_.flag("eqa_align_ack");
  in.align_index = static_cast<uint32_t>(bus_.number("eqa_align_index"));
  if (in.align_ack && u.notes.size() < 4)
    u.notes.push_back("tap shift for skew " + std::to_string(sbr_model::sext(fs_->align_skew, 4)) +
                      " acknowledged at datapath cycle " + std::to_string(cycle_));
  fs_->clock(in);
}

void ModelCheck::check_dmap(Unit &u) {
  if (!need(u, {"fs_valid", "fs_index", "fs_xi", "grid_valid", "grid_load", "grid_start", "grid_frame", "grid_swap",
                "grid_conj", "grid_quad_x", "grid_quad_y", "cmt_valid", "cmt_now", "cmt_frame", "cmt_mod",
                "cmt_ntaps", "cmt_mu", "m_axis_tvalid", "m_axis_tlast", "m_axis_tuser", "m_axis_tdata",
                "dmap_sts_nvar_x", "dmap_sts_nvar_y"}))
    return;
  dmap_->present();
  if (bus_.number("dmap_sts_nvar_x") != dmap_->sts_nvar_x)
    return mismatch(u, "dmap_sts_nvar_x", dmap_->sts_nvar_x, bus_.number("dmap_sts_nvar_x"));
  if (bus_.number("dmap_sts_nvar_y") != dmap_->sts_nvar_y)
    return mismatch(u, "dmap_sts_nvar_y", dmap_->sts_nvar_y, bus_.number("dmap_sts_nvar_y"));
  const auto &expected = dmap_->out;
  const bool valid = bus_.flag("m_axis_tvalid");
  if (valid != expected.valid) return mismatch(u, "m_axis_tvalid", expected.valid, valid);
  if (valid) {
    ++u.beats;
    if (bus_.number("m_axis_tuser") != expected.tuser)
      return mismatch(u, "m_axis_tuser", expected.tuser, bus_.number("m_axis_tuser"));
    if (bus_.flag("m_axis_tlast") != expected.last) return mismatch(u, "m_axis_tlast", expected.last, !expected.last);
    const auto seen = bus_.llr_beat();
    for (int k = 0; k < 8 * p_; ++k)
      if (BusReader::llr_field(seen, k) != BusReader::llr_field(expected, k))
        return mismatch(u, "LLR field " + std::to_string(k), BusReader::llr_field(expected, k),
                        BusReader::llr_field(seen, k));
  }

  const auto fs = bus_.symbols("fs_");
  const auto grid = bus_.grid();
  const auto cmt = bus_.commit();
  sbr_model::DmapIn in;
  in.fs = &fs;
  in.grid = &grid;
  in.cmt = &cmt;
  dmap_->clock(in);
}

}  // namespace sbr

namespace sbr {

namespace {

// unit boundaries in stream order, as the chain check names them
const char *const kBoundary[] = {"fe", "cdc", "cdg", "tr", "eqa", "eq", "foe", "cpr", "cpr_fb", "fs", "grid", "dmap"};

}  // namespace

ChainCheck::ChainCheck(Bench &bench, int p, int variant)
    : bench_(bench), bus_(bench, p, variant ? 31 : 15), p_(p), w_(p + 1), variant_(variant), rx_(p, variant) {
  boundary_names_.assign(std::begin(kBoundary), std::end(kBoundary));
  first_diff_.assign(boundary_names_.size(), -1);
}

void ChainCheck::read_controls(sbr_model::Controls &ctl) {
  auto level = [&](const char *name) { return static_cast<int>(bus_.number(name)); };
  auto level_signed = [&](const char *name) { return static_cast<int>(bus_.signed_number(name)); };
  ctl.dp_rst_n = bus_.flag("dp_rst_n");
  ctl.ctl_fe_skew_int = static_cast<uint32_t>(bus_.number("ctl_fe_skew_int"));
  ctl.ctl_fe_skew_frac = static_cast<uint32_t>(bus_.number("ctl_fe_skew_frac"));
  ctl.ctl_fe_dc_shift = level("ctl_fe_dc_shift");
  ctl.ctl_fe_gs_en = bus_.flag("ctl_fe_gs_en");
  ctl.ctl_fe_gs_shift = level("ctl_fe_gs_shift");
  ctl.ctl_fe_ovr_clear = bus_.flag("ctl_fe_ovr_clear");
  ctl.ctl_cd_target = level_signed("ctl_cd_target");
  if (variant_ == 0) {
    ctl.ctl_cd_step_max = level_signed("ctl_cd_step_max");
    ctl.ctl_cd_step_gap = level("ctl_cd_step_gap");
    ctl.ctl_scan_start = level_signed("ctl_scan_start");
    ctl.ctl_scan_stop = level_signed("ctl_scan_stop");
    ctl.ctl_scan_step = level("ctl_scan_step");
    ctl.ctl_scan_dwell = level("ctl_scan_dwell");
    ctl.seq_cd_load = bus_.flag("seq_cd_load");
    ctl.seq_scan_go = bus_.flag("seq_scan_go");
  }
  ctl.ctl_tr_kp = level("ctl_tr_kp");
  ctl.ctl_tr_ki = level("ctl_tr_ki");
  ctl.seq_tr_en = bus_.flag("seq_tr_en");
  ctl.seq_eqa_mode = level("seq_eqa_mode");
  ctl.seq_eqa_init = bus_.flag("seq_eqa_init");
  ctl.seq_eqa_track = bus_.flag("seq_eqa_track");
  ctl.ctl_eqa_div_thresh = level("ctl_eqa_div_thresh");
  ctl.seq_foe_go = bus_.flag("seq_foe_go");
  ctl.seq_foe_fine_en = bus_.flag("seq_foe_fine_en");
  ctl.ctl_foe_log2n = level("ctl_foe_log2n");
  ctl.ctl_foe_fine_shift = level("ctl_foe_fine_shift");
  ctl.seq_cpr_en = bus_.flag("seq_cpr_en");
  ctl.ctl_cpr_slip_n = level("ctl_cpr_slip_n");
  ctl.seq_fs_en = bus_.flag("seq_fs_en");
  ctl.ctl_fs_lock_n = level("ctl_fs_lock_n");
  ctl.ctl_fs_unlock_n = level("ctl_fs_unlock_n");
  ctl.cmt_valid = bus_.flag("cmt_valid");
  ctl.cmt_now = bus_.flag("cmt_now");
  ctl.cmt_frame = static_cast<uint16_t>(bus_.number("cmt_frame"));
  ctl.cmt_mod = level("cmt_mod");
  ctl.cmt_ntaps = level("cmt_ntaps");
  ctl.cmt_mu = level("cmt_mu");
  ctl.cmt_mu_track = level("cmt_mu_track");
}

bool ChainCheck::same_symbols(const char *prefix, const sbr_model::SymBeat &expected) {
  const auto seen = bus_.symbols(prefix);
  if (seen.valid != expected.valid) return false;
  if (!seen.valid) return true;
  return seen.index == expected.index && seen.xi == expected.xi && seen.xq == expected.xq && seen.yi == expected.yi &&
         seen.yq == expected.yq;
}

int64_t ChainCheck::first_difference(const std::string &boundary) const {
  for (size_t k = 0; k < boundary_names_.size(); ++k)
    if (boundary_names_[k] == boundary) return first_diff_[k];
  return -1;
}

void ChainCheck::note_boundary(int k, bool differs) {
  if (differs && first_diff_[k] < 0) first_diff_[k] = static_cast<int64_t>(cycle_);
}

// the cycle in which each unit boundary first differs, to name the unit on an LLR mismatch
void ChainCheck::compare_boundaries(const sbr_model::Outputs &o) {
  const auto fe = bus_.samples("fe_");
  note_boundary(0, fe.valid != o.fe.valid || (fe.valid && fe.lane != o.fe.lane));
  if (variant_ == 0) {
    const auto pre = bus_.samples("pre_");
    note_boundary(1, pre.valid != o.cdc.valid || (pre.valid && pre.lane != o.cdc.lane));
    const bool wr = bus_.flag("cdg_wr_en");
    note_boundary(2, wr != o.cdg_wr_en || bus_.flag("cdg_swap_req") != o.cdg_swap_req ||
                         (wr && (bus_.number("cdg_wr_addr") != o.cdg_wr_addr ||
                                 bus_.signed_number("cdg_wr_re") != o.cdg_wr_re ||
                                 bus_.signed_number("cdg_wr_im") != o.cdg_wr_im)));
  }
  const auto tr = bus_.tr_beat();
  note_boundary(3, tr.valid != o.tr.valid || (tr.valid && (tr.index != o.tr.index || tr.lane != o.tr.lane)));
  const bool load = bus_.flag("eqa_taps_load");
  bool taps_differ = load != o.eqa_taps_load || bus_.flag("eqa_align_ack") != o.eqa_align_ack;
  if (load && !taps_differ) {
    const auto taps = bus_.taps();
    for (size_t k = 0; k < taps.size() && !taps_differ; ++k)
      for (int f = 0; f < 4; ++f)
        taps_differ = taps_differ || taps[k][f].re != o.eqa_taps[k][f].re || taps[k][f].im != o.eqa_taps[k][f].im;
  }
  note_boundary(4, taps_differ);
  note_boundary(5, !same_symbols("eq_", o.eq));
  bool foe_differ = !same_symbols("foe_", o.foe);
  if (!foe_differ && o.foe.valid) foe_differ = bus_.foe_phase() != o.foe_phase;
  note_boundary(6, foe_differ);
  note_boundary(7, !same_symbols("cpr_", o.cpr));
  note_boundary(8, !same_symbols("cpr_fb_", o.cpr_fb));
  note_boundary(9, !same_symbols("fs_", o.fs));
  const auto g = bus_.grid();
  note_boundary(10, g.valid != o.grid.valid || g.load != o.grid.load || bus_.flag("fs_align_req") != o.fs_align_req ||
                        (g.valid && (g.start != o.grid.start || g.frame != o.grid.frame || g.swap != o.grid.swap ||
                                     g.conj != o.grid.conj || g.quad_x != o.grid.quad_x ||
                                     g.quad_y != o.grid.quad_y)));
}

void ChainCheck::check_port(const sbr_model::Outputs &o) {
  const auto seen = bus_.llr_beat();
  const auto &expected = o.m_axis;
  std::string what;
  int slot = -1;
  if (seen.valid != expected.valid) {
    what = std::string("m_axis_tvalid seen ") + (seen.valid ? "1" : "0") + ", expected " + (expected.valid ? "1" : "0");
  } else if (seen.valid) {
    if (seen.tuser != expected.tuser) {
      what = "m_axis_tuser seen " + std::to_string(seen.tuser) + ", expected " + std::to_string(expected.tuser);
    } else if (seen.last != expected.last) {
      what = std::string("m_axis_tlast seen ") + (seen.last ? "1" : "0") + ", expected " + (expected.last ? "1" : "0");
    } else {
      for (int k = 0; k < 8 * p_ && slot < 0; ++k) {
        const int s = BusReader::llr_field(seen, k), e = BusReader::llr_field(expected, k);
        if (s == e) continue;
        slot = k / 8;
        what = "LLR field " + std::to_string(k % 8) + " seen " + std::to_string(s) + ", expected " + std::to_string(e);
      }
    }
  }
  note_boundary(11, !what.empty());
  if (what.empty()) {
    if (seen.valid) {
      ++beats_;
      if (seen.last) ++frames_;
    }
    return;
  }

  int first = -1;
  for (size_t k = 0; k < first_diff_.size(); ++k)
    if (first_diff_[k] >= 0 && (first < 0 || first_diff_[k] < first_diff_[first])) first = static_cast<int>(k);
  char buf[512];
  std::snprintf(buf, sizeof buf, "datapath cycle %llu, beat %llu, slot %d: %s; first differing boundary %s at cycle %lld",
                static_cast<unsigned long long>(cycle_), static_cast<unsigned long long>(beats_), slot, what.c_str(),
                boundary_names_[first].c_str(), static_cast<long long>(first_diff_[first]));
  failure_ = buf;
}

void ChainCheck::sample() {
  if (failed()) return;
  const std::string gap = bus_.missing(
      {"dp_rst_n", "adc_xi", "adc_valid", "ctl_fe_skew_int", "ctl_cd_target", "ctl_tr_kp", "seq_tr_en", "seq_eqa_mode",
       "seq_eqa_track", "ctl_eqa_div_thresh", "seq_foe_go", "seq_cpr_en", "seq_fs_en", "ctl_fs_lock_n", "cmt_valid",
       "cmt_mu", "cmt_mu_track", "m_axis_tvalid", "m_axis_tdata", "fe_valid", "tr_valid", "eq_valid", "foe_valid", "cpr_valid", "fs_valid"});
  if (!gap.empty()) {
    failure_ = gap;
    return;
  }

  // the model starts with the design's datapath reset and then follows dp_rst_n itself
  if (bench_.in_reset()) {
    seen_reset_ = seen_reset_ || bench_.cycle() > 2;
    return;
  }
  if (!running_) {
    if (!seen_reset_ && bus_.flag("dp_rst_n")) return;
    if (!bus_.flag("dp_rst_n")) {
      seen_reset_ = true;
      return;
    }
    running_ = true;
  }

  read_controls(rx_.ctl);
  const bool adc_valid = bus_.flag("adc_valid");
  const auto adc = bus_.lanes("adc_", 2 * p_, 8);
  rx_.step(adc, adc_valid);
  if (!rx_.ctl.dp_rst_n) {
    cycle_ = 0;
    return;
  }
  compare_boundaries(rx_.out());
  check_port(rx_.out());
  ++cycle_;
}

}  // namespace sbr
