module sbr_cdc_twmul #(
    parameter P = 8,
    parameter PHASE0 = 0,
    parameter CONSTANT = 0,
    parameter signed [15:0] W_RE = 16'sd16384,
    parameter signed [15:0] W_IM = 16'sd0,
    parameter IW = 19,
    parameter OW = 18,
    parameter SHIFT = 15
) (
    input clk,
    input rst_n,
    input [2*16*(64/P)-1:0] twiddles,
    input signed [IW-1:0] x_re,
    input signed [IW-1:0] x_im,
    output signed [OW-1:0] y_re,
    output signed [OW-1:0] y_im
);

  localparam T = 64 / P;
  localparam PHW = (T > 1) ? $clog2(T) : 1;
  localparam TWW = 16;

  // digit i of the canonical signed-digit form of c, -1, 0 or 1
  function integer csd_digit;
    input integer c;
    input integer i;
    integer rest;
    integer k;
    integer d;
    begin
      rest = c;
      csd_digit = 0;
      for (k = 0; k <= i; k = k + 1) begin
        d = (rest % 2 != 0) ? 2 - (((rest % 4) + 4) % 4) : 0;
        if (k == i) csd_digit = d;
        rest = (rest - d) / 2;
      end
    end
  endfunction

  generate
    if (CONSTANT != 0) begin : g_constant
      localparam PW = IW + TWW;
      localparam SW = PW + 1;
      localparam signed [SW-1:0] ROUND = {{(SW - 1) {1'b0}}, 1'b1} <<< (SHIFT - 1);
      localparam integer CONST_RE = {{(32 - TWW) {W_RE[TWW-1]}}, W_RE};
      localparam integer CONST_IM = {{(32 - TWW) {W_IM[TWW-1]}}, W_IM};

      wire unused_inputs = &{1'b0, rst_n, twiddles};

      // input register
      reg signed [IW-1:0] a_re_s1;
      reg signed [IW-1:0] a_im_s1;

      always @(posedge clk) begin
        a_re_s1 <= x_re;
        a_im_s1 <= x_im;
      end

      // shift-add products, the same exact values as the general multiplier
      wire signed [PW-1:0] wide_re = {{(PW - IW) {a_re_s1[IW-1]}}, a_re_s1};
      wire signed [PW-1:0] wide_im = {{(PW - IW) {a_im_s1[IW-1]}}, a_im_s1};
      wire signed [PW-1:0] rr_sum[0:TWW];
      wire signed [PW-1:0] ii_sum[0:TWW];
      wire signed [PW-1:0] ri_sum[0:TWW];
      wire signed [PW-1:0] ir_sum[0:TWW];

      assign rr_sum[0] = {PW{1'b0}};
      assign ii_sum[0] = {PW{1'b0}};
      assign ri_sum[0] = {PW{1'b0}};
      assign ir_sum[0] = {PW{1'b0}};

      genvar i;
      for (i = 0; i < TWW; i = i + 1) begin : g_digit
        localparam integer DIGIT_RE = csd_digit(CONST_RE, i);
        localparam integer DIGIT_IM = csd_digit(CONST_IM, i);

        if (DIGIT_RE > 0) begin : g_re_add
          assign rr_sum[i+1] = rr_sum[i] + (wide_re <<< i);
          assign ir_sum[i+1] = ir_sum[i] + (wide_im <<< i);
        end else if (DIGIT_RE < 0) begin : g_re_sub
          assign rr_sum[i+1] = rr_sum[i] - (wide_re <<< i);
          assign ir_sum[i+1] = ir_sum[i] - (wide_im <<< i);
        end else begin : g_re_skip
          assign rr_sum[i+1] = rr_sum[i];
          assign ir_sum[i+1] = ir_sum[i];
        end

        if (DIGIT_IM > 0) begin : g_im_add
          assign ii_sum[i+1] = ii_sum[i] + (wide_im <<< i);
          assign ri_sum[i+1] = ri_sum[i] + (wide_re <<< i);
        end else if (DIGIT_IM < 0) begin : g_im_sub
          assign ii_sum[i+1] = ii_sum[i] - (wide_im <<< i);
          assign ri_sum[i+1] = ri_sum[i] - (wide_re <<< i);
        end else begin : g_im_skip
          assign ii_sum[i+1] = ii_sum[i];
          assign ri_sum[i+1] = ri_sum[i];
        end
      end

      reg signed [PW-1:0] rr_s2;
      reg signed [PW-1:0] ii_s2;
      reg signed [PW-1:0] ri_s2;
      reg signed [PW-1:0] ir_s2;

      always @(posedge clk) begin
        rr_s2 <= rr_sum[TWW];
        ii_s2 <= ii_sum[TWW];
        ri_s2 <= ri_sum[TWW];
        ir_s2 <= ir_sum[TWW];
      end

      // sums
      reg signed [SW-1:0] re_s3;
      reg signed [SW-1:0] im_s3;

      always @(posedge clk) begin
        re_s3 <= rr_s2 - ii_s2;
        im_s3 <= ri_s2 + ir_s2;
      end

      // round half up and shift
      reg signed [SW-1:0] re_s4;
      reg signed [SW-1:0] im_s4;

      always @(posedge clk) begin
        re_s4 <= (re_s3 + ROUND) >>> SHIFT;
        im_s4 <= (im_s3 + ROUND) >>> SHIFT;
      end

      // saturate
      wire signed [OW-1:0] re_s5;
      wire signed [OW-1:0] im_s5;

      sbr_sat #(
          .IW(SW),
          .OW(OW)
      ) u_sat (
          .clk(clk),
          .in_re(re_s4),
          .in_im(im_s4),
          .out_re(re_s5),
          .out_im(im_s5)
      );

      assign y_re = re_s5;
      assign y_im = im_s5;
    end else begin : g_general
      wire signed [TWW-1:0] w_re;
      wire signed [TWW-1:0] w_im;

      if (T > 1) begin : g_select
        reg [PHW-1:0] phase;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            phase <= PHASE0[PHW-1:0];
          end else begin
            phase <= phase + 1'b1;
          end
        end

        assign w_re = twiddles[2*TWW*phase+:TWW];
        assign w_im = twiddles[2*TWW*phase+TWW+:TWW];
      end else begin : g_fixed
        wire unused_reset = rst_n;
        assign w_re = twiddles[0+:TWW];
        assign w_im = twiddles[TWW+:TWW];
      end

      sbr_cmul #(
          .AW(IW),
          .BW(TWW),
          .OW(OW),
          .SHIFT(SHIFT)
      ) u_cmul (
          .clk (clk),
          .a_re(x_re),
          .a_im(x_im),
          .b_re(w_re),
          .b_im(w_im),
          .p_re(y_re),
          .p_im(y_im)
      );
    end
  endgenerate

endmodule
