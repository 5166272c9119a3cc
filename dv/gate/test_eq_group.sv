`timescale 1ns / 1ps

module tb;

  localparam NTAPS = 4;
  localparam DELAY = 3;
  localparam BEATS = 2000;

  reg clk = 1'b0;
  always #1 clk = ~clk;

  reg [NTAPS*10-1:0] a_re = 0;
  reg [NTAPS*10-1:0] a_im = 0;
  reg [NTAPS*10-1:0] b_re = 0;
  reg [NTAPS*10-1:0] b_im = 0;
  reg [2*NTAPS*10-1:0] taps_a = 0;
  reg [2*NTAPS*10-1:0] taps_b = 0;
  wire signed [11:0] out_re;
  wire signed [11:0] out_im;

  sbr_eq_group dut (
      .clk   (clk),
      .a_re  (a_re),
      .a_im  (a_im),
      .b_re  (b_re),
      .b_im  (b_im),
      .taps_a(taps_a),
      .taps_b(taps_b),
      .out_re(out_re),
      .out_im(out_im)
  );

  function automatic integer field(input [2*NTAPS*10-1:0] bus, input integer k);
    field = $signed(bus[10*k+:10]);
  endfunction

  // out = sat((S + 32) >> 6) of the equalizer document, symmetric to +-2047
  function automatic integer scale(input longint s);
    longint v;
    begin
      v = (s + 32) >>> 6;
      scale = v > 2047 ? 2047 : (v < -2047 ? -2047 : v);
    end
  endfunction

  function automatic [23:0] expect_of(input integer dummy);
    longint s_re, s_im, hr, hi, xr, xi;
    integer t;
    begin
      s_re = 0;
      s_im = 0;
      for (t = 0; t < NTAPS; t = t + 1) begin
        hr = field(taps_a, 2 * t);
        hi = field(taps_a, 2 * t + 1);
        xr = field(a_re, t);
        xi = field(a_im, t);
        s_re = s_re + hr * xr - hi * xi;
        s_im = s_im + hr * xi + hi * xr;
        hr = field(taps_b, 2 * t);
        hi = field(taps_b, 2 * t + 1);
        xr = field(b_re, t);
        xi = field(b_im, t);
        s_re = s_re + hr * xr - hi * xi;
        s_im = s_im + hr * xi + hi * xr;
      end
      expect_of = {12'(scale(s_re)), 12'(scale(s_im))};
    end
  endfunction

  reg [23:0] expected[0:DELAY-1];
  reg [DELAY-1:0] live = {DELAY{1'b0}};
  integer errors = 0;
  integer checked = 0;
  integer saturated = 0;

  always @(posedge clk) begin
    #0.5;
    if (live[DELAY-1]) begin
      checked = checked + 1;
      if ({out_re, out_im} !== expected[DELAY-1]) begin
        errors = errors + 1;
        if (errors <= 10)
          $display("beat %0d: (%0d, %0d), expected (%0d, %0d)", checked, out_re, out_im,
                   $signed(expected[DELAY-1][23:12]), $signed(expected[DELAY-1][11:0]));
      end
    end
  end

  function automatic [9:0] random_field(input integer kind);
    case (kind)
      0: random_field = $urandom_range(1) ? 10'h200 : 10'h1ff;
      1: random_field = $urandom_range(1023);
      default: random_field = ($urandom_range(180) - 90);
    endcase
  endfunction

  integer n, k, kind, d;

  initial begin
    for (n = 0; n < BEATS; n = n + 1) begin
      // samples and taps at their extremes, anywhere, or at the levels of a converged filter
      kind = n % 10 == 0 ? 0 : (n % 3 == 0 ? 1 : 2);
      @(negedge clk);
      for (k = 0; k < NTAPS; k = k + 1) begin
        a_re[10*k+:10] = random_field(kind);
        a_im[10*k+:10] = random_field(kind);
        b_re[10*k+:10] = random_field(kind);
        b_im[10*k+:10] = random_field(kind);
      end
      for (k = 0; k < 2 * NTAPS; k = k + 1) begin
        taps_a[10*k+:10] = kind == 2 ? (k == 6 ? 10'd256 : $urandom_range(40) - 20) : random_field(kind);
        taps_b[10*k+:10] = kind == 2 ? $urandom_range(40) - 20 : random_field(kind);
      end
      for (d = DELAY - 1; d > 0; d = d - 1) begin
        expected[d] = expected[d-1];
        live[d] = live[d-1];
      end
      expected[0] = expect_of(0);
      live[0] = 1'b1;
      if (expected[0][23:12] == 12'd2047 || expected[0][23:12] == 12'hc01) saturated = saturated + 1;
    end
    @(negedge clk);
    live = {DELAY{1'b0}};
    $display("%0d beats checked, %0d saturated, %0d errors", checked, saturated, errors);
    if (errors == 0 && checked >= BEATS - DELAY && saturated > 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
