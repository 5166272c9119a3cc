`include "sbr_defs.vh"

module sbr_cdc_feed #(
    parameter P = 8,
    parameter DW = 18,
    parameter FRAC = 6
) (
    input clk,
    input [2*P*`SBR_SW-1:0] in_i,
    input [2*P*`SBR_SW-1:0] in_q,
    input [((64/P > 1) ? $clog2(64/P) : 1)-1:0] phase,
    output [2*DW*4*P-1:0] x
);

  localparam SW = `SBR_SW;
  localparam T = 64 / P;
  localparam L = 4 * P;
  localparam WORD = 2 * P;
  localparam LEAD = (32 + P - 1) / P + 1;
  localparam OLDEST = WORD * LEAD + 63;
  localparam DEPTH = OLDEST + 1;

  // sample history by age, age 0 is the newest sample of the previous cycle
  reg [SW-1:0] hist_i[0:DEPTH-1];
  reg [SW-1:0] hist_q[0:DEPTH-1];

  integer a;

  always @(posedge clk) begin
    for (a = 0; a < DEPTH; a = a + 1) begin
      if (a < WORD) begin
        hist_i[a] <= in_i[SW*(WORD-1-a)+:SW];
        hist_q[a] <= in_q[SW*(WORD-1-a)+:SW];
      end else begin
        hist_i[a] <= hist_i[a-WORD];
        hist_q[a] <= hist_q[a-WORD];
      end
    end
  end

  // block position t*L + l is the sample of age OLDEST - t*WORD - l
  genvar l;
  genvar t;
  generate
    for (l = 0; l < L; l = l + 1) begin : g_lane
      wire [SW*T-1:0] cand_i;
      wire [SW*T-1:0] cand_q;

      for (t = 0; t < T; t = t + 1) begin : g_phase
        localparam integer AGE = OLDEST - t * WORD - l;
        assign cand_i[SW*t+:SW] = hist_i[AGE];
        assign cand_q[SW*t+:SW] = hist_q[AGE];
      end

      wire signed [SW-1:0] pick_i;
      wire signed [SW-1:0] pick_q;

      if (T > 1) begin : g_select
        assign pick_i = cand_i[SW*phase+:SW];
        assign pick_q = cand_q[SW*phase+:SW];
      end else begin : g_fixed
        wire unused_phase = &{1'b0, phase};
        assign pick_i = cand_i;
        assign pick_q = cand_q;
      end

      reg signed [DW-1:0] feed_re;
      reg signed [DW-1:0] feed_im;

      always @(posedge clk) begin
        feed_re <= {{(DW - SW - FRAC) {pick_i[SW-1]}}, pick_i, {FRAC{1'b0}}};
        feed_im <= {{(DW - SW - FRAC) {pick_q[SW-1]}}, pick_q, {FRAC{1'b0}}};
      end

      assign x[2*DW*l+:DW] = feed_re;
      assign x[2*DW*l+DW+:DW] = feed_im;
    end
  endgenerate

endmodule
