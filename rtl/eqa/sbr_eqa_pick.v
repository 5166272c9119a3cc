`include "sbr_defs.vh"

// symbols of the error slots of a beat, one register stage
module sbr_eqa_pick #(
    parameter P = 8
) (
    input clk,
    input [2:0] index_low,
    input [(P+1)*`SBR_YW-1:0] lane_xi,
    input [(P+1)*`SBR_YW-1:0] lane_xq,
    input [(P+1)*`SBR_YW-1:0] lane_yi,
    input [(P+1)*`SBR_YW-1:0] lane_yq,
    output [(P/8+1)*4*`SBR_YW-1:0] slot_sym,
    output [P/8:0] slot_exists
);

  localparam W = P + 1;
  localparam YW = `SBR_YW;
  localparam NE = P / 8 + 1;
  localparam SYMW = 4 * YW;

  wire [2:0] first_lane = 3'd0 - index_low;

  genvar j;
  genvar c;
  generate
    for (j = 0; j < NE; j = j + 1) begin : g_slot
      wire [SYMW-1:0] candidate[0:7];
      wire [7:0] candidate_exists;
      reg [SYMW-1:0] sym_q;
      reg exists_q;

      for (c = 0; c < 8; c = c + 1) begin : g_cand
        if (c + 8 * j < W) begin : g_lane
          assign candidate[c] = {
            lane_yq[YW*(c+8*j)+:YW],
            lane_yi[YW*(c+8*j)+:YW],
            lane_xq[YW*(c+8*j)+:YW],
            lane_xi[YW*(c+8*j)+:YW]
          };
          assign candidate_exists[c] = 1'b1;
        end else begin : g_none
          assign candidate[c] = {SYMW{1'b0}};
          assign candidate_exists[c] = 1'b0;
        end
      end

      always @(posedge clk) begin
        sym_q <= candidate[first_lane];
        exists_q <= candidate_exists[first_lane];
      end

      assign slot_sym[SYMW*j+:SYMW] = sym_q;
      assign slot_exists[j] = exists_q;
    end
  endgenerate

endmodule
