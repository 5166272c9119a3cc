`include "sbr_defs.vh"

module sbr_eq #(
    parameter P = 8,
    parameter NTAPS = 15
) (
    input clk,
    input rst_n,

    // input beats, 2W samples per lane
    input tr_valid,
    input [`SBR_IDXW-1:0] tr_index,
    input [2*(P+1)*`SBR_SW-1:0] tr_xi,
    input [2*(P+1)*`SBR_SW-1:0] tr_xq,
    input [2*(P+1)*`SBR_SW-1:0] tr_yi,
    input [2*(P+1)*`SBR_SW-1:0] tr_yq,

    // tap sets from adaptation
    input [4*NTAPS*2*`SBR_TAPW-1:0] eqa_taps,
    input eqa_taps_load,

    // frame grid
    input grid_valid,
    input [`SBR_IDXW-1:0] grid_start,
    input [`SBR_FRW-1:0] grid_frame,

    // commit
    input cmt_valid,
    input cmt_now,
    input [`SBR_FRW-1:0] cmt_frame,
    input [`SBR_NTAP_W-1:0] cmt_ntaps,
    output eq_cmt_ack,

    // output beats, W symbols per polarization
    output eq_valid,
    output [`SBR_IDXW-1:0] eq_index,
    output [(P+1)*`SBR_YW-1:0] eq_xi,
    output [(P+1)*`SBR_YW-1:0] eq_xq,
    output [(P+1)*`SBR_YW-1:0] eq_yi,
    output [(P+1)*`SBR_YW-1:0] eq_yq,
    output [7:0] eq_tapset
);

  `include "sbr_params.vh"

  localparam W = P + 1;
  localparam SW = `SBR_SW;
  localparam TAPW = `SBR_TAPW;
  localparam YW = `SBR_YW;
  localparam IDXW = `SBR_IDXW;
  localparam NTAPW = `SBR_NTAP_W;
  localparam NSAMP = 2 * W;
  localparam HIST = NTAPS - 2;
  localparam WINL = HIST + NSAMP;
  localparam CENTER = (NTAPS - 1) / 2;
  localparam FILTW = 2 * NTAPS * TAPW;
  localparam TAPSW = 4 * FILTW;
  localparam GROUP = 8;
  localparam NCOPY = (W > GROUP) ? W / GROUP : 1;
  localparam LEVELS = $clog2(2 * NTAPS);
  localparam FIR_LAT = 7 + LEVELS;
  localparam FIR_STAGES = 3;
  localparam ALIGN = FIR_LAT - FIR_STAGES;
  localparam OUTW = 4 * W * YW;
  // 512 is out of range on the finer grid of 31 taps
  localparam [TAPW-1:0] TAP_UNIT = (NTAPS > 15) ? 10'd511 : 10'd256;
  localparam FILT_XX = 0;
  localparam FILT_XY = 1;
  localparam FILT_YX = 2;
  localparam FILT_YY = 3;

  function [NTAPS-1:0] tap_mask;
    input [NTAPW-2:0] half_count;
    integer t;
    integer distance;
    integer half;
    begin
      tap_mask = {NTAPS{1'b0}};
      half = $signed({{(33 - NTAPW) {1'b0}}, half_count});
      for (t = 0; t < NTAPS; t = t + 1) begin
        distance = (t > CENTER) ? t - CENTER : CENTER - t;
        tap_mask[t] = (distance <= half);
      end
    end
  endfunction

  function [TAPSW-1:0] mask_fields;
    input [NTAPS-1:0] mask;
    integer f;
    integer t;
    begin
      for (f = 0; f < 4; f = f + 1) begin
        for (t = 0; t < NTAPS; t = t + 1) begin
          mask_fields[TAPW*(2*(f*NTAPS+t))+:2*TAPW] = {2 * TAPW{mask[t]}};
        end
      end
    end
  endfunction

  function [TAPSW-1:0] spike_taps;
    input dummy;
    begin
      spike_taps = {TAPSW{dummy}};
      spike_taps[TAPW*(2*(FILT_XX*NTAPS+CENTER))+:TAPW] = TAP_UNIT;
      spike_taps[TAPW*(2*(FILT_YY*NTAPS+CENTER))+:TAPW] = TAP_UNIT;
    end
  endfunction

  localparam [TAPSW-1:0] TAPS_SPIKE = spike_taps(1'b0);

  // beat stages 1 and 2
  reg valid_s1;
  reg valid_s2;
  reg [IDXW-1:0] index_s1;
  reg [IDXW-1:0] index_s2;
  reg [NSAMP*SW-1:0] xi_s1;
  reg [NSAMP*SW-1:0] xq_s1;
  reg [NSAMP*SW-1:0] yi_s1;
  reg [NSAMP*SW-1:0] yq_s1;
  reg [NSAMP*SW-1:0] xi_s2;
  reg [NSAMP*SW-1:0] xq_s2;
  reg [NSAMP*SW-1:0] yi_s2;
  reg [NSAMP*SW-1:0] yq_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
    end else begin
      valid_s1 <= tr_valid;
      valid_s2 <= valid_s1;
    end
  end

  always @(posedge clk) begin
    index_s1 <= tr_index;
    xi_s1 <= tr_xi;
    xq_s1 <= tr_xq;
    yi_s1 <= tr_yi;
    yq_s1 <= tr_yq;
    index_s2 <= index_s1;
    xi_s2 <= xi_s1;
    xq_s2 <= xq_s1;
    yi_s2 <= yi_s1;
    yq_s2 <= yq_s1;
  end

  // tap count commit
  wire cmt_apply_s2;

  sbr_eq_commit u_commit (
      .clk(clk),
      .rst_n(rst_n),
      .beat_valid(tr_valid),
      .beat_index(tr_index),
      .grid_valid(grid_valid),
      .grid_start(grid_start),
      .grid_frame(grid_frame),
      .cmt_valid(cmt_valid),
      .cmt_now(cmt_now),
      .cmt_frame(cmt_frame),
      .apply_s2(cmt_apply_s2)
  );

  // an even count keeps the next odd number of taps
  wire unused_ntaps_lsb = cmt_ntaps[0];

  reg [NTAPS-1:0] mask_active_q;
  reg [NTAPS-1:0] mask_pending_q;
  reg ack_q;
  wire [NTAPS-1:0] mask_beat = cmt_apply_s2 ? mask_pending_q : mask_active_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_active_q <= {NTAPS{1'b1}};
      mask_pending_q <= {NTAPS{1'b1}};
      ack_q <= 1'b0;
    end else begin
      ack_q <= cmt_apply_s2;
      if (cmt_valid) begin
        mask_pending_q <= tap_mask(cmt_ntaps[NTAPW-1:1]);
      end
      if (cmt_now) begin
        mask_active_q <= tap_mask(cmt_ntaps[NTAPW-1:1]);
      end else if (cmt_apply_s2) begin
        mask_active_q <= mask_pending_q;
      end
    end
  end

  assign eq_cmt_ack = ack_q;

  // tap register and set tag
  reg [TAPSW-1:0] taps_q;
  reg taps_new_q;
  reg [7:0] tapset_q;
  wire [7:0] tapset_beat = tapset_q + {7'd0, taps_new_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taps_q <= TAPS_SPIKE;
      taps_new_q <= 1'b0;
      tapset_q <= 8'd0;
    end else begin
      if (eqa_taps_load) begin
        taps_q <= eqa_taps;
      end
      if (valid_s2) begin
        tapset_q <= tapset_beat;
      end
      if (eqa_taps_load) begin
        taps_new_q <= 1'b1;
      end else if (valid_s2) begin
        taps_new_q <= 1'b0;
      end
    end
  end

  // stage 3: window, history and tap replicas
  reg valid_s3;
  reg [IDXW-1:0] index_s3;
  reg [7:0] tapset_s3;
  reg [HIST*SW-1:0] hist_xi;
  reg [HIST*SW-1:0] hist_xq;
  reg [HIST*SW-1:0] hist_yi;
  reg [HIST*SW-1:0] hist_yq;
  reg [NSAMP*SW-1:0] win_low_xi_s3;
  reg [NSAMP*SW-1:0] win_low_xq_s3;
  reg [NSAMP*SW-1:0] win_low_yi_s3;
  reg [NSAMP*SW-1:0] win_low_yq_s3;
  reg [TAPSW-1:0] taps_s3[0:NCOPY-1];

  wire [WINL*SW-1:0] win_xi = {xi_s2, hist_xi};
  wire [WINL*SW-1:0] win_xq = {xq_s2, hist_xq};
  wire [WINL*SW-1:0] win_yi = {yi_s2, hist_yi};
  wire [WINL*SW-1:0] win_yq = {yq_s2, hist_yq};
  wire [TAPSW-1:0] taps_masked = taps_q & mask_fields(mask_beat);

  // the history is the top of the stage-3 window, so the window holds no second copy of it
  wire [WINL*SW-1:0] win_xi_s3 = {hist_xi, win_low_xi_s3};
  wire [WINL*SW-1:0] win_xq_s3 = {hist_xq, win_low_xq_s3};
  wire [WINL*SW-1:0] win_yi_s3 = {hist_yi, win_low_yi_s3};
  wire [WINL*SW-1:0] win_yq_s3 = {hist_yq, win_low_yq_s3};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= 1'b0;
      hist_xi  <= {HIST * SW{1'b0}};
      hist_xq  <= {HIST * SW{1'b0}};
      hist_yi  <= {HIST * SW{1'b0}};
      hist_yq  <= {HIST * SW{1'b0}};
    end else begin
      valid_s3 <= valid_s2;
      if (valid_s2) begin
        hist_xi <= win_xi[NSAMP*SW+:HIST*SW];
        hist_xq <= win_xq[NSAMP*SW+:HIST*SW];
        hist_yi <= win_yi[NSAMP*SW+:HIST*SW];
        hist_yq <= win_yq[NSAMP*SW+:HIST*SW];
      end
    end
  end

  always @(posedge clk) begin
    if (valid_s2) begin
      index_s3 <= index_s2;
      tapset_s3 <= tapset_beat;
      win_low_xi_s3 <= win_xi[0+:NSAMP*SW];
      win_low_xq_s3 <= win_xq[0+:NSAMP*SW];
      win_low_yi_s3 <= win_yi[0+:NSAMP*SW];
      win_low_yq_s3 <= win_yq[0+:NSAMP*SW];
    end
  end

  genvar g;
  generate
    for (g = 0; g < NCOPY; g = g + 1) begin : g_copy
      always @(posedge clk) begin
        if (valid_s2) begin
          taps_s3[g] <= taps_masked;
        end
      end
    end
  endgenerate

  // lanes
  wire [W*YW-1:0] fir_xi;
  wire [W*YW-1:0] fir_xq;
  wire [W*YW-1:0] fir_yi;
  wire [W*YW-1:0] fir_yq;

  genvar m;
  genvar t;
  generate
    for (m = 0; m < W; m = m + 1) begin : g_lane
      wire [NTAPS*SW-1:0] lane_xi;
      wire [NTAPS*SW-1:0] lane_xq;
      wire [NTAPS*SW-1:0] lane_yi;
      wire [NTAPS*SW-1:0] lane_yq;
      wire [TAPSW-1:0] lane_taps = taps_s3[m*NCOPY/W];

      for (t = 0; t < NTAPS; t = t + 1) begin : g_tap
        assign lane_xi[SW*t+:SW] = win_xi_s3[SW*(2*m+NTAPS-1-t)+:SW];
        assign lane_xq[SW*t+:SW] = win_xq_s3[SW*(2*m+NTAPS-1-t)+:SW];
        assign lane_yi[SW*t+:SW] = win_yi_s3[SW*(2*m+NTAPS-1-t)+:SW];
        assign lane_yq[SW*t+:SW] = win_yq_s3[SW*(2*m+NTAPS-1-t)+:SW];
      end

      sbr_eq_fir #(
          .NTAPS(NTAPS)
      ) u_fir_x (
          .clk(clk),
          .a_re(lane_xi),
          .a_im(lane_xq),
          .b_re(lane_yi),
          .b_im(lane_yq),
          .taps_a(lane_taps[FILTW*FILT_XX+:FILTW]),
          .taps_b(lane_taps[FILTW*FILT_XY+:FILTW]),
          .out_re(fir_xi[YW*m+:YW]),
          .out_im(fir_xq[YW*m+:YW])
      );

      sbr_eq_fir #(
          .NTAPS(NTAPS)
      ) u_fir_y (
          .clk(clk),
          .a_re(lane_xi),
          .a_im(lane_xq),
          .b_re(lane_yi),
          .b_im(lane_yq),
          .taps_a(lane_taps[FILTW*FILT_YX+:FILTW]),
          .taps_b(lane_taps[FILTW*FILT_YY+:FILTW]),
          .out_re(fir_yi[YW*m+:YW]),
          .out_im(fir_yq[YW*m+:YW])
      );
    end
  endgenerate

  // tags alongside the filters
  reg [FIR_LAT-1:0] valid_pipe;
  reg [IDXW-1:0] index_pipe[0:FIR_LAT-1];
  reg [7:0] tapset_pipe[0:FIR_LAT-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe <= {FIR_LAT{1'b0}};
    end else begin
      valid_pipe <= {valid_pipe[FIR_LAT-2:0], valid_s3};
    end
  end

  integer s;
  always @(posedge clk) begin
    index_pipe[0]  <= index_s3;
    tapset_pipe[0] <= tapset_s3;
    for (s = 1; s < FIR_LAT; s = s + 1) begin
      index_pipe[s]  <= index_pipe[s-1];
      tapset_pipe[s] <= tapset_pipe[s-1];
    end
  end

  // filtered data delayed to the unit latency, which the adaptation loop delay counts on
  reg [ALIGN*OUTW-1:0] out_pipe;

  always @(posedge clk) begin
    out_pipe <= {out_pipe[(ALIGN-1)*OUTW-1:0], fir_yq, fir_yi, fir_xq, fir_xi};
  end

  assign {eq_yq, eq_yi, eq_xq, eq_xi} = out_pipe[(ALIGN-1)*OUTW+:OUTW];

  assign eq_valid = valid_pipe[FIR_LAT-1];
  assign eq_index = index_pipe[FIR_LAT-1];
  assign eq_tapset = tapset_pipe[FIR_LAT-1];

endmodule
