module sbr_tr_sum #(
    parameter N  = 8,
    parameter IW = 17,
    parameter OW = 20,
    parameter G  = 8
) (
    input clk,
    input [IW*N-1:0] terms,
    output [OW*((N+G-1)/G)-1:0] sums
);

  localparam NO = (N + G - 1) / G;

  wire [IW*NO*G-1:0] padded = {{(IW * (NO * G - N)) {1'b0}}, terms};
  reg  [  OW*NO-1:0] sums_r;

  genvar g;
  generate
    for (g = 0; g < NO; g = g + 1) begin : g_group
      reg signed [OW-1:0] total;
      reg signed [OW-1:0] term;
      integer k;

      always @(*) begin
        total = {OW{1'b0}};
        for (k = 0; k < G; k = k + 1) begin
          term  = {{(OW - IW) {padded[IW*(g*G+k)+IW-1]}}, padded[IW*(g*G+k)+:IW]};
          total = total + term;
        end
      end

      always @(posedge clk) begin
        sums_r[OW*g+:OW] <= total;
      end
    end
  endgenerate

  assign sums = sums_r;

endmodule
