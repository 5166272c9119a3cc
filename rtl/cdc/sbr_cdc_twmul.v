module sbr_cdc_twmul #(
    parameter P = 8,
    parameter PHASE0 = 0,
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

  wire signed [TWW-1:0] w_re;
  wire signed [TWW-1:0] w_im;

  generate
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
  endgenerate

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

endmodule
