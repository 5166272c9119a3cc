`include "sbr_defs.vh"

// correlation of the two outputs over windows of equalizer beats
module sbr_eqa_sing (
    input clk,
    input rst_n,

    input flush,
    input beat_valid,
    // slot 0 output symbol: X re, X im, Y re, Y im
    input [4*`SBR_YW-1:0] sym,

    output reg singular
);

  localparam YW = `SBR_YW;
  localparam SHIFT = 4;
  localparam AW = YW - SHIFT;
  localparam PW = 2 * AW;
  localparam WINDOW_LOG2 = 10;
  localparam CORW = PW + 1 + WINDOW_LOG2;
  localparam POWW = PW + WINDOW_LOG2;
  localparam RW = CORW - WINDOW_LOG2;
  localparam QW = 2 * RW;

  wire signed [AW-1:0] xr = sym[SHIFT+:AW];
  wire signed [AW-1:0] xi = sym[YW+SHIFT+:AW];
  wire signed [AW-1:0] yr = sym[2*YW+SHIFT+:AW];
  wire signed [AW-1:0] yi = sym[3*YW+SHIFT+:AW];
  wire [4*SHIFT-1:0] unused_lsb = {
    sym[0+:SHIFT], sym[YW+:SHIFT], sym[2*YW+:SHIFT], sym[3*YW+:SHIFT]
  };

  // stage 1: products
  reg valid_q1;
  reg signed [PW-1:0] rr_q1;
  reg signed [PW-1:0] ii_q1;
  reg signed [PW-1:0] ir_q1;
  reg signed [PW-1:0] ri_q1;
  reg signed [PW-1:0] xx_re_q1;
  reg signed [PW-1:0] xx_im_q1;
  reg signed [PW-1:0] yy_re_q1;
  reg signed [PW-1:0] yy_im_q1;

  always @(posedge clk) begin
    rr_q1 <= xr * yr;
    ii_q1 <= xi * yi;
    ir_q1 <= xi * yr;
    ri_q1 <= xr * yi;
    xx_re_q1 <= xr * xr;
    xx_im_q1 <= xi * xi;
    yy_re_q1 <= yr * yr;
    yy_im_q1 <= yi * yi;
  end

  // stage 2: x times conjugated y, powers
  reg valid_q2;
  reg signed [PW:0] cor_re_q2;
  reg signed [PW:0] cor_im_q2;
  reg [PW-1:0] pow_x_q2;
  reg [PW-1:0] pow_y_q2;

  always @(posedge clk) begin
    cor_re_q2 <= {rr_q1[PW-1], rr_q1} + {ii_q1[PW-1], ii_q1};
    cor_im_q2 <= {ir_q1[PW-1], ir_q1} - {ri_q1[PW-1], ri_q1};
    pow_x_q2  <= xx_re_q1 + xx_im_q1;
    pow_y_q2  <= yy_re_q1 + yy_im_q1;
  end

  // stage 3: window sums
  reg [WINDOW_LOG2-1:0] count;
  reg signed [CORW-1:0] sum_re;
  reg signed [CORW-1:0] sum_im;
  reg [POWW-1:0] sum_x;
  reg [POWW-1:0] sum_y;
  reg done_q3;
  reg signed [CORW-1:0] total_re_q3;
  reg signed [CORW-1:0] total_im_q3;
  reg [POWW-1:0] total_x_q3;
  reg [POWW-1:0] total_y_q3;
  wire last = count == {WINDOW_LOG2{1'b1}};
  wire signed [CORW-1:0] next_re = sum_re + {{WINDOW_LOG2{cor_re_q2[PW]}}, cor_re_q2};
  wire signed [CORW-1:0] next_im = sum_im + {{WINDOW_LOG2{cor_im_q2[PW]}}, cor_im_q2};
  wire [POWW-1:0] next_x = sum_x + {{WINDOW_LOG2{1'b0}}, pow_x_q2};
  wire [POWW-1:0] next_y = sum_y + {{WINDOW_LOG2{1'b0}}, pow_y_q2};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q1 <= 1'b0;
      valid_q2 <= 1'b0;
      count <= {WINDOW_LOG2{1'b0}};
      sum_re <= {CORW{1'b0}};
      sum_im <= {CORW{1'b0}};
      sum_x <= {POWW{1'b0}};
      sum_y <= {POWW{1'b0}};
      done_q3 <= 1'b0;
    end else if (flush) begin
      valid_q1 <= 1'b0;
      valid_q2 <= 1'b0;
      count <= {WINDOW_LOG2{1'b0}};
      sum_re <= {CORW{1'b0}};
      sum_im <= {CORW{1'b0}};
      sum_x <= {POWW{1'b0}};
      sum_y <= {POWW{1'b0}};
      done_q3 <= 1'b0;
    end else begin
      valid_q1 <= beat_valid;
      valid_q2 <= valid_q1;
      done_q3  <= valid_q2 & last;
      if (valid_q2) begin
        count <= count + 1'b1;
        if (last) begin
          sum_re <= {CORW{1'b0}};
          sum_im <= {CORW{1'b0}};
          sum_x  <= {POWW{1'b0}};
          sum_y  <= {POWW{1'b0}};
        end else begin
          sum_re <= next_re;
          sum_im <= next_im;
          sum_x  <= next_x;
          sum_y  <= next_y;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (valid_q2 && last) begin
      total_re_q3 <= next_re;
      total_im_q3 <= next_im;
      total_x_q3  <= next_x;
      total_y_q3  <= next_y;
    end
  end

  // stage 4: squares of the scaled sums
  wire signed [RW-1:0] mean_re = total_re_q3[WINDOW_LOG2+:RW];
  wire signed [RW-1:0] mean_im = total_im_q3[WINDOW_LOG2+:RW];
  wire [PW-1:0] mean_x = total_x_q3[WINDOW_LOG2+:PW];
  wire [PW-1:0] mean_y = total_y_q3[WINDOW_LOG2+:PW];
  wire [3*WINDOW_LOG2-1:0] unused_sums = {
    total_re_q3[0+:WINDOW_LOG2], total_im_q3[0+:WINDOW_LOG2], total_x_q3[0+:WINDOW_LOG2]
  };
  wire [WINDOW_LOG2-1:0] unused_sum_y = total_y_q3[0+:WINDOW_LOG2];
  reg done_q4;
  reg [QW-1:0] cor_re2_q4;
  reg [QW-1:0] cor_im2_q4;
  reg [2*PW-1:0] pow_q4;

  always @(posedge clk) begin
    cor_re2_q4 <= mean_re * mean_re;
    cor_im2_q4 <= mean_im * mean_im;
    pow_q4 <= mean_x * mean_y;
  end

  // stage 5: |c|^2
  reg done_q5;
  reg [QW:0] cor2_q5;
  reg [2*PW-1:0] pow_q5;

  always @(posedge clk) begin
    cor2_q5 <= {1'b0, cor_re2_q4} + {1'b0, cor_im2_q4};
    pow_q5  <= pow_q4;
  end

  // stage 6: |rho|^2 above one half
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q4  <= 1'b0;
      done_q5  <= 1'b0;
      singular <= 1'b0;
    end else if (flush) begin
      done_q4  <= 1'b0;
      done_q5  <= 1'b0;
      singular <= 1'b0;
    end else begin
      done_q4  <= done_q3;
      done_q5  <= done_q4;
      singular <= done_q5 && ({cor2_q5, 1'b0} > {{(QW + 2 - 2 * PW) {1'b0}}, pow_q5});
    end
  end

endmodule
