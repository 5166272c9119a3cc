`timescale 1ns / 1ps

module tb;

  localparam DELAY = 4;
  localparam WINDOWS = 400;

  reg clk = 1'b0;
  always #1 clk = ~clk;

  reg [415:0] in_i = 416'd0;
  reg [415:0] in_q = 416'd0;
  reg [31:0] in_mod = 32'd0;
  wire [79:0] out_part;
  wire [21:0] out_metric;

  sbr_cpr_bps_metric dut (
      .clk       (clk),
      .in_i      (in_i),
      .in_q      (in_q),
      .in_mod    (in_mod),
      .out_part  (out_part),
      .out_metric(out_metric)
  );

  // error of one rotated component against the nearest level of its modulation
  function automatic integer level_error(input integer r, input qam);
    integer magnitude, level, e;
    begin
      magnitude = r < 0 ? -r : r;
      if (!qam) level = 181;
      else if (magnitude >= 162) level = 243;
      else level = 81;
      e = magnitude >= level ? magnitude - level : level - magnitude;
      level_error = e > 255 ? 255 : e;
    end
  endfunction

  function automatic integer component(input [415:0] window, input integer n);
    component = $signed(window[13*n+:13]);
  endfunction

  // partial sums of symbols 8q to 8q + 7, then the whole window
  function automatic [101:0] expect_of(input [415:0] wi, input [415:0] wq, input [31:0] modulation);
    integer n, ei, eq, total;
    integer part[0:3];
    begin
      for (n = 0; n < 4; n = n + 1) part[n] = 0;
      for (n = 0; n < 32; n = n + 1) begin
        ei = level_error(component(wi, n), modulation[n]);
        eq = level_error(component(wq, n), modulation[n]);
        part[n/8] = part[n/8] + ei * ei + eq * eq;
      end
      total = part[0] + part[1] + part[2] + part[3];
      expect_of = {20'(part[3]), 20'(part[2]), 20'(part[1]), 20'(part[0]), 22'(total)};
    end
  endfunction

  // near the levels of the modulation, anywhere in range, or at the 16QAM level boundary
  function automatic [12:0] random_component(input qam);
    integer pick, value;
    begin
      pick = $urandom_range(9);
      if (pick < 6) value = (qam ? ($urandom_range(1) ? 243 : 81) : 181) + $urandom_range(100) - 50;
      else if (pick < 8) value = $urandom_range(8191) - 4096;
      else value = 162 - $urandom_range(1);
      if ($urandom_range(1)) value = -value;
      random_component = value;
    end
  endfunction

  reg [101:0] expected[0:DELAY-1];
  reg [DELAY-1:0] live = {DELAY{1'b0}};
  integer errors = 0;
  integer checked = 0;
  integer clipped = 0;

  // the partial sums come one cycle before the whole window
  reg [79:0] part_early;

  always @(posedge clk) begin
    #0.5;
    if (live[DELAY-2]) part_early = expected[DELAY-2][101:22];
    if (live[DELAY-1]) begin
      checked = checked + 1;
      if (out_metric !== expected[DELAY-1][21:0] || out_part !== part_early) begin
        errors = errors + 1;
        if (errors <= 10)
          $display("window %0d: metric %0d parts %h, expected %0d and %h", checked, out_metric,
                   out_part, expected[DELAY-1][21:0], part_early);
      end
    end
  end

  task automatic present(input [415:0] wi, input [415:0] wq, input [31:0] modulation);
    integer d;
    begin
      @(negedge clk);
      in_i = wi;
      in_q = wq;
      in_mod = modulation;
      for (d = DELAY - 1; d > 0; d = d - 1) begin
        expected[d] = expected[d-1];
        live[d] = live[d-1];
      end
      expected[0] = expect_of(wi, wq, modulation);
      live[0] = 1'b1;
    end
  endtask

  reg [415:0] wi;
  reg [415:0] wq;
  reg [31:0] modulation;
  integer w, n;

  initial begin
    // every component at the clip limit and at its largest magnitude
    for (n = 0; n < 32; n = n + 1) begin
      wi[13*n+:13] = -13'sd4096;
      wq[13*n+:13] = 13'sd4095;
    end
    present(wi, wq, 32'd0);
    present(wi, wq, 32'hffffffff);

    for (w = 0; w < WINDOWS; w = w + 1) begin
      case (w % 3)
        0: modulation = 32'd0;
        1: modulation = 32'hffffffff;
        default: modulation = $urandom;
      endcase
      for (n = 0; n < 32; n = n + 1) begin
        wi[13*n+:13] = random_component(modulation[n]);
        wq[13*n+:13] = random_component(modulation[n]);
        if (level_error(component(wi, n), modulation[n]) == 255) clipped = clipped + 1;
      end
      present(wi, wq, modulation);
    end

    repeat (DELAY + 1) present(416'd0, 416'd0, 32'd0);
    $display("%0d windows checked, %0d clipped errors, %0d errors", checked, clipped, errors);
    if (errors == 0 && checked >= WINDOWS && clipped > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
