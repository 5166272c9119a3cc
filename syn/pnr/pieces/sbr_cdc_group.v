module sbr_cdc_group #(
    parameter LANE = 5,
    parameter DW = 18
) (
    input clk,
    input rst_n,

    input signed [DW-1:0] x_re,
    input signed [DW-1:0] x_im,

    output signed [DW-1:0] y_re,
    output signed [DW-1:0] y_im
);

  // forward stages 0 to 2 of one lane at P = 8 as sbr_cdc_xform chains them, with the block
  // phase 0 in the first cycle after reset
  wire signed [DW-1:0] stage0_re;
  wire signed [DW-1:0] stage0_im;
  wire signed [DW-1:0] stage1_re;
  wire signed [DW-1:0] stage1_im;

  sbr_cdc_sdf #(
      .P      (8),
      .INVERSE(0),
      .STAGE  (0),
      .LANE   (LANE),
      .DELAY  (4),
      .PHASE0 (0),
      .DW     (DW),
      .OW     (DW),
      .SHIFT  (15)
  ) u_stage0 (
      .clk  (clk),
      .rst_n(rst_n),
      .x_re (x_re),
      .x_im (x_im),
      .y_re (stage0_re),
      .y_im (stage0_im)
  );

  sbr_cdc_sdf #(
      .P      (8),
      .INVERSE(0),
      .STAGE  (1),
      .LANE   (LANE),
      .DELAY  (2),
      .PHASE0 (7),
      .DW     (DW),
      .OW     (DW),
      .SHIFT  (15)
  ) u_stage1 (
      .clk  (clk),
      .rst_n(rst_n),
      .x_re (stage0_re),
      .x_im (stage0_im),
      .y_re (stage1_re),
      .y_im (stage1_im)
  );

  sbr_cdc_sdf #(
      .P      (8),
      .INVERSE(0),
      .STAGE  (2),
      .LANE   (LANE),
      .DELAY  (1),
      .PHASE0 (0),
      .DW     (DW),
      .OW     (DW),
      .SHIFT  (15)
  ) u_stage2 (
      .clk  (clk),
      .rst_n(rst_n),
      .x_re (stage1_re),
      .x_im (stage1_im),
      .y_re (y_re),
      .y_im (y_im)
  );

endmodule
