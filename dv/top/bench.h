#pragma once
#include <cstdint>
#include <functional>
#include <memory>
#include <string>

#include "Vsbr_top.h"
#include "channel/channel.h"
#include "llr_sink.h"
#include "probe.h"
#include "verilated.h"

namespace sbr {

struct AxiTiming {
  int max_valid_delay = 3;  // cycles before AWVALID, WVALID, ARVALID rise
  int ready_percent = 70;   // chance of BREADY and RREADY in a cycle
};

class Bench {
 public:
  Bench(VerilatedContext *context, int p, uint64_t seed);
  ~Bench();

  void tick();
  void run(uint64_t cycles);
  void reset(int cycles);
  // rst_n low and high again between two clock edges
  void reset_pulse();

  // blocking accesses with random handshake timing; resp is OKAY (0) or SLVERR (2)
  uint32_t read(uint32_t addr, int *resp = nullptr);
  int write(uint32_t addr, uint32_t data, uint32_t strb = 0xf);

  // accesses without a valid delay that the caller completes by ticking
  void post_write(uint32_t addr, uint32_t data, uint32_t strb = 0xf);
  void post_read(uint32_t addr);
  bool write_pending() const { return wr_active_ && !b_done_; }
  bool read_pending() const { return rd_active_ && !r_done_; }
  int write_response() const { return wr_resp_; }
  uint32_t read_data(int *resp = nullptr) const {
    if (resp) *resp = rd_resp_;
    return rd_data_;
  }
  // cycle of the edge at which the last handshake of each channel completed
  uint64_t aw_edge = 0, w_edge = 0, ar_edge = 0;

  void feed(const ChannelOutput *stream, size_t first_sample = 0);
  // next adc sample of the stream fed; a stream fed from here continues the line
  size_t sample_pos() const { return sample_pos_; }
  void set_adc_drop(int percent) { adc_drop_percent_ = percent; }

  void fail(const std::string &what);
  bool failed() const { return !failure_.empty() || !sink_.error().empty(); }
  std::string failure() const { return failure_.empty() ? sink_.error() : failure_; }

  uint64_t cycle() const { return cycle_; }
  bool in_reset() const { return in_reset_; }
  uint64_t signature() const { return signature_; }
  uint64_t control_signature() const { return control_signature_; }
  LlrSink &sink() { return sink_; }
  Vsbr_top *top() { return top_.get(); }
  AxiTiming timing;
  uint64_t watchdog = 0;  // fail past this cycle when non-zero
  int trace_axil = 0;     // print the AXI4-Lite signals of the first cycles
  std::function<void()> on_sample;  // called once per cycle with the inputs applied, before the edge
  VerilatedContext *context() { return context_; }

 private:
  void drive_adc();
  void drive_axil();
  void sample_outputs();
  void after_edge();
  void check_axil_protocol();
  void mix(uint64_t v);

  VerilatedContext *context_;
  std::unique_ptr<Vsbr_top> top_;
  int p_;
  Prng rng_;
  uint64_t cycle_ = 0;
  uint64_t signature_ = 0xcbf29ce484222325ull;
  uint64_t control_signature_ = 0xcbf29ce484222325ull;
  std::string failure_;
  LlrSink sink_;

  // frame-sync output and grid, which place each frame start in a lane of a beat
  Probe fs_valid_, fs_index_, grid_valid_, grid_start_;

  const ChannelOutput *stream_ = nullptr;
  size_t sample_pos_ = 0;
  int adc_drop_percent_ = 0;
  bool in_reset_ = false;
  bool settled_ = false;

  // write channel
  bool wr_active_ = false;
  bool aw_done_ = false, w_done_ = false, b_done_ = false;
  int aw_delay_ = 0, w_delay_ = 0;
  uint32_t wr_addr_ = 0, wr_data_ = 0, wr_strb_ = 0;
  int wr_resp_ = 0;

  // read channel
  bool rd_active_ = false;
  bool ar_done_ = false, r_done_ = false;
  int ar_delay_ = 0;
  uint32_t rd_addr_ = 0, rd_data_ = 0;
  int rd_resp_ = 0;

  // handshakes seen before the edge
  bool hs_aw_ = false, hs_w_ = false, hs_b_ = false, hs_ar_ = false, hs_r_ = false;

  // slave output history for the protocol checks
  bool prev_bvalid_ = false, prev_rvalid_ = false;
  bool prev_b_taken_ = false, prev_r_taken_ = false;
  uint32_t prev_bresp_ = 0, prev_rresp_ = 0, prev_rdata_ = 0;
  int writes_out_ = 0, reads_out_ = 0;
};

}  // namespace sbr
