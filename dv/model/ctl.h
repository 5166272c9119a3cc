#pragma once
#include <array>
#include <cstdint>
#include <vector>

namespace sbr_model {

// register map of the control unit, for one build (variant 0 metro, 1 campus)
enum class Access { kRw, kRo, kW1c, kCmt };

struct Register {
  uint32_t offset = 0;
  Access access = Access::kRo;
  uint32_t reset = 0;
  uint32_t write_mask = 0;  // bits that an accepted write stores, or clears for W1C
};

class Ctl {
 public:
  static std::vector<Register> register_map(int p, int variant);
  // MON_SNR field of a noise variance, 1/16 dB as a 16-bit two's complement value
  static int snr_of(int nvar);
};

// port values of sbr_ctl in one cycle, inputs as sampled at the rising edge
struct CtlIn {
  uint32_t awaddr = 0;
  bool awvalid = false;
  uint32_t wdata = 0;
  uint32_t wstrb = 0;
  bool wvalid = false;
  bool bready = false;
  uint32_t araddr = 0;
  bool arvalid = false;
  bool rready = false;

  bool fe_nodata = false;
  std::array<uint32_t, 4> ovr_count{};  // xi, xq, yi, yq
  uint32_t cd_current = 0;
  bool cd_busy = false;
  bool scan_busy = false;
  bool scan_done = false;
  uint32_t scan_best = 0;
  bool swap_ack = false;
  bool tr_valid = false;
  uint32_t tr_index = 0;
  bool tr_lock = false;
  uint32_t tr_freq = 0;  // 24 bits
  uint32_t err_power = 0;
  bool converged = false;
  uint32_t rollback_count = 0;
  uint32_t sing_count = 0;
  bool evt_diverge = false;
  bool evt_sing = false;
  uint32_t foe_freq = 0;  // 24 bits
  bool coarse_done = false;
  bool cpr_lock = false;
  uint32_t slip_count = 0;
  bool evt_slip = false;
  bool fs_lock = false;
  bool frnum_ok = false;
  uint32_t check_fail = 0;
  bool evt_lost = false;
  uint32_t pol_skew = 0;  // 12 bits
  bool grid_valid = false;
  uint32_t grid_start = 0;
  uint32_t grid_frame = 0;
  bool grid_swap = false;
  bool grid_conj = false;
  uint32_t grid_quad_x = 0;
  uint32_t grid_quad_y = 0;
  uint32_t nvar_x = 0;
  uint32_t nvar_y = 0;
  uint32_t acks = 0;  // bit 0 eq, 1 eqa, 2 cpr, 3 dmap
};

struct CtlOut {
  bool awready = false;
  bool wready = false;
  bool bvalid = false;
  uint32_t bresp = 0;
  bool arready = false;
  bool rvalid = false;
  uint32_t rdata = 0;
  uint32_t rresp = 0;
  bool irq = false;
  bool dp_rst_n = false;

  uint32_t fe_skew_int = 0;   // four 6-bit lanes, xi in [5:0]
  uint32_t fe_skew_frac = 0;  // four 5-bit lanes
  uint32_t fe_dc_shift = 0;
  bool fe_gs_en = false;
  uint32_t fe_gs_shift = 0;
  bool fe_ovr_clear = false;
  uint32_t cd_target = 0;
  uint32_t cd_step_max = 0;
  uint32_t cd_step_gap = 0;
  uint32_t scan_start = 0;
  uint32_t scan_stop = 0;
  uint32_t scan_step = 0;
  uint32_t scan_dwell = 0;
  bool cd_load = false;
  bool scan_go = false;
  uint32_t tr_kp = 0;
  uint32_t tr_ki = 0;
  bool tr_en = false;
  uint32_t eqa_mode = 0;  // 0 hold, 1 CMA, 2 RDE, 3 DD
  bool eqa_init = false;
  bool eqa_track = false;
  uint32_t eqa_div_thresh = 0;
  bool foe_go = false;
  bool foe_fine_en = false;
  uint32_t foe_log2n = 0;
  uint32_t foe_fine_shift = 0;
  bool cpr_en = false;
  uint32_t cpr_slip_n = 0;
  bool fs_en = false;
  uint32_t fs_lock_n = 0;
  uint32_t fs_unlock_n = 0;

  bool cmt_valid = false;
  bool cmt_now = false;
  uint32_t cmt_frame = 0;
  uint32_t cmt_mod = 0;
  uint32_t cmt_ntaps = 0;
  uint32_t cmt_mu = 0;
  uint32_t cmt_mu_track = 0;
};

// cycle model of the control unit: reset() is rst_n low, clock() one rising edge with rst_n high
class CtlUnit {
 public:
  enum State { kIdle, kSettle, kCd, kTr, kCma, kFoe, kCpr, kFs, kRde, kTrack };

  CtlUnit(int p, int variant);
  void reset();
  void clock(const CtlIn &in);
  // outputs in the cycle after the last clock(); present() applies the inputs of that cycle,
  // and cmt_valid stays low while grid_valid or dp_rst_n is low
  void present(const CtlIn &in);
  const CtlOut &out() const { return out_; }
  // register contents as a read executing in this cycle with these inputs would return them
  uint32_t read(uint32_t addr, const CtlIn &in) const;

