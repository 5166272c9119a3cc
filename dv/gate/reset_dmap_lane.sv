`timescale 1ns / 1ps

module tb;

  reg clk = 1'b0;
  always #1 clk = ~clk;

  wire [47:0] slot;
  wire [18:0] dist_x;
  wire [18:0] dist_y;

  // the lane has no reset: registers start unknown and idle inputs flush the pipeline
  sbr_dmap_lane dut (
      .clk           (clk),
      .xi            (12'd0),
      .xq            (12'd0),
      .yi            (12'd0),
      .yq            (12'd0),
      .used          (1'b0),
      .qam           (1'b0),
      .gain_x_d1     (20'd7239),
      .gain_y_d1     (20'd7239),
      .minus_offset_x(27'd0),
      .minus_offset_y(27'd0),
      .slot          (slot),
      .dist_x        (dist_x),
      .dist_y        (dist_y)
  );

  wire [85:0] outputs = {slot, dist_x, dist_y};

  initial begin
    repeat (4) @(posedge clk);
    repeat (8) begin
      @(posedge clk);
      #0.5;
      if ($isunknown(outputs)) begin
        $display("unknown output after the pipeline flush: %b", outputs);
        $fatal(1, "outputs not known");
      end
      if (outputs !== 86'd0) $fatal(1, "unused symbols give %h", outputs);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
