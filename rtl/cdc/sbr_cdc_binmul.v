`include "sbr_defs.vh"

module sbr_cdc_binmul #(
    parameter P  = 8,
    parameter DW = 18
) (
    input clk,
    input [2*DW*4*P-1:0] x,
    input [2*`SBR_CW*4*P-1:0] coef,
    output [2*DW*4*P-1:0] y
);

  localparam CW = `SBR_CW;
  localparam L = 4 * P;
  localparam COEF_FRAC = 11;

  genvar l;
  generate
    for (l = 0; l < L; l = l + 1) begin : g_lane
      wire signed [DW-1:0] prod_re;
      wire signed [DW-1:0] prod_im;

      sbr_cmul #(
          .AW(DW),
          .BW(CW),
          .OW(DW),
          .SHIFT(COEF_FRAC)
      ) u_cmul (
          .clk (clk),
          .a_re(x[2*DW*l+:DW]),
          .a_im(x[2*DW*l+DW+:DW]),
          .b_re(coef[2*CW*l+:CW]),
          .b_im(coef[2*CW*l+CW+:CW]),
          .p_re(prod_re),
          .p_im(prod_im)
      );

      assign y[2*DW*l+:DW] = prod_re;
      assign y[2*DW*l+DW+:DW] = prod_im;
    end
  endgenerate

endmodule
