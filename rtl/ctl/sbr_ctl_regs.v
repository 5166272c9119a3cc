`include "sbr_defs.vh"

module sbr_ctl_regs #(
    parameter P = 8,
    parameter VARIANT = 0,
    parameter NTAPS = 15,
    parameter IRQ_N = 14,
    parameter [2*`SBR_SHIFT_W-1:0] STEPS_RESET = 8'ha6
) (
    input clk,
    input rst_n,

    // register access
    input reg_wr_en,
    input [9:0] reg_wr_addr,
    input [`SBR_AXIL_DW-1:0] reg_wr_data,
    input [`SBR_AXIL_DW/8-1:0] reg_wr_strb,
    output reg_wr_err,
    input [9:0] reg_rd_addr,
    output reg [`SBR_AXIL_DW-1:0] reg_rd_data,
    output reg reg_rd_err,

    // control actions
    output dp_rst_n,
    output dp_release,
    output ctl_soft_rst,
    output ctl_acq_start,
    output ctl_acq_stop,
    output ctl_cnt_clear,
    output ctl_scan_en,
    output ctl_cd_retarget,

    // unit configuration
    output [4*`SBR_SKEW_INT_W-1:0] ctl_fe_skew_int,
    output [4*`SBR_SKEW_FRAC_W-1:0] ctl_fe_skew_frac,
    output [`SBR_SHIFT_W-1:0] ctl_fe_dc_shift,
    output ctl_fe_gs_en,
    output [`SBR_SHIFT_W-1:0] ctl_fe_gs_shift,
    output [15:0] ctl_los_len,
    output [`SBR_CD_W-1:0] ctl_cd_target,
    output [`SBR_CD_W-1:0] ctl_cd_step_max,
    output [15:0] ctl_cd_step_gap,
    output [`SBR_CD_W-1:0] ctl_scan_start,
    output [`SBR_CD_W-1:0] ctl_scan_stop,
    output [`SBR_CD_W-1:0] ctl_scan_step,
    output [15:0] ctl_scan_dwell,
    output [`SBR_SHIFT_W-1:0] ctl_tr_kp,
    output [`SBR_SHIFT_W-1:0] ctl_tr_ki,
    output [15:0] ctl_eqa_div_thresh,
    output [15:0] ctl_div_window,
    output [4:0] ctl_foe_log2n,
    output [`SBR_SHIFT_W-1:0] ctl_foe_fine_shift,
    output [2:0] ctl_cpr_slip_n,
    output [3:0] ctl_fs_lock_n,
    output [3:0] ctl_fs_unlock_n,
    output [16*10-1:0] ctl_seq_times,
    output [15:0] ctl_health_snr_min,
    output [7:0] ctl_health_frames,
    output ctl_health_restart_en,

    // commit request
    input grid_valid,
    input cs_pending,
    output req_valid,
    output req_imm,
    output [`SBR_FRW-1:0] req_frame,
    output req_mod,
    output [`SBR_NTAP_W-1:0] req_ntaps,
    output [2*`SBR_SHIFT_W-1:0] req_steps,

    // commit status
    input cs_sent,
    input cs_late,
    input cs_overdue,
    input [3:0] cs_acks,
    input [`SBR_FRW-1:0] cs_frame,
    input [`SBR_FRW-1:0] cs_applied_frame,
    input cs_applied_valid,
    input cs_applied_imm,
    input act_mod,
    input [`SBR_NTAP_W-1:0] act_ntaps,
    input [2*`SBR_SHIFT_W-1:0] act_steps,

    // status
    input [3:0] seq_state,
    input [3:0] seq_cause,
    input [3:0] seq_from,
    input [3:0] seq_to,
    input [15:0] seq_restarts,
    input tr_sts_lock,
    input eqa_sts_converged,
    input foe_sts_coarse_done,
    input cpr_sts_lock,
    input fs_sts_lock,
    input fs_sts_frnum_ok,
    input cdg_sts_busy,
    input cdg_sts_scan_busy,
    input cdg_sts_scan_done,
    input fe_nodata,
    input mon_los,
    input [`SBR_FRW-1:0] frm_current,
    input frm_seen,
    input frm_counting,

    // counters and monitors
    input [4*`SBR_CNTW-1:0] fe_sts_ovr_count,
    input [31:0] mon_nodata_count,
    input [15:0] mon_swap_count,
    input [`SBR_CNTW-1:0] eqa_sts_rollback_count,
    input [`SBR_CNTW-1:0] eqa_sts_sing_count,
    input [`SBR_CNTW-1:0] cpr_sts_slip_count,
    input [`SBR_CNTW-1:0] fs_sts_check_fail,
    input [11:0] fs_sts_pol_skew,
    input grid_swap,
    input grid_conj,
    input [1:0] grid_quad_x,
    input [1:0] grid_quad_y,
    input [31:0] mon_nvar,
    input [31:0] mon_snr,
    input [31:0] mon_cd,
    input [31:0] mon_foe,
    input [31:0] mon_tr,
    input [15:0] mon_err_power,

    // interrupts
    input [IRQ_N-1:0] irq_events,
    output irq
);

  localparam DW = `SBR_AXIL_DW;
  localparam [4:0] DP_RST_CYCLES = 5'd16;
  localparam IRQ_DP_RST_DONE = 12;
  localparam IRQ_SCAN_DONE = 11;

  // campus has no dispersion or scan hardware, so those fields read zero and ignore writes
  localparam [0:0] METRO = (VARIANT == 0);

  // scan dwell of 2^14 symbols
  localparam integer SCAN_DWELL = 16384 / P;

  // 1024 cycles before the tracking step at every P
  localparam integer TRACK_DWELL = P / 2;

  // word addresses
  localparam [9:0] A_ID = 10'h000;
  localparam [9:0] A_BUILD = 10'h001;
  localparam [9:0] A_CTRL = 10'h002;
  localparam [9:0] A_FE_SKEW_INT = 10'h004;
  localparam [9:0] A_FE_SKEW_FRAC = 10'h005;
  localparam [9:0] A_FE_CFG = 10'h006;
  localparam [9:0] A_LOS_CFG = 10'h007;
  localparam [9:0] A_CD_TARGET = 10'h008;
  localparam [9:0] A_CD_STEP = 10'h009;
  localparam [9:0] A_SCAN_RANGE = 10'h00a;
  localparam [9:0] A_SCAN_STEP = 10'h00b;
  localparam [9:0] A_TR_CFG = 10'h00c;
  localparam [9:0] A_EQA_CFG = 10'h00d;
  localparam [9:0] A_FOE_CFG = 10'h00e;
  localparam [9:0] A_CPR_FS_CFG = 10'h00f;
  localparam [9:0] A_SEQ_TO0 = 10'h010;
  localparam [9:0] A_SEQ_TO1 = 10'h011;
  localparam [9:0] A_SEQ_TO2 = 10'h012;
  localparam [9:0] A_SEQ_TO3 = 10'h013;
  localparam [9:0] A_SEQ_TO4 = 10'h014;
  localparam [9:0] A_HEALTH = 10'h015;
  localparam [9:0] A_SHADOW = 10'h020;
  localparam [9:0] A_COMMIT = 10'h021;
  localparam [9:0] A_CMT_STATUS = 10'h022;
  localparam [9:0] A_CMT_APPLIED = 10'h023;
  localparam [9:0] A_ACTIVE = 10'h024;
  localparam [9:0] A_STATUS = 10'h040;
  localparam [9:0] A_FRAME = 10'h041;
  localparam [9:0] A_SEQ_INFO = 10'h042;
  localparam [9:0] A_FS_STATUS = 10'h043;
  localparam [9:0] A_CNT_OVR_X = 10'h048;
  localparam [9:0] A_CNT_OVR_Y = 10'h049;
  localparam [9:0] A_CNT_NODATA = 10'h04a;
  localparam [9:0] A_CNT_EQA = 10'h04b;
  localparam [9:0] A_CNT_CPR_FS = 10'h04c;
  localparam [9:0] A_CNT_SWAP = 10'h04d;
  localparam [9:0] A_MON_NVAR = 10'h050;
  localparam [9:0] A_MON_SNR = 10'h051;
  localparam [9:0] A_MON_CD = 10'h052;
  localparam [9:0] A_MON_FOE = 10'h053;
  localparam [9:0] A_MON_TR = 10'h054;
  localparam [9:0] A_MON_EQA = 10'h055;
  localparam [9:0] A_IRQ_STATUS = 10'h060;
  localparam [9:0] A_IRQ_ENABLE = 10'h061;

  // writable bits and reset values
  localparam [DW-1:0] M_CTRL = METRO ? 32'h0000_0300 : 32'h0000_0100;
  localparam [DW-1:0] M_FE_SKEW_INT = 32'h3f3f_3f3f;
  localparam [DW-1:0] M_FE_SKEW_FRAC = 32'h1f1f_1f1f;
  localparam [DW-1:0] M_FE_CFG = 32'h0000_0f1f;
  localparam [DW-1:0] M_HALF = 32'h0000_ffff;
  localparam [DW-1:0] M_FULL = 32'hffff_ffff;
  localparam [DW-1:0] M_CD_TARGET = M_HALF;
  localparam [DW-1:0] M_CD_SCAN = METRO ? M_FULL : 32'd0;
  localparam [DW-1:0] M_SEQ_TO0 = METRO ? M_FULL : 32'h0000_ffff;
  localparam [DW-1:0] M_SEQ_TO1 = METRO ? M_FULL : 32'hffff_0000;
  localparam [DW-1:0] M_TR_CFG = 32'h0000_0f0f;
  localparam [DW-1:0] M_FOE_CFG = 32'h0000_0f1f;
  localparam [DW-1:0] M_CPR_FS_CFG = 32'h0000_ff07;
  localparam [DW-1:0] M_SHADOW = 32'h00ff_3f01;
  localparam [DW-1:0] M_COMMIT = 32'h0001_ffff;
  localparam [DW-1:0] M_HEALTH = 32'h01ff_ffff;
  localparam [DW-1:0] M_IRQ_ALL = {{(DW - IRQ_N) {1'b0}}, {IRQ_N{1'b1}}};
  localparam [DW-1:0] M_IRQ = METRO ? M_IRQ_ALL : M_IRQ_ALL & ~(32'd1 << IRQ_SCAN_DONE);

  localparam [DW-1:0] R_FE_CFG = 32'h0000_021a;
  localparam [DW-1:0] R_LOS_CFG = 32'd256;
  localparam [DW-1:0] R_CD_STEP = METRO ? {16'd256, 16'd50} : 32'd0;
  localparam [DW-1:0] R_SCAN_RANGE = METRO ? {16'h1388, 16'hec78} : 32'd0;
  localparam [DW-1:0] R_SCAN_STEP = METRO ? {SCAN_DWELL[15:0], 16'd170} : 32'd0;
  localparam [DW-1:0] R_TR_CFG = 32'h0000_0903;
  localparam [DW-1:0] R_EQA_CFG = {16'd16, 16'h8000};
  localparam [DW-1:0] R_FOE_CFG = 32'h0000_0610;
  localparam [DW-1:0] R_CPR_FS_CFG = 32'h0000_4303;
  localparam [DW-1:0] R_SEQ_TO0 = METRO ? {16'd256, 16'd4} : {16'd0, 16'd4};
  localparam [DW-1:0] R_SEQ_TO1 = METRO ? {16'd32, 16'd2048} : {16'd32, 16'd0};
  localparam [DW-1:0] R_SEQ_TO2 = {16'd128, 16'd128};
  localparam [DW-1:0] R_SEQ_TO3 = {16'd64, 16'd64};
  localparam [DW-1:0] R_SEQ_TO4 = {TRACK_DWELL[15:0], 16'd0};
  localparam [DW-1:0] R_HEALTH = {8'd0, 8'd8, 16'd0};
  localparam [DW-1:0] R_SHADOW = {8'd0, STEPS_RESET, 2'd0, NTAPS[5:0], 8'd0};

  localparam [DW-1:0] ID_VALUE = 32'h5342_0100;
  localparam [DW-1:0] BUILD_VALUE = {10'd0, NTAPS[5:0], 7'd0, VARIANT[0], P[7:0]};

  reg [DW-1:0] ctrl_q;
  reg [DW-1:0] skew_int_q;
  reg [DW-1:0] skew_frac_q;
  reg [DW-1:0] fe_cfg_q;
  reg [DW-1:0] los_cfg_q;
  reg [DW-1:0] cd_target_q;
  reg [DW-1:0] cd_step_q;
  reg [DW-1:0] scan_range_q;
  reg [DW-1:0] scan_step_q;
  reg [DW-1:0] tr_cfg_q;
  reg [DW-1:0] eqa_cfg_q;
  reg [DW-1:0] foe_cfg_q;
  reg [DW-1:0] cpr_fs_cfg_q;
  reg [DW-1:0] seq_to0_q;
  reg [DW-1:0] seq_to1_q;
  reg [DW-1:0] seq_to2_q;
  reg [DW-1:0] seq_to3_q;
  reg [DW-1:0] seq_to4_q;
  reg [DW-1:0] health_q;
  reg [DW-1:0] shadow_q;
  reg [DW-1:0] commit_q;
  reg [DW-1:0] irq_status_q;
  reg [DW-1:0] irq_enable_q;
  reg soft_rst_q;
  reg acq_start_q;
  reg acq_stop_q;
  reg cnt_clear_q;
  reg [4:0] dp_count_q;
  reg dp_rst_n_q;
  reg dp_done_q;
  reg irq_q;

  wire [DW-1:0] byte_mask = {
    {8{reg_wr_strb[3]}}, {8{reg_wr_strb[2]}}, {8{reg_wr_strb[1]}}, {8{reg_wr_strb[0]}}
  };
  wire [DW-1:0] set_bits = reg_wr_data & byte_mask;
  wire [9:0] wr_word = reg_wr_addr;
  wire [9:0] rd_word = reg_rd_addr;

  function [DW-1:0] merge;
    input [DW-1:0] old;
    input [DW-1:0] data;
    input [DW-1:0] mask;
    begin
      merge = (old & ~mask) | (data & mask);
    end
  endfunction

  // write decode
  reg wr_ro;
  reg wr_mapped;
  always @(*) begin
    wr_ro = 1'b0;
    wr_mapped = 1'b1;
    case (wr_word)
      A_ID, A_BUILD, A_CMT_STATUS, A_CMT_APPLIED, A_ACTIVE, A_STATUS, A_FRAME, A_SEQ_INFO,
      A_FS_STATUS, A_CNT_OVR_X, A_CNT_OVR_Y, A_CNT_NODATA, A_CNT_EQA, A_CNT_CPR_FS, A_CNT_SWAP,
      A_MON_NVAR, A_MON_SNR, A_MON_CD, A_MON_FOE, A_MON_TR, A_MON_EQA:
      wr_ro = 1'b1;
      A_CTRL, A_FE_SKEW_INT, A_FE_SKEW_FRAC, A_FE_CFG, A_LOS_CFG, A_CD_TARGET, A_CD_STEP,
      A_SCAN_RANGE, A_SCAN_STEP, A_TR_CFG, A_EQA_CFG, A_FOE_CFG, A_CPR_FS_CFG, A_SEQ_TO0,
      A_SEQ_TO1, A_SEQ_TO2, A_SEQ_TO3, A_SEQ_TO4, A_HEALTH, A_SHADOW, A_COMMIT, A_IRQ_STATUS,
      A_IRQ_ENABLE:
      wr_ro = 1'b0;
      default: wr_mapped = 1'b0;
    endcase
  end

  // commit acceptance
  wire [DW-1:0] commit_merged = merge(commit_q, reg_wr_data, byte_mask & M_COMMIT);
  wire commit_imm = commit_merged[16];
  wire commit_write = reg_wr_en & (wr_word == A_COMMIT);
  wire commit_ok = commit_imm ? ~grid_valid : ~cs_pending;
  wire wr_ok = reg_wr_en & wr_mapped & ~wr_ro & (~commit_write | commit_ok);

  assign reg_wr_err = ~wr_mapped | wr_ro | (commit_write & ~commit_ok);
  assign req_valid = commit_write & commit_ok;
  assign req_imm = commit_imm;
  assign req_frame = commit_merged[15:0];
  assign req_mod = shadow_q[0];
  assign req_ntaps = shadow_q[13:8];
  assign req_steps = shadow_q[23:16];

  // configuration registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_q <= {DW{1'b0}};
      skew_int_q <= {DW{1'b0}};
      skew_frac_q <= {DW{1'b0}};
      fe_cfg_q <= R_FE_CFG;
      los_cfg_q <= R_LOS_CFG;
      cd_target_q <= {DW{1'b0}};
      cd_step_q <= R_CD_STEP;
      scan_range_q <= R_SCAN_RANGE;
      scan_step_q <= R_SCAN_STEP;
      tr_cfg_q <= R_TR_CFG;
      eqa_cfg_q <= R_EQA_CFG;
      foe_cfg_q <= R_FOE_CFG;
      cpr_fs_cfg_q <= R_CPR_FS_CFG;
      seq_to0_q <= R_SEQ_TO0;
      seq_to1_q <= R_SEQ_TO1;
      seq_to2_q <= R_SEQ_TO2;
      seq_to3_q <= R_SEQ_TO3;
      seq_to4_q <= R_SEQ_TO4;
      health_q <= R_HEALTH;
      shadow_q <= R_SHADOW;
      commit_q <= {DW{1'b0}};
      irq_enable_q <= {DW{1'b0}};
    end else if (wr_ok) begin
      case (wr_word)
        A_CTRL: ctrl_q <= merge(ctrl_q, reg_wr_data, byte_mask & M_CTRL);
        A_FE_SKEW_INT: skew_int_q <= merge(skew_int_q, reg_wr_data, byte_mask & M_FE_SKEW_INT);
        A_FE_SKEW_FRAC: skew_frac_q <= merge(skew_frac_q, reg_wr_data, byte_mask & M_FE_SKEW_FRAC);
        A_FE_CFG: fe_cfg_q <= merge(fe_cfg_q, reg_wr_data, byte_mask & M_FE_CFG);
        A_LOS_CFG: los_cfg_q <= merge(los_cfg_q, reg_wr_data, byte_mask & M_HALF);
        A_CD_TARGET: cd_target_q <= merge(cd_target_q, reg_wr_data, byte_mask & M_CD_TARGET);
        A_CD_STEP: cd_step_q <= merge(cd_step_q, reg_wr_data, byte_mask & M_CD_SCAN);
        A_SCAN_RANGE: scan_range_q <= merge(scan_range_q, reg_wr_data, byte_mask & M_CD_SCAN);
        A_SCAN_STEP: scan_step_q <= merge(scan_step_q, reg_wr_data, byte_mask & M_CD_SCAN);
        A_TR_CFG: tr_cfg_q <= merge(tr_cfg_q, reg_wr_data, byte_mask & M_TR_CFG);
        A_EQA_CFG: eqa_cfg_q <= merge(eqa_cfg_q, reg_wr_data, byte_mask);
        A_FOE_CFG: foe_cfg_q <= merge(foe_cfg_q, reg_wr_data, byte_mask & M_FOE_CFG);
        A_CPR_FS_CFG: cpr_fs_cfg_q <= merge(cpr_fs_cfg_q, reg_wr_data, byte_mask & M_CPR_FS_CFG);
        A_SEQ_TO0: seq_to0_q <= merge(seq_to0_q, reg_wr_data, byte_mask & M_SEQ_TO0);
        A_SEQ_TO1: seq_to1_q <= merge(seq_to1_q, reg_wr_data, byte_mask & M_SEQ_TO1);
        A_SEQ_TO2: seq_to2_q <= merge(seq_to2_q, reg_wr_data, byte_mask);
        A_SEQ_TO3: seq_to3_q <= merge(seq_to3_q, reg_wr_data, byte_mask);
        A_SEQ_TO4: seq_to4_q <= merge(seq_to4_q, reg_wr_data, byte_mask);
        A_HEALTH: health_q <= merge(health_q, reg_wr_data, byte_mask & M_HEALTH);
        A_SHADOW: shadow_q <= merge(shadow_q, reg_wr_data, byte_mask & M_SHADOW);
        A_COMMIT: commit_q <= commit_merged;
        A_IRQ_ENABLE: irq_enable_q <= merge(irq_enable_q, reg_wr_data, byte_mask & M_IRQ);
        default: ;
      endcase
    end
  end

  // control pulses
  wire ctrl_write = wr_ok & (wr_word == A_CTRL);
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      soft_rst_q  <= 1'b0;
      acq_start_q <= 1'b0;
      acq_stop_q  <= 1'b0;
      cnt_clear_q <= 1'b0;
    end else begin
      soft_rst_q  <= ctrl_write & set_bits[0];
      acq_start_q <= ctrl_write & set_bits[1];
      acq_stop_q  <= ctrl_write & set_bits[2];
      cnt_clear_q <= ctrl_write & set_bits[3];
    end
  end

  // datapath soft reset
  wire soft_rst_go = ctrl_write & set_bits[0];
  assign dp_release = ~dp_rst_n_q & ~soft_rst_go & (dp_count_q <= 5'd1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dp_count_q <= 5'd0;
      dp_rst_n_q <= 1'b0;
      dp_done_q  <= 1'b0;
    end else begin
      dp_done_q <= dp_release & (dp_count_q == 5'd1);
      if (soft_rst_go) begin
        dp_count_q <= DP_RST_CYCLES;
        dp_rst_n_q <= 1'b0;
      end else if (dp_release) begin
        dp_count_q <= 5'd0;
        dp_rst_n_q <= 1'b1;
      end else if (dp_count_q != 5'd0) begin
        dp_count_q <= dp_count_q - 1'b1;
      end
    end
  end

  // interrupts
  wire [DW-1:0] irq_events_w = {{(DW - IRQ_N) {1'b0}}, irq_events};
  wire [DW-1:0] irq_dp_done = {
    {(DW - IRQ_DP_RST_DONE - 1) {1'b0}}, dp_done_q, {IRQ_DP_RST_DONE{1'b0}}
  };
  wire [DW-1:0] irq_set = (irq_events_w | irq_dp_done) & M_IRQ;
  wire [DW-1:0] irq_clear = (wr_ok & (wr_word == A_IRQ_STATUS)) ? (set_bits & M_IRQ) : {DW{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= {DW{1'b0}};
      irq_q <= 1'b0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
      irq_q <= ctrl_q[8] & (|(irq_status_q & irq_enable_q));
    end
  end

  // read decode
  always @(*) begin
    reg_rd_err  = 1'b0;
    reg_rd_data = {DW{1'b0}};
    case (rd_word)
      A_ID: reg_rd_data = ID_VALUE;
      A_BUILD: reg_rd_data = BUILD_VALUE;
      A_CTRL: reg_rd_data = ctrl_q;
      A_FE_SKEW_INT: reg_rd_data = skew_int_q;
      A_FE_SKEW_FRAC: reg_rd_data = skew_frac_q;
      A_FE_CFG: reg_rd_data = fe_cfg_q;
      A_LOS_CFG: reg_rd_data = los_cfg_q;
      A_CD_TARGET: reg_rd_data = cd_target_q;
      A_CD_STEP: reg_rd_data = cd_step_q;
      A_SCAN_RANGE: reg_rd_data = scan_range_q;
      A_SCAN_STEP: reg_rd_data = scan_step_q;
      A_TR_CFG: reg_rd_data = tr_cfg_q;
      A_EQA_CFG: reg_rd_data = eqa_cfg_q;
      A_FOE_CFG: reg_rd_data = foe_cfg_q;
      A_CPR_FS_CFG: reg_rd_data = cpr_fs_cfg_q;
      A_SEQ_TO0: reg_rd_data = seq_to0_q;
      A_SEQ_TO1: reg_rd_data = seq_to1_q;
      A_SEQ_TO2: reg_rd_data = seq_to2_q;
      A_SEQ_TO3: reg_rd_data = seq_to3_q;
      A_SEQ_TO4: reg_rd_data = seq_to4_q;
      A_HEALTH: reg_rd_data = health_q;
      A_SHADOW: reg_rd_data = shadow_q;
      A_COMMIT: reg_rd_data = commit_q;
      A_CMT_STATUS:
      reg_rd_data = {8'd0, cs_acks, cs_overdue, cs_late, cs_sent, cs_pending, cs_frame};
      A_CMT_APPLIED: reg_rd_data = {14'd0, cs_applied_imm, cs_applied_valid, cs_applied_frame};
      A_ACTIVE: reg_rd_data = {8'd0, act_steps, 2'd0, act_ntaps, 7'd0, act_mod};
      A_STATUS:
      reg_rd_data = {
        11'd0,
        ~dp_rst_n_q,
        mon_los,
        fe_nodata,
        cdg_sts_scan_done & METRO,
        cdg_sts_scan_busy & METRO,
        cdg_sts_busy & METRO,
        grid_valid,
        fs_sts_frnum_ok,
        fs_sts_lock,
        cpr_sts_lock,
        foe_sts_coarse_done,
        eqa_sts_converged,
        tr_sts_lock,
        4'd0,
        seq_state
      };
      A_FRAME: reg_rd_data = {14'd0, frm_counting, frm_seen, frm_current};
      A_SEQ_INFO: reg_rd_data = {seq_restarts, 4'd0, seq_to, seq_from, seq_cause};
      A_FS_STATUS:
      reg_rd_data = {
        8'd0, grid_quad_y & {2{grid_valid}}, grid_quad_x & {2{grid_valid}}, 2'd0,
        grid_conj & grid_valid, grid_swap & grid_valid, 4'd0, fs_sts_pol_skew
      };
      A_CNT_OVR_X: reg_rd_data = fe_sts_ovr_count[31:0];
      A_CNT_OVR_Y: reg_rd_data = fe_sts_ovr_count[63:32];
      A_CNT_NODATA: reg_rd_data = mon_nodata_count;
      A_CNT_EQA: reg_rd_data = {eqa_sts_sing_count, eqa_sts_rollback_count};
      A_CNT_CPR_FS: reg_rd_data = {fs_sts_check_fail, cpr_sts_slip_count};
      A_CNT_SWAP: reg_rd_data = {16'd0, mon_swap_count & {16{METRO}}};
      A_MON_NVAR: reg_rd_data = mon_nvar;
      A_MON_SNR: reg_rd_data = mon_snr;
      A_MON_CD: reg_rd_data = mon_cd & {DW{METRO}};
      A_MON_FOE: reg_rd_data = mon_foe;
      A_MON_TR: reg_rd_data = mon_tr;
      A_MON_EQA: reg_rd_data = {16'd0, mon_err_power};
      A_IRQ_STATUS: reg_rd_data = irq_status_q;
      A_IRQ_ENABLE: reg_rd_data = irq_enable_q;
      default: reg_rd_err = 1'b1;
    endcase
  end

  // outputs
  assign dp_rst_n = dp_rst_n_q;
  assign ctl_soft_rst = soft_rst_q;
  assign ctl_acq_start = acq_start_q;
  assign ctl_acq_stop = acq_stop_q;
  assign ctl_cnt_clear = cnt_clear_q;
  assign ctl_scan_en = ctrl_q[9];

  // a dispersion target written after acquisition is stepped to at once
  reg cd_retarget_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cd_retarget_q <= 1'b0;
    end else begin
      cd_retarget_q <= METRO & wr_ok & (wr_word == A_CD_TARGET);
    end
  end

  assign ctl_cd_retarget = cd_retarget_q;
  assign ctl_fe_skew_int = {
    skew_int_q[29:24], skew_int_q[21:16], skew_int_q[13:8], skew_int_q[5:0]
  };
  assign ctl_fe_skew_frac = {
    skew_frac_q[28:24], skew_frac_q[20:16], skew_frac_q[12:8], skew_frac_q[4:0]
  };
  assign ctl_fe_dc_shift = fe_cfg_q[3:0];
  assign ctl_fe_gs_en = fe_cfg_q[4];
  assign ctl_fe_gs_shift = fe_cfg_q[11:8];
  assign ctl_los_len = los_cfg_q[15:0];
  assign ctl_cd_target = cd_target_q[15:0];
  assign ctl_cd_step_max = cd_step_q[15:0];
  assign ctl_cd_step_gap = cd_step_q[31:16];
  assign ctl_scan_start = scan_range_q[15:0];
  assign ctl_scan_stop = scan_range_q[31:16];
  assign ctl_scan_step = scan_step_q[15:0];
  assign ctl_scan_dwell = scan_step_q[31:16];
  assign ctl_tr_kp = tr_cfg_q[3:0];
  assign ctl_tr_ki = tr_cfg_q[11:8];
  assign ctl_eqa_div_thresh = eqa_cfg_q[15:0];
  assign ctl_div_window = eqa_cfg_q[31:16];
  assign ctl_foe_log2n = foe_cfg_q[4:0];
  assign ctl_foe_fine_shift = foe_cfg_q[11:8];
  assign ctl_cpr_slip_n = cpr_fs_cfg_q[2:0];
  assign ctl_fs_lock_n = cpr_fs_cfg_q[11:8];
  assign ctl_fs_unlock_n = cpr_fs_cfg_q[15:12];
  assign ctl_seq_times = {
    seq_to4_q[31:16],
    seq_to4_q[15:0],
    seq_to3_q[31:16],
    seq_to3_q[15:0],
    seq_to2_q[31:16],
    seq_to2_q[15:0],
    seq_to1_q[31:16],
    seq_to1_q[15:0],
    seq_to0_q[31:16],
    seq_to0_q[15:0]
  };
  assign ctl_health_snr_min = health_q[15:0];
  assign ctl_health_frames = health_q[23:16];
  assign ctl_health_restart_en = health_q[24];
  assign irq = irq_q;

endmodule
