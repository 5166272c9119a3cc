// Behavioural model. Layout builds replace the body with the platform register
// file macro of the same depth and width. A read of the address written in the
// same cycle returns the old word.
module sbr_ram_1r1w #(
    parameter DW = 32,
    parameter AW = 8
) (
    input clk,
    input wr_en,
    input [AW-1:0] wr_addr,
    input [DW-1:0] wr_data,
    input rd_en,
    input [AW-1:0] rd_addr,
    output [DW-1:0] rd_data
);

  reg [DW-1:0] mem[0:(1<<AW)-1];
  reg [DW-1:0] rd_data_q;

  always @(posedge clk) begin
    if (wr_en) begin
      mem[wr_addr] <= wr_data;
    end
  end

  always @(posedge clk) begin
    if (rd_en) begin
      rd_data_q <= mem[rd_addr];
    end
  end

  assign rd_data = rd_data_q;

endmodule
