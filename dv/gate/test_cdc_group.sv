`timescale 1ns / 1ps

module tb;

  localparam LANE = 5;
  localparam T = 8;
  localparam LATENCY = 22;
  localparam BLOCKS = 300;
  localparam MAX = 131071;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #1 clk = ~clk;

  reg [17:0] x_re = 18'd0;
  reg [17:0] x_im = 18'd0;
  wire signed [17:0] y_re;
  wire signed [17:0] y_im;

  sbr_cdc_group dut (
      .clk  (clk),
      .rst_n(rst_n),
      .x_re (x_re),
      .x_im (x_im),
      .y_re (y_re),
      .y_im (y_im)
  );

  integer cos_of[0:255];
  integer sin_of[0:255];

  function automatic longint rnd(input longint v, input integer shift);
    rnd = (v + (64'sd1 <<< (shift - 1))) >>> shift;
  endfunction

  function automatic longint sat(input longint v);
    sat = v > MAX ? MAX : (v < -MAX ? -MAX : v);
  endfunction

  // one forward stage on the eight points of the lane, position n = 32 t + LANE
  longint a_re[0:T-1];
  longint a_im[0:T-1];

  task automatic stage(input integer s);
    longint u_re[0:T-1];
    longint u_im[0:T-1];
    integer t, d, e, n7, n6, n5;
    begin
      d = 4 >> s;
      for (t = 0; t < T; t = t + 1) begin
        if ((t & d) == 0) begin
          u_re[t] = a_re[t] + a_re[t+d];
          u_im[t] = a_im[t] + a_im[t+d];
          u_re[t+d] = a_re[t] - a_re[t+d];
          u_im[t+d] = a_im[t] - a_im[t+d];
        end
      end
      for (t = 0; t < T; t = t + 1) begin
        n7 = (t >> 2) & 1;
        n6 = (t >> 1) & 1;
        n5 = t & 1;
        case (s)
          0: e = 64 * n7 * n6;
          1: e = 32 * n5 * (n7 + 2 * n6);
          default: e = ((n7 + 2 * n6 + 4 * n5) * LANE) % 256;
        endcase
        // rotation by (C[e], -S[e])
        a_re[t] = sat(rnd(u_re[t] * cos_of[e] + u_im[t] * sin_of[e], 15));
        a_im[t] = sat(rnd(u_im[t] * cos_of[e] - u_re[t] * sin_of[e], 15));
      end
    end
  endtask

  longint in_re[0:BLOCKS*T-1];
  longint in_im[0:BLOCKS*T-1];
  longint want_re[0:BLOCKS*T-1];
  longint want_im[0:BLOCKS*T-1];
  integer errors = 0;
  integer checked = 0;
  integer cycle = 0;

  always @(posedge clk) begin
    #0.5;
    // the edge closes a cycle, so the output shown now belongs to the next one
    if (rst_n) begin
      cycle = cycle + 1;
      if (cycle >= LATENCY && cycle - LATENCY < BLOCKS * T) begin
        checked = checked + 1;
        if (y_re !== want_re[cycle-LATENCY] || y_im !== want_im[cycle-LATENCY]) begin
          errors = errors + 1;
          if (errors <= 10)
            $display("point %0d: (%0d, %0d), expected (%0d, %0d)", cycle - LATENCY, y_re, y_im,
                     want_re[cycle-LATENCY], want_im[cycle-LATENCY]);
        end
      end
    end
  end

  function automatic longint random_input(input integer b);
    integer kind;
    begin
      kind = $urandom_range(9);
      // compensator inputs are 10-bit samples with six fraction bits; some blocks at full scale
      if (b % 10 == 3) random_input = ($urandom_range(1) ? 511 : -512) * 64;
      else if (kind == 0) random_input = 0;
      else random_input = ($signed($urandom) >>> 22) * 64;
    end
  endfunction

  integer b, t, s, i;

  initial begin
    for (i = 0; i < 256; i = i + 1) begin
      cos_of[i] = $rtoi($floor(16384.0 * $cos(2.0 * 3.14159265358979 * i / 256.0) + 0.5));
      sin_of[i] = $rtoi($floor(16384.0 * $sin(2.0 * 3.14159265358979 * i / 256.0) + 0.5));
    end
    for (b = 0; b < BLOCKS; b = b + 1) begin
      for (t = 0; t < T; t = t + 1) begin
        in_re[b*T+t] = random_input(b);
        in_im[b*T+t] = random_input(b);
        a_re[t] = in_re[b*T+t];
        a_im[t] = in_im[b*T+t];
      end
      for (s = 0; s < 3; s = s + 1) stage(s);
      for (t = 0; t < T; t = t + 1) begin
        want_re[b*T+t] = a_re[t];
        want_im[b*T+t] = a_im[t];
      end
    end

    // the first cycle after reset carries point 0 of block 0
    repeat (3) @(negedge clk);
    x_re = in_re[0];
    x_im = in_im[0];
    rst_n = 1'b1;
    for (i = 1; i < BLOCKS * T; i = i + 1) begin
      @(negedge clk);
      x_re = in_re[i];
      x_im = in_im[i];
    end
    @(negedge clk);
    x_re = 0;
    x_im = 0;
    repeat (LATENCY + 2) @(negedge clk);
    $display("%0d points checked, %0d errors", checked, errors);
    if (errors == 0 && checked == BLOCKS * T) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
