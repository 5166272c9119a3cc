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
  localparam MAX_SKEW = (NTAPS - 1) / 4;
  localparam [AW-1:0] ACC_ZERO = 24'd8192;

  // request
  reg [3:0] skew_q;
  wire accept = align_req & ~shift & ~blocked;

  // a request raised on the output before a rebuild moves nothing
  wire [3:0] skew = stale ? 4'd0 : align_skew;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift <= 1'b0;
      rebuild <= 1'b0;
      skew_q <= 4'd0;
      next_index <= {`SBR_IDXW{1'b0}};
    end else begin
      shift <= accept;
      rebuild <= accept & (skew == `SBR_SKEW_ONE_SOURCE);
      if (accept) skew_q <= skew;
      if (tr_valid) next_index <= tr_index + W;
    end
  end

  // a positive skew moves the y output, a negative one the x output
  wire lag_y = ~skew_q[3];
  wire [3:0] magnitude = skew_q[3] ? 4'd0 - skew_q : skew_q;

  genvar k;
  genvar d;
  generate
    for (k = 0; k < NACC; k = k + 1) begin : g_acc
      localparam TAP = (k / 2) % NTAPS;
      localparam ON_Y = (k / (2 * NTAPS)) >= 2;
      wire [AW-1:0] own = acc_state[AW*k+:AW];
      wire [AW-1:0] moved[0:MAX_SKEW];

      assign moved[0] = own;
      for (d = 1; d <= MAX_SKEW; d = d + 1) begin : g_skew
        if (TAP + 2 * d < NTAPS) begin : g_inside
          assign moved[d] = acc_state[AW*(k+4*d)+:AW];
        end else begin : g_fill
          assign moved[d] = ACC_ZERO;
        end
      end

      reg [AW-1:0] pick;
      integer n;

      always @* begin
        pick = own;
        for (n = 1; n <= MAX_SKEW; n = n + 1) begin
          if (magnitude == n[3:0]) pick = moved[n];
        end
      end

      assign shift_acc[AW*k+:AW] = ((ON_Y == 1) == lag_y) ? pick : own;
    end
  endgenerate

endmodule
