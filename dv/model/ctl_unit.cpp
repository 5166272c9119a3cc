#include <algorithm>

#include "ctl.h"

namespace sbr_model {

namespace {

enum Offset : uint32_t {
  kId = 0x000,
  kCtrl = 0x008,
  kFeSkewInt = 0x010,
  kFeSkewFrac = 0x014,
  kFeCfg = 0x018,
  kLosCfg = 0x01c,
  kCdTarget = 0x020,
  kCdStep = 0x024,
  kScanRange = 0x028,
  kScanStep = 0x02c,
  kTrCfg = 0x030,
  kEqaCfg = 0x034,
  kFoeCfg = 0x038,
  kCprFsCfg = 0x03c,
  kSeqTo0 = 0x040,
  kSeqTo1 = 0x044,
  kSeqTo2 = 0x048,
  kSeqTo3 = 0x04c,
  kSeqTo4 = 0x050,
  kHealth = 0x054,
  kShadow = 0x080,
  kCommit = 0x084,
  kCmtStatus = 0x088,
  kCmtApplied = 0x08c,
  kActive = 0x090,
  kStatus = 0x100,
  kFrame = 0x104,
  kSeqInfo = 0x108,
  kFsStatus = 0x10c,
  kCntOvrX = 0x120,
  kCntOvrY = 0x124,
  kCntNodata = 0x128,
  kCntEqa = 0x12c,
  kCntCprFs = 0x130,
  kCntSwap = 0x134,
  kMonNvar = 0x140,
  kMonSnr = 0x144,
  kMonCd = 0x148,
  kMonFoe = 0x14c,
  kMonTr = 0x150,
  kMonEqa = 0x154,
  kIrqStatus = 0x180,
  kIrqEnable = 0x184,
};

enum Irq {
  kIrqCmtDone,
  kIrqCmtLate,
  kIrqCmtOverdue,
  kIrqAcqLocked,
  kIrqAcqRestart,
  kIrqAcqTimeout,
  kIrqFrameLost,
  kIrqLos,
  kIrqDiverge,
  kIrqSing,
  kIrqSlip,
  kIrqScanDone,
  kIrqDpRstDone,
  kIrqPolSkew,
  kIrqLowSnr,
};

enum Cause { kCauseStart = 1, kCauseImmediate, kCauseSoftReset, kCauseTimeout, kCauseFrameLost, kCauseDiverge, kCauseLos, kCauseLowSnr, kCauseUnconverged };

constexpr uint32_t kRespOkay = 0;
constexpr uint32_t kRespSlverr = 2;
constexpr int kDpRstCycles = 16;
constexpr uint32_t kCommitLead = 2;
constexpr uint32_t kMinDwell = 16;
constexpr int kRestartGap = 4;
constexpr uint32_t kTimerMax = (1u << 24) - 1;

uint32_t lanes(uint32_t strb) {
  uint32_t m = 0;
  for (int b = 0; b < 4; b++)
    if ((strb >> b) & 1) m |= 0xffu << (8 * b);
  return m;
}

uint32_t sext24(uint32_t v) { return (v & 0x800000u) ? (v | 0xff000000u) : (v & 0xffffffu); }

uint32_t saturate_add(uint32_t v, uint32_t limit) { return v < limit ? v + 1 : limit; }

}  // namespace

CtlUnit::CtlUnit(int p, int variant) : p_(p), variant_(variant) {
  for (const Register &r : Ctl::register_map(p, variant)) {
    map_[r.offset >> 2] = {r.access, r.reset, r.write_mask};
    mapped_[r.offset >> 2] = true;
  }
  reset();
}

void CtlUnit::reset() {
  for (size_t i = 0; i < regs_.size(); i++) regs_[i] = mapped_[i] ? map_[i].reset : 0;
  ports_open_ = aw_held_ = w_held_ = ar_held_ = bvalid_ = rvalid_ = false;
  aw_addr_ = w_data_ = w_strb_ = ar_addr_ = bresp_ = rdata_ = rresp_ = 0;
  soft_pulse_ = start_pulse_ = stop_pulse_ = clear_pulse_ = imm_pulse_ = cd_write_pulse_ = false;
  dp_count_ = 0;
  dp_done_ = false;
  commit_events_ = 0;
  sequencer_events_ = 0;
  cmt_valid_ = cmt_now_ = false;
  cmt_frame_ = 0;
  active_ = regs_[kActive >> 2];
  cmt_values_ = active_;
  pending_values_ = 0;
  pending_ = sent_ = late_ = overdue_ = false;
  acks_ = effective_ = applied_ = 0;
  beat_valid_ = false;
  beat_frame_ = beat_position_ = 0;
  known_ = grid_seen_ = counting_ = carry_ = false;
  frame_ = position_ = 0;
  state_ = kIdle;
  gap_ = 0;
  timer_ = 0;
  scan_seen_ = false;
  nodata_run_ = 0;
  los_declared_ = los_ = false;
  los_run_declared_ = false;
  unconverged_run_ = 0;
  div_seen_ = false;
  div_age_ = 0;
  gear_ = false;
  blind_ = false;
  load_seen_ = false;
  load_age_ = 0;
  low_count_ = 0;
  low_events_ = 0;
  cause_ = from_ = to_ = restarts_ = 0;
  restart_events_ = 0;
  nodata_count_ = swap_count_ = 0;
  mon_nvar_ = mon_cd_ = mon_foe_ = mon_tr_ = mon_eqa_ = 0;
  snr_delay_.fill(0);
  skew_last_ = 0;
  skew_event_ = false;
  scan_done_last_ = false;
  scan_event_ = false;
  irq_status_ = 0;
  irq_ = false;
  update_outputs();
}

uint32_t CtlUnit::timeout_of(int state) const {
  switch (state) {
    case kCd:
      return field(kCtrl, 9, 1) ? field(kSeqTo1, 0, 16) : field(kSeqTo0, 16, 16);
    case kTr:
      return field(kSeqTo1, 16, 16);
    case kCma:
      return field(kSeqTo2, 0, 16);
    case kFoe:
      return field(kSeqTo2, 16, 16);
    case kCpr:
      return field(kSeqTo3, 0, 16);
    case kFs:
      return field(kSeqTo3, 16, 16);
    default:
      return 0;
  }
}

bool CtlUnit::step_done(const CtlIn &in) const {
  if (gap_ != 0 || timer_ < kMinDwell) return false;
  switch (state_) {
    case kSettle:
      return !in.fe_nodata && timer_ >= field(kSeqTo0, 0, 16) * time_unit();
    case kCd:
      if (field(kCtrl, 9, 1)) return scan_seen_;
      return !in.cd_busy;
    case kTr:
      return in.tr_lock;
    case kCma:
      return in.converged;
    case kFoe:
      return in.coarse_done;
    case kCpr:
      return in.cpr_lock;
    case kFs:
      return in.fs_lock && in.frnum_ok && in.converged;
    case kRde:
      return timer_ >= field(kSeqTo4, 0, 16) * time_unit();
    default:
      return false;
  }
}

int CtlUnit::next_state() const {
  switch (state_) {
    case kSettle:
      return metro() ? kCd : kTr;
    case kFs:
      return ((active_ & 1) && field(kSeqTo4, 0, 16) != 0) ? kRde : kTrack;
    case kRde:
      return kTrack;
    default:
      return state_ + 1;
  }
}

uint32_t CtlUnit::read(uint32_t addr, const CtlIn &in) const {
  const uint32_t offset = addr & 0xffcu;
  if (!mapped_[offset >> 2]) return 0;
  switch (offset) {
    case kCtrl:
      return reg(kCtrl) & map_[kCtrl >> 2].write_mask;
    case kCommit:
      return reg(kCommit);
    case kCmtStatus:
      return (acks_ << 20) | (uint32_t(overdue_) << 19) | (uint32_t(late_) << 18) | (uint32_t(sent_) << 17) |
             (uint32_t(pending_) << 16) | effective_;
    case kCmtApplied:
      return applied_;
    case kActive:
      return active_;
    case kStatus: {
      uint32_t v = uint32_t(state_);
      v |= uint32_t(in.tr_lock) << 8;
      v |= uint32_t(in.converged) << 9;
      v |= uint32_t(in.coarse_done) << 10;
      v |= uint32_t(in.cpr_lock) << 11;
      v |= uint32_t(in.fs_lock) << 12;
      v |= uint32_t(in.frnum_ok) << 13;
      v |= uint32_t(in.grid_valid) << 14;
      if (metro()) {
        v |= uint32_t(in.cd_busy) << 15;
        v |= uint32_t(in.scan_busy) << 16;
        v |= uint32_t(in.scan_done) << 17;
      }
      v |= uint32_t(in.fe_nodata) << 18;
      v |= uint32_t(los_) << 19;
      v |= uint32_t(dp_count_ != 0) << 20;
      return v;
    }
    case kFrame:
      return (uint32_t(counting_) << 17) | (uint32_t(grid_seen_) << 16) | frame_;
    case kSeqInfo:
      return (restarts_ << 16) | (to_ << 8) | (from_ << 4) | cause_;
    case kFsStatus: {
      uint32_t v = in.pol_skew & 0xfffu;
      if (in.grid_valid) {
        v |= uint32_t(in.grid_swap) << 16;
        v |= uint32_t(in.grid_conj) << 17;
        v |= (in.grid_quad_x & 3u) << 20;
        v |= (in.grid_quad_y & 3u) << 22;
      }
      return v;
    }
    case kCntOvrX:
      return ((in.ovr_count[1] & 0xffffu) << 16) | (in.ovr_count[0] & 0xffffu);
    case kCntOvrY:
      return ((in.ovr_count[3] & 0xffffu) << 16) | (in.ovr_count[2] & 0xffffu);
    case kCntNodata:
      return nodata_count_;
    case kCntEqa:
      return ((in.sing_count & 0xffffu) << 16) | (in.rollback_count & 0xffffu);
    case kCntCprFs:
      return ((in.check_fail & 0xffffu) << 16) | (in.slip_count & 0xffffu);
    case kCntSwap:
      return metro() ? swap_count_ : 0;
    case kMonNvar:
      return mon_nvar_;
    case kMonSnr: {
      const uint32_t n = snr_delay_[3];
      return ((uint32_t(Ctl::snr_of(n >> 16)) & 0xffffu) << 16) | (uint32_t(Ctl::snr_of(n & 0xffffu)) & 0xffffu);
    }
    case kMonCd:
      return metro() ? mon_cd_ : 0;
    case kMonFoe:
      return mon_foe_;
    case kMonTr:
      return mon_tr_;
    case kMonEqa:
      return mon_eqa_;
    case kIrqStatus:
      return irq_status_;
    default:
      // identification, build and the plain read-write registers
      return reg(offset);
  }
}

void CtlUnit::clock(const CtlIn &in) {
  const bool dp_high = ports_open_ && dp_count_ == 0;
  const bool scan_en = metro() && field(kCtrl, 9, 1);
  const bool cd_busy = metro() && in.cd_busy;
  uint32_t events = 0;

  // register port: a write and a read execute against the registers of this cycle
  const bool write_exec = aw_held_ && w_held_ && !bvalid_;
  const bool read_exec = ar_held_ && !rvalid_;
  const uint32_t read_data = read_exec ? read(ar_addr_, in) : 0;
  const uint32_t read_resp = mapped_[(ar_addr_ & 0xffcu) >> 2] ? kRespOkay : kRespSlverr;

  bool soft_write = false, start_write = false, stop_write = false, clear_write = false;
  bool commit_accept = false, imm_accept = false, cd_write = false;
  uint32_t write_resp = kRespOkay;
  uint32_t irq_clear = 0;
  std::array<uint32_t, 1024> regs_next = regs_;
  if (write_exec) {
    const uint32_t offset = aw_addr_ & 0xffcu;
    const uint32_t index = offset >> 2;
    const uint32_t lane = lanes(w_strb_);
    if (!mapped_[index] || map_[index].access == Access::kRo) {
      write_resp = kRespSlverr;
    } else if (offset == kCommit) {
      const uint32_t mask = lane & map_[index].write_mask;
      const uint32_t value = (reg(kCommit) & ~mask) | (w_data_ & mask);
      const bool imm = (value >> 16) & 1;
      if (imm ? in.grid_valid : pending_) {
        write_resp = kRespSlverr;
      } else {
        regs_next[index] = value;
        commit_accept = !imm;
        imm_accept = imm;
      }
    } else if (offset == kIrqStatus) {
      irq_clear = w_data_ & lane & map_[index].write_mask;
    } else {
      const uint32_t mask = lane & map_[index].write_mask;
      regs_next[index] = (reg(offset) & ~mask) | (w_data_ & mask);
      if (offset == kCtrl && (lane & 0xffu)) {
        soft_write = w_data_ & 1;
        start_write = (w_data_ >> 1) & 1;
        stop_write = (w_data_ >> 2) & 1;
        clear_write = (w_data_ >> 3) & 1;
      }
      if (offset == kCdTarget) cd_write = true;
    }
  }

  // commit: acknowledgements, send, acceptance
  uint32_t commit_events = 0;
  const uint32_t pend_next_values = commit_accept ? reg(kShadow) & 0xffffffu : pending_values_;
  uint32_t active_next = active_;
  uint32_t applied_next = applied_;
  bool pending_next = pending_, sent_next = sent_, late_next = late_, overdue_next = overdue_;
  uint32_t acks_next = acks_;
  uint32_t effective_next = effective_;
  bool cmt_valid_next = false;
  uint32_t cmt_frame_next = cmt_frame_;
  uint32_t cmt_values_next = cmt_values_;

  const bool dp_next = soft_write ? false : (dp_count_ <= 1);
  const bool now_next = dp_next && (!dp_high || imm_pulse_);

  if (sent_) {
    acks_next = acks_ | (in.acks & 0xfu);
    if (acks_next == 0xfu) {
      pending_next = false;
      sent_next = false;
      overdue_next = false;
      acks_next = 0;
      applied_next = (1u << 16) | effective_;
      active_next = pending_values_;
      commit_events |= 1u << kIrqCmtDone;
    }
  }
  if (!in.grid_valid || !dp_high) {
    sent_next = false;
    acks_next = 0;
  }
  if (pending_ && !sent_ && known_ && in.grid_valid && dp_high && !now_next) {
    const uint32_t lead = (effective_ - frame_) & 0xffffu;
    const bool late = overdue_ || (lead & 0x8000u) || lead < kCommitLead;
    if (late) {
      effective_next = (frame_ + kCommitLead) & 0xffffu;
      late_next = true;
      commit_events |= 1u << kIrqCmtLate;
    }
    cmt_valid_next = true;
    cmt_frame_next = effective_next;
    cmt_values_next = pending_values_;
    sent_next = true;
    acks_next = 0;
  }
  if (pending_ && !overdue_ && counting_ && grid_seen_ && !commit_accept && !imm_accept) {
    const uint32_t lead = (effective_ - frame_) & 0xffffu;
    if (lead == 0 || (lead & 0x8000u)) {
      overdue_next = true;
      commit_events |= 1u << kIrqCmtOverdue;
    }
  }
  if (commit_accept) {
    pending_next = true;
    sent_next = late_next = overdue_next = false;
    acks_next = 0;
    effective_next = regs_next[kCommit >> 2] & 0xffffu;
  }
  if (imm_accept) {
    pending_next = sent_next = late_next = overdue_next = false;
    acks_next = 0;
    effective_next = effective_;
    active_next = reg(kShadow) & 0xffffffu;
    applied_next = (1u << 17) | (1u << 16);
    commit_events |= 1u << kIrqCmtDone;
  }
  if (now_next) cmt_values_next = active_;

  // current frame from the beat tags, or counted from the clock without a grid
  bool beat_next = false;
  uint32_t beat_frame_next = beat_frame_, beat_position_next = beat_position_;
  if (in.grid_valid && in.tr_valid) {
    const uint32_t offset = (in.tr_index - in.grid_start) & 0xfffffffu;
    beat_next = true;
    beat_frame_next = (in.grid_frame + (offset >> 12)) & 0xffffu;
    beat_position_next = offset & 0xfffu;
  }
  uint32_t frame_next = frame_, position_next = position_;
  bool known_next = known_, seen_next = grid_seen_, counting_next = false, carry_next = false;
  if (in.grid_valid) {
    if (beat_valid_) {
      frame_next = beat_frame_;
      position_next = beat_position_;
      known_next = true;
      seen_next = true;
    }
  } else {
    known_next = false;
    if (grid_seen_) {
      counting_next = true;
      position_next = position_ + uint32_t(p_);
      if (position_next > 4095) {
        position_next -= 4096;
        carry_next = true;
      }
      if (carry_) frame_next = (frame_ + 1) & 0xffffu;
    }
  }

  // low-SNR count on frame ticks in TRACK; MON_SNR as it reads in this cycle
  const bool frame_tick = in.grid_valid && beat_valid_ && beat_frame_ != frame_;
  const bool tracking = state_ == kTrack && gap_ == 0 && in.grid_valid;
  const uint32_t snr_now = read(kMonSnr, in);
  const int32_t snr_min = static_cast<int16_t>(field(kHealth, 0, 16));
  const uint32_t frames_min = field(kHealth, 16, 8);
  uint32_t low_count_next = low_count_;
  bool low_event = false;
  if (!tracking) {
    low_count_next = 0;
  } else if (frame_tick) {
    const bool low = static_cast<int16_t>(snr_now & 0xffffu) < snr_min || static_cast<int16_t>(snr_now >> 16) < snr_min;
    low_count_next = low ? saturate_add(low_count_, 255) : 0;
    if (frames_min != 0 && low_count_next >= frames_min) {
      low_event = true;
      low_count_next = 0;
    }
  }
  const bool low_fault = low_event && field(kHealth, 24, 1);

  // sequencer
  const uint32_t los_len = field(kLosCfg, 0, 16);
  const uint32_t run_now = in.fe_nodata ? saturate_add(nodata_run_, 0xffffu) : 0;
  // a run declares once, also when LOS_CFG is written below a run already counted
  const bool los_declare = in.fe_nodata && los_len != 0 && run_now >= los_len && !los_run_declared_;
  const bool div_fault = in.evt_diverge && div_seen_ && div_age_ < field(kEqaCfg, 16, 16) * time_unit();
  const bool running = state_ >= kCd;
  const uint32_t limit = timeout_of(state_);
  const bool done = step_done(in);
  const bool timed_out = gap_ == 0 && limit != 0 && timer_ >= limit * time_unit() && !done;
  const uint32_t cma_limit = field(kSeqTo2, 0, 16);
  const bool unconverged_count = state_ == kTrack && gap_ == 0 && !in.converged;
  const uint32_t unconverged_now = unconverged_count ? saturate_add(unconverged_run_, kTimerMax) : 0;
  const bool unconverged_fault = cma_limit != 0 && unconverged_now >= cma_limit * time_unit();
  uint32_t sequencer_events = low_event ? 1u << kIrqLowSnr : 0;
  int restart_to = -1;
  uint32_t restart_cause = 0;
  if (start_pulse_) {
    restart_to = kSettle;
    restart_cause = kCauseStart;
  } else if (imm_pulse_) {
    restart_to = kSettle;
    restart_cause = kCauseImmediate;
  } else if (soft_pulse_ && state_ != kIdle) {
    restart_to = kSettle;
    restart_cause = kCauseSoftReset;
  } else if (los_declared_ && running) {
    restart_to = kSettle;
    restart_cause = kCauseLos;
  } else if (timed_out) {
    restart_to = (state_ == kCd || state_ == kTr) ? kSettle : (state_ == kCma ? kTr : (state_ == kCpr ? kFoe : kCma));
    restart_cause = kCauseTimeout;
  } else if (in.evt_lost && (state_ == kRde || state_ == kTrack)) {
    restart_to = kFoe;
    restart_cause = kCauseFrameLost;
  } else if (div_fault && state_ >= kFoe) {
    restart_to = kCma;
    restart_cause = kCauseDiverge;
  } else if (unconverged_fault) {
    restart_to = kCma;
    restart_cause = kCauseUnconverged;
  } else if (low_fault && state_ == kTrack) {
    restart_to = kCma;
    restart_cause = kCauseLowSnr;
  }

  int state_next = state_, gap_next = gap_;
  uint32_t timer_next = timer_;
  bool gear_next = gear_;
  uint32_t restarts_next = restarts_;
  const uint32_t track_dwell = field(kSeqTo4, 16, 16) * time_unit();
  const uint32_t load_age_now = cd_busy ? 0 : saturate_add(load_age_, kTimerMax);
  if (stop_pulse_) {
    state_next = kIdle;
    gap_next = 0;
    timer_next = 0;
    gear_next = false;
  } else if (restart_to >= 0) {
    from_ = uint32_t(state_);
    to_ = uint32_t(restart_to);
    cause_ = restart_cause;
    restarts_next = saturate_add(restarts_, 0xffffu);
    restart_events_++;
    sequencer_events |= 1u << kIrqAcqRestart;
    if (restart_cause == kCauseTimeout) sequencer_events |= 1u << kIrqAcqTimeout;
    state_next = restart_to;
    gap_next = kRestartGap;
    timer_next = 0;
    gear_next = false;
  } else if (done) {
    state_next = next_state();
    timer_next = 0;
    gear_next = false;
    if (state_next == kTrack) sequencer_events |= 1u << kIrqAcqLocked;
  } else if (gap_ != 0) {
    // the last cycle of the gap waits for the end of a soft reset
    if (gap_ > 1) {
      gap_next = gap_ - 1;
    } else if (dp_high) {
      gap_next = 0;
    }
  } else {
    if (state_ == kSettle && in.fe_nodata && los_len != 0 && run_now >= los_len) {
      timer_next = 0;
    } else {
      timer_next = saturate_add(timer_, kTimerMax);
    }
    if (cd_busy) {
      gear_next = false;
    } else if (!gear_ && state_ == kTrack && timer_ >= std::max(kMinDwell, track_dwell) && in.converged &&
               (!load_seen_ || load_age_now > track_dwell)) {
      gear_next = true;
    }
  }
  if (cd_busy) gear_next = false;
  // a singularity in FS adapts blind until the convergence flag rises again
  const bool blind_next = stop_pulse_ || restart_to >= 0 || done
                              ? false
                              : (state_ == kFs && gap_ == 0 && in.evt_sing) || (blind_ && !in.converged);
  const bool scan_seen_next =
      state_next == kCd && state_ == kCd && gap_ == 0 && (scan_seen_ || (in.scan_done && timer_ >= 2));

  if (restart_to >= 0) {
    div_seen_ = false;
    div_age_ = 0;
  } else if (in.evt_diverge) {
    div_seen_ = true;
    div_age_ = 1;
  } else {
    div_age_ = saturate_add(div_age_, kTimerMax);
  }
  if (cd_busy) load_seen_ = true;
  load_age_ = load_age_now;

  if (los_declared_) events |= 1u << kIrqLos;
  const bool los_next = los_declare || (los_ && in.fe_nodata);

  // counters and monitors
  uint32_t nodata_next = in.fe_nodata ? saturate_add(nodata_count_, 0xffffffffu) : nodata_count_;
  uint32_t swap_next = in.swap_ack ? saturate_add(swap_count_, 0xffffu) : swap_count_;
  if (clear_pulse_) {
    nodata_next = 0;
    swap_next = 0;
    restarts_next = 0;
  }

  // interrupts
  if (in.evt_lost) events |= 1u << kIrqFrameLost;
  if (in.evt_diverge) events |= 1u << kIrqDiverge;
  if (in.evt_sing) events |= 1u << kIrqSing;
  if (in.evt_slip) events |= 1u << kIrqSlip;
  if (scan_event_) events |= 1u << kIrqScanDone;
  if (dp_done_) events |= 1u << kIrqDpRstDone;
  events |= commit_events_ | sequencer_events_;
  if (skew_event_) events |= 1u << kIrqPolSkew;
  const uint32_t irq_mask = map_[kIrqStatus >> 2].write_mask;
  const uint32_t irq_status_next = ((irq_status_ & ~irq_clear) | events) & irq_mask;
  irq_ = field(kCtrl, 8, 1) && (irq_status_ & reg(kIrqEnable)) != 0;

  // register port state
  if (write_exec) {
    aw_held_ = w_held_ = false;
    bvalid_ = true;
    bresp_ = write_resp;
  } else if (bvalid_ && in.bready) {
    bvalid_ = false;
  }
  if (read_exec) {
    ar_held_ = false;
    rvalid_ = true;
    rdata_ = read_data;
    rresp_ = read_resp;
  } else if (rvalid_ && in.rready) {
    rvalid_ = false;
  }
  const bool aw_ready = out_.awready, w_ready = out_.wready, ar_ready = out_.arready;
  if (aw_ready && in.awvalid) {
    aw_held_ = true;
    aw_addr_ = in.awaddr & 0xfffu;
  }
  if (w_ready && in.wvalid) {
    w_held_ = true;
    w_data_ = in.wdata;
    w_strb_ = in.wstrb & 0xfu;
  }
  if (ar_ready && in.arvalid) {
    ar_held_ = true;
    ar_addr_ = in.araddr & 0xfffu;
  }
  ports_open_ = true;

  // commit state and pulses
  pending_ = pending_next;
  sent_ = sent_next;
  late_ = late_next;
  overdue_ = overdue_next;
  acks_ = acks_next;
  effective_ = effective_next;
  pending_values_ = pend_next_values;
  active_ = active_next;
  applied_ = applied_next;
  cmt_valid_ = cmt_valid_next;
  cmt_now_ = now_next;
  cmt_frame_ = cmt_frame_next;
  cmt_values_ = cmt_values_next;
  dp_done_ = dp_count_ == 1 && !soft_write;
  commit_events_ = commit_events;
  sequencer_events_ = sequencer_events;
  dp_count_ = soft_write ? kDpRstCycles : std::max(0, dp_count_ - 1);
  soft_pulse_ = soft_write;
  start_pulse_ = start_write;
  stop_pulse_ = stop_write;
  clear_pulse_ = clear_write;
  imm_pulse_ = imm_accept;
  cd_write_pulse_ = metro() && cd_write && (state_ >= kTr || (state_ == kCd && !scan_en));

  beat_valid_ = beat_next;
  beat_frame_ = beat_frame_next;
  beat_position_ = beat_position_next;
  frame_ = frame_next;
  position_ = position_next;
  known_ = known_next;
  grid_seen_ = seen_next;
  counting_ = counting_next;
  carry_ = carry_next;

  state_ = state_next;
  gap_ = gap_next;
  timer_ = timer_next;
  gear_ = gear_next;
  blind_ = blind_next;
  scan_seen_ = scan_seen_next;
  restarts_ = restarts_next;
  low_count_ = low_count_next;
  if (low_event) low_events_++;
  nodata_run_ = run_now;
  los_declared_ = los_declare;
  los_run_declared_ = in.fe_nodata && (los_run_declared_ || los_declare);
  unconverged_run_ = unconverged_now;
  los_ = los_next;

  nodata_count_ = nodata_next;
  swap_count_ = swap_next;
  snr_delay_ = {((in.nvar_y & 0xffffu) << 16) | (in.nvar_x & 0xffffu), snr_delay_[0], snr_delay_[1], snr_delay_[2]};
  mon_nvar_ = snr_delay_[0];
  mon_cd_ = ((in.scan_best & 0xffffu) << 16) | (in.cd_current & 0xffffu);
  mon_foe_ = sext24(in.foe_freq);
  mon_tr_ = sext24(in.tr_freq);
  mon_eqa_ = in.err_power & 0xffffu;
  skew_event_ = (in.pol_skew & 0xfffu) != 0 && skew_last_ == 0;
  skew_last_ = in.pol_skew & 0xfffu;
  scan_event_ = metro() && in.scan_done && !scan_done_last_;
  scan_done_last_ = in.scan_done;
  irq_status_ = irq_status_next;
  regs_ = regs_next;

  update_outputs();
}

void CtlUnit::present(const CtlIn &in) { out_.cmt_valid = cmt_valid_ && in.grid_valid && out_.dp_rst_n; }

void CtlUnit::update_outputs() {
  CtlOut &o = out_;
  o.awready = ports_open_ && !aw_held_;
  o.wready = ports_open_ && !w_held_;
  o.arready = ports_open_ && !ar_held_;
  o.bvalid = bvalid_;
  o.bresp = bresp_;
  o.rvalid = rvalid_;
  o.rdata = rdata_;
  o.rresp = rresp_;
  o.irq = irq_;
  o.dp_rst_n = ports_open_ && dp_count_ == 0;

  o.fe_skew_int = 0;
  o.fe_skew_frac = 0;
  for (int l = 0; l < 4; l++) {
    o.fe_skew_int |= field(kFeSkewInt, 8 * l, 6) << (6 * l);
    o.fe_skew_frac |= field(kFeSkewFrac, 8 * l, 5) << (5 * l);
  }
  o.fe_dc_shift = field(kFeCfg, 0, 4);
  o.fe_gs_en = field(kFeCfg, 4, 1);
  o.fe_gs_shift = field(kFeCfg, 8, 4);
  o.fe_ovr_clear = clear_pulse_;
  o.cd_target = field(kCdTarget, 0, 16);
  o.cd_step_max = (metro() && state_ == kCd) ? 0 : field(kCdStep, 0, 16);
  o.cd_step_gap = field(kCdStep, 16, 16);
  o.scan_start = field(kScanRange, 0, 16);
  o.scan_stop = field(kScanRange, 16, 16);
  o.scan_step = field(kScanStep, 0, 16);
  o.scan_dwell = field(kScanStep, 16, 16);
  o.tr_kp = field(kTrCfg, 0, 4);
  o.tr_ki = field(kTrCfg, 8, 4);
  o.eqa_div_thresh = field(kEqaCfg, 0, 16);
  o.foe_log2n = field(kFoeCfg, 0, 5);
  o.foe_fine_shift = field(kFoeCfg, 8, 4);
  o.cpr_slip_n = field(kCprFsCfg, 0, 3);
  o.fs_lock_n = field(kCprFsCfg, 8, 4);
  o.fs_unlock_n = field(kCprFsCfg, 12, 4);

  // sequencer levels follow the rank, pulses mark the first cycle of a state
  const int r = rank();
  const bool first = gap_ == 0 && timer_ == 0;
  const bool scan_en = metro() && field(kCtrl, 9, 1);
  o.tr_en = r >= kTr;
  o.eqa_mode = r < kCma ? 0 : (r <= kCpr || (r == kFs && blind_) ? 1 : (r == kRde ? 2 : 3));
  o.foe_fine_en = r >= kCpr;
  o.cpr_en = r >= kCpr;
  o.fs_en = r >= kFs;
  o.cd_load = metro() && ((first && state_ == kCd && !scan_en) || cd_write_pulse_);
  o.scan_go = metro() && first && state_ == kCd && scan_en;
  o.eqa_init = first && state_ == kCma;
  o.foe_go = first && state_ == kFoe;
  o.eqa_track = gear_;

  o.cmt_valid = cmt_valid_;
  o.cmt_now = cmt_now_;
  o.cmt_frame = cmt_frame_;
  o.cmt_mod = cmt_values_ & 1u;
  o.cmt_ntaps = (cmt_values_ >> 8) & 0x3fu;
  o.cmt_mu = (cmt_values_ >> 16) & 0xfu;
  o.cmt_mu_track = (cmt_values_ >> 20) & 0xfu;
}

}  // namespace sbr_model
