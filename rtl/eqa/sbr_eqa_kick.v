`include "sbr_defs.vh"

// half sum and half difference of the x and y filters, the odd kick with y turned by j
module sbr_eqa_kick #(
    parameter NTAPS = 15
) (
    input odd,
    input [4*NTAPS*2*24-1:0] acc_state,
    output [4*NTAPS*2*24-1:0] kick_acc
);

  localparam AW = 24;
  localparam FRAC = 14;
  localparam TAPW = `SBR_TAPW;
  localparam [FRAC-1:0] ROUND = 14'd8192;

  genvar t;
  genvar f;
  generate
    for (t = 0; t < NTAPS; t = t + 1) begin : g_tap
      for (f = 0; f < 2; f = f + 1) begin : g_input
        // xx, xy are filters f, yx, yy are filters f + 2
        localparam KX = 2 * (f * NTAPS + t);
        localparam KY = 2 * ((f + 2) * NTAPS + t);
        wire signed [TAPW-1:0] x_re = acc_state[AW*KX+FRAC+:TAPW];
        wire signed [TAPW-1:0] x_im = acc_state[AW*(KX+1)+FRAC+:TAPW];
        wire signed [TAPW-1:0] y_re = acc_state[AW*KY+FRAC+:TAPW];
        wire signed [TAPW-1:0] y_im = acc_state[AW*(KY+1)+FRAC+:TAPW];
        wire [2*FRAC-1:0] unused_fraction = {
          acc_state[AW*KX+:FRAC] ^ acc_state[AW*(KX+1)+:FRAC],
          acc_state[AW*KY+:FRAC] ^ acc_state[AW*(KY+1)+:FRAC]
        };

        // even kick: x + y and y - x; odd kick: x + j y and j x + y
        wire signed [TAPW:0] new_x_re = odd ? x_re - y_im : x_re + y_re;
        wire signed [TAPW:0] new_x_im = odd ? x_im + y_re : x_im + y_im;
        wire signed [TAPW:0] new_y_re = odd ? y_re - x_im : y_re - x_re;
        wire signed [TAPW:0] new_y_im = odd ? y_im + x_re : y_im - x_im;
        wire [3:0] unused_half = {new_x_re[0], new_x_im[0], new_y_re[0], new_y_im[0]};

        assign kick_acc[AW*KX+:AW] = {new_x_re[TAPW:1], ROUND};
        assign kick_acc[AW*(KX+1)+:AW] = {new_x_im[TAPW:1], ROUND};
        assign kick_acc[AW*KY+:AW] = {new_y_re[TAPW:1], ROUND};
        assign kick_acc[AW*(KY+1)+:AW] = {new_y_im[TAPW:1], ROUND};
      end
    end
  endgenerate

endmodule
