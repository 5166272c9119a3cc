`include "sbr_defs.vh"

module sbr_fe_delay #(
    parameter P = 8
) (
    input clk,
    input rst_n,

    // samples
    input [2*P*`SBR_ADC_W-1:0] adc,
    input adc_valid,
    input valid_s1,

    // configuration
    input [`SBR_SKEW_INT_W-1:0] skew_int,

    // results
    output [2*P*`SBR_ADC_W-1:0] adc_s1,
    output [(2*P+3)*`SBR_ADC_W-1:0] taps_in_s2
);

  localparam N = 2 * P;
  localparam AW = `SBR_ADC_W;
  localparam HIST = 66;
  localparam TAPS = 4;

  // stage 1: capture, zero on missing data
  reg [N*AW-1:0] adc_q;

  always @(posedge clk) begin
    adc_q <= adc_valid ? adc : {N * AW{1'b0}};
  end

  assign adc_s1 = adc_q;

  // deskew history, zero after reset
  reg [HIST*AW-1:0] hist;
  wire [(N+HIST)*AW-1:0] window = {adc_q, hist};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist <= {HIST * AW{1'b0}};
    end else if (valid_s1) begin
      hist <= window[(N+HIST)*AW-1-:HIST*AW];
    end
  end

  // stage 2: integer delay
  localparam UW = (N + TAPS - 1) * AW;
  localparam [`SBR_SKEW_INT_W-1:0] SKEW_MAX = 6'd63;
  wire [`SBR_SKEW_INT_W-1:0] skew_offset = SKEW_MAX - skew_int;
  reg [UW-1:0] taps_in_q;

  always @(posedge clk) begin
    taps_in_q <= window[skew_offset*AW+:UW];
  end

  assign taps_in_s2 = taps_in_q;

endmodule
