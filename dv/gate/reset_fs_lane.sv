`timescale 1ns / 1ps

module tb;

  reg clk = 1'b0;
  always #1 clk = ~clk;

  wire hit;
  wire seq;
  wire conj;
  wire [1:0] quad;

  // the lane has no reset: registers start unknown and idle windows flush the pipeline
  sbr_fs_lane dut (
      .clk  (clk),
      .win_i(256'd0),
      .win_q(256'd0),
      .hit  (hit),
      .seq  (seq),
      .conj (conj),
      .quad (quad)
  );

  wire [4:0] control_outputs = {hit, seq, conj, quad};

  initial begin
    repeat (5) @(posedge clk);
    repeat (8) begin
      @(posedge clk);
      #0.5;
      if ($isunknown(control_outputs)) begin
        $display("unknown output after the pipeline flush: %b", control_outputs);
        $fatal(1, "outputs not known");
      end
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
