`include "sbr_defs.vh"

module sbr_fe_lane #(
    parameter P  = 8,
    parameter XW = 13
) (
    input clk,
    input rst_n,

    // samples
    input [2*P*`SBR_ADC_W-1:0] adc,
    input adc_valid,
    input valid_s1,
    input valid_s4,
    input valid_s7,

    // configuration
    input [`SBR_SKEW_INT_W-1:0] skew_int,
    input [`SBR_SKEW_FRAC_W-1:0] skew_frac,
    input [`SBR_SHIFT_W-1:0] dc_shift,
    input dc_settled,
    input ovr_clear,

    // results
    output [2*P*XW-1:0] y_s5,
    output [`SBR_CNTW-1:0] ovr_count
);

  localparam N = 2 * P;
  localparam AW = `SBR_ADC_W;

  wire [N*AW-1:0] adc_s1;
  wire [(N+3)*AW-1:0] taps_in_s2;
  wire [N*XW-1:0] x_s4;

  // deskew history and integer delay
  sbr_fe_delay #(
      .P(P)
  ) u_delay (
      .clk       (clk),
      .rst_n     (rst_n),
      .adc       (adc),
      .adc_valid (adc_valid),
      .valid_s1  (valid_s1),
      .skew_int  (skew_int),
      .adc_s1    (adc_s1),
      .taps_in_s2(taps_in_s2)
  );

  // fractional delay
  sbr_fe_interp #(
      .P (P),
      .XW(XW)
  ) u_interp (
      .clk       (clk),
      .rst_n     (rst_n),
      .taps_in_s2(taps_in_s2),
      .skew_frac (skew_frac),
      .x_s4      (x_s4)
  );

  // mean removal and overrange count
  sbr_fe_mean #(
      .P (P),
      .XW(XW)
  ) u_mean (
      .clk       (clk),
      .rst_n     (rst_n),
      .x_s4      (x_s4),
      .adc_s1    (adc_s1),
      .valid_s4  (valid_s4),
      .valid_s7  (valid_s7),
      .dc_shift  (dc_shift),
      .dc_settled(dc_settled),
      .ovr_clear (ovr_clear),
      .y_s5      (y_s5),
      .ovr_count (ovr_count)
  );

endmodule
