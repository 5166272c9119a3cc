`include "sbr_defs.vh"

module tb;

  parameter P = 8;
  parameter VARIANT = 0;
  parameter LONG_OUTAGE = 0;
  parameter RANDOM_COMMITS = 25;

  // step sizes after reset
  localparam MU_ACQ_R = 6 + $clog2(P / 8);
  localparam MU_TRACK_R = 10;

  localparam NTAPS = (VARIANT == 0) ? 15 : 31;
  localparam W = P + 1;
  localparam LEAD = 2;
  localparam FRAME0 = 16'hfff0;

  localparam RESP_OKAY = 2'b00;
  localparam RESP_SLVERR = 2'b10;

  // register offsets and fields, from the register map
  localparam A_ID = 12'h000;
  localparam A_BUILD = 12'h004;
  localparam A_CTRL = 12'h008;
  localparam A_FE_SKEW_INT = 12'h010;
  localparam A_FE_SKEW_FRAC = 12'h014;
  localparam A_FE_CFG = 12'h018;
  localparam A_LOS_CFG = 12'h01c;
  localparam A_CD_TARGET = 12'h020;
  localparam A_CD_STEP = 12'h024;
  localparam A_SCAN_RANGE = 12'h028;
  localparam A_SCAN_STEP = 12'h02c;
  localparam A_TR_CFG = 12'h030;
  localparam A_EQA_CFG = 12'h034;
  localparam A_FOE_CFG = 12'h038;
  localparam A_CPR_FS_CFG = 12'h03c;
  localparam A_SEQ_TO0 = 12'h040;
  localparam A_SEQ_TO1 = 12'h044;
  localparam A_SEQ_TO2 = 12'h048;
  localparam A_SEQ_TO3 = 12'h04c;
  localparam A_SEQ_TO4 = 12'h050;
  localparam A_SHADOW = 12'h080;
  localparam A_COMMIT = 12'h084;
  localparam A_CMT_STATUS = 12'h088;
  localparam A_CMT_APPLIED = 12'h08c;
  localparam A_ACTIVE = 12'h090;
  localparam A_STATUS = 12'h100;
  localparam A_FRAME = 12'h104;
  localparam A_SEQ_INFO = 12'h108;
  localparam A_FS_STATUS = 12'h10c;
  localparam A_CNT_OVR_X = 12'h120;
  localparam A_CNT_OVR_Y = 12'h124;
  localparam A_CNT_NODATA = 12'h128;
  localparam A_CNT_EQA = 12'h12c;
  localparam A_CNT_CPR_FS = 12'h130;
  localparam A_CNT_SWAP = 12'h134;
  localparam A_MON_NVAR = 12'h140;
  localparam A_MON_SNR = 12'h144;
  localparam A_MON_CD = 12'h148;
  localparam A_MON_FOE = 12'h14c;
  localparam A_MON_TR = 12'h150;
  localparam A_MON_EQA = 12'h154;
  localparam A_IRQ_STATUS = 12'h180;
  localparam A_IRQ_ENABLE = 12'h184;

  localparam I_CMT_DONE = 0;
  localparam I_CMT_LATE = 1;
  localparam I_CMT_OVERDUE = 2;
  localparam I_ACQ_LOCKED = 3;
  localparam I_ACQ_RESTART = 4;
  localparam I_ACQ_TIMEOUT = 5;
  localparam I_FRAME_LOST = 6;
  localparam I_LOS = 7;
  localparam I_DIVERGE = 8;
  localparam I_SING = 9;
  localparam I_SLIP = 10;
  localparam I_SCAN_DONE = 11;
  localparam I_DP_RST_DONE = 12;
  localparam I_POL_SKEW = 13;
  localparam METRO = (VARIANT == 0);

  // campus dispersion step and scan fields read zero and ignore writes, CD_TARGET stays live
  localparam IRQ_MASK = METRO ? 32'h0000_3fff : 32'h0000_37ff;
  localparam CD_SCAN_MASK = METRO ? 32'hffff_ffff : 32'h0000_0000;

  // a plain RW register for the port tests, CD_TARGET in metro
  localparam A_SCRATCH = METRO ? A_CD_TARGET : A_FE_SKEW_INT;
  localparam SCRATCH_MASK = METRO ? 32'h0000_ffff : 32'h3f3f_3f3f;

  localparam S_IDLE = 0;
  localparam S_SETTLE = 1;
  localparam S_CD = 2;
  localparam S_TR = 3;
  localparam S_CMA = 4;
  localparam S_FOE = 5;
  localparam S_CPR = 6;
  localparam S_FS = 7;
  localparam S_RDE = 8;
  localparam S_TRACK = 9;

  // access types, numbered as in the model
  localparam T_RW = 0;
  localparam T_RO = 1;
  localparam T_W1C = 2;
  localparam T_CMT = 3;

  logic clk = 1'b0;
  always #5 clk = ~clk;
  logic rst_n = 1'b1;
  int   edge_n = 0;
  always @(posedge clk) edge_n <= edge_n + 1;

  // axi4-lite
  logic [11:0] awaddr = 0;
  logic [2:0] awprot = 0;
  logic awvalid = 0;
  wire awready;
  logic [31:0] wdata = 0;
  logic [3:0] wstrb = 0;
  logic wvalid = 0;
  wire wready;
  wire [1:0] bresp;
  wire bvalid;
  logic bready = 0;
  logic [11:0] araddr = 0;
  logic [2:0] arprot = 0;
  logic arvalid = 0;
  wire arready;
  wire [31:0] rdata;
  wire [1:0] rresp;
  wire rvalid;
  logic rready = 0;
  wire irq;
  wire dp_rst_n;

  // unit side
  wire [4*6-1:0] ctl_fe_skew_int;
  wire [4*5-1:0] ctl_fe_skew_frac;
  wire [3:0] ctl_fe_dc_shift;
  wire ctl_fe_gs_en;
  wire [3:0] ctl_fe_gs_shift;
  wire ctl_fe_ovr_clear;
  logic fe_nodata = 0;
  logic [63:0] fe_sts_ovr_count = 0;
  wire [15:0] ctl_cd_target;
  wire [15:0] ctl_cd_step_max;
  wire [15:0] ctl_cd_step_gap;
  wire [15:0] ctl_scan_start;
  wire [15:0] ctl_scan_stop;
  wire [15:0] ctl_scan_step;
  wire [15:0] ctl_scan_dwell;
  wire seq_cd_load;
  wire seq_scan_go;
  logic [15:0] cdg_sts_cd_current = 0;
  logic cdg_sts_busy = 0;
  logic cdg_sts_scan_busy = 0;
  logic cdg_sts_scan_done = 0;
  logic [15:0] cdg_sts_scan_best = 0;
  logic cdc_swap_ack = 0;
  wire [3:0] ctl_tr_kp;
  wire [3:0] ctl_tr_ki;
  wire seq_tr_en;
  logic tr_valid = 0;
  logic [31:0] tr_index = 0;
  logic tr_sts_lock = 0;
  logic [23:0] tr_sts_freq = 0;
  wire [1:0] seq_eqa_mode;
  wire seq_eqa_init;
  wire seq_eqa_track;
  wire [15:0] ctl_eqa_div_thresh;
  logic [15:0] eqa_sts_err_power = 0;
  logic eqa_sts_converged = 0;
  logic [15:0] eqa_sts_rollback_count = 0;
  logic [15:0] eqa_sts_sing_count = 0;
  logic eqa_evt_diverge = 0;
  logic eqa_evt_sing = 0;
  wire seq_foe_go;
  wire seq_foe_fine_en;
  wire [4:0] ctl_foe_log2n;
  wire [3:0] ctl_foe_fine_shift;
  logic [23:0] foe_sts_freq = 0;
  logic foe_sts_coarse_done = 0;
  wire seq_cpr_en;
  wire [2:0] ctl_cpr_slip_n;
  logic cpr_sts_lock = 0;
  logic [15:0] cpr_sts_slip_count = 0;
  logic cpr_evt_slip = 0;
  wire seq_fs_en;
  wire [3:0] ctl_fs_lock_n;
  wire [3:0] ctl_fs_unlock_n;
  logic fs_sts_lock = 0;
  logic fs_sts_frnum_ok = 0;
  logic [15:0] fs_sts_check_fail = 0;
  logic fs_evt_lost = 0;
  logic [11:0] fs_sts_pol_skew = 0;
  logic grid_valid = 0;
  logic [31:0] grid_start = 0;
  logic [15:0] grid_frame = 0;
  logic grid_swap = 0;
  logic grid_conj = 0;
  logic [1:0] grid_quad_x = 0;
  logic [1:0] grid_quad_y = 0;
  logic [15:0] dmap_sts_nvar_x = 0;
  logic [15:0] dmap_sts_nvar_y = 0;
  wire cmt_valid;
  wire cmt_now;
  wire [15:0] cmt_frame;
  wire cmt_mod;
  wire [5:0] cmt_ntaps;
  wire [3:0] cmt_mu;
  wire [3:0] cmt_mu_track;
  logic [3:0] ack = 0;

  sbr_ctl #(
      .P(P),
      .VARIANT(VARIANT),
      .NTAPS(NTAPS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_axil_awaddr(awaddr),
      .s_axil_awprot(awprot),
      .s_axil_awvalid(awvalid),
      .s_axil_awready(awready),
      .s_axil_wdata(wdata),
      .s_axil_wstrb(wstrb),
      .s_axil_wvalid(wvalid),
      .s_axil_wready(wready),
      .s_axil_bresp(bresp),
      .s_axil_bvalid(bvalid),
      .s_axil_bready(bready),
      .s_axil_araddr(araddr),
      .s_axil_arprot(arprot),
      .s_axil_arvalid(arvalid),
      .s_axil_arready(arready),
      .s_axil_rdata(rdata),
      .s_axil_rresp(rresp),
      .s_axil_rvalid(rvalid),
      .s_axil_rready(rready),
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
      .eq_cmt_ack(ack[0]),
      .eqa_cmt_ack(ack[1]),
      .cpr_cmt_ack(ack[2]),
      .dmap_cmt_ack(ack[3])
  );

  int errors = 0;

  task automatic fail(input string what);
    $display("MISMATCH at edge %0d: %s", edge_n, what);
    $fatal(1, "test failed");
  endtask

  task automatic expect_eq(input string what, input longint seen, input longint expected);
    if (seen != expected) begin
      fail($sformatf("%s: expected 0x%0h, seen 0x%0h", what, expected, seen));
    end
  endtask

  // ---------------------------------------------------------------------
  // transmitter, timing recovery and frame grid model

  longint tx_abs = 0;  // symbols sent since time zero
  longint next_abs = 0;  // absolute symbol of the next beat
  int rate_acc = 0;
  logic tr_run = 0;
  longint idx_base = 64'd1000;  // tr_index = abs + idx_base (mod 2^32)
  longint last_abs = 0;
  logic beat_seen = 0;

  localparam HIST = 64;
  logic hist_valid[HIST];
  longint hist_abs[HIST];
  int hist_ptr = 0;
  int unit_delay[4] = '{3, 9, 21, 37};

  function automatic logic [15:0] frame_of(input longint abs);
    frame_of = 16'(FRAME0 + (abs >> 12));
  endfunction

  function automatic int pos_of(input longint abs);
    pos_of = int'(abs & 4095);
  endfunction

  // symbols flow at P per cycle on average, so the clock count in the
  // design stays in step with the model
  always @(negedge clk) begin
    tx_abs   = tx_abs + P;
    rate_acc = rate_acc + P;
    if (rate_acc >= W) begin
      rate_acc = rate_acc - W;
      tr_valid = tr_run & dp_rst_n;
      tr_index = 32'(next_abs + idx_base);
      if (tr_valid) begin
        last_abs  = next_abs;
        beat_seen = 1;
      end
      next_abs = next_abs + W;
    end else begin
      tr_valid = 0;
    end
    if (!rst_n) begin
      for (int i = 0; i < HIST; i++) hist_valid[i] = 0;
    end
    hist_ptr = (hist_ptr + 1) % HIST;
    hist_valid[hist_ptr] = tr_valid;
    hist_abs[hist_ptr] = next_abs - W;
  end

  task automatic grid_on();
    longint a0;
    a0 = (last_abs >> 12) << 12;
    grid_start = 32'(a0 + idx_base);
    grid_frame = frame_of(a0);
    grid_valid = 1;
  endtask

  // current frame and position seen at the equalizer input
  function automatic logic [15:0] cur_frame();
    cur_frame = frame_of(last_abs);
  endfunction

  task automatic wait_mid_frame();
    while (!(pos_of(last_abs) >= 1024 && pos_of(last_abs) < 2048)) @(negedge clk);
  endtask

  // ---------------------------------------------------------------------
  // units that take the commit bus

  logic unit_pend[4];
  logic [15:0] unit_pframe[4];
  logic [15:0] unit_switch[4];
  int now_count;
  logic [23:0] last_now_values;
  int valid_count;
  logic [15:0] last_cmt_frame;
  logic [23:0] last_cmt_values;

  always @(negedge clk) begin
    int hp;
    longint la;
    for (int u = 0; u < 4; u++) begin
      ack[u] = 0;
      if (!dp_rst_n || !rst_n) begin
        unit_pend[u]   = 0;
        unit_pframe[u] = 0;
      end else begin
        if (cmt_now) unit_pend[u] = 0;
        if (cmt_valid) begin
          unit_pend[u]   = 1;
          unit_pframe[u] = cmt_frame;
        end else begin
          hp = (hist_ptr - unit_delay[u] + HIST) % HIST;
          if (unit_pend[u] && grid_valid && hist_valid[hp]) begin
            la = hist_abs[hp] + W - 1;
            if (16'(frame_of(la) - unit_pframe[u]) < 16'h8000) begin
              ack[u] = 1;
              unit_pend[u] = 0;
              unit_switch[u] = frame_of(la);
            end
          end
        end
      end
    end
    if (cmt_now) begin
      now_count++;
      last_now_values = {cmt_mu_track, cmt_mu, 2'd0, cmt_ntaps, 7'd0, cmt_mod};
    end
    if (cmt_valid) begin
      valid_count++;
      last_cmt_frame  = cmt_frame;
      last_cmt_values = {cmt_mu_track, cmt_mu, 2'd0, cmt_ntaps, 7'd0, cmt_mod};
    end
  end

  // ---------------------------------------------------------------------
  // unit status model driven by the sequencer outputs

  int   tr_delay = 40;
  int   cma_delay = 60;
  int   foe_delay = 30;
  int   cpr_delay = 25;
  int   rde_dwell = 0;
  int   fs_delay = 50;
  int   cd_busy_len = 20;
  int   scan_len = 100;
  logic hold_tr = 0;
  logic hold_cma = 0;
  logic hold_foe = 0;
  logic hold_cpr = 0;
  logic hold_fs = 0;
  int   tr_cnt = 0;
  int   cma_cnt = -1;
  int   foe_cnt = -1;
  int   cpr_cnt = 0;
  int   fs_cnt = 0;
  int   cd_cnt = 0;
  int   scan_cnt = -1;
  int   pulse_cd_load = 0;
  int   pulse_scan_go = 0;
  int   pulse_eqa_init = 0;
  int   pulse_foe_go = 0;

  int   busy_first_edge = -1;
  int   busy_last_edge = -1;
  int   cd_direct_cycles = 0;

  always @(negedge clk) begin
    if (seq_cd_load) begin
      pulse_cd_load++;
      cd_cnt = cd_busy_len;
    end
    if (cd_cnt > 0 && !cdg_sts_busy) busy_first_edge = edge_n;
    if (cd_cnt > 0) busy_last_edge = edge_n;
    cdg_sts_busy = cd_cnt > 0;
    if (cd_cnt > 0) cd_cnt--;
    if (seq_scan_go) begin
      pulse_scan_go++;
      scan_cnt = scan_len;
    end
    cdg_sts_scan_done = scan_cnt == 0;
    if (scan_cnt >= 0) scan_cnt--;
    tr_cnt = seq_tr_en ? tr_cnt + 1 : 0;
    tr_sts_lock = !hold_tr && tr_cnt > tr_delay;
    if (seq_eqa_init) begin
      pulse_eqa_init++;
      cma_cnt = 0;
    end else if (seq_eqa_mode == 0) begin
      cma_cnt = -1;
    end else if (cma_cnt >= 0) begin
      cma_cnt++;
    end
    eqa_sts_converged = !hold_cma && cma_cnt > cma_delay;
    if (seq_foe_go) begin
      pulse_foe_go++;
      foe_cnt = 0;
    end else if (!seq_tr_en) begin
      foe_cnt = -1;
    end else if (foe_cnt >= 0) begin
      foe_cnt++;
    end
    foe_sts_coarse_done = !hold_foe && foe_cnt > foe_delay;
    cpr_cnt = seq_cpr_en ? cpr_cnt + 1 : 0;
    cpr_sts_lock = !hold_cpr && cpr_cnt > cpr_delay;
    fs_cnt = seq_fs_en ? fs_cnt + 1 : 0;
    fs_sts_lock = !hold_fs && fs_cnt > fs_delay;
    fs_sts_frnum_ok = fs_sts_lock && fs_cnt > fs_delay + 5;
  end

  // loads made in CD see no step limit
  always @(negedge clk) begin
    if (rst_n && VARIANT == 0 && dut.u_seq.state_q == S_CD) begin
      cd_direct_cycles++;
      if (ctl_cd_step_max != 0) fail($sformatf("step limit %0d in state CD", ctl_cd_step_max));
    end
  end

  // ---------------------------------------------------------------------
  // axi4-lite master with random valid and ready timing

  int aw_edge;
  int w_edge;
  int ar_edge;
  int b_edge;
  int r_edge;
  int max_delay = 3;

  task automatic drive_aw(input [11:0] addr);
    logic hs;
    repeat ($urandom_range(
        0, max_delay
    )) begin
      awaddr = 12'($urandom);
      @(negedge clk);
    end
    awaddr  = addr;
    awvalid = 1;
    forever begin
      hs = awready;
      @(negedge clk);
      if (hs) break;
    end
    aw_edge = edge_n;
    awvalid = 0;
    awaddr  = 12'($urandom);
  endtask

  task automatic drive_w(input [31:0] data, input [3:0] strb);
    logic hs;
    repeat ($urandom_range(
        0, max_delay
    )) begin
      wdata = $urandom;
      @(negedge clk);
    end
    wdata  = data;
    wstrb  = strb;
    wvalid = 1;
    forever begin
      hs = wready;
      @(negedge clk);
      if (hs) break;
    end
    w_edge = edge_n;
    wvalid = 0;
    wdata  = $urandom;
  endtask

  task automatic take_b(output [1:0] resp);
    logic hs;
    forever begin
      bready = ($urandom_range(0, 2) != 0);
      hs = bvalid & bready;
      resp = bresp;
      @(negedge clk);
      if (hs) break;
    end
    b_edge = edge_n;
    bready = 0;
  endtask

  task automatic axi_write_strb(input [11:0] addr, input [31:0] data, input [3:0] strb,
                                output [1:0] resp);
    fork
      drive_aw(addr);
      drive_w(data, strb);
    join
    take_b(resp);
  endtask

  task automatic axi_write(input [11:0] addr, input [31:0] data, input [1:0] expected);
    logic [1:0] resp;
    axi_write_strb(addr, data, 4'hf, resp);
    if (resp != expected) begin
      fail($sformatf(
           "write 0x%03h data 0x%08h: response expected %0d, seen %0d", addr, data, expected, resp
           ));
    end
  endtask

  task automatic drive_ar(input [11:0] addr);
    logic hs;
    repeat ($urandom_range(
        0, max_delay
    )) begin
      araddr = 12'($urandom);
      @(negedge clk);
    end
    araddr  = addr;
    arvalid = 1;
    forever begin
      hs = arready;
      @(negedge clk);
      if (hs) break;
    end
    ar_edge = edge_n;
    arvalid = 0;
    araddr  = 12'($urandom);
  endtask

  task automatic take_r(output [31:0] data, output [1:0] resp);
    logic hs;
    forever begin
      rready = ($urandom_range(0, 2) != 0);
      hs = rvalid & rready;
      data = rdata;
      resp = rresp;
      @(negedge clk);
      if (hs) break;
    end
    r_edge = edge_n;
    rready = 0;
  endtask

  task automatic axi_read_resp(input [11:0] addr, output [31:0] data, output [1:0] resp);
    drive_ar(addr);
    take_r(data, resp);
  endtask

  task automatic axi_read(input [11:0] addr, output [31:0] data);
    logic [1:0] resp;
    axi_read_resp(addr, data, resp);
    if (resp != RESP_OKAY) fail($sformatf("read 0x%03h: SLVERR", addr));
  endtask

  task automatic expect_reg(input [11:0] addr, input [31:0] mask, input [31:0] expected);
    logic [31:0] data;
    axi_read(addr, data);
    if ((data & mask) != (expected & mask)) begin
      fail($sformatf(
           "read 0x%03h mask 0x%08h: expected 0x%08h, seen 0x%08h",
           addr,
           mask,
           expected & mask,
           data & mask
           ));
    end
  endtask

  task automatic idle(input int n);
    repeat (n) @(negedge clk);
  endtask

  // ---------------------------------------------------------------------
  // register table of the reference model

  typedef struct {
    logic [11:0] addr;
    int kind;
    logic [31:0] reset;
    logic [31:0] wmask;
  } reg_entry_t;

  reg_entry_t regs[$];

  function automatic logic [31:0] scratch(input logic [31:0] value);
    scratch = value & SCRATCH_MASK;
  endfunction

  // the scratch register as seen on the unit outputs
  function automatic logic [31:0] scratch_out();
    if (METRO) return {16'd0, ctl_cd_target};
    return {
      2'd0, ctl_fe_skew_int[23:18], 2'd0, ctl_fe_skew_int[17:12],
      2'd0, ctl_fe_skew_int[11:6], 2'd0, ctl_fe_skew_int[5:0]
    };
  endfunction

  import "DPI-C" function int ctl_dpi_registers(input int p, input int variant);
  import "DPI-C" function void ctl_dpi_register(input int i, output int offset, output int access, output int reset,
                                                output int write_mask);
  import "DPI-C" function int ctl_dpi_snr(input int nvar);

  task automatic build_table();
    int count;
    regs.delete();
    count = ctl_dpi_registers(P, VARIANT);
    for (int i = 0; i < count; i++) begin
      int offset;
      int access;
      int reset;
      int write_mask;
      reg_entry_t e;
      ctl_dpi_register(i, offset, access, reset, write_mask);
      e.addr  = 12'(offset);
      e.kind  = access;
      e.reset = reset;
      e.wmask = write_mask;
      regs.push_back(e);
    end
  endtask

  function automatic logic is_mapped(input [11:0] addr);
    is_mapped = 0;
    foreach (regs[i]) if (regs[i].addr == {addr[11:2], 2'b00}) is_mapped = 1;
  endfunction

  function automatic logic [31:0] lane_mask(input [3:0] strb);
    lane_mask = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  // ---------------------------------------------------------------------
  // reset and port timing

  task automatic check_reset_values();
    foreach (regs[i]) expect_reg(regs[i].addr, 32'hffff_ffff, regs[i].reset);
  endtask

  task automatic apply_reset(input int hold);
    rst_n   = 0;
    awvalid = 0;
    wvalid  = 0;
    arvalid = 0;
    bready  = 0;
    rready  = 0;
    repeat (hold) begin
      @(negedge clk);
      if (awready || wready || arready || bvalid || rvalid || dp_rst_n) begin
        fail("port or datapath active in reset");
      end
    end
  endtask

  // releases reset and checks the first accepting edge of each channel
  task automatic release_reset_and_probe(input int channel);
    int e0;
    logic [31:0] data;
    logic [1:0] resp;
    rst_n = 1;
    e0 = edge_n + 1;
    if (channel == 0) begin
      araddr  = A_ID;
      arvalid = 1;
    end else if (channel == 1) begin
      awaddr  = A_SCRATCH;
      awvalid = 1;
    end else begin
      wdata  = 32'h0000_1234;
      wstrb  = 4'hf;
      wvalid = 1;
    end
    @(negedge clk);
    expect_eq("edge 0 passed", edge_n, e0);
    if (!dp_rst_n) fail("dp_rst_n not high after edge 0");
    if (!cmt_now) fail("cmt_now not high in the first cycle of dp_rst_n");
    expect_eq("cmt_now mod", cmt_mod, 0);
    expect_eq("cmt_now ntaps", cmt_ntaps, NTAPS);
    expect_eq("cmt_now mu", cmt_mu, MU_ACQ_R);
    expect_eq("cmt_now mu_track", cmt_mu_track, MU_TRACK_R);
    if (channel == 0) begin
      if (!arready) fail("arready low after edge 0");
      @(negedge clk);
      expect_eq("first AR edge", edge_n, e0 + 1);
      arvalid = 0;
      take_r(data, resp);
      expect_eq("ID after reset", data, 32'h5342_0100);
    end else if (channel == 1) begin
      if (!awready) fail("awready low after edge 0");
      @(negedge clk);
      expect_eq("first AW edge", edge_n, e0 + 1);
      awvalid = 0;
      drive_w(32'h0000_1234, 4'hf);
      take_b(resp);
      expect_eq("first write response", resp, RESP_OKAY);
      expect_reg(A_SCRATCH, 32'hffff_ffff, 32'h1234);
      axi_write(A_SCRATCH, 0, RESP_OKAY);
    end else begin
      if (!wready) fail("wready low after edge 0");
      @(negedge clk);
      expect_eq("first W edge", edge_n, e0 + 1);
      wvalid = 0;
      drive_aw(A_SCRATCH);
      take_b(resp);
      expect_eq("first write response", resp, RESP_OKAY);
      expect_reg(A_SCRATCH, 32'hffff_ffff, 32'h1234);
      axi_write(A_SCRATCH, 0, RESP_OKAY);
    end
  endtask

  // ---------------------------------------------------------------------
  // register tests

  task automatic test_registers();
    logic [31:0] data;
    logic [31:0] expected;
    logic [31:0] prior;
    logic [31:0] value;
    logic [ 3:0] strb;
    logic [ 1:0] resp;
    logic [11:0] addr;

    $display("registers: reset values");
    check_reset_values();

    $display("registers: random writes with byte strobes");
    repeat (6) begin
      foreach (regs[i]) begin
        if (regs[i].kind != T_RW) continue;
        axi_read(regs[i].addr, prior);
        value = $urandom;
        if (regs[i].addr == A_CTRL) value[3:0] = 0;
        strb = 4'($urandom);
        axi_write_strb(regs[i].addr, value, strb, resp);
        expect_eq("RW response", resp, RESP_OKAY);
        expected = (prior & ~(lane_mask(strb) & regs[i].wmask)) |
            (value & lane_mask(strb) & regs[i].wmask);
        expect_reg(regs[i].addr, 32'hffff_ffff, expected);
      end
    end

    $display("registers: outputs follow the fields");
    axi_write(A_FE_SKEW_INT, 32'h2a15_0b31, RESP_OKAY);
    axi_write(A_FE_SKEW_FRAC, 32'h1305_1a0c, RESP_OKAY);
    axi_write(A_FE_CFG, 32'h0000_0c07, RESP_OKAY);
    axi_write(A_CD_TARGET, 32'h0000_f830, RESP_OKAY);
    axi_write(A_CD_STEP, 32'h0123_0045, RESP_OKAY);
    axi_write(A_SCAN_RANGE, 32'h0bb8_f448, RESP_OKAY);
    axi_write(A_SCAN_STEP, 32'h0400_0064, RESP_OKAY);
    axi_write(A_TR_CFG, 32'h0000_0b05, RESP_OKAY);
    axi_write(A_EQA_CFG, 32'h0010_7abc, RESP_OKAY);
    axi_write(A_FOE_CFG, 32'h0000_0911, RESP_OKAY);
    axi_write(A_CPR_FS_CFG, 32'h0000_5204, RESP_OKAY);
    expect_eq("skew int", ctl_fe_skew_int, {6'h2a, 6'h15, 6'h0b, 6'h31});
    expect_eq("skew frac", ctl_fe_skew_frac, {5'h13, 5'h05, 5'h1a, 5'h0c});
    expect_eq("dc shift", ctl_fe_dc_shift, 7);
    expect_eq("gs en", ctl_fe_gs_en, 0);
    expect_eq("gs shift", ctl_fe_gs_shift, 12);
    expect_eq("cd target", ctl_cd_target, 16'hf830);
    expect_eq("cd step", ctl_cd_step_max, 16'h0045 & CD_SCAN_MASK[15:0]);
    expect_eq("cd gap", ctl_cd_step_gap, 16'h0123 & CD_SCAN_MASK[15:0]);
    expect_eq("scan start", ctl_scan_start, 16'hf448 & CD_SCAN_MASK[15:0]);
    expect_eq("scan stop", ctl_scan_stop, 16'h0bb8 & CD_SCAN_MASK[15:0]);
    expect_eq("scan step", ctl_scan_step, 16'h0064 & CD_SCAN_MASK[15:0]);
    expect_eq("scan dwell", ctl_scan_dwell, 16'h0400 & CD_SCAN_MASK[15:0]);
    expect_eq("kp", ctl_tr_kp, 5);
    expect_eq("ki", ctl_tr_ki, 11);
    expect_eq("div thresh", ctl_eqa_div_thresh, 16'h7abc);
    expect_eq("log2n", ctl_foe_log2n, 17);
    expect_eq("fine shift", ctl_foe_fine_shift, 9);
    expect_eq("slip n", ctl_cpr_slip_n, 4);
    expect_eq("lock n", ctl_fs_lock_n, 2);
    expect_eq("unlock n", ctl_fs_unlock_n, 5);

    $display("registers: read-only writes");
    foreach (regs[i]) begin
      if (regs[i].kind != T_RO) continue;
      axi_read(regs[i].addr, prior);
      axi_write(regs[i].addr, $urandom, RESP_SLVERR);
      expect_reg(regs[i].addr, 32'hffff_ffff, prior);
    end

    $display("registers: unmapped addresses");
    repeat (200) begin
      addr = 12'($urandom);
      if (is_mapped(addr)) continue;
      axi_read_resp(addr, data, resp);
      expect_eq("unmapped read response", resp, RESP_SLVERR);
      expect_eq("unmapped read data", data, 0);
      axi_write(addr, $urandom, RESP_SLVERR);
    end
    check_reset_values_ro();
  endtask

  // the read-only part of the map must not have moved after the unmapped writes
  task automatic check_reset_values_ro();
    foreach (regs[i]) begin
      if (regs[i].kind == T_RO && regs[i].addr != A_ACTIVE && regs[i].addr != A_STATUS &&
          regs[i].addr != A_FRAME) begin
        expect_reg(regs[i].addr, 32'hffff_ffff, regs[i].reset);
      end
    end
  endtask

  // read and write meeting on one register
  task automatic test_meet();
    logic [31:0] old_value;
    logic [31:0] new_value;
    logic [31:0] data;
    logic [1:0] resp;
    int write_exec;
    int read_exec;
    int same = 0;
    $display("registers: read and write on one register");
    repeat (120) begin
      axi_read(A_SCRATCH, old_value);
      new_value = $urandom & SCRATCH_MASK;
      max_delay = 2;
      fork
        begin
          fork
            drive_aw(A_SCRATCH);
            drive_w(new_value, 4'hf);
          join
          take_b(resp);
        end
        begin
          drive_ar(A_SCRATCH);
          take_r(data, resp);
        end
      join
      max_delay  = 3;
      write_exec = (aw_edge > w_edge) ? aw_edge : w_edge;
      read_exec  = ar_edge;
      if (read_exec == write_exec) same++;
      if (read_exec <= write_exec) begin
        expect_eq("read in or ahead of the write cycle", data, old_value);
      end else begin
        expect_eq("read after the write", data, new_value);
      end
    end
    if (same == 0) fail("read and write never met in one cycle");
  endtask

  // ---------------------------------------------------------------------
  // interrupts

  task automatic test_irq();
    logic [31:0] data;
    $display("interrupts: set, enable and W1C");
    axi_write(A_IRQ_STATUS, 32'hffff_ffff, RESP_OKAY);
    expect_reg(A_IRQ_STATUS, 32'hffff_ffff, 0);
    axi_write(A_IRQ_ENABLE, 32'h0000_0200, RESP_OKAY);
    axi_write(A_CTRL, 32'h0000_0000, RESP_OKAY);
    @(negedge clk);
    eqa_evt_sing = 1;
    @(negedge clk);
    eqa_evt_sing = 0;
    idle(3);
    if (irq) fail("irq high with IRQ_EN clear");
    expect_reg(A_IRQ_STATUS, 32'hffff_ffff, 32'h0000_0200);
    axi_write(A_CTRL, 32'h0000_0100, RESP_OKAY);
    idle(2);
    if (!irq) fail("irq low with an enabled status bit");
    cpr_evt_slip = 1;
    @(negedge clk);
    cpr_evt_slip = 0;
    idle(2);
    expect_reg(A_IRQ_STATUS, 32'hffff_ffff, 32'h0000_0600);
    axi_write(A_IRQ_STATUS, 32'h0000_0200, RESP_OKAY);
    idle(2);
    if (irq) fail("irq high after clearing the enabled bit");
    expect_reg(A_IRQ_STATUS, 32'hffff_ffff, 32'h0000_0400);
    axi_write(A_IRQ_ENABLE, 32'h0000_0400, RESP_OKAY);
    idle(2);
    if (!irq) fail("irq low after enabling a set bit");
    axi_write_strb(A_IRQ_STATUS, 32'h0000_0400, 4'b1101, data[1:0]);
    expect_reg(A_IRQ_STATUS, 32'hffff_ffff, 32'h0000_0400);
    axi_write(A_IRQ_STATUS, 32'h0000_0400, RESP_OKAY);
    expect_reg(A_IRQ_STATUS, 32'hffff_ffff, 0);

    // an event in the clearing cycle wins
    $display("interrupts: event in the clearing cycle");
    eqa_evt_diverge = 1;
    @(negedge clk);
    eqa_evt_diverge = 0;
    idle(2);
    expect_reg(A_IRQ_STATUS, 32'hffff_ffff, 32'h0000_0100);
    awaddr  = A_IRQ_STATUS;
    awvalid = 1;
    wdata   = 32'h0000_0100;
    wstrb   = 4'hf;
    wvalid  = 1;
    if (!awready || !wready) fail("write channel not ready");
    @(negedge clk);
    awvalid = 0;
    wvalid = 0;
    eqa_evt_diverge = 1;
    @(negedge clk);
    eqa_evt_diverge = 0;
    take_b(data[1:0]);
    expect_reg(A_IRQ_STATUS, 32'hffff_ffff, 32'h0000_0100);
    axi_write(A_IRQ_STATUS, 32'hffff_ffff, RESP_OKAY);
    axi_write(A_IRQ_ENABLE, 0, RESP_OKAY);
    axi_write(A_CTRL, 0, RESP_OKAY);
  endtask

  // polarization skew from frame sync
  task automatic skew_to(input logic [11:0] value);
    @(negedge clk);
    fs_sts_pol_skew = value;
  endtask

  task automatic test_pol_skew();
    logic [11:0] values[$] = '{12'h001, 12'hfff, 12'h7ff, 12'h800, 12'h123, 12'hedc};
    logic [11:0] value;
    int bit_cycle;
    $display("interrupts: polarization skew");
    axi_write(A_IRQ_STATUS, 32'hffff_ffff, RESP_OKAY);
    axi_write(A_IRQ_ENABLE, 32'(1 << I_POL_SKEW), RESP_OKAY);
    axi_write(A_CTRL, 32'h0000_0100, RESP_OKAY);
    expect_reg(A_FS_STATUS, 32'hffff_ffff, 0);

    // status bit two cycles after the first non-zero cycle, irq one cycle later
    skew_to(12'h005);
    bit_cycle = 0;
    while (!dut.u_regs.irq_status_q[I_POL_SKEW]) begin
      if (irq) fail("irq ahead of the POL_SKEW status bit");
      @(negedge clk);
      bit_cycle++;
      if (bit_cycle > 10) fail("POL_SKEW not set");
    end
    expect_eq("cycles from skew to POL_SKEW", bit_cycle, 2);
    if (irq) fail("irq in the cycle the POL_SKEW bit is set");
    @(negedge clk);
    if (!irq) fail("irq low with POL_SKEW set and enabled");
    expect_reg(A_FS_STATUS, 32'hffff_ffff, 32'h0000_0005);
    expect_reg(A_IRQ_STATUS, 32'hffff_ffff, 32'(1 << I_POL_SKEW));

    // a held or changed non-zero skew does not set it again
    axi_write(A_IRQ_STATUS, 32'(1 << I_POL_SKEW), RESP_OKAY);
    idle(2);
    if (irq) fail("irq high after clearing POL_SKEW");
    skew_to(12'hffb);
    idle(5);
    expect_reg(A_FS_STATUS, 32'hffff_ffff, 32'h0000_0ffb);
    expect_reg(A_IRQ_STATUS, 32'hffff_ffff, 0);

    // zero for one cycle, then non-zero again
    skew_to(12'h000);
    skew_to(12'h0c0);
    idle(3);
    expect_reg(A_IRQ_STATUS, 32'hffff_ffff, 32'(1 << I_POL_SKEW));
    axi_write(A_IRQ_STATUS, 32'(1 << I_POL_SKEW), RESP_OKAY);

    // readback of the sign and range, and no event while it goes to zero
    foreach (values[k]) begin
      value = values[k];
      skew_to(12'h000);
      idle(3);
      expect_reg(A_FS_STATUS, 32'hffff_ffff, 0);
      expect_reg(A_IRQ_STATUS, 32'hffff_ffff, 0);
      skew_to(value);
      idle(3);
      expect_reg(A_FS_STATUS, 32'hffff_ffff, {20'd0, value});
      if ($signed(value) != $signed(fs_sts_pol_skew)) fail("skew model");
      expect_reg(A_IRQ_STATUS, 32'hffff_ffff, 32'(1 << I_POL_SKEW));
      if (!irq) fail("irq low after a skew");
      axi_write(A_IRQ_STATUS, 32'(1 << I_POL_SKEW), RESP_OKAY);
    end
    repeat (40) begin
      value = 12'($urandom);
      skew_to(value);
      idle($urandom_range(0, 3));
      expect_reg(A_FS_STATUS, 32'hffff_ffff, {20'd0, value});
    end

    // disabled: status still set, irq stays low
    skew_to(12'h000);
    axi_write(A_IRQ_STATUS, 32'hffff_ffff, RESP_OKAY);
    axi_write(A_IRQ_ENABLE, 32'(IRQ_MASK & ~(1 << I_POL_SKEW)), RESP_OKAY);
    skew_to(12'h010);
    idle(4);
    if (irq) fail("irq high with POL_SKEW disabled");
    expect_reg(A_IRQ_STATUS, 32'hffff_ffff, 32'(1 << I_POL_SKEW));

    // an event in the clearing cycle wins
    skew_to(12'h000);
    idle(2);
    axi_write(A_IRQ_STATUS, 32'hffff_ffff, RESP_OKAY);
    skew_to(12'h020);
    awaddr  = A_IRQ_STATUS;
    awvalid = 1;
    wdata   = 32'(1 << I_POL_SKEW);
    wstrb   = 4'hf;
    wvalid  = 1;
    if (!awready || !wready) fail("write channel not ready");
    @(negedge clk);
    awvalid = 0;
    wvalid  = 0;
    take_b(value[1:0]);
    expect_reg(A_IRQ_STATUS, 32'hffff_ffff, 32'(1 << I_POL_SKEW));

    skew_to(12'h000);
    idle(2);
    axi_write(A_IRQ_STATUS, 32'hffff_ffff, RESP_OKAY);
    axi_write(A_IRQ_ENABLE, 0, RESP_OKAY);
    axi_write(A_CTRL, 0, RESP_OKAY);
    expect_reg(A_IRQ_STATUS, 32'hffff_ffff, 0);
  endtask

  // ambiguity state, zero while no grid is published
  task automatic test_ambiguity();
    logic [5:0] state;
    $display("status: ambiguity state");
    fs_sts_pol_skew = 0;
    grid_swap = 1;
    grid_conj = 1;
    grid_quad_x = 3;
    grid_quad_y = 3;
    idle(1);
    expect_reg(A_FS_STATUS, 32'hffff_ffff, 0);
    grid_valid = 1;
    for (int k = 0; k < 64; k++) begin
      state = 6'(k ^ 6'h2a);
      {grid_quad_y, grid_quad_x, grid_conj, grid_swap} = state;
      idle(1);
      expect_reg(A_FS_STATUS, 32'hffff_ffff, {
                 8'd0, state[5:4], state[3:2], 2'd0, state[1], state[0], 16'd0});
    end
    fs_sts_pol_skew = 12'h9a5;
    idle(1);
    expect_reg(A_FS_STATUS, 32'hffff_ffff, {8'd0, state[5:4], state[3:2], 2'd0, state[1:0], 16'h09a5});
    grid_valid = 0;
    idle(1);
    expect_reg(A_FS_STATUS, 32'hffff_ffff, 32'h0000_09a5);
    fs_sts_pol_skew = 0;
    grid_swap = 0;
    grid_conj = 0;
    grid_quad_x = 0;
    grid_quad_y = 0;
    idle(3);
    axi_write(A_IRQ_STATUS, 32'hffff_ffff, RESP_OKAY);
  endtask

  // dispersion and scan status, zero in campus whatever the inputs
  task automatic test_cd_status();
    $display("status: dispersion and scan fields");
    axi_write(A_IRQ_STATUS, 32'hffff_ffff, RESP_OKAY);
    cdg_sts_scan_busy = 1;
    cd_cnt = 40;
    idle(3);
    expect_reg(A_STATUS, 32'h0001_8000, METRO ? 32'h0001_8000 : 0);
    cdg_sts_scan_busy = 0;
    while (cdg_sts_busy) @(negedge clk);
    scan_cnt = 2;
    idle(6);
    expect_reg(A_STATUS, 32'h0003_8000, 0);
    expect_reg(A_IRQ_STATUS, 32'hffff_ffff, METRO ? 32'(1 << I_SCAN_DONE) : 0);
    axi_write(A_IRQ_STATUS, 32'hffff_ffff, RESP_OKAY);
  endtask

  // ---------------------------------------------------------------------
  // counters and monitors

  function automatic logic [15:0] snr_model(input logic [15:0] n);
    return 16'(ctl_dpi_snr(int'(n)));
  endfunction

  task automatic test_counters();
    logic [31:0] data;
    real exact;
    $display("counters and monitors");
    fe_sts_ovr_count = {16'h0004, 16'h0003, 16'h0002, 16'h0001};
    eqa_sts_rollback_count = 16'h0011;
    eqa_sts_sing_count = 16'h0022;
    cpr_sts_slip_count = 16'h0033;
    fs_sts_check_fail = 16'h0044;
    expect_reg(A_CNT_OVR_X, 32'hffff_ffff, 32'h0002_0001);
    expect_reg(A_CNT_OVR_Y, 32'hffff_ffff, 32'h0004_0003);
    expect_reg(A_CNT_EQA, 32'hffff_ffff, 32'h0022_0011);
    expect_reg(A_CNT_CPR_FS, 32'hffff_ffff, 32'h0044_0033);
    fe_nodata = 1;
    idle(37);
    fe_nodata = 0;
    expect_reg(A_CNT_NODATA, 32'hffff_ffff, 37);
    repeat (5) begin
      cdc_swap_ack = 1;
      @(negedge clk);
      cdc_swap_ack = 0;
      idle(2);
    end
    expect_reg(A_CNT_SWAP, 32'hffff_ffff, METRO ? 5 : 0);
    fork
      axi_write(A_CTRL, 32'h0000_0008, RESP_OKAY);
      begin
        while (!ctl_fe_ovr_clear) @(negedge clk);
        @(negedge clk);
        if (ctl_fe_ovr_clear) fail("ovr clear longer than one cycle");
      end
    join
    expect_reg(A_CNT_NODATA, 32'hffff_ffff, 0);
    expect_reg(A_CNT_SWAP, 32'hffff_ffff, 0);
    fe_sts_ovr_count = 0;
    eqa_sts_rollback_count = 0;
    eqa_sts_sing_count = 0;
    cpr_sts_slip_count = 0;
    fs_sts_check_fail = 0;

    cdg_sts_cd_current = 16'hfc18;
    cdg_sts_scan_best = 16'h0190;
    foe_sts_freq = 24'h80_1234;
    tr_sts_freq = 24'h01_2345;
    eqa_sts_err_power = 16'h0abc;
    idle(2);
    expect_reg(A_MON_CD, 32'hffff_ffff, 32'h0190_fc18 & CD_SCAN_MASK);
    expect_reg(A_MON_FOE, 32'hffff_ffff, 32'hff80_1234);
    expect_reg(A_MON_TR, 32'hffff_ffff, 32'h0001_2345);
    expect_reg(A_MON_EQA, 32'hffff_ffff, 32'h0000_0abc);
    cdg_sts_cd_current = 0;
    cdg_sts_scan_best = 0;
    foe_sts_freq = 0;
    tr_sts_freq = 0;
    eqa_sts_err_power = 0;

    for (int t = 0; t < 300; t++) begin
      if (t < 16) dmap_sts_nvar_x = 16'(1 << t);
      else dmap_sts_nvar_x = 16'($urandom);
      if (t % 7 == 0) dmap_sts_nvar_x = 0;
      dmap_sts_nvar_y = 16'($urandom >> $urandom_range(0, 15));
      idle(5);
      expect_reg(A_MON_NVAR, 32'hffff_ffff, {dmap_sts_nvar_y, dmap_sts_nvar_x});
      expect_reg(A_MON_SNR, 32'hffff_ffff, {snr_model(dmap_sts_nvar_y), snr_model(dmap_sts_nvar_x)
                 });
      if (dmap_sts_nvar_x != 0) begin
        exact = 16.0 * 10.0 * $log10(32768.0 / real'(dmap_sts_nvar_x));
        if (exact - real'($signed(
                snr_model(dmap_sts_nvar_x)
            )) > 8.0 || real'($signed(
                snr_model(dmap_sts_nvar_x)
            )) - exact > 8.0) begin
          fail($sformatf("SNR model off by more than 0.5 dB for %0d", dmap_sts_nvar_x));
        end
      end
    end
    dmap_sts_nvar_x = 0;
    dmap_sts_nvar_y = 0;
  endtask

  // ---------------------------------------------------------------------
  // commits

  logic [31:0] shadow_value;
  logic [31:0] active_value;

  task automatic set_shadow(input logic mod, input int ntaps, input int mu, input int mu_track = -1);
    int track;
    track = (mu_track < 0) ? (5 * mu + 3) % 16 : mu_track;
    shadow_value = {8'd0, 4'(track), 4'(mu), 2'd0, 6'(ntaps), 7'd0, mod};
    axi_write(A_SHADOW, shadow_value, RESP_OKAY);
  endtask

  int count_before;
  logic [31:0] commit_value;

  task automatic commit(input logic imm, input logic [15:0] frame, input logic [1:0] resp);
    count_before = valid_count;
    if (resp == RESP_OKAY) commit_value = shadow_value;
    axi_write(A_COMMIT, {15'd0, imm, frame}, resp);
  endtask

  task automatic wait_cmt_valid(input int limit, output logic [15:0] frame);
    int n = 0;
    while (valid_count == count_before) begin
      @(negedge clk);
      n++;
      if (n > limit) begin
        fail($sformatf(
             "no cmt_valid: pending %0d sent %0d known %0d grid %0d",
             dut.cs_pending,
             dut.cs_sent,
             dut.frm_known,
             grid_valid
             ));
      end
    end
    if (valid_count != count_before + 1) fail("more than one cmt_valid");
    count_before = valid_count;
    frame = last_cmt_frame;
    expect_eq("cmt values", last_cmt_values, commit_value[23:0]);
  endtask

  task automatic wait_complete(input logic [15:0] frame);
    int n = 0;
    logic [31:0] data;
    forever begin
      axi_read(A_CMT_STATUS, data);
      if (!data[16]) break;
      idle(50);
      n++;
      if (n > 2000) fail("commit never completed");
    end
    for (int u = 0; u < 4; u++) expect_eq("unit switch frame", unit_switch[u], frame);
    expect_reg(A_CMT_APPLIED, 32'hffff_ffff, {14'd0, 1'b0, 1'b1, frame});
    expect_reg(A_ACTIVE, 32'hffff_ffff, commit_value);
    active_value = commit_value;
  endtask

  // commit on time, late cases, second commit refused
  task automatic test_commit_basic();
    logic [15:0] cur;
    logic [15:0] f;
    logic [15:0] seen;
    logic [31:0] data;
    int offsets[$] = '{5, 2, 1, 0, -1, -100, 32768, 40000, 3};
    $display("commit: grid up");
    tr_run = 1;
    idle(100);
    grid_on();
    idle(20);
    expect_reg(A_FRAME, 32'h0003_ffff, {14'd0, 2'b01, cur_frame()});
    axi_write(A_IRQ_STATUS, 32'hffff_ffff, RESP_OKAY);

    foreach (offsets[k]) begin
      set_shadow(k % 2, 7 + k, 3 + k);
      wait_mid_frame();
      cur = cur_frame();
      f   = 16'(cur + offsets[k]);
      $display("commit: frame offset %0d", offsets[k]);
      commit(1'b0, f, RESP_OKAY);
      wait_cmt_valid(20, seen);
      if (16'(f - cur) >= 16'h8000 || 16'(f - cur) < LEAD) begin
        expect_eq("late frame", seen, 16'(cur + LEAD));
        expect_reg(A_CMT_STATUS, 32'h0007_ffff, {13'd0, 3'b111, seen});
        expect_reg(A_IRQ_STATUS, 32'h0000_0002, 32'h0000_0002);
      end else begin
        expect_eq("on-time frame", seen, f);
        expect_reg(A_CMT_STATUS, 32'h0007_ffff, {13'd0, 3'b011, f});
        expect_reg(A_IRQ_STATUS, 32'h0000_0002, 0);
      end
      commit(1'b0, 16'(f + 1), RESP_SLVERR);
      commit(1'b1, 16'(f + 1), RESP_SLVERR);
      expect_reg(A_COMMIT, 32'hffff_ffff, {15'd0, 1'b0, f});
      set_shadow(1, 3, 1);
      set_shadow(k % 2, 7 + k, 3 + k);
      wait_complete(seen);
      expect_reg(A_IRQ_STATUS, 32'h0000_0001, 32'h0000_0001);
      axi_write(A_IRQ_STATUS, 32'hffff_ffff, RESP_OKAY);
    end
  endtask

  // a commit whose frame passes during a grid outage
  task automatic test_commit_overdue();
    logic [15:0] cur;
    logic [15:0] f;
    logic [15:0] seen;
    logic [31:0] data;
    $display("commit: overdue during an outage");
    set_shadow(1, 9, 5);
    wait_mid_frame();
    cur = cur_frame();
    f   = 16'(cur + 4);
    commit(1'b0, f, RESP_OKAY);
    wait_cmt_valid(20, seen);
    expect_eq("sent frame", seen, f);
    idle(10);
    grid_valid = 0;
    idle(40);
    expect_reg(A_CMT_STATUS, 32'h000f_0000, 32'h0001_0000);
    while (16'(cur_frame() - f) != 0) @(negedge clk);
    // the count is nominal, allow a beat of slack either side
    idle(4);
    expect_reg(A_CMT_STATUS, 32'h0008_0000, 32'h0008_0000);
    expect_reg(A_IRQ_STATUS, 32'h0000_0004, 32'h0000_0004);
    idle(3 * 4096 / P);
    wait_mid_frame();
    axi_read(A_FRAME, data);
    expect_eq("frame counted in the outage", data[17:16], 2'b11);
    if (16'(data[15:0] - cur_frame()) > 1 && 16'(cur_frame() - data[15:0]) > 1) begin
      fail($sformatf("counted frame %0h, model %0h", data[15:0], cur_frame()));
    end
    grid_on();
    wait_cmt_valid(40, seen);
    expect_eq("overdue sent late", seen, 16'(cur_frame() + LEAD));
    expect_reg(A_CMT_STATUS, 32'h000f_0000, 32'h000f_0000);
    wait_complete(seen);
    expect_reg(A_IRQ_STATUS, 32'h0000_0003, 32'h0000_0003);
    axi_write(A_IRQ_STATUS, 32'hffff_ffff, RESP_OKAY);
  endtask

  // outage without passing the frame: resent on time
  task automatic test_commit_outage_short();
    logic [15:0] cur;
    logic [15:0] f;
    logic [15:0] seen;
    $display("commit: short outage, resent on time");
    set_shadow(0, 13, 7);
    wait_mid_frame();
    cur = cur_frame();
    f   = 16'(cur + 8);
    commit(1'b0, f, RESP_OKAY);
    wait_cmt_valid(20, seen);
    grid_valid = 0;
    idle(2 * 4096 / P);
    wait_mid_frame();
    grid_on();
    wait_cmt_valid(40, seen);
    expect_eq("resent frame", seen, f);
    expect_reg(A_CMT_STATUS, 32'h000f_0000, 32'h0003_0000);
    wait_complete(f);
  endtask

  // pending commit across a soft reset, and commits during the reset
  task automatic test_commit_soft_reset();
    logic [15:0] cur;
    logic [15:0] f;
    logic [15:0] seen;
    logic [31:0] data;
    logic [1:0] resp;
    int nows;
    $display("commit: resend after a soft reset");
    set_shadow(1, 5, 2);
    wait_mid_frame();
    cur = cur_frame();
    f   = 16'(cur + 12);
    commit(1'b0, f, RESP_OKAY);
    wait_cmt_valid(20, seen);
    fork
      axi_write(A_CTRL, 32'h0000_0001, RESP_OKAY);
      begin
        while (dp_rst_n) @(negedge clk);
        grid_valid = 0;
        nows = now_count;
        while (!dp_rst_n) @(negedge clk);
        if (!cmt_now) fail("no cmt_now in the first cycle after the soft reset");
        expect_eq("cmt_now values", {cmt_mu_track, cmt_mu, 2'd0, cmt_ntaps, 7'd0, cmt_mod},
                  active_value[23:0]);
        expect_eq("cmt_now only at the end of the reset", now_count, nows);
        // access completing in the first cycle after the reset
        araddr  = A_CMT_STATUS;
        arvalid = 1;
        if (!arready) fail("arready low in the first cycle after the soft reset");
        @(negedge clk);
        arvalid = 0;
        take_r(data, resp);
        expect_eq("pending survives the soft reset", data[17:16], 2'b01);
      end
    join
    expect_reg(A_IRQ_STATUS, 32'h0000_1000, 32'h0000_1000);
    idle(200);
    wait_mid_frame();
    grid_on();
    wait_cmt_valid(40, seen);
    if (16'(f - cur_frame()) >= LEAD && 16'(f - cur_frame()) < 16'h8000) begin
      expect_eq("resent after soft reset", seen, f);
    end else begin
      expect_eq("resent late after soft reset", seen, 16'(cur_frame() + LEAD));
    end
    wait_complete(seen);
    axi_write(A_IRQ_STATUS, 32'hffff_ffff, RESP_OKAY);

    $display("commit: written during a soft reset");
    max_delay = 0;
    fork
      axi_write(A_CTRL, 32'h0000_0001, RESP_OKAY);
      begin
        while (dp_rst_n) @(negedge clk);
        grid_valid = 0;
      end
    join
    set_shadow(0, 11, 9);
    nows = now_count;
    commit(1'b1, 16'h0000, RESP_OKAY);
    if (dp_rst_n) fail("soft reset ended ahead of the immediate commit");
    while (!dp_rst_n) @(negedge clk);
    max_delay = 3;
    expect_eq("no cmt_now in reset", now_count, nows);
    if (!cmt_now) fail("no cmt_now at the end of the soft reset");
    expect_eq("immediate values at reset end", {cmt_mu, 2'd0, cmt_ntaps, 7'd0, cmt_mod},
              commit_value[19:0]);
    active_value = commit_value;
    expect_reg(A_ACTIVE, 32'hffff_ffff, commit_value);
    expect_reg(A_CMT_APPLIED, 32'h0003_0000, 32'h0003_0000);
  endtask

  // immediate commits
  task automatic test_commit_immediate();
    logic [15:0] cur;
    logic [15:0] seen;
    logic [31:0] data;
    int nows;
    int valids;
    $display("commit: immediate");
    wait_mid_frame();
    grid_on();
    idle(20);
    set_shadow(1, 15, 4);
    commit(1'b1, 16'h1234, RESP_SLVERR);
    // a pending commit that the immediate one replaces
    wait_mid_frame();
    cur = cur_frame();
    commit(1'b0, 16'(cur + 100), RESP_OKAY);
    wait_cmt_valid(20, seen);
    grid_valid = 0;
    idle(10);
    axi_write(A_CTRL, 32'h0000_0002, RESP_OKAY);
    idle(10);
    set_shadow(1, 3, 12);
    nows = now_count;
    commit(1'b1, 16'h0042, RESP_OKAY);
    idle(2);
    expect_eq("one cmt_now", now_count, nows + 1);
    expect_eq("immediate values", last_now_values, commit_value[23:0]);
    expect_reg(A_CMT_STATUS, 32'h00ff_0000, 0);
    expect_reg(A_CMT_APPLIED, 32'h0003_0000, 32'h0003_0000);
    expect_reg(A_ACTIVE, 32'hffff_ffff, commit_value);
    active_value = commit_value;
    expect_reg(A_SEQ_INFO, 32'h0000_0f0f, 32'h0000_0102);
    expect_reg(A_IRQ_STATUS, 32'h0000_0011, 32'h0000_0011);
    axi_write(A_CTRL, 32'h0000_0004, RESP_OKAY);
    expect_reg(A_STATUS, 32'h0000_000f, S_IDLE);
    idle(50);
    valids = valid_count;
    wait_mid_frame();
    grid_on();
    idle(100);
    expect_eq("dropped commit not sent", valid_count, valids);
    expect_reg(A_CMT_STATUS, 32'h0003_0000, 0);
    axi_write(A_IRQ_STATUS, 32'hffff_ffff, RESP_OKAY);
  endtask

  // a second request waits behind a response that is not taken
  task automatic test_pipelined();
    logic [ 1:0] resp;
    logic [31:0] data;
    logic [31:0] prev;
    $display("axi: requests queued behind a waiting response");
    prev = scratch_out();
    fork
      drive_aw(12'hffc);
      drive_w(32'h0000_0001, 4'hf);
    join
    fork
      drive_aw(A_SCRATCH);
      drive_w(32'h0000_0bad, 4'hf);
    join
    idle(3);
    if (awready || wready) fail("third write accepted while one waits");
    if (!bvalid || bresp != RESP_SLVERR) fail("first write response lost");
    expect_eq("queued write not executed", scratch_out(), prev);
    take_b(resp);
    expect_eq("first response", resp, RESP_SLVERR);
    take_b(resp);
    expect_eq("second response", resp, RESP_OKAY);
    expect_eq("queued write executed", scratch_out(), scratch(32'h0000_0bad));
    drive_ar(12'hffc);
    drive_ar(A_SCRATCH);
    idle(3);
    if (arready) fail("third read accepted while one waits");
    take_r(data, resp);
    expect_eq("first read response", resp, RESP_SLVERR);
    expect_eq("first read data", data, 0);
    take_r(data, resp);
    expect_eq("second read response", resp, RESP_OKAY);
    expect_eq("second read data", data, scratch(32'h0000_0bad));
  endtask

  // an outage longer than half the frame-number space
  task automatic test_commit_long_outage();
    logic [15:0] cur;
    logic [15:0] f;
    logic [15:0] seen;
    $display("commit: outage of 40000 frames");
    set_shadow(1, 7, 6);
    wait_mid_frame();
    cur = cur_frame();
    f   = 16'(cur + 10);
    commit(1'b0, f, RESP_OKAY);
    wait_cmt_valid(20, seen);
    expect_eq("sent on time", seen, f);
    grid_valid = 0;
    idle(40000 * 4096 / P);
    wait_mid_frame();
    if (16'(f - cur_frame()) >= 16'h8000) fail("outage too short to wrap the comparison");
    expect_reg(A_CMT_STATUS, 32'h000f_0000, 32'h0009_0000);
    grid_on();
    wait_cmt_valid(40, seen);
    expect_eq("overdue after a long outage", seen, 16'(cur_frame() + LEAD));
    wait_complete(seen);
    axi_write(A_IRQ_STATUS, 32'hffff_ffff, RESP_OKAY);
  endtask

  // random commits with random outages and soft resets
  task automatic test_commit_random();
    logic [15:0] cur;
    logic [15:0] f;
    logic [15:0] seen;
    logic [15:0] eff;
    int offset;
    int action;
    int frames;
    $display("commit: %0d random commits", RANDOM_COMMITS);
    wait_mid_frame();
    grid_on();
    idle(20);
    repeat (RANDOM_COMMITS) begin
      set_shadow(1'($urandom), $urandom_range(1, NTAPS), $urandom_range(0, 15));
      offset = $urandom_range(0, 15) - 3;
      action = $urandom_range(0, 3);
      wait_mid_frame();
      cur = cur_frame();
      f   = 16'(cur + offset);
      commit(1'b0, f, RESP_OKAY);
      wait_cmt_valid(20, seen);
      eff = (16'(f - cur) >= 16'h8000 || 16'(f - cur) < LEAD) ? 16'(cur + LEAD) : f;
      expect_eq("random commit frame", seen, eff);
      if (action == 1) begin
        frames = $urandom_range(0, 8);
        idle($urandom_range(0, 4096 / P));
        grid_valid = 0;
        idle(frames * 4096 / P + $urandom_range(0, 4096 / P));
        wait_mid_frame();
        cur = cur_frame();
        grid_on();
        wait_cmt_valid(40, seen);
        if (16'(cur - eff) < 16'h8000 || 16'(eff - cur) < LEAD) eff = 16'(cur + LEAD);
        expect_eq("random resend frame", seen, eff);
      end else if (action == 2) begin
        idle($urandom_range(0, 4096 / P));
        fork
          axi_write(A_CTRL, 32'h0000_0001, RESP_OKAY);
          begin
            while (dp_rst_n) @(negedge clk);
            grid_valid = 0;
          end
        join
        idle($urandom_range(0, 2000));
        wait_mid_frame();
        cur = cur_frame();
        grid_on();
        wait_cmt_valid(40, seen);
        if (16'(cur - eff) < 16'h8000 || 16'(eff - cur) < LEAD) eff = 16'(cur + LEAD);
        expect_eq("random resend after soft reset", seen, eff);
      end
      wait_complete(eff);
    end
    axi_write(A_IRQ_STATUS, 32'hffff_ffff, RESP_OKAY);
  endtask

  // ---------------------------------------------------------------------
  // sequencer

  task automatic set_times(input int settle, input int cd, input int scan, input int tr,
                           input int cma, input int foe, input int cpr, input int fs,
                           input int rde);
    axi_write(A_SEQ_TO0, {16'(cd), 16'(settle)}, RESP_OKAY);
    axi_write(A_SEQ_TO1, {16'(tr), 16'(scan)}, RESP_OKAY);
    axi_write(A_SEQ_TO2, {16'(foe), 16'(cma)}, RESP_OKAY);
    axi_write(A_SEQ_TO3, {16'(fs), 16'(cpr)}, RESP_OKAY);
    axi_write(A_SEQ_TO4, {16'd4, 16'(rde)}, RESP_OKAY);
    rde_dwell = rde;
  endtask

  function automatic int rank_mode(input int rank);
    if (rank == S_RDE) return 2;
    if (rank >= S_FS) return 3;
    if (rank >= S_CMA) return 1;
    return 0;
  endfunction

  task automatic check_levels(input int rank);
    if (seq_tr_en != (rank >= S_TR)) fail($sformatf("seq_tr_en at rank %0d", rank));
    if (seq_cpr_en != (rank >= S_CPR)) fail($sformatf("seq_cpr_en at rank %0d", rank));
    if (seq_foe_fine_en != (rank >= S_CPR)) fail($sformatf("fine_en at rank %0d", rank));
    if (seq_fs_en != (rank >= S_FS)) fail($sformatf("seq_fs_en at rank %0d", rank));
    if (seq_eqa_mode != rank_mode(rank)) fail($sformatf("eqa mode at rank %0d", rank));
    if (seq_eqa_track && rank != S_TRACK) fail($sformatf("tracking step at rank %0d", rank));
  endtask

  // restart log: every restart gap, with the outputs checked in each of its cycles
  typedef struct {
    int   state;
    int   start;
    int   length;
    logic dp_low;
  } restart_t;

  restart_t restarts[$];
  restart_t gap_now;
  int gap_len = 0;

  always @(negedge clk) begin
    if (!rst_n) begin
      gap_len = 0;
    end else begin
      if (dut.u_seq.gap_q == 4 && gap_len != 0) begin
        restarts.push_back(gap_now);
        gap_len = 0;
      end
      if (dut.u_seq.gap_q != 0) begin
        if (gap_len == 0) begin
          gap_now.state  = int'(dut.u_seq.state_q);
          gap_now.start  = edge_n;
          gap_now.dp_low = 0;
        end
        gap_len++;
        gap_now.length = gap_len;
        if (!dp_rst_n) gap_now.dp_low = 1;
        check_levels(int'(dut.u_seq.state_q) - 1);
      end else if (gap_len != 0) begin
        restarts.push_back(gap_now);
        gap_len = 0;
      end
    end
  end

  task automatic wait_state(input int state, input int limit);
    logic [31:0] data;
    int n = 0;
    forever begin
      axi_read(A_STATUS, data);
      if (data[3:0] == state) break;
      n++;
      if (n > limit) fail($sformatf("state %0d not reached, at %0d", state, data[3:0]));
    end
  endtask

  // walks acquisition from a start write, checking the order and levels
  task automatic run_acquisition(input logic qam, input logic scan);
    int expected  [$];
    int prev = -1;
    int n = 0;
    int st;
    int entered;
    expected = '{S_SETTLE};
    if (VARIANT == 0) expected.push_back(S_CD);
    expected.push_back(S_TR);
    expected.push_back(S_CMA);
    expected.push_back(S_FOE);
    expected.push_back(S_CPR);
    expected.push_back(S_FS);
    if (qam && rde_dwell != 0) expected.push_back(S_RDE);
    expected.push_back(S_TRACK);
    pulse_cd_load  = 0;
    pulse_scan_go  = 0;
    pulse_eqa_init = 0;
    pulse_foe_go   = 0;
    restarts.delete();
    axi_write(A_CTRL, scan ? 32'h0000_0202 : 32'h0000_0002, RESP_OKAY);
    expect_restart(1, -1, S_SETTLE, 20);
    // restart gap with everything off
    st = dut.u_seq.state_q;
    expect_eq("state after start", st, S_SETTLE);
    check_levels(S_IDLE);
    foreach (expected[k]) begin
      entered = edge_n;
      while (dut.u_seq.state_q != expected[k] || dut.u_seq.gap_q != 0) begin
        st = dut.u_seq.state_q;
        if (k > 0 && st != expected[k-1]) begin
          fail($sformatf("state %0d between %0d and %0d", st, expected[k-1], expected[k]));
        end
        if (dut.u_seq.gap_q != 0) check_levels(st - 1);
        else check_levels(st);
        @(negedge clk);
        n++;
        if (n > 400000) fail($sformatf("acquisition stuck ahead of state %0d", expected[k]));
      end
      check_levels(expected[k]);
      if (k > 0 && edge_n - entered < 17) begin
        fail($sformatf("state %0d left inside the minimum dwell", expected[k-1]));
      end
      // with the condition true on entry a step lasts exactly 17 cycles
      if (k > 0 && expected[k-1] == S_CPR && cpr_delay == 0) begin
        expect_eq("CPR step with lock on entry", edge_n - entered, 17);
      end
      if (k > 0 && expected[k-1] == S_RDE) begin
        expect_eq("RDE dwell", edge_n - entered, rde_dwell * 256 + 1);
      end
    end
    idle(2);
    expect_eq("cd load pulses", pulse_cd_load, (VARIANT == 0 && !scan) ? 1 : 0);
    expect_eq("scan pulses", pulse_scan_go, (VARIANT == 0 && scan) ? 1 : 0);
    expect_eq("eqa init pulses", pulse_eqa_init, 1);
    expect_eq("foe go pulses", pulse_foe_go, 1);
    expect_reg(A_IRQ_STATUS, 32'h0000_0008, 32'h0000_0008);
    expect_reg(A_STATUS, 32'h0000_000f, S_TRACK);
  endtask

  // checks the next logged restart against the fault table
  int last_restart_start;
  int last_restart_end;

  task automatic expect_restart(input int cause, input int from, input int to, input int limit);
    int n = 0;
    restart_t r;
    logic [31:0] data;
    while (restarts.size() == 0) begin
      @(negedge clk);
      n++;
      if (n > limit) fail($sformatf("no restart to %0d (cause %0d)", to, cause));
    end
    r = restarts.pop_front();
    expect_eq("restart target", r.state, to);
    if (!r.dp_low && r.length != 4) fail($sformatf("restart gap of %0d cycles", r.length));
    last_restart_start = r.start;
    last_restart_end   = r.start + r.length;
    axi_read(A_SEQ_INFO, data);
    expect_eq("restart cause", data[3:0], cause);
    if (from >= 0) expect_eq("restart from", data[7:4], from);
    expect_eq("restart to", data[11:8], to);
  endtask

  task automatic pulse_diverge();
    eqa_evt_diverge = 1;
    @(negedge clk);
    eqa_evt_diverge = 0;
  endtask

  // cycles from the first cycle of TRACK to the first with the tracking step
  task automatic gear_delay(output int cycles);
    int c0;
    while (dut.u_seq.state_q != S_TRACK || dut.u_seq.gap_q != 0) @(negedge clk);
    c0 = edge_n;
    while (!seq_eqa_track) begin
      @(negedge clk);
      if (edge_n - c0 > 20000) fail("no tracking step in TRACK");
    end
    cycles = edge_n - c0;
  endtask

  task automatic test_gear();
    int d;
    $display("sequencer: step-size gear");
    axi_write(A_CTRL, 32'h0000_0004, RESP_OKAY);
    axi_write(A_SEQ_TO4, {16'd2, 16'd0}, RESP_OKAY);
    rde_dwell = 0;
    axi_write(A_CTRL, 32'h0000_0002, RESP_OKAY);
    gear_delay(d);
    expect_eq("gear after TRACK_DWELL 2", d, 2 * 256 + 1);
    // a restart drops the gear together with the state
    fs_evt_lost = 1;
    @(negedge clk);
    fs_evt_lost = 0;
    if (seq_eqa_track) fail("tracking step kept through a restart");
    // below the minimum dwell, and held back while the error power is not stable
    axi_write(A_SEQ_TO4, 32'd0, RESP_OKAY);
    gear_delay(d);
    expect_eq("gear at TRACK_DWELL 0", d, 17);
    axi_write(A_CTRL, 32'h0000_0004, RESP_OKAY);
    repeat (2) @(negedge clk);
    if (seq_eqa_track) fail("tracking step kept after a stop");
    hold_cma = 1;
    axi_write(A_CTRL, 32'h0000_0002, RESP_OKAY);
    while (dut.u_seq.state_q != S_CMA) @(negedge clk);
    hold_cma = 0;
    while (dut.u_seq.state_q != S_TRACK || dut.u_seq.gap_q != 0) @(negedge clk);
    hold_cma = 1;
    idle(600);
    if (seq_eqa_track) fail("tracking step without convergence");
    hold_cma = 0;
    repeat (2) @(negedge clk);
    if (!seq_eqa_track) fail("no tracking step after convergence");
    axi_write(A_SEQ_TO4, {16'd4, 16'd0}, RESP_OKAY);
  endtask

  // a target written in TRACK: one load, the step limit passed on, the gear back after the load
  task automatic test_cd_retarget();
    int loads;
    int n;
    $display("sequencer: dispersion target written in TRACK");
    axi_write(A_CD_STEP, {16'd256, 16'd50}, RESP_OKAY);
    axi_write(A_SEQ_TO4, {16'd2, 16'd0}, RESP_OKAY);
    axi_write(A_CTRL, 32'h0000_0004, RESP_OKAY);
    loads = pulse_cd_load;
    axi_write(A_CD_TARGET, 32'd300, RESP_OKAY);
    idle(2);
    expect_eq("load pulses in IDLE", pulse_cd_load - loads, 0);
    axi_write(A_CTRL, 32'h0000_0002, RESP_OKAY);
    wait_state(S_TRACK, 8000);
    n = 0;
    while (!seq_eqa_track) begin
      @(negedge clk);
      if (++n > 2000) fail("no tracking step before the dispersion load");
    end
    expect_eq("step limit in TRACK", ctl_cd_step_max, 50);
    loads = pulse_cd_load;
    cd_busy_len = 300;
    axi_write(A_CD_TARGET, 32'hffff_ff38, RESP_OKAY);
    while (cd_cnt > 0) begin
      @(negedge clk);
      if (edge_n > busy_first_edge && seq_eqa_track) fail("tracking step during a dispersion load");
    end
    expect_eq("load pulses in TRACK", pulse_cd_load - loads, 1);
    while (!seq_eqa_track) begin
      @(negedge clk);
      if (edge_n - busy_last_edge > 2000) fail("no tracking step after the dispersion load");
    end
    expect_eq("gear after the load", edge_n - busy_last_edge, 2 * 256 + 2);
    cd_busy_len = 20;
    axi_write(A_SEQ_TO4, {16'd4, 16'd0}, RESP_OKAY);
    axi_write(A_CD_TARGET, 32'd0, RESP_OKAY);
    while (cd_cnt > 0) @(negedge clk);
    if (cd_direct_cycles == 0) fail("state CD never checked for the step limit");
  endtask

  // settle time: fe_nodata per cycle from the first cycle after the restart gap
  bit settle_pattern[$];

  task automatic pattern_add(input bit value, input int cycles);
    repeat (cycles) settle_pattern.push_back(value);
  endtask

  // random drops, each run at most max_run long
  task automatic pattern_drops(input int cycles, input int percent, input int max_run);
    int k = 0;
    int run;
    while (k < cycles) begin
      if ($urandom_range(99) < percent) begin
        run = $urandom_range(max_run, 1);
        pattern_add(1, run);
        pattern_add(0, 1);
        k += run + 1;
      end else begin
        pattern_add(0, 1);
        k++;
      end
    end
  endtask

  // a start from any state with fe_nodata at gap_nodata in the gap and then from the pattern;
  // last is the final cycle of SETTLE, counted from its first cycle after the gap
  task automatic settle_case(input string name, input int settle, input int los,
                             input bit gap_nodata, output int last);
    int timer = 0;
    int run = 0;
    int k = 0;
    bit nodata;
    int next_state = (VARIANT == 0) ? S_CD : S_TR;
    axi_write(A_SEQ_TO0, {16'd4, 16'(settle)}, RESP_OKAY);
    axi_write(A_LOS_CFG, los, RESP_OKAY);
    fe_nodata = 0;
    idle(2);
    restarts.delete();
    fork
      axi_write(A_CTRL, 32'h0000_0002, RESP_OKAY);
      begin
        while (dut.u_seq.state_q != S_SETTLE || dut.u_seq.gap_q == 0) @(negedge clk);

        // restart gap
        while (dut.u_seq.gap_q != 0) begin
          fe_nodata = gap_nodata;
          run = gap_nodata ? run + 1 : 0;
          @(negedge clk);
        end

        // one model step per cycle of SETTLE
        forever begin
          if (dut.u_seq.state_q != S_SETTLE) begin
            fail($sformatf("%s: SETTLE left after %0d cycles", name, k));
          end
          nodata = (k < settle_pattern.size()) ? settle_pattern[k] : 1'b0;
          fe_nodata = nodata;
          run = nodata ? run + 1 : 0;
          if (!nodata && timer >= 16 && timer >= settle * 256) break;
          if (nodata && los != 0 && run >= los) timer = 0;
          else timer++;
          k++;
          if (k > 200000) fail($sformatf("%s: model never left SETTLE", name));
          @(negedge clk);
        end
        @(negedge clk);
        fe_nodata = 0;
        if (dut.u_seq.state_q != next_state || dut.u_seq.gap_q != 0) begin
          fail($sformatf("%s: SETTLE not left at the end of cycle %0d", name, k));
        end
      end
    join
    expect_restart(1, -1, S_SETTLE, 10);
    settle_pattern.delete();
    last = k;
  endtask

  task automatic test_settle();
    int last;
    $display("sequencer: settle time with drops and outages");

    pattern_add(0, 200);
    pattern_add(1, 99);
    settle_case("run one short of LOS_CFG", 1, 100, 0, last);
    expect_eq("settle with a run of 99", last, 299);

    pattern_add(0, 200);
    pattern_add(1, 100);
    settle_case("run of LOS_CFG", 1, 100, 0, last);
    expect_eq("settle with a run of 100", last, 299 + 257);

    pattern_add(0, 200);
    pattern_add(1, 1000);
    settle_case("outage", 1, 100, 0, last);
    expect_eq("settle after an outage", last, 1199 + 257);

    pattern_add(1, 95);
    settle_case("run from the gap one short", 1, 100, 1, last);
    expect_eq("settle with a run of 4 + 95", last, 256);

    pattern_add(1, 96);
    settle_case("run from the gap", 1, 100, 1, last);
    expect_eq("settle with a run of 4 + 96", last, 95 + 257);

    pattern_add(0, 200);
    pattern_add(1, 1000);
    settle_case("outage without loss of signal", 1, 0, 0, last);
    expect_eq("settle at LOS_CFG 0", last, 1200);

    pattern_add(1, 10);
    settle_case("drops at the start without loss of signal", 1, 0, 1, last);
    expect_eq("settle at LOS_CFG 0 with early drops", last, 256);

    // reset settle time and run length with 1 % single drops
    pattern_add(0, 1);
    pattern_drops(3000, 1, 1);
    settle_case("1 % single drops", 4, 256, 0, last);
    if (last < 1024 || last > 1100) fail($sformatf("settle of %0d cycles with 1 %% drops", last));

    pattern_add(0, 1);
    pattern_drops(3000, 3, 99);
    settle_case("bursts shorter than LOS_CFG", 1, 100, 0, last);
    if (last < 256 || last > 400) fail($sformatf("settle of %0d cycles with short bursts", last));

    axi_write(A_SEQ_TO0, {16'd4, 16'd1}, RESP_OKAY);
    axi_write(A_LOS_CFG, 100, RESP_OKAY);
    wait_state(S_TRACK, 4000);
  endtask

  task automatic test_sequencer();
    logic [31:0] data;
    int t0;
    int t1;
    $display("sequencer: QPSK acquisition");
    grid_valid = 0;
    set_shadow(0, NTAPS, 8);
    commit(1'b1, 16'd0, RESP_OKAY);
    axi_write(A_CTRL, 32'h0000_0004, RESP_OKAY);
    restarts.delete();
    axi_write(A_IRQ_STATUS, 32'hffff_ffff, RESP_OKAY);
    set_times(1, 4, 8, 2, 2, 2, 2, 4, 2);
    cpr_delay = 0;
    run_acquisition(0, 0);
    cpr_delay = 25;
    expect_reg(A_SEQ_INFO, 32'h0000_0fff, {20'd0, 4'(S_SETTLE), 4'(S_IDLE), 4'd1});

    $display("sequencer: loss of frame lock");
    @(negedge clk);
    fs_evt_lost = 1;
    @(negedge clk);
    fs_evt_lost = 0;
    expect_restart(5, S_TRACK, S_FOE, 10);
    wait_state(S_TRACK, 2000);

    $display("sequencer: divergence cured and not cured");
    axi_write(A_EQA_CFG, {16'd1, 16'h4000}, RESP_OKAY);
    pulse_diverge();
    idle(255);
    pulse_diverge();
    idle(20);
    expect_eq("no restart for pulses 256 cycles apart", restarts.size(), 0);
    expect_reg(A_STATUS, 32'h0000_000f, S_TRACK);
    idle(300);
    pulse_diverge();
    idle(254);
    pulse_diverge();
    expect_restart(6, S_TRACK, S_CMA, 10);
    axi_write(A_EQA_CFG, {16'd16, 16'h4000}, RESP_OKAY);
    wait_state(S_TRACK, 2000);

    $display("sequencer: time-out in CMA");
    axi_write(A_IRQ_STATUS, 32'hffff_ffff, RESP_OKAY);
    hold_cma = 1;
    eqa_evt_diverge = 1;
    @(negedge clk);
    eqa_evt_diverge = 0;
    idle(30);
    eqa_evt_diverge = 1;
    @(negedge clk);
    eqa_evt_diverge = 0;
    expect_restart(6, S_TRACK, S_CMA, 10);
    t0 = last_restart_end;
    expect_restart(4, S_CMA, S_TR, 2 * 256 + 20);
    t1 = last_restart_start;
    // timer 0 in the first cycle after the gap, time-out at the end of the cycle with 512
    expect_eq("CMA time-out cycles", t1 - t0, 2 * 256 + 1);
    expect_reg(A_IRQ_STATUS, 32'h0000_0030, 32'h0000_0030);
    hold_cma = 0;
    wait_state(S_TRACK, 4000);

    $display("sequencer: time-outs in FOE, CPR and FS");
    hold_foe = 1;
    eqa_evt_diverge = 1;
    @(negedge clk);
    eqa_evt_diverge = 0;
    idle(5);
    eqa_evt_diverge = 1;
    @(negedge clk);
    eqa_evt_diverge = 0;
    expect_restart(6, S_TRACK, S_CMA, 10);
    expect_restart(4, S_FOE, S_CMA, 3000);
    hold_foe = 0;
    hold_cpr = 1;
    expect_restart(4, S_CPR, S_FOE, 3000);
    hold_cpr = 0;
    hold_fs  = 1;
    // loss of frame lock before lock is not a fault in FS
    while (dut.u_seq.state_q != S_FS) @(negedge clk);
    idle(20);
    fs_evt_lost = 1;
    @(negedge clk);
    fs_evt_lost = 0;
    expect_restart(4, S_FS, S_CMA, 5000);
    hold_fs = 0;
    wait_state(S_TRACK, 4000);

    if (VARIANT == 0) begin
      $display("sequencer: time-out in CD and TR");
      cd_busy_len = 100000;
      axi_write(A_CTRL, 32'h0000_0002, RESP_OKAY);
      expect_restart(1, S_TRACK, S_SETTLE, 10);
      expect_restart(4, S_CD, S_SETTLE, 4 * 256 + 600);
      cd_busy_len = 20;
    end
    hold_tr = 1;
    axi_write(A_CTRL, 32'h0000_0002, RESP_OKAY);
    expect_restart(1, -1, S_SETTLE, 10);
    expect_restart(4, S_TR, S_SETTLE, 3000);
    hold_tr = 0;
    wait_state(S_TRACK, 4000);

    $display("sequencer: loss of signal");
    axi_write(A_LOS_CFG, 100, RESP_OKAY);
    fe_nodata = 1;
    idle(98);
    if (dut.u_seq.state_q != S_TRACK) fail("restart ahead of the loss-of-signal run");
    expect_restart(7, S_TRACK, S_SETTLE, 10);
    expect_reg(A_STATUS, 32'h000c_0000, 32'h000c_0000);
    idle(600);
    fe_nodata = 0;
    idle(5);
    fe_nodata = 1;
    idle(150);
    expect_eq("no restart for loss of signal in SETTLE", restarts.size(), 0);
    expect_reg(A_STATUS, 32'h0000_000f, S_SETTLE);
    t0 = edge_n;
    fe_nodata = 0;
    while (dut.u_seq.state_q == S_SETTLE) @(negedge clk);
    if (edge_n - t0 < 256 || edge_n - t0 > 260) fail($sformatf("settle %0d", edge_n - t0));
    expect_reg(A_STATUS, 32'h0008_0000, 0);
    wait_state(S_TRACK, 4000);
    expect_reg(A_IRQ_STATUS, 32'h0000_0080, 32'h0000_0080);

    test_settle();

    $display("sequencer: stop");
    axi_write(A_CTRL, 32'h0000_0004, RESP_OKAY);
    expect_eq("state after stop", dut.u_seq.state_q, S_IDLE);
    check_levels(S_IDLE);
    idle(100);
    expect_eq("state stays idle", dut.u_seq.state_q, S_IDLE);

    $display("sequencer: 16QAM with RDE, %s", VARIANT == 0 ? "blind scan" : "campus");
    set_shadow(1, NTAPS, 8);
    grid_valid = 0;
    commit(1'b1, 16'd0, RESP_OKAY);
    axi_write(A_CTRL, 32'h0000_0004, RESP_OKAY);
    run_acquisition(1, 1);
    if (VARIANT == 0) expect_reg(A_IRQ_STATUS, 32'h0000_0800, 32'h0000_0800);

    $display("sequencer: 16QAM skipping RDE at dwell 0");
    axi_write(A_CTRL, 32'h0000_0004, RESP_OKAY);
    axi_write(A_SEQ_TO4, 32'd0, RESP_OKAY);
    rde_dwell = 0;
    run_acquisition(1, 0);

    test_gear();
    if (VARIANT == 0) test_cd_retarget();

    $display("sequencer: soft reset while running");
    axi_write(A_CTRL, 32'h0000_0001, RESP_OKAY);
    expect_restart(3, S_TRACK, S_SETTLE, 40);
    wait_state(S_TRACK, 8000);
    axi_write(A_CTRL, 32'h0000_0004, RESP_OKAY);
    set_shadow(0, NTAPS, 8);
    commit(1'b1, 16'd0, RESP_OKAY);
    axi_write(A_CTRL, 32'h0000_0004, RESP_OKAY);
    active_value = shadow_value;
  endtask

  // ---------------------------------------------------------------------
  // soft reset timing and the reset in mid-transfer

  task automatic test_soft_reset_timing();
    int low;
    int first_edge;
    int second_edge;
    logic [31:0] data;
    logic [1:0] resp;
    $display("soft reset: length, retrigger and port");
    fork
      begin
        fork
          drive_aw(A_CTRL);
          drive_w(32'h0000_0001, 4'h1);
        join
        first_edge = (aw_edge > w_edge) ? aw_edge : w_edge;
        take_b(resp);
        expect_eq("soft reset response", resp, RESP_OKAY);
      end
      begin
        while (dp_rst_n) @(negedge clk);
        low = 0;
        while (!dp_rst_n) begin
          low++;
          @(negedge clk);
        end
      end
    join
    expect_eq("soft reset cycles", low, 16);
    expect_eq("soft reset start", edge_n - low, first_edge + 1);

    // the port stays open and a second write restarts the count
    max_delay = 1;
    fork
      begin
        fork
          drive_aw(A_CTRL);
          drive_w(32'h0000_0001, 4'h1);
        join
        first_edge = (aw_edge > w_edge) ? aw_edge : w_edge;
        take_b(resp);
        expect_reg(A_STATUS, 32'h0010_0000, 32'h0010_0000);
        fork
          drive_aw(A_CTRL);
          drive_w(32'h0000_0001, 4'h1);
        join
        second_edge = (aw_edge > w_edge) ? aw_edge : w_edge;
        take_b(resp);
        axi_write(A_SCRATCH, scratch(32'h0000_0777), RESP_OKAY);
        expect_reg(A_SCRATCH, 32'hffff_ffff, scratch(32'h0000_0777));
        if (dp_rst_n) fail("register traffic not inside the soft reset");
      end
      begin
        while (dp_rst_n) @(negedge clk);
        low = 0;
        while (!dp_rst_n) begin
          low++;
          @(negedge clk);
        end
      end
    join
    max_delay = 3;
    if (second_edge + 1 >= first_edge + 17) fail("second soft reset write came too late");
    expect_eq("retriggered soft reset cycles", low, second_edge - first_edge + 16);
    expect_reg(A_STATUS, 32'h0010_0000, 0);

    // write completing in the first cycle after the reset
    max_delay = 0;
    fork
      axi_write(A_CTRL, 32'h0000_0001, RESP_OKAY);
      begin
        while (dp_rst_n) @(negedge clk);
        while (!dp_rst_n) @(negedge clk);
        awaddr  = A_SCRATCH;
        awvalid = 1;
        wdata   = scratch(32'h0000_0abc);
        wstrb   = 4'hf;
        wvalid  = 1;
        if (!awready || !wready) fail("write not ready in the first cycle after the soft reset");
        @(negedge clk);
        awvalid = 0;
        wvalid  = 0;
        take_b(resp);
        expect_eq("first write after soft reset", resp, RESP_OKAY);
      end
    join
    max_delay = 3;
    expect_reg(A_SCRATCH, 32'hffff_ffff, scratch(32'h0000_0abc));
    expect_reg(A_IRQ_STATUS, 32'h0000_1000, 32'h0000_1000);
    axi_write(A_IRQ_STATUS, 32'hffff_ffff, RESP_OKAY);
  endtask

  task automatic test_reset_mid_transfer(input int channel);
    $display("reset in mid-transfer, channel %0d", channel);
    fork
      begin
        fork
          drive_aw(A_SCRATCH);
          drive_w(32'h0000_5555, 4'hf);
        join
      end
      begin
        idle($urandom_range(0, 2));
        #2;
        rst_n = 0;
      end
    join_any
    disable fork;
    #1;
    apply_reset(4);
    grid_valid = 0;
    tr_run = 0;
    release_reset_and_probe(channel);
    build_table();
    check_reset_values();
  endtask

  // ---------------------------------------------------------------------

  initial begin
    logic [31:0] data;
    #2;
    rst_n = 0;
    build_table();
    apply_reset(5);
    release_reset_and_probe(0);

    test_registers();
    apply_reset(3);
    release_reset_and_probe(1);
    test_meet();
    test_pipelined();
    test_irq();
    test_pol_skew();
    test_ambiguity();
    test_cd_status();
    test_counters();
    test_soft_reset_timing();

    active_value = {8'd0, 4'(MU_TRACK_R), 4'(MU_ACQ_R), 2'd0, 6'(NTAPS), 8'd0};
    test_commit_basic();
    test_commit_outage_short();
    test_commit_overdue();
    test_commit_soft_reset();
    test_commit_random();
    if (LONG_OUTAGE) test_commit_long_outage();
    test_commit_immediate();

    test_sequencer();

    test_reset_mid_transfer(0);
    test_reset_mid_transfer(1);
    test_reset_mid_transfer(2);

    $display("TEST PASSED");
    $finish;
  end

  initial begin
    #60000000;
    $fatal(1, "time limit");
  end

endmodule
