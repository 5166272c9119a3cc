`include "sbr_defs.vh"

module sbr_sincos (
    input clk,
    input [`SBR_PHW-1:0] phase,
    output signed [11:0] cos_out,
    output signed [11:0] sin_out
);

`include "sbr_sincos_table.vh"

  // quarter and index
  wire [1:0] quad = phase[`SBR_PHW-1:`SBR_PHW-2];
  wire [7:0] addr = phase[`SBR_PHW-3:`SBR_PHW-10];

  reg [1:0] quad_s1;
  reg [10:0] sin_mag_s1;
  reg [10:0] cos_mag_s1;

  always @(posedge clk) begin
    quad_s1 <= quad;
    sin_mag_s1 <= sincos_quarter(addr);
    cos_mag_s1 <= sincos_quarter(~addr);
  end

  // quadrant fold
  reg signed [11:0] cos_s2;
  reg signed [11:0] sin_s2;

  always @(posedge clk) begin
    case (quad_s1)
      2'd0: begin
        cos_s2 <= $signed({1'b0, cos_mag_s1});
        sin_s2 <= $signed({1'b0, sin_mag_s1});
      end
      2'd1: begin
        cos_s2 <= -$signed({1'b0, sin_mag_s1});
        sin_s2 <= $signed({1'b0, cos_mag_s1});
      end
      2'd2: begin
        cos_s2 <= -$signed({1'b0, cos_mag_s1});
        sin_s2 <= -$signed({1'b0, sin_mag_s1});
      end
      default: begin
        cos_s2 <= $signed({1'b0, sin_mag_s1});
        sin_s2 <= -$signed({1'b0, cos_mag_s1});
      end
    endcase
  end

  assign cos_out = cos_s2;
  assign sin_out = sin_s2;

endmodule
