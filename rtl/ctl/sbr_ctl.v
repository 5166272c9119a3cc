`include "sbr_defs.vh"

module sbr_ctl #(
    parameter P = 8,
    parameter VARIANT = 0,
    parameter NTAPS = 15
) (
    input clk,
    input rst_n,

    // axi4-lite slave
    input [`SBR_AXIL_AW-1:0] s_axil_awaddr,
    input [2:0] s_axil_awprot,
    input s_axil_awvalid,
    output s_axil_awready,
    input [`SBR_AXIL_DW-1:0] s_axil_wdata,
    input [`SBR_AXIL_DW/8-1:0] s_axil_wstrb,
    input s_axil_wvalid,
    output s_axil_wready,
    output [1:0] s_axil_bresp,
    output s_axil_bvalid,
    input s_axil_bready,
    input [`SBR_AXIL_AW-1:0] s_axil_araddr,
    input [2:0] s_axil_arprot,
    input s_axil_arvalid,
    output s_axil_arready,
    output [`SBR_AXIL_DW-1:0] s_axil_rdata,
    output [1:0] s_axil_rresp,
    output s_axil_rvalid,
    input s_axil_rready,
    output irq,

    // datapath reset
    output dp_rst_n,

    // front end
    output [4*`SBR_SKEW_INT_W-1:0] ctl_fe_skew_int,
    output [4*`SBR_SKEW_FRAC_W-1:0] ctl_fe_skew_frac,
    output [`SBR_SHIFT_W-1:0] ctl_fe_dc_shift,
    output ctl_fe_gs_en,
    output [`SBR_SHIFT_W-1:0] ctl_fe_gs_shift,
    output ctl_fe_ovr_clear,
    input fe_nodata,
    input [4*`SBR_CNTW-1:0] fe_sts_ovr_count,

    // dispersion
    output [`SBR_CD_W-1:0] ctl_cd_target,
    output [`SBR_CD_W-1:0] ctl_cd_step_max,
    output [15:0] ctl_cd_step_gap,
    output [`SBR_CD_W-1:0] ctl_scan_start,
    output [`SBR_CD_W-1:0] ctl_scan_stop,
    output [`SBR_CD_W-1:0] ctl_scan_step,
    output [15:0] ctl_scan_dwell,
    output seq_cd_load,
    output seq_scan_go,
    input [`SBR_CD_W-1:0] cdg_sts_cd_current,
    input cdg_sts_busy,
    input cdg_sts_scan_busy,
    input cdg_sts_scan_done,
    input [`SBR_CD_W-1:0] cdg_sts_scan_best,
    input cdc_swap_ack,

    // timing recovery
    output [`SBR_SHIFT_W-1:0] ctl_tr_kp,
    output [`SBR_SHIFT_W-1:0] ctl_tr_ki,
    output seq_tr_en,
    input tr_valid,
    input [`SBR_IDXW-1:0] tr_index,
    input tr_sts_lock,
    input [`SBR_FREQ_W-1:0] tr_sts_freq,

    // adaptation
    output [`SBR_MODE_W-1:0] seq_eqa_mode,
    output seq_eqa_init,
    output seq_eqa_track,
    output [15:0] ctl_eqa_div_thresh,
    input [15:0] eqa_sts_err_power,
    input eqa_sts_converged,
    input [`SBR_CNTW-1:0] eqa_sts_rollback_count,
    input [`SBR_CNTW-1:0] eqa_sts_sing_count,
    input eqa_evt_diverge,
    input eqa_evt_sing,

    // frequency offset
    output seq_foe_go,
    output seq_foe_fine_en,
    output [4:0] ctl_foe_log2n,
    output [`SBR_SHIFT_W-1:0] ctl_foe_fine_shift,
    input [`SBR_FREQ_W-1:0] foe_sts_freq,
    input foe_sts_coarse_done,

    // carrier phase
    output seq_cpr_en,
    output [2:0] ctl_cpr_slip_n,
    input cpr_sts_lock,
    input [`SBR_CNTW-1:0] cpr_sts_slip_count,
    input cpr_evt_slip,

    // frame sync
    output seq_fs_en,
    output [3:0] ctl_fs_lock_n,
    output [3:0] ctl_fs_unlock_n,
    input fs_sts_lock,
    input fs_sts_frnum_ok,
    input [`SBR_CNTW-1:0] fs_sts_check_fail,
    input fs_evt_lost,
    input [11:0] fs_sts_pol_skew,
    input grid_valid,
    input [`SBR_IDXW-1:0] grid_start,
    input [`SBR_FRW-1:0] grid_frame,
    input grid_swap,
    input grid_conj,
    input [1:0] grid_quad_x,
    input [1:0] grid_quad_y,

    // demapper
    input [15:0] dmap_sts_nvar_x,
    input [15:0] dmap_sts_nvar_y,

    // commit
    output cmt_valid,
    output cmt_now,
    output [`SBR_FRW-1:0] cmt_frame,
    output cmt_mod,
    output [`SBR_NTAP_W-1:0] cmt_ntaps,
    output [`SBR_SHIFT_W-1:0] cmt_mu,
    output [`SBR_SHIFT_W-1:0] cmt_mu_track,
    input eq_cmt_ack,
    input eqa_cmt_ack,
    input cpr_cmt_ack,
    input dmap_cmt_ack
);

  localparam IRQ_N = 15;

  // step sizes after reset, tracking in the upper half
  localparam integer MU_ACQ = 6 + $clog2(P / 8);
  localparam [`SBR_SHIFT_W-1:0] MU_ACQ_RESET = MU_ACQ[`SBR_SHIFT_W-1:0];
  localparam [`SBR_SHIFT_W-1:0] MU_TRACK_RESET = 4'd10;
  localparam [2*`SBR_SHIFT_W-1:0] STEPS_RESET = {MU_TRACK_RESET, MU_ACQ_RESET};
  localparam WORDW = `SBR_AXIL_AW - 2;

  // frame numbers use offset bits [27:12] only
  localparam FRAME_OFFW = 28;

  // register access
  wire reg_wr_en;
  wire [WORDW-1:0] reg_wr_addr;
  wire [`SBR_AXIL_DW-1:0] reg_wr_data;
  wire [`SBR_AXIL_DW/8-1:0] reg_wr_strb;
  wire reg_wr_err;
  wire [WORDW-1:0] reg_rd_addr;
  wire [`SBR_AXIL_DW-1:0] reg_rd_data;
  wire reg_rd_err;

  // control actions
  wire dp_release;
  wire ctl_soft_rst;
  wire ctl_acq_start;
  wire ctl_acq_stop;
  wire ctl_cnt_clear;
  wire ctl_scan_en;
  wire ctl_cd_retarget;
  wire [`SBR_CD_W-1:0] reg_cd_step_max;
  wire seq_cd_direct;
  wire [15:0] ctl_los_len;
  wire [15:0] ctl_div_window;
  wire [16*10-1:0] ctl_seq_times;
  wire [15:0] ctl_health_snr_min;
  wire [7:0] ctl_health_frames;
  wire ctl_health_restart_en;

  // commit
  wire req_valid;
  wire req_imm;
  wire [`SBR_FRW-1:0] req_frame;
  wire req_mod;
  wire [`SBR_NTAP_W-1:0] req_ntaps;
  wire [2*`SBR_SHIFT_W-1:0] req_steps;
  wire cs_pending;
  wire cs_sent;
  wire cs_late;
  wire cs_overdue;
  wire [3:0] cs_acks;
  wire [`SBR_FRW-1:0] cs_frame;
  wire [`SBR_FRW-1:0] cs_applied_frame;
  wire cs_applied_valid;
  wire cs_applied_imm;
  wire act_mod;
  wire [`SBR_NTAP_W-1:0] act_ntaps;
  wire [2*`SBR_SHIFT_W-1:0] act_steps;
  wire [2*`SBR_SHIFT_W-1:0] cmt_steps;
  wire evt_cmt_done;
  wire evt_cmt_late;
  wire evt_cmt_overdue;

  // frame tracking
  wire [`SBR_FRW-1:0] frm_current;
  wire [`SBR_FRW-1:0] frm_lead;
  wire frm_known;
  wire frm_seen;
  wire frm_counting;
  wire frm_tick;

  // sequencer
  wire [3:0] seq_state;
  wire seq_tracking;
  wire [3:0] seq_cause;
  wire [3:0] seq_from;
  wire [3:0] seq_to;
  wire [15:0] seq_restarts;
  wire evt_locked;
  wire evt_restart;
  wire evt_timeout;

  // monitors
  wire [31:0] mon_nodata_count;
  wire [15:0] mon_swap_count;
  wire mon_los;
  wire mon_los_event;
  wire mon_outage;
  wire mon_scan_done_event;
  wire mon_pol_skew_event;
  wire [31:0] mon_nvar;
  wire [31:0] mon_snr;
  wire [31:0] mon_cd;
  wire [31:0] mon_foe;
  wire [31:0] mon_tr;
  wire [15:0] mon_err_power;
  wire mon_low_snr;
  wire mon_low_snr_event;

  // bit 12 is the end of a soft reset, set inside the register file
  wire [IRQ_N-1:0] irq_events = {
    mon_low_snr_event,
    mon_pol_skew_event,
    1'b0,
    mon_scan_done_event,
    cpr_evt_slip,
    eqa_evt_sing,
    eqa_evt_diverge,
    mon_los_event,
    fs_evt_lost,
    evt_timeout,
    evt_restart,
    evt_locked,
    evt_cmt_overdue,
    evt_cmt_late,
    evt_cmt_done
  };

  wire unused_inputs = ^{s_axil_awprot, s_axil_arprot, tr_index[31:28], grid_start[31:28]};

  assign ctl_fe_ovr_clear = ctl_cnt_clear;
  assign cmt_mu = cmt_steps[`SBR_SHIFT_W-1:0];
  assign cmt_mu_track = cmt_steps[2*`SBR_SHIFT_W-1:`SBR_SHIFT_W];

  // loads made during acquisition go to the target in one step
  assign ctl_cd_step_max = seq_cd_direct ? {`SBR_CD_W{1'b0}} : reg_cd_step_max;

  sbr_ctl_axil u_axil (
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
      .reg_wr_en(reg_wr_en),
      .reg_wr_addr(reg_wr_addr),
      .reg_wr_data(reg_wr_data),
      .reg_wr_strb(reg_wr_strb),
      .reg_wr_err(reg_wr_err),
      .reg_rd_addr(reg_rd_addr),
      .reg_rd_data(reg_rd_data),
      .reg_rd_err(reg_rd_err)
  );

  sbr_ctl_regs #(
      .P(P),
      .VARIANT(VARIANT),
      .NTAPS(NTAPS),
      .IRQ_N(IRQ_N),
      .STEPS_RESET(STEPS_RESET)
  ) u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .reg_wr_en(reg_wr_en),
      .reg_wr_addr(reg_wr_addr),
      .reg_wr_data(reg_wr_data),
      .reg_wr_strb(reg_wr_strb),
      .reg_wr_err(reg_wr_err),
      .reg_rd_addr(reg_rd_addr),
      .reg_rd_data(reg_rd_data),
      .reg_rd_err(reg_rd_err),
      .dp_rst_n(dp_rst_n),
      .dp_release(dp_release),
      .ctl_soft_rst(ctl_soft_rst),
      .ctl_acq_start(ctl_acq_start),
      .ctl_acq_stop(ctl_acq_stop),
      .ctl_cnt_clear(ctl_cnt_clear),
      .ctl_scan_en(ctl_scan_en),
      .ctl_cd_retarget(ctl_cd_retarget),
      .ctl_fe_skew_int(ctl_fe_skew_int),
      .ctl_fe_skew_frac(ctl_fe_skew_frac),
      .ctl_fe_dc_shift(ctl_fe_dc_shift),
      .ctl_fe_gs_en(ctl_fe_gs_en),
      .ctl_fe_gs_shift(ctl_fe_gs_shift),
      .ctl_los_len(ctl_los_len),
      .ctl_cd_target(ctl_cd_target),
      .ctl_cd_step_max(reg_cd_step_max),
      .ctl_cd_step_gap(ctl_cd_step_gap),
      .ctl_scan_start(ctl_scan_start),
      .ctl_scan_stop(ctl_scan_stop),
      .ctl_scan_step(ctl_scan_step),
      .ctl_scan_dwell(ctl_scan_dwell),
      .ctl_tr_kp(ctl_tr_kp),
      .ctl_tr_ki(ctl_tr_ki),
      .ctl_eqa_div_thresh(ctl_eqa_div_thresh),
      .ctl_div_window(ctl_div_window),
      .ctl_foe_log2n(ctl_foe_log2n),
      .ctl_foe_fine_shift(ctl_foe_fine_shift),
      .ctl_cpr_slip_n(ctl_cpr_slip_n),
      .ctl_fs_lock_n(ctl_fs_lock_n),
      .ctl_fs_unlock_n(ctl_fs_unlock_n),
      .ctl_seq_times(ctl_seq_times),
      .ctl_health_snr_min(ctl_health_snr_min),
      .ctl_health_frames(ctl_health_frames),
      .ctl_health_restart_en(ctl_health_restart_en),
      .grid_valid(grid_valid),
      .cs_pending(cs_pending),
      .req_valid(req_valid),
      .req_imm(req_imm),
      .req_frame(req_frame),
      .req_mod(req_mod),
      .req_ntaps(req_ntaps),
      .req_steps(req_steps),
      .cs_sent(cs_sent),
      .cs_late(cs_late),
      .cs_overdue(cs_overdue),
      .cs_acks(cs_acks),
      .cs_frame(cs_frame),
      .cs_applied_frame(cs_applied_frame),
      .cs_applied_valid(cs_applied_valid),
      .cs_applied_imm(cs_applied_imm),
      .act_mod(act_mod),
      .act_ntaps(act_ntaps),
      .act_steps(act_steps),
      .seq_state(seq_state),
      .seq_cause(seq_cause),
      .seq_from(seq_from),
      .seq_to(seq_to),
      .seq_restarts(seq_restarts),
      .tr_sts_lock(tr_sts_lock),
      .eqa_sts_converged(eqa_sts_converged),
      .foe_sts_coarse_done(foe_sts_coarse_done),
      .cpr_sts_lock(cpr_sts_lock),
      .fs_sts_lock(fs_sts_lock),
      .fs_sts_frnum_ok(fs_sts_frnum_ok),
      .cdg_sts_busy(cdg_sts_busy),
      .cdg_sts_scan_busy(cdg_sts_scan_busy),
      .cdg_sts_scan_done(cdg_sts_scan_done),
      .fe_nodata(fe_nodata),
      .mon_los(mon_los),
      .frm_current(frm_current),
      .frm_seen(frm_seen),
      .frm_counting(frm_counting),
      .fe_sts_ovr_count(fe_sts_ovr_count),
      .mon_nodata_count(mon_nodata_count),
      .mon_swap_count(mon_swap_count),
      .eqa_sts_rollback_count(eqa_sts_rollback_count),
      .eqa_sts_sing_count(eqa_sts_sing_count),
      .cpr_sts_slip_count(cpr_sts_slip_count),
      .fs_sts_check_fail(fs_sts_check_fail),
      .fs_sts_pol_skew(fs_sts_pol_skew),
      .grid_swap(grid_swap),
      .grid_conj(grid_conj),
      .grid_quad_x(grid_quad_x),
      .grid_quad_y(grid_quad_y),
      .mon_nvar(mon_nvar),
      .mon_snr(mon_snr),
      .mon_cd(mon_cd),
      .mon_foe(mon_foe),
      .mon_tr(mon_tr),
      .mon_err_power(mon_err_power),
      .irq_events(irq_events),
      .irq(irq)
  );

  sbr_ctl_frame #(
      .P(P),
      .OFFW(FRAME_OFFW)
  ) u_frame (
      .clk(clk),
      .rst_n(rst_n),
      .tr_valid(tr_valid),
      .tr_index(tr_index[FRAME_OFFW-1:0]),
      .grid_valid(grid_valid),
      .grid_start(grid_start[FRAME_OFFW-1:0]),
      .grid_frame(grid_frame),
      .frm_current(frm_current),
      .frm_lead(frm_lead),
      .frm_known(frm_known),
      .frm_seen(frm_seen),
      .frm_counting(frm_counting),
      .frm_tick(frm_tick)
  );

  sbr_ctl_commit #(
      .NTAPS(NTAPS),
      .STEPS_RESET(STEPS_RESET)
  ) u_commit (
      .clk(clk),
      .rst_n(rst_n),
      .req_valid(req_valid),
      .req_imm(req_imm),
      .req_frame(req_frame),
      .req_mod(req_mod),
      .req_ntaps(req_ntaps),
      .req_steps(req_steps),
      .grid_valid(grid_valid),
      .frm_current(frm_current),
      .frm_lead(frm_lead),
      .frm_known(frm_known),
      .frm_counting(frm_counting),
      .dp_rst_n(dp_rst_n),
      .dp_release(dp_release),
      .eq_cmt_ack(eq_cmt_ack),
      .eqa_cmt_ack(eqa_cmt_ack),
      .cpr_cmt_ack(cpr_cmt_ack),
      .dmap_cmt_ack(dmap_cmt_ack),
      .cmt_valid(cmt_valid),
      .cmt_now(cmt_now),
      .cmt_frame(cmt_frame),
      .cmt_mod(cmt_mod),
      .cmt_ntaps(cmt_ntaps),
      .cmt_steps(cmt_steps),
      .cs_pending(cs_pending),
      .cs_sent(cs_sent),
      .cs_late(cs_late),
      .cs_overdue(cs_overdue),
      .cs_acks(cs_acks),
      .cs_frame(cs_frame),
      .cs_applied_frame(cs_applied_frame),
      .cs_applied_valid(cs_applied_valid),
      .cs_applied_imm(cs_applied_imm),
      .act_mod(act_mod),
      .act_ntaps(act_ntaps),
      .act_steps(act_steps),
      .evt_done(evt_cmt_done),
      .evt_late(evt_cmt_late),
      .evt_overdue(evt_cmt_overdue)
  );

  sbr_ctl_seq #(
      .P(P),
      .VARIANT(VARIANT)
  ) u_seq (
      .clk(clk),
      .rst_n(rst_n),
      .dp_rst_n(dp_rst_n),
      .ctl_acq_start(ctl_acq_start),
      .ctl_acq_stop(ctl_acq_stop),
      .ctl_soft_rst(ctl_soft_rst),
      .ctl_cnt_clear(ctl_cnt_clear),
      .imm_restart(req_valid & req_imm),
      .ctl_scan_en(ctl_scan_en),
      .ctl_cd_retarget(ctl_cd_retarget),
      .act_mod(act_mod),
      .ctl_seq_times(ctl_seq_times),
      .ctl_div_window(ctl_div_window),
      .mon_los_event(mon_los_event),
      .mon_outage(mon_outage),
      .mon_low_snr(mon_low_snr),
      .ctl_health_restart_en(ctl_health_restart_en),
      .fe_nodata(fe_nodata),
      .cdg_sts_busy(cdg_sts_busy),
      .cdg_sts_scan_done(cdg_sts_scan_done),
      .tr_sts_lock(tr_sts_lock),
      .eqa_sts_converged(eqa_sts_converged),
      .foe_sts_coarse_done(foe_sts_coarse_done),
      .cpr_sts_lock(cpr_sts_lock),
      .fs_sts_lock(fs_sts_lock),
      .fs_sts_frnum_ok(fs_sts_frnum_ok),
      .fs_evt_lost(fs_evt_lost),
      .eqa_evt_diverge(eqa_evt_diverge),
      .eqa_evt_sing(eqa_evt_sing),
      .seq_cd_load(seq_cd_load),
      .seq_scan_go(seq_scan_go),
      .seq_tr_en(seq_tr_en),
      .seq_eqa_mode(seq_eqa_mode),
      .seq_eqa_track(seq_eqa_track),
      .seq_eqa_init(seq_eqa_init),
      .seq_foe_go(seq_foe_go),
      .seq_foe_fine_en(seq_foe_fine_en),
      .seq_cpr_en(seq_cpr_en),
      .seq_fs_en(seq_fs_en),
      .seq_cd_direct(seq_cd_direct),
      .seq_state(seq_state),
      .seq_tracking(seq_tracking),
      .seq_cause(seq_cause),
      .seq_from(seq_from),
      .seq_to(seq_to),
      .seq_restarts(seq_restarts),
      .evt_locked(evt_locked),
      .evt_restart(evt_restart),
      .evt_timeout(evt_timeout)
  );

  sbr_ctl_mon u_mon (
      .clk(clk),
      .rst_n(rst_n),
      .ctl_cnt_clear(ctl_cnt_clear),
      .ctl_los_len(ctl_los_len),
      .fe_nodata(fe_nodata),
      .cdc_swap_ack(cdc_swap_ack),
      .cdg_sts_scan_done(cdg_sts_scan_done),
      .fs_sts_pol_skew(fs_sts_pol_skew),
      .cdg_sts_cd_current(cdg_sts_cd_current),
      .cdg_sts_scan_best(cdg_sts_scan_best),
      .tr_sts_freq(tr_sts_freq),
      .foe_sts_freq(foe_sts_freq),
      .eqa_sts_err_power(eqa_sts_err_power),
      .dmap_sts_nvar_x(dmap_sts_nvar_x),
      .dmap_sts_nvar_y(dmap_sts_nvar_y),
      .frm_tick(frm_tick),
      .grid_valid(grid_valid),
      .seq_tracking(seq_tracking),
      .ctl_health_snr_min(ctl_health_snr_min),
      .ctl_health_frames(ctl_health_frames),
      .mon_nodata_count(mon_nodata_count),
      .mon_swap_count(mon_swap_count),
      .mon_los(mon_los),
      .mon_los_event(mon_los_event),
      .mon_outage(mon_outage),
      .mon_scan_done_event(mon_scan_done_event),
      .mon_pol_skew_event(mon_pol_skew_event),
      .mon_nvar(mon_nvar),
      .mon_snr(mon_snr),
      .mon_cd(mon_cd),
      .mon_foe(mon_foe),
      .mon_tr(mon_tr),
      .mon_err_power(mon_err_power),
      .mon_low_snr(mon_low_snr),
      .mon_low_snr_event(mon_low_snr_event)
  );

endmodule
