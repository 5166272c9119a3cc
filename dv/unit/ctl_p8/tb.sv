`include "sbr_defs.vh"

module tb;

  parameter P = 8;
  parameter VARIANT = 0;
  parameter LONG_OUTAGE = 0;
  parameter RANDOM_COMMITS = 25;
  // runs only the cases of a grid lost in the cycle of cmt_valid
  parameter GRID_DROP = 0;
  // runs only the cases of a soft reset that starts next to the sending cycle
  parameter SEND_RESET = 0;

  localparam NTAPS = (VARIANT == 0) ? 15 : 31;
  localparam W = P + 1;
  // cycles per sequencer time unit of 2,048 symbols
  localparam U = 2048 / P;
  // settle times that keep 256 cycles at every P
  localparam SETTLE_256 = 256 / U;
  localparam FRAME0 = 16'hfff0;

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
  localparam A_HEALTH = 12'h054;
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
  localparam I_LOW_SNR = 14;
  localparam METRO = (VARIANT == 0);

  // interrupt sources of the build
  localparam IRQ_MASK = METRO ? 32'h0000_7fff : 32'h0000_77ff;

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

  import "DPI-C" function int ctl_dpi_state();
  import "DPI-C" function int ctl_dpi_gap();
  import "DPI-C" function int ctl_dpi_timer();
  import "DPI-C" function int ctl_dpi_irq_status();

  task automatic fail(input string what);
    $display("MISMATCH at edge %0d: %s", edge_n, what);
    $display("model state %0d, gap %0d, step timer %0d, IRQ_STATUS 0x%0h", ctl_dpi_state(),
             ctl_dpi_gap(), ctl_dpi_timer(), ctl_dpi_irq_status());
    $fatal(1, "test failed");
  endtask

  task automatic expect_eq(input string what, input logic [31:0] seen, input logic [31:0] expected);
    if (seen != expected) begin
      fail($sformatf("%s: expected 0x%0h, seen 0x%0h", what, expected, seen));
    end
  endtask

  // cycle model of the unit
  import "DPI-C" function void ctl_dpi_new(
    input int p,
    input int variant
  );
  import "DPI-C" function void ctl_dpi_reset();
  import "DPI-C" function void ctl_dpi_axi(
    input int awaddr,
    input int awvalid,
    input int wdata,
    input int wstrb,
    input int wvalid,
    input int bready,
    input int araddr,
    input int arvalid,
    input int rready
  );
  import "DPI-C" function void ctl_dpi_front(
    input int nodata,
    input int ovr_xi,
    input int ovr_xq,
    input int ovr_yi,
    input int ovr_yq,
    input int cd_current,
    input int cd_busy,
    input int scan_busy,
    input int scan_done,
    input int scan_best,
    input int swap_ack
  );
  import "DPI-C" function void ctl_dpi_loops(
    input int tr_valid,
    input int tr_index,
    input int tr_lock,
    input int tr_freq,
    input int err_power,
    input int converged,
    input int rollback_count,
    input int sing_count,
    input int evt_diverge,
    input int evt_sing,
    input int foe_freq,
    input int coarse_done,
    input int cpr_lock,
    input int slip_count,
    input int evt_slip
  );
  import "DPI-C" function void ctl_dpi_frame_sync(
    input int fs_lock,
    input int frnum_ok,
    input int check_fail,
    input int evt_lost,
    input int pol_skew,
    input int grid_valid,
    input int grid_start,
    input int grid_frame,
    input int grid_swap,
    input int grid_conj,
    input int grid_quad_x,
    input int grid_quad_y,
    input int nvar_x,
    input int nvar_y,
    input int acks
  );
  import "DPI-C" function void ctl_dpi_present();
  import "DPI-C" function void ctl_dpi_clock();
  import "DPI-C" function void ctl_dpi_port(
    output int awready,
    output int wready,
    output int bvalid,
    output int bresp,
    output int arready,
    output int rvalid,
    output int rdata,
    output int rresp,
    output int irq,
    output int dp_rst_n
  );
  import "DPI-C" function void ctl_dpi_config(
    output int skew_int,
    output int skew_frac,
    output int dc_shift,
    output int gs_en,
    output int gs_shift,
    output int ovr_clear,
    output int cd_target,
    output int cd_step_max,
    output int cd_step_gap,
    output int scan_start,
    output int scan_stop,
    output int scan_step,
    output int scan_dwell,
    output int tr_kp,
    output int tr_ki,
    output int div_thresh,
    output int log2n,
    output int fine_shift,
    output int slip_n,
    output int lock_n,
    output int unlock_n
  );
  import "DPI-C" function void ctl_dpi_sequencer(
    output int cd_load,
    output int scan_go,
    output int tr_en,
    output int eqa_mode,
    output int eqa_init,
    output int eqa_track,
    output int foe_go,
    output int foe_fine_en,
    output int cpr_en,
    output int fs_en
  );
  import "DPI-C" function void ctl_dpi_commit(
    output int valid,
    output int now,
    output int frame,
    output int mod,
    output int ntaps,
    output int mu,
    output int mu_track
  );
  import "DPI-C" function int ctl_dpi_pending();
  import "DPI-C" function int ctl_dpi_sent();
  import "DPI-C" function int ctl_dpi_frame_known();
  import "DPI-C" function longint ctl_dpi_restart_events();
  import "DPI-C" function int ctl_dpi_low_count();
  import "DPI-C" function longint ctl_dpi_low_events();
  import "DPI-C" function int ctl_dpi_tick_pending();

  // every output against the model in every cycle
  longint checked_cycles = 0;

  task automatic check_port();
    int
        awready_m,
        wready_m,
        bvalid_m,
        bresp_m,
        arready_m,
        rvalid_m,
        rdata_m,
        rresp_m,
        irq_m,
        dp_rst_n_m;
    ctl_dpi_port(awready_m, wready_m, bvalid_m, bresp_m, arready_m, rvalid_m, rdata_m, rresp_m,
                 irq_m, dp_rst_n_m);
    expect_eq("awready", awready, awready_m);
    expect_eq("wready", wready, wready_m);
    expect_eq("arready", arready, arready_m);
    expect_eq("bvalid", bvalid, bvalid_m);
    if (bvalid) expect_eq($sformatf("bresp of the write to 0x%03h", awaddr_seen), bresp, bresp_m);
    expect_eq("rvalid", rvalid, rvalid_m);
    if (rvalid) begin
      expect_eq($sformatf("rresp of the read of 0x%03h", araddr_seen), rresp, rresp_m);
      expect_eq($sformatf("rdata of the read of 0x%03h", araddr_seen), rdata, rdata_m);
    end
    expect_eq("irq", irq, irq_m);
    expect_eq("dp_rst_n", dp_rst_n, dp_rst_n_m);
  endtask

  task automatic check_config();
    int
        skew_int_m,
        skew_frac_m,
        dc_shift_m,
        gs_en_m,
        gs_shift_m,
        ovr_clear_m,
        cd_target_m,
        cd_step_max_m;
    int
        cd_step_gap_m,
        scan_start_m,
        scan_stop_m,
        scan_step_m,
        scan_dwell_m,
        kp_m,
        ki_m,
        div_thresh_m;
    int log2n_m, fine_shift_m, slip_n_m, lock_n_m, unlock_n_m;
    ctl_dpi_config(skew_int_m, skew_frac_m, dc_shift_m, gs_en_m, gs_shift_m, ovr_clear_m,
                   cd_target_m, cd_step_max_m, cd_step_gap_m, scan_start_m, scan_stop_m,
                   scan_step_m, scan_dwell_m, kp_m, ki_m, div_thresh_m, log2n_m, fine_shift_m,
                   slip_n_m, lock_n_m, unlock_n_m);
    expect_eq("ctl_fe_skew_int", ctl_fe_skew_int, skew_int_m);
    expect_eq("ctl_fe_skew_frac", ctl_fe_skew_frac, skew_frac_m);
    expect_eq("ctl_fe_dc_shift", ctl_fe_dc_shift, dc_shift_m);
    expect_eq("ctl_fe_gs_en", ctl_fe_gs_en, gs_en_m);
    expect_eq("ctl_fe_gs_shift", ctl_fe_gs_shift, gs_shift_m);
    expect_eq("ctl_fe_ovr_clear", ctl_fe_ovr_clear, ovr_clear_m);
    expect_eq("ctl_cd_target", ctl_cd_target, cd_target_m);
    expect_eq("ctl_cd_step_max", ctl_cd_step_max, cd_step_max_m);
    expect_eq("ctl_cd_step_gap", ctl_cd_step_gap, cd_step_gap_m);
    expect_eq("ctl_scan_start", ctl_scan_start, scan_start_m);
    expect_eq("ctl_scan_stop", ctl_scan_stop, scan_stop_m);
    expect_eq("ctl_scan_step", ctl_scan_step, scan_step_m);
    expect_eq("ctl_scan_dwell", ctl_scan_dwell, scan_dwell_m);
    expect_eq("ctl_tr_kp", ctl_tr_kp, kp_m);
    expect_eq("ctl_tr_ki", ctl_tr_ki, ki_m);
    expect_eq("ctl_eqa_div_thresh", ctl_eqa_div_thresh, div_thresh_m);
    expect_eq("ctl_foe_log2n", ctl_foe_log2n, log2n_m);
    expect_eq("ctl_foe_fine_shift", ctl_foe_fine_shift, fine_shift_m);
    expect_eq("ctl_cpr_slip_n", ctl_cpr_slip_n, slip_n_m);
    expect_eq("ctl_fs_lock_n", ctl_fs_lock_n, lock_n_m);
    expect_eq("ctl_fs_unlock_n", ctl_fs_unlock_n, unlock_n_m);
  endtask

  task automatic check_sequencer();
    int
        cd_load_m,
        scan_go_m,
        tr_en_m,
        mode_m,
        init_m,
        track_m,
        foe_go_m,
        fine_en_m,
        cpr_en_m,
        fs_en_m;
    ctl_dpi_sequencer(cd_load_m, scan_go_m, tr_en_m, mode_m, init_m, track_m, foe_go_m, fine_en_m,
                      cpr_en_m, fs_en_m);
    expect_eq("seq_cd_load", seq_cd_load, cd_load_m);
    expect_eq("seq_scan_go", seq_scan_go, scan_go_m);
    expect_eq("seq_tr_en", seq_tr_en, tr_en_m);
    expect_eq("seq_eqa_mode", seq_eqa_mode, mode_m);
    expect_eq("seq_eqa_init", seq_eqa_init, init_m);
    expect_eq("seq_eqa_track", seq_eqa_track, track_m);
    expect_eq("seq_foe_go", seq_foe_go, foe_go_m);
    expect_eq("seq_foe_fine_en", seq_foe_fine_en, fine_en_m);
    expect_eq("seq_cpr_en", seq_cpr_en, cpr_en_m);
    expect_eq("seq_fs_en", seq_fs_en, fs_en_m);
  endtask

  // the commit values count only in the cycle of a pulse
  task automatic check_commit();
    int valid_m, now_m, frame_m, mod_m, ntaps_m, mu_m, mu_track_m;
    ctl_dpi_commit(valid_m, now_m, frame_m, mod_m, ntaps_m, mu_m, mu_track_m);
    expect_eq("cmt_valid", cmt_valid, valid_m);
    expect_eq("cmt_now", cmt_now, now_m);
    if (cmt_valid) expect_eq("cmt_frame", cmt_frame, frame_m);
    if (cmt_valid || cmt_now) begin
      expect_eq("cmt_mod", cmt_mod, mod_m);
      expect_eq("cmt_ntaps", cmt_ntaps, ntaps_m);
      expect_eq("cmt_mu", cmt_mu, mu_m);
      expect_eq("cmt_mu_track", cmt_mu_track, mu_track_m);
    end
  endtask

  // the address of the access being answered, for the messages
  logic [11:0] awaddr_seen = 0;
  logic [11:0] araddr_seen = 0;

  always @(posedge clk) begin
    if (awvalid && awready) awaddr_seen <= awaddr;
    if (arvalid && arready) araddr_seen <= araddr;
    ctl_dpi_axi(int'(awaddr), int'(awvalid), int'(wdata), int'(wstrb), int'(wvalid), int'(bready),
                int'(araddr), int'(arvalid), int'(rready));
    ctl_dpi_front(int'(fe_nodata), int'(fe_sts_ovr_count[15:0]), int'(fe_sts_ovr_count[31:16]),
                  int'(fe_sts_ovr_count[47:32]), int'(fe_sts_ovr_count[63:48]),
                  int'(cdg_sts_cd_current), int'(cdg_sts_busy), int'(cdg_sts_scan_busy),
                  int'(cdg_sts_scan_done), int'(cdg_sts_scan_best), int'(cdc_swap_ack));
    ctl_dpi_loops(int'(tr_valid), int'(tr_index), int'(tr_sts_lock), int'(tr_sts_freq),
                  int'(eqa_sts_err_power), int'(eqa_sts_converged), int'(eqa_sts_rollback_count),
                  int'(eqa_sts_sing_count), int'(eqa_evt_diverge), int'(eqa_evt_sing),
                  int'(foe_sts_freq), int'(foe_sts_coarse_done), int'(cpr_sts_lock),
                  int'(cpr_sts_slip_count), int'(cpr_evt_slip));
    ctl_dpi_frame_sync(int'(fs_sts_lock), int'(fs_sts_frnum_ok), int'(fs_sts_check_fail),
                       int'(fs_evt_lost), int'(fs_sts_pol_skew), int'(grid_valid), int'(grid_start),
                       int'(grid_frame), int'(grid_swap), int'(grid_conj), int'(grid_quad_x),
                       int'(grid_quad_y), int'(dmap_sts_nvar_x), int'(dmap_sts_nvar_y), int'(ack));
    if (!rst_n) ctl_dpi_reset();
    ctl_dpi_present();
    check_port();
    check_config();
    check_sequencer();
    check_commit();
    checked_cycles <= checked_cycles + 1;
    if (rst_n) ctl_dpi_clock();
  end

  function automatic int model_state();
    return ctl_dpi_state();
  endfunction

  function automatic logic model_in_gap();
    return ctl_dpi_gap() != 0;
  endfunction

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


  // units that take the commit bus and acknowledge when their frame starts
  logic unit_pend[4];
  logic [15:0] unit_pframe[4];
  int now_count;
  int valid_count;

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
            end
          end
        end
      end
    end
    if (cmt_now) now_count++;
    if (cmt_valid) valid_count++;
  end

  // unit status model driven by the sequencer outputs

  int   tr_delay = 40;
  int   cma_delay = 60;
  int   foe_delay = 30;
  int   cpr_delay = 25;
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

  always @(negedge clk) begin
    if (seq_cd_load) cd_cnt = cd_busy_len;
    cdg_sts_busy = cd_cnt > 0;
    if (cd_cnt > 0) cd_cnt--;
    if (seq_scan_go) scan_cnt = scan_len;
    cdg_sts_scan_done = scan_cnt == 0;
    if (scan_cnt >= 0) scan_cnt--;
    tr_cnt = seq_tr_en ? tr_cnt + 1 : 0;
    tr_sts_lock = !hold_tr && tr_cnt > tr_delay;
    if (seq_eqa_init) begin
      cma_cnt = 0;
    end else if (seq_eqa_mode == 0) begin
      cma_cnt = -1;
    end else if (cma_cnt >= 0) begin
      cma_cnt++;
    end
    eqa_sts_converged = !hold_cma && cma_cnt > cma_delay;
    if (seq_foe_go) begin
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

  // lengths of the steps as the outputs show them, for the time-out checks
  int tr_run_len = 0;
  int tr_last = 0;
  int cpr_run_len = 0;
  int cpr_last = 0;
  int fs_run_len = 0;
  int fs_last = 0;
  int cma_run_len = 0;
  int cma_last = 0;
  int foe_run_len = 0;
  int foe_last = 0;

  always @(negedge clk) begin
    if (seq_tr_en) tr_run_len++;
    else if (tr_run_len > 0) begin
      tr_last = tr_run_len;
      tr_run_len = 0;
    end
    if (seq_cpr_en) cpr_run_len++;
    else if (cpr_run_len > 0) begin
      cpr_last = cpr_run_len;
      cpr_run_len = 0;
    end
    if (seq_fs_en) fs_run_len++;
    else if (fs_run_len > 0) begin
      fs_last = fs_run_len;
      fs_run_len = 0;
    end

    // from the entry pulse to the first cycle with the adaptation on hold
    if (seq_eqa_init) cma_run_len = 1;
    else if (cma_run_len > 0 && seq_eqa_mode != 0) cma_run_len++;
    else if (cma_run_len > 0) begin
      cma_last = cma_run_len;
      cma_run_len = 0;
    end
    if (seq_foe_go) foe_run_len = 1;
    else if (foe_run_len > 0 && seq_eqa_mode != 0) foe_run_len++;
    else if (foe_run_len > 0) begin
      foe_last = foe_run_len;
      foe_run_len = 0;
    end
  end

  task automatic expect_length(input string what, input int seen, input int field);
    if (seen != field * U + 1) begin
      fail($sformatf("%s lasted %0d cycles, expected %0d x %0d + 1", what, seen, field, U));
    end
    $display("sequencer: %s lasted %0d cycles (%0d x %0d + 1)", what, seen, field, U);
  endtask

  // state CD must be reached in metro for the step-limit comparison to mean anything
  int cd_cycles = 0;
  always @(negedge clk) if (rst_n && model_state() == S_CD) cd_cycles++;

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

  task automatic axi_write(input [11:0] addr, input [31:0] data);
    logic [1:0] resp;
    axi_write_strb(addr, data, 4'hf, resp);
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

  task automatic read_reg(input [11:0] addr);
    logic [31:0] data;
    logic [ 1:0] resp;
    axi_read_resp(addr, data, resp);
  endtask

  task automatic idle(input int n);
    repeat (n) @(negedge clk);
  endtask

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

  import "DPI-C" function int ctl_dpi_registers(
    input int p,
    input int variant
  );
  import "DPI-C" function void ctl_dpi_register(
    input  int i,
    output int offset,
    output int access,
    output int reset,
    output int write_mask
  );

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


  // every interrupt enabled from the soft reset test on, so irq times the first event after each clear
  logic [31:0] irq_on = 0;

  // reset and the first access after it
  task automatic read_all();
    foreach (regs[i]) read_reg(regs[i].addr);
  endtask

  task automatic apply_reset(input int hold);
    rst_n   = 0;
    awvalid = 0;
    wvalid  = 0;
    arvalid = 0;
    bready  = 0;
    rready  = 0;
    idle(hold);
  endtask

  // releases reset and completes a transfer on one channel at the first edge that can take it
  task automatic release_reset_and_probe(input int channel);
    logic [31:0] data;
    logic [ 1:0] resp;
    rst_n = 1;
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
    idle(2);
    if (channel == 0) begin
      arvalid = 0;
      take_r(data, resp);
    end else if (channel == 1) begin
      awvalid = 0;
      drive_w(32'h0000_1234, 4'hf);
      take_b(resp);
      read_reg(A_SCRATCH);
      axi_write(A_SCRATCH, 0);
    end else begin
      wvalid = 0;
      drive_aw(A_SCRATCH);
      take_b(resp);
      read_reg(A_SCRATCH);
      axi_write(A_SCRATCH, 0);
    end
  endtask

  task automatic test_registers();
    logic [31:0] data;
    logic [31:0] value;
    logic [ 3:0] strb;
    logic [ 1:0] resp;
    logic [11:0] addr;

    $display("registers: reset values");
    read_all();

    $display("registers: random writes with byte strobes");
    repeat (6) begin
      foreach (regs[i]) begin
        if (regs[i].kind != T_RW) continue;
        value = $urandom;
        if (regs[i].addr == A_CTRL) value[3:0] = 0;
        strb = 4'($urandom);
        axi_write_strb(regs[i].addr, value, strb, resp);
        read_reg(regs[i].addr);
      end
    end

    $display("registers: outputs follow the fields");
    axi_write(A_FE_SKEW_INT, 32'h2a15_0b31);
    axi_write(A_FE_SKEW_FRAC, 32'h1305_1a0c);
    axi_write(A_FE_CFG, 32'h0000_0c07);
    axi_write(A_CD_TARGET, 32'h0000_f830);
    axi_write(A_CD_STEP, 32'h0123_0045);
    axi_write(A_SCAN_RANGE, 32'h0bb8_f448);
    axi_write(A_SCAN_STEP, 32'h0400_0064);
    axi_write(A_TR_CFG, 32'h0000_0b05);
    axi_write(A_EQA_CFG, 32'h0010_7abc);
    axi_write(A_FOE_CFG, 32'h0000_0911);
    axi_write(A_CPR_FS_CFG, 32'h0000_5204);
    idle(2);

    $display("registers: read-only writes");
    foreach (regs[i]) begin
      if (regs[i].kind != T_RO) continue;
      axi_write(regs[i].addr, $urandom);
      read_reg(regs[i].addr);
    end

    $display("registers: unmapped addresses");
    repeat (200) begin
      addr = 12'($urandom);
      if (is_mapped(addr)) continue;
      axi_read_resp(addr, data, resp);
      axi_write(addr, $urandom);
    end
    read_all();
  endtask

  // read and write meeting on one register, in or around one cycle
  task automatic test_meet();
    logic [31:0] new_value;
    logic [31:0] data;
    logic [1:0] resp;
    int write_exec;
    int same = 0;
    $display("registers: read and write on one register");
    repeat (120) begin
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
      if (ar_edge == write_exec) same++;
    end
    if (same == 0) fail("stimulus: read and write never met in one cycle");
  endtask

  // a write whose address and data complete at the next edge, with no delay
  task automatic write_now(input [11:0] addr, input [31:0] data);
    awaddr  = addr;
    awvalid = 1;
    wdata   = data;
    wstrb   = 4'hf;
    wvalid  = 1;
    if (!awready || !wready) fail("stimulus: write channel not ready");
    @(negedge clk);
    awvalid = 0;
    wvalid  = 0;
  endtask

  task automatic test_irq();
    logic [1:0] resp;
    $display("interrupts: set, enable and W1C");
    axi_write(A_IRQ_STATUS, 32'hffff_ffff);
    read_reg(A_IRQ_STATUS);
    axi_write(A_IRQ_ENABLE, 32'h0000_0200);
    axi_write(A_CTRL, 32'h0000_0000);
    @(negedge clk);
    eqa_evt_sing = 1;
    @(negedge clk);
    eqa_evt_sing = 0;
    idle(3);
    read_reg(A_IRQ_STATUS);
    axi_write(A_CTRL, 32'h0000_0100);
    idle(2);
    cpr_evt_slip = 1;
    @(negedge clk);
    cpr_evt_slip = 0;
    idle(2);
    read_reg(A_IRQ_STATUS);
    axi_write(A_IRQ_STATUS, 32'h0000_0200);
    idle(2);
    read_reg(A_IRQ_STATUS);
    axi_write(A_IRQ_ENABLE, 32'h0000_0400);
    idle(2);
    axi_write_strb(A_IRQ_STATUS, 32'h0000_0400, 4'b1101, resp);
    read_reg(A_IRQ_STATUS);
    axi_write(A_IRQ_STATUS, 32'h0000_0400);
    read_reg(A_IRQ_STATUS);

    $display("interrupts: event in the clearing cycle");
    eqa_evt_diverge = 1;
    @(negedge clk);
    eqa_evt_diverge = 0;
    idle(2);
    read_reg(A_IRQ_STATUS);
    write_now(A_IRQ_STATUS, 32'h0000_0100);
    eqa_evt_diverge = 1;
    @(negedge clk);
    eqa_evt_diverge = 0;
    take_b(resp);
    read_reg(A_IRQ_STATUS);

    // irq is compared in every cycle, so it times each event exactly
    $display("interrupts: timing of the unit events");
    axi_write(A_IRQ_ENABLE, IRQ_MASK);
    for (int k = 0; k < 5; k++) begin
      axi_write(A_IRQ_STATUS, 32'hffff_ffff);
      idle($urandom_range(0, 3));
      case (k)
        0: eqa_evt_diverge = 1;
        1: eqa_evt_sing = 1;
        2: cpr_evt_slip = 1;
        3: fs_evt_lost = 1;
        default: scan_cnt = 2;
      endcase
      @(negedge clk);
      eqa_evt_diverge = 0;
      eqa_evt_sing = 0;
      cpr_evt_slip = 0;
      fs_evt_lost = 0;
      poll(A_IRQ_STATUS, 8);
    end
    axi_write(A_IRQ_STATUS, 32'hffff_ffff);
    axi_write(A_IRQ_ENABLE, 0);
    axi_write(A_CTRL, 0);
  endtask

  // polarization skew from frame sync
  task automatic skew_to(input logic [11:0] value);
    @(negedge clk);
    fs_sts_pol_skew = value;
  endtask

  task automatic test_pol_skew();
    logic [11:0] values[$] = '{12'h001, 12'hfff, 12'h7ff, 12'h800, 12'h123, 12'hedc};
    logic [ 1:0] resp;
    $display("interrupts: polarization skew");
    axi_write(A_IRQ_STATUS, 32'hffff_ffff);
    axi_write(A_IRQ_ENABLE, 32'(1 << I_POL_SKEW));
    axi_write(A_CTRL, 32'h0000_0100);
    read_reg(A_FS_STATUS);

    // the status bit and irq follow the first non-zero value
    skew_to(12'h005);
    idle(4);
    read_reg(A_FS_STATUS);
    read_reg(A_IRQ_STATUS);

    // a held or changed non-zero skew
    axi_write(A_IRQ_STATUS, 32'(1 << I_POL_SKEW));
    idle(2);
    skew_to(12'hffb);
    idle(5);
    read_reg(A_FS_STATUS);
    read_reg(A_IRQ_STATUS);

    // zero for one cycle, then non-zero again
    skew_to(12'h000);
    skew_to(12'h0c0);
    idle(3);
    read_reg(A_IRQ_STATUS);
    axi_write(A_IRQ_STATUS, 32'(1 << I_POL_SKEW));

    // sign and range, and the way back to zero
    foreach (values[k]) begin
      skew_to(12'h000);
      idle(3);
      read_reg(A_FS_STATUS);
      read_reg(A_IRQ_STATUS);
      skew_to(values[k]);
      idle(3);
      read_reg(A_FS_STATUS);
      read_reg(A_IRQ_STATUS);
      axi_write(A_IRQ_STATUS, 32'(1 << I_POL_SKEW));
    end
    repeat (40) begin
      skew_to(12'($urandom));
      idle($urandom_range(0, 3));
      read_reg(A_FS_STATUS);
    end

    // disabled
    skew_to(12'h000);
    axi_write(A_IRQ_STATUS, 32'hffff_ffff);
    axi_write(A_IRQ_ENABLE, 32'(IRQ_MASK & ~(1 << I_POL_SKEW)));
    skew_to(12'h010);
    idle(4);
    read_reg(A_IRQ_STATUS);

    // an event in the clearing cycle
    skew_to(12'h000);
    idle(2);
    axi_write(A_IRQ_STATUS, 32'hffff_ffff);
    skew_to(12'h020);
    write_now(A_IRQ_STATUS, 32'(1 << I_POL_SKEW));
    take_b(resp);
    read_reg(A_IRQ_STATUS);

    skew_to(12'h000);
    idle(2);
    axi_write(A_IRQ_STATUS, 32'hffff_ffff);
    axi_write(A_IRQ_ENABLE, 0);
    axi_write(A_CTRL, 0);
    read_reg(A_IRQ_STATUS);
  endtask

  // ambiguity state, with and without a grid
  task automatic test_ambiguity();
    logic [5:0] state;
    $display("status: ambiguity state");
    fs_sts_pol_skew = 0;
    grid_swap = 1;
    grid_conj = 1;
    grid_quad_x = 3;
    grid_quad_y = 3;
    idle(1);
    read_reg(A_FS_STATUS);
    grid_valid = 1;
    for (int k = 0; k < 64; k++) begin
      state = 6'(k ^ 6'h2a);
      {grid_quad_y, grid_quad_x, grid_conj, grid_swap} = state;
      idle(1);
      read_reg(A_FS_STATUS);
    end
    fs_sts_pol_skew = 12'h9a5;
    idle(1);
    read_reg(A_FS_STATUS);
    grid_valid = 0;
    idle(1);
    read_reg(A_FS_STATUS);
    fs_sts_pol_skew = 0;
    grid_swap = 0;
    grid_conj = 0;
    grid_quad_x = 0;
    grid_quad_y = 0;
    idle(600);
    poll(A_FRAME, 20);
    axi_write(A_IRQ_STATUS, 32'hffff_ffff);
  endtask

  // dispersion and scan status
  task automatic test_cd_status();
    $display("status: dispersion and scan fields");
    axi_write(A_IRQ_STATUS, 32'hffff_ffff);
    cdg_sts_scan_busy = 1;
    cd_cnt = 40;
    idle(3);
    read_reg(A_STATUS);
    cdg_sts_scan_busy = 0;
    while (cdg_sts_busy) @(negedge clk);
    scan_cnt = 2;
    idle(6);
    read_reg(A_STATUS);
    read_reg(A_IRQ_STATUS);
    axi_write(A_IRQ_STATUS, 32'hffff_ffff);
  endtask

  // counters and monitors
  task automatic test_counters();
    $display("counters and monitors");
    fe_sts_ovr_count = {16'h0004, 16'h0003, 16'h0002, 16'h0001};
    eqa_sts_rollback_count = 16'h0011;
    eqa_sts_sing_count = 16'h0022;
    cpr_sts_slip_count = 16'h0033;
    fs_sts_check_fail = 16'h0044;
    read_reg(A_CNT_OVR_X);
    read_reg(A_CNT_OVR_Y);
    read_reg(A_CNT_EQA);
    read_reg(A_CNT_CPR_FS);
    fe_nodata = 1;
    idle(37);
    fe_nodata = 0;
    read_reg(A_CNT_NODATA);
    repeat (5) begin
      cdc_swap_ack = 1;
      @(negedge clk);
      cdc_swap_ack = 0;
      idle(2);
    end
    read_reg(A_CNT_SWAP);
    axi_write(A_CTRL, irq_on | 32'h0000_0008);
    idle(2);
    read_reg(A_CNT_NODATA);
    read_reg(A_CNT_SWAP);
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
    read_reg(A_MON_CD);
    read_reg(A_MON_FOE);
    read_reg(A_MON_TR);
    read_reg(A_MON_EQA);
    cdg_sts_cd_current = 0;
    cdg_sts_scan_best = 0;
    foe_sts_freq = 0;
    tr_sts_freq = 0;
    eqa_sts_err_power = 0;

    // every exponent, zero and random values, read with random lags
    for (int t = 0; t < 300; t++) begin
      if (t < 16) dmap_sts_nvar_x = 16'(1 << t);
      else dmap_sts_nvar_x = 16'($urandom);
      if (t % 7 == 0) dmap_sts_nvar_x = 0;
      dmap_sts_nvar_y = 16'($urandom >> $urandom_range(0, 15));
      idle($urandom_range(0, 5));
      read_reg(A_MON_NVAR);
      idle($urandom_range(0, 3));
      read_reg(A_MON_SNR);
    end
    dmap_sts_nvar_x = 0;
    dmap_sts_nvar_y = 0;
  endtask

  // commits
  task automatic set_shadow(input logic mod, input int ntaps, input int mu,
                            input int mu_track = -1);
    int track;
    track = (mu_track < 0) ? (5 * mu + 3) % 16 : mu_track;
    axi_write(A_SHADOW, {8'd0, 4'(track), 4'(mu), 2'd0, 6'(ntaps), 7'd0, mod});
  endtask

  int count_before;

  task automatic commit(input logic imm, input logic [15:0] frame);
    count_before = valid_count;
    axi_write(A_COMMIT, {15'd0, imm, frame});
  endtask

  task automatic wait_cmt_valid(input int limit);
    int n = 0;
    while (valid_count == count_before) begin
      @(negedge clk);
      n++;
      if (n > limit) begin
        fail($sformatf(
             "stimulus: no cmt_valid within %0d cycles, model pending %0d sent %0d known %0d",
             limit,
             ctl_dpi_pending(),
             ctl_dpi_sent(),
             ctl_dpi_frame_known()
             ));
      end
    end
    count_before = valid_count;
  endtask

  task automatic wait_complete();
    int n = 0;
    while (ctl_dpi_pending() != 0) begin
      read_reg(A_CMT_STATUS);
      idle(50);
      n++;
      if (n > 2000) fail("stimulus: the commit never completed");
    end
    read_reg(A_CMT_STATUS);
    read_reg(A_CMT_APPLIED);
    read_reg(A_ACTIVE);
  endtask

  // reads one register back to back for a number of cycles
  task automatic poll(input [11:0] addr, input int cycles);
    int deadline;
    deadline = edge_n + cycles;
    while (edge_n < deadline) read_reg(addr);
  endtask

  // on time, late by every rule, and a second commit refused
  task automatic test_commit_basic();
    logic [15:0] f;
    int offsets[$] = '{5, 2, 1, 0, -1, -100, 32768, 40000, 3};
    $display("commit: grid up");
    tr_run = 1;
    idle(100);
    grid_on();
    poll(A_FRAME, 20);
    axi_write(A_IRQ_STATUS, 32'hffff_ffff);

    foreach (offsets[k]) begin
      set_shadow(k % 2, 7 + k, 3 + k);
      wait_mid_frame();
      f = 16'(cur_frame() + offsets[k]);
      $display("commit: frame offset %0d", offsets[k]);
      commit(1'b0, f);
      wait_cmt_valid(20);
      read_reg(A_CMT_STATUS);
      read_reg(A_IRQ_STATUS);
      commit(1'b0, 16'(f + 1));
      commit(1'b1, 16'(f + 1));
      read_reg(A_COMMIT);
      set_shadow(1, 3, 1);
      set_shadow(k % 2, 7 + k, 3 + k);
      wait_complete();
      read_reg(A_IRQ_STATUS);
      axi_write(A_IRQ_STATUS, 32'hffff_ffff);
    end
  endtask

  // a commit whose frame passes during a grid outage
  task automatic test_commit_overdue();
    logic [15:0] f;
    $display("commit: overdue during an outage");
    set_shadow(1, 9, 5);
    wait_mid_frame();
    f = 16'(cur_frame() + 4);
    commit(1'b0, f);
    wait_cmt_valid(20);
    axi_write(A_IRQ_STATUS, 32'hffff_ffff);
    idle(10);
    grid_valid = 0;
    poll(A_FRAME, 40);
    read_reg(A_CMT_STATUS);
    while (16'(cur_frame() - f) != 0) read_reg(A_CMT_STATUS);
    poll(A_CMT_STATUS, 20);
    read_reg(A_IRQ_STATUS);
    idle(3 * 4096 / P);
    wait_mid_frame();
    read_reg(A_FRAME);
    grid_on();
    wait_cmt_valid(40);
    read_reg(A_CMT_STATUS);
    wait_complete();
    read_reg(A_IRQ_STATUS);
    axi_write(A_IRQ_STATUS, 32'hffff_ffff);
  endtask

  // an outage that ends before the frame: resent
  task automatic test_commit_outage_short();
    $display("commit: short outage, resent");
    set_shadow(0, 13, 7);
    wait_mid_frame();
    commit(1'b0, 16'(cur_frame() + 8));
    wait_cmt_valid(20);
    grid_valid = 0;
    idle(2 * 4096 / P);
    wait_mid_frame();
    grid_on();
    wait_cmt_valid(40);
    read_reg(A_CMT_STATUS);
    wait_complete();
  endtask

  // a pending commit across a soft reset, and commits during one
  task automatic test_commit_soft_reset();
    logic [31:0] data;
    logic [ 1:0] resp;
    $display("commit: resend after a soft reset");
    set_shadow(1, 5, 2);
    wait_mid_frame();
    commit(1'b0, 16'(cur_frame() + 12));
    wait_cmt_valid(20);
    fork
      axi_write(A_CTRL, irq_on | 32'h0000_0001);
      begin
        while (dp_rst_n) @(negedge clk);
        grid_valid = 0;
        while (!dp_rst_n) @(negedge clk);

        // a read completing in the first cycle after the reset
        araddr  = A_CMT_STATUS;
        arvalid = 1;
        @(negedge clk);
        arvalid = 0;
        take_r(data, resp);
      end
    join
    read_reg(A_IRQ_STATUS);
    idle(200);
    wait_mid_frame();
    grid_on();
    wait_cmt_valid(40);
    wait_complete();
    axi_write(A_IRQ_STATUS, 32'hffff_ffff);

    $display("commit: written during a soft reset");
    max_delay = 0;
    fork
      axi_write(A_CTRL, irq_on | 32'h0000_0001);
      begin
        while (dp_rst_n) @(negedge clk);
        grid_valid = 0;
      end
    join
    set_shadow(0, 11, 9);
    commit(1'b1, 16'h0000);
    if (dp_rst_n) fail("stimulus: the soft reset ended ahead of the immediate commit");
    while (!dp_rst_n) @(negedge clk);
    max_delay = 3;
    read_reg(A_ACTIVE);
    read_reg(A_CMT_APPLIED);
  endtask

  // immediate commits with and without a grid
  task automatic test_commit_immediate();
    $display("commit: immediate");
    wait_mid_frame();
    grid_on();
    idle(20);
    set_shadow(1, 15, 4);
    commit(1'b1, 16'h1234);

    // a pending commit that the immediate one replaces
    wait_mid_frame();
    commit(1'b0, 16'(cur_frame() + 100));
    wait_cmt_valid(20);
    grid_valid = 0;
    idle(10);
    axi_write(A_CTRL, irq_on | 32'h0000_0002);
    idle(10);
    axi_write(A_IRQ_STATUS, 32'hffff_ffff);
    set_shadow(1, 3, 12);
    commit(1'b1, 16'h0042);
    idle(2);
    read_reg(A_CMT_STATUS);
    read_reg(A_CMT_APPLIED);
    read_reg(A_ACTIVE);
    read_reg(A_SEQ_INFO);
    read_reg(A_IRQ_STATUS);
    axi_write(A_CTRL, irq_on | 32'h0000_0004);
    read_reg(A_STATUS);
    idle(50);
    wait_mid_frame();
    grid_on();
    idle(100);
    read_reg(A_CMT_STATUS);
    axi_write(A_IRQ_STATUS, 32'hffff_ffff);
  endtask

  // requests queued behind a response that is not taken
  task automatic test_pipelined();
    logic [ 1:0] resp;
    logic [31:0] data;
    $display("axi: requests queued behind a waiting response");
    fork
      drive_aw(12'hffc);
      drive_w(32'h0000_0001, 4'hf);
    join
    fork
      drive_aw(A_SCRATCH);
      drive_w(32'h0000_0bad, 4'hf);
    join
    idle(3);
    take_b(resp);
    take_b(resp);
    drive_ar(12'hffc);
    drive_ar(A_SCRATCH);
    idle(3);
    take_r(data, resp);
    take_r(data, resp);
  endtask

  // the grid falls in the cycle in which cmt_valid is high, then the commit is resent
  task automatic test_commit_grid_drop();
    int n;
    $display("commit: grid lost in the sending cycle");
    tr_run = 1;
    idle(100);
    repeat (4) begin
      set_shadow(1'($urandom), $urandom_range(1, NTAPS), $urandom_range(0, 15));
      wait_mid_frame();
      grid_on();
      idle(20);
      commit(1'b0, 16'(cur_frame() + $urandom_range(2, 6)));
      n = 0;
      while (!cmt_valid) begin
        @(negedge clk);
        n++;
        if (n > 40) fail("stimulus: no cmt_valid");
      end
      grid_valid = 0;
      idle(20);
      read_reg(A_CMT_STATUS);
      wait_mid_frame();
      grid_on();
      wait_cmt_valid(40);
      wait_complete();
      grid_valid = 0;
      idle(100);
    end
  endtask

  // a soft reset written at every offset from the return of the grid, so that one of them starts
  // in the cycle of cmt_valid; the grid falls one cycle after dp_rst_n
  task automatic test_commit_reset_send();
    $display("commit: soft reset next to the sending cycle");
    tr_run = 1;
    idle(100);
    for (int k = 0; k < 8; k++) begin
      set_shadow(1'($urandom), $urandom_range(1, NTAPS), $urandom_range(0, 15));
      wait_mid_frame();
      grid_valid = 0;
      commit(1'b0, 16'(cur_frame() + 8));
      wait_mid_frame();
      grid_on();
      idle(k);
      write_now(A_CTRL, irq_on | 32'h0000_0001);
      fork
        begin
          logic [1:0] resp;
          take_b(resp);
        end
        begin
          while (dp_rst_n) @(negedge clk);
          @(negedge clk);
          grid_valid = 0;
        end
      join
      while (!dp_rst_n) @(negedge clk);
      idle(20);
      read_reg(A_CMT_STATUS);
      wait_mid_frame();
      grid_on();
      wait_cmt_valid(40);
      wait_complete();
    end
  endtask

  // an outage longer than half the frame-number space
  task automatic test_commit_long_outage();
    logic [15:0] f;
    $display("commit: outage of 40000 frames");
    set_shadow(1, 7, 6);
    wait_mid_frame();
    f = 16'(cur_frame() + 10);
    commit(1'b0, f);
    wait_cmt_valid(20);
    grid_valid = 0;
    repeat (40) begin
      idle(1000 * 4096 / P);
      read_reg(A_CMT_STATUS);
      read_reg(A_FRAME);
    end
    wait_mid_frame();
    if (16'(f - cur_frame()) >= 16'h8000)
      fail("stimulus: the outage is too short to wrap the comparison");
    read_reg(A_CMT_STATUS);
    grid_on();
    wait_cmt_valid(40);
    wait_complete();
    axi_write(A_IRQ_STATUS, 32'hffff_ffff);
  endtask

  // random commits with random outages and soft resets
  task automatic test_commit_random();
    int action;
    $display("commit: %0d random commits", RANDOM_COMMITS);
    wait_mid_frame();
    grid_on();
    idle(20);
    repeat (RANDOM_COMMITS) begin
      set_shadow(1'($urandom), $urandom_range(1, NTAPS), $urandom_range(0, 15));
      action = $urandom_range(0, 3);
      wait_mid_frame();
      commit(1'b0, 16'(cur_frame() + $urandom_range(0, 15) - 3));
      wait_cmt_valid(20);
      read_reg(A_CMT_STATUS);
      if (action == 1) begin
        idle($urandom_range(0, 4096 / P));
        grid_valid = 0;
        idle($urandom_range(0, 8) * 4096 / P + $urandom_range(0, 4096 / P));
        wait_mid_frame();
        grid_on();
        wait_cmt_valid(40);
      end else if (action == 2) begin
        idle($urandom_range(0, 4096 / P));
        fork
          axi_write(A_CTRL, irq_on | 32'h0000_0001);
          begin
            while (dp_rst_n) @(negedge clk);
            grid_valid = 0;
          end
        join
        idle($urandom_range(0, 2000));
        wait_mid_frame();
        grid_on();
        wait_cmt_valid(40);
      end
      wait_complete();
    end
    axi_write(A_IRQ_STATUS, 32'hffff_ffff);
  endtask

  // sequencer
  task automatic set_times(input int settle, input int cd, input int scan, input int tr,
                           input int cma, input int foe, input int cpr, input int fs,
                           input int rde);
    axi_write(A_SEQ_TO0, {16'(cd), 16'(settle)});
    axi_write(A_SEQ_TO1, {16'(tr), 16'(scan)});
    axi_write(A_SEQ_TO2, {16'(foe), 16'(cma)});
    axi_write(A_SEQ_TO3, {16'(fs), 16'(cpr)});
    axi_write(A_SEQ_TO4, {16'd4, 16'(rde)});
  endtask

  // waits for a state of the model outside a restart gap, reading STATUS meanwhile
  task automatic wait_state(input int state, input int limit);
    int deadline;
    deadline = edge_n + limit;
    while (model_state() != state || model_in_gap()) begin
      read_reg(A_STATUS);
      if (edge_n > deadline) begin
        fail($sformatf(
             "stimulus: state %0d not reached within %0d cycles, model at %0d",
             state,
             limit,
             model_state()
             ));
      end
    end
    read_reg(A_STATUS);
  endtask

  longint restarts_seen = 0;

  task automatic sync_restarts();
    restarts_seen = ctl_dpi_restart_events();
  endtask

  // waits for the next restart of the model and reads its record
  task automatic wait_restart(input int limit);
    int n = 0;
    while (ctl_dpi_restart_events() <= restarts_seen) begin
      @(negedge clk);
      n++;
      if (n > limit) fail($sformatf("stimulus: no restart within %0d cycles", limit));
    end
    restarts_seen++;
    read_reg(A_SEQ_INFO);
  endtask

  task automatic run_acquisition(input logic scan);
    sync_restarts();
    axi_write(A_CTRL, irq_on | (scan ? 32'h0000_0202 : 32'h0000_0002));
    wait_restart(20);
    axi_write(A_IRQ_STATUS, 32'hffff_ffff);
    wait_state(S_TRACK, 400000);
    idle(2);
    read_reg(A_IRQ_STATUS);
    read_reg(A_SEQ_INFO);
  endtask

  task automatic pulse_diverge();
    eqa_evt_diverge = 1;
    @(negedge clk);
    eqa_evt_diverge = 0;
  endtask

  task automatic pulse_lost();
    fs_evt_lost = 1;
    @(negedge clk);
    fs_evt_lost = 0;
  endtask

  task automatic wait_gear(input int limit);
    int n = 0;
    while (model_state() != S_TRACK || model_in_gap()) @(negedge clk);
    while (!seq_eqa_track) begin
      @(negedge clk);
      n++;
      if (n > limit) fail("stimulus: no tracking step in TRACK");
    end
  endtask

  task automatic test_gear();
    $display("sequencer: step-size gear");
    axi_write(A_CTRL, irq_on | 32'h0000_0004);
    axi_write(A_SEQ_TO4, {16'd2, 16'd0});
    axi_write(A_CTRL, irq_on | 32'h0000_0002);
    wait_gear(20000);
    pulse_lost();
    idle(2);

    // below the minimum dwell, and held back while the adaptation has not converged
    axi_write(A_SEQ_TO4, 32'd0);
    wait_gear(20000);
    axi_write(A_CTRL, irq_on | 32'h0000_0004);
    idle(2);
    hold_cma = 1;
    axi_write(A_CTRL, irq_on | 32'h0000_0002);
    while (model_state() != S_CMA) @(negedge clk);
    hold_cma = 0;
    while (model_state() != S_TRACK || model_in_gap()) @(negedge clk);
    hold_cma = 1;
    idle(600);
    hold_cma = 0;
    idle(2);
    axi_write(A_SEQ_TO4, {16'd4, 16'd0});
  endtask

  // a target written in IDLE and in TRACK
  task automatic test_cd_retarget();
    $display("sequencer: dispersion target written in TRACK");
    axi_write(A_CD_STEP, {16'd256, 16'd50});
    axi_write(A_SEQ_TO4, {16'd2, 16'd0});
    axi_write(A_CTRL, irq_on | 32'h0000_0004);
    axi_write(A_CD_TARGET, 32'd300);
    idle(2);
    axi_write(A_CTRL, irq_on | 32'h0000_0002);
    wait_state(S_TRACK, 64000);
    wait_gear(2000);
    cd_busy_len = 300;
    axi_write(A_CD_TARGET, 32'hffff_ff38);
    idle(2);
    while (cd_cnt > 0) @(negedge clk);
    wait_gear(2000);
    cd_busy_len = 20;
    axi_write(A_SEQ_TO4, {16'd4, 16'd0});
    axi_write(A_CD_TARGET, 32'd0);
    idle(2);
    while (cd_cnt > 0) @(negedge clk);
    if (cd_cycles == 0) fail("stimulus: state CD never reached");
  endtask

  // fe_nodata per cycle of SETTLE, from its first cycle after the restart gap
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

  // a start with fe_nodata at gap_nodata during the gap and then from the pattern
  task automatic settle_case(input string name, input int settle, input int los,
                             input bit gap_nodata);
    int k = 0;
    $display("sequencer: settle, %s", name);
    axi_write(A_SEQ_TO0, {16'd4, 16'(settle)});
    axi_write(A_LOS_CFG, los);
    fe_nodata = 0;
    idle(2);
    sync_restarts();
    fork
      axi_write(A_CTRL, irq_on | 32'h0000_0002);
      begin
        while (model_state() != S_SETTLE || !model_in_gap()) @(negedge clk);
        while (model_in_gap()) begin
          fe_nodata = gap_nodata;
          @(negedge clk);
        end
        while (model_state() == S_SETTLE) begin
          fe_nodata = (k < settle_pattern.size()) ? settle_pattern[k] : 1'b0;
          k++;
          if (k > 200000) fail($sformatf("stimulus: %s never left SETTLE", name));
          @(negedge clk);
        end
        fe_nodata = 0;
      end
    join
    wait_restart(10);
    settle_pattern.delete();
  endtask

  task automatic test_settle();
    // SETTLE_256 keeps the settle time at 256 cycles, so that the runs fall inside it at every P
    pattern_add(0, 200);
    pattern_add(1, 99);
    settle_case("run one short of LOS_CFG", SETTLE_256, 100, 0);

    pattern_add(0, 200);
    pattern_add(1, 100);
    settle_case("run of LOS_CFG", SETTLE_256, 100, 0);

    pattern_add(0, 200);
    pattern_add(1, 1000);
    settle_case("outage", SETTLE_256, 100, 0);

    pattern_add(1, 95);
    settle_case("run from the gap one short", SETTLE_256, 100, 1);

    pattern_add(1, 96);
    settle_case("run from the gap", SETTLE_256, 100, 1);

    pattern_add(0, 200);
    pattern_add(1, 1000);
    settle_case("outage without loss of signal", SETTLE_256, 0, 0);

    pattern_add(1, 10);
    settle_case("drops at the start without loss of signal", SETTLE_256, 0, 1);

    // the reset settle time of 2^13 symbols, and run length with 1 % single drops
    pattern_add(0, 1);
    pattern_drops(3000, 1, 1);
    settle_case("1 % single drops", 4, 256, 0);

    pattern_add(0, 1);
    pattern_drops(3000, 3, 99);
    settle_case("bursts shorter than LOS_CFG", SETTLE_256, 100, 0);

    // SETTLE of 0 and 1, where the minimum dwell and one unit set the length
    pattern_add(0, 40);
    settle_case("no settle time", 0, 100, 0);
    pattern_add(0, 40);
    settle_case("one unit", 1, 100, 0);

    axi_write(A_SEQ_TO0, {16'd4, 16'd1});
    axi_write(A_LOS_CFG, 100);
    wait_state(S_TRACK, 32000);
  endtask

  task automatic test_sequencer();
    $display("sequencer: QPSK acquisition");
    grid_valid = 0;
    set_shadow(0, NTAPS, 8);
    commit(1'b1, 16'd0);
    axi_write(A_CTRL, irq_on | 32'h0000_0004);
    axi_write(A_IRQ_STATUS, 32'hffff_ffff);
    set_times(1, 4, 8, 2, 2, 2, 2, 4, 2);
    cpr_delay = 0;
    run_acquisition(0);
    cpr_delay = 25;

    $display("sequencer: loss of frame lock");
    sync_restarts();
    @(negedge clk);
    pulse_lost();
    wait_restart(10);
    wait_state(S_TRACK, 16000);

    $display("sequencer: divergence cured and not cured");
    axi_write(A_EQA_CFG, {16'd1, 16'h4000});
    sync_restarts();
    pulse_diverge();
    idle(U - 1);
    pulse_diverge();
    idle(20);
    read_reg(A_STATUS);
    idle(U + 44);
    pulse_diverge();
    idle(U - 2);
    pulse_diverge();
    wait_restart(10);
    axi_write(A_EQA_CFG, {16'd16, 16'h4000});
    wait_state(S_TRACK, 16000);

    $display("sequencer: time-out in CMA");
    axi_write(A_IRQ_STATUS, 32'hffff_ffff);
    sync_restarts();
    hold_cma = 1;
    pulse_diverge();
    idle(30);
    pulse_diverge();
    wait_restart(10);
    axi_write(A_IRQ_STATUS, 32'hffff_ffff);
    wait_restart(2 * U + 20);
    idle(2);
    expect_length("CMA time-out", cma_last, 2);
    read_reg(A_IRQ_STATUS);
    hold_cma = 0;
    wait_state(S_TRACK, 32000);

    $display("sequencer: time-outs in FOE, CPR and FS");
    sync_restarts();
    hold_foe = 1;
    pulse_diverge();
    idle(5);
    pulse_diverge();
    wait_restart(10);
    wait_restart(3000);
    idle(2);
    expect_length("FOE time-out", foe_last, 2);
    hold_foe = 0;
    hold_cpr = 1;
    wait_restart(3000);
    idle(2);
    expect_length("CPR time-out", cpr_last, 2);
    hold_cpr = 0;
    hold_fs  = 1;

    // loss of frame lock ahead of lock is no fault in FS
    while (model_state() != S_FS) @(negedge clk);
    idle(20);
    pulse_lost();
    wait_restart(5000);
    idle(2);
    expect_length("FS time-out", fs_last, 4);
    hold_fs = 0;
    wait_state(S_TRACK, 32000);

    if (VARIANT == 0) begin
      $display("sequencer: time-out in CD and TR");
      cd_busy_len = 100000;
      sync_restarts();
      axi_write(A_CTRL, irq_on | 32'h0000_0002);
      wait_restart(10);
      wait_restart(4 * U + 600);
      cd_busy_len = 20;
    end
    sync_restarts();
    hold_tr = 1;
    axi_write(A_CTRL, irq_on | 32'h0000_0002);
    wait_restart(10);
    wait_restart(3000);
    idle(2);
    expect_length("TR time-out", tr_last, 2);
    hold_tr = 0;
    wait_state(S_TRACK, 32000);

    $display("sequencer: loss of signal");
    axi_write(A_LOS_CFG, 100);
    sync_restarts();
    axi_write(A_IRQ_STATUS, 32'hffff_ffff);
    fe_nodata = 1;
    idle(98);
    read_reg(A_STATUS);
    wait_restart(10);
    read_reg(A_STATUS);
    idle(600);
    fe_nodata = 0;
    idle(5);
    fe_nodata = 1;
    idle(150);
    read_reg(A_STATUS);
    fe_nodata = 0;
    while (model_state() == S_SETTLE) read_reg(A_STATUS);
    read_reg(A_STATUS);
    wait_state(S_TRACK, 32000);
    read_reg(A_IRQ_STATUS);

    test_settle();

    $display("sequencer: stop");
    axi_write(A_CTRL, irq_on | 32'h0000_0004);
    poll(A_STATUS, 100);

    $display("sequencer: 16QAM with RDE, %s", VARIANT == 0 ? "blind scan" : "campus");
    set_shadow(1, NTAPS, 8);
    grid_valid = 0;
    commit(1'b1, 16'd0);
    axi_write(A_CTRL, irq_on | 32'h0000_0004);
    run_acquisition(1);

    $display("sequencer: 16QAM skipping RDE at dwell 0");
    axi_write(A_CTRL, irq_on | 32'h0000_0004);
    axi_write(A_SEQ_TO4, 32'd0);
    run_acquisition(0);

    test_gear();
    if (VARIANT == 0) test_cd_retarget();

    $display("sequencer: soft reset while running");
    sync_restarts();
    axi_write(A_CTRL, irq_on | 32'h0000_0001);
    wait_restart(40);
    wait_state(S_TRACK, 64000);
    axi_write(A_CTRL, irq_on | 32'h0000_0004);
    set_shadow(0, NTAPS, 8);
    commit(1'b1, 16'd0);
    axi_write(A_CTRL, irq_on | 32'h0000_0004);
  endtask


  // low-SNR health condition
  localparam NVAR_GOOD = 16'd1024;  // 15 dB, MON_SNR 240
  localparam NVAR_LOW = 16'd16384;  // 3 dB, MON_SNR 48
  localparam NVAR_NEG = 16'hffff;  // -3 dB, MON_SNR -48
  localparam SNR_MIN_10DB = 160;

  task automatic set_health(input int snr_min, input int frames, input bit restart);
    axi_write(A_HEALTH, {7'd0, restart, 8'(frames), 16'(snr_min)});
    read_reg(A_HEALTH);
  endtask

  // waits for frame ticks of the model, each a cycle in which a new computed frame is registered
  task automatic wait_ticks(input int n);
    int k = 0;
    int n_cycles = 0;
    while (k < n) begin
      if (grid_valid && ctl_dpi_tick_pending()) k++;
      @(negedge clk);
      n_cycles++;
      if (n_cycles > (n + 2) * 4096 / P + 100) fail("stimulus: no frame tick");
    end
  endtask

  longint low_seen = 0;

  task automatic expect_low_events(input string what, input int count);
    if (ctl_dpi_low_events() - low_seen != count) begin
      fail($sformatf("stimulus: %s gave %0d low-SNR events, expected %0d", what,
                     ctl_dpi_low_events() - low_seen, count));
    end
    low_seen = ctl_dpi_low_events();
  endtask

  task automatic read_clear_low_snr();
    read_reg(A_IRQ_STATUS);
    axi_write(A_IRQ_STATUS, 32'(1 << I_LOW_SNR));
  endtask

  task automatic enter_track();
    while (model_state() != S_TRACK || model_in_gap()) begin
      read_reg(A_STATUS);
      if (model_state() == S_IDLE) axi_write(A_CTRL, irq_on | 32'h0000_0002);
    end
    if (!grid_valid) begin
      wait_mid_frame();
      grid_on();
    end
  endtask

  // the cycle of the event that a low tick makes next, found from the model
  task automatic wait_event_cycle(input int frames);
    int n = 0;
    while (!(model_state() == S_TRACK && !model_in_gap() && grid_valid && ctl_dpi_tick_pending() &&
             ctl_dpi_low_count() == frames - 1)) begin
      @(negedge clk);
      n++;
      if (n > (frames + 4) * 4096 / P + 1000) fail("stimulus: the low-SNR event cycle not found");
    end
  endtask

  // a CTRL pulse in the cycle of a low-SNR event; the tick follows a beat of a new frame by one
  // cycle, and the next beat is known from the transmitter model
  task automatic ctrl_meets_event(input string what, input logic [31:0] bits, input int restarts);
    longint restarts_before;
    logic [1:0] resp;
    $display("health: the event meets %s", what);
    set_health(SNR_MIN_10DB, 2, 1);
    dmap_sts_nvar_x = NVAR_LOW;
    enter_track();
    axi_write(A_IRQ_STATUS, 32'hffff_ffff);
    restarts_before = ctl_dpi_restart_events();
    low_seen = ctl_dpi_low_events();
    forever begin
      @(negedge clk);
      #1;
      if (model_state() == S_TRACK && !model_in_gap() && ctl_dpi_low_count() == 1 &&
          rate_acc + P >= W && frame_of(next_abs) != frame_of(last_abs))
        break;
    end
    write_now(A_CTRL, irq_on | bits);
    take_b(resp);
    idle(3);
    expect_low_events(what, 1);
    if (ctl_dpi_restart_events() - restarts_before != restarts) begin
      fail($sformatf("stimulus: %0d restarts beside %s, expected %0d",
                     ctl_dpi_restart_events() - restarts_before, what, restarts));
    end
    read_reg(A_IRQ_STATUS);
    read_reg(A_SEQ_INFO);
    read_reg(A_STATUS);
  endtask

  task automatic test_health();
    $display("health: reset value, access and the count in TRACK");
    axi_write(A_CTRL, irq_on | 32'h0000_0004);
    axi_write(A_IRQ_STATUS, 32'hffff_ffff);
    read_reg(A_HEALTH);
    axi_write(A_HEALTH, 32'hffff_ffff);
    read_reg(A_HEALTH);
    axi_write(A_SEQ_TO4, {16'd4, 16'd0});
    tr_run = 1;
    dmap_sts_nvar_x = NVAR_GOOD;
    dmap_sts_nvar_y = NVAR_GOOD;
    set_health(SNR_MIN_10DB, 3, 0);
    low_seen = ctl_dpi_low_events();
    enter_track();
    sync_restarts();
    wait_ticks(4);
    expect_low_events("a good SNR", 0);

    $display("health: two low frames, one good frame, three low frames");
    dmap_sts_nvar_x = NVAR_LOW;
    wait_ticks(2);
    dmap_sts_nvar_x = NVAR_GOOD;
    wait_ticks(1);
    if (ctl_dpi_low_count() != 0) fail("stimulus: a good frame left the count standing");
    expect_low_events("two low frames", 0);
    dmap_sts_nvar_y = NVAR_LOW;
    wait_ticks(3);
    idle(3);
    expect_low_events("three low frames", 1);
    read_reg(A_IRQ_STATUS);
    read_reg(A_SEQ_INFO);
    read_reg(A_STATUS);
    if (ctl_dpi_restart_events() != restarts_seen) fail("stimulus: a restart with RESTART_EN clear");

    $display("health: a held low SNR raises the event every FRAMES frames");
    axi_write(A_IRQ_STATUS, 32'(1 << I_LOW_SNR));
    wait_ticks(6);
    idle(3);
    expect_low_events("six more low frames", 2);
    read_reg(A_IRQ_STATUS);

    $display("health: the count clears without a grid");
    wait_ticks(2);
    grid_valid = 0;
    idle(5);
    wait_mid_frame();
    grid_on();
    wait_ticks(2);
    expect_low_events("a grid loss after two low frames", 0);
    wait_ticks(1);
    idle(3);
    expect_low_events("three low frames after the grid returned", 1);

    // a grid that returns with another numbering gives a tick in its first computed frame
    wait_ticks(1);
    grid_valid = 0;
    idle(5);
    wait_mid_frame();
    grid_on();
    grid_frame = 16'(grid_frame + 7);
    wait_ticks(2);
    expect_low_events("two ticks after a renumbered grid", 0);
    wait_ticks(1);
    idle(3);
    expect_low_events("the third tick after a renumbered grid", 1);

    // LOW_SNR is read and cleared after each case, so that a missed event shows in RDATA
    $display("health: FRAMES written at and below the count");
    axi_write(A_IRQ_STATUS, 32'(1 << I_LOW_SNR));
    set_health(SNR_MIN_10DB, 8, 0);
    wait_ticks(5);
    set_health(SNR_MIN_10DB, 3, 0);
    wait_ticks(1);
    idle(3);
    expect_low_events("FRAMES 3 written at a count of 5", 1);
    read_clear_low_snr();
    wait_ticks(2);
    expect_low_events("two low frames after the event", 0);
    read_clear_low_snr();
    wait_ticks(1);
    idle(3);
    expect_low_events("the third low frame after the event", 1);
    read_clear_low_snr();
    set_health(SNR_MIN_10DB, 0, 0);
    wait_ticks(3);
    set_health(SNR_MIN_10DB, 3, 0);
    wait_ticks(1);
    idle(3);
    expect_low_events("FRAMES 3 written at a count of 3", 1);
    read_clear_low_snr();
    set_health(SNR_MIN_10DB, 0, 0);
    wait_ticks(10);
    read_clear_low_snr();
    set_health(SNR_MIN_10DB, 8, 0);
    wait_ticks(1);
    idle(3);
    expect_low_events("FRAMES 8 written at a count of 10 run with FRAMES = 0", 1);
    read_clear_low_snr();

    // a good frame after the write clears the count without an event
    set_health(SNR_MIN_10DB, 0, 0);
    wait_ticks(5);
    dmap_sts_nvar_y = NVAR_GOOD;
    set_health(SNR_MIN_10DB, 3, 0);
    wait_ticks(1);
    if (ctl_dpi_low_count() != 0) fail("stimulus: a good frame left the count standing");
    expect_low_events("a good frame after FRAMES 3 written at a count of 5", 0);
    dmap_sts_nvar_y = NVAR_LOW;
    wait_ticks(2);
    expect_low_events("two low frames after a good one", 0);
    read_clear_low_snr();
    wait_ticks(1);
    idle(3);
    expect_low_events("three low frames after a good one", 1);
    read_clear_low_snr();

    $display("health: FRAMES = 0 and the saturation of the count");
    set_health(SNR_MIN_10DB, 0, 1);
    wait_ticks(260);
    expect_low_events("260 low frames with FRAMES = 0", 0);
    if (ctl_dpi_low_count() != 255) fail("stimulus: the count did not saturate");
    set_health(SNR_MIN_10DB, 255, 0);
    wait_ticks(1);
    idle(3);
    expect_low_events("a low frame at the saturated count with FRAMES = 255", 1);
    read_reg(A_IRQ_STATUS);
    axi_write(A_IRQ_STATUS, 32'(1 << I_LOW_SNR));

    $display("health: signed threshold, FRAMES = 1");
    dmap_sts_nvar_y = NVAR_GOOD;
    set_health(-32, 1, 0);
    wait_ticks(3);
    expect_low_events("MON_SNR 15 dB against -2 dB", 0);
    dmap_sts_nvar_x = NVAR_NEG;
    wait_ticks(3);
    idle(3);
    expect_low_events("MON_SNR -3 dB against -2 dB, FRAMES = 1", 3);
    dmap_sts_nvar_x = 16'd0;
    dmap_sts_nvar_y = 16'd0;
    set_health(32'h7fff, 2, 0);
    wait_ticks(3);
    expect_low_events("MON_SNR 0x7fff at SNR_MIN 0x7fff", 0);
    axi_write(A_IRQ_STATUS, 32'hffff_ffff);

    $display("health: restart from CMA");
    dmap_sts_nvar_x = NVAR_LOW;
    dmap_sts_nvar_y = NVAR_GOOD;
    set_health(SNR_MIN_10DB, 3, 1);
    sync_restarts();
    wait_restart(6 * 4096 / P + 100);
    idle(3);
    expect_low_events("three low frames with RESTART_EN", 1);
    read_reg(A_IRQ_STATUS);
    read_reg(A_SEQ_INFO);

    // back in TRACK the count starts from zero, so the next event needs FRAMES ticks again
    enter_track();
    wait_ticks(2);
    expect_low_events("two low frames after the restart", 0);
    wait_restart(2 * 4096 / P + 100);
    idle(3);
    expect_low_events("a second restart", 1);

    $display("health: the count clears outside TRACK");
    enter_track();
    wait_ticks(2);
    sync_restarts();
    pulse_lost();
    wait_restart(10);
    enter_track();
    wait_ticks(2);
    expect_low_events("two low frames after a loss of frame lock", 0);
    wait_restart(2 * 4096 / P + 100);
    read_reg(A_SEQ_INFO);
    idle(3);
    expect_low_events("the third low frame", 1);

    $display("health: the event meets a loss of frame lock in one cycle");
    set_health(SNR_MIN_10DB, 2, 1);
    enter_track();
    axi_write(A_IRQ_STATUS, 32'hffff_ffff);
    sync_restarts();
    wait_event_cycle(2);
    fs_evt_lost = 1;
    @(negedge clk);
    fs_evt_lost = 0;
    wait_restart(10);
    idle(3);
    expect_low_events("the event beside a loss of frame lock", 1);
    read_reg(A_IRQ_STATUS);
    read_reg(A_SEQ_INFO);

    $display("health: the event meets an uncured divergence in one cycle");
    enter_track();
    axi_write(A_IRQ_STATUS, 32'hffff_ffff);
    sync_restarts();
    // the first pulse of the pair one frame ahead, inside the window of 16 units
    wait_event_cycle(1);
    idle(2);
    pulse_diverge();
    wait_event_cycle(2);
    eqa_evt_diverge = 1;
    @(negedge clk);
    eqa_evt_diverge = 0;
    wait_restart(10);
    idle(3);
    read_reg(A_IRQ_STATUS);
    read_reg(A_SEQ_INFO);

    $display("health: the event without RESTART_EN beside a loss of frame lock");
    set_health(SNR_MIN_10DB, 2, 0);
    enter_track();
    axi_write(A_IRQ_STATUS, 32'hffff_ffff);
    sync_restarts();
    low_seen = ctl_dpi_low_events();
    wait_event_cycle(2);
    fs_evt_lost = 1;
    @(negedge clk);
    fs_evt_lost = 0;
    wait_restart(10);
    idle(3);
    expect_low_events("the event beside a loss of frame lock", 1);
    read_reg(A_IRQ_STATUS);
    read_reg(A_SEQ_INFO);

    // a W1P bit of CTRL pulses two cycles after a write placed with no delay
    ctrl_meets_event("ACQ_STOP", 32'h0000_0004, 0);
    ctrl_meets_event("ACQ_START", 32'h0000_0002, 1);
    ctrl_meets_event("a soft reset", 32'h0000_0001, 1);

    dmap_sts_nvar_x = 0;
    dmap_sts_nvar_y = 0;
    axi_write(A_HEALTH, 32'h0008_0000);
    grid_valid = 0;
    axi_write(A_CTRL, irq_on | 32'h0000_0004);
    axi_write(A_IRQ_STATUS, 32'hffff_ffff);
  endtask

  // soft reset length, retrigger and the port around it
  task automatic test_soft_reset_timing();
    logic [1:0] resp;
    $display("soft reset: length, retrigger and port");
    irq_on = 32'h0000_0100;
    axi_write(A_IRQ_ENABLE, IRQ_MASK);
    axi_write(A_CTRL, irq_on);
    axi_write_strb(A_CTRL, 32'h0000_0001, 4'h1, resp);
    while (!dp_rst_n) @(negedge clk);
    idle(2);

    // the port stays open and a second write restarts the count
    max_delay = 1;
    axi_write_strb(A_CTRL, 32'h0000_0001, 4'h1, resp);
    read_reg(A_STATUS);
    axi_write_strb(A_CTRL, 32'h0000_0001, 4'h1, resp);
    axi_write(A_SCRATCH, scratch(32'h0000_0777));
    read_reg(A_SCRATCH);
    if (dp_rst_n) fail("stimulus: the register traffic was not inside the soft reset");
    while (!dp_rst_n) read_reg(A_STATUS);
    max_delay = 3;
    read_reg(A_STATUS);

    // a write completing in the first cycle after the reset
    max_delay = 0;
    fork
      axi_write(A_CTRL, irq_on | 32'h0000_0001);
      begin
        while (dp_rst_n) @(negedge clk);
        while (!dp_rst_n) @(negedge clk);
        write_now(A_SCRATCH, scratch(32'h0000_0abc));
        take_b(resp);
      end
    join
    max_delay = 3;
    read_reg(A_SCRATCH);
    read_reg(A_IRQ_STATUS);
    axi_write(A_IRQ_STATUS, 32'hffff_ffff);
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
    read_all();
  endtask

  initial begin
    ctl_dpi_new(P, VARIANT);
    #2;
    rst_n = 0;
    build_table();
    apply_reset(5);
    release_reset_and_probe(0);

    if (SEND_RESET) begin
      test_commit_reset_send();
      $display("%0d cycles compared with the model", checked_cycles);
      $display("TEST PASSED");
      $finish;
    end
    if (GRID_DROP) begin
      test_commit_grid_drop();
      $display("%0d cycles compared with the model", checked_cycles);
      $display("TEST PASSED");
      $finish;
    end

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

    test_commit_basic();
    test_commit_outage_short();
    test_commit_overdue();
    test_commit_soft_reset();
    test_commit_random();
    if (LONG_OUTAGE) test_commit_long_outage();
    test_commit_immediate();

    test_sequencer();
    test_health();

    test_reset_mid_transfer(0);
    test_reset_mid_transfer(1);
    test_reset_mid_transfer(2);

    $display("%0d cycles compared with the model", checked_cycles);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    #60000000;
    $fatal(1, "time limit");
  end

endmodule
