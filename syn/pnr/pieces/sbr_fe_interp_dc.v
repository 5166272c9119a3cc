`include "sbr_defs.vh"

module sbr_fe_interp_dc #(
    parameter P  = 8,
    parameter XW = 13
) (
    input clk,
    input rst_n,

    input [(2*P+3)*`SBR_ADC_W-1:0] taps_in_s2,
    input [2*P*`SBR_ADC_W-1:0] adc_s1,
    input valid_s4,
    input valid_s7,

    input [`SBR_SKEW_FRAC_W-1:0] skew_frac,
    input [`SBR_SHIFT_W-1:0] dc_shift,
    input dc_settled,
    input ovr_clear,

    output [2*P*XW-1:0] y_s5,
    output [`SBR_CNTW-1:0] ovr_count
);

  wire [2*P*XW-1:0] x_s4;

  // one front-end lane without its history and integer delay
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
