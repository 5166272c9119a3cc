`timescale 1ns / 1ps

module tb;

  localparam P = 8;
  localparam NI = 2 * P + 2;
  localparam STEPS = 240;
  localparam BLOCK_CYCLES = 8;
  localparam LIMIT = 4194304;
  localparam LOCK_ON = 98304;
  localparam LOCK_OFF = 196608;
  localparam SUM_START = 262144;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #1 clk = ~clk;

  reg enable = 1'b0;
  reg [3:0] kp = 4'd3;
  reg [3:0] ki = 4'd9;
  reg err_valid = 1'b0;
  reg signed [15:0] err = 16'sd0;
  reg err_half = 1'b0;
  wire signed [23:0] integ;
  wire lock;
  wire nco_valid;
  wire [1:0] nco_count;
  wire [2*NI-1:0] nco_offset;
  wire [10*NI-1:0] nco_mu;

  sbr_tr_loop dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .enable    (enable),
      .kp        (kp),
      .ki        (ki),
      .err_valid (err_valid),
      .err       (err),
      .err_half  (err_half),
      .integ     (integ),
      .lock      (lock),
      .nco_valid (nco_valid),
      .nco_count (nco_count),
      .nco_offset(nco_offset),
      .nco_mu    (nco_mu)
  );

  // loop filter model: unwrapped error, integrator, output, lock bit and error sum
  integer x_model = 0;
  integer i_model = 0;
  integer u_model = 0;
  integer a_model = SUM_START;
  reg lock_model = 1'b0;

  function automatic integer sat(input integer v, input integer lo, input integer hi);
    sat = v < lo ? lo : (v > hi ? hi : v);
  endfunction

  task automatic model_step(input integer e, input half);
    integer d, m, g, kp_s, ki_s, inc, prp;
    reg lock_before;
    begin
      lock_before = lock_model;
      kp_s = lock_before ? kp : (kp > 1 ? kp - 1 : 0);
      ki_s = lock_before ? ki : (ki > 2 ? ki - 2 : 0);
      if (lock_before) x_model = e;
      else begin
        d = (e - x_model) & 16'hffff;
        if (d >= 32768) d = d - 65536;
        x_model = sat(x_model + d, -32768, 32768);
      end
      m = e >= 0 ? e : -1 - e;
      a_model = a_model - a_model / 16 + m;
      if (a_model < LOCK_ON) lock_model = 1'b1;
      else if (a_model >= LOCK_OFF) lock_model = 1'b0;
      g = half ? x_model * 128 : x_model * 256;
      inc = g >>> ki_s;
      prp = g >>> kp_s;
      u_model = sat(i_model + inc + prp, -LIMIT, LIMIT - 1);
      i_model = sat(i_model + inc, -LIMIT, LIMIT - 1);
    end
  endtask

  integer errors = 0;
  integer step;
  integer e;
  integer locks = 0;
  integer unlocks = 0;
  reg lock_seen = 1'b0;

  task automatic check(input [255:0] what, input integer got, input integer want);
    begin
      if (got != want) begin
        errors = errors + 1;
        if (errors <= 10) $display("step %0d: %0s is %0d, expected %0d", step, what, got, want);
      end
    end
  endtask

  // nco: nominal blocks at zero spacing, and no block of the opposite kind while u keeps its sign
  integer sign_age = 0;
  integer last_sign = 0;
  integer short_blocks = 0;
  integer long_blocks = 0;
  integer nominal_window = 0;

  always @(posedge clk) begin
    #0.5;
    if (rst_n && nco_valid) begin
      if (nominal_window) begin
        if (nco_count !== 2'd1 || nco_offset !== {(2 * NI) {1'b0}} || nco_mu !== {(10 * NI) {1'b0}}) begin
          errors = errors + 1;
          if (errors <= 10) $display("nco not at the nominal spacing with the loop disabled");
        end
      end
      if (nco_count == 2'd0) short_blocks = short_blocks + 1;
      if (nco_count == 2'd2) long_blocks = long_blocks + 1;
      if (sign_age > 40 && ((last_sign > 0 && nco_count == 2'd2) || (last_sign < 0 && nco_count == 2'd0))) begin
        errors = errors + 1;
        if (errors <= 10) $display("block of %0d symbols while u has sign %0d", P - 1 + nco_count, last_sign);
      end
    end
    if ((u_model > 0 ? 1 : (u_model < 0 ? -1 : 0)) == last_sign) sign_age = sign_age + 1;
    else begin
      last_sign = u_model > 0 ? 1 : (u_model < 0 ? -1 : 0);
      sign_age  = 0;
    end
  end

  initial begin
    repeat (3) @(posedge clk);
    #0.3 rst_n = 1'b1;
    nominal_window = 1;
    repeat (40) @(posedge clk);
    nominal_window = 0;

    @(negedge clk);
    enable = 1'b1;
    for (step = 0; step < STEPS; step = step + 1) begin
      // errors of one sign pull the loop in, a burst over the whole turn drops lock, errors of
      // the other sign after a clear, with a larger integral gain, relock it and turn the spacing round
      if (step < 80) e = 4500 + $urandom_range(1000);
      else if (step < 120) e = $urandom_range(65535) - 32768;
      else if (step < 200) e = -(4500 + $urandom_range(1000));
      else e = $urandom_range(65535) - 32768;
      ki = (step >= 120 && step < 200) ? 4'd5 : 4'd9;
      if (step == 120) begin
        @(negedge clk);
        enable = 1'b0;
        x_model = 0;
        i_model = 0;
        u_model = 0;
        a_model = SUM_START;
        lock_model = 1'b0;
        @(negedge clk);
        enable = 1'b1;
      end
      @(negedge clk);
      err_valid = 1'b1;
      err = e;
      err_half = step >= 200 ? step[0] : 1'b0;
      model_step(e, err_half);
      @(negedge clk);
      err_valid = 1'b0;
      repeat (BLOCK_CYCLES - 2) @(negedge clk);
      check("integ", integ, i_model);
      check("lock", lock, lock_model);
      if (lock_model && !lock_seen) locks = locks + 1;
      if (!lock_model && lock_seen) unlocks = unlocks + 1;
      lock_seen = lock_model;
    end

    // disable clears the loop in the next cycle
    enable = 1'b0;
    x_model = 0;
    i_model = 0;
    u_model = 0;
    a_model = SUM_START;
    lock_model = 1'b0;
    repeat (3) @(negedge clk);
    check("integ after disable", integ, 0);
    check("lock after disable", lock, 0);

    $display("%0d steps, %0d lock rises, %0d falls, %0d short and %0d long nco blocks, %0d errors",
             STEPS, locks, unlocks, short_blocks, long_blocks, errors);
    if (errors == 0 && locks >= 2 && unlocks >= 1 && short_blocks > 0 && long_blocks > 0)
      $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
