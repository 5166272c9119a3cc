`timescale 1ns / 1ps

module tb;

  parameter int P = 8;
  localparam int W = P + 1;
  localparam int SW = 10;
  localparam int NS = 2 * P;
  localparam int LOCK_CYCLES = 16384 / P;

  import "DPI-C" function void tr_dpi_new(input int p, input int campus);
  import "DPI-C" function void tr_dpi_reset();
  import "DPI-C" function void tr_dpi_present();
  import "DPI-C" function int tr_dpi_valid();
  import "DPI-C" function int tr_dpi_index();
  import "DPI-C" function int tr_dpi_sample(input int lane, input int k);
  import "DPI-C" function int tr_dpi_tone_valid();
  import "DPI-C" function int tr_dpi_tone_mag();
  import "DPI-C" function int tr_dpi_lock();
  import "DPI-C" function int tr_dpi_freq();
  import "DPI-C" function longint tr_dpi_phase();
  import "DPI-C" function void tr_dpi_input(input int lane, input int k, input int value);
  import "DPI-C" function void tr_dpi_clock(input int valid, input int enable, input int kp, input int ki,
                                            input int cd_target);
  import "DPI-C" function void tr_source_init(input real ppm, input real start, input int seed, input real amp,
                                              input real noise);
  import "DPI-C" function void tr_source_init_snr(input real ppm, input real start, input int seed, input real esn0_db);
  import "DPI-C" function int tr_source_sample(input longint n, input int comp);

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic tr_in_valid = 1'b0;
  logic [NS*SW-1:0] tr_in_lane[4];
  logic [3:0] ctl_tr_kp = 4'd3;
  logic [3:0] ctl_tr_ki = 4'd9;
  logic seq_tr_en = 1'b1;
  logic seq_request = 1'b1;

  wire tr_valid;
  wire [31:0] tr_index;
  wire [2*W*SW-1:0] tr_lane[4];
  wire tr_tone_valid;
  wire [15:0] tr_tone_mag;
  wire tr_sts_lock;
  wire [23:0] tr_sts_freq;

  always #1 clk = ~clk;

  sbr_tr #(
      .P(P)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .tr_in_valid  (tr_in_valid),
      .tr_in_xi     (tr_in_lane[0]),
      .tr_in_xq     (tr_in_lane[1]),
      .tr_in_yi     (tr_in_lane[2]),
      .tr_in_yq     (tr_in_lane[3]),
      .ctl_tr_kp    (ctl_tr_kp),
      .ctl_tr_ki    (ctl_tr_ki),
      .seq_tr_en    (seq_tr_en),
      .ctl_cd_target(16'd0),
      .tr_valid     (tr_valid),
      .tr_index     (tr_index),
      .tr_xi        (tr_lane[0]),
      .tr_xq        (tr_lane[1]),
      .tr_yi        (tr_lane[2]),
      .tr_yq        (tr_lane[3]),
      .tr_tone_valid(tr_tone_valid),
      .tr_tone_mag  (tr_tone_mag),
      .tr_sts_lock  (tr_sts_lock),
      .tr_sts_freq  (tr_sts_freq)
  );

  // test state
  longint source_n = 0;
  int cycle = 0;
  int beats = 0;
  int tones = 0;
  int lock_cycle = -1;
  int lock_drops = 0;
  int lock_freq = 0;
  int block_hist[3];
  int locked_hist[3];
  int gap_percent = 0;

  // symbols per block as seen inside the design
  always @(posedge clk) begin
    if (rst_n && dut.interp_valid) block_hist[dut.interp_count] <= block_hist[dut.interp_count] + 1;
    if (rst_n && dut.interp_valid && tr_sts_lock) locked_hist[dut.interp_count] <= locked_hist[dut.interp_count] + 1;
  end

  task automatic fail(input string what, input longint expected, input longint seen);
    $display("MISMATCH cycle %0d: %s expected %0d seen %0d", cycle, what, expected, seen);
    $fatal(1, "tr test failed");
  endtask

  task automatic check_outputs();
    tr_dpi_present();
    if (int'(tr_valid) != tr_dpi_valid()) fail("tr_valid", tr_dpi_valid(), tr_valid);
    if (tr_valid) begin
      if (tr_index != 32'(tr_dpi_index())) fail("tr_index", tr_dpi_index(), tr_index);
      for (int l = 0; l < 4; l++) begin
        for (int k = 0; k < 2 * W; k++) begin
          int seen;
          seen = int'($signed(tr_lane[l][SW*k+:SW]));
          if (seen != tr_dpi_sample(l, k)) begin
            $display("beat index %0d lane %0d sample %0d", tr_index, l, k);
            fail("beat sample", tr_dpi_sample(l, k), seen);
          end
        end
      end
      beats++;
    end
    if (int'(tr_tone_valid) != tr_dpi_tone_valid()) fail("tr_tone_valid", tr_dpi_tone_valid(), tr_tone_valid);
    if (tr_tone_valid && int'(tr_tone_mag) != tr_dpi_tone_mag()) fail("tr_tone_mag", tr_dpi_tone_mag(), tr_tone_mag);
    if (tr_tone_valid) tones++;
    if (int'(tr_sts_lock) != tr_dpi_lock()) fail("tr_sts_lock", tr_dpi_lock(), tr_sts_lock);
    if (int'($signed(tr_sts_freq)) != tr_dpi_freq()) fail("tr_sts_freq", tr_dpi_freq(), $signed(tr_sts_freq));
    if (tr_sts_lock && lock_cycle < 0) begin
      lock_cycle = cycle;
      lock_freq  = int'($signed(tr_sts_freq));
    end
    if (!tr_sts_lock && lock_cycle >= 0) lock_drops++;
  endtask

  // one cycle: compare, drive the next block, step the model
  task automatic tick();
    int valid;
    @(negedge clk);
    check_outputs();
    seq_tr_en = seq_request;
    valid = ($urandom_range(99) < gap_percent) ? 0 : 1;
    tr_in_valid = valid[0];
    for (int k = 0; k < NS; k++) begin
      for (int l = 0; l < 4; l++) begin
        int v;
        v = tr_source_sample(source_n + k, l);
        tr_in_lane[l][SW*k+:SW] = v[SW-1:0];
        tr_dpi_input(l, k, v);
      end
    end
    source_n += NS;
    tr_dpi_clock(valid, int'(seq_tr_en), int'(ctl_tr_kp), int'(ctl_tr_ki), 0);
    cycle++;
  endtask

  // reset while the source keeps running
  task automatic apply_reset(input int hold);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (hold) begin
      @(negedge clk);
      tr_in_valid = 1'b1;
      for (int l = 0; l < 4; l++) tr_in_lane[l] = {NS * SW{1'b1}};
      source_n += NS;
    end
    rst_n = 1'b1;
    tr_dpi_reset();
    cycle = 0;
    lock_cycle = -1;
    lock_drops = 0;
    for (int i = 0; i < 3; i++) block_hist[i] = 0;
    for (int i = 0; i < 3; i++) locked_hist[i] = 0;
    // the first cycle after reset is driven at this same edge
    check_outputs();
    tr_in_valid = 1'b1;
    for (int k = 0; k < NS; k++) begin
      for (int l = 0; l < 4; l++) begin
        int v;
        v = tr_source_sample(source_n + k, l);
        tr_in_lane[l][SW*k+:SW] = v[SW-1:0];
        tr_dpi_input(l, k, v);
      end
    end
    source_n += NS;
    tr_dpi_clock(1, int'(seq_tr_en), int'(ctl_tr_kp), int'(ctl_tr_ki), 0);
    cycle++;
  endtask

  task automatic expect_lock(input string name, input real ppm);
    real freq_ppm;
    freq_ppm = -real'($signed(tr_sts_freq)) * 1.0e6 / 4294967296.0;
    $display("%s: lock at cycle %0d (%0d symbols), drops %0d, freq %.1f ppm, blocks %0d/%0d/%0d, beats %0d",
             name, lock_cycle, lock_cycle * P, lock_drops, freq_ppm, block_hist[0], block_hist[1], block_hist[2],
             beats);
    if (lock_cycle < 0 || lock_cycle > LOCK_CYCLES) $fatal(1, "%s: no lock within 2^14 symbols", name);
    if (lock_drops != 0 || !tr_sts_lock) $fatal(1, "%s: lock dropped", name);
    if (freq_ppm < ppm - 25.0 || freq_ppm > ppm + 25.0) $fatal(1, "%s: frequency word off", name);
    if (ppm > 100.0 && block_hist[2] == 0) $fatal(1, "%s: no P + 1 block", name);
    if (ppm < -100.0 && block_hist[0] == 0) $fatal(1, "%s: no P - 1 block", name);
    if (ppm > 100.0 && locked_hist[0] != 0) $fatal(1, "%s: P - 1 block in lock at a positive offset", name);
    if (ppm < -100.0 && locked_hist[2] != 0) $fatal(1, "%s: P + 1 block in lock at a negative offset", name);
  endtask

  // low snr: the offset read at the first lock must already be close
  task automatic expect_low_snr_lock(input string name, input real ppm);
    real at_lock;
    at_lock = -real'(lock_freq) * 1.0e6 / 4294967296.0;
    $display("%s: offset at lock %.1f ppm", name, at_lock);
    if (ppm != 0.0 && (at_lock < ppm - 40.0 || at_lock > ppm + 40.0)) $fatal(1, "%s: lock during pull-in", name);
    expect_lock(name, ppm);
  endtask

  int run_cycles;

  // rms of the on-time instant about its mean over the second half of a long locked run
  task automatic measure_jitter(input real ppm, input int seed);
    localparam real START = 0.3;
    int total;
    longint first_sample;
    real cos_sum;
    real sin_sum;
    real offsets[$];
    real mean;
    real power;
    total = 65536 / P;
    tr_source_init_snr(ppm, START, seed, 7.3);
    source_n = 0;
    apply_reset(2);
    first_sample = source_n - NS;
    cos_sum = 0.0;
    sin_sum = 0.0;
    repeat (total) begin
      tick();
      if (cycle > total / 2) begin
        real position;
        real instant;
        position = real'(NS) * real'(cycle) + real'(tr_dpi_phase()) / 16777216.0;
        instant = START + (real'(first_sample) + position) * 0.5 * (1.0 + ppm * 1.0e-6);
        instant = instant - $floor(instant);
        offsets.push_back(instant);
        cos_sum += $cos(2.0 * 3.141592653589793 * instant);
        sin_sum += $sin(2.0 * 3.141592653589793 * instant);
      end
    end
    mean = $atan2(sin_sum, cos_sum) / (2.0 * 3.141592653589793);
    power = 0.0;
    foreach (offsets[i]) begin
      real d;
      d = offsets[i] - mean;
      d = d - $floor(d + 0.5);
      power += d * d;
    end
    $display("jitter at 7.3 dB, %.0f ppm: %.4f symbol rms over %0d symbols, lock drops %0d", ppm,
             $sqrt(power / real'(offsets.size())), offsets.size() * P, lock_drops);
    if (lock_cycle < 0 || lock_drops != 0) $fatal(1, "jitter run: lock missing or dropped");
  endtask

  initial begin
    for (int l = 0; l < 4; l++) tr_in_lane[l] = '0;
    run_cycles = LOCK_CYCLES + 512;
    tr_dpi_new(P, 0);

    // +200 ppm, default gains
    tr_source_init(200.0, 0.3, 11, 120.0, 8.0);
    apply_reset(3);
    repeat (run_cycles) tick();
    expect_lock("+200 ppm", 200.0);

    // loop held in mid-traffic, then released
    seq_request = 1'b0;
    repeat (100) tick();
    if (tr_sts_lock || tr_sts_freq != 0) $fatal(1, "loop not held");
    seq_request = 1'b1;
    lock_cycle = -1;
    lock_drops = 0;
    begin
      int start;
      start = cycle;
      repeat (run_cycles) tick();
      lock_cycle = lock_cycle - start;
      expect_lock("+200 ppm after hold", 200.0);
    end

    // reset in mid-traffic, -200 ppm
    tr_source_init(-200.0, 0.55, 12, 110.0, 8.0);
    repeat (37) tick();
    apply_reset(4);
    repeat (run_cycles) tick();
    expect_lock("-200 ppm", -200.0);

    // no offset, other gains, input gaps at the end
    tr_source_init(0.0, 0.8, 13, 130.0, 8.0);
    ctl_tr_kp = 4'd2;
    ctl_tr_ki = 4'd8;
    apply_reset(2);
    repeat (run_cycles) tick();
    expect_lock("0 ppm", 0.0);
    gap_percent = 2;
    repeat (200) tick();
    gap_percent = 0;

    // reset in the middle of pull-in, then traffic again
    ctl_tr_kp = 4'd3;
    ctl_tr_ki = 4'd9;
    tr_source_init(150.0, 0.1, 14, 120.0, 8.0);
    apply_reset(1);
    repeat (300) tick();
    apply_reset(5);
    repeat (run_cycles) tick();
    expect_lock("+150 ppm", 150.0);

    // dp-qpsk operating point, 7.3 db es/n0 per polarization, 8-bit adc
    tr_source_init_snr(0.0, 0.3, 21, 7.3);
    apply_reset(2);
    repeat (run_cycles) tick();
    expect_low_snr_lock("7.3 dB 0 ppm", 0.0);

    tr_source_init_snr(200.0, 0.6, 22, 7.3);
    apply_reset(3);
    repeat (run_cycles) tick();
    expect_low_snr_lock("7.3 dB +200 ppm", 200.0);

    tr_source_init_snr(-200.0, 0.2, 23, 7.3);
    apply_reset(2);
    repeat (run_cycles) tick();
    expect_low_snr_lock("7.3 dB -200 ppm", -200.0);

    // noise alone must never show lock
    tr_source_init_snr(0.0, 0.0, 24, -60.0);
    apply_reset(2);
    repeat (2 * LOCK_CYCLES) begin
      tick();
      if (tr_sts_lock) $fatal(1, "lock on noise alone at cycle %0d", cycle);
    end
    $display("noise alone: no lock in %0d symbols", 2 * LOCK_CYCLES * P);

    // steady-state jitter at the operating point
    measure_jitter(200.0, 61);
    measure_jitter(-200.0, 62);
    measure_jitter(0.0, 63);

    // loss of signal while locked, then relock without a reset
    begin
      int lost_cycle;
      int start;
      tr_source_init(100.0, 0.4, 15, 120.0, 8.0);
      apply_reset(2);
      while (!tr_sts_lock && cycle <= LOCK_CYCLES) tick();
      if (!tr_sts_lock) $fatal(1, "relock: no first lock");
      tr_source_init_snr(0.0, 0.0, 25, -60.0);
      lost_cycle = -1;
      repeat (LOCK_CYCLES / 2) begin
        tick();
        if (!tr_sts_lock && lost_cycle < 0) lost_cycle = cycle;
      end
      if (lost_cycle < 0) $fatal(1, "relock: lock kept on noise alone");
      tr_source_init(100.0, 0.4, 16, 120.0, 8.0);
      start = cycle;
      while (!tr_sts_lock && cycle - start <= LOCK_CYCLES) tick();
      $display("relock: lock lost %0d symbols into the noise, regained after %0d symbols", (lost_cycle - start +
               LOCK_CYCLES / 2) * P, (cycle - start) * P);
      if (!tr_sts_lock) $fatal(1, "relock: no lock within 2^14 symbols");
      lock_drops = 0;
      repeat (LOCK_CYCLES / 4) tick();
      if (lock_drops != 0) $fatal(1, "relock: lock dropped");
    end

    // pull-in from every quarter-symbol start at the operating point
    begin
      int slowest;
      int late;
      int dropped;
      int seeds;
      real offsets[3] = '{200.0, -200.0, 0.0};
      slowest = 0;
      late = 0;
      dropped = 0;
      // two noise seeds per case in ci, more with +pullin_seeds=n
      seeds = 2;
      void'($value$plusargs("pullin_seeds=%d", seeds));
      for (int seed = 0; seed < seeds; seed++) begin
        for (int o = 0; o < 3; o++) begin
          for (int quarter = 0; quarter < 4; quarter++) begin
            // restart the sample count, so that the start phase is the one named
            tr_source_init_snr(offsets[o], 0.25 * quarter, 40 + 12 * seed + 4 * o + quarter, 7.3);
            source_n = 0;
            apply_reset(2);
            while (lock_cycle < 0 && cycle <= 2 * LOCK_CYCLES) tick();
            repeat (LOCK_CYCLES / 4) tick();
            $display("pull-in %.0f ppm start %.2f seed %0d: lock at %0d symbols, drops %0d", offsets[o],
                     0.25 * quarter, seed, lock_cycle * P, lock_drops);
            if (lock_cycle < 0 || lock_cycle > LOCK_CYCLES) late++;
            if (lock_drops != 0 || !tr_sts_lock) dropped++;
            if (lock_cycle < 0) slowest = -1;
            else if (slowest >= 0 && lock_cycle > slowest) slowest = lock_cycle;
          end
        end
      end
      $display("pull-in: slowest lock %0d symbols, %0d of %0d over 2^14 symbols, %0d lost lock", slowest * P, late,
               12 * seeds, dropped);
      if (late != 0) $fatal(1, "pull-in: no lock within 2^14 symbols");
      if (dropped != 0) $fatal(1, "pull-in: lock dropped");
    end

    if (tones == 0) $fatal(1, "no tone output");
    $display("beats %0d tones %0d", beats, tones);
    $display("TEST PASSED");
    $finish;
  end

endmodule
