`timescale 1ns / 1ps

module tb;

  localparam DELAY = 5;
  localparam RANDOM_WINDOWS = 300;

  reg clk = 1'b0;
  always #1 clk = ~clk;

  reg [255:0] win_i = 256'd0;
  reg [255:0] win_q = 256'd0;
  wire hit;
  wire seq;
  wire conj;
  wire [1:0] quad;

  sbr_fs_lane dut (
      .clk  (clk),
      .win_i(win_i),
      .win_q(win_q),
      .hit  (hit),
      .seq  (seq),
      .conj (conj),
      .quad (quad)
  );

  // training taps from the frame format: bit set means the tap is -1
  reg [63:0] tap_a[0:1];
  reg [63:0] tap_b[0:1];

  task automatic make_training(input integer s, input [14:0] seed);
    reg [14:0] state;
    reg fb;
    integer n;
    begin
      state = seed;
      for (n = 0; n < 128; n = n + 1) begin
        fb = state[14] ^ state[13];
        state = {state[13:0], fb};
        if (n % 2 == 0) tap_a[s][n/2] = fb;
        else tap_b[s][n/2] = fb;
      end
    end
  endtask

  function automatic integer q_at(input [255:0] win, input integer n);
    q_at = $signed(win[4*n+:4]);
  endfunction

  function automatic integer abs_of(input integer v);
    abs_of = v < 0 ? -v : v;
  endfunction

  // expected {hit, seq, conj, quad} of one window
  function automatic [4:0] expect_of(input [255:0] wi, input [255:0] wq);
    integer s, c, n, a, b, ca, cb, cc, cd, re, im, metric, best, k, best_k, best_pair;
    begin
      best = -1;
      best_k = 0;
      best_pair = 0;
      for (s = 0; s < 2; s = s + 1) begin
        ca = 0;
        cb = 0;
        cc = 0;
        cd = 0;
        for (n = 0; n < 64; n = n + 1) begin
          a  = tap_a[s][n] ? -1 : 1;
          b  = tap_b[s][n] ? -1 : 1;
          ca = ca + a * q_at(wi, n);
          cb = cb + b * q_at(wq, n);
          cc = cc + a * q_at(wq, n);
          cd = cd + b * q_at(wi, n);
        end
        for (c = 0; c < 2; c = c + 1) begin
          re = c ? ca - cb : ca + cb;
          im = c ? cc + cd : cc - cd;
          if (abs_of(re) >= abs_of(im)) begin
            metric = abs_of(re);
            k = re < 0 ? 2 : 0;
          end else begin
            metric = abs_of(im);
            k = im < 0 ? 3 : 1;
          end
          if (metric > best) begin
            best = metric;
            best_k = k;
            best_pair = 2 * s + c;
          end
        end
      end
      expect_of = {best >= 448, best_pair[1], best_pair[0], best_k[1:0]};
    end
  endfunction

  // training s, conjugated when c = 1, turned by j^k, at amplitude level
  task automatic training_window(input integer s, input integer c, input integer k,
                                 input integer level, output [255:0] wi, output [255:0] wq);
    integer n, x, y, t;
    begin
      for (n = 0; n < 64; n = n + 1) begin
        x = tap_a[s][n] ? -level : level;
        y = tap_b[s][n] ? -level : level;
        if (c) y = -y;
        repeat (k) begin
          t = x;
          x = -y;
          y = t;
        end
        wi[4*n+:4] = x;
        wq[4*n+:4] = y;
      end
    end
  endtask

  function automatic [3:0] random_q(input integer dummy);
    integer v;
    begin
      v = $urandom_range(14) - 7;
      random_q = v;
    end
  endfunction

  // windows presented and not yet decided, newest at 0
  reg [4:0] expected[0:DELAY-1];
  reg [DELAY-1:0] live;
  integer errors = 0;
  integer checked = 0;
  integer hits = 0;
  integer step = 0;

  task automatic present(input [255:0] wi, input [255:0] wq);
    integer d;
    begin
      @(negedge clk);
      win_i = wi;
      win_q = wq;
      for (d = DELAY - 1; d > 0; d = d - 1) begin
        expected[d] = expected[d-1];
        live[d] = live[d-1];
      end
      expected[0] = expect_of(wi, wq);
      live[0] = 1'b1;
    end
  endtask

  always @(posedge clk) begin
    #0.5;
    if (live[DELAY-1]) begin
      checked = checked + 1;
      if (expected[DELAY-1][4]) hits = hits + 1;
      if ({hit, seq, conj, quad} !== expected[DELAY-1]) begin
        errors = errors + 1;
        if (errors <= 10)
          $display("window %0d: got %b, expected %b", checked, {hit, seq, conj, quad}, expected[DELAY-1]);
      end
    end
  end

  reg [255:0] wi;
  reg [255:0] wq;
  integer s, c, k, n, flip;

  initial begin
    make_training(0, 15'h6b35);
    make_training(1, 15'h1d2c);
    live = {DELAY{1'b0}};

    // both trainings, plain and conjugated, in every quadrant, at the QPSK and 16QAM levels
    for (s = 0; s < 2; s = s + 1)
      for (c = 0; c < 2; c = c + 1)
        for (k = 0; k < 4; k = k + 1) begin
          training_window(s, c, k, 6, wi, wq);
          present(wi, wq);
          training_window(s, c, k, 7, wi, wq);
          present(wi, wq);
        end

    // training with symbol errors, near the hit threshold
    for (flip = 0; flip < 40; flip = flip + 1) begin
      training_window($urandom_range(1), $urandom_range(1), $urandom_range(3), 6, wi, wq);
      for (n = 0; n < 12 + flip % 20; n = n + 1) begin
        k = $urandom_range(63);
        wi[4*k+:4] = random_q(0);
        wq[4*k+:4] = random_q(0);
      end
      present(wi, wq);
    end

    // random windows
    for (step = 0; step < RANDOM_WINDOWS; step = step + 1) begin
      for (n = 0; n < 64; n = n + 1) begin
        wi[4*n+:4] = random_q(0);
        wq[4*n+:4] = random_q(0);
      end
      present(wi, wq);
    end

    repeat (DELAY + 2) present(256'd0, 256'd0);
    $display("%0d windows checked, %0d hits, %0d errors", checked, hits, errors);
    if (errors == 0 && hits >= 32) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
