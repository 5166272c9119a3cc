`include "sbr_defs.vh"

module sbr_top #(
    parameter P = 8,
    parameter VARIANT = 0
) (
    input clk,
    input rst_n,

    // adc lanes
    input [2*P*`SBR_ADC_W-1:0] adc_xi,
    input [2*P*`SBR_ADC_W-1:0] adc_xq,
    input [2*P*`SBR_ADC_W-1:0] adc_yi,
    input [2*P*`SBR_ADC_W-1:0] adc_yq,
    input adc_valid,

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

    // llr stream
    output [P*48-1:0] m_axis_tdata,
    output m_axis_tvalid,
    output m_axis_tlast,
    output [`SBR_TUSER_W-1:0] m_axis_tuser,

    output irq
);

  localparam W = P + 1;
  localparam NTAPS = (VARIANT == 0) ? 15 : 31;
  localparam SLW = 2 * P * `SBR_SW;
  localparam BLW = 2 * W * `SBR_SW;
  localparam YLW = W * `SBR_YW;

  // resets
  wire core_rst_n;
  wire dp_rst_n;

  // front end
  wire [4*`SBR_SKEW_INT_W-1:0] ctl_fe_skew_int;
  wire [4*`SBR_SKEW_FRAC_W-1:0] ctl_fe_skew_frac;
  wire [`SBR_SHIFT_W-1:0] ctl_fe_dc_shift;
  wire ctl_fe_gs_en;
  wire [`SBR_SHIFT_W-1:0] ctl_fe_gs_shift;
  wire ctl_fe_ovr_clear;
  wire fe_valid;
  wire [SLW-1:0] fe_xi;
  wire [SLW-1:0] fe_xq;
  wire [SLW-1:0] fe_yi;
  wire [SLW-1:0] fe_yq;
  wire fe_nodata;
  wire [4*`SBR_CNTW-1:0] fe_sts_ovr_count;

  // dispersion
  wire [`SBR_CD_W-1:0] ctl_cd_target;
  wire [`SBR_CD_W-1:0] ctl_cd_step_max;
  wire [15:0] ctl_cd_step_gap;
  wire [`SBR_CD_W-1:0] ctl_scan_start;
  wire [`SBR_CD_W-1:0] ctl_scan_stop;
  wire [`SBR_CD_W-1:0] ctl_scan_step;
  wire [15:0] ctl_scan_dwell;
  wire seq_cd_load;
  wire seq_scan_go;
  wire cdc_swap_ack;
  wire [`SBR_CD_W-1:0] cdg_sts_cd_current;
  wire cdg_sts_busy;
  wire cdg_sts_scan_busy;
  wire cdg_sts_scan_done;
  wire [`SBR_CD_W-1:0] cdg_sts_scan_best;

  // timing recovery input
  wire pre_valid;
  wire [SLW-1:0] pre_xi;
  wire [SLW-1:0] pre_xq;
  wire [SLW-1:0] pre_yi;
  wire [SLW-1:0] pre_yq;

  // timing recovery
  wire [`SBR_SHIFT_W-1:0] ctl_tr_kp;
  wire [`SBR_SHIFT_W-1:0] ctl_tr_ki;
  wire seq_tr_en;
  wire tr_valid;
  wire [`SBR_IDXW-1:0] tr_index;
  wire [BLW-1:0] tr_xi;
  wire [BLW-1:0] tr_xq;
  wire [BLW-1:0] tr_yi;
  wire [BLW-1:0] tr_yq;
  wire tr_tone_valid;
  wire [`SBR_TONE_W-1:0] tr_tone_mag;
  wire tr_sts_lock;
  wire [`SBR_FREQ_W-1:0] tr_sts_freq;

  // equalizer
  wire [4*NTAPS*2*`SBR_TAPW-1:0] eqa_taps;
  wire eqa_taps_load;
  wire eq_valid;
  wire [`SBR_IDXW-1:0] eq_index;
  wire [YLW-1:0] eq_xi;
  wire [YLW-1:0] eq_xq;
  wire [YLW-1:0] eq_yi;
  wire [YLW-1:0] eq_yq;
  wire [7:0] eq_tapset;

  // adaptation
  wire [`SBR_MODE_W-1:0] seq_eqa_mode;
  wire seq_eqa_init;
  wire seq_eqa_track;
  wire [15:0] ctl_eqa_div_thresh;
  wire [15:0] eqa_sts_err_power;
  wire eqa_sts_converged;
  wire [`SBR_CNTW-1:0] eqa_sts_rollback_count;
  wire [`SBR_CNTW-1:0] eqa_sts_sing_count;
  wire eqa_evt_diverge;
  wire eqa_evt_sing;

  // frequency offset
  wire seq_foe_go;
  wire seq_foe_fine_en;
  wire [4:0] ctl_foe_log2n;
  wire [`SBR_SHIFT_W-1:0] ctl_foe_fine_shift;
  wire foe_valid;
  wire [`SBR_IDXW-1:0] foe_index;
  wire [YLW-1:0] foe_xi;
  wire [YLW-1:0] foe_xq;
  wire [YLW-1:0] foe_yi;
  wire [YLW-1:0] foe_yq;
  wire [W*`SBR_PHW-1:0] foe_phase;
  wire [`SBR_FREQ_W-1:0] foe_sts_freq;
  wire foe_sts_coarse_done;

  // carrier phase
  wire seq_cpr_en;
  wire [2:0] ctl_cpr_slip_n;
  wire cpr_valid;
  wire [`SBR_IDXW-1:0] cpr_index;
  wire [YLW-1:0] cpr_xi;
  wire [YLW-1:0] cpr_xq;
  wire [YLW-1:0] cpr_yi;
  wire [YLW-1:0] cpr_yq;
  wire cpr_fb_valid;
  wire [`SBR_IDXW-1:0] cpr_fb_index;
  wire [YLW-1:0] cpr_fb_xi;
  wire [YLW-1:0] cpr_fb_xq;
  wire [YLW-1:0] cpr_fb_yi;
  wire [YLW-1:0] cpr_fb_yq;
  wire cpr_phase_valid;
  wire [`SBR_PHW-1:0] cpr_phase_x;
  wire [`SBR_PHW-1:0] cpr_phase_y;
  wire cpr_sts_lock;
  wire [`SBR_CNTW-1:0] cpr_sts_slip_count;
  wire cpr_evt_slip;

  // frame sync and grid
  wire seq_fs_en;
  wire [3:0] ctl_fs_lock_n;
  wire [3:0] ctl_fs_unlock_n;
  wire fs_valid;
  wire [`SBR_IDXW-1:0] fs_index;
  wire [YLW-1:0] fs_xi;
  wire [YLW-1:0] fs_xq;
  wire [YLW-1:0] fs_yi;
  wire [YLW-1:0] fs_yq;
  wire grid_valid;
  wire grid_load;
  wire [`SBR_IDXW-1:0] grid_start;
  wire [`SBR_FRW-1:0] grid_frame;
  wire grid_swap;
  wire grid_conj;
  wire [1:0] grid_quad_x;
  wire [1:0] grid_quad_y;
  wire fs_sts_lock;
  wire fs_sts_frnum_ok;
  wire [`SBR_CNTW-1:0] fs_sts_check_fail;
  wire fs_evt_lost;
  wire [11:0] fs_sts_pol_skew;

  // polarization alignment
  wire fs_align_req;
  wire [3:0] fs_align_skew;
  wire eqa_align_ack;
  wire [`SBR_IDXW-1:0] eqa_align_index;

  // demapper
  wire [15:0] dmap_sts_nvar_x;
  wire [15:0] dmap_sts_nvar_y;

  // commit
  wire cmt_valid;
  wire cmt_now;
  wire [`SBR_FRW-1:0] cmt_frame;
  wire cmt_mod;
  wire [`SBR_NTAP_W-1:0] cmt_ntaps;
  wire [`SBR_SHIFT_W-1:0] cmt_mu;
  wire [`SBR_SHIFT_W-1:0] cmt_mu_track;
  wire eq_cmt_ack;
  wire eqa_cmt_ack;
  wire cpr_cmt_ack;
  wire dmap_cmt_ack;

  sbr_rst_sync u_rst_sync (
      .clk(clk),
      .rst_n(rst_n),
      .rst_n_sync(core_rst_n)
  );

  sbr_ctl #(
      .P(P),
      .VARIANT(VARIANT),
      .NTAPS(NTAPS)
  ) u_ctl (
      .clk(clk),
      .rst_n(core_rst_n),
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

  sbr_fe #(
      .P(P)
  ) u_fe (
      .clk(clk),
      .rst_n(dp_rst_n),
      .adc_xi(adc_xi),
      .adc_xq(adc_xq),
      .adc_yi(adc_yi),
      .adc_yq(adc_yq),
      .adc_valid(adc_valid),
      .ctl_fe_skew_int(ctl_fe_skew_int),
      .ctl_fe_skew_frac(ctl_fe_skew_frac),
      .ctl_fe_dc_shift(ctl_fe_dc_shift),
      .ctl_fe_gs_en(ctl_fe_gs_en),
      .ctl_fe_gs_shift(ctl_fe_gs_shift),
      .ctl_fe_ovr_clear(ctl_fe_ovr_clear),
      .fe_valid(fe_valid),
      .fe_xi(fe_xi),
      .fe_xq(fe_xq),
      .fe_yi(fe_yi),
      .fe_yq(fe_yq),
      .fe_nodata(fe_nodata),
      .fe_sts_ovr_count(fe_sts_ovr_count)
  );

  generate
    if (VARIANT == 0) begin : g_metro
      wire cdg_wr_en;
      wire [7:0] cdg_wr_addr;
      wire [`SBR_CW-1:0] cdg_wr_re;
      wire [`SBR_CW-1:0] cdg_wr_im;
      wire cdg_swap_req;
      wire cdc_active_bank;
      wire cdc_bank;

      sbr_cdc #(
          .P(P)
      ) u_cdc (
          .clk(clk),
          .rst_n(dp_rst_n),
          .fe_valid(fe_valid),
          .fe_xi(fe_xi),
          .fe_xq(fe_xq),
          .fe_yi(fe_yi),
          .fe_yq(fe_yq),
          .cdg_wr_en(cdg_wr_en),
          .cdg_wr_addr(cdg_wr_addr),
          .cdg_wr_re(cdg_wr_re),
          .cdg_wr_im(cdg_wr_im),
          .cdg_swap_req(cdg_swap_req),
          .cdc_active_bank(cdc_active_bank),
          .cdc_swap_ack(cdc_swap_ack),
          .cdc_valid(pre_valid),
          .cdc_xi(pre_xi),
          .cdc_xq(pre_xq),
          .cdc_yi(pre_yi),
          .cdc_yq(pre_yq),
          .cdc_bank(cdc_bank)
      );

      sbr_cdg #(
          .P(P)
      ) u_cdg (
          .clk(clk),
          .rst_n(dp_rst_n),
          .ctl_cd_target(ctl_cd_target),
          .ctl_cd_step_max(ctl_cd_step_max),
          .ctl_cd_step_gap(ctl_cd_step_gap),
          .ctl_scan_start(ctl_scan_start),
          .ctl_scan_stop(ctl_scan_stop),
          .ctl_scan_step(ctl_scan_step),
          .ctl_scan_dwell(ctl_scan_dwell),
          .seq_cd_load(seq_cd_load),
          .seq_scan_go(seq_scan_go),
          .tr_tone_valid(tr_tone_valid),
          .tr_tone_mag(tr_tone_mag),
          .cdc_active_bank(cdc_active_bank),
          .cdc_swap_ack(cdc_swap_ack),
          .cdg_wr_en(cdg_wr_en),
          .cdg_wr_addr(cdg_wr_addr),
          .cdg_wr_re(cdg_wr_re),
          .cdg_wr_im(cdg_wr_im),
          .cdg_swap_req(cdg_swap_req),
          .cdg_sts_cd_current(cdg_sts_cd_current),
          .cdg_sts_busy(cdg_sts_busy),
          .cdg_sts_scan_busy(cdg_sts_scan_busy),
          .cdg_sts_scan_done(cdg_sts_scan_done),
          .cdg_sts_scan_best(cdg_sts_scan_best)
      );
    end else begin : g_campus
      assign pre_valid = fe_valid;
      assign pre_xi = fe_xi;
      assign pre_xq = fe_xq;
      assign pre_yi = fe_yi;
      assign pre_yq = fe_yq;
      assign cdc_swap_ack = 1'b0;
      assign cdg_sts_cd_current = {`SBR_CD_W{1'b0}};
      assign cdg_sts_busy = 1'b0;
      assign cdg_sts_scan_busy = 1'b0;
      assign cdg_sts_scan_done = 1'b0;
      assign cdg_sts_scan_best = {`SBR_CD_W{1'b0}};
    end
  endgenerate

  sbr_tr #(
      .P(P),
      .VARIANT(VARIANT)
  ) u_tr (
      .clk(clk),
      .rst_n(dp_rst_n),
      .tr_in_valid(pre_valid),
      .tr_in_xi(pre_xi),
      .tr_in_xq(pre_xq),
      .tr_in_yi(pre_yi),
      .tr_in_yq(pre_yq),
      .ctl_tr_kp(ctl_tr_kp),
      .ctl_tr_ki(ctl_tr_ki),
      .seq_tr_en(seq_tr_en),
      .ctl_cd_target(ctl_cd_target),
      .tr_valid(tr_valid),
      .tr_index(tr_index),
      .tr_xi(tr_xi),
      .tr_xq(tr_xq),
      .tr_yi(tr_yi),
      .tr_yq(tr_yq),
      .tr_tone_valid(tr_tone_valid),
      .tr_tone_mag(tr_tone_mag),
      .tr_sts_lock(tr_sts_lock),
      .tr_sts_freq(tr_sts_freq)
  );

  sbr_eq #(
      .P(P),
      .NTAPS(NTAPS)
  ) u_eq (
      .clk(clk),
      .rst_n(dp_rst_n),
      .tr_valid(tr_valid),
      .tr_index(tr_index),
      .tr_xi(tr_xi),
      .tr_xq(tr_xq),
      .tr_yi(tr_yi),
      .tr_yq(tr_yq),
      .eqa_taps(eqa_taps),
      .eqa_taps_load(eqa_taps_load),
      .grid_valid(grid_valid),
      .grid_start(grid_start),
      .grid_frame(grid_frame),
      .cmt_valid(cmt_valid),
      .cmt_now(cmt_now),
      .cmt_frame(cmt_frame),
      .cmt_ntaps(cmt_ntaps),
      .eq_cmt_ack(eq_cmt_ack),
      .eq_valid(eq_valid),
      .eq_index(eq_index),
      .eq_xi(eq_xi),
      .eq_xq(eq_xq),
      .eq_yi(eq_yi),
      .eq_yq(eq_yq),
      .eq_tapset(eq_tapset)
  );

  sbr_eqa #(
      .P(P),
      .NTAPS(NTAPS),
      .VARIANT(VARIANT)
  ) u_eqa (
      .clk(clk),
      .rst_n(dp_rst_n),
      .tr_valid(tr_valid),
      .tr_index(tr_index),
      .tr_xi(tr_xi),
      .tr_xq(tr_xq),
      .tr_yi(tr_yi),
      .tr_yq(tr_yq),
      .eq_valid(eq_valid),
      .eq_index(eq_index),
      .eq_xi(eq_xi),
      .eq_xq(eq_xq),
      .eq_yi(eq_yi),
      .eq_yq(eq_yq),
      .cpr_fb_valid(cpr_fb_valid),
      .cpr_fb_index(cpr_fb_index),
      .cpr_fb_xi(cpr_fb_xi),
      .cpr_fb_xq(cpr_fb_xq),
      .cpr_fb_yi(cpr_fb_yi),
      .cpr_fb_yq(cpr_fb_yq),
      .cdc_swap_ack(cdc_swap_ack),
      .seq_eqa_mode(seq_eqa_mode),
      .seq_eqa_init(seq_eqa_init),
      .seq_eqa_track(seq_eqa_track),
      .ctl_eqa_div_thresh(ctl_eqa_div_thresh),
      .ctl_cd_target(ctl_cd_target),
      .grid_valid(grid_valid),
      .grid_start(grid_start),
      .grid_frame(grid_frame),
      .cmt_valid(cmt_valid),
      .cmt_now(cmt_now),
      .cmt_frame(cmt_frame),
      .cmt_ntaps(cmt_ntaps),
      .cmt_mu(cmt_mu),
      .cmt_mu_track(cmt_mu_track),
      .cmt_mod(cmt_mod),
      .eqa_cmt_ack(eqa_cmt_ack),
      .eqa_taps(eqa_taps),
      .eqa_taps_load(eqa_taps_load),
      .eqa_sts_err_power(eqa_sts_err_power),
      .eqa_sts_converged(eqa_sts_converged),
      .eqa_sts_rollback_count(eqa_sts_rollback_count),
      .eqa_sts_sing_count(eqa_sts_sing_count),
      .eqa_evt_diverge(eqa_evt_diverge),
      .eqa_evt_sing(eqa_evt_sing),
      .fs_align_req(fs_align_req),
      .fs_align_skew(fs_align_skew),
      .eqa_align_ack(eqa_align_ack),
      .eqa_align_index(eqa_align_index)
  );

  sbr_foe #(
      .P(P)
  ) u_foe (
      .clk(clk),
      .rst_n(dp_rst_n),
      .eq_valid(eq_valid),
      .eq_index(eq_index),
      .eq_xi(eq_xi),
      .eq_xq(eq_xq),
      .eq_yi(eq_yi),
      .eq_yq(eq_yq),
      .cpr_phase_valid(cpr_phase_valid),
      .cpr_phase_x(cpr_phase_x),
      .cpr_phase_y(cpr_phase_y),
      .seq_foe_go(seq_foe_go),
      .seq_foe_fine_en(seq_foe_fine_en),
      .ctl_foe_log2n(ctl_foe_log2n),
      .ctl_foe_fine_shift(ctl_foe_fine_shift),
      .foe_valid(foe_valid),
      .foe_index(foe_index),
      .foe_xi(foe_xi),
      .foe_xq(foe_xq),
      .foe_yi(foe_yi),
      .foe_yq(foe_yq),
      .foe_phase(foe_phase),
      .foe_sts_freq(foe_sts_freq),
      .foe_sts_coarse_done(foe_sts_coarse_done)
  );

  sbr_cpr #(
      .P(P)
  ) u_cpr (
      .clk(clk),
      .rst_n(dp_rst_n),
      .foe_valid(foe_valid),
      .foe_index(foe_index),
      .foe_xi(foe_xi),
      .foe_xq(foe_xq),
      .foe_yi(foe_yi),
      .foe_yq(foe_yq),
      .foe_phase(foe_phase),
      .grid_valid(grid_valid),
      .grid_load(grid_load),
      .grid_start(grid_start),
      .grid_frame(grid_frame),
      .grid_swap(grid_swap),
      .grid_conj(grid_conj),
      .grid_quad_x(grid_quad_x),
      .grid_quad_y(grid_quad_y),
      .cmt_valid(cmt_valid),
      .cmt_now(cmt_now),
      .cmt_frame(cmt_frame),
      .cmt_mod(cmt_mod),
      .cpr_cmt_ack(cpr_cmt_ack),
      .seq_cpr_en(seq_cpr_en),
      .ctl_cpr_slip_n(ctl_cpr_slip_n),
      .cpr_valid(cpr_valid),
      .cpr_index(cpr_index),
      .cpr_xi(cpr_xi),
      .cpr_xq(cpr_xq),
      .cpr_yi(cpr_yi),
      .cpr_yq(cpr_yq),
      .cpr_fb_valid(cpr_fb_valid),
      .cpr_fb_index(cpr_fb_index),
      .cpr_fb_xi(cpr_fb_xi),
      .cpr_fb_xq(cpr_fb_xq),
      .cpr_fb_yi(cpr_fb_yi),
      .cpr_fb_yq(cpr_fb_yq),
      .cpr_phase_valid(cpr_phase_valid),
      .cpr_phase_x(cpr_phase_x),
      .cpr_phase_y(cpr_phase_y),
      .cpr_sts_lock(cpr_sts_lock),
      .cpr_sts_slip_count(cpr_sts_slip_count),
      .cpr_evt_slip(cpr_evt_slip)
  );

  sbr_fs #(
      .P(P),
      .NTAPS(NTAPS)
  ) u_fs (
      .clk(clk),
      .rst_n(dp_rst_n),
      .cpr_valid(cpr_valid),
      .cpr_index(cpr_index),
      .cpr_xi(cpr_xi),
      .cpr_xq(cpr_xq),
      .cpr_yi(cpr_yi),
      .cpr_yq(cpr_yq),
      .seq_fs_en(seq_fs_en),
      .ctl_fs_lock_n(ctl_fs_lock_n),
      .ctl_fs_unlock_n(ctl_fs_unlock_n),
      .fs_valid(fs_valid),
      .fs_index(fs_index),
      .fs_xi(fs_xi),
      .fs_xq(fs_xq),
      .fs_yi(fs_yi),
      .fs_yq(fs_yq),
      .grid_valid(grid_valid),
      .grid_load(grid_load),
      .grid_start(grid_start),
      .grid_frame(grid_frame),
      .grid_swap(grid_swap),
      .grid_conj(grid_conj),
      .grid_quad_x(grid_quad_x),
      .grid_quad_y(grid_quad_y),
      .fs_sts_lock(fs_sts_lock),
      .fs_sts_frnum_ok(fs_sts_frnum_ok),
      .fs_sts_check_fail(fs_sts_check_fail),
      .fs_evt_lost(fs_evt_lost),
      .fs_sts_pol_skew(fs_sts_pol_skew),
      .fs_align_req(fs_align_req),
      .fs_align_skew(fs_align_skew),
      .eqa_align_ack(eqa_align_ack),
      .eqa_align_index(eqa_align_index)
  );

  sbr_dmap #(
      .P(P)
  ) u_dmap (
      .clk(clk),
      .rst_n(dp_rst_n),
      .fs_valid(fs_valid),
      .fs_index(fs_index),
      .fs_xi(fs_xi),
      .fs_xq(fs_xq),
      .fs_yi(fs_yi),
      .fs_yq(fs_yq),
      .grid_valid(grid_valid),
      .grid_start(grid_start),
      .grid_frame(grid_frame),
      .cmt_valid(cmt_valid),
      .cmt_now(cmt_now),
      .cmt_frame(cmt_frame),
      .cmt_mod(cmt_mod),
      .dmap_cmt_ack(dmap_cmt_ack),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tlast(m_axis_tlast),
      .m_axis_tuser(m_axis_tuser),
      .dmap_sts_nvar_x(dmap_sts_nvar_x),
      .dmap_sts_nvar_y(dmap_sts_nvar_y)
  );

endmodule
