`timescale 1ns / 1ps

module tb;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #1 clk = ~clk;

  wire singular;

  // inputs held at their idle values, registers start unknown
  sbr_eqa_sing dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (1'b0),
      .beat_valid(1'b0),
      .sym       (48'd0),
      .singular  (singular)
  );

  initial begin
    repeat (4) @(posedge clk);
    #0.3 rst_n = 1'b1;
    repeat (8) begin
      @(posedge clk);
      #0.5;
      if ($isunknown(singular) || singular !== 1'b0) begin
        $display("singular after reset: %b", singular);
        $fatal(1, "control output not known");
      end
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
