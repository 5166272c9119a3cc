module sbr_fe_sum #(
    parameter N  = 16,
    parameter IW = 13,
    parameter OW = 20
) (
    input clk,
    input [N*IW-1:0] terms,
    output signed [OW-1:0] sum
);

  localparam LOGN = $clog2(N);
  localparam NODES = 2 * N - 1;

  // heap-ordered adder tree, registered at depths 4, 2 and 0
  wire signed [OW-1:0] node_comb[0:NODES-1];
  wire signed [OW-1:0] node_out [0:NODES-1];

  genvar d;
  genvar i;
  generate
    for (d = 0; d <= LOGN; d = d + 1) begin : g_depth
      for (i = (1 << d) - 1; i < (2 << d) - 1; i = i + 1) begin : g_node
        if (d == LOGN) begin : g_leaf
          assign node_comb[i] = $signed(
              {{(OW - IW) {terms[IW*(i-N+1)+IW-1]}}, terms[IW*(i-N+1)+:IW]}
          );
        end else begin : g_add
          assign node_comb[i] = node_out[2*i+1] + node_out[2*i+2];
        end
        if (d == 4 || d == 2 || d == 0) begin : g_reg
          reg signed [OW-1:0] node_q;
          always @(posedge clk) begin
            node_q <= node_comb[i];
          end
          assign node_out[i] = node_q;
        end else begin : g_wire
          assign node_out[i] = node_comb[i];
        end
      end
    end
  endgenerate

  assign sum = node_out[0];

endmodule
