`timescale 1ns / 1ps

module tb;

  localparam P = 8;
  localparam N = 2 * P;
  localparam DC_GEAR = 3;
  localparam W = N + 3;
  localparam CYCLES = 6400;
  localparam SATURATE_FROM = 1500;
  localparam SATURATE_TO = 6100;
  localparam CLIP_FROM = 1000;
  localparam CLIP_TO = 1800;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #1 clk = ~clk;

  reg [W*8-1:0] taps_in_s2 = 0;
  reg [N*8-1:0] adc_s1 = 0;
  reg valid_s4 = 1'b0;
  reg valid_s7 = 1'b0;
  reg [4:0] skew_frac = 5'd0;
  reg [3:0] dc_shift = 4'd0;
  reg dc_settled = 1'b0;
  reg ovr_clear = 1'b0;
  wire [N*13-1:0] y_s5;
  wire [15:0] ovr_count;

  sbr_fe_interp_dc dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .taps_in_s2(taps_in_s2),
      .adc_s1    (adc_s1),
      .valid_s4  (valid_s4),
      .valid_s7  (valid_s7),
      .skew_frac (skew_frac),
      .dc_shift  (dc_shift),
      .dc_settled(dc_settled),
      .ovr_clear (ovr_clear),
      .y_s5      (y_s5),
      .ovr_count (ovr_count)
  );

  // cubic lagrange taps of the front-end document, h0 to h3 for f = 0 to 31
  integer tap_table[0:127];
  initial begin
    tap_table = '{0, 0, 1024, 0, -5, 32, 1007, -10, -11, 66, 988, -19, -16, 100, 968, -28,
                  -21, 135, 945, -35, -26, 171, 920, -41, -31, 207, 895, -47, -36, 243, 869, -52,
                  -40, 280, 840, -56, -44, 317, 810, -59, -48, 354, 780, -62, -52, 392, 748, -64,
                  -55, 429, 715, -65, -58, 466, 682, -66, -60, 503, 647, -66, -62, 540, 611, -65,
                  -64, 576, 576, -64, -65, 612, 539, -62, -66, 647, 503, -60, -66, 681, 467, -58,
                  -65, 715, 429, -55, -64, 748, 392, -52, -62, 780, 354, -48, -59, 810, 317, -44,
                  -56, 840, 280, -40, -52, 868, 244, -36, -47, 895, 207, -31, -41, 921, 170, -26,
                  -35, 945, 135, -21, -28, 967, 101, -16, -19, 988, 66, -11, -10, 1007, 32, -5};
  end

  // the window of the integer delay, oldest sample first, and the interpolant of each cycle;
  // the tap set is registered one cycle ahead of the window it multiplies, as in the lane
  integer window_of[0:CYCLES][0:W-1];
  integer f_of[0:CYCLES];
  integer hits_of[0:CYCLES];
  integer xv[0:CYCLES+2][0:N-1];

  function automatic longint wrap32(input longint v);
    longint m;
    begin
      m = v & 64'hffffffff;
      wrap32 = m >= 64'h80000000 ? m - 64'h100000000 : m;
    end
  endfunction

  // interpolant of the window driven in cycle k, seen on the mean-removal input in cycle k + 2
  task automatic interpolate(input integer k);
    integer j, f, acc;
    begin
      f = k >= 1 ? f_of[k-1] : 0;
      for (j = 0; j < N; j = j + 1) begin
        acc = tap_table[4*f] * window_of[k][j] + tap_table[4*f+1] * window_of[k][j+1] +
            tap_table[4*f+2] * window_of[k][j+2] + tap_table[4*f+3] * window_of[k][j+3];
        xv[k+2][j] = (acc + 32) >>> 6;
      end
    end
  endtask

  integer errors = 0;
  integer checked = 0;
  integer saturated_cycles = 0;
  integer clipped = 0;
  integer k, j, code, level, offset, run, pick;
  longint m_now, e_now, m_next, e_next, block_sum;
  integer mr_now, mr_next, y, count_model;
  integer mr_of[0:CYCLES];

  task automatic fail(input [511:0] what);
    begin
      errors = errors + 1;
      if (errors <= 10) $display("cycle %0d: %0s", k, what);
    end
  endtask

  initial begin
    m_now = 0;
    e_now = 0;
    mr_now = 0;
    count_model = 0;
    run = 0;
    offset = 0;
    level = 32;
    for (j = 0; j < N; j = j + 1) begin
      xv[0][j] = 0;
      xv[1][j] = 0;
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    for (k = 0; k < CYCLES; k = k + 1) begin
      @(negedge clk);

      // outputs during cycle k
      mr_of[k] = mr_now;
      if (k >= 3) begin
        for (j = 0; j < N; j = j + 1) begin
          y = xv[k-1][j] - mr_of[k-1];
          if (y > 4095 || y < -4096) clipped = clipped + 1;
          y = y > 4095 ? 4095 : (y < -4096 ? -4096 : y);
          if ($signed(y_s5[13*j+:13]) !== y) begin
            fail("sample differs");
            if (errors <= 10) $display("interpolant of cycle %0d sample %0d: %0d, expected %0d",
                                       k - 3, j, $signed(y_s5[13*j+:13]), y);
          end
        end
        checked = checked + 1;
      end
      if (ovr_count !== count_model) begin
        fail("overrange count differs");
        if (errors <= 10) $display("count %0d, expected %0d", ovr_count, count_model);
      end
      if (count_model == 65535) saturated_cycles = saturated_cycles + 1;

      // settings change every few dozen cycles: fraction, dc time constant (0 for a while)
      if (run == 0) begin
        run = 20 + $urandom_range(60);
        skew_frac = $urandom_range(31);
        pick = $urandom_range(9);
        dc_shift = pick == 0 ? 0 : (pick < 4 ? $urandom_range(3) + 1 : $urandom_range(15));
        dc_settled = $urandom_range(1);
        offset = $urandom_range(200) - 100;
        level = $urandom_range(4) == 0 ? 120 : 8 + $urandom_range(40);
      end
      run = run - 1;
      if (k < 200) begin
        skew_frac  = 0;
        dc_shift   = 0;
        dc_settled = 1'b0;
      end
      if (k >= CLIP_FROM && k < CLIP_TO) begin
        skew_frac  = 16;
        dc_shift   = 2;
        dc_settled = 1'b0;
      end
      valid_s4  = k >= 4;
      valid_s7  = k >= 7;
      ovr_clear = (k % 700 == 350 && k < SATURATE_FROM) || k == SATURATE_TO + 100;

      // a fresh window around a dc offset, with single codes at the extremes
      for (j = 0; j < W; j = j + 1) begin
        if ($urandom_range(99) < 3) code = $urandom_range(1) ? 127 : -128;
        else begin
          code = offset + ($urandom_range(2 * level) - level) + ($urandom_range(2 * level) - level);
          code = code > 127 ? 127 : (code < -128 ? -128 : code);
        end
        // the mean settles at one extreme, and short swings to the other pass the output range;
        // the first two give differences of exactly 4096 and 4095 from a mean of -2048, or -4097
        // and -4096 from a mean of 2032, at every fourth sample
        if (k >= CLIP_FROM && k < CLIP_TO) begin
          code = (k / 100) % 2 ? -128 : 127;
          if ((k % 100) >= 80 && (j % 4 == 1 || j % 4 == 2)) code = -1 - code;
          if ((k % 100) == 80 || (k % 100) == 81) begin
            if (j % 4 == 0) code = 2;
            else if (j % 4 == 3) code = (k % 100) == 80 ? 2 : ((k / 100) % 2 ? 3 : 1);
            else if ((k / 100) % 2) code = 114;
            else code = j % 4 == 1 ? -115 : -114;
          end
        end
        taps_in_s2[8*j+:8] = code;
        window_of[k][j] = code;
      end

      // raw capture for the overrange count, at the extremes in bursts and in the saturation phase
      hits_of[k] = 0;
      for (j = 0; j < N; j = j + 1) begin
        if (k >= SATURATE_FROM && k < SATURATE_TO) code = $urandom_range(1) ? 127 : -128;
        else if ($urandom_range(99) < 3) code = $urandom_range(1) ? 127 : -128;
        else code = $urandom_range(255) - 128;
        adc_s1[8*j+:8] = code;
        if (code == 127 || code == -128) hits_of[k] = hits_of[k] + 1;
      end
      f_of[k] = skew_frac;
      interpolate(k);

      // dc loop at the end of cycle k, on the block sum of the interpolant of cycle k - 3
      if (k >= 3) begin
        block_sum = 0;
        for (j = 0; j < N; j = j + 1) block_sum = block_sum + xv[k-3][j];
      end
      e_next  = (dc_shift == 0 || !valid_s7) ? 0 : wrap32(block_sum * 4096 - m_now);
      m_next  = dc_shift == 0 ? 0 :
          wrap32(m_now + (e_now >>> (dc_shift + (dc_settled ? DC_GEAR : 0))));
      mr_next = (m_now + 32768) >>> 16;
      e_now   = e_next;
      m_now   = m_next;
      mr_now  = mr_next;

      // overrange count at the end of cycle k adds the capture of cycle k - 3
      if (ovr_clear) count_model = 0;
      else if (valid_s4) begin
        count_model = count_model + hits_of[k-3];
        if (count_model > 65535) count_model = 65535;
      end
    end

    $display("%0d blocks checked, %0d samples clipped, %0d cycles at a saturated count, %0d errors",
             checked, clipped, saturated_cycles, errors);
    if (errors == 0 && checked == CYCLES - 3 && saturated_cycles > 100 && clipped > 100)
      $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
