`timescale 1ns / 1ps

module tb;

  localparam longint CQ = 64964331;
  localparam integer GAP = 300;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #1 clk = ~clk;

  reg [15:0] ctl_cd_target = 16'd0;
  reg [15:0] ctl_cd_step_max = 16'd0;
  reg [15:0] ctl_cd_step_gap = 16'd0;
  reg [15:0] ctl_scan_start = 16'd0;
  reg [15:0] ctl_scan_stop = 16'd0;
  reg [15:0] ctl_scan_step = 16'd0;
  reg [15:0] ctl_scan_dwell = 16'd0;
  reg seq_cd_load = 1'b0;
  reg seq_scan_go = 1'b0;
  reg tr_tone_valid = 1'b0;
  reg [15:0] tr_tone_mag = 16'd0;
  reg cdc_swap_ack = 1'b0;
  wire cdg_wr_en;
  wire [7:0] cdg_wr_addr;
  wire signed [11:0] cdg_wr_re;
  wire signed [11:0] cdg_wr_im;
  wire cdg_swap_req;
  wire signed [15:0] cdg_sts_cd_current;
  wire cdg_sts_busy;
  wire cdg_sts_scan_busy;
  wire cdg_sts_scan_done;
  wire signed [15:0] cdg_sts_scan_best;

  sbr_cdg dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .ctl_cd_target     (ctl_cd_target),
      .ctl_cd_step_max   (ctl_cd_step_max),
      .ctl_cd_step_gap   (ctl_cd_step_gap),
      .ctl_scan_start    (ctl_scan_start),
      .ctl_scan_stop     (ctl_scan_stop),
      .ctl_scan_step     (ctl_scan_step),
      .ctl_scan_dwell    (ctl_scan_dwell),
      .seq_cd_load       (seq_cd_load),
      .seq_scan_go       (seq_scan_go),
      .tr_tone_valid     (tr_tone_valid),
      .tr_tone_mag       (tr_tone_mag),
      .cdc_active_bank   (1'b0),
      .cdc_swap_ack      (cdc_swap_ack),
      .cdg_wr_en         (cdg_wr_en),
      .cdg_wr_addr       (cdg_wr_addr),
      .cdg_wr_re         (cdg_wr_re),
      .cdg_wr_im         (cdg_wr_im),
      .cdg_swap_req      (cdg_swap_req),
      .cdg_sts_cd_current(cdg_sts_cd_current),
      .cdg_sts_busy      (cdg_sts_busy),
      .cdg_sts_scan_busy (cdg_sts_scan_busy),
      .cdg_sts_scan_done (cdg_sts_scan_done),
      .cdg_sts_scan_best (cdg_sts_scan_best)
  );

  // quarter-wave table of the sine and cosine primitive
  integer quarter[0:255];

  function automatic integer table_sin(input integer index);
    integer q, a;
    begin
      q = (index >> 8) & 3;
      a = index & 255;
      case (q)
        0: table_sin = quarter[a];
        1: table_sin = quarter[255-a];
        2: table_sin = -quarter[a];
        default: table_sin = -quarter[255-a];
      endcase
    end
  endfunction

  // coefficients of one setting by the phase recurrence, indexed by bin
  integer want_re[0:255];
  integer want_im[0:255];

  task automatic coefficients(input integer setting);
    longint g, phi, delta;
    integer i, k, index;
    begin
      g = (setting * CQ + 32768) >>> 16;
      phi = (14784 * g) & 32'hffffffff;
      delta = (-176 * g) & 32'hffffffff;
      for (i = 0; i < 256; i = i + 1) begin
        k = (i + 128) & 255;
        index = phi >> 22;
        want_re[k] = table_sin(index + 256);
        want_im[k] = table_sin(index);
        phi = (phi + delta) & 32'hffffffff;
        if (i >= 40 && i <= 214) delta = (delta + 2 * g) & 32'hffffffff;
        else if (i == 39 || i == 215) delta = (delta + g) & 32'hffffffff;
      end
    end
  endtask

  // settings the fills must carry, in order
  integer plan[0:31];
  integer planned = 0;
  integer filled = 0;
  integer writes = 0;
  integer cycle = 0;
  integer request_cycle = -1;
  integer ack_cycle = -1000;
  integer first_write_cycle = -1;
  integer errors = 0;
  reg gap_on = 1'b0;

  task automatic fail(input [511:0] what);
    begin
      errors = errors + 1;
      if (errors <= 10) $display("cycle %0d: %0s", cycle, what);
    end
  endtask

  always @(posedge clk) begin
    #0.5;
    cycle = cycle + 1;
    if (rst_n && cdg_wr_en) begin
      if (writes == 0) begin
        if (filled >= planned) fail("write without a planned setting");
        else coefficients(plan[filled]);
        first_write_cycle = cycle;
      end
      if (cdg_wr_addr !== ((writes + 128) & 255)) fail("write out of bin order");
      else if (cdg_wr_re !== want_re[cdg_wr_addr] || cdg_wr_im !== want_im[cdg_wr_addr]) begin
        $display("bin %0d: (%0d, %0d), expected (%0d, %0d) for %0d ps/nm", cdg_wr_addr, cdg_wr_re,
                 cdg_wr_im, want_re[cdg_wr_addr], want_im[cdg_wr_addr], plan[filled]);
        fail("coefficient differs");
      end
      writes = writes + 1;
    end
    if (rst_n && cdg_swap_req) begin
      if (writes != 256) fail("swap request not after 256 writes");
      if (gap_on && cycle - ack_cycle != GAP) fail("swap request not at the end of the gap");
      if (!gap_on && cycle - first_write_cycle != 256) fail("swap request not one cycle after the fill");
      request_cycle = cycle;
      writes = 0;
      filled = filled + 1;
    end
  end

  // acknowledge each request a few cycles later and check the setting shown after it
  always @(posedge clk) begin
    if (rst_n && cdg_swap_req) begin
      repeat (3 + $urandom_range(6)) @(negedge clk);
      cdc_swap_ack = 1'b1;
      @(negedge clk);
      cdc_swap_ack = 1'b0;
      ack_cycle = cycle;
      #0.6;
      if (cdg_sts_cd_current !== plan[filled-1]) fail("setting not shown after the acknowledge");
    end
  end

  // tone magnitude peaks at 400 ps/nm, valid in every other cycle
  always @(negedge clk) begin
    tr_tone_valid = cycle % 2;
    tr_tone_mag = 16'd5000 - 4 * (cdg_sts_cd_current > 400 ? cdg_sts_cd_current - 400 : 400 - cdg_sts_cd_current);
  end

  task automatic pulse_load(input integer target, input integer step_max);
    begin
      @(negedge clk);
      ctl_cd_target = target;
      ctl_cd_step_max = step_max;
      seq_cd_load = 1'b1;
      @(negedge clk);
      seq_cd_load = 1'b0;
    end
  endtask

  task automatic wait_idle;
    integer limit;
    begin
      limit = 0;
      @(negedge clk);
      while (cdg_sts_busy && limit < 20000) begin
        @(negedge clk);
        limit = limit + 1;
      end
      if (limit >= 20000) fail("unit stays busy");
    end
  endtask

  integer i, load_cycle;

  initial begin
    for (i = 0; i < 256; i = i + 1) quarter[i] = $rtoi(2047.0 * $sin(2.0 * 3.14159265358979 * (i + 0.5) / 1024.0) + 0.5);
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    if (cdg_sts_busy !== 1'b0 || cdg_sts_cd_current !== 16'sd0 || cdg_sts_scan_done !== 1'b0)
      fail("status after reset");

    // one step at zero and one to 4,200 ps/nm, with the first write six cycles into the step
    plan[planned] = 0;
    planned = planned + 1;
    pulse_load(0, 0);
    load_cycle = cycle;
    wait_idle;
    if (first_write_cycle - load_cycle != 6) fail("first write not in cycle 6 of the step");
    plan[planned] = 4200;
    planned = planned + 1;
    pulse_load(4200, 0);
    wait_idle;

    // steps of at most 1,500 ps/nm down to -800, each request at least the gap after an ack
    ctl_cd_step_gap = GAP;
    gap_on = 1'b1;
    plan[planned] = 2700;
    plan[planned+1] = 1200;
    plan[planned+2] = -300;
    plan[planned+3] = -800;
    planned = planned + 4;
    pulse_load(-800, 1500);
    wait_idle;
    ctl_cd_step_gap = 16'd0;
    gap_on = 1'b0;

    // scan of -400 to 1,000 in steps of 400, then the best candidate loaded
    ctl_scan_start = -400;
    ctl_scan_stop = 1000;
    ctl_scan_step = 400;
    ctl_scan_dwell = 64;
    plan[planned] = -400;
    plan[planned+1] = 0;
    plan[planned+2] = 400;
    plan[planned+3] = 800;
    plan[planned+4] = 400;
    planned = planned + 5;
    @(negedge clk);
    seq_scan_go = 1'b1;
    @(negedge clk);
    seq_scan_go = 1'b0;
    if (cdg_sts_scan_busy !== 1'b1 || cdg_sts_busy !== 1'b1) fail("scan not busy");
    wait_idle;
    if (cdg_sts_scan_done !== 1'b1 || cdg_sts_scan_busy !== 1'b0) fail("scan not done");
    if (cdg_sts_scan_best !== 16'sd400) fail("scan best is not 400");
    if (cdg_sts_cd_current !== 16'sd400) fail("best candidate not loaded");

    repeat (20) @(negedge clk);
    if (filled != planned) fail("fills missing");
    $display("%0d fills of 256 bins checked, %0d errors", filled, errors);
    if (errors == 0 && filled == 11) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
