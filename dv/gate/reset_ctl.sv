`timescale 1ns / 1ps
`include "sbr_defs.vh"

module tb;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #1 clk = ~clk;

  reg [`SBR_AXIL_AW-1:0] s_axil_awaddr;
  reg [2:0] s_axil_awprot;
  reg s_axil_awvalid;
  wire s_axil_awready;
  reg [`SBR_AXIL_DW-1:0] s_axil_wdata;
  reg [`SBR_AXIL_DW/8-1:0] s_axil_wstrb;
  reg s_axil_wvalid;
  wire s_axil_wready;
  wire [1:0] s_axil_bresp;
  wire s_axil_bvalid;
  reg s_axil_bready;
  reg [`SBR_AXIL_AW-1:0] s_axil_araddr;
  reg [2:0] s_axil_arprot;
  reg s_axil_arvalid;
  wire s_axil_arready;
  wire [`SBR_AXIL_DW-1:0] s_axil_rdata;
  wire [1:0] s_axil_rresp;
  wire s_axil_rvalid;
  reg s_axil_rready;
  wire irq;
  wire dp_rst_n;
  wire [4*`SBR_SKEW_INT_W-1:0] ctl_fe_skew_int;
  wire [4*`SBR_SKEW_FRAC_W-1:0] ctl_fe_skew_frac;
  wire [`SBR_SHIFT_W-1:0] ctl_fe_dc_shift;
  wire ctl_fe_gs_en;
  wire [`SBR_SHIFT_W-1:0] ctl_fe_gs_shift;
  wire ctl_fe_ovr_clear;
  reg fe_nodata;
  reg [4*`SBR_CNTW-1:0] fe_sts_ovr_count;
  wire [`SBR_CD_W-1:0] ctl_cd_target;
  wire [`SBR_CD_W-1:0] ctl_cd_step_max;
  wire [15:0] ctl_cd_step_gap;
  wire [`SBR_CD_W-1:0] ctl_scan_start;
  wire [`SBR_CD_W-1:0] ctl_scan_stop;
  wire [`SBR_CD_W-1:0] ctl_scan_step;
  wire [15:0] ctl_scan_dwell;
  wire seq_cd_load;
  wire seq_scan_go;
  reg [`SBR_CD_W-1:0] cdg_sts_cd_current;
  reg cdg_sts_busy;
  reg cdg_sts_scan_busy;
  reg cdg_sts_scan_done;
  reg [`SBR_CD_W-1:0] cdg_sts_scan_best;
  reg cdc_swap_ack;
  wire [`SBR_SHIFT_W-1:0] ctl_tr_kp;
  wire [`SBR_SHIFT_W-1:0] ctl_tr_ki;
  wire seq_tr_en;
  reg tr_valid;
  reg [`SBR_IDXW-1:0] tr_index;
  reg tr_sts_lock;
  reg [`SBR_FREQ_W-1:0] tr_sts_freq;
  wire [`SBR_MODE_W-1:0] seq_eqa_mode;
  wire seq_eqa_init;
  wire seq_eqa_track;
  wire [15:0] ctl_eqa_div_thresh;
  reg [15:0] eqa_sts_err_power;
  reg eqa_sts_converged;
  reg [`SBR_CNTW-1:0] eqa_sts_rollback_count;
  reg [`SBR_CNTW-1:0] eqa_sts_sing_count;
  reg eqa_evt_diverge;
  reg eqa_evt_sing;
  wire seq_foe_go;
  wire seq_foe_fine_en;
  wire [4:0] ctl_foe_log2n;
  wire [`SBR_SHIFT_W-1:0] ctl_foe_fine_shift;
  reg [`SBR_FREQ_W-1:0] foe_sts_freq;
  reg foe_sts_coarse_done;
  wire seq_cpr_en;
  wire [2:0] ctl_cpr_slip_n;
  reg cpr_sts_lock;
  reg [`SBR_CNTW-1:0] cpr_sts_slip_count;
  reg cpr_evt_slip;
  wire seq_fs_en;
  wire [3:0] ctl_fs_lock_n;
  wire [3:0] ctl_fs_unlock_n;
  reg fs_sts_lock;
  reg fs_sts_frnum_ok;
  reg [`SBR_CNTW-1:0] fs_sts_check_fail;
  reg fs_evt_lost;
  reg [11:0] fs_sts_pol_skew;
  reg grid_valid;
  reg [`SBR_IDXW-1:0] grid_start;
  reg [`SBR_FRW-1:0] grid_frame;
  reg grid_swap;
  reg grid_conj;
  reg [1:0] grid_quad_x;
  reg [1:0] grid_quad_y;
  reg [15:0] dmap_sts_nvar_x;
  reg [15:0] dmap_sts_nvar_y;
  wire cmt_valid;
  wire cmt_now;
  wire [`SBR_FRW-1:0] cmt_frame;
  wire cmt_mod;
  wire [`SBR_NTAP_W-1:0] cmt_ntaps;
  wire [`SBR_SHIFT_W-1:0] cmt_mu;
  wire [`SBR_SHIFT_W-1:0] cmt_mu_track;
  reg eq_cmt_ack;
  reg eqa_cmt_ack;
  reg cpr_cmt_ack;
  reg dmap_cmt_ack;

  // registers start unknown, inputs idle
  sbr_ctl dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awprot(s_axil_awprot),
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
      .s_axil_arprot(s_axil_arprot),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .irq(irq),
      .dp_rst_n(dp_rst_n),
      .ctl_fe_skew_int(ctl_fe_skew_int),
      .ctl_fe_skew_frac(ctl_fe_skew_frac),
      .ctl_fe_dc_shift(ctl_fe_dc_shift),
      .ctl_fe_gs_en(ctl_fe_gs_en),
      .ctl_fe_gs_shift(ctl_fe_gs_shift),
      .ctl_fe_ovr_clear(ctl_fe_ovr_clear),
      .fe_nodata(fe_nodata),
      .fe_sts_ovr_count(fe_sts_ovr_count),
      .ctl_cd_target(ctl_cd_target),
      .ctl_cd_step_max(ctl_cd_step_max),
      .ctl_cd_step_gap(ctl_cd_step_gap),
      .ctl_scan_start(ctl_scan_start),
      .ctl_scan_stop(ctl_scan_stop),
      .ctl_scan_step(ctl_scan_step),
      .ctl_scan_dwell(ctl_scan_dwell),
      .seq_cd_load(seq_cd_load),
      .seq_scan_go(seq_scan_go),
      .cdg_sts_cd_current(cdg_sts_cd_current),
      .cdg_sts_busy(cdg_sts_busy),
      .cdg_sts_scan_busy(cdg_sts_scan_busy),
      .cdg_sts_scan_done(cdg_sts_scan_done),
      .cdg_sts_scan_best(cdg_sts_scan_best),
      .cdc_swap_ack(cdc_swap_ack),
      .ctl_tr_kp(ctl_tr_kp),
      .ctl_tr_ki(ctl_tr_ki),
      .seq_tr_en(seq_tr_en),
      .tr_valid(tr_valid),
      .tr_index(tr_index),
      .tr_sts_lock(tr_sts_lock),
      .tr_sts_freq(tr_sts_freq),
      .seq_eqa_mode(seq_eqa_mode),
      .seq_eqa_init(seq_eqa_init),
      .seq_eqa_track(seq_eqa_track),
      .ctl_eqa_div_thresh(ctl_eqa_div_thresh),
      .eqa_sts_err_power(eqa_sts_err_power),
      .eqa_sts_converged(eqa_sts_converged),
      .eqa_sts_rollback_count(eqa_sts_rollback_count),
      .eqa_sts_sing_count(eqa_sts_sing_count),
      .eqa_evt_diverge(eqa_evt_diverge),
      .eqa_evt_sing(eqa_evt_sing),
      .seq_foe_go(seq_foe_go),
      .seq_foe_fine_en(seq_foe_fine_en),
      .ctl_foe_log2n(ctl_foe_log2n),
      .ctl_foe_fine_shift(ctl_foe_fine_shift),
      .foe_sts_freq(foe_sts_freq),
      .foe_sts_coarse_done(foe_sts_coarse_done),
      .seq_cpr_en(seq_cpr_en),
      .ctl_cpr_slip_n(ctl_cpr_slip_n),
      .cpr_sts_lock(cpr_sts_lock),
      .cpr_sts_slip_count(cpr_sts_slip_count),
      .cpr_evt_slip(cpr_evt_slip),
      .seq_fs_en(seq_fs_en),
      .ctl_fs_lock_n(ctl_fs_lock_n),
      .ctl_fs_unlock_n(ctl_fs_unlock_n),
      .fs_sts_lock(fs_sts_lock),
      .fs_sts_frnum_ok(fs_sts_frnum_ok),
      .fs_sts_check_fail(fs_sts_check_fail),
      .fs_evt_lost(fs_evt_lost),
      .fs_sts_pol_skew(fs_sts_pol_skew),
      .grid_valid(grid_valid),
      .grid_start(grid_start),
      .grid_frame(grid_frame),
      .grid_swap(grid_swap),
      .grid_conj(grid_conj),
      .grid_quad_x(grid_quad_x),
      .grid_quad_y(grid_quad_y),
      .dmap_sts_nvar_x(dmap_sts_nvar_x),
      .dmap_sts_nvar_y(dmap_sts_nvar_y),
      .cmt_valid(cmt_valid),
      .cmt_now(cmt_now),
      .cmt_frame(cmt_frame),
      .cmt_mod(cmt_mod),
      .cmt_ntaps(cmt_ntaps),
      .cmt_mu(cmt_mu),
      .cmt_mu_track(cmt_mu_track),
      .eq_cmt_ack(eq_cmt_ack),
      .eqa_cmt_ack(eqa_cmt_ack),
      .cpr_cmt_ack(cpr_cmt_ack),
      .dmap_cmt_ack(dmap_cmt_ack)
  );

  wire [4095:0] control_outputs = {
    s_axil_awready,
    s_axil_wready,
    s_axil_bresp,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rdata,
    s_axil_rresp,
    s_axil_rvalid,
    irq,
    dp_rst_n,
    ctl_fe_skew_int,
    ctl_fe_skew_frac,
    ctl_fe_dc_shift,
    ctl_fe_gs_en,
    ctl_fe_gs_shift,
    ctl_fe_ovr_clear,
    ctl_cd_target,
    ctl_cd_step_max,
    ctl_cd_step_gap,
    ctl_scan_start,
    ctl_scan_stop,
    ctl_scan_step,
    ctl_scan_dwell,
    seq_cd_load,
    seq_scan_go,
    ctl_tr_kp,
    ctl_tr_ki,
    seq_tr_en,
    seq_eqa_mode,
    seq_eqa_init,
    seq_eqa_track,
    ctl_eqa_div_thresh,
    seq_foe_go,
    seq_foe_fine_en,
    ctl_foe_log2n,
    ctl_foe_fine_shift,
    seq_cpr_en,
    ctl_cpr_slip_n,
    seq_fs_en,
    ctl_fs_lock_n,
    ctl_fs_unlock_n,
    cmt_valid,
    cmt_now,
    cmt_frame,
    cmt_mod,
    cmt_ntaps,
    cmt_mu,
    cmt_mu_track
  };

  reg [31:0] data;
  reg [1:0] resp;
  reg aw_taken;
  reg w_taken;
  reg ar_taken;

  // ready is sampled at the falling edge, so the transfer is the next rising edge
  task automatic axil_write(input [11:0] addr, input [31:0] value, output [1:0] bresp);
    begin
      @(negedge clk);
      s_axil_awaddr = addr;
      s_axil_awvalid = 1'b1;
      s_axil_wdata = value;
      s_axil_wstrb = 4'hf;
      s_axil_wvalid = 1'b1;
      s_axil_bready = 1'b1;
      while (s_axil_awvalid || s_axil_wvalid) begin
        @(negedge clk);
        aw_taken = s_axil_awready;
        w_taken = s_axil_wready;
        @(posedge clk);
        #0.1;
        if (aw_taken) s_axil_awvalid = 1'b0;
        if (w_taken) s_axil_wvalid = 1'b0;
      end
      @(negedge clk);
      while (!s_axil_bvalid) @(negedge clk);
      bresp = s_axil_bresp;
      @(posedge clk);
      #0.1 s_axil_bready = 1'b0;
    end
  endtask

  task automatic axil_read(input [11:0] addr, output [31:0] value, output [1:0] rresp);
    begin
      @(negedge clk);
      s_axil_araddr = addr;
      s_axil_arvalid = 1'b1;
      s_axil_rready = 1'b1;
      while (s_axil_arvalid) begin
        @(negedge clk);
        ar_taken = s_axil_arready;
        @(posedge clk);
        #0.1;
        if (ar_taken) s_axil_arvalid = 1'b0;
      end
      @(negedge clk);
      while (!s_axil_rvalid) @(negedge clk);
      value = s_axil_rdata;
      rresp = s_axil_rresp;
      @(posedge clk);
      #0.1 s_axil_rready = 1'b0;
    end
  endtask

  initial begin
    s_axil_awaddr = 0;
    s_axil_awprot = 0;
    s_axil_awvalid = 0;
    s_axil_wdata = 0;
    s_axil_wstrb = 0;
    s_axil_wvalid = 0;
    s_axil_bready = 0;
    s_axil_araddr = 0;
    s_axil_arprot = 0;
    s_axil_arvalid = 0;
    s_axil_rready = 0;
    fe_nodata = 0;
    fe_sts_ovr_count = 0;
    cdg_sts_cd_current = 0;
    cdg_sts_busy = 0;
    cdg_sts_scan_busy = 0;
    cdg_sts_scan_done = 0;
    cdg_sts_scan_best = 0;
    cdc_swap_ack = 0;
    tr_valid = 0;
    tr_index = 0;
    tr_sts_lock = 0;
    tr_sts_freq = 0;
    eqa_sts_err_power = 0;
    eqa_sts_converged = 0;
    eqa_sts_rollback_count = 0;
    eqa_sts_sing_count = 0;
    eqa_evt_diverge = 0;
    eqa_evt_sing = 0;
    foe_sts_freq = 0;
    foe_sts_coarse_done = 0;
    cpr_sts_lock = 0;
    cpr_sts_slip_count = 0;
    cpr_evt_slip = 0;
    fs_sts_lock = 0;
    fs_sts_frnum_ok = 0;
    fs_sts_check_fail = 0;
    fs_evt_lost = 0;
    fs_sts_pol_skew = 0;
    grid_valid = 0;
    grid_start = 0;
    grid_frame = 0;
    grid_swap = 0;
    grid_conj = 0;
    grid_quad_x = 0;
    grid_quad_y = 0;
    dmap_sts_nvar_x = 0;
    dmap_sts_nvar_y = 0;
    eq_cmt_ack = 0;
    eqa_cmt_ack = 0;
    cpr_cmt_ack = 0;
    dmap_cmt_ack = 0;
    repeat (4) @(posedge clk);
    #0.3 rst_n = 1'b1;
    repeat (8) begin
      @(posedge clk);
      #0.5;
      if ($isunknown(control_outputs)) begin
        $display("unknown control output after reset: %b", control_outputs);
        $fatal(1, "control outputs not known");
      end
    end

    // register port after reset: identification, a read-write register and an unmapped address
    axil_read(12'h000, data, resp);
    if (data !== 32'h5342_0100 || resp !== 2'b00) $fatal(1, "ID reads %h resp %b", data, resp);
    axil_write(12'h010, 32'h0102_0304, resp);
    if (resp !== 2'b00) $fatal(1, "FE_SKEW_INT write resp %b", resp);
    axil_read(12'h010, data, resp);
    if (data !== 32'h0102_0304 || resp !== 2'b00) $fatal(1, "FE_SKEW_INT reads %h resp %b", data, resp);
    axil_read(12'hffc, data, resp);
    if (data !== 32'd0 || resp !== 2'b10) $fatal(1, "unmapped read gives %h resp %b", data, resp);
    $display("TEST PASSED");
    $finish;
  end

endmodule
