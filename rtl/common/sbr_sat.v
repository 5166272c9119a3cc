module sbr_sat #(
    parameter IW = 20,
    parameter OW = 18
) (
    input clk,
    input signed [IW-1:0] in_re,
    input signed [IW-1:0] in_im,
    output signed [OW-1:0] out_re,
    output signed [OW-1:0] out_im
);

  // symmetric limits, the most negative code is never produced
  localparam signed [IW-1:0] OUT_MAX = {{(IW - OW + 1) {1'b0}}, {(OW - 1) {1'b1}}};
  localparam signed [IW-1:0] OUT_MIN = -OUT_MAX;

  reg signed [OW-1:0] re_q;
  reg signed [OW-1:0] im_q;

  always @(posedge clk) begin
    if (in_re > OUT_MAX) begin
      re_q <= OUT_MAX[OW-1:0];
    end else if (in_re < OUT_MIN) begin
      re_q <= OUT_MIN[OW-1:0];
    end else begin
      re_q <= in_re[OW-1:0];
    end
    if (in_im > OUT_MAX) begin
      im_q <= OUT_MAX[OW-1:0];
    end else if (in_im < OUT_MIN) begin
      im_q <= OUT_MIN[OW-1:0];
    end else begin
      im_q <= in_im[OW-1:0];
    end
  end

  assign out_re = re_q;
  assign out_im = im_q;

endmodule
