`include "sbr_defs.vh"

module sbr_cdc_sdf #(
    parameter P = 8,
    parameter INVERSE = 0,
    parameter STAGE = 0,
    parameter LANE = 0,
    parameter DELAY = 1,
    parameter PHASE0 = 0,
    parameter DW = 18,
    parameter OW = 18,
    parameter SHIFT = 15
) (
    input clk,
    input rst_n,
    input signed [DW-1:0] x_re,
    input signed [DW-1:0] x_im,
    output signed [OW-1:0] y_re,
    output signed [OW-1:0] y_im
);

  localparam T = 64 / P;
  localparam PHW = (T > 1) ? $clog2(T) : 1;
  localparam BW = DW + 1;
  localparam PHASE_WRAP = 256 * T;
  localparam ROT_PHASE0 = (PHASE_WRAP + PHASE0 - DELAY) % T;

  // phase of the input data
  reg [PHW-1:0] phase;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase <= PHASE0[PHW-1:0];
    end else begin
      phase <= phase + 1'b1;
    end
  end

  wire second_half = (phase & DELAY[PHW-1:0]) != {PHW{1'b0}};

  // feedback delay line
  reg signed [BW-1:0] line_re[0:DELAY-1];
  reg signed [BW-1:0] line_im[0:DELAY-1];

  wire signed [BW-1:0] head_re = line_re[DELAY-1];
  wire signed [BW-1:0] head_im = line_im[DELAY-1];
  wire signed [BW-1:0] in_re = {x_re[DW-1], x_re};
  wire signed [BW-1:0] in_im = {x_im[DW-1], x_im};

  reg signed [BW-1:0] out_re;
  reg signed [BW-1:0] out_im;
  reg signed [BW-1:0] back_re;
  reg signed [BW-1:0] back_im;

  // butterfly
  always @(*) begin
    if (second_half) begin
      out_re  = head_re + in_re;
      out_im  = head_im + in_im;
      back_re = head_re - in_re;
      back_im = head_im - in_im;
    end else begin
      out_re  = head_re;
      out_im  = head_im;
      back_re = in_re;
      back_im = in_im;
    end
  end

  integer i;

  always @(posedge clk) begin
    line_re[0] <= back_re;
    line_im[0] <= back_im;
    for (i = 1; i < DELAY; i = i + 1) begin
      line_re[i] <= line_re[i-1];
      line_im[i] <= line_im[i-1];
    end
  end

  // twiddle
  sbr_cdc_rot #(
      .P(P),
      .INVERSE(INVERSE),
      .STAGE(STAGE),
      .LANE(LANE),
      .PHASE0(ROT_PHASE0),
      .IW(BW),
      .OW(OW),
      .SHIFT(SHIFT)
  ) u_rot (
      .clk  (clk),
      .rst_n(rst_n),
      .x_re (out_re),
      .x_im (out_im),
      .y_re (y_re),
      .y_im (y_im)
  );

endmodule
