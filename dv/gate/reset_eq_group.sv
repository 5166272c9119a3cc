`timescale 1ns / 1ps

module tb;

  localparam NTAPS = 4;

  reg clk = 1'b0;
  always #1 clk = ~clk;

  wire [11:0] out_re;
  wire [11:0] out_im;
  wire [23:0] outputs = {out_re, out_im};

  // the filter has no reset: registers start unknown and zero samples flush the pipeline
  sbr_eq_group dut (
      .clk   (clk),
      .a_re  ({NTAPS * 10{1'b0}}),
      .a_im  ({NTAPS * 10{1'b0}}),
      .b_re  ({NTAPS * 10{1'b0}}),
      .b_im  ({NTAPS * 10{1'b0}}),
      .taps_a({2 * NTAPS * 10{1'b0}}),
      .taps_b({2 * NTAPS * 10{1'b0}}),
      .out_re(out_re),
      .out_im(out_im)
  );

  initial begin
    repeat (4) @(posedge clk);
    repeat (8) begin
      @(posedge clk);
      #0.5;
      if ($isunknown(outputs) || outputs !== 24'd0) begin
        $display("output after the pipeline flush: %b", outputs);
        $fatal(1, "outputs not known");
      end
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
