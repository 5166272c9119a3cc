module sbr_cmul #(
    parameter AW = 12,
    parameter BW = 12,
    parameter OW = 12,
    parameter SHIFT = 11
) (
    input clk,
    input signed [AW-1:0] a_re,
    input signed [AW-1:0] a_im,
    input signed [BW-1:0] b_re,
    input signed [BW-1:0] b_im,
    output signed [OW-1:0] p_re,
    output signed [OW-1:0] p_im
);

  localparam PW = AW + BW;
  localparam SW = PW + 1;
  localparam signed [SW-1:0] ROUND = (SHIFT > 0) ? ({{(SW - 1) {1'b0}}, 1'b1} <<< (SHIFT - 1)) : {SW{1'b0}};

  // input register
  reg signed [AW-1:0] a_re_s1;
  reg signed [AW-1:0] a_im_s1;
  reg signed [BW-1:0] b_re_s1;
  reg signed [BW-1:0] b_im_s1;

  always @(posedge clk) begin
    a_re_s1 <= a_re;
    a_im_s1 <= a_im;
    b_re_s1 <= b_re;
    b_im_s1 <= b_im;
  end

  // partial products
  reg signed [PW-1:0] rr_s2;
  reg signed [PW-1:0] ii_s2;
  reg signed [PW-1:0] ri_s2;
  reg signed [PW-1:0] ir_s2;

  always @(posedge clk) begin
    rr_s2 <= a_re_s1 * b_re_s1;
    ii_s2 <= a_im_s1 * b_im_s1;
    ri_s2 <= a_re_s1 * b_im_s1;
    ir_s2 <= a_im_s1 * b_re_s1;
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

  assign p_re = re_s5;
  assign p_im = im_s5;

endmodule
