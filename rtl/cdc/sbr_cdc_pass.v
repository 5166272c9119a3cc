module sbr_cdc_pass #(
    parameter IW = 19,
    parameter OW = 18,
    parameter SHIFT = 15,
    parameter QUARTER = 0
) (
    input clk,
    input signed [IW-1:0] x_re,
    input signed [IW-1:0] x_im,
    output signed [OW-1:0] y_re,
    output signed [OW-1:0] y_im
);

  localparam TW_FRAC = 14;
  localparam DROP = SHIFT - TW_FRAC;
  localparam XW = IW + 1;
  localparam signed [XW-1:0] ROUND = (DROP > 0) ? ({{(XW - 1) {1'b0}}, 1'b1} <<< (DROP - 1)) : {XW{1'b0}};
  localparam signed [XW-1:0] OUT_MAX = {{(XW - OW + 1) {1'b0}}, {(OW - 1) {1'b1}}};
  localparam signed [XW-1:0] OUT_MIN = -OUT_MAX;

  wire signed [XW-1:0] ext_re = {x_re[IW-1], x_re};
  wire signed [XW-1:0] ext_im = {x_im[IW-1], x_im};

  // rotation by 0, -j (QUARTER 1) or +j (QUARTER 2)
  reg signed  [XW-1:0] re_s1;
  reg signed  [XW-1:0] im_s1;

  always @(posedge clk) begin
    if (QUARTER == 1) begin
      re_s1 <= ext_im;
      im_s1 <= -ext_re;
    end else if (QUARTER == 2) begin
      re_s1 <= -ext_im;
      im_s1 <= ext_re;
    end else begin
      re_s1 <= ext_re;
      im_s1 <= ext_im;
    end
  end

  // round half up and shift
  reg signed [XW-1:0] re_s2;
  reg signed [XW-1:0] im_s2;

  always @(posedge clk) begin
    re_s2 <= (re_s1 + ROUND) >>> DROP;
    im_s2 <= (im_s1 + ROUND) >>> DROP;
  end

  // saturate
  reg signed [OW-1:0] re_s3;
  reg signed [OW-1:0] im_s3;

  always @(posedge clk) begin
    if (re_s2 > OUT_MAX) begin
      re_s3 <= OUT_MAX[OW-1:0];
    end else if (re_s2 < OUT_MIN) begin
      re_s3 <= OUT_MIN[OW-1:0];
    end else begin
      re_s3 <= re_s2[OW-1:0];
    end
    if (im_s2 > OUT_MAX) begin
      im_s3 <= OUT_MAX[OW-1:0];
    end else if (im_s2 < OUT_MIN) begin
      im_s3 <= OUT_MIN[OW-1:0];
    end else begin
      im_s3 <= im_s2[OW-1:0];
    end
  end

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

  assign y_re = re_s5;
  assign y_im = im_s5;

endmodule
