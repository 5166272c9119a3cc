`include "sbr_defs.vh"

module sbr_fe_interp #(
    parameter P  = 8,
    parameter XW = 13
) (
    input clk,
    input rst_n,

    // integer-delayed samples
    input [(2*P+3)*`SBR_ADC_W-1:0] taps_in_s2,

    // configuration
    input [`SBR_SKEW_FRAC_W-1:0] skew_frac,

    // results
    output [2*P*XW-1:0] x_s4
);

  localparam N = 2 * P;
  localparam AW = `SBR_ADC_W;
  localparam TAPS = 4;
  localparam HW = 12;
  localparam PW = AW + HW;

  // cubic lagrange taps, rows of h0..h3 for delay f/32
  function [TAPS*HW-1:0] interp_taps;
    input [`SBR_SKEW_FRAC_W-1:0] frac;
    begin
      case (frac)
        5'd0: interp_taps = {12'sd0, 12'sd1024, 12'sd0, 12'sd0};
        5'd1: interp_taps = {-12'sd10, 12'sd1007, 12'sd32, -12'sd5};
        5'd2: interp_taps = {-12'sd19, 12'sd988, 12'sd66, -12'sd11};
        5'd3: interp_taps = {-12'sd28, 12'sd968, 12'sd100, -12'sd16};
        5'd4: interp_taps = {-12'sd35, 12'sd945, 12'sd135, -12'sd21};
        5'd5: interp_taps = {-12'sd41, 12'sd920, 12'sd171, -12'sd26};
        5'd6: interp_taps = {-12'sd47, 12'sd895, 12'sd207, -12'sd31};
        5'd7: interp_taps = {-12'sd52, 12'sd869, 12'sd243, -12'sd36};
        5'd8: interp_taps = {-12'sd56, 12'sd840, 12'sd280, -12'sd40};
        5'd9: interp_taps = {-12'sd59, 12'sd810, 12'sd317, -12'sd44};
        5'd10: interp_taps = {-12'sd62, 12'sd780, 12'sd354, -12'sd48};
        5'd11: interp_taps = {-12'sd64, 12'sd748, 12'sd392, -12'sd52};
        5'd12: interp_taps = {-12'sd65, 12'sd715, 12'sd429, -12'sd55};
        5'd13: interp_taps = {-12'sd66, 12'sd682, 12'sd466, -12'sd58};
        5'd14: interp_taps = {-12'sd66, 12'sd647, 12'sd503, -12'sd60};
        5'd15: interp_taps = {-12'sd65, 12'sd611, 12'sd540, -12'sd62};
        5'd16: interp_taps = {-12'sd64, 12'sd576, 12'sd576, -12'sd64};
        5'd17: interp_taps = {-12'sd62, 12'sd539, 12'sd612, -12'sd65};
        5'd18: interp_taps = {-12'sd60, 12'sd503, 12'sd647, -12'sd66};
        5'd19: interp_taps = {-12'sd58, 12'sd467, 12'sd681, -12'sd66};
        5'd20: interp_taps = {-12'sd55, 12'sd429, 12'sd715, -12'sd65};
        5'd21: interp_taps = {-12'sd52, 12'sd392, 12'sd748, -12'sd64};
        5'd22: interp_taps = {-12'sd48, 12'sd354, 12'sd780, -12'sd62};
        5'd23: interp_taps = {-12'sd44, 12'sd317, 12'sd810, -12'sd59};
        5'd24: interp_taps = {-12'sd40, 12'sd280, 12'sd840, -12'sd56};
        5'd25: interp_taps = {-12'sd36, 12'sd244, 12'sd868, -12'sd52};
        5'd26: interp_taps = {-12'sd31, 12'sd207, 12'sd895, -12'sd47};
        5'd27: interp_taps = {-12'sd26, 12'sd170, 12'sd921, -12'sd41};
        5'd28: interp_taps = {-12'sd21, 12'sd135, 12'sd945, -12'sd35};
        5'd29: interp_taps = {-12'sd16, 12'sd101, 12'sd967, -12'sd28};
        5'd30: interp_taps = {-12'sd11, 12'sd66, 12'sd988, -12'sd19};
        default: interp_taps = {-12'sd5, 12'sd32, 12'sd1007, -12'sd10};
      endcase
    end
  endfunction

  integer j;
  integer t;

  // stage 2: tap set for the fractional delay
  localparam [TAPS*HW-1:0] COEF_UNIT = {12'sd0, 12'sd1024, 12'sd0, 12'sd0};
  wire [TAPS*HW-1:0] coef_next = interp_taps(skew_frac);
  reg  [TAPS*HW-1:0] coef_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coef_s2 <= COEF_UNIT;
    end else begin
      coef_s2 <= coef_next;
    end
  end

  // stage 3: tap products
  reg [N*TAPS*PW-1:0] prod_next;
  reg [N*TAPS*PW-1:0] prod_s3;

  always @(*) begin
    for (j = 0; j < N; j = j + 1) begin
      for (t = 0; t < TAPS; t = t + 1) begin
        prod_next[(j*TAPS+t)*PW+:PW] = $signed(coef_s2[t*HW+:HW]) *
            $signed(taps_in_s2[(j+t)*AW+:AW]);
      end
    end
  end

  always @(posedge clk) begin
    prod_s3 <= prod_next;
  end

  // stage 4: tap sum and rounding
  localparam ACCW = PW + 2;
  localparam signed [ACCW-1:0] ROUND_X = 32;
  reg [N*XW-1:0] x_next;
  reg [N*XW-1:0] x_q;
  reg signed [ACCW-1:0] acc;

  always @(*) begin
    x_next = {N * XW{1'b0}};
    for (j = 0; j < N; j = j + 1) begin
      acc = ROUND_X;
      for (t = 0; t < TAPS; t = t + 1) begin
        acc = acc + $signed({{2{prod_s3[(j*TAPS+t)*PW+PW-1]}}, prod_s3[(j*TAPS+t)*PW+:PW]});
      end
      x_next[j*XW+:XW] = acc[6+:XW];
    end
  end

  always @(posedge clk) begin
    x_q <= x_next;
  end

  assign x_s4 = x_q;

endmodule
