#include "bench.h"

#include <cstdio>
#include <string>

#if VM_COVERAGE
#include "verilated_cov.h"
#endif

namespace sbr {

Bench::Bench(VerilatedContext *context, int p, uint64_t seed)
    : context_(context), top_(new Vsbr_top(context)), p_(p), rng_(seed), sink_(p) {
  top_->clk = 0;
  top_->rst_n = 0;
  top_->adc_valid = 0;
  top_->s_axil_awvalid = 0;
  top_->s_axil_wvalid = 0;
  top_->s_axil_bready = 0;
  top_->s_axil_arvalid = 0;
  top_->s_axil_rready = 0;
  top_->s_axil_awprot = 0;
  top_->s_axil_arprot = 0;
  top_->eval();
  fs_valid_ = Probe(context, "fs_valid");
  fs_index_ = Probe(context, "fs_index");
  grid_valid_ = Probe(context, "grid_valid");
  grid_start_ = Probe(context, "grid_start");
}

Bench::~Bench() {
  top_->final();
#if VM_COVERAGE
  // the counters go with the model, so each model writes its own file and leaves the context empty
  static int written = 0;
  context_->coveragep()->write(context_->coverageFilename() + "." + std::to_string(written++) + ".dat");
  context_->coveragep()->clear();
#endif
}

void Bench::fail(const std::string &what) {
  if (!failure_.empty()) return;
  char buf[64];
  std::snprintf(buf, sizeof buf, " at cycle %llu", static_cast<unsigned long long>(cycle_));
  failure_ = what + buf;
}

void Bench::mix(uint64_t v) {
  signature_ ^= v;
  signature_ *= 0x100000001b3ull;
}

void Bench::feed(const ChannelOutput *stream, size_t first_sample) {
  stream_ = stream;
  sample_pos_ = first_sample;
}

void Bench::drive_adc() {
  const int words = 2 * p_ * 8 / 32;
  bool valid = stream_ && sample_pos_ + 2 * p_ <= stream_->lanes[0].size();
  if (valid && adc_drop_percent_ && static_cast<int>(rng_.below(100)) < adc_drop_percent_) valid = false;
  EData *ports[4] = {top_->adc_xi.data(), top_->adc_xq.data(), top_->adc_yi.data(), top_->adc_yq.data()};
  for (int lane = 0; lane < 4; ++lane) {
    for (int w = 0; w < words; ++w) {
      uint32_t word = 0;
      if (valid)
        for (int b = 0; b < 4; ++b)
          word |= static_cast<uint32_t>(static_cast<uint8_t>(stream_->lanes[lane][sample_pos_ + 4 * w + b])) << (8 * b);
      ports[lane][w] = word;
    }
  }
  top_->adc_valid = valid;
  // the line never stops: samples advance while the adc is flagged invalid
  if (stream_ && sample_pos_ + 2 * p_ <= stream_->lanes[0].size()) sample_pos_ += 2 * p_;
}

void Bench::drive_axil() {
  // write address and data
  top_->s_axil_awvalid = wr_active_ && !aw_done_ && aw_delay_ == 0;
  top_->s_axil_awaddr = wr_addr_ & 0xfff;
  top_->s_axil_wvalid = wr_active_ && !w_done_ && w_delay_ == 0;
  top_->s_axil_wdata = wr_data_;
  top_->s_axil_wstrb = wr_strb_ & 0xf;
  top_->s_axil_bready = static_cast<int>(rng_.below(100)) < timing.ready_percent;
  top_->s_axil_arvalid = rd_active_ && !ar_done_ && ar_delay_ == 0;
  top_->s_axil_araddr = rd_addr_ & 0xfff;
  top_->s_axil_rready = static_cast<int>(rng_.below(100)) < timing.ready_percent;
  if (wr_active_ && !aw_done_ && aw_delay_ > 0) --aw_delay_;
  if (wr_active_ && !w_done_ && w_delay_ > 0) --w_delay_;
  if (rd_active_ && !ar_done_ && ar_delay_ > 0) --ar_delay_;
}

void Bench::check_axil_protocol() {
  Vsbr_top *t = top_.get();
  if (in_reset_) {
    if (!settled_) return;
    if (t->s_axil_awready || t->s_axil_wready || t->s_axil_arready) fail("AXI4-Lite ready high in reset");
    if (t->s_axil_bvalid || t->s_axil_rvalid) fail("AXI4-Lite response valid in reset");
    return;
  }
  if (prev_bvalid_ && !prev_b_taken_) {
    if (!t->s_axil_bvalid) fail("BVALID dropped before BREADY");
    if (t->s_axil_bresp != prev_bresp_) fail("BRESP changed while waiting");
  }
  if (prev_rvalid_ && !prev_r_taken_) {
    if (!t->s_axil_rvalid) fail("RVALID dropped before RREADY");
    if (t->s_axil_rdata != prev_rdata_ || t->s_axil_rresp != prev_rresp_) fail("RDATA changed while waiting");
  }
  if (t->s_axil_bvalid && writes_out_ == 0) fail("BVALID without a write");
  if (t->s_axil_rvalid && reads_out_ == 0) fail("RVALID without a read");
  if (t->s_axil_bvalid && t->s_axil_bresp != 0 && t->s_axil_bresp != 2) fail("BRESP neither OKAY nor SLVERR");
  if (t->s_axil_rvalid && t->s_axil_rresp != 0 && t->s_axil_rresp != 2) fail("RRESP neither OKAY nor SLVERR");
}

void Bench::sample_outputs() {
  Vsbr_top *t = top_.get();
  if (trace_axil && cycle_ < static_cast<uint64_t>(trace_axil))
    std::printf("AXI %llu rst %d aw %d/%d w %d/%d b %d/%d ar %d/%d r %d/%d out %d/%d\n",
                static_cast<unsigned long long>(cycle_), t->rst_n, t->s_axil_awvalid, t->s_axil_awready,
                t->s_axil_wvalid, t->s_axil_wready, t->s_axil_bvalid, t->s_axil_bready, t->s_axil_arvalid,
                t->s_axil_arready, t->s_axil_rvalid, t->s_axil_rready, writes_out_, reads_out_);
  check_axil_protocol();
  hs_aw_ = t->s_axil_awvalid && t->s_axil_awready;
  hs_w_ = t->s_axil_wvalid && t->s_axil_wready;
  hs_b_ = t->s_axil_bvalid && t->s_axil_bready;
  hs_ar_ = t->s_axil_arvalid && t->s_axil_arready;
  hs_r_ = t->s_axil_rvalid && t->s_axil_rready;
  prev_bvalid_ = t->s_axil_bvalid;
  prev_rvalid_ = t->s_axil_rvalid;
  prev_b_taken_ = hs_b_;
  prev_r_taken_ = hs_r_;
  prev_bresp_ = t->s_axil_bresp;
  prev_rresp_ = t->s_axil_rresp;
  prev_rdata_ = t->s_axil_rdata;

  if (in_reset_ && settled_ && t->m_axis_tvalid) fail("LLR beat during reset");
  if (on_sample) on_sample();

  // output signatures for the initial-state comparison: control outputs alone, and everything
  if (!in_reset_) {
    const uint64_t control = t->m_axis_tvalid | (t->irq << 1) | (t->s_axil_awready << 2) | (t->s_axil_wready << 3) |
                             (t->s_axil_arready << 4) | (t->s_axil_bvalid << 5) | (t->s_axil_rvalid << 6);
    control_signature_ = (control_signature_ ^ control) * 0x100000001b3ull;
    if (t->m_axis_tvalid)
      control_signature_ = (control_signature_ ^ (t->m_axis_tuser | (static_cast<uint64_t>(t->m_axis_tlast) << 16))) *
                           0x100000001b3ull;
    mix(control);
  }
  if (!in_reset_ && fs_valid_.value())
    sink_.symbol_beat(static_cast<uint32_t>(fs_index_.value()), grid_valid_.value() != 0,
                      static_cast<uint32_t>(grid_start_.value()));
  if (t->s_axil_bvalid) mix(t->s_axil_bresp);
  if (t->s_axil_rvalid) mix((static_cast<uint64_t>(t->s_axil_rdata) << 2) | t->s_axil_rresp);
  if (t->m_axis_tvalid && !in_reset_) {
    mix(t->m_axis_tuser | (static_cast<uint64_t>(t->m_axis_tlast) << 16));
    for (int w = 0; w < p_ * 48 / 32; ++w) mix(t->m_axis_tdata[w]);
    sink_.beat(t->m_axis_tdata.data(), t->m_axis_tlast, t->m_axis_tuser, cycle_);
  } else if (!in_reset_) {
    bool zero = t->m_axis_tuser == 0 && t->m_axis_tlast == 0;
    for (int w = 0; w < p_ * 48 / 32; ++w) zero = zero && t->m_axis_tdata[w] == 0;
    sink_.idle(cycle_, zero);
  }
}

void Bench::after_edge() {
  if (in_reset_) {
    writes_out_ = reads_out_ = 0;
    prev_bvalid_ = prev_rvalid_ = false;
    return;
  }
  if (hs_aw_) aw_done_ = true;
  if (hs_w_) w_done_ = true;
  if (hs_aw_) aw_edge = cycle_;
  if (hs_w_) w_edge = cycle_;
  if (hs_ar_) ar_edge = cycle_;
  if (hs_aw_ && hs_w_) ++writes_out_;
  else if (hs_aw_ && w_done_) ++writes_out_;
  else if (hs_w_ && aw_done_) ++writes_out_;
  if (hs_b_) {
    --writes_out_;
    wr_resp_ = prev_bresp_;
    b_done_ = true;
  }
  if (hs_ar_) {
    ar_done_ = true;
    ++reads_out_;
  }
  if (hs_r_) {
    --reads_out_;
    rd_data_ = prev_rdata_;
    rd_resp_ = prev_rresp_;
    r_done_ = true;
  }
}

void Bench::tick() {
  drive_adc();
  drive_axil();
  top_->clk = 0;
  top_->eval();
  sample_outputs();
  top_->clk = 1;
  top_->eval();
  after_edge();
  ++cycle_;
  context_->timeInc(1);
  if (context_->gotError() || context_->gotFinish()) fail("assertion failure or $stop in the design");
  if (watchdog && cycle_ > watchdog) fail("watchdog");
}

void Bench::run(uint64_t cycles) {
  for (uint64_t i = 0; i < cycles && !failed(); ++i) tick();
}

void Bench::reset(int cycles) {
  in_reset_ = true;
  settled_ = false;
  // a frame in progress at reset is lost
  sink_.reset();
  // a falling edge, so that the asynchronous reset acts before the first clock edge
  top_->rst_n = 1;
  top_->eval();
  top_->rst_n = 0;
  top_->eval();
  wr_active_ = rd_active_ = false;
  writes_out_ = reads_out_ = 0;
  prev_bvalid_ = prev_rvalid_ = false;
  // from a random initial state a reset net that starts low has no falling edge, so state and
  // assertions settle only at the first clock edge; port checks and assertions start after two
  context_->assertOn(false);
  for (int i = 0; i < cycles; ++i) {
    if (i == 2) {
      context_->assertOn(true);
      settled_ = true;
    }
    tick();
  }
  top_->rst_n = 1;
  // two synchronizer edges: nothing may be accepted before edge 1
  tick();
  in_reset_ = false;
}

void Bench::reset_pulse() {
  in_reset_ = true;
  sink_.reset();
  top_->rst_n = 0;
  top_->eval();
  top_->rst_n = 1;
  wr_active_ = rd_active_ = false;
  writes_out_ = reads_out_ = 0;
  prev_bvalid_ = prev_rvalid_ = false;
  // the state came from traffic, so assertions and port checks stay on through the pulse
  tick();
  in_reset_ = false;
}

int Bench::write(uint32_t addr, uint32_t data, uint32_t strb) {
  wr_active_ = true;
  aw_done_ = w_done_ = b_done_ = false;
  aw_delay_ = static_cast<int>(rng_.below(timing.max_valid_delay + 1));
  w_delay_ = static_cast<int>(rng_.below(timing.max_valid_delay + 1));
  wr_addr_ = addr;
  wr_data_ = data;
  wr_strb_ = strb;
  const uint64_t limit = cycle_ + 1000;
  while (!b_done_ && !failed()) {
    tick();
    if (cycle_ > limit) fail("AXI4-Lite write timeout");
  }
  wr_active_ = false;
  return wr_resp_;
}

void Bench::post_write(uint32_t addr, uint32_t data, uint32_t strb) {
  wr_active_ = true;
  aw_done_ = w_done_ = b_done_ = false;
  aw_delay_ = w_delay_ = 0;
  wr_addr_ = addr;
  wr_data_ = data;
  wr_strb_ = strb;
}

void Bench::post_read(uint32_t addr) {
  rd_active_ = true;
  ar_done_ = r_done_ = false;
  ar_delay_ = 0;
  rd_addr_ = addr;
}

uint32_t Bench::read(uint32_t addr, int *resp) {
  rd_active_ = true;
  ar_done_ = r_done_ = false;
  ar_delay_ = static_cast<int>(rng_.below(timing.max_valid_delay + 1));
  rd_addr_ = addr;
  const uint64_t limit = cycle_ + 1000;
  while (!r_done_ && !failed()) {
    tick();
    if (cycle_ > limit) fail("AXI4-Lite read timeout");
  }
  rd_active_ = false;
  if (resp) *resp = rd_resp_;
  return rd_data_;
}

}  // namespace sbr
