`include "sbr_defs.vh"

module sbr_tr_eb_prop #(
    parameter P = 2
) (
    input clk,
    input rst_n,
    input in_valid,
    input [1:0] in_count,
    input [P:0] in_bits,
    input pick,
    input [3:0] pick_slot
);

  localparam SW = `SBR_SW;
  localparam W = P + 1;
  localparam DEPTH = 2 * W - 1;
  localparam HELD_MAX = DEPTH + 2 * W;
  localparam BLOCKS_MAX = (W + P - 2) / (P - 1) + 2;

  // one data bit per symbol is enough because every bit of a symbol takes the same path
  wire [SW*(2*P+2)-1:0] in_xi;
  wire [SW*(2*P+2)-1:0] out_xi;
  wire [SW*(2*P+2)-1:0] out_xq;
  wire [SW*(2*P+2)-1:0] out_yi;
  wire [SW*(2*P+2)-1:0] out_yq;
  wire [W-1:0] out_bits;
  wire out_valid;
  wire [`SBR_IDXW-1:0] out_index;
  wire [7:0] fill;
  wire [7:0] write_count;
  wire emit;

  genvar m;
  generate
    for (m = 0; m < W; m = m + 1) begin : g_lane
      assign in_xi[SW*(2*m)+:SW] = {{(SW - 1) {1'b0}}, in_bits[m]};
      assign in_xi[SW*(2*m+1)+:SW] = {SW{1'b0}};
      assign out_bits[m] = out_xi[SW*(2*m)];
    end
  endgenerate

  sbr_tr_eb #(
      .P(P)
  ) u_eb (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (in_valid),
      .in_count   (in_count),
      .in_xi      (in_xi),
      .in_xq      ({(SW * (2 * P + 2)) {1'b0}}),
      .in_yi      ({(SW * (2 * P + 2)) {1'b0}}),
      .in_yq      ({(SW * (2 * P + 2)) {1'b0}}),
      .out_valid  (out_valid),
      .out_index  (out_index),
      .out_xi     (out_xi),
      .out_xq     (out_xq),
      .out_yi     (out_yi),
      .out_yq     (out_yq),
      .fill       (fill),
      .write_count(write_count),
      .emit       (emit)
  );

  // one reset at the start
  reg first = 1'b1;

  always @(posedge clk) begin
    first <= 1'b0;
  end

  always @* begin
    assume (first ? !rst_n : rst_n);
    assume (in_count <= 2'd2);
  end

  // symbols taken and not yet delivered
  wire [7:0] in_symbols = P - 1 + in_count;
  reg [7:0] held;
  reg [`SBR_IDXW-1:0] delivered;

  always @(posedge clk) begin
    if (!rst_n) begin
      held <= 8'd0;
      delivered <= {`SBR_IDXW{1'b0}};
    end else begin
      held <= held + (in_valid ? in_symbols : 8'd0) - (out_valid ? W : 0);
      if (out_valid) begin
        delivered <= delivered + W;
      end
    end
  end

  // one symbol followed from its block to its beat
  reg watching;
  reg watched_bit;
  reg [7:0] ahead;
  reg [3:0] blocks;
  wire start = !watching && in_valid && pick && (pick_slot < in_symbols);
  wire arrive = watching && out_valid && (ahead < W);

  always @(posedge clk) begin
    if (!rst_n) begin
      watching <= 1'b0;
      watched_bit <= 1'b0;
      ahead <= 8'd0;
      blocks <= 4'd0;
    end else if (start) begin
      watching <= 1'b1;
      watched_bit <= in_bits[pick_slot];
      ahead <= held + pick_slot - (out_valid ? W : 0);
      blocks <= 4'd0;
    end else if (arrive) begin
      watching <= 1'b0;
    end else if (watching) begin
      if (out_valid) begin
        ahead <= ahead - W;
      end
      if (in_valid && blocks != 4'hf) begin
        blocks <= blocks + 4'd1;
      end
    end
  end

  always @* begin
    if (rst_n && !first) begin
      assert (fill <= DEPTH);
      assert (!emit || fill >= W);
      assert (held <= HELD_MAX);
      assert (!out_valid || out_index == delivered);
      assert (!arrive || out_bits[ahead] == watched_bit);
      assert (!watching || blocks <= BLOCKS_MAX);
    end
  end

  always @* begin
    if (rst_n && !first) begin
      cover (arrive && ahead == W - 1);
      cover (fill == DEPTH);
    end
  end

endmodule
