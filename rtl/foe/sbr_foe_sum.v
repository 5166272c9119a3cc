module sbr_foe_sum #(
    parameter N = 18,
    parameter IW = 14,
    parameter OW = 22
) (
    input clk,
    input [N*IW-1:0] terms,
    output signed [OW-1:0] sum
);

  function integer clog2;
    input integer value;
    integer v;
    begin
      clog2 = 0;
      v = value - 1;
      while (v > 0) begin
        clog2 = clog2 + 1;
        v = v >> 1;
      end
    end
  endfunction

  localparam LEV = (N > 1) ? clog2(N) : 1;
  localparam NP = 1 << LEV;

  // sign-extended leaves, padded to a power of two
  wire [NP*OW-1:0] leaves;

  genvar k;
  genvar l;
  generate
    for (k = 0; k < NP; k = k + 1) begin : g_leaf
      if (k < N) begin : g_used
        assign leaves[k*OW+:OW] = {{(OW - IW) {terms[k*IW+IW-1]}}, terms[k*IW+:IW]};
      end else begin : g_pad
        assign leaves[k*OW+:OW] = {OW{1'b0}};
      end
    end

    // one register per level
    for (l = 0; l < LEV; l = l + 1) begin : g_level
      localparam CNT = NP >> (l + 1);
      wire [2*CNT*OW-1:0] level_in;
      reg [CNT*OW-1:0] level_q;
      if (l == 0) begin : g_first
        assign level_in = leaves;
      end else begin : g_next
        assign level_in = g_level[l-1].level_q;
      end
      for (k = 0; k < CNT; k = k + 1) begin : g_add
        always @(posedge clk) begin
          level_q[k*OW+:OW] <= level_in[2*k*OW+:OW] + level_in[(2*k+1)*OW+:OW];
        end
      end
    end
  endgenerate

  assign sum = g_level[LEV-1].level_q[OW-1:0];

endmodule
