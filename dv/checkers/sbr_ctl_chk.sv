module sbr_ctl_chk (
    input clk,
    input rst_n,
    input [11:0] s_axil_awaddr,
    input s_axil_awvalid,
    input s_axil_awready,
    input [31:0] s_axil_wdata,
    input [3:0] s_axil_wstrb,
    input s_axil_wvalid,
    input s_axil_wready,
    input [1:0] s_axil_bresp,
    input s_axil_bvalid,
    input s_axil_bready,
    input [11:0] s_axil_araddr,
    input s_axil_arvalid,
    input s_axil_arready,
    input [31:0] s_axil_rdata,
    input [1:0] s_axil_rresp,
    input s_axil_rvalid,
    input s_axil_rready,
    input dp_rst_n,
    input grid_valid,
    input cmt_valid,
    input cmt_now,
    input cs_pending,
    input req_valid,
    input req_imm,
    input evt_cmt_late,
    input evt_cmt_done,
    input cs_applied_imm,
    input ctl_acq_stop,
    input frm_tick,
    input seq_tracking,
    input [7:0] ctl_health_frames,
    input ctl_health_restart_en,
    input mon_low_snr,
    input [7:0] low_count,
    input low_snr_irq,
    input evt_restart,
    input [3:0] seq_cause,
    input [3:0] seq_from,
    input [3:0] seq_to
);

  localparam [3:0] S_CMA = 4'd4;
  localparam [3:0] S_TRACK = 4'd9;
  localparam [3:0] C_LOW_SNR = 4'd8;


  // master side: valid held until ready with a stable payload
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(
      s_axil_awaddr
  ));
  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_wvalid && !s_axil_wready |=>
      s_axil_wvalid && $stable(
      s_axil_wdata
  ) && $stable(
      s_axil_wstrb
  ));
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(
      s_axil_araddr
  ));

  // slave side
  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));
  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && !s_axil_rready |=>
      s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ));
  a_resp_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      (s_axil_bvalid |-> s_axil_bresp != 2'b01 && s_axil_bresp != 2'b11) and
      (s_axil_rvalid |-> s_axil_rresp != 2'b01 && s_axil_rresp != 2'b11));

  // nothing accepted or answered in reset
  always @(posedge clk) begin
    if (!rst_n) begin
      a_reset_quiet :
      assert (!s_axil_awready && !s_axil_wready && !s_axil_arready &&
              !s_axil_bvalid && !s_axil_rvalid && !dp_rst_n);
    end
  end

  // commit bus
  a_cmt_grid :
  assert property (@(posedge clk) disable iff (!rst_n) cmt_valid |-> grid_valid && dp_rst_n);
  a_cmt_excl :
  assert property (@(posedge clk) disable iff (!rst_n) !(cmt_valid && cmt_now));
  a_cmt_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) cmt_valid |=> !cmt_valid);
  a_now_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) cmt_now |=> !cmt_now);
  a_cmt_pending :
  assert property (@(posedge clk) disable iff (!rst_n) cmt_valid |-> cs_pending);
  a_one_commit :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid && !req_imm |-> !cs_pending);
  a_imm_no_grid :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid && req_imm |-> !grid_valid);

  // low-snr condition
  wire watching = seq_tracking && grid_valid;
  a_low_snr_track :
  assert property (@(posedge clk) disable iff (!rst_n)
      mon_low_snr |-> watching && frm_tick && ctl_health_frames != 8'd0);
  a_low_count_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      !watching || mon_low_snr |=> low_count == 8'd0);
  a_low_count_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !frm_tick |=> low_count == $past(
      low_count
  ) || low_count == 8'd0);
  a_low_count_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      watching && frm_tick && !mon_low_snr |=>
      low_count == 8'd0 || low_count == 8'hff || low_count == $past(
      low_count
  ) + 8'd1);
  a_low_snr_irq :
  assert property (@(posedge clk) disable iff (!rst_n) mon_low_snr |=> ##1 low_snr_irq);
  a_low_snr_restarts :
  assert property (@(posedge clk) disable iff (!rst_n)
      mon_low_snr && ctl_health_restart_en && !ctl_acq_stop |=> evt_restart);
  a_low_snr_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      evt_restart && seq_cause == C_LOW_SNR |-> seq_from == S_TRACK && seq_to == S_CMA);

  // requests taken and not yet answered
  int aw_open;
  int w_open;
  int ar_open;
  logic outstanding;
  wire applied = evt_cmt_done && !cs_applied_imm;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_open <= 0;
      w_open <= 0;
      ar_open <= 0;
      outstanding <= 1'b0;
    end else begin
      aw_open <= aw_open + int'(s_axil_awvalid && s_axil_awready) - int'(s_axil_bvalid && s_axil_bready);
      w_open <= w_open + int'(s_axil_wvalid && s_axil_wready) - int'(s_axil_bvalid && s_axil_bready);
      ar_open <= ar_open + int'(s_axil_arvalid && s_axil_arready) - int'(s_axil_rvalid && s_axil_rready);
      if (req_valid && req_imm) outstanding <= 1'b0;
      else if (req_valid) outstanding <= 1'b1;
      else if (applied) outstanding <= 1'b0;
    end
  end

  // every request answered once, the next cycle when no response waits
  a_open_bound :
  assert property (@(posedge clk) disable iff (!rst_n) aw_open <= 2 && w_open <= 2 && ar_open <= 2);
  a_b_matched :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid |-> aw_open > 0 && w_open > 0);
  a_r_matched :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid |-> ar_open > 0);
  a_b_prompt :
  assert property (@(posedge clk) disable iff (!rst_n) aw_open > 0 && w_open > 0 && !s_axil_bvalid |=> s_axil_bvalid);
  a_r_prompt :
  assert property (@(posedge clk) disable iff (!rst_n) ar_open > 0 && !s_axil_rvalid |=> s_axil_rvalid);

  // a commit is applied once, and only one that was requested
  a_applied_once :
  assert property (@(posedge clk) disable iff (!rst_n) applied |-> outstanding);
  a_pending_tracks :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding == (cs_pending || applied));

  // handshake orders
  c_aw_before_w :
  cover property (@(posedge clk) disable iff (!rst_n)
      s_axil_awvalid && s_axil_awready && !(s_axil_wvalid && s_axil_wready));
  c_w_before_aw :
  cover property (@(posedge clk) disable iff (!rst_n)
      s_axil_wvalid && s_axil_wready && !(s_axil_awvalid && s_axil_awready));
  c_aw_with_w :
  cover property (@(posedge clk) disable iff (!rst_n)
      s_axil_awvalid && s_axil_awready && s_axil_wvalid && s_axil_wready);
  c_b_stalled :
  cover property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid && !s_axil_bready);
  c_r_stalled :
  cover property (@(posedge clk) disable iff (!rst_n) s_axil_rvalid && !s_axil_rready);

  // low-snr cases
  c_low_snr_event :
  cover property (@(posedge clk) disable iff (!rst_n) mon_low_snr && !ctl_health_restart_en);
  c_low_snr_restart :
  cover property (@(posedge clk) disable iff (!rst_n) evt_restart && seq_cause == C_LOW_SNR);

  // commit cases
  c_commit_ahead :
  cover property (@(posedge clk) disable iff (!rst_n) cmt_valid && !evt_cmt_late);
  c_commit_late :
  cover property (@(posedge clk) disable iff (!rst_n) evt_cmt_late);
  c_commit_refused :
  cover property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid && s_axil_bresp == 2'b10 && cs_pending);
  c_commit_now :
  cover property (@(posedge clk) disable iff (!rst_n) req_valid && req_imm);

