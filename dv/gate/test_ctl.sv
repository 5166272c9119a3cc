`timescale 1ns / 1ps
`include "sbr_defs.vh"

`define WAIT_FOR(what, limit, condition) \
  begin \
    waited_cycles = 0; \
    while (!(condition) && waited_cycles < (limit)) begin \
      @(negedge clk); \
      waited_cycles = waited_cycles + 1; \
    end \
    if (!(condition)) fail($sformatf("%s not seen within %0d cycles", what, limit)); \
  end

module tb;

  localparam P = 8;
  localparam NTAPS = 15;
  localparam U = 2048 / P;
  localparam MIN_DWELL = 16;
  localparam RESTART_GAP = 4;
  localparam DP_RST_CYCLES = 16;
  localparam WAIT_LIMIT = 100;
  localparam OKAY = 2'b00;
  localparam SLVERR = 2'b10;

  // access kinds of the register table
  localparam KIND_RO = 0;
  localparam KIND_RW = 1;
  localparam KIND_W1C = 2;
  localparam KIND_CMT = 3;

  localparam [11:0] ADDR_ID = 12'h000;
  localparam [11:0] ADDR_CTRL = 12'h008;
  localparam [11:0] ADDR_FE_SKEW_INT = 12'h010;
  localparam [11:0] ADDR_SEQ_TO0 = 12'h040;
  localparam [11:0] ADDR_SEQ_TO1 = 12'h044;
  localparam [11:0] ADDR_SHADOW = 12'h080;
  localparam [11:0] ADDR_COMMIT = 12'h084;
  localparam [11:0] ADDR_CMT_STATUS = 12'h088;
  localparam [11:0] ADDR_CMT_APPLIED = 12'h08c;
  localparam [11:0] ADDR_ACTIVE = 12'h090;
  localparam [11:0] ADDR_STATUS = 12'h100;
  localparam [11:0] ADDR_SEQ_INFO = 12'h108;
  localparam [11:0] ADDR_IRQ_STATUS = 12'h180;
  localparam [11:0] ADDR_IRQ_ENABLE = 12'h184;

  localparam [31:0] CTRL_SOFT_RST = 32'h0000_0001;
  localparam [31:0] CTRL_ACQ_START = 32'h0000_0002;
  localparam [31:0] CTRL_ACQ_STOP = 32'h0000_0004;
  localparam [31:0] CTRL_IRQ_EN = 32'h0000_0100;
  localparam [31:0] IRQ_CMT_DONE = 32'h0000_0001;
  localparam [31:0] IRQ_ACQ_RESTART = 32'h0000_0010;
  localparam [31:0] IRQ_ACQ_TIMEOUT = 32'h0000_0020;
  localparam [31:0] IRQ_DP_RST_DONE = 32'h0000_1000;
  localparam [31:0] STATUS_DP_RST = 32'h0010_0000;
  localparam [31:0] ACTIVE_RESET = 32'h00a6_0f00;

  localparam [3:0] STATE_IDLE = 4'd0;
  localparam [3:0] STATE_SETTLE = 4'd1;
  localparam [3:0] STATE_TR = 4'd3;
  localparam [3:0] CAUSE_ACQ_START = 4'd1;
  localparam [3:0] CAUSE_IMMEDIATE = 4'd2;
  localparam [3:0] CAUSE_TIMEOUT = 4'd4;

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

  // cycle n is the cycle after rising edge n, sampled at its falling edge
  integer cycle = 0;
  integer errors = 0;
  integer checks = 0;
  string first_failure = "";

  always @(posedge clk) cycle = cycle + 1;

  task automatic fail(input string what);
    begin
      if (errors == 0) first_failure = what;
      errors = errors + 1;
      if (errors <= 20) $display("cycle %0d: %s", cycle, what);
    end
  endtask

  task automatic check(input string what, input [31:0] got, input [31:0] want);
    begin
      checks = checks + 1;
      if (got !== want) fail($sformatf("%s is %h, expected %h", what, got, want));
    end
  endtask

  // port master, recording the edge of the last address or data handshake
  integer write_edge = -1;
  integer read_edge = -1;

  task automatic axil_write(input [11:0] addr, input [31:0] value, input [3:0] strb, output [1:0] bresp);
    integer waited;
    reg aw_go;
    reg w_go;
    begin
      @(negedge clk);
      s_axil_awaddr = addr;
      s_axil_awvalid = 1'b1;
      s_axil_wdata = value;
      s_axil_wstrb = strb;
      s_axil_wvalid = 1'b1;
      s_axil_bready = 1'b1;
      waited = 0;
      while ((s_axil_awvalid || s_axil_wvalid) && waited < WAIT_LIMIT) begin
        aw_go = s_axil_awvalid && s_axil_awready === 1'b1;
        w_go = s_axil_wvalid && s_axil_wready === 1'b1;
        @(posedge clk);
        #0.1;
        if (aw_go) s_axil_awvalid = 1'b0;
        if (w_go) s_axil_wvalid = 1'b0;
        if (aw_go || w_go) write_edge = cycle;
        @(negedge clk);
        waited = waited + 1;
      end
      while (s_axil_bvalid !== 1'b1 && waited < WAIT_LIMIT) begin
        @(negedge clk);
        waited = waited + 1;
      end
      if (waited >= WAIT_LIMIT) begin
        fail($sformatf("no write response at %h", addr));
        s_axil_awvalid = 1'b0;
        s_axil_wvalid = 1'b0;
        bresp = 2'bxx;
      end else bresp = s_axil_bresp;
      @(posedge clk);
      #0.1 s_axil_bready = 1'b0;
    end
  endtask

  task automatic axil_read(input [11:0] addr, output [31:0] value, output [1:0] rresp);
    integer waited;
    reg ar_go;
    begin
      @(negedge clk);
      s_axil_araddr = addr;
      s_axil_arvalid = 1'b1;
      s_axil_rready = 1'b1;
      waited = 0;
      while (s_axil_arvalid && waited < WAIT_LIMIT) begin
        ar_go = s_axil_arready === 1'b1;
        @(posedge clk);
        #0.1;
        if (ar_go) begin
          s_axil_arvalid = 1'b0;
          read_edge = cycle;
        end
        @(negedge clk);
        waited = waited + 1;
      end
      while (s_axil_rvalid !== 1'b1 && waited < WAIT_LIMIT) begin
        @(negedge clk);
        waited = waited + 1;
      end
      if (waited >= WAIT_LIMIT) begin
        fail($sformatf("no read response at %h", addr));
        s_axil_arvalid = 1'b0;
        value = 32'hxxxx_xxxx;
        rresp = 2'bxx;
      end else begin
        value = s_axil_rdata;
        rresp = s_axil_rresp;
      end
      @(posedge clk);
      #0.1 s_axil_rready = 1'b0;
    end
  endtask

  reg [31:0] data;
  reg [1:0] resp;

  task automatic expect_read(input string name, input [11:0] addr, input [31:0] want);
    begin
      axil_read(addr, data, resp);
      check($sformatf("%s read response", name), resp, OKAY);
      check(name, data, want);
    end
  endtask

  task automatic expect_write(input string name, input [11:0] addr, input [31:0] value, input [1:0] want);
    begin
      axil_write(addr, value, 4'hf, resp);
      check($sformatf("%s write response", name), resp, want);
    end
  endtask

  // register map at P = 8 metro
  reg [11:0] map_addr[0:63];
  reg [31:0] map_reset[0:63];
  reg [31:0] map_mask[0:63];
  integer map_kind[0:63];
  string map_name[0:63];
  integer entries = 0;

  task automatic entry(input string name, input [11:0] addr, input integer kind, input [31:0] reset_value,
                       input [31:0] mask);
    begin
      map_name[entries] = name;
      map_addr[entries] = addr;
      map_kind[entries] = kind;
      map_reset[entries] = reset_value;
      map_mask[entries] = mask;
      entries = entries + 1;
    end
  endtask

  initial begin
    entry("ID", 12'h000, KIND_RO, 32'h5342_0100, 32'h0);
    entry("BUILD", 12'h004, KIND_RO, {10'd0, 6'd15, 7'd0, 1'b0, 8'd8}, 32'h0);
    entry("FE_SKEW_INT", 12'h010, KIND_RW, 32'h0, 32'h3f3f_3f3f);
    entry("FE_SKEW_FRAC", 12'h014, KIND_RW, 32'h0, 32'h1f1f_1f1f);
    entry("FE_CFG", 12'h018, KIND_RW, {20'd0, 4'd2, 3'd0, 1'b1, 4'd10}, 32'h0000_0f1f);
    entry("LOS_CFG", 12'h01c, KIND_RW, 32'd256, 32'h0000_ffff);
    entry("CD_TARGET", 12'h020, KIND_RW, 32'h0, 32'h0000_ffff);
    entry("CD_STEP", 12'h024, KIND_RW, {16'd256, 16'd50}, 32'hffff_ffff);
    entry("SCAN_RANGE", 12'h028, KIND_RW, {16'h1388, 16'hec78}, 32'hffff_ffff);
    entry("SCAN_STEP", 12'h02c, KIND_RW, {16'd16384 / P, 16'd170}, 32'hffff_ffff);
    entry("TR_CFG", 12'h030, KIND_RW, {20'd0, 4'd9, 4'd0, 4'd3}, 32'h0000_0f0f);
    entry("EQA_CFG", 12'h034, KIND_RW, {16'd16, 16'h8000}, 32'hffff_ffff);
    entry("FOE_CFG", 12'h038, KIND_RW, {20'd0, 4'd6, 3'd0, 5'd16}, 32'h0000_0f1f);
    entry("CPR_FS_CFG", 12'h03c, KIND_RW, {16'd0, 4'd4, 4'd3, 5'd0, 3'd3}, 32'h0000_ff07);
    entry("SEQ_TO0", 12'h040, KIND_RW, {16'd256, 16'd4}, 32'hffff_ffff);
    entry("SEQ_TO1", 12'h044, KIND_RW, {16'd32, 16'd2048}, 32'hffff_ffff);
    entry("SEQ_TO2", 12'h048, KIND_RW, {16'd128, 16'd128}, 32'hffff_ffff);
    entry("SEQ_TO3", 12'h04c, KIND_RW, {16'd64, 16'd64}, 32'hffff_ffff);
    entry("SEQ_TO4", 12'h050, KIND_RW, {16'd4, 16'd0}, 32'hffff_ffff);
    entry("HEALTH", 12'h054, KIND_RW, {7'd0, 1'b0, 8'd8, 16'd0}, 32'h01ff_ffff);
    entry("SHADOW", 12'h080, KIND_RW, ACTIVE_RESET, 32'h00ff_3f01);
    entry("COMMIT", 12'h084, KIND_CMT, 32'h0, 32'h0);
    entry("CMT_STATUS", 12'h088, KIND_RO, 32'h0, 32'h0);
    entry("CMT_APPLIED", 12'h08c, KIND_RO, 32'h0, 32'h0);
    entry("ACTIVE", 12'h090, KIND_RO, ACTIVE_RESET, 32'h0);
    entry("STATUS", 12'h100, KIND_RO, 32'h0, 32'h0);
    entry("FRAME", 12'h104, KIND_RO, 32'h0, 32'h0);
    entry("SEQ_INFO", 12'h108, KIND_RO, 32'h0, 32'h0);
    entry("FS_STATUS", 12'h10c, KIND_RO, 32'h0, 32'h0);
    entry("CNT_OVR_X", 12'h120, KIND_RO, 32'h0, 32'h0);
    entry("CNT_OVR_Y", 12'h124, KIND_RO, 32'h0, 32'h0);
    entry("CNT_NODATA", 12'h128, KIND_RO, 32'h0, 32'h0);
    entry("CNT_EQA", 12'h12c, KIND_RO, 32'h0, 32'h0);
    entry("CNT_CPR_FS", 12'h130, KIND_RO, 32'h0, 32'h0);
    entry("CNT_SWAP", 12'h134, KIND_RO, 32'h0, 32'h0);
    entry("MON_NVAR", 12'h140, KIND_RO, 32'h0, 32'h0);
    entry("MON_SNR", 12'h144, KIND_RO, 32'h7fff_7fff, 32'h0);
    entry("MON_CD", 12'h148, KIND_RO, 32'h0, 32'h0);
    entry("MON_FOE", 12'h14c, KIND_RO, 32'h0, 32'h0);
    entry("MON_TR", 12'h150, KIND_RO, 32'h0, 32'h0);
    entry("MON_EQA", 12'h154, KIND_RO, 32'h0, 32'h0);
    entry("IRQ_STATUS", 12'h180, KIND_W1C, 32'h0, 32'h0);
    entry("IRQ_ENABLE", 12'h184, KIND_RW, 32'h0, 32'h0000_7fff);
  end

  // holes between and around the mapped registers
  reg [11:0] unmapped[0:11];
  initial begin
    unmapped[0] = 12'h00c;
    unmapped[1] = 12'h058;
    unmapped[2] = 12'h07c;
    unmapped[3] = 12'h094;
    unmapped[4] = 12'h0fc;
    unmapped[5] = 12'h110;
    unmapped[6] = 12'h11c;
    unmapped[7] = 12'h138;
    unmapped[8] = 12'h158;
    unmapped[9] = 12'h17c;
    unmapped[10] = 12'h188;
    unmapped[11] = 12'hffc;
  end

  // configuration registers as written
  reg [31:0] image[0:1023];
  reg in_cd = 1'b0;

  task automatic check_ports;
    reg [31:0] skew_int;
    reg [31:0] skew_frac;
    reg [31:0] fe_cfg;
    reg [31:0] cd_step;
    reg [31:0] scan_range;
    reg [31:0] scan_step;
    reg [31:0] tr_cfg;
    reg [31:0] foe_cfg;
    reg [31:0] cpr_fs_cfg;
    begin
      skew_int = image[12'h010>>2];
      skew_frac = image[12'h014>>2];
      fe_cfg = image[12'h018>>2];
      cd_step = image[12'h024>>2];
      scan_range = image[12'h028>>2];
      scan_step = image[12'h02c>>2];
      tr_cfg = image[12'h030>>2];
      foe_cfg = image[12'h038>>2];
      cpr_fs_cfg = image[12'h03c>>2];
      check("ctl_fe_skew_int", ctl_fe_skew_int, {skew_int[29:24], skew_int[21:16], skew_int[13:8], skew_int[5:0]});
      check("ctl_fe_skew_frac", ctl_fe_skew_frac,
            {skew_frac[28:24], skew_frac[20:16], skew_frac[12:8], skew_frac[4:0]});
      check("ctl_fe_dc_shift", ctl_fe_dc_shift, fe_cfg[3:0]);
      check("ctl_fe_gs_en", ctl_fe_gs_en, fe_cfg[4]);
      check("ctl_fe_gs_shift", ctl_fe_gs_shift, fe_cfg[11:8]);
      check("ctl_cd_target", ctl_cd_target, image[12'h020>>2] & 32'hffff);
      check("ctl_cd_step_max", ctl_cd_step_max, in_cd ? 32'd0 : cd_step[15:0]);
      check("ctl_cd_step_gap", ctl_cd_step_gap, cd_step[31:16]);
      check("ctl_scan_start", ctl_scan_start, scan_range[15:0]);
      check("ctl_scan_stop", ctl_scan_stop, scan_range[31:16]);
      check("ctl_scan_step", ctl_scan_step, scan_step[15:0]);
      check("ctl_scan_dwell", ctl_scan_dwell, scan_step[31:16]);
      check("ctl_tr_kp", ctl_tr_kp, tr_cfg[3:0]);
      check("ctl_tr_ki", ctl_tr_ki, tr_cfg[11:8]);
      check("ctl_eqa_div_thresh", ctl_eqa_div_thresh, image[12'h034>>2] & 32'hffff);
      check("ctl_foe_log2n", ctl_foe_log2n, foe_cfg[4:0]);
      check("ctl_foe_fine_shift", ctl_foe_fine_shift, foe_cfg[11:8]);
      check("ctl_cpr_slip_n", ctl_cpr_slip_n, cpr_fs_cfg[2:0]);
      check("ctl_fs_lock_n", ctl_fs_lock_n, cpr_fs_cfg[11:8]);
      check("ctl_fs_unlock_n", ctl_fs_unlock_n, cpr_fs_cfg[15:12]);
    end
  endtask

  task automatic write_rw(input string name, input [11:0] addr, input [31:0] value, input [31:0] mask);
    begin
      expect_write(name, addr, value, OKAY);
      image[addr>>2] = value & mask;
      expect_read(name, addr, value & mask);
      check_ports;
    end
  endtask

  // output watch
  reg watch = 1'b0;
  reg sequencing = 1'b0;
  reg dp_rst_last = 1'b0;
  reg tr_en_last = 1'b0;
  reg irq_last = 1'b0;
  reg step_zero_last = 1'b0;
  integer dp_rst_fall = -1;
  integer dp_rst_rise = -1;
  integer dp_rst_rises = 0;
  integer ovr_clear_at = -1;
  integer ovr_clears = 0;
  integer cd_load_at[0:7];
  integer cd_loads = 0;
  integer tr_en_rise = -1;
  integer tr_en_fall = -1;
  integer tr_en_rises = 0;
  integer tr_en_falls = 0;
  integer irq_rise = -1;
  integer irq_rises = 0;
  integer step_zero_fall = -1;
  integer step_zero_rise = -1;
  integer step_zero_runs = 0;
  integer cmt_now_at = -1;
  integer cmt_nows = 0;
  reg immediate_expected = 1'b0;
  reg [14:0] active_want = {1'b0, 6'd15, 4'd6, 4'd10};

  always @(negedge clk) begin
    if (watch) begin
      if (dp_rst_last === 1'b1 && dp_rst_n === 1'b0) dp_rst_fall = cycle;
      if (dp_rst_last !== 1'b1 && dp_rst_n === 1'b1) begin
        dp_rst_rise = cycle;
        dp_rst_rises = dp_rst_rises + 1;
        if (cmt_now !== 1'b1) fail("cmt_now low in the first cycle after a datapath reset");
      end
      dp_rst_last = dp_rst_n;

      if (cmt_now !== 1'b0) begin
        cmt_now_at = cycle;
        cmt_nows = cmt_nows + 1;
        if (cycle != dp_rst_rise && !(immediate_expected && cycle == write_edge + 2))
          fail("cmt_now outside the first cycle after a reset or an immediate commit");
        if ({cmt_mod, cmt_ntaps, cmt_mu, cmt_mu_track} !== active_want)
          fail($sformatf("cmt_now settings %h, expected %h", {cmt_mod, cmt_ntaps, cmt_mu, cmt_mu_track}, active_want));
      end
      if (cmt_valid !== 1'b0) fail("cmt_valid without a grid");

      if (ctl_fe_ovr_clear !== 1'b0) begin
        ovr_clear_at = cycle;
        ovr_clears = ovr_clears + 1;
      end

      if (seq_cd_load !== 1'b0) begin
        if (!sequencing) fail("seq_cd_load outside an acquisition");
        if (cd_loads < 8) cd_load_at[cd_loads] = cycle;
        cd_loads = cd_loads + 1;
      end
      if (seq_scan_go !== 1'b0) fail("seq_scan_go without SCAN_EN");
      if (seq_eqa_init !== 1'b0 || seq_foe_go !== 1'b0) fail("pulse of a state after TR");
      if (seq_eqa_mode !== 2'd0 || seq_eqa_track !== 1'b0 || seq_foe_fine_en !== 1'b0 || seq_cpr_en !== 1'b0 ||
          seq_fs_en !== 1'b0)
        fail("level of a state after TR");

      if (seq_tr_en === 1'b1 && tr_en_last !== 1'b1) begin
        tr_en_rise = cycle;
        tr_en_rises = tr_en_rises + 1;
      end
      if (seq_tr_en !== 1'b1 && tr_en_last === 1'b1) begin
        tr_en_fall = cycle;
        tr_en_falls = tr_en_falls + 1;
      end
      tr_en_last = seq_tr_en;

      if (irq === 1'b1 && irq_last !== 1'b1) begin
        irq_rise = cycle;
        irq_rises = irq_rises + 1;
      end
      irq_last = irq;

      // the step limit reads 0 only in state CD while acquisition runs
      if (sequencing) begin
        if (ctl_cd_step_max === 16'd0 && step_zero_last !== 1'b1) step_zero_fall = cycle;
        if (ctl_cd_step_max !== 16'd0 && step_zero_last === 1'b1) begin
          step_zero_rise = cycle;
          step_zero_runs = step_zero_runs + 1;
        end
        step_zero_last = ctl_cd_step_max === 16'd0;
        if (ctl_cd_step_max !== 16'd0 && ctl_cd_step_max !== 16'd50) fail("ctl_cd_step_max neither 0 nor STEP_MAX");
      end
    end
  end

  integer waited_cycles;
  integer i;
  integer k;
  integer release_cycle;
  integer soft_edge;
  integer retrigger_edge;
  integer start_edge;
  integer restart_cycle;
  integer cd_entry;
  integer tr_entry;
  integer timeout_cycle;
  integer immediate_edge;
  integer irq_before;

  initial begin
    #400000;
    fail("simulation time limit");
    $display("TEST FAILED: %s", first_failure);
    $finish;
  end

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
    for (i = 0; i < 1024; i = i + 1) image[i] = 32'h0;
    #0.5;
    for (i = 0; i < entries; i = i + 1) if (map_kind[i] == KIND_RW) image[map_addr[i]>>2] = map_reset[i];

    // reset release
    repeat (4) @(posedge clk);
    #0.3 rst_n = 1'b1;
    release_cycle = cycle;
    watch = 1'b1;
    @(negedge clk);
    check("AWREADY, WREADY, ARREADY before edge 0", {s_axil_awready, s_axil_wready, s_axil_arready}, 3'b000);
    check("BVALID, RVALID before edge 0", {s_axil_bvalid, s_axil_rvalid}, 2'b00);
    check("dp_rst_n before edge 0", dp_rst_n, 1'b0);
    @(negedge clk);
    check("AWREADY, WREADY, ARREADY after edge 0", {s_axil_awready, s_axil_wready, s_axil_arready}, 3'b111);
    check("dp_rst_n after edge 0", dp_rst_n, 1'b1);
    check("first cycle with dp_rst_n high", dp_rst_rise, release_cycle + 1);
    check("cmt_now after rst_n", cmt_now_at, release_cycle + 1);
    check("irq after reset", irq, 1'b0);
    check_ports;

    // one write with AW and W together
    s_axil_awaddr = ADDR_FE_SKEW_INT;
    s_axil_wdata = 32'h2519_0c01;
    s_axil_wstrb = 4'hf;
    s_axil_awvalid = 1'b1;
    s_axil_wvalid = 1'b1;
    s_axil_bready = 1'b0;
    @(posedge clk);
    #0.1;
    k = cycle;
    s_axil_awvalid = 1'b0;
    s_axil_wvalid = 1'b0;
    @(negedge clk);
    check("AWREADY, WREADY while the write is held", {s_axil_awready, s_axil_wready}, 2'b00);
    check("BVALID in the write cycle", s_axil_bvalid, 1'b0);
    check("ctl_fe_skew_int in the write cycle", ctl_fe_skew_int, 24'd0);
    @(negedge clk);
    check("BVALID after edge n + 1", s_axil_bvalid, 1'b1);
    check("BRESP", s_axil_bresp, OKAY);
    check("AWREADY, WREADY after edge n + 1", {s_axil_awready, s_axil_wready}, 2'b11);
    check("ctl_fe_skew_int after edge n + 1", ctl_fe_skew_int, {6'h25, 6'h19, 6'h0c, 6'h01});
    image[ADDR_FE_SKEW_INT>>2] = 32'h2519_0c01;
    repeat (2) @(negedge clk);
    check("BVALID held without BREADY", {s_axil_bvalid, s_axil_bresp}, {1'b1, OKAY});
    s_axil_bready = 1'b1;
    @(negedge clk);
    check("BVALID after BREADY", s_axil_bvalid, 1'b0);
    s_axil_bready = 1'b0;

    // one read
    s_axil_araddr = ADDR_FE_SKEW_INT;
    s_axil_arvalid = 1'b1;
    s_axil_rready = 1'b0;
    @(posedge clk);
    #0.1;
    s_axil_arvalid = 1'b0;
    @(negedge clk);
    check("ARREADY while the read is held", s_axil_arready, 1'b0);
    check("RVALID in the read cycle", s_axil_rvalid, 1'b0);
    @(negedge clk);
    check("RVALID after edge n + 1", s_axil_rvalid, 1'b1);
    check("ARREADY after edge n + 1", s_axil_arready, 1'b1);
    check("RDATA", s_axil_rdata, 32'h2519_0c01);
    check("RRESP", s_axil_rresp, OKAY);
    repeat (2) @(negedge clk);
    check("RVALID held without RREADY", s_axil_rvalid, 1'b1);
    check("RDATA held without RREADY", s_axil_rdata, 32'h2519_0c01);
    s_axil_rready = 1'b1;
    @(negedge clk);
    check("RVALID after RREADY", s_axil_rvalid, 1'b0);
    s_axil_rready = 1'b0;
    write_rw("FE_SKEW_INT", ADDR_FE_SKEW_INT, 32'h0, 32'h3f3f_3f3f);

    // register walk
    for (i = 0; i < entries; i = i + 1) begin
      expect_read($sformatf("%s after reset", map_name[i]), map_addr[i], map_reset[i]);
      case (map_kind[i])
        KIND_RW: begin
          write_rw(map_name[i], map_addr[i], 32'hffff_ffff, map_mask[i]);
          write_rw(map_name[i], map_addr[i], 32'h0, map_mask[i]);
          write_rw(map_name[i], map_addr[i], map_reset[i], map_mask[i]);
        end
        KIND_RO: begin
          expect_write(map_name[i], map_addr[i], 32'hffff_ffff, SLVERR);
          expect_read($sformatf("%s after a refused write", map_name[i]), map_addr[i], map_reset[i]);
        end
        KIND_W1C: begin
          expect_write(map_name[i], map_addr[i], 32'hffff_ffff, OKAY);
          expect_read($sformatf("%s after clearing", map_name[i]), map_addr[i], 32'h0);
        end
        default: ;
      endcase
    end
    check("irq after the register walk", irq, 1'b0);

    for (i = 0; i < 12; i = i + 1) begin
      axil_read(unmapped[i], data, resp);
      check($sformatf("unmapped %h read response", unmapped[i]), resp, SLVERR);
      check($sformatf("unmapped %h data", unmapped[i]), data, 32'h0);
      expect_write($sformatf("unmapped %h", unmapped[i]), unmapped[i], 32'hffff_ffff, SLVERR);
    end
    check_ports;

    // address bits and byte lanes
    expect_read("ID at 0x003", 12'h003, 32'h5342_0100);
    axil_write(12'h012, 32'hffff_ffff, 4'b0100, resp);
    check("FE_SKEW_INT lane write response", resp, OKAY);
    image[ADDR_FE_SKEW_INT>>2] = 32'h003f_0000;
    expect_read("FE_SKEW_INT after a write of lane 2", ADDR_FE_SKEW_INT, 32'h003f_0000);
    axil_write(ADDR_FE_SKEW_INT, 32'h0, 4'b0000, resp);
    check("FE_SKEW_INT write without lanes response", resp, OKAY);
    expect_read("FE_SKEW_INT after a write without lanes", ADDR_FE_SKEW_INT, 32'h003f_0000);
    check_ports;
    write_rw("FE_SKEW_INT", ADDR_FE_SKEW_INT, 32'h0, 32'h3f3f_3f3f);

    // CTRL, where ACQ_STOP beats ACQ_START
    expect_read("CTRL after reset", ADDR_CTRL, 32'h0);
    ovr_clears = 0;
    expect_write("CTRL", ADDR_CTRL, 32'hffff_ffff, OKAY);
    soft_edge = write_edge;
    expect_read("CTRL after all ones", ADDR_CTRL, 32'h0000_0300);
    check("ctl_fe_ovr_clear pulses", ovr_clears, 1);
    check("ctl_fe_ovr_clear cycle", ovr_clear_at, soft_edge + 1);
    `WAIT_FOR("end of the soft reset", 40, dp_rst_rises >= 2)
    check("soft reset start", dp_rst_fall, soft_edge + 1);
    check("soft reset length", dp_rst_rise - dp_rst_fall, DP_RST_CYCLES);
    expect_read("STATUS after ACQ_START with ACQ_STOP", ADDR_STATUS, 32'h0);
    expect_read("SEQ_INFO after ACQ_START with ACQ_STOP", ADDR_SEQ_INFO, 32'h0);
    expect_read("IRQ_STATUS after the soft reset", ADDR_IRQ_STATUS, IRQ_DP_RST_DONE);
    expect_write("IRQ_STATUS", ADDR_IRQ_STATUS, 32'hffff_ffff, OKAY);
    expect_read("IRQ_STATUS after clearing", ADDR_IRQ_STATUS, 32'h0);
    expect_write("CTRL", ADDR_CTRL, 32'h0, OKAY);
    expect_read("CTRL after zeros", ADDR_CTRL, 32'h0);
    check("irq with IRQ_ENABLE clear", irq_rises, 0);

    // commits without a grid
    write_rw("SHADOW", ADDR_SHADOW, 32'h0095_0b01, 32'h00ff_3f01);
    expect_write("first COMMIT", ADDR_COMMIT, 32'h0000_0064, OKAY);
    expect_read("CMT_STATUS with the commit pending", ADDR_CMT_STATUS, 32'h0001_0064);
    expect_read("COMMIT after the first commit", ADDR_COMMIT, 32'h0000_0064);
    expect_write("second COMMIT", ADDR_COMMIT, 32'h0000_00c8, SLVERR);
    expect_read("COMMIT after the refused commit", ADDR_COMMIT, 32'h0000_0064);
    expect_read("CMT_STATUS after the refused commit", ADDR_CMT_STATUS, 32'h0001_0064);
    expect_read("CMT_APPLIED with the commit pending", ADDR_CMT_APPLIED, 32'h0);
    expect_read("ACTIVE with the commit pending", ADDR_ACTIVE, ACTIVE_RESET);
    write_rw("SHADOW", ADDR_SHADOW, ACTIVE_RESET, 32'h00ff_3f01);
    expect_read("IRQ_STATUS with the commit pending", ADDR_IRQ_STATUS, 32'h0);

    // soft reset and DP_RST_DONE
    expect_write("IRQ_ENABLE", ADDR_IRQ_ENABLE, IRQ_DP_RST_DONE, OKAY);
    irq_before = irq_rises;
    expect_write("CTRL SOFT_RST", ADDR_CTRL, CTRL_IRQ_EN | CTRL_SOFT_RST, OKAY);
    soft_edge = write_edge;
    expect_read("STATUS during the soft reset", ADDR_STATUS, STATUS_DP_RST);
    expect_read("CTRL during the soft reset", ADDR_CTRL, CTRL_IRQ_EN);
    check("irq during the soft reset", irq_rises, irq_before);
    `WAIT_FOR("end of the soft reset", 40, dp_rst_rises >= 3)
    check("soft reset start", dp_rst_fall, soft_edge + 1);
    check("soft reset length", dp_rst_rise - dp_rst_fall, DP_RST_CYCLES);
    `WAIT_FOR("irq after the soft reset", 8, irq_rises >= irq_before + 1)
    if (irq_rise < dp_rst_rise || irq_rise > dp_rst_rise + 3)
      fail($sformatf("irq rose %0d cycles after dp_rst_n", irq_rise - dp_rst_rise));
    expect_read("STATUS after the soft reset", ADDR_STATUS, 32'h0);
    expect_read("IRQ_STATUS after the soft reset", ADDR_IRQ_STATUS, IRQ_DP_RST_DONE);
    expect_write("IRQ_STATUS", ADDR_IRQ_STATUS, IRQ_DP_RST_DONE, OKAY);
    repeat (2) @(negedge clk);
    check("irq after clearing DP_RST_DONE", irq, 1'b0);
    expect_read("IRQ_STATUS after clearing", ADDR_IRQ_STATUS, 32'h0);
    expect_read("CMT_STATUS after the soft reset", ADDR_CMT_STATUS, 32'h0001_0064);

    // soft reset retrigger
    expect_write("CTRL SOFT_RST", ADDR_CTRL, CTRL_IRQ_EN | CTRL_SOFT_RST, OKAY);
    soft_edge = write_edge;
    expect_write("CTRL SOFT_RST again", ADDR_CTRL, CTRL_IRQ_EN | CTRL_SOFT_RST, OKAY);
    retrigger_edge = write_edge;
    `WAIT_FOR("end of the retriggered soft reset", 60, dp_rst_rises >= 4)
    check("retriggered soft reset start", dp_rst_fall, soft_edge + 1);
    check("retriggered soft reset end", dp_rst_rise, retrigger_edge + 1 + DP_RST_CYCLES);
    expect_write("IRQ_STATUS", ADDR_IRQ_STATUS, 32'hffff_ffff, OKAY);

    // sequencer with SETTLE = 1 and TR_TO = 1
    write_rw("SEQ_TO0", ADDR_SEQ_TO0, {16'd256, 16'd1}, 32'hffff_ffff);
    write_rw("SEQ_TO1", ADDR_SEQ_TO1, {16'd1, 16'd2048}, 32'hffff_ffff);
    expect_write("IRQ_ENABLE", ADDR_IRQ_ENABLE, IRQ_ACQ_RESTART, OKAY);
    repeat (2) @(negedge clk);
    check("irq before ACQ_START", irq, 1'b0);
    sequencing = 1'b1;
    irq_before = irq_rises;
    expect_write("CTRL ACQ_START", ADDR_CTRL, CTRL_IRQ_EN | CTRL_ACQ_START, OKAY);
    start_edge = write_edge;

    // the restart of cycle c raises irq in c + 3, and its gap ends in c + 4
    `WAIT_FOR("irq after ACQ_START", 10, irq_rises >= irq_before + 1)
    restart_cycle = irq_rise - 3;
    check("ACQ_START restart cycle (W1P pulse after the write cycle)", restart_cycle, start_edge + 1);
    expect_read("STATUS in SETTLE", ADDR_STATUS, STATE_SETTLE);
    expect_read("SEQ_INFO after ACQ_START", ADDR_SEQ_INFO, {16'd1, 4'd0, STATE_SETTLE, STATE_IDLE, CAUSE_ACQ_START});
    expect_read("IRQ_STATUS after ACQ_START", ADDR_IRQ_STATUS, IRQ_ACQ_RESTART);
    expect_write("IRQ_STATUS", ADDR_IRQ_STATUS, IRQ_ACQ_RESTART, OKAY);
    expect_write("IRQ_ENABLE", ADDR_IRQ_ENABLE, IRQ_ACQ_TIMEOUT, OKAY);
    check("seq_tr_en in SETTLE", seq_tr_en, 1'b0);

    // SETTLE and CD
    `WAIT_FOR("CD entry", 400, cd_loads >= 1)
    cd_entry = cd_load_at[0];
    check("CD entry after ACQ_START", cd_entry, restart_cycle + 1 + RESTART_GAP + U + 1);
    check("step limit 0 from CD entry", step_zero_fall, cd_entry);
    `WAIT_FOR("TR entry", 40, tr_en_rises >= 1)
    tr_entry = tr_en_rise;
    check("CD length", tr_entry - cd_entry, MIN_DWELL + 1);
    check("step limit 0 through CD", step_zero_rise - step_zero_fall, MIN_DWELL + 1);
    check("seq_cd_load pulses in CD", cd_loads, 1);
    expect_read("STATUS in TR", ADDR_STATUS, STATE_TR);

    // TR time-out
    irq_before = irq_rises;
    `WAIT_FOR("TR time-out", 400, tr_en_falls >= 1)
    timeout_cycle = tr_en_fall - 1;
    check("TR length", tr_en_fall - tr_entry, U + 1);
    `WAIT_FOR("irq after the time-out", 10, irq_rises >= irq_before + 1)
    check("irq after the time-out", irq_rise, timeout_cycle + 3);
    expect_read("STATUS after the time-out", ADDR_STATUS, STATE_SETTLE);
    expect_read("SEQ_INFO after the time-out", ADDR_SEQ_INFO,
                {16'd2, 4'd0, STATE_SETTLE, STATE_TR, CAUSE_TIMEOUT});
    expect_read("IRQ_STATUS after the time-out", ADDR_IRQ_STATUS, IRQ_ACQ_RESTART | IRQ_ACQ_TIMEOUT);

    // second pass
    `WAIT_FOR("second CD entry", 400, cd_loads >= 2)
    check("CD entry after the time-out", cd_load_at[1], timeout_cycle + 1 + RESTART_GAP + U + 1);
    `WAIT_FOR("second TR entry", 40, tr_en_rises >= 2)
    check("second CD length", tr_en_rise - cd_load_at[1], MIN_DWELL + 1);

    $display("ACQ_START write cycle %0d, restart %0d, CD %0d, TR %0d, time-out %0d, CD again %0d",
             start_edge, restart_cycle, cd_entry, tr_entry, timeout_cycle, cd_load_at[1]);

    // stop
    expect_write("CTRL ACQ_STOP", ADDR_CTRL, CTRL_IRQ_EN | CTRL_ACQ_STOP, OKAY);
    repeat (2) @(negedge clk);
    check("seq_tr_en after ACQ_STOP", seq_tr_en, 1'b0);
    expect_read("STATUS after ACQ_STOP", ADDR_STATUS, STATE_IDLE);
    expect_read("SEQ_INFO after ACQ_STOP", ADDR_SEQ_INFO, {16'd2, 4'd0, STATE_SETTLE, STATE_TR, CAUSE_TIMEOUT});
    sequencing = 1'b0;
    expect_write("IRQ_STATUS", ADDR_IRQ_STATUS, 32'hffff_ffff, OKAY);

    // immediate commit over the pending one
    write_rw("SHADOW", ADDR_SHADOW, 32'h0095_0b01, 32'h00ff_3f01);
    active_want = {1'b1, 6'd11, 4'd5, 4'd9};
    sequencing = 1'b1;
    immediate_expected = 1'b1;
    expect_write("immediate COMMIT", ADDR_COMMIT, 32'h0001_0000, OKAY);
    immediate_edge = write_edge;
    repeat (4) @(negedge clk);
    immediate_expected = 1'b0;
    check("cmt_now of the immediate commit", cmt_now_at, immediate_edge + 2);
    axil_read(ADDR_CMT_STATUS, data, resp);
    check("CMT_STATUS flags after the immediate commit", data & 32'h00ff_0000, 32'h0);
    expect_read("CMT_APPLIED after the immediate commit", ADDR_CMT_APPLIED, 32'h0003_0000);
    expect_read("ACTIVE after the immediate commit", ADDR_ACTIVE, 32'h0095_0b01);
    expect_read("STATUS after the immediate commit", ADDR_STATUS, STATE_SETTLE);
    expect_read("SEQ_INFO after the immediate commit", ADDR_SEQ_INFO,
                {16'd3, 4'd0, STATE_SETTLE, STATE_IDLE, CAUSE_IMMEDIATE});
    expect_read("IRQ_STATUS after the immediate commit", ADDR_IRQ_STATUS, IRQ_CMT_DONE | IRQ_ACQ_RESTART);
    expect_write("CTRL ACQ_STOP", ADDR_CTRL, CTRL_ACQ_STOP, OKAY);
    expect_read("STATUS after ACQ_STOP", ADDR_STATUS, STATE_IDLE);
    sequencing = 1'b0;
    check_ports;

    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %s", first_failure);
    $finish;
  end

endmodule
