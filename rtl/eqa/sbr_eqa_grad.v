`include "sbr_defs.vh"

// error times stored input, summed over the slots of a block
module sbr_eqa_grad #(
    parameter P = 8,
    parameter NTAPS = 15
) (
    input clk,

    // per slot: X error re, im, Y error re, im, 16 bits each
    input [(P/8+1)*64-1:0] errors,
    // per slot: X re, X im, Y re, Y im, NTAPS samples each in tap order
    input [(P/8+1)*4*NTAPS*`SBR_SW-1:0] samples,

    // filter f, tap t: real part at field 2(f NTAPS + t), imaginary part next
    output [4*NTAPS*2*(26+$clog2(P/8+1))-1:0] sums
);

  localparam SW = `SBR_SW;
  localparam NE = P / 8 + 1;
  localparam LV = $clog2(NE);
  localparam CW = 16;
  localparam PW = 26;
  localparam UW = PW + LV;
  localparam SEGW = NTAPS * SW;
  localparam XW = 4 * SEGW;

  genvar f;
  genvar t;
  genvar j;
  generate
    for (f = 0; f < 4; f = f + 1) begin : g_filter
      // xx and xy use the X error, xy and yy the Y input
      localparam ERR_OFF = (f < 2) ? 0 : 2 * CW;
      localparam IN_OFF = (f % 2 == 0) ? 0 : 2 * SEGW;

      for (t = 0; t < NTAPS; t = t + 1) begin : g_tap
        wire [NE*PW-1:0] terms_re;
        wire [NE*PW-1:0] terms_im;

        for (j = 0; j < NE; j = j + 1) begin : g_slot
          sbr_cmul #(
              .AW(CW),
              .BW(SW),
              .OW(PW),
              .SHIFT(0)
          ) u_mul (
              .clk (clk),
              .a_re(errors[64*j+ERR_OFF+:CW]),
              .a_im(errors[64*j+ERR_OFF+CW+:CW]),
              .b_re(samples[XW*j+IN_OFF+SW*t+:SW]),
              .b_im(samples[XW*j+IN_OFF+SEGW+SW*t+:SW]),
              .p_re(terms_re[PW*j+:PW]),
              .p_im(terms_im[PW*j+:PW])
          );
        end

        sbr_eq_tree #(
            .N(NE),
            .IW(PW),
            .LEVELS(LV)
        ) u_tree_re (
            .clk  (clk),
            .terms(terms_re),
            .sum  (sums[UW*(2*(f*NTAPS+t))+:UW])
        );

        sbr_eq_tree #(
            .N(NE),
            .IW(PW),
            .LEVELS(LV)
        ) u_tree_im (
            .clk  (clk),
            .terms(terms_im),
            .sum  (sums[UW*(2*(f*NTAPS+t)+1)+:UW])
        );
      end
    end
  endgenerate

endmodule
