module sbr_foe_cordic #(
    parameter XW = 22,
    parameter ZW = 26,
    parameter ITER = 16
) (
    input clk,
    input rst_n,
    input in_valid,
    input signed [XW-1:0] in_x,
    input signed [XW-1:0] in_y,
    output out_valid,
    output signed [ZW-1:0] out_z
);

  localparam signed [ZW-1:0] QUARTER = 1 <<< 22;

  function [ZW-1:0] atan_step;
    input integer i;
    begin
      case (i)
        0: atan_step = 2097152;
        1: atan_step = 1238021;
        2: atan_step = 654136;
        3: atan_step = 332050;
        4: atan_step = 166669;
        5: atan_step = 83416;
        6: atan_step = 41718;
        7: atan_step = 20860;
        8: atan_step = 10430;
        9: atan_step = 5215;
        10: atan_step = 2608;
        11: atan_step = 1304;
        12: atan_step = 652;
        13: atan_step = 326;
        14: atan_step = 163;
        default: atan_step = 81;
      endcase
    end
  endfunction

  // pre-rotation into the right half-plane
  reg signed [XW-1:0] x_s0;
  reg signed [XW-1:0] y_s0;
  reg signed [ZW-1:0] z_s0;
  reg valid_s0;

  always @(posedge clk) begin
    if (!in_x[XW-1]) begin
      x_s0 <= in_x;
      y_s0 <= in_y;
      z_s0 <= {ZW{1'b0}};
    end else if (!in_y[XW-1]) begin
      x_s0 <= in_y;
      y_s0 <= -in_x;
      z_s0 <= QUARTER;
    end else begin
      x_s0 <= -in_y;
      y_s0 <= in_x;
      z_s0 <= -QUARTER;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s0 <= 1'b0;
    end else begin
      valid_s0 <= in_valid;
    end
  end

  // micro-rotations
  genvar i;
  generate
    for (i = 0; i < ITER; i = i + 1) begin : g_iter
      wire signed [XW-1:0] x_in;
      wire signed [XW-1:0] y_in;
      wire signed [ZW-1:0] z_in;
      wire valid_in;
      reg signed [XW-1:0] x_q;
      reg signed [XW-1:0] y_q;
      reg signed [ZW-1:0] z_q;
      reg valid_q;
      if (i == 0) begin : g_first
        assign x_in = x_s0;
        assign y_in = y_s0;
        assign z_in = z_s0;
        assign valid_in = valid_s0;
      end else begin : g_next
        assign x_in = g_iter[i-1].x_q;
        assign y_in = g_iter[i-1].y_q;
        assign z_in = g_iter[i-1].z_q;
        assign valid_in = g_iter[i-1].valid_q;
      end
      always @(posedge clk) begin
        if (!y_in[XW-1]) begin
          x_q <= x_in + (y_in >>> i);
          y_q <= y_in - (x_in >>> i);
          z_q <= z_in + atan_step(i);
        end else begin
          x_q <= x_in - (y_in >>> i);
          y_q <= y_in + (x_in >>> i);
          z_q <= z_in - atan_step(i);
        end
      end
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          valid_q <= 1'b0;
        end else begin
          valid_q <= valid_in;
        end
      end
    end
  endgenerate

  wire unused_vector = &{1'b0, g_iter[ITER-1].x_q, g_iter[ITER-1].y_q};

  assign out_valid = g_iter[ITER-1].valid_q;
  assign out_z = g_iter[ITER-1].z_q;

endmodule
