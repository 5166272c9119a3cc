`include "sbr_defs.vh"

module sbr_eq_group #(
    parameter NTAPS = 4
) (
    input clk,

    input [NTAPS*`SBR_SW-1:0] a_re,
    input [NTAPS*`SBR_SW-1:0] a_im,
    input [NTAPS*`SBR_SW-1:0] b_re,
    input [NTAPS*`SBR_SW-1:0] b_im,

    input [2*NTAPS*`SBR_TAPW-1:0] taps_a,
    input [2*NTAPS*`SBR_TAPW-1:0] taps_b,

    output [`SBR_YW-1:0] out_re,
    output [`SBR_YW-1:0] out_im
);

  // one equalizer filter cut to one group of eight products
  sbr_eq_fir #(
      .NTAPS(NTAPS)
  ) u_fir (
      .clk   (clk),
      .a_re  (a_re),
      .a_im  (a_im),
      .b_re  (b_re),
      .b_im  (b_im),
      .taps_a(taps_a),
      .taps_b(taps_b),
      .out_re(out_re),
      .out_im(out_im)
  );

endmodule
