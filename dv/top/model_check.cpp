#include "model_check.h"

#include <cstdio>

namespace sbr {

namespace {

const char *const kAdc[4] = {"xi", "xq", "yi", "yq"};

}  // namespace

ModelCheck::ModelCheck(Bench &bench, int p, int ntaps, bool metro)
    : bench_(bench), p_(p), w_(p + 1), ntaps_(ntaps), metro_(metro) {
  units_ = {{"fe"}, {"tr"}, {"eq"}, {"foe"}, {"dmap"}, {"cpr"}, {"fs"}, {"eqa"}, {"cdc"}, {"cdg"}};
  if (!metro) units_.resize(8);
}

Probe &ModelCheck::probe(const std::string &name) {
  auto it = probes_.find(name);
  if (it == probes_.end()) it = probes_.emplace(name, Probe(bench_.context(), name)).first;
  return it->second;
}

bool ModelCheck::need(Unit &u, std::initializer_list<const char *> names) {
  for (const char *n : names) {
    if (!probe(n).ok()) {
      if (u.failure.empty()) u.failure = std::string("no public wire ") + n + " in sbr_top";
      u.active = false;
      return false;
    }
  }
  return true;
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

std::array<std::vector<int>, 4> ModelCheck::lanes(const char *prefix, const char *const *suffix, int count,
                                                  int width) {
  std::array<std::vector<int>, 4> out;
  for (int lane = 0; lane < 4; ++lane) {
    const Probe &pr = probe(std::string(prefix) + suffix[lane]);
    out[lane].resize(count);
    for (int k = 0; k < count; ++k) out[lane][k] = static_cast<int>(pr.field(k, width));
  }
  return out;
}

bool ModelCheck::compare_lanes(Unit &u, const char *probe_prefix, const char *name_prefix, const char *item,
                               int count, int width, const std::array<std::vector<int>, 4> &expected) {
  const auto seen = lanes(probe_prefix, kAdc, count, width);
  for (int lane = 0; lane < 4; ++lane)
    for (int k = 0; k < count; ++k)
      if (seen[lane][k] != expected[lane][k]) {
        mismatch(u, std::string(name_prefix) + kAdc[lane] + " " + item + " " + std::to_string(k), expected[lane][k],
                 seen[lane][k]);
        return false;
      }
  return true;
}

void ModelCheck::sample() {
  if (!need(units_[0], {"dp_rst_n"})) {
    for (auto &u : units_)
      if (u.failure.empty()) u.failure = units_[0].failure, u.active = false;
    return;
  }
  // the model starts in the first cycle after a datapath reset that the bench saw
  if (bench_.in_reset() || !probe("dp_rst_n").value()) {
    running_ = false;
    seen_reset_ = seen_reset_ || !bench_.in_reset() || bench_.cycle() > 2;
    return;
  }
  if (!running_ && !seen_reset_) return;
  if (!running_) {
    running_ = true;
    cycle_ = 0;
    fe_.reset(new model::FrontEnd(p_));
    tr_.reset(new model::TimingRecovery(p_));
    eq_.reset(new model::Equalizer(p_, ntaps_, eq_load_lead, eq_latency));
    foe_.reset(new model::FreqOffset(p_));
    cdc_.reset(new model::DispersionComp(p_));
    cdg_.reset(new model::CoefGen());
    cpr_.reset(new model::CarrierPhase(p_, cpr_latency));
    fs_.reset(new model::FrameSync(p_));
    eqa_.reset(new model::Adaptation(p_, ntaps_));
    dmap_.reset(new model::Demapper(p_));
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
  model::FeConfig cfg;
  for (int lane = 0; lane < 4; ++lane) {
    cfg.skew_int[lane] = static_cast<int>(probe("ctl_fe_skew_int").field(lane, 6, false));
    cfg.skew_frac[lane] = static_cast<int>(probe("ctl_fe_skew_frac").field(lane, 5, false));
  }
  cfg.dc_shift = static_cast<int>(probe("ctl_fe_dc_shift").value());
  cfg.gs_en = probe("ctl_fe_gs_en").value() != 0;
  cfg.gs_shift = static_cast<int>(probe("ctl_fe_gs_shift").value());
  const auto adc = lanes("adc_", kAdc, 2 * p_, 8);
  const auto out = fe_->step(adc, probe("adc_valid").value() != 0, cfg, probe("ctl_fe_ovr_clear").value() != 0);

  const bool valid = probe("fe_valid").value() != 0;
  if (valid != out.valid) return mismatch(u, "fe_valid", out.valid, valid);
  if (!valid) return;
  ++u.beats;
  if ((probe("fe_nodata").value() != 0) != out.nodata) return mismatch(u, "fe_nodata", out.nodata, !out.nodata);
  compare_lanes(u, "fe_", "fe_", "sample", 2 * p_, 10, out.lanes);
}

void ModelCheck::check_tr(Unit &u) {
  const char *src = "pre_";
  const std::string src_valid = std::string(src) + "valid";
  if (!need(u, {src_valid.c_str(), "ctl_tr_kp", "ctl_tr_ki", "seq_tr_en", "tr_valid", "tr_index", "tr_xi", "tr_xq",
                "tr_yi", "tr_yq", "tr_tone_valid", "tr_tone_mag", "tr_sts_lock", "tr_sts_freq"}))
    return;
  const auto in = lanes(src, kAdc, 2 * p_, 10);
  const auto beat = tr_->step(in, probe(src_valid).value() != 0, static_cast<int>(probe("ctl_tr_kp").value()),
                              static_cast<int>(probe("ctl_tr_ki").value()), probe("seq_tr_en").value() != 0);
  const bool valid = probe("tr_valid").value() != 0;
  if (valid != beat.valid) return mismatch(u, "tr_valid", beat.valid, valid);
  const auto &st = tr_->status();
  if ((probe("tr_tone_valid").value() != 0) != st.tone_valid)
    return mismatch(u, "tr_tone_valid", st.tone_valid, !st.tone_valid);
  // a tone magnitude mismatch is reported, and the beats are still compared
  if (st.tone_valid && static_cast<int>(probe("tr_tone_mag").value()) != st.tone_mag && !tone_reported_++)
    mismatch(u, "tr_tone_mag", st.tone_mag, static_cast<int64_t>(probe("tr_tone_mag").value()), false);
  if (probe("tr_sts_freq").field(0, 24) != st.freq)
    return mismatch(u, "tr_sts_freq", st.freq, probe("tr_sts_freq").field(0, 24));
  if (!valid) return;
  ++u.beats;
  if (static_cast<uint32_t>(probe("tr_index").value()) != beat.index)
    return mismatch(u, "tr_index", beat.index, static_cast<int64_t>(probe("tr_index").value()));
  compare_lanes(u, "tr_", "tr_", "sample", 2 * w_, 10, beat.lanes);
}

void ModelCheck::check_eq(Unit &u) {
  if (!need(u, {"tr_valid", "tr_index", "eqa_taps", "eqa_taps_load", "grid_valid", "grid_start", "grid_frame",
                "cmt_valid", "cmt_now", "cmt_frame", "cmt_ntaps", "eq_valid", "eq_index", "eq_xi", "eq_xq", "eq_yi",
                "eq_yq", "eq_tapset"}))
    return;
  model::EqInputs in;
  in.tr_valid = probe("tr_valid").value() != 0;
  in.tr_index = static_cast<uint32_t>(probe("tr_index").value());
  if (in.tr_valid) in.tr = lanes("tr_", kAdc, 2 * w_, 10);
  in.taps_load = probe("eqa_taps_load").value() != 0;
  if (in.taps_load) {
    in.taps.resize(8 * ntaps_);
    for (int k = 0; k < 8 * ntaps_; ++k) in.taps[k] = static_cast<int>(probe("eqa_taps").field(k, 10));
  }
  in.grid_valid = probe("grid_valid").value() != 0;
  in.grid_start = static_cast<uint32_t>(probe("grid_start").value());
  in.grid_frame = static_cast<uint16_t>(probe("grid_frame").value());
  in.cmt_valid = probe("cmt_valid").value() != 0;
  in.cmt_now = probe("cmt_now").value() != 0;
  in.cmt_frame = static_cast<uint16_t>(probe("cmt_frame").value());
  in.cmt_ntaps = static_cast<int>(probe("cmt_ntaps").value());
  const auto beat = eq_->step(in);

  const bool valid = probe("eq_valid").value() != 0;
  if (valid != beat.valid) return mismatch(u, "eq_valid", beat.valid, valid);
  if (!valid) return;
  ++u.beats;
  if (static_cast<uint32_t>(probe("eq_index").value()) != beat.index)
    return mismatch(u, "eq_index", beat.index, static_cast<int64_t>(probe("eq_index").value()));
  if (static_cast<int>(probe("eq_tapset").value()) != beat.tapset)
    return mismatch(u, "eq_tapset", beat.tapset, static_cast<int64_t>(probe("eq_tapset").value()));
  compare_lanes(u, "eq_", "eq_", "symbol", w_, 12, beat.out);
}

}  // namespace sbr

namespace sbr {

model::SymbolBeat ModelCheck::symbols(const char *prefix) {
  model::SymbolBeat b;
  const std::string pre(prefix);
  b.valid = probe(pre + "valid").value() != 0;
  b.index = static_cast<uint32_t>(probe(pre + "index").value());
  if (b.valid) b.lanes = lanes(prefix, kAdc, w_, 12);
  return b;
}

void ModelCheck::check_foe(Unit &u) {
  if (!need(u, {"eq_valid", "eq_index", "eq_xi", "cpr_phase_valid", "cpr_phase_x", "cpr_phase_y", "seq_foe_go",
                "seq_foe_fine_en", "ctl_foe_log2n", "ctl_foe_fine_shift", "foe_valid", "foe_index", "foe_xi",
                "foe_xq", "foe_yi", "foe_yq", "foe_phase", "foe_sts_freq", "foe_sts_coarse_done"}))
    return;
  model::FoeInputs in;
  in.eq = symbols("eq_");
  in.phase_valid = probe("cpr_phase_valid").value() != 0;
  in.phase_x = static_cast<int>(probe("cpr_phase_x").value());
  in.phase_y = static_cast<int>(probe("cpr_phase_y").value());
  in.go = probe("seq_foe_go").value() != 0;
  in.fine_en = probe("seq_foe_fine_en").value() != 0;
  in.log2n = static_cast<int>(probe("ctl_foe_log2n").value());
  in.fine_shift = static_cast<int>(probe("ctl_foe_fine_shift").value());
  const auto out = foe_->step(in);
  if (probe("foe_sts_freq").field(0, 24) != out.freq)
    return mismatch(u, "foe_sts_freq", out.freq, probe("foe_sts_freq").field(0, 24));
  if ((probe("foe_sts_coarse_done").value() != 0) != out.coarse_done)
    return mismatch(u, "foe_sts_coarse_done", out.coarse_done, !out.coarse_done);
  const bool valid = probe("foe_valid").value() != 0;
  if (valid != out.beat.valid) return mismatch(u, "foe_valid", out.beat.valid, valid);
  if (!valid) return;
  ++u.beats;
  if (static_cast<uint32_t>(probe("foe_index").value()) != out.beat.index)
    return mismatch(u, "foe_index", out.beat.index, static_cast<int64_t>(probe("foe_index").value()));
  for (int m = 0; m < w_; ++m)
    if (probe("foe_phase").field(m, 16, false) != out.phase[m])
      return mismatch(u, "foe_phase lane " + std::to_string(m), out.phase[m], probe("foe_phase").field(m, 16, false));
  compare_lanes(u, "foe_", "foe_", "symbol", w_, 12, out.beat.lanes);
}

void ModelCheck::check_dmap(Unit &u) {
  if (!need(u, {"fs_valid", "fs_index", "fs_xi", "grid_valid", "grid_start", "grid_frame", "cmt_valid", "cmt_now",
                "cmt_frame", "cmt_mod", "m_axis_tvalid", "m_axis_tlast", "m_axis_tuser", "m_axis_tdata",
                "dmap_sts_nvar_x", "dmap_sts_nvar_y"}))
    return;
  model::DmapInputs in;
  in.fs = symbols("fs_");
  in.grid_valid = probe("grid_valid").value() != 0;
  in.grid_start = static_cast<uint32_t>(probe("grid_start").value());
  in.grid_frame = static_cast<uint16_t>(probe("grid_frame").value());
  in.cmt_valid = probe("cmt_valid").value() != 0;
  in.cmt_now = probe("cmt_now").value() != 0;
  in.cmt_frame = static_cast<uint16_t>(probe("cmt_frame").value());
  in.cmt_mod = static_cast<int>(probe("cmt_mod").value());
  const auto out = dmap_->step(in);
  if (static_cast<int>(probe("dmap_sts_nvar_x").value()) != out.nvar_x)
    return mismatch(u, "dmap_sts_nvar_x", out.nvar_x, static_cast<int64_t>(probe("dmap_sts_nvar_x").value()));
  if (static_cast<int>(probe("dmap_sts_nvar_y").value()) != out.nvar_y)
    return mismatch(u, "dmap_sts_nvar_y", out.nvar_y, static_cast<int64_t>(probe("dmap_sts_nvar_y").value()));
  const bool valid = probe("m_axis_tvalid").value() != 0;
  if (valid != out.beat.valid) return mismatch(u, "m_axis_tvalid", out.beat.valid, valid);
  if (!valid) return;
  ++u.beats;
  if (static_cast<uint32_t>(probe("m_axis_tuser").value()) != out.beat.user)
    return mismatch(u, "m_axis_tuser", out.beat.user, static_cast<int64_t>(probe("m_axis_tuser").value()));
  if ((probe("m_axis_tlast").value() != 0) != out.beat.last)
    return mismatch(u, "m_axis_tlast", out.beat.last, !out.beat.last);
  for (int k = 0; k < 8 * p_; ++k)
    if (probe("m_axis_tdata").field(k, 6) != out.beat.llr[k])
      return mismatch(u, "LLR field " + std::to_string(k), out.beat.llr[k], probe("m_axis_tdata").field(k, 6));
}

}  // namespace sbr

namespace sbr {

void ModelCheck::check_cdc(Unit &u) {
  if (!need(u, {"fe_valid", "fe_xi", "cdg_wr_en", "cdg_wr_addr", "cdg_wr_re", "cdg_wr_im", "cdg_swap_req",
                "pre_valid", "pre_xi", "pre_xq", "pre_yi", "pre_yq", "cdc_bank", "cdc_active_bank"}))
    return;
  model::CdcInputs in;
  in.fe_valid = probe("fe_valid").value() != 0;
  in.fe = lanes("fe_", kAdc, 2 * p_, 10);
  in.wr_en = probe("cdg_wr_en").value() != 0;
  in.wr_addr = static_cast<int>(probe("cdg_wr_addr").value());
  in.wr_re = static_cast<int>(probe("cdg_wr_re").field(0, 12));
  in.wr_im = static_cast<int>(probe("cdg_wr_im").field(0, 12));
  in.swap_req = probe("cdg_swap_req").value() != 0;
  const auto out = cdc_->step(in);
  if (static_cast<int>(probe("cdc_active_bank").value()) != out.active_bank)
    return mismatch(u, "cdc_active_bank", out.active_bank, static_cast<int64_t>(probe("cdc_active_bank").value()));
  const bool valid = probe("pre_valid").value() != 0;
  if (valid != out.valid) return mismatch(u, "cdc_valid", out.valid, valid);
  if (!valid) return;
  if (static_cast<int>(probe("cdc_bank").value()) != out.bank)
    return mismatch(u, "cdc_bank", out.bank, static_cast<int64_t>(probe("cdc_bank").value()));
  if (!out.known) return;
  ++u.beats;
  compare_lanes(u, "pre_", "cdc_", "sample", 2 * p_, 10, out.lanes);
}

}  // namespace sbr

namespace sbr {

void ModelCheck::check_cdg(Unit &u) {
  if (!need(u, {"ctl_cd_target", "ctl_cd_step_max", "ctl_cd_step_gap", "seq_cd_load", "seq_scan_go", "cdc_swap_ack",
                "cdg_wr_en", "cdg_wr_addr", "cdg_wr_re", "cdg_wr_im", "cdg_swap_req", "cdg_sts_cd_current",
                "cdg_sts_busy"}))
    return;
  model::CdgInputs in;
  in.target = static_cast<int>(probe("ctl_cd_target").field(0, 16));
  in.step_max = static_cast<int>(probe("ctl_cd_step_max").field(0, 16));
  in.step_gap = static_cast<int>(probe("ctl_cd_step_gap").field(0, 16, false));
  in.load = probe("seq_cd_load").value() != 0;
  in.scan_go = probe("seq_scan_go").value() != 0;
  in.swap_ack = probe("cdc_swap_ack").value() != 0;
  if (in.scan_go) {
    u.failure = u.failure.empty() ? "blind scan started, which the model does not cover" : u.failure;
    u.active = false;
    return;
  }
  const auto out = cdg_->step(in);
  if ((probe("cdg_sts_busy").value() != 0) != out.busy) return mismatch(u, "cdg_sts_busy", out.busy, !out.busy);
  if (probe("cdg_sts_cd_current").field(0, 16) != out.cd_current)
    return mismatch(u, "cdg_sts_cd_current", out.cd_current, probe("cdg_sts_cd_current").field(0, 16));
  if ((probe("cdg_swap_req").value() != 0) != out.swap_req)
    return mismatch(u, "cdg_swap_req", out.swap_req, !out.swap_req);
  const bool wr = probe("cdg_wr_en").value() != 0;
  if (wr != out.wr_en) return mismatch(u, "cdg_wr_en", out.wr_en, wr);
  if (!wr) return;
  ++u.beats;
  if (static_cast<int>(probe("cdg_wr_addr").value()) != out.wr_addr)
    return mismatch(u, "cdg_wr_addr", out.wr_addr, static_cast<int64_t>(probe("cdg_wr_addr").value()));
  if (probe("cdg_wr_re").field(0, 12) != out.wr_re)
    return mismatch(u, "cdg_wr_re bin " + std::to_string(out.wr_addr), out.wr_re, probe("cdg_wr_re").field(0, 12));
  if (probe("cdg_wr_im").field(0, 12) != out.wr_im)
    return mismatch(u, "cdg_wr_im bin " + std::to_string(out.wr_addr), out.wr_im, probe("cdg_wr_im").field(0, 12));
}

}  // namespace sbr

namespace sbr {

void ModelCheck::check_cpr(Unit &u) {
  if (!need(u, {"foe_valid", "foe_index", "foe_xi", "foe_phase", "grid_valid", "grid_load", "grid_start",
                "grid_frame", "grid_swap", "grid_conj", "grid_quad_x", "grid_quad_y", "cmt_valid", "cmt_now",
                "cmt_frame", "cmt_mod", "seq_cpr_en", "ctl_cpr_slip_n", "cpr_valid", "cpr_index", "cpr_xi",
                "cpr_fb_valid", "cpr_fb_index", "cpr_fb_xi", "cpr_phase_valid", "cpr_phase_x", "cpr_phase_y",
                "cpr_sts_lock", "cpr_sts_slip_count", "cpr_evt_slip"}))
    return;
  model::CprInputs in;
  in.foe = symbols("foe_");
  in.foe_phase.resize(w_);
  for (int m = 0; m < w_; ++m) in.foe_phase[m] = static_cast<int>(probe("foe_phase").field(m, 16, false));
  in.grid_valid = probe("grid_valid").value() != 0;
  in.grid_load = probe("grid_load").value() != 0;
  in.grid_start = static_cast<uint32_t>(probe("grid_start").value());
  in.grid_frame = static_cast<uint16_t>(probe("grid_frame").value());
  in.grid_swap = probe("grid_swap").value() != 0;
  in.grid_conj = probe("grid_conj").value() != 0;
  in.grid_quad_x = static_cast<int>(probe("grid_quad_x").value());
  in.grid_quad_y = static_cast<int>(probe("grid_quad_y").value());
  in.cmt_valid = probe("cmt_valid").value() != 0;
  in.cmt_now = probe("cmt_now").value() != 0;
  in.cmt_frame = static_cast<uint16_t>(probe("cmt_frame").value());
  in.cmt_mod = static_cast<int>(probe("cmt_mod").value());
  in.enable = probe("seq_cpr_en").value() != 0;
  in.slip_n = static_cast<int>(probe("ctl_cpr_slip_n").value());
  const auto out = cpr_->step(in);

  if ((probe("cpr_sts_lock").value() != 0) != out.lock) return mismatch(u, "cpr_sts_lock", out.lock, !out.lock);
  if (static_cast<int>(probe("cpr_sts_slip_count").value()) != out.slip_count)
    return mismatch(u, "cpr_sts_slip_count", out.slip_count, static_cast<int64_t>(probe("cpr_sts_slip_count").value()));
  if ((probe("cpr_evt_slip").value() != 0) != out.evt_slip) return mismatch(u, "cpr_evt_slip", out.evt_slip, !out.evt_slip);
  const bool pv = probe("cpr_phase_valid").value() != 0;
  if (pv != out.phase_valid) return mismatch(u, "cpr_phase_valid", out.phase_valid, pv);
  if (pv && static_cast<int>(probe("cpr_phase_x").value()) != out.phase_x)
    return mismatch(u, "cpr_phase_x", out.phase_x, static_cast<int64_t>(probe("cpr_phase_x").value()));
  if (pv && static_cast<int>(probe("cpr_phase_y").value()) != out.phase_y)
    return mismatch(u, "cpr_phase_y", out.phase_y, static_cast<int64_t>(probe("cpr_phase_y").value()));
  const bool valid = probe("cpr_valid").value() != 0;
  if (valid != out.beat.valid) return mismatch(u, "cpr_valid", out.beat.valid, valid);
  const bool fb_valid = probe("cpr_fb_valid").value() != 0;
  if (fb_valid != out.fb.valid) return mismatch(u, "cpr_fb_valid", out.fb.valid, fb_valid);
  if (valid) {
    ++u.beats;
    if (static_cast<uint32_t>(probe("cpr_index").value()) != out.beat.index)
      return mismatch(u, "cpr_index", out.beat.index, static_cast<int64_t>(probe("cpr_index").value()));
    if (!compare_lanes(u, "cpr_", "cpr_", "symbol", w_, 12, out.beat.lanes)) return;
  }
  if (!fb_valid) return;
  if (static_cast<uint32_t>(probe("cpr_fb_index").value()) != out.fb.index)
    return mismatch(u, "cpr_fb_index", out.fb.index, static_cast<int64_t>(probe("cpr_fb_index").value()));
  compare_lanes(u, "cpr_fb_", "cpr_fb_", "symbol", w_, 12, out.fb.lanes);
}

}  // namespace sbr

namespace sbr {

void ModelCheck::check_fs(Unit &u) {
  if (!need(u, {"cpr_valid", "cpr_index", "cpr_xi", "seq_fs_en", "ctl_fs_lock_n", "ctl_fs_unlock_n", "fs_valid",
                "fs_index", "fs_xi", "fs_xq", "fs_yi", "fs_yq", "grid_valid", "grid_load", "grid_start", "grid_frame",
                "grid_swap", "grid_conj", "grid_quad_x", "grid_quad_y", "fs_sts_lock", "fs_sts_frnum_ok",
                "fs_sts_check_fail", "fs_evt_lost"}))
    return;
  model::FsInputs in;
  in.cpr = symbols("cpr_");
  in.enable = probe("seq_fs_en").value() != 0;
  in.lock_n = static_cast<int>(probe("ctl_fs_lock_n").value());
  in.unlock_n = static_cast<int>(probe("ctl_fs_unlock_n").value());
  const auto out = fs_->step(in);
  auto flag = [&](const char *name, bool expected) {
    const bool seen = probe(name).value() != 0;
    if (seen != expected) mismatch(u, name, expected, seen);
    return seen == expected;
  };
  if (!flag("fs_sts_lock", out.lock) || !flag("grid_valid", out.grid_valid) || !flag("grid_load", out.grid_load) ||
      !flag("fs_sts_frnum_ok", out.frnum_ok) || !flag("fs_evt_lost", out.evt_lost))
    return;
  if (static_cast<int>(probe("fs_sts_check_fail").value()) != out.check_fail)
    return mismatch(u, "fs_sts_check_fail", out.check_fail, static_cast<int64_t>(probe("fs_sts_check_fail").value()));
  if (out.grid_valid) {
    if (static_cast<uint32_t>(probe("grid_start").value()) != out.grid_start)
      return mismatch(u, "grid_start", out.grid_start, static_cast<int64_t>(probe("grid_start").value()));
    if (static_cast<uint16_t>(probe("grid_frame").value()) != out.grid_frame)
      return mismatch(u, "grid_frame", out.grid_frame, static_cast<int64_t>(probe("grid_frame").value()));
    if (!flag("grid_swap", out.grid_swap) || !flag("grid_conj", out.grid_conj)) return;
    if (static_cast<int>(probe("grid_quad_x").value()) != out.grid_quad_x)
      return mismatch(u, "grid_quad_x", out.grid_quad_x, static_cast<int64_t>(probe("grid_quad_x").value()));
    if (static_cast<int>(probe("grid_quad_y").value()) != out.grid_quad_y)
      return mismatch(u, "grid_quad_y", out.grid_quad_y, static_cast<int64_t>(probe("grid_quad_y").value()));
  }
  const bool valid = probe("fs_valid").value() != 0;
  if (valid != out.beat.valid) return mismatch(u, "fs_valid", out.beat.valid, valid);
  if (!valid) return;
  ++u.beats;
  if (static_cast<uint32_t>(probe("fs_index").value()) != out.beat.index)
    return mismatch(u, "fs_index", out.beat.index, static_cast<int64_t>(probe("fs_index").value()));
  compare_lanes(u, "fs_", "fs_", "symbol", w_, 12, out.beat.lanes);
}

}  // namespace sbr

namespace sbr {

void ModelCheck::check_eqa(Unit &u) {
  if (!need(u, {"tr_valid", "tr_index", "tr_xi", "eq_valid", "eq_index", "eq_xi", "cpr_fb_valid", "cpr_fb_index",
                "cpr_fb_xi", "seq_eqa_mode", "seq_eqa_init", "grid_valid", "grid_start", "grid_frame", "cmt_valid",
                "cmt_now", "cmt_frame", "cmt_ntaps", "cmt_mu", "cmt_mod", "eqa_taps", "eqa_taps_load",
                "eqa_sts_converged"}))
    return;
  model::EqaInputs in;
  in.tr_valid = probe("tr_valid").value() != 0;
  in.tr_index = static_cast<uint32_t>(probe("tr_index").value());
  if (in.tr_valid) in.tr = lanes("tr_", kAdc, 2 * w_, 10);
  in.eq = symbols("eq_");
  in.fb = symbols("cpr_fb_");
  // optional delay of the mode, to tell a timing offset from an arithmetic mismatch
  mode_history_.push_back(static_cast<int>(probe("seq_eqa_mode").value()));
  while (static_cast<int>(mode_history_.size()) > eqa_mode_delay + 1) mode_history_.pop_front();
  in.mode = mode_history_.front();
  in.init = probe("seq_eqa_init").value() != 0;
  in.grid_valid = probe("grid_valid").value() != 0;
  in.grid_start = static_cast<uint32_t>(probe("grid_start").value());
  in.grid_frame = static_cast<uint16_t>(probe("grid_frame").value());
  in.cmt_valid = probe("cmt_valid").value() != 0;
  in.cmt_now = probe("cmt_now").value() != 0;
  in.cmt_frame = static_cast<uint16_t>(probe("cmt_frame").value());
  in.cmt_ntaps = static_cast<int>(probe("cmt_ntaps").value());
  in.cmt_mu = static_cast<int>(probe("cmt_mu").value());
  in.cmt_mod = static_cast<int>(probe("cmt_mod").value());
  const auto out = eqa_->step(in);
  const bool load = probe("eqa_taps_load").value() != 0;
  if (load != out.taps_load) return mismatch(u, "eqa_taps_load", out.taps_load, load);
  if (!load) return;
  ++u.beats;
  int differ = 0, first = -1;
  for (int k = 0; k < 8 * ntaps_; ++k)
    if (probe("eqa_taps").field(k, 10) != out.taps[k]) {
      ++differ;
      if (first < 0) first = k;
    }
  if (differ)
    return mismatch(u,
                    "eqa_taps field " + std::to_string(first) + " (" + std::to_string(differ) +
                        " fields differ, mode " + std::to_string(in.mode) + ")",
                    out.taps[first], probe("eqa_taps").field(first, 10));
}

}  // namespace sbr
