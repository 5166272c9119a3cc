`include "sbr_defs.vh"

// one output polarization of one lane: two filters summed
module sbr_eq_fir #(
    parameter NTAPS = 15
) (
    input clk,

    // samples in tap order, element t for tap t
    input [NTAPS*`SBR_SW-1:0] a_re,
    input [NTAPS*`SBR_SW-1:0] a_im,
    input [NTAPS*`SBR_SW-1:0] b_re,
    input [NTAPS*`SBR_SW-1:0] b_im,

    // taps, real part of tap t at field 2t, imaginary part at 2t+1
    input [2*NTAPS*`SBR_TAPW-1:0] taps_a,
    input [2*NTAPS*`SBR_TAPW-1:0] taps_b,

    output reg [`SBR_YW-1:0] out_re,
    output reg [`SBR_YW-1:0] out_im
);

  localparam SW = `SBR_SW;
  localparam TAPW = `SBR_TAPW;
  localparam YW = `SBR_YW;
  localparam NTERMS = 2 * NTAPS;
  localparam GROUP = 8;
  localparam NGROUPS = (NTERMS + GROUP - 1) / GROUP;
  localparam RE_W = SW + TAPW;
  localparam IM_W = SW + TAPW + 1;
  localparam RE_GW = RE_W + $clog2(GROUP);
  localparam IM_GW = IM_W + $clog2(GROUP);
  localparam SUMW = IM_GW + $clog2(NGROUPS);
  // the 31-tap build puts its taps on a grid twice as fine, because tap rounding grows with the tap count
  localparam OUT_SHIFT = (NTAPS > 15) ? 7 : 6;
  localparam signed [RE_GW-1:0] ROUND_RE = 1 << (OUT_SHIFT - 1);
  localparam signed [IM_GW-1:0] ROUND_IM = 1 << (OUT_SHIFT - 1);
  localparam SCALEDW = SUMW - OUT_SHIFT;
  localparam [YW-1:0] OUT_MAX = {1'b0, {(YW - 1) {1'b1}}};
  localparam [YW-1:0] OUT_MIN = {1'b1, {(YW - 2) {1'b0}}, 1'b1};

  // filter a in terms 0 to NTAPS-1, filter b above
  wire [NTERMS*SW-1:0] x_re = {b_re, a_re};
  wire [NTERMS*SW-1:0] x_im = {b_im, a_im};
  wire [2*NTERMS*TAPW-1:0] taps = {taps_b, taps_a};

  // complex products
  reg [NTERMS*RE_W-1:0] prod_re_p1;
  reg [NTERMS*IM_W-1:0] prod_im_p1;

  genvar j;
  generate
    for (j = 0; j < NTERMS; j = j + 1) begin : g_term
      wire signed [  SW-1:0] s_re = x_re[SW*j+:SW];
      wire signed [  SW-1:0] s_im = x_im[SW*j+:SW];
      wire signed [TAPW-1:0] h_re = taps[TAPW*(2*j)+:TAPW];
      wire signed [TAPW-1:0] h_im = taps[TAPW*(2*j+1)+:TAPW];
      wire signed [RE_W-1:0] prod_re = h_re * s_re - h_im * s_im;
      wire signed [IM_W-1:0] prod_im = h_re * s_im + h_im * s_re;

      always @(posedge clk) begin
        prod_re_p1[RE_W*j+:RE_W] <= prod_re;
        prod_im_p1[IM_W*j+:IM_W] <= prod_im;
      end
    end
  endgenerate

  // sums of up to GROUP products, the rounding constant rides in group 0
  reg [NGROUPS*RE_GW-1:0] part_re_p2;
  reg [NGROUPS*IM_GW-1:0] part_im_p2;

  genvar g;
  generate
    for (g = 0; g < NGROUPS; g = g + 1) begin : g_group
      localparam FIRST = GROUP * g;
      localparam COUNT = (NTERMS - FIRST < GROUP) ? NTERMS - FIRST : GROUP;

      reg signed [RE_GW-1:0] group_re;
      reg signed [IM_GW-1:0] group_im;
      integer k;

      always @(*) begin
        group_re = (g == 0) ? ROUND_RE : {RE_GW{1'b0}};
        group_im = (g == 0) ? ROUND_IM : {IM_GW{1'b0}};
        for (k = FIRST; k < FIRST + COUNT; k = k + 1) begin
          group_re = group_re + {{(RE_GW - RE_W) {prod_re_p1[RE_W*k+RE_W-1]}}, prod_re_p1[RE_W*k+:RE_W]};
          group_im = group_im + {{(IM_GW - IM_W) {prod_im_p1[IM_W*k+IM_W-1]}}, prod_im_p1[IM_W*k+:IM_W]};
        end
      end

      always @(posedge clk) begin
        part_re_p2[RE_GW*g+:RE_GW] <= group_re;
        part_im_p2[IM_GW*g+:IM_GW] <= group_im;
      end
    end
  endgenerate

  // totals
  reg signed [SUMW-1:0] sum_re;
  reg signed [SUMW-1:0] sum_im;
  integer i;

  always @(*) begin
    sum_re = {SUMW{1'b0}};
    sum_im = {SUMW{1'b0}};
    for (i = 0; i < NGROUPS; i = i + 1) begin
      sum_re = sum_re + {{(SUMW - RE_GW) {part_re_p2[RE_GW*i+RE_GW-1]}}, part_re_p2[RE_GW*i+:RE_GW]};
      sum_im = sum_im + {{(SUMW - IM_GW) {part_im_p2[IM_GW*i+IM_GW-1]}}, part_im_p2[IM_GW*i+:IM_GW]};
    end
  end

  // shift and saturate
  function [YW-1:0] saturate;
    input [SCALEDW-1:0] value;
    reg [SCALEDW-YW:0] high;
    begin
      high = value[SCALEDW-1:YW-1];
      if (!high[SCALEDW-YW] && (|high)) begin
        saturate = OUT_MAX;
      end else if (high[SCALEDW-YW] && (!(&high) || !(|value[YW-2:0]))) begin
        saturate = OUT_MIN;
      end else begin
        saturate = value[YW-1:0];
      end
    end
  endfunction

  wire [2*OUT_SHIFT-1:0] unused_fraction = {sum_re[OUT_SHIFT-1:0], sum_im[OUT_SHIFT-1:0]};

  always @(posedge clk) begin
    out_re <= saturate(sum_re[SUMW-1:OUT_SHIFT]);
    out_im <= saturate(sum_im[SUMW-1:OUT_SHIFT]);
  end

endmodule