  int state() const { return state_; }
  bool in_gap() const { return gap_ != 0; }
  uint32_t timer() const { return timer_; }
  bool pending() const { return pending_; }
  bool sent() const { return sent_; }
  bool frame_known() const { return known_; }
  uint32_t frame() const { return frame_; }
  uint32_t irq_status() const { return irq_status_; }
  // restarts since reset, neither saturated nor cleared by CNT_CLEAR
  uint64_t restart_events() const { return restart_events_; }
  // cycles in TRACK outside a gap with eqa_sts_converged low, up to the last clock()
  uint32_t unconverged_run() const { return unconverged_run_; }
  // consecutive frames below HEALTH.SNR_MIN, and low-SNR events since reset
  uint32_t low_count() const { return low_count_; }
  uint64_t low_events() const { return low_events_; }
  // this cycle is a frame tick if grid_valid is high in it
  bool tick_pending() const { return beat_valid_ && beat_frame_ != frame_; }

 private:
  struct Mapped {
    Access access;
    uint32_t reset;
    uint32_t write_mask;
  };

  uint32_t reg(uint32_t offset) const { return regs_[offset >> 2]; }
  uint32_t field(uint32_t offset, int lsb, int width) const { return (reg(offset) >> lsb) & ((1u << width) - 1u); }
  bool metro() const { return variant_ == 0; }
  int rank() const { return gap_ != 0 ? state_ - 1 : state_; }
  // sequencer times count 2,048 symbols, a shift of the cycle count
  uint32_t time_unit() const { return 2048u / static_cast<uint32_t>(p_); }
  uint32_t timeout_of(int state) const;
  bool step_done(const CtlIn &in) const;
  int next_state() const;
  void update_outputs();

  int p_;
  int variant_;
  std::array<Mapped, 1024> map_{};
  std::array<bool, 1024> mapped_{};
  std::array<uint32_t, 1024> regs_{};

  // register port
  bool ports_open_ = false;
  bool aw_held_ = false;
  uint32_t aw_addr_ = 0;
  bool w_held_ = false;
  uint32_t w_data_ = 0;
  uint32_t w_strb_ = 0;
  bool ar_held_ = false;
  uint32_t ar_addr_ = 0;
  bool bvalid_ = false;
  uint32_t bresp_ = 0;
  bool rvalid_ = false;
  uint32_t rdata_ = 0;
  uint32_t rresp_ = 0;

  // write-one pulses, high in the cycle after the write
  bool soft_pulse_ = false;
  bool start_pulse_ = false;
  bool stop_pulse_ = false;
  bool clear_pulse_ = false;
  bool imm_pulse_ = false;
  bool cd_write_pulse_ = false;

  // soft reset and commit bus
  int dp_count_ = 0;
  bool dp_done_ = false;  // first cycle after a soft reset
  // interrupt bits of the commit and the sequencer, one cycle after their cause
  uint32_t commit_events_ = 0;
  uint32_t sequencer_events_ = 0;
  bool cmt_valid_ = false;
  bool cmt_now_ = false;
  uint32_t cmt_frame_ = 0;
  uint32_t cmt_values_ = 0;  // ACTIVE layout

  // commit
  uint32_t active_ = 0;
  uint32_t pending_values_ = 0;
  bool pending_ = false;
  bool sent_ = false;
  bool late_ = false;
  bool overdue_ = false;
  uint32_t acks_ = 0;
  uint32_t effective_ = 0;
  uint32_t applied_ = 0;

  // current frame
  bool beat_valid_ = false;
  uint32_t beat_frame_ = 0;
  uint32_t beat_position_ = 0;
  bool known_ = false;
  bool grid_seen_ = false;
  bool counting_ = false;
  bool carry_ = false;
  uint32_t frame_ = 0;
  uint32_t position_ = 0;

  // sequencer
  int state_ = kIdle;
  int gap_ = 0;
  uint32_t timer_ = 0;
  bool scan_seen_ = false;
  uint32_t nodata_run_ = 0;
  bool los_declared_ = false;
  bool los_run_declared_ = false;
  uint32_t unconverged_run_ = 0;  // cycles in TRACK with eqa_sts_converged low
  bool los_ = false;
  bool div_seen_ = false;
  uint32_t div_age_ = 0;
  bool gear_ = false;
  bool blind_ = false;  // blind adaptation in FS after a singularity
  bool load_seen_ = false;
  uint32_t load_age_ = 0;
  uint32_t low_count_ = 0;
  uint64_t low_events_ = 0;
  uint32_t cause_ = 0;
  uint32_t from_ = 0;
  uint32_t to_ = 0;
  uint32_t restarts_ = 0;
  uint64_t restart_events_ = 0;

  // counters, monitors and interrupts
  uint32_t nodata_count_ = 0;
  uint32_t swap_count_ = 0;
  uint32_t mon_nvar_ = 0;
  uint32_t mon_cd_ = 0;
  uint32_t mon_foe_ = 0;
  uint32_t mon_tr_ = 0;
  uint32_t mon_eqa_ = 0;
  std::array<uint32_t, 4> snr_delay_{};  // MON_NVAR values, oldest last
  uint32_t skew_last_ = 0;
  bool skew_event_ = false;
  bool scan_done_last_ = false;
  bool scan_event_ = false;
  uint32_t irq_status_ = 0;
  bool irq_ = false;

  CtlOut out_;
};

}  // namespace sbr_model
