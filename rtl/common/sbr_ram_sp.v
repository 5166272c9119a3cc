// Behavioural model. Layout builds replace the body with the platform macro
// of the same depth and width.
module sbr_ram_sp #(
    parameter DW = 32,
    parameter AW = 8
) (
    input clk,
    input en,
    input we,
    input [AW-1:0] addr,
    input [DW-1:0] wdata,
    output [DW-1:0] rdata
);

  reg [DW-1:0] mem[0:(1<<AW)-1];
  reg [DW-1:0] rdata_q;

  always @(posedge clk) begin
    if (en) begin
      if (we) begin
        mem[addr] <= wdata;
      end else begin
        rdata_q <= mem[addr];
      end
    end
  end

  assign rdata = rdata_q;

endmodule
