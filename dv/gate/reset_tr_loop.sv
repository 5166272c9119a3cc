`timescale 1ns / 1ps

module tb;

  localparam P = 8;
  localparam NI = 2 * P + 2;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #1 clk = ~clk;

  wire [23:0] integ;
  wire lock;
  wire nco_valid;
  wire [1:0] nco_count;
  wire [2*NI-1:0] nco_offset;
  wire [10*NI-1:0] nco_mu;

  // inputs held at their idle values, registers start unknown
  sbr_tr_loop dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .enable    (1'b0),
      .kp        (4'd3),
      .ki        (4'd9),
      .err_valid (1'b0),
      .err       (16'd0),
      .err_half  (1'b0),
      .integ     (integ),
      .lock      (lock),
      .nco_valid (nco_valid),
      .nco_count (nco_count),
      .nco_offset(nco_offset),
      .nco_mu    (nco_mu)
  );

  wire [27:0] control_outputs = {integ, lock, nco_valid, nco_count};

  initial begin
    repeat (4) @(posedge clk);
    #0.3 rst_n = 1'b1;
    repeat (8) begin
      @(posedge clk);
      #0.5;
      if ($isunknown(control_outputs)) begin
        $display("unknown control output after reset: %b", control_outputs);
        $fatal(1, "control outputs not known");
      end
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
