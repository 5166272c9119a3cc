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
  localparam PW = SW + TAPW;
  localparam NTERMS = 2 * NTAPS;
  localparam LEVELS = $clog2(NTERMS);
  localparam SUMW = PW + LEVELS;
  localparam OUT_SHIFT = 6;
  localparam signed [SUMW-1:0] ROUND = 1 << (OUT_SHIFT - 1);
  localparam signed [SUMW-1:0] OUT_MAX = (1 << (YW - 1)) - 1;
  localparam signed [SUMW-1:0] OUT_MIN = -OUT_MAX;

  // products
  wire [NTERMS*PW-1:0] prod_re;
  wire [NTERMS*PW-1:0] prod_im;

  genvar t;
  generate
    for (t = 0; t < NTAPS; t = t + 1) begin : g_tap
      sbr_cmul #(
          .AW(SW),
          .BW(TAPW),
          .OW(PW),
          .SHIFT(0)
      ) u_mul_a (
          .clk (clk),
          .a_re(a_re[SW*t+:SW]),
          .a_im(a_im[SW*t+:SW]),
          .b_re(taps_a[TAPW*(2*t)+:TAPW]),
          .b_im(taps_a[TAPW*(2*t+1)+:TAPW]),
          .p_re(prod_re[PW*t+:PW]),
          .p_im(prod_im[PW*t+:PW])
      );

      sbr_cmul #(
          .AW(SW),
          .BW(TAPW),
          .OW(PW),
          .SHIFT(0)
      ) u_mul_b (
          .clk (clk),
          .a_re(b_re[SW*t+:SW]),
          .a_im(b_im[SW*t+:SW]),
          .b_re(taps_b[TAPW*(2*t)+:TAPW]),
          .b_im(taps_b[TAPW*(2*t+1)+:TAPW]),
          .p_re(prod_re[PW*(NTAPS+t)+:PW]),
          .p_im(prod_im[PW*(NTAPS+t)+:PW])
      );
    end
  endgenerate

  // adder trees
  wire signed [SUMW-1:0] sum_re;
  wire signed [SUMW-1:0] sum_im;

  sbr_eq_tree #(
      .N(NTERMS),
      .IW(PW),
      .LEVELS(LEVELS)
  ) u_tree_re (
      .clk  (clk),
      .terms(prod_re),
      .sum  (sum_re)
  );

  sbr_eq_tree #(
      .N(NTERMS),
      .IW(PW),
      .LEVELS(LEVELS)
  ) u_tree_im (
      .clk  (clk),
      .terms(prod_im),
      .sum  (sum_im)
  );

  // round
  reg signed [SUMW-1:0] round_re;
  reg signed [SUMW-1:0] round_im;

  always @(posedge clk) begin
    round_re <= (sum_re + ROUND) >>> OUT_SHIFT;
    round_im <= (sum_im + ROUND) >>> OUT_SHIFT;
  end

  // saturate
  always @(posedge clk) begin
    if (round_re > OUT_MAX) begin
      out_re <= OUT_MAX[YW-1:0];
    end else if (round_re < OUT_MIN) begin
      out_re <= OUT_MIN[YW-1:0];
    end else begin
      out_re <= round_re[YW-1:0];
    end
    if (round_im > OUT_MAX) begin
      out_im <= OUT_MAX[YW-1:0];
    end else if (round_im < OUT_MIN) begin
      out_im <= OUT_MIN[YW-1:0];
    end else begin
      out_im <= round_im[YW-1:0];
    end
  end

endmodule
