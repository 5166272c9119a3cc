`include "sbr_defs.vh"

// constant-modulus and radius-directed conjugated error, five stages
module sbr_eqa_cma (
    input clk,
    input [`SBR_YW-1:0] y_re,
    input [`SBR_YW-1:0] y_im,
    input rde,
    input qam,
    output reg [15:0] c_re,
    output reg [15:0] c_im
);

  localparam YW = `SBR_YW;
  localparam PWRW = 2 * YW;
  localparam DW = PWRW + 2;
  localparam EW = 16;
  localparam UW = EW + YW;
  localparam CW = 16;
  localparam ERR_SHIFT = 9;
  localparam OUT_SHIFT = 7;

  // radii and decision thresholds on |y|^2, 512 per unit amplitude
  localparam signed [DW-1:0] RADIUS_QPSK = 262144;
  localparam signed [DW-1:0] RADIUS_CMA_QAM = 346030;
  localparam signed [DW-1:0] RADIUS_INNER = 52429;
  localparam signed [DW-1:0] RADIUS_OUTER = 471859;
  localparam signed [DW-1:0] LIMIT_INNER = 157287;
  localparam signed [DW-1:0] LIMIT_OUTER = 367002;
  localparam signed [DW-1:0] ERR_ROUND = 1 << (ERR_SHIFT - 1);
  localparam signed [UW-1:0] OUT_ROUND = 1 << (OUT_SHIFT - 1);
  localparam signed [UW-1:0] SAT_HIGH = (32768 << OUT_SHIFT) - OUT_ROUND;
  localparam signed [UW-1:0] SAT_LOW = -SAT_HIGH;
  localparam signed [CW-1:0] C_MAX = 16'sd32767;

  // stage 1: squares
  reg signed [YW-1:0] y_re_s1;
  reg signed [YW-1:0] y_neg_im_s1;
  reg signed [PWRW-1:0] sq_re_s1;
  reg signed [PWRW-1:0] sq_im_s1;
  reg rde_s1;
  reg qam_s1;

  always @(posedge clk) begin
    y_re_s1 <= y_re;
    y_neg_im_s1 <= -$signed(y_im);
    sq_re_s1 <= $signed(y_re) * $signed(y_re);
    sq_im_s1 <= $signed(y_im) * $signed(y_im);
    rde_s1 <= rde;
    qam_s1 <= qam;
  end

  // stage 2: power
  reg signed [YW-1:0] y_re_s2;
  reg signed [YW-1:0] y_neg_im_s2;
  reg signed [DW-1:0] power_s2;
  reg rde_s2;
  reg qam_s2;

  always @(posedge clk) begin
    y_re_s2 <= y_re_s1;
    y_neg_im_s2 <= y_neg_im_s1;
    power_s2 <= {{2{sq_re_s1[PWRW-1]}}, sq_re_s1} + {{2{sq_im_s1[PWRW-1]}}, sq_im_s1};
    rde_s2 <= rde_s1;
    qam_s2 <= qam_s1;
  end

  // stage 3: radius error, all candidates in parallel
  wire signed [DW-1:0] diff_qpsk = power_s2 - (RADIUS_QPSK - ERR_ROUND);
  wire signed [DW-1:0] diff_cma_qam = power_s2 - (RADIUS_CMA_QAM - ERR_ROUND);
  wire signed [DW-1:0] diff_inner = power_s2 - (RADIUS_INNER - ERR_ROUND);
  wire signed [DW-1:0] diff_outer = power_s2 - (RADIUS_OUTER - ERR_ROUND);
  wire below_inner = power_s2 < LIMIT_INNER;
  wire below_outer = power_s2 < LIMIT_OUTER;
  reg signed [DW-1:0] diff_sel;

  always @(*) begin
    if (!qam_s2) begin
      diff_sel = diff_qpsk;
    end else if (!rde_s2) begin
      diff_sel = diff_cma_qam;
    end else if (below_inner) begin
      diff_sel = diff_inner;
    end else if (below_outer) begin
      diff_sel = diff_qpsk;
    end else begin
      diff_sel = diff_outer;
    end
  end

  reg signed [YW-1:0] y_re_s3;
  reg signed [YW-1:0] y_neg_im_s3;
  reg signed [EW-1:0] err_s3;
  wire signed [DW-1:0] err_full = diff_sel >>> ERR_SHIFT;
  wire [DW-EW-1:0] unused_err = err_full[DW-1:EW];

  always @(posedge clk) begin
    y_re_s3 <= y_re_s2;
    y_neg_im_s3 <= y_neg_im_s2;
    err_s3 <= err_full[EW-1:0];
  end

  // stage 4: error times conjugated output
  reg signed [UW-1:0] u_re_s4;
  reg signed [UW-1:0] u_im_s4;

  always @(posedge clk) begin
    u_re_s4 <= err_s3 * y_re_s3;
    u_im_s4 <= err_s3 * y_neg_im_s3;
  end

  // stage 5: round and saturate
  wire signed [UW-1:0] r_re = (u_re_s4 + OUT_ROUND) >>> OUT_SHIFT;
  wire signed [UW-1:0] r_im = (u_im_s4 + OUT_ROUND) >>> OUT_SHIFT;
  wire [2*(UW-CW)-1:0] unused_round = {r_re[UW-1:CW], r_im[UW-1:CW]};

  always @(posedge clk) begin
    if (u_re_s4 >= SAT_HIGH) begin
      c_re <= C_MAX;
    end else if (u_re_s4 < SAT_LOW) begin
      c_re <= -C_MAX;
    end else begin
      c_re <= r_re[CW-1:0];
    end
    if (u_im_s4 >= SAT_HIGH) begin
      c_im <= C_MAX;
    end else if (u_im_s4 < SAT_LOW) begin
      c_im <= -C_MAX;
    end else begin
      c_im <= r_im[CW-1:0];
    end
  end

endmodule
