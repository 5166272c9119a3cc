`include "sbr_defs.vh"

module sbr_cdc_rot #(
    parameter P = 8,
    parameter INVERSE = 0,
    parameter STAGE = 0,
    parameter LANE = 0,
    parameter PHASE0 = 0,
    parameter IW = 19,
    parameter OW = 18,
    parameter SHIFT = 15
) (
    input clk,
    input rst_n,
    input signed [IW-1:0] x_re,
    input signed [IW-1:0] x_im,
    output signed [OW-1:0] y_re,
    output signed [OW-1:0] y_im
);

  `include "sbr_cdc_twiddle.vh"

  localparam T = 64 / P;
  localparam L = 4 * P;
  localparam TWW = 16;

  function integer twiddle_exponent;
    input integer n;
    integer span;
    begin
      if (INVERSE != 0) begin
        if (STAGE <= 6 && ((n >> (STAGE + 1)) & 1) == 1) begin
          twiddle_exponent = (n % (1 << (STAGE + 1))) << (6 - STAGE);
        end else begin
          twiddle_exponent = 0;
        end
      end else begin
        span = 1 << (7 - STAGE);
        if ((n & span) != 0) begin
          twiddle_exponent = (n % span) << STAGE;
        end else begin
          twiddle_exponent = 0;
        end
      end
    end
  endfunction

  function integer phase_class;
    input integer lane;
    integer t;
    integer e;
    integer zero;
    integer quarter;
    begin
      zero = 1;
      quarter = 1;
      for (t = 0; t < T; t = t + 1) begin
        e = twiddle_exponent(t * L + lane);
        if (e != 0) zero = 0;
        if (e != 64) quarter = 0;
      end
      phase_class = (zero != 0) ? 0 : ((quarter != 0) ? 1 : 2);
    end
  endfunction

  localparam CLASS = phase_class(LANE);

  generate
    if (CLASS == 0) begin : g_unit
      wire unused_reset = rst_n;

      sbr_cdc_pass #(
          .IW(IW),
          .OW(OW),
          .SHIFT(SHIFT),
          .QUARTER(0)
      ) u_pass (
          .clk (clk),
          .x_re(x_re),
          .x_im(x_im),
          .y_re(y_re),
          .y_im(y_im)
      );
    end else if (CLASS == 1) begin : g_quarter
      wire unused_reset = rst_n;

      sbr_cdc_pass #(
          .IW(IW),
          .OW(OW),
          .SHIFT(SHIFT),
          .QUARTER((INVERSE != 0) ? 2 : 1)
      ) u_pass (
          .clk (clk),
          .x_re(x_re),
          .x_im(x_im),
          .y_re(y_re),
          .y_im(y_im)
      );
    end else begin : g_twiddle
      wire [2*TWW*T-1:0] table_flat;

      genvar t;
      for (t = 0; t < T; t = t + 1) begin : g_table
        localparam integer E = twiddle_exponent(t * L + LANE);
        localparam signed [TWW-1:0] W_RE = twiddle_cos(E);
        localparam signed [TWW-1:0] W_SIN = twiddle_sin(E);
        localparam signed [TWW-1:0] W_IM = (INVERSE != 0) ? W_SIN : -W_SIN;
        assign table_flat[2*TWW*t+:TWW] = W_RE;
        assign table_flat[2*TWW*t+TWW+:TWW] = W_IM;
      end

      sbr_cdc_twmul #(
          .P(P),
          .PHASE0(PHASE0),
          .IW(IW),
          .OW(OW),
          .SHIFT(SHIFT)
      ) u_twmul (
          .clk(clk),
          .rst_n(rst_n),
          .twiddles(table_flat),
          .x_re(x_re),
          .x_im(x_im),
          .y_re(y_re),
          .y_im(y_im)
      );
    end
  endgenerate

endmodule
