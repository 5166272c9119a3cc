module sbr_foe_angle #(
    parameter XW = 27,
    parameter ZW = 28
) (
    input clk,
    input rst_n,

    input in_valid,
    input signed [XW-1:0] in_x,
    input signed [XW-1:0] in_y,

    output out_valid,
    output signed [ZW-1:0] out_z
);

  // the coarse estimate's cordic with the widths of sbr_foe_est
  sbr_foe_cordic #(
      .XW  (XW),
      .ZW  (ZW),
      .ITER(16)
  ) u_cordic (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_x     (in_x),
      .in_y     (in_y),
      .out_valid(out_valid),
      .out_z    (out_z)
  );

endmodule
