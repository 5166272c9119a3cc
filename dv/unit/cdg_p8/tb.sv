`timescale 1ns / 1ps

module tb;

  parameter P = 8;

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
  reg cdc_active_bank = 1'b0;
  reg cdc_swap_ack = 1'b0;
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

  sbr_cdg #(
      .P(P)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .ctl_cd_target(ctl_cd_target),
      .ctl_cd_step_max(ctl_cd_step_max),
      .ctl_cd_step_gap(ctl_cd_step_gap),
      .ctl_scan_start(ctl_scan_start),
      .ctl_scan_stop(ctl_scan_stop),
      .ctl_scan_step(ctl_scan_step),
      .ctl_scan_dwell(ctl_scan_dwell),
      .seq_cd_load(seq_cd_load),
      .seq_scan_go(seq_scan_go),
      .tr_tone_valid(tr_tone_valid),
      .tr_tone_mag(tr_tone_mag),
      .cdc_active_bank(cdc_active_bank),
      .cdc_swap_ack(cdc_swap_ack),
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

  // coefficient and stepping model

  localparam longint CQ = 64964331;
  localparam longint MOD32 = 64'd1 << 32;
  localparam real PI = 3.14159265358979323846;

  int exp_re[256];
  int exp_im[256];
  real float_err_max = 0.0;

  function automatic int round_away(real v);
    return v < 0.0 ? -$rtoi(-v + 0.5) : $rtoi(v + 0.5);
  endfunction

  function automatic longint floor_div(longint a, longint b);
    longint q;
    q = a / b;
    if ((a % b != 0) && ((a < 0) != (b < 0))) q = q - 1;
    return q;
  endfunction

  localparam int EDGE = 88;

  // phase law in bins squared: k'^2 inside the band edge, its tangent outside
  function automatic longint phase_law(int kp);
    int a;
    a = kp < 0 ? -kp : kp;
    return a <= EDGE ? longint'(kp) * kp : 2 * EDGE * longint'(a) - EDGE * EDGE;
  endfunction

  // expected coefficients of setting d
  function automatic void model_bank(int d);
    longint g;
    longint phi;
    int kp;
    int bin;
    longint top10;
    real angle;
    real exact;
    real err;
    real lambda;
    real fs;
    real c;
    g = floor_div(longint'(d) * CQ + 32768, 65536);
    lambda = 1550.0e-9;
    fs = 61.44e9;
    c = 299792458.0;
    for (int i = 0; i < 256; i++) begin
      kp = i - 128;
      bin = kp & 255;
      phi = ((g * phase_law(kp)) % MOD32 + MOD32) % MOD32;
      top10 = phi / (64'd1 << 22);
      angle = (real'(top10) + 0.5) * 2.0 * PI / 1024.0;
      exp_re[bin] = round_away(2047.0 * $cos(angle));
      exp_im[bin] = round_away(2047.0 * $sin(angle));
      // float formula
      exact = PI * lambda * lambda * (real'(d) * 1.0e-3) * (fs / 256.0) * (fs / 256.0) *
          real'(phase_law(kp)) / c;
      err = $sqrt((exp_re[bin] - 2047.0 * $cos(exact)) ** 2 +
                  (exp_im[bin] - 2047.0 * $sin(exact)) ** 2);
      if (err > float_err_max) float_err_max = err;
    end
  endfunction

  // compensator model: two banks, swap at a modelled block boundary

  int bank_re[2][256];
  int bank_im[2][256];
  bit bank_written[2][256];
  bit swap_pending = 1'b0;
  int ack_delay = 0;
  int unsigned rng_state = 32'h2468_ace1;
  longint cycle = 0;
  longint last_ack_cycle = -1000000;
  longint last_write_cycle = -1;
  int writes_this_fill = 0;
  int expected_addr = 128;
  int errors = 0;
  int swaps = 0;

  // stepping and scan model
  int scan_best_exp;
  longint scan_metric;
  longint best_metric;
  int cand;
  int exp_current = 0;
  int exp_target = 0;
  int exp_step_values[$];
  bit check_steps = 1'b0;
  bit scan_mode = 1'b0;
  int fill_target = 0;
  int gap_violations = 0;

  // tone source for the scan
  int true_cd = 1700;
  bit tone_on = 1'b0;

  function automatic int unsigned rnd();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int tone_of(int d);
    int distance;
    distance = d > true_cd ? d - true_cd : true_cd - d;
    return distance >= 1000 ? 0 : (1000 - distance) * 60;
  endfunction

  always @(posedge clk) begin
    int idle;
    cycle++;
    if (!rst_n) begin
      swap_pending = 1'b0;
      cdc_swap_ack <= 1'b0;
      cdc_active_bank <= 1'b0;
      writes_this_fill = 0;
      expected_addr = 128;
      for (int b = 0; b < 2; b++) for (int k = 0; k < 256; k++) bank_written[b][k] = 1'b0;
    end else begin
      idle = cdc_active_bank ? 0 : 1;
      cdc_swap_ack <= 1'b0;

      // writes go to the idle bank, in bin order 128..255, 0..127
      if (cdg_wr_en) begin
        if (swap_pending) begin
          $display("cycle %0d: write to bin %0d while a swap is outstanding", cycle, cdg_wr_addr);
          errors++;
        end
        if (cdg_wr_addr != expected_addr[7:0]) begin
          $display("cycle %0d: write to bin %0d, expected bin %0d", cycle, cdg_wr_addr,
                   expected_addr);
          errors++;
        end
        if (writes_this_fill != 0 && last_write_cycle != cycle - 1) begin
          $display("cycle %0d: writes of one fill are not consecutive", cycle);
          errors++;
        end
        expected_addr = (expected_addr + 1) % 256;
        // the step was planned six cycles before its first write
        if (writes_this_fill == 0) fill_target = exp_target;
        writes_this_fill++;
        last_write_cycle = cycle;
        bank_re[idle][cdg_wr_addr] = int'($signed(cdg_wr_re));
        bank_im[idle][cdg_wr_addr] = int'($signed(cdg_wr_im));
        bank_written[idle][cdg_wr_addr] = 1'b1;
      end

      if (cdg_swap_req) begin
        if (swap_pending) begin
          $display("cycle %0d: second swap request before the acknowledge", cycle);
          errors++;
        end
        if (writes_this_fill != 256) begin
          $display("cycle %0d: swap request after %0d writes", cycle, writes_this_fill);
          errors++;
        end
        if (cycle - last_ack_cycle < ctl_cd_step_gap) begin
          $display("cycle %0d: swap request %0d cycles after the last acknowledge, gap %0d", cycle,
                   cycle - last_ack_cycle, ctl_cd_step_gap);
          gap_violations++;
          errors++;
        end
        swap_pending = 1'b1;
        ack_delay = 1 + int'(rnd() % 40);
      end else if (swap_pending) begin
        ack_delay--;
        if (ack_delay == 0) begin
          // swap takes effect, the old bank becomes idle
          swap_pending = 1'b0;
          cdc_swap_ack <= 1'b1;
          cdc_active_bank <= ~cdc_active_bank;
          last_ack_cycle   = cycle + 1;
          writes_this_fill = 0;
          swaps++;
          check_new_bank(idle);
          for (int k = 0; k < 256; k++) bank_written[cdc_active_bank][k] = 1'b0;
        end
      end
    end
  end

  // the bank about to become active must hold the next step's coefficients
  task automatic check_new_bank(int b);
    int value;
    int bad;
    if (scan_mode) begin
      value = exp_step_values.size() != 0 ? exp_step_values.pop_front() : scan_best_exp;
    end else if (check_steps) begin
      if (exp_step_values.size() == 0) begin
        $display("cycle %0d: unexpected swap", cycle);
        errors++;
        return;
      end
      value = exp_step_values.pop_front();
    end else begin
      value = next_step(exp_current, fill_target, int'($signed(ctl_cd_step_max)));
    end
    model_bank(value);
    bad = 0;
    for (int k = 0; k < 256; k++) begin
      if (!bank_written[b][k] || bank_re[b][k] != exp_re[k] || bank_im[b][k] != exp_im[k]) begin
        if (bad < 4)
          $display(
              "setting %0d bin %0d: expected (%0d, %0d) seen (%0d, %0d) written %0b",
              value,
              k,
              exp_re[k],
              exp_im[k],
              bank_re[b][k],
              bank_im[b][k],
              bank_written[b][k]
          );
        bad++;
      end
    end
    if (bad != 0) errors++;
    exp_current = value;
  endtask

  function automatic int next_step(int current, int target, int step_max);
    int diff;
    diff = target - current;
    if (step_max <= 0) return target;
    if (diff > step_max) return current + step_max;
    if (diff < -step_max) return current - step_max;
    return target;
  endfunction

  // tone pulses every third cycle, magnitude from the setting in use plus noise
  int tone_phase = 0;

  always @(posedge clk) begin
    tone_phase = (tone_phase + 1) % 3;
    tr_tone_valid <= tone_on && tone_phase == 0;
    tr_tone_mag   <= 16'(tone_of(int'($signed(cdg_sts_cd_current))) + int'(rnd() % 256));
  end

  // test sequence

  task automatic cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic do_reset();
    @(posedge clk);
    #0.5 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #0.5 rst_n = 1'b1;
    exp_current = 0;
    exp_target  = 0;
    exp_step_values.delete();
  endtask

  task automatic pulse_load(int target);
    @(posedge clk);
    #0.2 ctl_cd_target = target[15:0];
    seq_cd_load = 1'b1;
    @(posedge clk);
    #0.2 seq_cd_load = 1'b0;
  endtask

  task automatic wait_idle(int limit);
    int waited;
    waited = 0;
    cycles(2);
    while (cdg_sts_busy) begin
      @(posedge clk);
      waited++;
      if (waited > limit) $fatal(1, "generator stays busy");
    end
  endtask

  task automatic expect_true(bit cond, string what);
    if (!cond) begin
      $display("FAILED: %s", what);
      $fatal(1, "check failed");
    end
  endtask

  // one load, every step checked against the stepping rule
  task automatic load_and_check(int target, int step_max, int gap);
    int value;
    int swaps_before;
    int expected_swaps;
    ctl_cd_step_max = step_max[15:0];
    ctl_cd_step_gap = gap[15:0];
    exp_target = target;
    exp_step_values.delete();
    value = exp_current;
    do begin
      value = next_step(value, target, step_max);
      exp_step_values.push_back(value);
    end while (value != target);
    expected_swaps = exp_step_values.size();
    check_steps = 1'b1;
    swaps_before = swaps;
    pulse_load(target);
    expect_true(cdg_sts_busy, "busy after load");
    wait_idle(400000);
    check_steps = 1'b0;
    $display("load %0d (step %0d, gap %0d): %0d swaps, current %0d", target, step_max, gap,
             swaps - swaps_before, $signed(cdg_sts_cd_current));
    expect_true(swaps - swaps_before == expected_swaps, "one swap per step");
    expect_true(exp_step_values.size() == 0, "all steps made");
    expect_true($signed(cdg_sts_cd_current) == target, "current reaches the target");
    if (errors != 0) $fatal(1, "%0d errors", errors);
  endtask

  task automatic run_scan(int start, int stop, int step, int dwell, int nearest);
    int count;
    int waited;
    int phase_limit;
    ctl_cd_step_gap = 16'd100;
    ctl_scan_start = start[15:0];
    ctl_scan_stop = stop[15:0];
    ctl_scan_step = step[15:0];
    ctl_scan_dwell = dwell[15:0];
    tone_on = 1'b1;
    exp_step_values.delete();
    cand = start;
    do begin
      exp_step_values.push_back(cand);
      cand += step;
    end while (step != 0 && (step > 0 ? cand <= stop : cand >= stop));
    count = exp_step_values.size();
    scan_mode = 1'b1;
    @(posedge clk);
    #0.2 seq_scan_go = 1'b1;
    @(posedge clk);
    #0.2 seq_scan_go = 1'b0;
    expect_true(cdg_sts_scan_busy && cdg_sts_busy && !cdg_sts_scan_done, "scan running");
    // metric of each candidate over its window
    best_metric = -1;
    cand = start;
    // a fill takes 262 cycles, then the gap and the acknowledge delay
    phase_limit = 1024 + int'(ctl_cd_step_gap);
    for (int c = 0; c < count; c++) begin
      @(posedge clk);
      waited = 0;
      while (!cdc_swap_ack) begin
        @(posedge clk);
        waited++;
        if (waited > phase_limit)
          $fatal(1, "scan candidate %0d (%0d): no swap within %0d cycles", c, cand, phase_limit);
      end
      scan_metric = 0;
      for (int w = 0; w < dwell; w++) begin
        @(posedge clk);
        if (tr_tone_valid) scan_metric += tr_tone_mag;
      end
      if (scan_metric > best_metric) begin
        best_metric   = scan_metric;
        scan_best_exp = cand;
      end
      cand += step;
    end
    waited = 0;
    while (cdg_sts_scan_busy) begin
      @(posedge clk);
      waited++;
      if (waited > phase_limit)
        $fatal(1, "scan of %0d candidates still busy %0d cycles after the last window", count,
               phase_limit);
    end
    @(posedge clk);
    $display("scan %0d to %0d by %0d: %0d candidates, best %0d, expected %0d, current %0d", start,
             stop, step, count, $signed(cdg_sts_scan_best), scan_best_exp,
             $signed(cdg_sts_cd_current));
    expect_true($signed(cdg_sts_scan_best) == scan_best_exp, "scan keeps the best candidate");
    expect_true($signed(cdg_sts_cd_current) == scan_best_exp, "scan loads the best candidate");
    expect_true(scan_best_exp == nearest, "scan finds the candidate nearest the tone peak");
    expect_true(cdg_sts_scan_done && !cdg_sts_busy, "scan done");
    expect_true(exp_current == scan_best_exp && exp_step_values.size() == 0,
                "every scan bank checked");
    tone_on   = 1'b0;
    scan_mode = 1'b0;
  endtask

  int settings[$];
  int t_gap;

  initial begin
    cycles(2);
    do_reset();

    // first load after reset refills the current setting
    load_and_check(0, 0, 0);

    // direct loads of single settings
    settings = '{1000, -1000, 5000, -5000, 1, -1, 777, -3333, 4999, 32767, -32768, 0, 12345};
    foreach (settings[i]) load_and_check(settings[i], 0, 0);
    $display("largest distance to the float formula: %f", float_err_max);
    expect_true(float_err_max <= 7.5, "coefficients within 7.5 of the float formula");

    // stepped changes with a gap longer than a fill
    load_and_check(2000, 300, 1500);
    load_and_check(-2150, 1000, 600);
    load_and_check(-2150, 1000, 600);
    load_and_check(3001, -5, 0);

    // random loads
    for (int r = 0; r < 12; r++) begin
      load_and_check(int'(rnd() % 12001) - 6000, int'(rnd() % 4000), int'(rnd() % 800));
    end

    // a second load during stepping replaces the target
    ctl_cd_step_max = 16'd500;
    ctl_cd_step_gap = 16'd0;
    check_steps = 1'b0;
    exp_target = 2500;
    pulse_load(2500);
    cycles(700);
    exp_target = -400;
    pulse_load(-400);
    wait_idle(100000);
    expect_true($signed(cdg_sts_cd_current) == -400, "retargeted load ends at the new target");
    expect_true(exp_current == -400, "every step of the retargeted load checked");
    $display("retargeted load checked");

    // reset in the middle of a fill, then an access in the first cycle after reset
    exp_target = 4000;
    check_steps = 1'b0;
    ctl_cd_step_max = 16'd0;
    pulse_load(4000);
    cycles(150);
    expect_true(cdg_wr_en, "fill in progress");
    @(posedge clk);
    #0.5 rst_n = 1'b0;
    repeat (2) @(posedge clk);
    #0.2 ctl_cd_target = 16'd2222;
    seq_cd_load = 1'b1;
    #0.3 rst_n = 1'b1;
    exp_current = 0;
    expect_true(cdg_sts_cd_current == 16'd0 && !cdg_sts_busy, "reset state");
    exp_target = 2222;
    @(posedge clk);
    #0.2 seq_cd_load = 1'b0;
    wait_idle(100000);
    expect_true($signed(cdg_sts_cd_current) == 2222 && exp_current == 2222,
                "load in the first cycle after reset");
    $display("reset in mid-fill checked");

    // blind scans, best candidate loaded at the end
    run_scan(-4000, 4000, 500, 300, 1500);
    true_cd = -2100;
    run_scan(3000, -3100, -1000, 90, -2000);
    run_scan(700, 0, 100, 20, 700);

    // reset during a scan clears its state, and a load works afterwards
    ctl_scan_start = -16'sd4000;
    ctl_scan_stop = 16'sd4000;
    ctl_scan_step = 16'sd500;
    ctl_scan_dwell = 16'd300;
    tone_on = 1'b1;
    scan_mode = 1'b1;
    exp_step_values.delete();
    for (int d = -4000; d <= 4000; d += 500) exp_step_values.push_back(d);
    @(posedge clk);
    #0.2 seq_scan_go = 1'b1;
    @(posedge clk);
    #0.2 seq_scan_go = 1'b0;
    cycles(1500);
    expect_true(cdg_sts_scan_busy, "scan running before reset");
    do_reset();
    scan_mode = 1'b0;
    tone_on = 1'b0;
    expect_true(!cdg_sts_scan_busy && !cdg_sts_scan_done && !cdg_sts_busy &&
                    cdg_sts_scan_best == 16'd0 && cdg_sts_cd_current == 16'd0,
                "reset clears the scan");
    load_and_check(-1234, 0, 0);
    $display("reset during a scan checked");

    cycles(10);
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("%0d swaps checked", swaps);
    $display("TEST PASSED");
    $finish;
  end

endmodule
