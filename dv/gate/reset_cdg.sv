`timescale 1ns / 1ps

module tb;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #1 clk = ~clk;

  wire cdg_wr_en;
  wire [7:0] cdg_wr_addr;
  wire [11:0] cdg_wr_re;
  wire [11:0] cdg_wr_im;
  wire cdg_swap_req;
  wire [15:0] cdg_sts_cd_current;
  wire cdg_sts_busy;
  wire cdg_sts_scan_busy;
  wire cdg_sts_scan_done;
  wire [15:0] cdg_sts_scan_best;

  // inputs held at their idle values, registers start unknown
  sbr_cdg dut (
      .clk(clk),
      .rst_n(rst_n),
      .ctl_cd_target(16'd0),
      .ctl_cd_step_max(16'd0),
      .ctl_cd_step_gap(16'd0),
      .ctl_scan_start(16'd0),
      .ctl_scan_stop(16'd0),
      .ctl_scan_step(16'd0),
      .ctl_scan_dwell(16'd0),
      .seq_cd_load(1'b0),
      .seq_scan_go(1'b0),
      .tr_tone_valid(1'b0),
      .tr_tone_mag(16'd0),
      .cdc_active_bank(1'b0),
      .cdc_swap_ack(1'b0),
      .cdg_wr_en(cdg_wr_en),
      .cdg_wr_addr(cdg_wr_addr),
      .cdg_wr_re(cdg_wr_re),
      .cdg_wr_im(cdg_wr_im),
      .cdg_swap_req(cdg_swap_req),
      .cdg_sts_cd_current(cdg_sts_cd_current),
      .cdg_sts_busy(cdg_sts_busy),
      .cdg_sts_scan_busy(cdg_sts_scan_busy),
      .cdg_sts_scan_done(cdg_sts_scan_done),
      .cdg_sts_scan_best(cdg_sts_scan_best)
  );

  wire [36:0] control_outputs = {
    cdg_wr_en,
    cdg_swap_req,
    cdg_sts_cd_current,
    cdg_sts_busy,
    cdg_sts_scan_busy,
    cdg_sts_scan_done,
    cdg_sts_scan_best
  };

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
