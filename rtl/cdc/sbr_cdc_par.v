`include "sbr_defs.vh"

module sbr_cdc_par #(
    parameter P = 8,
    parameter INVERSE = 0,
    parameter STAGE = 0,
    parameter DIST = 1,
    parameter PHASE0 = 0,
    parameter DW = 18,
    parameter OW = 18,
    parameter SHIFT = 15
) (
    input clk,
    input rst_n,
    input [2*DW*4*P-1:0] x,
    output [2*OW*4*P-1:0] y
);

  localparam L = 4 * P;
  localparam BW = DW + 1;

  genvar l;
  generate
    for (l = 0; l < L; l = l + 1) begin : g_lane
      wire signed [BW-1:0] bf_re;
      wire signed [BW-1:0] bf_im;

      // butterfly, upper lane takes the sum
      if ((l & DIST) == 0) begin : g_upper
        wire signed [DW-1:0] a_re = x[2*DW*l+:DW];
        wire signed [DW-1:0] a_im = x[2*DW*l+DW+:DW];
        wire signed [DW-1:0] b_re = x[2*DW*(l+DIST)+:DW];
        wire signed [DW-1:0] b_im = x[2*DW*(l+DIST)+DW+:DW];
        assign bf_re = a_re + b_re;
        assign bf_im = a_im + b_im;
      end else begin : g_lower
        wire signed [DW-1:0] a_re = x[2*DW*(l-DIST)+:DW];
        wire signed [DW-1:0] a_im = x[2*DW*(l-DIST)+DW+:DW];
        wire signed [DW-1:0] b_re = x[2*DW*l+:DW];
        wire signed [DW-1:0] b_im = x[2*DW*l+DW+:DW];
        assign bf_re = a_re - b_re;
        assign bf_im = a_im - b_im;
      end

      wire signed [OW-1:0] rot_re;
      wire signed [OW-1:0] rot_im;

      sbr_cdc_rot #(
          .P(P),
          .INVERSE(INVERSE),
          .STAGE(STAGE),
          .LANE(l),
          .PHASE0(PHASE0),
          .IW(BW),
          .OW(OW),
          .SHIFT(SHIFT)
      ) u_rot (
          .clk  (clk),
          .rst_n(rst_n),
          .x_re (bf_re),
          .x_im (bf_im),
          .y_re (rot_re),
          .y_im (rot_im)
      );

      assign y[2*OW*l+:OW] = rot_re;
      assign y[2*OW*l+OW+:OW] = rot_im;
    end
  endgenerate

endmodule
