`timescale 1ns / 1ps

module tb;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #1 clk = ~clk;

  wire out_valid;
  wire [27:0] out_z;

  // inputs held at their idle values, registers start unknown
  sbr_foe_angle dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (1'b0),
      .in_x     (27'd0),
      .in_y     (27'd0),
      .out_valid(out_valid),
      .out_z    (out_z)
  );

  initial begin
    repeat (4) @(posedge clk);
    #0.3 rst_n = 1'b1;
    repeat (8) begin
      @(posedge clk);
      #0.5;
      if ($isunknown(out_valid) || out_valid !== 1'b0) begin
        $display("valid after reset: %b", out_valid);
        $fatal(1, "control output not known");
      end
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
