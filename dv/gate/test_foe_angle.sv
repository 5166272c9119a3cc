`timescale 1ns / 1ps

module tb;

  localparam XW = 27;
  localparam ZW = 28;
  localparam DELAY = 17;
  localparam VECTORS = 2000;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #1 clk = ~clk;

  reg in_valid = 1'b0;
  reg [XW-1:0] in_x = 0;
  reg [XW-1:0] in_y = 0;
  wire out_valid;
  wire signed [ZW-1:0] out_z;

  sbr_foe_angle dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_x     (in_x),
      .in_y     (in_y),
      .out_valid(out_valid),
      .out_z    (out_z)
  );

  integer step_angle[0:15];

  // wrap to XW bits as the datapath does
  function automatic longint wrap_x(input longint v);
    longint m;
    begin
      m = v & ((64'd1 << XW) - 1);
      wrap_x = m >= (64'd1 << (XW - 1)) ? m - (64'd1 << XW) : m;
    end
  endfunction

  // vectoring cordic of the frequency estimator document, angle in 2^24 per turn
  function automatic longint angle_of(input longint x0, input longint y0);
    longint x, y, z, xn, yn;
    integer i;
    begin
      if (x0 >= 0) begin
        x = x0;
        y = y0;
        z = 0;
      end else if (y0 >= 0) begin
        x = y0;
        y = wrap_x(-x0);
        z = 4194304;
      end else begin
        x = wrap_x(-y0);
        y = x0;
        z = -4194304;
      end
      for (i = 0; i < 16; i = i + 1) begin
        if (y >= 0) begin
          xn = wrap_x(x + (y >>> i));
          yn = wrap_x(y - (x >>> i));
          z  = z + step_angle[i];
        end else begin
          xn = wrap_x(x - (y >>> i));
          yn = wrap_x(y + (x >>> i));
          z  = z - step_angle[i];
        end
        x = xn;
        y = yn;
      end
      angle_of = z;
    end
  endfunction

  reg [ZW:0] expected[0:DELAY-1];
  integer errors = 0;
  integer checked = 0;
  integer far = 0;
  real worst = 0.0;
  real reference[0:DELAY-1];
  real bound[0:DELAY-1];

  always @(posedge clk) begin
    #0.5;
    if (rst_n) begin
      if (out_valid !== expected[DELAY-1][ZW]) begin
        errors = errors + 1;
        if (errors <= 10) $display("valid is %b, expected %b", out_valid, expected[DELAY-1][ZW]);
      end else if (out_valid) begin
        checked = checked + 1;
        if (out_z !== expected[DELAY-1][ZW-1:0]) begin
          errors = errors + 1;
          if (errors <= 10) $display("angle %0d, expected %0d", out_z, $signed(expected[DELAY-1][ZW-1:0]));
        end
        if (reference[DELAY-1] > -1.0e9) begin
          if ($abs(out_z - reference[DELAY-1]) > worst) worst = $abs(out_z - reference[DELAY-1]);
          if ($abs(out_z - reference[DELAY-1]) > bound[DELAY-1]) far = far + 1;
        end
      end
    end
  end

  task automatic present(input valid, input longint x, input longint y);
    integer d;
    real turn;
    begin
      @(negedge clk);
      in_valid = valid;
      in_x = x;
      in_y = y;
      for (d = DELAY - 1; d > 0; d = d - 1) begin
        expected[d] = expected[d-1];
        reference[d] = reference[d-1];
        bound[d] = bound[d-1];
      end
      expected[0] = {valid, ZW'(angle_of(x, y))};
      // float angle in 2^24 per turn, for inputs in the range of the estimator's sums
      // (magnitude below 2^24 on each axis) and far enough from zero
      if (x * x + y * y > 64'd1 << 30 && x < 16777216 && x > -16777216 && y < 16777216 && y > -16777216) begin
        turn = $atan2(y, x) / (2.0 * 3.14159265358979) * 16777216.0;
        reference[0] = turn;
        // last step angle, and one lsb of truncation per step on each axis
        bound[0] = 81.0 + 32.0 * 16777216.0 / (2.0 * 3.14159265358979 * $sqrt(1.0 * x * x + 1.0 * y * y));
      end else reference[0] = -2.0e9;
    end
  endtask

  function automatic longint random_value(input integer bits);
    random_value = $signed({$urandom, $urandom}) >>> (64 - bits);
  endfunction

  integer n, bits, d;

  initial begin
    step_angle[0] = 2097152;
    step_angle[1] = 1238021;
    step_angle[2] = 654136;
    step_angle[3] = 332050;
    step_angle[4] = 166669;
    step_angle[5] = 83416;
    step_angle[6] = 41718;
    step_angle[7] = 20860;
    step_angle[8] = 10430;
    step_angle[9] = 5215;
    step_angle[10] = 2608;
    step_angle[11] = 1304;
    step_angle[12] = 652;
    step_angle[13] = 326;
    step_angle[14] = 163;
    step_angle[15] = 81;
    for (d = 0; d < DELAY; d = d + 1) begin
      expected[d] = 0;
      reference[d] = -2.0e9;
    end
    repeat (3) @(posedge clk);
    #0.3 rst_n = 1'b1;

    // zero input adds every step angle, then the axes and the corners of the word
    present(1'b1, 0, 0);
    present(1'b1, 20000000, 0);
    present(1'b1, 0, 20000000);
    present(1'b1, -20000000, 0);
    present(1'b1, 0, -20000000);
    present(1'b1, -67108864, -67108864);
    present(1'b1, 67108863, -67108864);
    present(1'b0, 0, 0);

    // vectors of every size up to the estimator's range, with gaps in the valid pattern
    for (n = 0; n < VECTORS; n = n + 1) begin
      bits = 4 + $urandom_range(21);
      present($urandom_range(4) != 0, random_value(bits), random_value(bits));
    end
    repeat (DELAY + 2) present(1'b0, 0, 0);
    $display("%0d angles checked, worst %0.1f from atan2 over large inputs, %0d over the bound, %0d errors",
             checked, worst, far, errors);
    if (errors == 0 && checked > VECTORS / 2 && far == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
