`timescale 1ns / 1ps

module tb;

  localparam WINDOW = 1024;
  localparam LATENCY = 6;
  localparam WINDOWS = 14;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #1 clk = ~clk;

  reg flush = 1'b0;
  reg beat_valid = 1'b0;
  reg [47:0] sym = 48'd0;
  wire singular;

  sbr_eqa_sing dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .beat_valid(beat_valid),
      .sym       (sym),
      .singular  (singular)
  );

  // window sums of the adaptation document over a = y_x >> 4 and b = y_y >> 4
  longint c_re, c_im, p_x, p_y;
  integer count = 0;

  // a beat reaches the sums two cycles after it is presented, and a flush drops the beats of its
  // own cycle and the one before (the unit registers its beats once before this module)
  reg [47:0] pipe_sym[0:1];
  reg [1:0] pipe_valid = 2'b00;
  integer verdict_at = -1;
  reg verdict = 1'b0;
  integer cycle = 0;
  integer errors = 0;
  integer windows = 0;
  integer singular_windows = 0;
  integer discarded = 0;

  function automatic longint part(input [47:0] s, input integer k);
    part = $signed(s[12*k+:12]) >>> 4;
  endfunction

  task automatic accumulate(input [47:0] s);
    longint ar, ai, br, bi, cr, ci, px, py;
    begin
      ar = part(s, 0);
      ai = part(s, 1);
      br = part(s, 2);
      bi = part(s, 3);
      c_re = c_re + ar * br + ai * bi;
      c_im = c_im + ai * br - ar * bi;
      p_x = p_x + ar * ar + ai * ai;
      p_y = p_y + br * br + bi * bi;
      count = count + 1;
      if (count == WINDOW) begin
        cr = c_re >>> 10;
        ci = c_im >>> 10;
        px = p_x >>> 10;
        py = p_y >>> 10;
        // the window's last beat was presented two cycles ago
        verdict_at = cycle - 2 + LATENCY;
        verdict = 2 * (cr * cr + ci * ci) > px * py;
        windows = windows + 1;
        if (verdict) singular_windows = singular_windows + 1;
        clear;
      end
    end
  endtask

  task automatic clear;
    begin
      c_re = 0;
      c_im = 0;
      p_x = 0;
      p_y = 0;
      count = 0;
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      if (flush) begin
        pipe_valid = 2'b00;
        clear;
        if (verdict_at > cycle) discarded = discarded + 1;
        verdict_at = -1;
      end else begin
        if (pipe_valid[1]) accumulate(pipe_sym[1]);
        pipe_sym[1] = pipe_sym[0];
        pipe_valid[1] = pipe_valid[0];
        pipe_sym[0] = sym;
        pipe_valid[0] = beat_valid;
      end
    end
    #0.5;
    cycle = cycle + 1;
    if (rst_n && singular !== (cycle == verdict_at && verdict)) begin
      errors = errors + 1;
      if (errors <= 10) $display("cycle %0d: singular is %b, verdict %b due in cycle %0d", cycle,
                                 singular, verdict, verdict_at);
    end
  end

  // x of unit power, y built from x by a rotation and from a source of its own
  function automatic integer gauss(input integer sigma);
    integer n, s;
    begin
      s = 0;
      for (n = 0; n < 4; n = n + 1) s = s + $urandom_range(2 * sigma) - sigma;
      gauss = s / 2;
    end
  endfunction

  function automatic [11:0] clip(input integer v);
    clip = v > 2047 ? 2047 : (v < -2048 ? -2048 : v);
  endfunction

  task automatic beat(input integer mix);
    integer xr, xi, nr, ni, yr, yi;
    begin
      xr = gauss(512);
      xi = gauss(512);
      nr = gauss(512);
      ni = gauss(512);
      // mix / 16 of y follows x turned by a quarter, the rest is its own
      yr = (-xi * mix + nr * (16 - mix)) / 16;
      yi = (xr * mix + ni * (16 - mix)) / 16;
      @(negedge clk);
      beat_valid = $urandom_range(4) != 0;
      sym = {clip(yi), clip(yr), clip(xi), clip(xr)};
    end
  endtask

  integer w, n, mix;

  initial begin
    clear;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // one source on both outputs, two independent ones, and mixes near the threshold
    for (w = 0; w < WINDOWS; w = w + 1) begin
      case (w % 4)
        0: mix = 16;
        1: mix = 0;
        2: mix = 8;
        default: mix = 7 + w % 3;
      endcase
      for (n = 0; n < 1300; n = n + 1) beat(mix);
      // a flush inside the window after a few windows, one just after a window ends
      if (w == 5) begin
        @(negedge clk);
        flush = 1'b1;
        @(negedge clk);
        flush = 1'b0;
      end
      if (w == 9) begin
        while (count != 0 || verdict_at <= cycle) beat(16);
        repeat (2) @(negedge clk);
        flush = 1'b1;
        @(negedge clk);
        flush = 1'b0;
      end
    end
    @(negedge clk);
    beat_valid = 1'b0;
    repeat (LATENCY + 4) @(negedge clk);
    $display("%0d windows, %0d singular, %0d verdicts discarded by a flush, %0d errors", windows,
             singular_windows, discarded, errors);
    if (errors == 0 && singular_windows >= 3 && windows - singular_windows >= 3 && discarded == 1)
      $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
