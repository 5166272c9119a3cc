`timescale 1ns / 1ps

module tb;

  parameter int P = 8;
  localparam int W = P + 1;
  localparam int SW = 10;
  localparam int NS = 2 * P;
  localparam int NI = 2 * P + 2;
  localparam int DEPTH = 17;
  localparam int LOCK_CYCLES = 16384 / P;
  localparam int HOLD_CYCLES = 4096 / P;
  localparam int RUN_SYMBOLS = 32768;

  import "DPI-C" function void campus_source_init(input real cd_ps_nm, input real ppm, input int seed,
                                                  input real esn0_db, input int symbols);
  import "DPI-C" function int campus_source_sample(input longint n, input int comp);

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic tr_in_valid = 1'b0;
  logic [NS*SW-1:0] tr_in_lane[4];
  logic [3:0] ctl_tr_kp = 4'd3;
  logic [3:0] ctl_tr_ki = 4'd9;
  logic seq_tr_en = 1'b0;
  logic [15:0] ctl_cd_target = 16'd0;

  wire tr_valid;
  wire [31:0] tr_index;
  wire [2*W*SW-1:0] tr_lane[4];
  wire tr_tone_valid;
  wire [15:0] tr_tone_mag;
  wire tr_sts_lock;
  wire [23:0] tr_sts_freq;

  always #1 clk = ~clk;

  sbr_tr #(
      .P      (P),
      .VARIANT(1)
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
      .ctl_cd_target(ctl_cd_target),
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

  // symbols per block as seen inside the design
  int block_hist[3];
  int locked_hist[3];

  always @(posedge clk) begin
    if (rst_n && dut.interp_valid) block_hist[dut.interp_count] <= block_hist[dut.interp_count] + 1;
    if (rst_n && dut.interp_valid && tr_sts_lock) locked_hist[dut.interp_count] <= locked_hist[dut.interp_count] + 1;
  end

  // test state
  longint source_n = 0;
  int cycle = 0;
  int lock_cycle = -1;
  int lock_drops = 0;
  longint tone_sum = 0;
  int tone_count = 0;
  bit tone_always = 0;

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
  import "DPI-C" function int tr_dpi_lag();
  import "DPI-C" function longint tr_dpi_detector_block();
  import "DPI-C" function longint tr_dpi_detector_r();
  import "DPI-C" function longint tr_dpi_detector_q();
  import "DPI-C" function longint tr_dpi_det_count();
  import "DPI-C" function longint tr_dpi_det_re();
  import "DPI-C" function longint tr_dpi_det_im();
  import "DPI-C" function void tr_dpi_input(input int lane, input int k, input int value);
  import "DPI-C" function void tr_dpi_clock(input int valid, input int enable, input int kp, input int ki,
                                            input int cd_target);

  // detector sums of the design and of the model, paired in block order
  longint seen_r[$];
  longint seen_q[$];
  longint expect_r[$];
  longint expect_q[$];
  longint model_block = -1;
  longint blocks_checked = 0;

  // determinant of every loop block, paired in order
  longint seen_det[$];
  longint expect_det[$];
  longint model_dets = 0;
  longint dets_checked = 0;
  longint beats_checked = 0;
  int lag_seen[16];

  always @(posedge clk) begin
    if (rst_n && dut.u_ted.valid_last) begin
      seen_r.push_back(longint'(dut.u_ted.rtot));
      seen_q.push_back(longint'(dut.u_ted.qtot));
    end
    if (rst_n && dut.u_ted.u_det.valid_s3) begin
      seen_det.push_back(longint'(dut.u_ted.u_det.det_re_s3));
      seen_det.push_back(longint'(dut.u_ted.u_det.det_im_s3));
    end
  end

  task automatic fail(input string what, input longint expected, input longint seen);
    $display("MISMATCH cycle %0d: %s expected %0d seen %0d", cycle, what, expected, seen);
    $fatal(1, "tr campus test failed");
  endtask

  task automatic check_outputs();
    tr_dpi_present();
    if (int'(tr_valid) != tr_dpi_valid()) fail("tr_valid", tr_dpi_valid(), tr_valid);
    if (tr_valid) begin
      if (tr_index != 32'(tr_dpi_index())) fail("tr_index", tr_dpi_index(), tr_index);
      for (int l = 0; l < 4; l++)
        for (int k = 0; k < 2 * W; k++)
          if (int'($signed(tr_lane[l][SW*k+:SW])) != tr_dpi_sample(l, k))
            fail($sformatf("lane %0d sample %0d", l, k), tr_dpi_sample(l, k), $signed(tr_lane[l][SW*k+:SW]));
      beats_checked++;
    end
    if (int'(tr_tone_valid) != tr_dpi_tone_valid()) fail("tr_tone_valid", tr_dpi_tone_valid(), tr_tone_valid);
    if (tr_tone_valid && int'(tr_tone_mag) != tr_dpi_tone_mag()) fail("tr_tone_mag", tr_dpi_tone_mag(), tr_tone_mag);
    if (int'(tr_sts_lock) != tr_dpi_lock()) fail("tr_sts_lock", tr_dpi_lock(), tr_sts_lock);
    if (int'($signed(tr_sts_freq)) != tr_dpi_freq()) fail("tr_sts_freq", tr_dpi_freq(), $signed(tr_sts_freq));
    while (seen_r.size() > 0 && expect_r.size() > 0) begin
      if (seen_r[0] != expect_r[0] || seen_q[0] != expect_q[0])
        $fatal(1, "detector sums: expected %0d %0d seen %0d %0d", expect_r[0], expect_q[0], seen_r[0], seen_q[0]);
      void'(seen_r.pop_front());
      void'(seen_q.pop_front());
      void'(expect_r.pop_front());
      void'(expect_q.pop_front());
      blocks_checked++;
    end
    if (seen_r.size() > 4 || expect_r.size() > 4) $fatal(1, "detector sums out of step");
    while (seen_det.size() > 0 && expect_det.size() > 0) begin
      if (seen_det[0] != expect_det[0])
        $fatal(1, "determinant of loop block %0d: expected %0d seen %0d", dets_checked / 2, expect_det[0],
               seen_det[0]);
      void'(seen_det.pop_front());
      void'(expect_det.pop_front());
      dets_checked++;
    end
    if (seen_det.size() > 8 || expect_det.size() > 8) $fatal(1, "determinants out of step");
  endtask

  // the inputs still hold the values of the last rising edge
  task automatic clock_model();
    for (int k = 0; k < NS; k++)
      for (int l = 0; l < 4; l++) tr_dpi_input(l, k, int'($signed(tr_in_lane[l][SW*k+:SW])));
    tr_dpi_clock(int'(tr_in_valid), int'(seq_tr_en), int'(ctl_tr_kp), int'(ctl_tr_ki), int'($signed(ctl_cd_target)));
    if (tr_dpi_detector_block() != model_block) begin
      model_block = tr_dpi_detector_block();
      expect_r.push_back(tr_dpi_detector_r());
      expect_q.push_back(tr_dpi_detector_q());
      lag_seen[tr_dpi_lag()]++;
    end
    if (tr_dpi_det_count() != model_dets) begin
      model_dets = tr_dpi_det_count();
      expect_det.push_back(tr_dpi_det_re());
      expect_det.push_back(tr_dpi_det_im());
    end
  endtask

  task automatic drive_block();
    for (int k = 0; k < NS; k++) begin
      for (int l = 0; l < 4; l++) begin
        int v;
        v = campus_source_sample(source_n + k, l);
        tr_in_lane[l][SW*k+:SW] = v[SW-1:0];
      end
    end
    source_n += NS;
  endtask

  task automatic tick();
    @(negedge clk);
    clock_model();
    check_outputs();
    if (tr_sts_lock && lock_cycle < 0) lock_cycle = cycle;
    if (!tr_sts_lock && lock_cycle >= 0) lock_drops++;
    if (tr_tone_valid && (lock_cycle >= 0 || tone_always)) begin
      tone_sum += tr_tone_mag;
      tone_count++;
    end
    drive_block();
    cycle++;
  endtask

  task automatic clear_counts();
    lock_cycle = -1;
    lock_drops = 0;
    tone_sum = 0;
    tone_count = 0;
    for (int i = 0; i < 3; i++) block_hist[i] = 0;
    for (int i = 0; i < 3; i++) locked_hist[i] = 0;
  endtask

  // reset with the loop off, so that the lag is loaded before the loop starts
  task automatic start_case(input real cd, input real ppm, input int seed, input real esn0);
    campus_source_init(cd, ppm, seed, esn0, RUN_SYMBOLS);
    ctl_cd_target = 16'(int'(cd));
    seq_tr_en = 1'b0;
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    source_n = 0;
    cycle = 0;
    tr_dpi_reset();
    model_block = -1;
    seen_r.delete();
    seen_q.delete();
    expect_r.delete();
    expect_q.delete();
    model_dets = 0;
    seen_det.delete();
    expect_det.delete();
    check_outputs();
    tr_in_valid = 1'b1;
    drive_block();
    repeat (4) tick();
    seq_tr_en = 1'b1;
    clear_counts();
  endtask

  task automatic expect_lock(input string name, input real ppm);
    real freq_ppm;
    real tone_mean;
    freq_ppm = -real'($signed(tr_sts_freq)) * 1.0e6 / 4294967296.0;
    tone_mean = (tone_count > 0) ? real'(tone_sum) / tone_count : 0.0;
    $display("%s: lag %0d, lock at %0d symbols, drops %0d, freq %.1f ppm, blocks %0d/%0d/%0d, tone %.0f", name,
             dut.u_ted.g_campus.u_lag.lag, lock_cycle * P, lock_drops, freq_ppm, block_hist[0], block_hist[1],
             block_hist[2], tone_mean);
    if (lock_cycle < 0 || lock_cycle > LOCK_CYCLES) $fatal(1, "%s: no lock within 2^14 symbols", name);
    if (lock_drops != 0 || !tr_sts_lock) $fatal(1, "%s: lock dropped", name);
    if (freq_ppm < ppm - 25.0 || freq_ppm > ppm + 25.0) $fatal(1, "%s: frequency word off", name);
    if (ppm > 100.0 && block_hist[2] == 0) $fatal(1, "%s: no P + 1 block", name);
    if (ppm < -100.0 && block_hist[0] == 0) $fatal(1, "%s: no P - 1 block", name);
    if (ppm > 100.0 && locked_hist[0] != 0) $fatal(1, "%s: P - 1 block in lock at a positive offset", name);
    if (ppm < -100.0 && locked_hist[2] != 0) $fatal(1, "%s: P + 1 block in lock at a negative offset", name);
  endtask

  task automatic run_case(input string name, input real cd, input real ppm, input int seed, input real esn0);
    start_case(cd, ppm, seed, esn0);
    while (lock_cycle < 0 && cycle <= LOCK_CYCLES + 8) tick();
    repeat (HOLD_CYCLES) tick();
    expect_lock(name, ppm);
  endtask

  initial begin
    for (int l = 0; l < 4; l++) tr_in_lane[l] = '0;
    tr_dpi_new(P, 1);

    // dispersion across the campus range, frame format at 12 dB
    run_case("0 ps/nm +200 ppm", 0.0, 200.0, 1, 12.0);
    run_case("+500 ps/nm -200 ppm", 500.0, -200.0, 2, 12.0);
    run_case("-500 ps/nm +100 ppm", -500.0, 100.0, 3, 12.0);
    run_case("+1000 ps/nm +200 ppm", 1000.0, 200.0, 4, 12.0);
    run_case("-1000 ps/nm -200 ppm", -1000.0, -200.0, 5, 12.0);

    // the edge of the range at the dp-qpsk operating point
    run_case("+1000 ps/nm 7.3 dB 0 ppm", 1000.0, 0.0, 6, 7.3);
    run_case("-1000 ps/nm 7.3 dB +200 ppm", -1000.0, 200.0, 7, 7.3);

    // a setting written while the loop runs waits for the next acquisition
    begin
      int running_lag;
      running_lag = tr_dpi_lag();
      ctl_cd_target = 16'd0;
      repeat (HOLD_CYCLES) tick();
      if (tr_dpi_lag() != running_lag || dut.u_ted.g_campus.u_lag.lag != 4'(running_lag))
        $fatal(1, "lag changed while running");
      if (lock_drops != 0 || !tr_sts_lock) $fatal(1, "lock dropped after a setting write");
      seq_tr_en = 1'b0;
      repeat (4) tick();
      if (tr_dpi_lag() != 0 || dut.u_ted.g_campus.u_lag.lag != 4'd0) $fatal(1, "lag not loaded with the loop off");
      $display("setting write while running: lag kept at %0d, loaded at the next acquisition", running_lag);
    end

    // the plain tone at the edge of the range, for the record
    start_case(-1000.0, -200.0, 8, 12.0);
    ctl_cd_target = 16'd0;
    seq_tr_en = 1'b0;
    repeat (4) tick();
    seq_tr_en = 1'b1;
    clear_counts();
    tone_always = 1;
    repeat (LOCK_CYCLES) tick();
    $display("-1000 ps/nm with lag 0: %s, tone %.0f over %0d sub-blocks",
             (lock_cycle < 0) ? "no lock" : $sformatf("lock at %0d symbols", lock_cycle * P),
             (tone_count > 0) ? real'(tone_sum) / tone_count : 0.0, tone_count);

    for (int l = 0; l < 16; l++) if (lag_seen[l] != 0) $display("lag %0d: %0d blocks", l, lag_seen[l]);
    if (blocks_checked == 0 || dets_checked == 0 || lag_seen[0] == 0 || lag_seen[8] == 0 || lag_seen[15] == 0)
      $fatal(1, "detector check incomplete");
    $display("detector sums checked on %0d blocks, determinants on %0d loop blocks, beats checked %0d",
             blocks_checked, dets_checked / 2, beats_checked);
    $display("TEST PASSED");
    $finish;
  end

endmodule
