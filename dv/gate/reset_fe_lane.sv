`timescale 1ns / 1ps

module tb;

  localparam P = 8;
  localparam N = 2 * P;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #1 clk = ~clk;

  wire [N*13-1:0] y_s5;
  wire [15:0] ovr_count;

  // inputs held at their idle values, registers start unknown
  sbr_fe_lane dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .adc       ({N * 8{1'b0}}),
      .adc_valid (1'b0),
      .valid_s1  (1'b0),
      .valid_s4  (1'b0),
      .valid_s7  (1'b0),
      .skew_int  (6'd0),
      .skew_frac (5'd0),
      .dc_shift  (4'd0),
      .dc_settled(1'b0),
      .ovr_clear (1'b0),
      .y_s5      (y_s5),
      .ovr_count (ovr_count)
  );

  initial begin
    repeat (4) @(posedge clk);
    #0.3 rst_n = 1'b1;
    repeat (8) begin
      @(posedge clk);
      #0.5;
      if ($isunknown(ovr_count) || ovr_count !== 16'd0) begin
        $display("overrange count after reset: %b", ovr_count);
        $fatal(1, "control output not known");
      end
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