endmodule

bind sbr_ctl sbr_ctl_chk u_sbr_ctl_chk (
    .clk(clk),
    .rst_n(rst_n),
    .s_axil_awaddr(s_axil_awaddr),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_wdata(s_axil_wdata),
    .s_axil_wstrb(s_axil_wstrb),
    .s_axil_wvalid(s_axil_wvalid),
    .s_axil_wready(s_axil_wready),
    .s_axil_bresp(s_axil_bresp),
    .s_axil_bvalid(s_axil_bvalid),
    .s_axil_bready(s_axil_bready),
    .s_axil_araddr(s_axil_araddr),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_rdata(s_axil_rdata),
    .s_axil_rresp(s_axil_rresp),
    .s_axil_rvalid(s_axil_rvalid),
    .s_axil_rready(s_axil_rready),
    .dp_rst_n(dp_rst_n),
    .grid_valid(grid_valid),
    .cmt_valid(cmt_valid),
    .cmt_now(cmt_now),
    .cs_pending(cs_pending),
    .req_valid(req_valid),
    .req_imm(req_imm),
    .evt_cmt_late(evt_cmt_late),
    .evt_cmt_done(evt_cmt_done),
    .cs_applied_imm(cs_applied_imm),
    .ctl_acq_stop(ctl_acq_stop),
    .frm_tick(frm_tick),
    .seq_tracking(seq_tracking),
    .ctl_health_frames(ctl_health_frames),
    .ctl_health_restart_en(ctl_health_restart_en),
    .mon_low_snr(mon_low_snr),
    .low_count(u_mon.low_count_q),
    .low_snr_irq(u_regs.irq_status_q[14]),
    .evt_restart(evt_restart),
    .seq_cause(seq_cause),
    .seq_from(seq_from),
    .seq_to(seq_to)
);
