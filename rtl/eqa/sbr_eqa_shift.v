`include "sbr_defs.vh"

module sbr_eqa_shift #(
    parameter P = 8,
    parameter NTAPS = 15
) (
    input clk,
    input rst_n,

    // equalizer input beats
    input tr_valid,
    input [`SBR_IDXW-1:0] tr_index,

    // request from frame sync
    input align_req,
    input [3:0] align_skew,
    input blocked,
    input stale,

    // accumulators
    input  [4*NTAPS*2*24-1:0] acc_state,
    output [4*NTAPS*2*24-1:0] shift_acc,

    output reg shift,
    output reg rebuild,
    output reg [`SBR_IDXW-1:0] next_index
);

  localparam W = P + 1;
  localparam AW = 24;
  localparam NACC = 4 * NTAPS * 2;
  localparam MAX_SKEW = 7;
  localparam HALF_REACH = (NTAPS - 1) / 4;
  localparam MAX_ADVANCE = (HALF_REACH > (MAX_SKEW + 1) / 2) ? HALF_REACH : (MAX_SKEW + 1) / 2;
  localparam MAX_DELAY = (HALF_REACH >= MAX_SKEW) ? 0 : MAX_SKEW / 2;
  localparam [3:0] SKEW_LIMIT = MAX_SKEW[3:0];
  localparam [3:0] HALF_LIMIT = HALF_REACH[3:0];
  localparam [AW-1:0] ACC_ZERO = 24'd8192;

  // request
  wire accept = align_req & ~shift & ~blocked;

  // a request raised on the output before a rebuild moves nothing
  wire [3:0] skew = stale ? 4'd0 : align_skew;

  // a positive skew has the y output lagging, a negative one the x output; -8 moves nothing
  wire [3:0] magnitude = skew[3] ? 4'd0 - skew : skew;
  wire in_range = (magnitude != 4'd0) && (magnitude <= SKEW_LIMIT);
  wire split = magnitude > HALF_LIMIT;

  // symbols the lagging output advances and the leading one is delayed
  reg [2:0] advance_q;
  reg [2:0] delay_q;
  reg lag_y_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift <= 1'b0;
      rebuild <= 1'b0;
      advance_q <= 3'd0;
      delay_q <= 3'd0;
      lag_y_q <= 1'b0;
      next_index <= {`SBR_IDXW{1'b0}};
    end else begin
      shift <= accept;
      rebuild <= accept & (skew == `SBR_SKEW_ONE_SOURCE);
      if (accept) begin
        lag_y_q <= ~skew[3];
        if (!in_range) begin
          advance_q <= 3'd0;
          delay_q <= 3'd0;
        end else if (split) begin
          advance_q <= magnitude[3:1] + {2'b00, magnitude[0]};
          delay_q <= magnitude[3:1];
        end else begin
          advance_q <= magnitude[2:0];
          delay_q <= 3'd0;
        end
      end
      if (tr_valid) next_index <= tr_index + W;
    end
  end

  genvar k;
  genvar d;
  generate
    for (k = 0; k < NACC; k = k + 1) begin : g_acc
      localparam TAP = (k / 2) % NTAPS;
      localparam ON_Y = (k / (2 * NTAPS)) >= 2;
      wire [AW-1:0] own = acc_state[AW*k+:AW];
      wire [AW-1:0] earlier[0:MAX_ADVANCE];
      wire [AW-1:0] later[0:MAX_DELAY];

      // the taps move by two per symbol, and each tap holds two parts
      assign earlier[0] = own;
      for (d = 1; d <= MAX_ADVANCE; d = d + 1) begin : g_advance
        if (TAP + 2 * d < NTAPS) begin : g_inside
          assign earlier[d] = acc_state[AW*(k+4*d)+:AW];
        end else begin : g_fill
          assign earlier[d] = ACC_ZERO;
        end
      end

      assign later[0] = own;
      for (d = 1; d <= MAX_DELAY; d = d + 1) begin : g_delay
        if (TAP >= 2 * d) begin : g_inside
          assign later[d] = acc_state[AW*(k-4*d)+:AW];
        end else begin : g_fill
          assign later[d] = ACC_ZERO;
        end
      end

      reg [AW-1:0] lag_pick;
      reg [AW-1:0] lead_pick;
      integer n;

      always @* begin
        lag_pick = own;
        for (n = 1; n <= MAX_ADVANCE; n = n + 1) begin
          if (advance_q == n[2:0]) lag_pick = earlier[n];
        end
        lead_pick = own;
        for (n = 1; n <= MAX_DELAY; n = n + 1) begin
          if (delay_q == n[2:0]) lead_pick = later[n];
        end
      end

      assign shift_acc[AW*k+:AW] = ((ON_Y == 1) == lag_y_q) ? lag_pick : lead_pick;
    end
  endgenerate

endmodule
