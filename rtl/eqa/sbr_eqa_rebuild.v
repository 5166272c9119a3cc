`include "sbr_defs.vh"

module sbr_eqa_rebuild #(
    parameter NTAPS = 31
) (
    input clk,
    input rst_n,

    input start,
    input stop,
    input [5:0] select,
    input [2*NTAPS*2*`SBR_TAPW-1:0] sources,

    output window,
    output last,

    output result_valid,
    output [2*`SBR_TAPW-1:0] result_yx,
    output [2*`SBR_TAPW-1:0] result_yy
);

  `include "sbr_eqa_cd_tables.vh"

  localparam TAPW = `SBR_TAPW;
  localparam KW = 12;
  localparam LANES = 8;
  localparam PHASES = 4;
  localparam CW = 7;
  localparam [CW-1:0] LAST_COUNT = 7'd127;
  localparam [CW-1:0] COMPUTE_COUNT = NTAPS * PHASES;
  localparam PW = TAPW + KW + 1;
  localparam VW = 28;
  localparam signed [VW-1:0] ROUND = 1024;
  localparam FRAC = 11;
  localparam signed [VW-FRAC-1:0] TAP_MAX = 511;
  localparam signed [VW-FRAC-1:0] TAP_MIN = -511;
  localparam XY_BASE = NTAPS * 2 * TAPW;

  // window count, one per cycle from e + 1 to e + LR
  reg busy_q;
  reg [CW-1:0] count_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q  <= 1'b0;
      count_q <= {CW{1'b0}};
    end else if (stop) begin
      busy_q <= 1'b0;
    end else if (start) begin
      busy_q  <= 1'b1;
      count_q <= {CW{1'b0}};
    end else if (busy_q) begin
      if (count_q == LAST_COUNT) begin
        busy_q <= 1'b0;
      end
      count_q <= count_q + 1'b1;
    end
  end

  assign window = busy_q;
  assign last = busy_q & (count_q == LAST_COUNT);

  // output tap t takes four cycles, lane j of phase p carries source tap u = 8p + j
  wire compute = busy_q & (count_q < COMPUTE_COUNT);
  wire [4:0] out_tap = count_q[6:2];
  wire [1:0] phase = count_q[1:0];
  wire conjugate = select[5];
  wire [4:0] row = select[4:0];

  // kernel row by distance, zero past the last entry
  wire [2*KW-1:0] kernel_row[0:31];

  genvar d;
  generate
    for (d = 0; d < 32; d = d + 1) begin : g_row
      localparam [4:0] DISTANCE = d;
      assign kernel_row[d] = cd_kernel(row, DISTANCE);
    end
  endgenerate

  // stage 1: sources and kernel entries of the lanes
  reg valid_s1;
  reg first_s1;
  reg end_s1;
  reg [LANES*2*TAPW-1:0] yx_s1;
  reg [LANES*2*TAPW-1:0] yy_s1;
  reg [LANES*2*KW-1:0] kernel_s1;

  // stage 2: complex products
  reg valid_s2;
  reg first_s2;
  reg end_s2;
  reg [LANES*2*PW-1:0] yx_s2;
  reg [LANES*2*PW-1:0] yy_s2;

  // stage 3: sums over the four phases
  reg done_s3;
  reg signed [VW-1:0] yx_re_s3;
  reg signed [VW-1:0] yx_im_s3;
  reg signed [VW-1:0] yy_re_s3;
  reg signed [VW-1:0] yy_im_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      done_s3  <= 1'b0;
    end else if (stop) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      done_s3  <= 1'b0;
    end else begin
      valid_s1 <= compute;
      valid_s2 <= valid_s1;
      done_s3  <= valid_s2 & end_s2;
    end
  end

  always @(posedge clk) begin
    first_s1 <= phase == 2'd0;
    end_s1   <= phase == 2'd3;
    first_s2 <= first_s1;
    end_s2   <= end_s1;
  end

  genvar j;
  generate
    for (j = 0; j < LANES; j = j + 1) begin : g_lane
      localparam [2:0] LANE = j;
      localparam LAST_SOURCE = (j < 7) ? 6 - j : 0;

      // yy takes conj(h_xx[30 - u]) and yx takes -conj(h_xy[30 - u]); u = 31 is empty
      reg [2*TAPW-1:0] xx_tap;
      reg [2*TAPW-1:0] xy_tap;

      always @(*) begin
        case (phase)
          2'd0: begin
            xx_tap = sources[2*TAPW*(30-j)+:2*TAPW];
            xy_tap = sources[XY_BASE+2*TAPW*(30-j)+:2*TAPW];
          end
          2'd1: begin
            xx_tap = sources[2*TAPW*(22-j)+:2*TAPW];
            xy_tap = sources[XY_BASE+2*TAPW*(22-j)+:2*TAPW];
          end
          2'd2: begin
            xx_tap = sources[2*TAPW*(14-j)+:2*TAPW];
            xy_tap = sources[XY_BASE+2*TAPW*(14-j)+:2*TAPW];
          end
          default: begin
            xx_tap = (j < 7) ? sources[2*TAPW*LAST_SOURCE+:2*TAPW] : {2 * TAPW{1'b0}};
            xy_tap = (j < 7) ? sources[XY_BASE+2*TAPW*LAST_SOURCE+:2*TAPW] : {2 * TAPW{1'b0}};
          end
        endcase
      end

      wire signed [TAPW-1:0] xx_im = xx_tap[TAPW+:TAPW];
      wire signed [TAPW-1:0] xy_re = xy_tap[TAPW-1:0];

      // distance |t - u| picks the kernel entry
      wire [5:0] source = {1'b0, phase, LANE};
      wire [5:0] offset = {1'b0, out_tap} - source;
      wire [4:0] distance = offset[5] ? 5'd0 - offset[4:0] : offset[4:0];
      wire [2*KW-1:0] entry = kernel_row[distance];
      wire signed [KW-1:0] entry_im = entry[KW+:KW];

      always @(posedge clk) begin
        yy_s1[2*TAPW*j+:2*TAPW] <= {-xx_im, xx_tap[TAPW-1:0]};
        yx_s1[2*TAPW*j+:2*TAPW] <= {xy_tap[TAPW+:TAPW], -xy_re};
        kernel_s1[2*KW*j+:2*KW] <= {conjugate ? -entry_im : entry_im, entry[KW-1:0]};
      end

      // complex product of source and kernel
      wire signed [KW-1:0] k_re = kernel_s1[2*KW*j+:KW];
      wire signed [KW-1:0] k_im = kernel_s1[2*KW*j+KW+:KW];
      wire signed [TAPW-1:0] yx_a_re = yx_s1[2*TAPW*j+:TAPW];
      wire signed [TAPW-1:0] yx_a_im = yx_s1[2*TAPW*j+TAPW+:TAPW];
      wire signed [TAPW-1:0] yy_a_re = yy_s1[2*TAPW*j+:TAPW];
      wire signed [TAPW-1:0] yy_a_im = yy_s1[2*TAPW*j+TAPW+:TAPW];
      wire signed [PW-1:0] yx_re = yx_a_re * k_re - yx_a_im * k_im;
      wire signed [PW-1:0] yx_im = yx_a_re * k_im + yx_a_im * k_re;
      wire signed [PW-1:0] yy_re = yy_a_re * k_re - yy_a_im * k_im;
      wire signed [PW-1:0] yy_im = yy_a_re * k_im + yy_a_im * k_re;

      always @(posedge clk) begin
        yx_s2[2*PW*j+:2*PW] <= {yx_im, yx_re};
        yy_s2[2*PW*j+:2*PW] <= {yy_im, yy_re};
      end
    end
  endgenerate

  // sum of the lanes, with the rounding offset in the first phase
  reg signed [VW-1:0] yx_re_sum;
  reg signed [VW-1:0] yx_im_sum;
  reg signed [VW-1:0] yy_re_sum;
  reg signed [VW-1:0] yy_im_sum;
  integer lane;

  always @(*) begin
    yx_re_sum = first_s2 ? ROUND : yx_re_s3;
    yx_im_sum = first_s2 ? ROUND : yx_im_s3;
    yy_re_sum = first_s2 ? ROUND : yy_re_s3;
    yy_im_sum = first_s2 ? ROUND : yy_im_s3;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      yx_re_sum = yx_re_sum + {{(VW - PW) {yx_s2[2*PW*lane+PW-1]}}, yx_s2[2*PW*lane+:PW]};
      yx_im_sum = yx_im_sum + {{(VW - PW) {yx_s2[2*PW*lane+2*PW-1]}}, yx_s2[2*PW*lane+PW+:PW]};
      yy_re_sum = yy_re_sum + {{(VW - PW) {yy_s2[2*PW*lane+PW-1]}}, yy_s2[2*PW*lane+:PW]};
      yy_im_sum = yy_im_sum + {{(VW - PW) {yy_s2[2*PW*lane+2*PW-1]}}, yy_s2[2*PW*lane+PW+:PW]};
    end
  end

  always @(posedge clk) begin
    if (valid_s2) begin
      yx_re_s3 <= yx_re_sum;
      yx_im_s3 <= yx_im_sum;
      yy_re_s3 <= yy_re_sum;
      yy_im_s3 <= yy_im_sum;
    end
  end

  // one rounding per part
  function [TAPW-1:0] round_tap;
    input signed [VW-FRAC-1:0] scaled;
    begin
      if (scaled > TAP_MAX) begin
        round_tap = TAP_MAX[TAPW-1:0];
      end else if (scaled < TAP_MIN) begin
        round_tap = TAP_MIN[TAPW-1:0];
      end else begin
        round_tap = scaled[TAPW-1:0];
      end
    end
  endfunction

  assign result_valid = done_s3;
  assign result_yx = {round_tap(yx_im_s3[VW-1:FRAC]), round_tap(yx_re_s3[VW-1:FRAC])};
  assign result_yy = {round_tap(yy_im_s3[VW-1:FRAC]), round_tap(yy_re_s3[VW-1:FRAC])};

endmodule
