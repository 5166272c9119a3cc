module sbr_eq_tree #(
    parameter N = 30,
    parameter IW = 20,
    parameter LEVELS = 5
) (
    input clk,
    input [N*IW-1:0] terms,
    output [IW+LEVELS-1:0] sum
);

  function integer level_count;
    input integer n;
    input integer level;
    integer step;
    integer count;
    begin
      count = n;
      for (step = 0; step < level; step = step + 1) begin
        count = (count + 1) / 2;
      end
      level_count = count;
    end
  endfunction

  genvar l;
  genvar i;

  generate
    if (LEVELS == 0) begin : g_pass
      assign sum = terms;
    end else begin : g_tree
      for (l = 0; l < LEVELS; l = l + 1) begin : g_level
        localparam NI = level_count(N, l);
        localparam NO = level_count(N, l + 1);
        localparam WI = IW + l;
        localparam WO = IW + l + 1;

        wire [NI*WI-1:0] level_in;
        wire [NO*WO-1:0] level_out;

        if (l == 0) begin : g_first
          assign level_in = terms;
        end else begin : g_next
          assign level_in = g_level[l-1].level_out;
        end

        for (i = 0; i < NO; i = i + 1) begin : g_node
          reg signed  [WO-1:0] node;
          wire signed [WI-1:0] left = level_in[WI*(2*i)+:WI];

          if (2 * i + 1 < NI) begin : g_pair
            wire signed [WI-1:0] right = level_in[WI*(2*i+1)+:WI];
            always @(posedge clk) begin
              node <= left + right;
            end
          end else begin : g_single
            always @(posedge clk) begin
              node <= {left[WI-1], left};
            end
          end

          assign level_out[WO*i+:WO] = node;
        end
      end

      assign sum = g_level[LEVELS-1].level_out;
    end
  endgenerate

endmodule
