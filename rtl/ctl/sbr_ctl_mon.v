`include "sbr_defs.vh"

module sbr_ctl_mon (
    input clk,
    input rst_n,

    input ctl_cnt_clear,
    input [15:0] ctl_los_len,
    input fe_nodata,
    input cdc_swap_ack,
    input cdg_sts_scan_done,
    input [11:0] fs_sts_pol_skew,
    input [`SBR_CD_W-1:0] cdg_sts_cd_current,
    input [`SBR_CD_W-1:0] cdg_sts_scan_best,
    input [`SBR_FREQ_W-1:0] tr_sts_freq,
    input [`SBR_FREQ_W-1:0] foe_sts_freq,
    input [15:0] eqa_sts_err_power,
    input [15:0] dmap_sts_nvar_x,
    input [15:0] dmap_sts_nvar_y,

    // low-snr condition
    input frm_tick,
    input grid_valid,
    input seq_tracking,
    input [15:0] ctl_health_snr_min,
    input [7:0] ctl_health_frames,

    output [31:0] mon_nodata_count,
    output [15:0] mon_swap_count,
    output mon_los,
    output mon_los_event,
    output mon_outage,
    output mon_scan_done_event,
    output mon_pol_skew_event,
    output [31:0] mon_nvar,
    output [31:0] mon_snr,
    output [31:0] mon_cd,
    output [31:0] mon_foe,
    output [31:0] mon_tr,
    output [15:0] mon_err_power,
    output mon_low_snr,
    output mon_low_snr_event
);

  localparam FW = `SBR_FREQ_W;

  reg [31:0] nodata_count_q;
  reg [15:0] swap_count_q;
  reg [15:0] run_q;
  reg los_q;
  reg los_event_q;
  reg scan_done_q;
  reg scan_event_q;
  reg skew_q;
  reg skew_event_q;
  reg [31:0] nvar_q;
  reg [31:0] cd_q;
  reg [31:0] foe_q;
  reg [31:0] tr_q;
  reg [15:0] err_power_q;
  reg [7:0] low_count_q;
  reg low_event_q;

  wire [15:0] run_next = (run_q == 16'hffff) ? run_q : run_q + 1'b1;
  // los_q marks a run that has declared, so a run declares once whatever LOS_CFG does
  wire los_hit = fe_nodata & (ctl_los_len != 16'd0) & (run_next >= ctl_los_len) & ~los_q;

  // run at the loss-of-signal length
  wire outage = fe_nodata & (ctl_los_len != 16'd0) & (run_next >= ctl_los_len);

  // no-data count and loss of signal
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nodata_count_q <= 32'd0;
      swap_count_q <= 16'd0;
      run_q <= 16'd0;
      los_q <= 1'b0;
      los_event_q <= 1'b0;
    end else begin
      if (ctl_cnt_clear) begin
        nodata_count_q <= 32'd0;
      end else if (fe_nodata & (nodata_count_q != 32'hffff_ffff)) begin
        nodata_count_q <= nodata_count_q + 1'b1;
      end
      if (ctl_cnt_clear) begin
        swap_count_q <= 16'd0;
      end else if (cdc_swap_ack & (swap_count_q != 16'hffff)) begin
        swap_count_q <= swap_count_q + 1'b1;
      end
      run_q <= fe_nodata ? run_next : 16'd0;
      los_event_q <= los_hit;
      if (!fe_nodata) begin
        los_q <= 1'b0;
      end else if (los_hit) begin
        los_q <= 1'b1;
      end
    end
  end

  // sampled monitors
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_done_q <= 1'b0;
      scan_event_q <= 1'b0;
      skew_q <= 1'b0;
      skew_event_q <= 1'b0;
      nvar_q <= 32'd0;
      cd_q <= 32'd0;
      foe_q <= 32'd0;
      tr_q <= 32'd0;
      err_power_q <= 16'd0;
    end else begin
      scan_done_q <= cdg_sts_scan_done;
      scan_event_q <= cdg_sts_scan_done & ~scan_done_q;
      skew_q <= |fs_sts_pol_skew;
      skew_event_q <= (|fs_sts_pol_skew) & ~skew_q;
      nvar_q <= {dmap_sts_nvar_y, dmap_sts_nvar_x};
      cd_q <= {cdg_sts_scan_best, cdg_sts_cd_current};
      foe_q <= {{(32 - FW) {foe_sts_freq[FW-1]}}, foe_sts_freq};
      tr_q <= {{(32 - FW) {tr_sts_freq[FW-1]}}, tr_sts_freq};
      err_power_q <= eqa_sts_err_power;
    end
  end

  sbr_ctl_snr u_snr_x (
      .clk  (clk),
      .rst_n(rst_n),
      .nvar (nvar_q[15:0]),
      .snr  (mon_snr[15:0])
  );

  sbr_ctl_snr u_snr_y (
      .clk  (clk),
      .rst_n(rst_n),
      .nvar (nvar_q[31:16]),
      .snr  (mon_snr[31:16])
  );

  // frames in a row with either polarization under the threshold
  wire low_x = $signed(mon_snr[15:0]) < $signed(ctl_health_snr_min);
  wire low_y = $signed(mon_snr[31:16]) < $signed(ctl_health_snr_min);
  wire low_watch = seq_tracking & grid_valid;
  wire low_tick = low_watch & frm_tick;
  wire [7:0] low_next = (low_count_q == 8'hff) ? low_count_q : low_count_q + 1'b1;
  wire low_hit = low_tick & (low_x | low_y) & (ctl_health_frames != 8'd0) &
      (low_next >= ctl_health_frames);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low_count_q <= 8'd0;
      low_event_q <= 1'b0;
    end else begin
      low_event_q <= low_hit;
      if (~low_watch | low_hit) begin
        low_count_q <= 8'd0;
      end else if (low_tick) begin
        low_count_q <= (low_x | low_y) ? low_next : 8'd0;
      end
    end
  end

  assign mon_nodata_count = nodata_count_q;
  assign mon_swap_count = swap_count_q;
  assign mon_los = los_q;
  assign mon_los_event = los_event_q;
  assign mon_outage = outage;
  assign mon_scan_done_event = scan_event_q;
  assign mon_pol_skew_event = skew_event_q;
  assign mon_nvar = nvar_q;
  assign mon_cd = cd_q;
  assign mon_foe = foe_q;
  assign mon_tr = tr_q;
  assign mon_err_power = err_power_q;
  assign mon_low_snr = low_hit;
  assign mon_low_snr_event = low_event_q;

endmodule
