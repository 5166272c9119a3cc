module sbr_cdc_pass #(
    parameter P = 8,
    parameter PHASE0 = 0,
    parameter VARYING = 0,
    parameter EIGHTH = 0,
    parameter IW = 19,
    parameter OW = 18,
    parameter SHIFT = 15
) (
    input clk,
    input rst_n,
    input [3*(64/P)-1:0] codes,
    input signed [IW-1:0] x_re,
    input signed [IW-1:0] x_im,
    output signed [OW-1:0] y_re,
    output signed [OW-1:0] y_im
);

  localparam T = 64 / P;
  localparam PHW = (T > 1) ? $clog2(T) : 1;
  localparam TW_FRAC = 14;
  localparam DROP = SHIFT - TW_FRAC;

  // code of the current point: {eighth, quadrant}
  wire [2:0] code;

  generate
    if (VARYING != 0 && T > 1) begin : g_select
      reg [PHW-1:0] phase;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          phase <= PHASE0[PHW-1:0];
        end else begin
          phase <= phase + 1'b1;
        end
      end

      assign code = codes[3*phase+:3];
    end else begin : g_fixed
      wire unused_reset = rst_n;
      wire unused_codes = &{1'b0, codes};
      assign code = codes[2:0];
    end
  endgenerate

  wire [1:0] quadrant = code[1:0];
  wire swap = quadrant[0];
  wire negate_re = quadrant[1];
  wire negate_im = quadrant[1] ^ quadrant[0];

  generate
    if (EIGHTH != 0) begin : g_eighth
      localparam AW = IW + 1;
      localparam XW = AW + TW_FRAC + 2;
      localparam signed [XW-1:0] ROUND = {{(XW - 1) {1'b0}}, 1'b1} <<< (SHIFT - 1);
      localparam signed [XW-1:0] ROUND_NEG = ROUND + 1'b1;

      wire signed [AW-1:0] ext_re = {x_re[IW-1], x_re};
      wire signed [AW-1:0] ext_im = {x_im[IW-1], x_im};

      // (1 - j) ahead of the gain
      reg signed [AW-1:0] a_re_s1;
      reg signed [AW-1:0] a_im_s1;
      reg eighth_s1;
      reg [1:0] quadrant_s1;

      always @(posedge clk) begin
        if (code[2]) begin
          a_re_s1 <= ext_re + ext_im;
          a_im_s1 <= ext_im - ext_re;
        end else begin
          a_re_s1 <= ext_re;
          a_im_s1 <= ext_im;
        end
        eighth_s1   <= code[2];
        quadrant_s1 <= quadrant;
      end

      // 11585 = 2^13 + 2^11 + 2^10 + 2^8 + 2^6 + 1, or 2^14 for the unit rotation
      wire signed [XW-1:0] wide_re = {{(XW - AW) {a_re_s1[AW-1]}}, a_re_s1};
      wire signed [XW-1:0] wide_im = {{(XW - AW) {a_im_s1[AW-1]}}, a_im_s1};

      reg signed [XW-1:0] high_re_s2;
      reg signed [XW-1:0] high_im_s2;
      reg signed [XW-1:0] low_re_s2;
      reg signed [XW-1:0] low_im_s2;
      reg [1:0] quadrant_s2;

      always @(posedge clk) begin
        if (eighth_s1) begin
          high_re_s2 <= (wide_re <<< 13) + (wide_re <<< 11) + (wide_re <<< 10);
          high_im_s2 <= (wide_im <<< 13) + (wide_im <<< 11) + (wide_im <<< 10);
          low_re_s2  <= (wide_re <<< 8) + (wide_re <<< 6) + wide_re;
          low_im_s2  <= (wide_im <<< 8) + (wide_im <<< 6) + wide_im;
        end else begin
          high_re_s2 <= wide_re <<< TW_FRAC;
          high_im_s2 <= wide_im <<< TW_FRAC;
          low_re_s2  <= {XW{1'b0}};
          low_im_s2  <= {XW{1'b0}};
        end
        quadrant_s2 <= quadrant_s1;
      end

      // product, then the quarter turn
      wire signed [XW-1:0] prod_re = high_re_s2 + low_re_s2;
      wire signed [XW-1:0] prod_im = high_im_s2 + low_im_s2;

      reg signed [XW-1:0] turn_re_s3;
      reg signed [XW-1:0] turn_im_s3;
      reg negate_re_s3;
      reg negate_im_s3;

      always @(posedge clk) begin
        turn_re_s3 <= quadrant_s2[0] ? prod_im : prod_re;
        turn_im_s3 <= quadrant_s2[0] ? prod_re : prod_im;
        negate_re_s3 <= quadrant_s2[1];
        negate_im_s3 <= quadrant_s2[1] ^ quadrant_s2[0];
      end

      // the negation shares the rounding add, ~v + 1 + round
      reg signed [XW-1:0] re_s4;
      reg signed [XW-1:0] im_s4;

      always @(posedge clk) begin
        re_s4 <= (negate_re_s3 ? (~turn_re_s3 + ROUND_NEG) : (turn_re_s3 + ROUND)) >>> SHIFT;
        im_s4 <= (negate_im_s3 ? (~turn_im_s3 + ROUND_NEG) : (turn_im_s3 + ROUND)) >>> SHIFT;
      end

      // saturate
      wire signed [OW-1:0] re_s5;
      wire signed [OW-1:0] im_s5;

      sbr_sat #(
          .IW(XW),
          .OW(OW)
      ) u_sat (
          .clk(clk),
          .in_re(re_s4),
          .in_im(im_s4),
          .out_re(re_s5),
          .out_im(im_s5)
      );

      wire unused_swap = &{1'b0, swap, negate_re, negate_im};

      assign y_re = re_s5;
      assign y_im = im_s5;
    end else begin : g_quarter
      localparam XW = IW + 1;
      localparam signed [XW-1:0] ROUND = (DROP > 0) ? ({{(XW - 1) {1'b0}}, 1'b1} <<< (DROP - 1)) : {XW{1'b0}};
      localparam signed [XW-1:0] ROUND_NEG = ROUND + 1'b1;

      wire signed [XW-1:0] ext_re = {x_re[IW-1], x_re};
      wire signed [XW-1:0] ext_im = {x_im[IW-1], x_im};

      // quarter turn
      reg signed [XW-1:0] re_s1;
      reg signed [XW-1:0] im_s1;
      reg negate_re_s1;
      reg negate_im_s1;

      always @(posedge clk) begin
        re_s1 <= swap ? ext_im : ext_re;
        im_s1 <= swap ? ext_re : ext_im;
        negate_re_s1 <= negate_re;
        negate_im_s1 <= negate_im;
      end

      // round half up and shift, with the negation in the same add
      reg signed [XW-1:0] re_s2;
      reg signed [XW-1:0] im_s2;

      always @(posedge clk) begin
        re_s2 <= (negate_re_s1 ? (~re_s1 + ROUND_NEG) : (re_s1 + ROUND)) >>> DROP;
        im_s2 <= (negate_im_s1 ? (~im_s1 + ROUND_NEG) : (im_s1 + ROUND)) >>> DROP;
      end

      // saturate
      wire signed [OW-1:0] re_s3;
      wire signed [OW-1:0] im_s3;

      sbr_sat #(
          .IW(XW),
          .OW(OW)
      ) u_sat (
          .clk(clk),
          .in_re(re_s2),
          .in_im(im_s2),
          .out_re(re_s3),
          .out_im(im_s3)
      );

      // match the multiplier latency
      reg signed [OW-1:0] re_s4;
      reg signed [OW-1:0] im_s4;
      reg signed [OW-1:0] re_s5;
      reg signed [OW-1:0] im_s5;

      always @(posedge clk) begin
        re_s4 <= re_s3;
        im_s4 <= im_s3;
        re_s5 <= re_s4;
        im_s5 <= im_s4;
      end

      wire unused_eighth = code[2];

      assign y_re = re_s5;
      assign y_im = im_s5;
    end
  endgenerate

endmodule
