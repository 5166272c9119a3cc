module sbr_tr_det_acc #(
    parameter N    = 36,
    parameter IW   = 18,
    parameter AW   = 28,
    parameter DEEP = 0
) (
    input clk,
    input rst_n,

    // products, registered upstream
    input [IW*N-1:0] terms,

    // final level, in step with the summed tone
    input sum_valid,
    input sum_first,

    output [AW-1:0] acc
);

  localparam L1W = IW + 3;
  localparam L2W = IW + 6;
  localparam L3W = L2W + 2;
  localparam G3 = 3;
  localparam N1 = (N + 7) / 8;
  localparam N2 = (N1 + 7) / 8;
  localparam N3 = (N2 + G3 - 1) / G3;
  localparam LW = DEEP ? L3W : L2W;
  localparam NL = DEEP ? N3 : N2;

  wire [L1W*N1-1:0] level1;
  wire [L2W*N2-1:0] level2;
  wire [ LW*NL-1:0] level_last;

  sbr_tr_sum #(
      .N (N),
      .IW(IW),
      .OW(L1W)
  ) u_level1 (
      .clk  (clk),
      .terms(terms),
      .sums (level1)
  );

  sbr_tr_sum #(
      .N (N1),
      .IW(L1W),
      .OW(L2W)
  ) u_level2 (
      .clk  (clk),
      .terms(level1),
      .sums (level2)
  );

  generate
    if (DEEP != 0) begin : g_level3
      sbr_tr_sum #(
          .N (N2),
          .IW(L2W),
          .OW(L3W),
          .G (G3)
      ) u_level3 (
          .clk  (clk),
          .terms(level2),
          .sums (level_last)
      );
    end else begin : g_level2
      assign level_last = level2;
    end
  endgenerate

  // remaining sums and the loop block accumulator
  reg signed [AW-1:0] total;
  reg signed [AW-1:0] acc_r;
  integer k;

  always @(*) begin
    total = {AW{1'b0}};
    for (k = 0; k < NL; k = k + 1) begin
      total = total + {{(AW - LW) {level_last[LW*k+LW-1]}}, level_last[LW*k+:LW]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_r <= {AW{1'b0}};
    end else if (sum_valid) begin
      acc_r <= sum_first ? total : acc_r + total;
    end
  end

  assign acc = acc_r;

endmodule
