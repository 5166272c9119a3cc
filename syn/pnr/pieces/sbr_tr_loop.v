`include "sbr_defs.vh"

module sbr_tr_loop #(
    parameter P = 8
) (
    input clk,
    input rst_n,

    input enable,
    input [`SBR_SHIFT_W-1:0] kp,
    input [`SBR_SHIFT_W-1:0] ki,
    input err_valid,
    input signed [15:0] err,
    input err_half,

    output signed [`SBR_FREQ_W-1:0] integ,
    output lock,
    output nco_valid,
    output [1:0] nco_count,
    output [2*(2*P+2)-1:0] nco_offset,
    output [10*(2*P+2)-1:0] nco_mu
);

  wire signed [15:0] freq;

  sbr_tr_lf #(
      .P(P)
  ) u_lf (
      .clk      (clk),
      .rst_n    (rst_n),
      .enable   (enable),
      .kp       (kp),
      .ki       (ki),
      .err_valid(err_valid),
      .err      (err),
      .err_half (err_half),
      .freq     (freq),
      .integ    (integ),
      .lock     (lock)
  );

  sbr_tr_nco #(
      .P(P)
  ) u_nco (
      .clk       (clk),
      .rst_n     (rst_n),
      .freq      (freq),
      .nco_valid (nco_valid),
      .nco_count (nco_count),
      .nco_offset(nco_offset),
      .nco_mu    (nco_mu)
  );

endmodule
