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

  function integer bit_of;
    input integer n;
    input integer b;
    begin
      bit_of = (n >> b) & 1;
    end
  endfunction

  // forward stages in groups 0-2, 3-5 and 6-7, with the general twiddle after each group
  function integer forward_exponent;
    input integer n;
    integer first;
    integer top;
    integer digit;
    begin
      first = (STAGE < 3) ? 0 : ((STAGE < 6) ? 3 : 6);
      top = 7 - first;
      if (STAGE == 7) begin
        forward_exponent = 0;
      end else if (STAGE == first + 2) begin
        digit = bit_of(n, top) + 2 * bit_of(n, top - 1) + 4 * bit_of(n, top - 2);
        forward_exponent = ((digit * (n % (1 << (top - 2)))) << first) % 256;
      end else if (STAGE == first) begin
        forward_exponent = 64 * bit_of(n, top) * bit_of(n, top - 1);
      end else begin
        forward_exponent = 32 * bit_of(n, top - 2) * (bit_of(n, top) + 2 * bit_of(n, top - 1));
      end
    end
  endfunction

  // inverse stages in groups 0-1, 2-4 and 5-7, with the general twiddle ahead of each group
  function integer inverse_exponent;
    input integer q;
    integer next;
    integer digit;
    begin
      if (STAGE == 1 || STAGE == 4) begin
        next = STAGE + 1;
        digit = 4 * bit_of(q, next) + 2 * bit_of(q, next + 1) + bit_of(q, next + 2);
        inverse_exponent = ((digit * (q % (1 << next))) << (5 - next)) % 256;
      end else if (STAGE == 0 || STAGE == 3 || STAGE == 6) begin
        inverse_exponent = 64 * bit_of(q, STAGE + 1) * bit_of(q, STAGE);
      end else if (STAGE == 2 || STAGE == 5) begin
        inverse_exponent = 32 * bit_of(q, STAGE) * (bit_of(q, STAGE + 2) + 2 * bit_of(q, STAGE + 1));
      end else begin
        inverse_exponent = 0;
      end
    end
  endfunction

  // exponent of a rotation by exp(-j*2*pi*e/256), the inverse turning the other way
  function integer twiddle_exponent;
    input integer n;
    begin
      if (INVERSE != 0) begin
        twiddle_exponent = (256 - inverse_exponent(n)) % 256;
      end else begin
        twiddle_exponent = forward_exponent(n);
      end
    end
  endfunction

  function integer exact_code;
    input integer n;
    integer e;
    begin
      e = twiddle_exponent(n);
      exact_code = 4 * ((e >> 5) & 1) + ((e >> 6) & 3);
    end
  endfunction

  // 0 exact in every cycle, 1 with a W8 factor in some cycle, 2 general twiddle
  function integer lane_class;
    input integer lane;
    integer t;
    integer e;
    integer eighth;
    integer general;
    begin
      eighth = 0;
      general = 0;
      for (t = 0; t < T; t = t + 1) begin
        e = twiddle_exponent(t * L + lane);
        if (e % 32 != 0) general = 1;
        if (e % 64 == 32) eighth = 1;
      end
      lane_class = (general != 0) ? 2 : eighth;
    end
  endfunction

  function integer lane_varying;
    input integer lane;
    integer t;
    begin
      lane_varying = 0;
      for (t = 1; t < T; t = t + 1) begin
        if (twiddle_exponent(t * L + lane) != twiddle_exponent(lane)) lane_varying = 1;
      end
    end
  endfunction

  localparam CLASS = lane_class(LANE);
  localparam VARYING = lane_varying(LANE);

  genvar t;
  generate
    if (CLASS != 2) begin : g_exact
      wire [3*T-1:0] code_flat;

      for (t = 0; t < T; t = t + 1) begin : g_code
        localparam integer CODE = exact_code(t * L + LANE);
        assign code_flat[3*t+:3] = CODE[2:0];
      end

      sbr_cdc_pass #(
          .P(P),
          .PHASE0(PHASE0),
          .VARYING(VARYING),
          .EIGHTH(CLASS),
          .IW(IW),
          .OW(OW),
          .SHIFT(SHIFT)
      ) u_pass (
          .clk  (clk),
          .rst_n(rst_n),
          .codes(code_flat),
          .x_re (x_re),
          .x_im (x_im),
          .y_re (y_re),
          .y_im (y_im)
      );
    end else begin : g_twiddle
      wire [2*TWW*T-1:0] table_flat;

      for (t = 0; t < T; t = t + 1) begin : g_table
        localparam integer E = twiddle_exponent(t * L + LANE);
        localparam signed [TWW-1:0] W_RE = twiddle_cos(E);
        localparam signed [TWW-1:0] W_IM = -twiddle_sin(E);
        assign table_flat[2*TWW*t+:TWW] = W_RE;
        assign table_flat[2*TWW*t+TWW+:TWW] = W_IM;
      end

      localparam integer E0 = twiddle_exponent(LANE);
      localparam signed [TWW-1:0] W0_RE = twiddle_cos(E0);
      localparam signed [TWW-1:0] W0_IM = -twiddle_sin(E0);

      sbr_cdc_twmul #(
          .P(P),
          .PHASE0(PHASE0),
          .CONSTANT(1 - VARYING),
          .W_RE(W0_RE),
          .W_IM(W0_IM),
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
