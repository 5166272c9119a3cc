`include "sbr_defs.vh"

module sbr_tr_farrow #(
    parameter P = 8
) (
    input clk,

    // window of 2 samples before the block, the block and 6 after it
    input [`SBR_SW*(2*P+8)-1:0] win,

    // basepoint codes, fraction powers and lane mask
    input [2*(2*P+2)-1:0] offset,
    input [10*(2*P+2)-1:0] mu1,
    input [10*(2*P+2)-1:0] mu2,
    input [10*(2*P+2)-1:0] mu3,
    input [2*P+1:0] lane_on,

    output [`SBR_SW*(2*P+2)-1:0] interp
);

  localparam SW = `SBR_SW;
  localparam NI = 2 * P + 2;
  localparam NB = 2 * P + 5;
  localparam MUW = 10;
  localparam D1W = SW + 1;
  localparam D2W = SW + 4;
  localparam D3W = SW + 4;
  localparam AW = 27;
  localparam signed [AW-1:0] ROUND = 27'sd1024;
  localparam signed [AW-1:0] OUT_MAX = 27'sd511;
  localparam signed [AW-1:0] OUT_MIN = -27'sd512;

  // coefficients for every basepoint
  reg [D1W*NB-1:0] d1_s4;
  reg [D2W*NB-1:0] d2_s4;
  reg [D3W*NB-1:0] d3_s4;
  reg [ SW*NB-1:0] s0_s4;

  genvar b;
  generate
    for (b = 0; b < NB; b = b + 1) begin : g_coef
      wire signed [D2W-1:0] sm1 = {{(D2W - SW) {win[SW*b+SW-1]}}, win[SW*b+:SW]};
      wire signed [D2W-1:0] sp0 = {{(D2W - SW) {win[SW*(b+1)+SW-1]}}, win[SW*(b+1)+:SW]};
      wire signed [D2W-1:0] sp1 = {{(D2W - SW) {win[SW*(b+2)+SW-1]}}, win[SW*(b+2)+:SW]};
      wire signed [D2W-1:0] sp2 = {{(D2W - SW) {win[SW*(b+3)+SW-1]}}, win[SW*(b+3)+:SW]};
      wire signed [D1W-1:0] c1 = sp1[D1W-1:0] - sm1[D1W-1:0];
      wire signed [D2W-1:0] c2 = (sm1 <<< 1) - (sp0 <<< 2) - sp0 + (sp1 <<< 2) - sp2;
      wire signed [D2W-1:0] c3 = (sp0 <<< 1) + sp0 - (sp1 <<< 1) - sp1 + sp2 - sm1;

      always @(posedge clk) begin
        d1_s4[D1W*b+:D1W] <= c1;
        d2_s4[D2W*b+:D2W] <= c2;
        d3_s4[D3W*b+:D3W] <= c3;
        s0_s4[SW*b+:SW]   <= win[SW*(b+1)+:SW];
      end
    end
  endgenerate

  // basepoint select, products, sum
  reg [D1W*NI-1:0] d1_s5;
  reg [D2W*NI-1:0] d2_s5;
  reg [D3W*NI-1:0] d3_s5;
  reg [ SW*NI-1:0] s0_s5;
  reg [ SW*NI-1:0] y_s7;

  genvar j;
  generate
    for (j = 0; j < NI; j = j + 1) begin : g_lane
      // code 3 is offset -1, codes 0 to 2 are offsets 0 to 2
      wire [1:0] code = offset[2*j+:2];
      wire [1:0] pick = code + 2'd1;

      always @(posedge clk) begin
        case (pick)
          2'd0: begin
            d1_s5[D1W*j+:D1W] <= d1_s4[D1W*j+:D1W];
            d2_s5[D2W*j+:D2W] <= d2_s4[D2W*j+:D2W];
            d3_s5[D3W*j+:D3W] <= d3_s4[D3W*j+:D3W];
            s0_s5[SW*j+:SW]   <= s0_s4[SW*j+:SW];
          end
          2'd1: begin
            d1_s5[D1W*j+:D1W] <= d1_s4[D1W*(j+1)+:D1W];
            d2_s5[D2W*j+:D2W] <= d2_s4[D2W*(j+1)+:D2W];
            d3_s5[D3W*j+:D3W] <= d3_s4[D3W*(j+1)+:D3W];
            s0_s5[SW*j+:SW]   <= s0_s4[SW*(j+1)+:SW];
          end
          2'd2: begin
            d1_s5[D1W*j+:D1W] <= d1_s4[D1W*(j+2)+:D1W];
            d2_s5[D2W*j+:D2W] <= d2_s4[D2W*(j+2)+:D2W];
            d3_s5[D3W*j+:D3W] <= d3_s4[D3W*(j+2)+:D3W];
            s0_s5[SW*j+:SW]   <= s0_s4[SW*(j+2)+:SW];
          end
          default: begin
            d1_s5[D1W*j+:D1W] <= d1_s4[D1W*(j+3)+:D1W];
            d2_s5[D2W*j+:D2W] <= d2_s4[D2W*(j+3)+:D2W];
            d3_s5[D3W*j+:D3W] <= d3_s4[D3W*(j+3)+:D3W];
            s0_s5[SW*j+:SW]   <= s0_s4[SW*(j+3)+:SW];
          end
        endcase
      end

      wire signed [D1W-1:0] d1 = d1_s5[D1W*j+:D1W];
      wire signed [D2W-1:0] d2 = d2_s5[D2W*j+:D2W];
      wire signed [D3W-1:0] d3 = d3_s5[D3W*j+:D3W];
      wire signed [MUW:0] m1 = {1'b0, mu1[MUW*j+:MUW]};
      wire signed [MUW:0] m2 = {1'b0, mu2[MUW*j+:MUW]};
      wire signed [MUW:0] m3 = {1'b0, mu3[MUW*j+:MUW]};

      reg signed [D1W+MUW:0] p1_s6;
      reg signed [D2W+MUW:0] p2_s6;
      reg signed [D3W+MUW:0] p3_s6;
      reg signed [SW-1:0] s0_s6;

      always @(posedge clk) begin
        p1_s6 <= d1 * m1;
        p2_s6 <= d2 * m2;
        p3_s6 <= d3 * m3;
        s0_s6 <= s0_s5[SW*j+:SW];
      end

      wire signed [AW-1:0] acc = ($signed(
          {{(AW - SW) {s0_s6[SW-1]}}, s0_s6}
      ) <<< 11) + {{(AW - D1W - MUW - 1) {p1_s6[D1W+MUW]}}, p1_s6} +
          {{(AW - D2W - MUW - 1) {p2_s6[D2W+MUW]}}, p2_s6} +
          {{(AW - D3W - MUW - 1) {p3_s6[D3W+MUW]}}, p3_s6} + ROUND;
      wire signed [AW-1:0] scaled = acc >>> 11;

      always @(posedge clk) begin
        if (!lane_on[j]) begin
          y_s7[SW*j+:SW] <= {SW{1'b0}};
        end else if (scaled > OUT_MAX) begin
          y_s7[SW*j+:SW] <= OUT_MAX[SW-1:0];
        end else if (scaled < OUT_MIN) begin
          y_s7[SW*j+:SW] <= OUT_MIN[SW-1:0];
        end else begin
          y_s7[SW*j+:SW] <= scaled[SW-1:0];
        end
      end
    end
  endgenerate

  assign interp = y_s7;

endmodule
