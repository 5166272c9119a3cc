`timescale 1ns / 1ps

module tb;

  reg clk = 1'b0;
  always #1 clk = ~clk;

  wire [79:0] out_part;
  wire [21:0] out_metric;

  // the metric has no reset: registers start unknown and an idle window flushes the pipeline
  sbr_cpr_bps_metric dut (
      .clk       (clk),
      .in_i      (416'd0),
      .in_q      (416'd0),
      .in_mod    (32'd0),
      .out_part  (out_part),
      .out_metric(out_metric)
  );

  wire [101:0] outputs = {out_part, out_metric};

  initial begin
    repeat (5) @(posedge clk);
    repeat (8) begin
      @(posedge clk);
      #0.5;
      if ($isunknown(outputs)) begin
        $display("unknown output after the pipeline flush: %b", outputs);
        $fatal(1, "outputs not known");
      end
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
