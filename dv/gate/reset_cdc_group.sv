`timescale 1ns / 1ps

module tb;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #1 clk = ~clk;

  wire [17:0] y_re;
  wire [17:0] y_im;
  wire [35:0] outputs = {y_re, y_im};

  // inputs held at zero, registers start unknown; the group has no control output, so its
  // data must be known once zeros have passed the 22-cycle pipeline
  sbr_cdc_group dut (
      .clk  (clk),
      .rst_n(rst_n),
      .x_re (18'd0),
      .x_im (18'd0),
      .y_re (y_re),
      .y_im (y_im)
  );

  initial begin
    repeat (4) @(posedge clk);
    #0.3 rst_n = 1'b1;
    repeat (24) @(posedge clk);
    repeat (8) begin
      @(posedge clk);
      #0.5;
      if ($isunknown(outputs) || outputs !== 36'd0) begin
        $display("output after the pipeline flush: %b", outputs);
        $fatal(1, "outputs not known");
      end
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
