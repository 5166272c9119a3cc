`timescale 1ns / 1ps

module tb;

  parameter P = 8;
  parameter NTAPS = 31;
  parameter VARIANT = 1;
  parameter SEED = 11;
  parameter RANDOM_CYCLES = 40000;

  localparam W = P + 1;
  localparam NS = 2 * W;
  localparam LR = 128;
  localparam LEQ = 16;
  localparam PERIOD = 8192 / P;
  localparam TAPSW = 4 * NTAPS * 20;

  logic clk = 1'b0;
  always #1 clk = ~clk;
  logic rst_n = 1'b0;

  logic tr_valid = 1'b0;
  logic [31:0] tr_index = 32'd0;
  logic [NS*10-1:0] tr_s[4];
  logic eq_valid = 1'b0;
  logic [31:0] eq_index = 32'd0;
  logic [W*12-1:0] eq_s[4];
  logic fb_valid = 1'b0;
  logic [31:0] fb_index = 32'd0;
  logic [W*12-1:0] fb_s[4];
  logic [1:0] mode = 2'd0;
  logic init = 1'b0;
  logic track = 1'b0;
  logic [15:0] cd_target = 16'd0;
  logic [15:0] div_thresh = 16'h4000;
  logic cmt_now = 1'b0;
  logic [5:0] cmt_ntaps = 6'(NTAPS);
  logic [3:0] cmt_mu = 4'd6;
  logic [3:0] cmt_mu_track = 4'd10;
  logic cmt_mod = 1'b0;
  logic align_req = 1'b0;
  logic [3:0] align_skew = 4'd0;

  wire [TAPSW-1:0] taps;
  wire taps_load;
  wire cmt_ack;
  wire [15:0] err_power;
  wire converged;
  wire [15:0] rollback_count, sing_count;
  wire evt_diverge, evt_sing;
  wire align_ack;
  wire [31:0] align_index;

  sbr_eqa #(
      .P(P),
      .NTAPS(NTAPS),
      .VARIANT(VARIANT)
  ) u_eqa (
      .clk(clk),
      .rst_n(rst_n),
      .tr_valid(tr_valid),
      .tr_index(tr_index),
      .tr_xi(tr_s[0]),
      .tr_xq(tr_s[1]),
      .tr_yi(tr_s[2]),
      .tr_yq(tr_s[3]),
      .eq_valid(eq_valid),
      .eq_index(eq_index),
      .eq_xi(eq_s[0]),
      .eq_xq(eq_s[1]),
      .eq_yi(eq_s[2]),
      .eq_yq(eq_s[3]),
      .cpr_fb_valid(fb_valid),
      .cpr_fb_index(fb_index),
      .cpr_fb_xi(fb_s[0]),
      .cpr_fb_xq(fb_s[1]),
      .cpr_fb_yi(fb_s[2]),
      .cpr_fb_yq(fb_s[3]),
      .cdc_swap_ack(1'b0),
      .seq_eqa_mode(mode),
      .seq_eqa_init(init),
      .seq_eqa_track(track),
      .ctl_eqa_div_thresh(div_thresh),
      .ctl_cd_target(cd_target),
      .grid_valid(1'b0),
      .grid_start(32'd0),
      .grid_frame(16'd0),
      .cmt_valid(1'b0),
      .cmt_now(cmt_now),
      .cmt_frame(16'd0),
      .cmt_ntaps(cmt_ntaps),
      .cmt_mu(cmt_mu),
      .cmt_mu_track(cmt_mu_track),
      .cmt_mod(cmt_mod),
      .eqa_cmt_ack(cmt_ack),
      .eqa_taps(taps),
      .eqa_taps_load(taps_load),
      .eqa_sts_err_power(err_power),
      .eqa_sts_converged(converged),
      .eqa_sts_rollback_count(rollback_count),
      .eqa_sts_sing_count(sing_count),
      .eqa_evt_diverge(evt_diverge),
      .eqa_evt_sing(evt_sing),
      .fs_align_req(align_req),
      .fs_align_skew(align_skew),
      .eqa_align_ack(align_ack),
      .eqa_align_index(align_index)
  );

  eqa_model_check #(
      .P(P),
      .NTAPS(NTAPS)
  ) u_check (
      .clk(clk),
      .rst_n(rst_n),
      .tr_valid(tr_valid),
      .tr_index(tr_index),
      .tr_xi(tr_s[0]),
      .tr_xq(tr_s[1]),
      .tr_yi(tr_s[2]),
      .tr_yq(tr_s[3]),
      .eq_valid(eq_valid),
      .eq_index(eq_index),
      .eq_xi(eq_s[0]),
      .eq_xq(eq_s[1]),
      .eq_yi(eq_s[2]),
      .eq_yq(eq_s[3]),
      .cpr_fb_valid(fb_valid),
      .cpr_fb_index(fb_index),
      .cpr_fb_xi(fb_s[0]),
      .cpr_fb_xq(fb_s[1]),
      .cpr_fb_yi(fb_s[2]),
      .cpr_fb_yq(fb_s[3]),
      .cdc_swap_ack(1'b0),
      .seq_eqa_mode(mode),
      .seq_eqa_init(init),
      .seq_eqa_track(track),
      .ctl_eqa_div_thresh(div_thresh),
      .grid_valid(1'b0),
      .grid_start(32'd0),
      .grid_frame(16'd0),
      .cmt_valid(1'b0),
      .cmt_now(cmt_now),
      .cmt_frame(16'd0),
      .cmt_ntaps(cmt_ntaps),
      .cmt_mu(cmt_mu),
      .cmt_mu_track(cmt_mu_track),
      .cmt_mod(cmt_mod),
      .fs_align_req(align_req),
      .fs_align_skew(align_skew),
      .ctl_cd_target(cd_target),
      .eqa_cmt_ack(cmt_ack),
      .eqa_taps(taps),
      .eqa_taps_load(taps_load),
      .eqa_sts_err_power(err_power),
      .eqa_sts_converged(converged),
      .eqa_sts_rollback_count(rollback_count),
      .eqa_sts_sing_count(sing_count),
      .eqa_evt_diverge(evt_diverge),
      .eqa_evt_sing(evt_sing),
      .eqa_align_ack(align_ack),
      .eqa_align_index(align_index)
  );

  import "DPI-C" function int eqa_dpi_snapshots(input int h);
  import "DPI-C" function int eqa_dpi_rebuilds(input int h);
  import "DPI-C" function int eqa_dpi_abandoned(input int h);
  import "DPI-C" function int eqa_dpi_unjudged(input int h);
  import "DPI-C" function int eqa_dpi_stale_shifts(input int h);
  import "DPI-C" function int eqa_dpi_restored_rebuilds(input int h);
  import "DPI-C" function int eqa_dpi_cycle(input int h);
  import "DPI-C" function int eqa_dpi_sing_due(input int h);
  import "DPI-C" function int eqa_dpi_cd_held(input int h);

  // cycle count, and the first cycle of the model after the last reset
  longint cyc = 0;
  longint t0 = 0;

  // totals over the run, kept across resets
  int total_events = 0, total_rebuilds = 0, total_abandoned = 0, total_unjudged = 0;
  int total_stale = 0, total_restored = 0, total_rollbacks = 0, total_acks = 0, total_loads = 0;
  int total_level_starts = 0;

  // outputs seen at the edge that ends a cycle
  longint last_ack = -1, last_sing = -1, last_load = -1, last_diverge = -1;
  always @(posedge clk) begin
    if (rst_n) begin
      if (align_ack) begin
        last_ack = cyc;
        total_acks++;
      end
      if (evt_sing) begin
        last_sing = cyc;
        total_events++;
      end
      if (taps_load) begin
        last_load = cyc;
        total_loads++;
      end
      if (evt_diverge) begin
        last_diverge = cyc;
        total_rollbacks++;
      end
      if (u_eqa.level_start) total_level_starts++;
    end
  end

  // the rebuild window seen from the ports: no load in e + 1 .. e + LR and one in e + LR + 1,
  // unless an initialization or a reset ended the window
  longint win_e = -1;
  logic win_ended = 1'b0;
  wire any_init = init | u_eqa.level_start;
  always @(posedge clk) begin
    if (!rst_n) begin
      win_e = -1;
    end else begin
      if (win_e >= 0 && cyc > win_e && cyc <= win_e + LR && any_init) win_ended = 1'b1;
      if (win_e >= 0 && cyc > win_e && cyc <= win_e + LR && taps_load && !win_ended)
        $fatal(1, "TEST FAILED: load in cycle %0d of the window of the singularity in cycle %0d", cyc - win_e, win_e);
      if (win_e >= 0 && cyc == win_e + LR + 1 && !win_ended && !taps_load)
        $fatal(1, "TEST FAILED: no load %0d cycles after the singularity in cycle %0d", LR + 1, win_e);
      if (evt_sing) begin
        win_e = cyc;
        win_ended = any_init;
      end
    end
  end

  // stream: input beats, and output beats LEQ cycles later
  int valid_pct = 100;
  int style = 0;  // 0 separate outputs, 1 one source on both, 2 one source far off the radius
  int mismatch_left = 0;
  int matched_after_flush = 0;  // output beats after the last initialization with a matching tag
  logic init_now = 1'b0;
  logic stream_on = 1'b0;
  int next_beat = 0;
  int fifo_index[$];
  longint fifo_due[$];

  function automatic int rnd(input int lo, input int hi);
    return lo + $urandom_range(hi - lo, 0);
  endfunction

  function automatic int qpsk(input int radius, input int noise);
    return ($urandom_range(1, 0) ? radius : -radius) + rnd(-noise, noise);
  endfunction

  task automatic drive_stream();
    tr_valid <= 1'b0;
    eq_valid <= 1'b0;
    if (stream_on && $urandom_range(99, 0) < valid_pct) begin
      tr_valid <= 1'b1;
      tr_index <= 32'(next_beat * W);
      for (int l = 0; l < 4; l++)
        for (int k = 0; k < NS; k++) tr_s[l][10*k+:10] <= 10'(rnd(-150, 150));
      fifo_index.push_back(next_beat * W);
      fifo_due.push_back(cyc + LEQ);
      next_beat++;
    end
    if (fifo_due.size() > 0 && fifo_due[0] == cyc) begin
      int index;
      int amp;
      index = fifo_index.pop_front();
      void'(fifo_due.pop_front());
      eq_valid <= 1'b1;
      if (mismatch_left > 0) begin
        eq_index <= 32'(index + 1);
        mismatch_left--;
      end else begin
        eq_index <= 32'(index);
        // a beat in the cycle of seq_eqa_init is never selected
        if (!init_now) matched_after_flush++;
      end
      amp = style == 2 ? 1000 : 362;
      for (int m = 0; m < W; m++) begin
        int xi, xq;
        xi = qpsk(amp, 60);
        xq = qpsk(amp, 60);
        eq_s[0][12*m+:12] <= 12'(xi);
        eq_s[1][12*m+:12] <= 12'(xq);
        eq_s[2][12*m+:12] <= 12'(style == 0 ? qpsk(amp, 60) : xi);
        eq_s[3][12*m+:12] <= 12'(style == 0 ? qpsk(amp, 60) : xq);
      end
    end
  endtask

  // one cycle: inputs are set at the falling edge before the edge that samples them
  logic req_hold = 1'b0;
  task automatic step();
    if (req_hold && last_ack == cyc - 1) begin
      align_req <= 1'b0;
      req_hold = 1'b0;
    end
    drive_stream();
    @(negedge clk);
    cyc++;
    init_now = 1'b0;
    init <= 1'b0;
    cmt_now <= 1'b0;
  endtask

  task automatic run(input int n);
    for (int i = 0; i < n; i++) step();
  endtask

  task automatic request(input int skew);
    align_req <= 1'b1;
    align_skew <= 4'(skew);
    req_hold = 1'b1;
  endtask

  task automatic pulse_init(input int cd);
    init <= 1'b1;
    init_now = 1'b1;
    cd_target <= 16'(cd);
    matched_after_flush = 0;
  endtask

  task automatic commit_taps(input int n);
    cmt_now <= 1'b1;
    cmt_ntaps <= 6'(n);
  endtask

  // model counters are kept per reset, so they are added up before each reset
  task automatic collect();
    int h;
    h = u_check.handle;
    total_rebuilds += eqa_dpi_rebuilds(h);
    total_abandoned += eqa_dpi_abandoned(h);
    total_unjudged += eqa_dpi_unjudged(h);
    total_stale += eqa_dpi_stale_shifts(h);
    total_restored += eqa_dpi_restored_rebuilds(h);
  endtask

  task automatic do_reset(input int cycles);
    collect();
    rst_n <= 1'b0;
    stream_on = 1'b0;
    align_req <= 1'b0;
    req_hold = 1'b0;
    mode <= 2'd0;
    fifo_index.delete();
    fifo_due.delete();
    run(cycles);
    rst_n <= 1'b1;
    t0 = cyc;
    cmt_ntaps <= 6'(NTAPS);
    mismatch_left = 0;
  endtask

  // a fresh unit, started with a dispersion setting and running CMA on a stream
  task automatic start(input int cd, input int out_style);
    do_reset(3);
    style = out_style;
    valid_pct = 100;
    stream_on = 1'b1;
    // a whole level window first, so that no level start follows the initialization
    run(2048 / P + 8);
    commit_taps(NTAPS);
    step();
    pulse_init(cd);
    mode <= 2'd1;
    step();
  endtask

  int cds[] = '{0, 16, -16, 500, -500, 1000, -1000, 992, -32768, 32767, 700, -37};

  function automatic int pick_cd();
    return cds[$urandom_range(cds.size() - 1, 0)];
  endfunction

  // the tb cycle of the pending detected singularity, from the model's schedule
  function automatic longint pending_sing();
    int due;
    due = eqa_dpi_sing_due(u_check.handle);
    return due < 0 ? -1 : t0 + due;
  endfunction

  // an action in cycle e + offset of a window
  int trace = 0;
  task automatic act(input int what);
    if (trace) $display("cycle %0d: action %0d, model cycle %0d", cyc, what, cyc - t0);
    case (what)
      0: ;
      1: pulse_init(pick_cd());
      2: request(-8);
      3: request(3);
      4: commit_taps(1 + 2 * $urandom_range(14, 4));
      5: mode <= 2'd0;
      6: cd_target <= 16'(pick_cd());
      7: begin
        collect();
        rst_n <= 1'b0;
        stream_on = 1'b0;
      end
      default: ;
    endcase
  endtask

  // after an action the unit is brought back to adaptation
  task automatic recover(input int what);
    if (what == 5) mode <= 2'd1;
    if (what == 7) begin
      rst_n <= 1'b1;
      t0 = cyc;
      stream_on = 1'b1;
      fifo_index.delete();
      fifo_due.delete();
      step();
      pulse_init(pick_cd());
      mode <= 2'd1;
    end
  endtask

  localparam int NOFFSETS = 9;
  int offsets[NOFFSETS] = '{0, 1, 2, 60, LR - 1, LR, LR + 1, LR + 2, LR + 8};

  // a detected singularity with one action at each offset from its event cycle
  task automatic run_detected();
    int n;
    n = 0;
    for (int what = 0; what < 8; what++)
      for (int o = 0; o < NOFFSETS; o++) begin
        longint e;
        start(pick_cd(), 1);
        e = -1;
        for (int c = 0; c < 3 * PERIOD && e < 0; c++) begin
          step();
          e = pending_sing();
        end
        if (e < 0) $fatal(1, "TEST FAILED: no singularity detected on one source");
        while (cyc < e + offsets[o]) step();
        act(what);
        step();
        if (what == 7) run(2);
        recover(what);
        run(LR + 60);
        style = 0;
        run(40);
        n++;
      end
    $display("detected singularities: %0d runs, %0d events", n, total_events);
  endtask

  // a code -8 request with one action at each offset from its shift cycle
  task automatic run_requested();
    int n;
    n = 0;
    for (int what = 0; what < 8; what++)
      for (int o = 0; o < NOFFSETS; o++) begin
        longint a;
        start(pick_cd(), 0);
        run(rnd(30, 80));
        request(-8);
        a = cyc + 1;
        step();
        while (cyc < a + offsets[o]) step();
        if (what == 2 || what == 3) begin
          // frame sync holds the -8 until it is acknowledged, so a new request follows it
          while (req_hold) step();
        end
        act(what);
        step();
        if (what == 7) run(2);
        recover(what);
        run(LR + 60);
        n++;
      end
    $display("requested singularities: %0d runs", n);
  endtask

  // a divergent period ending next to a detected singularity: after convergence the output beats
  // with a wrong tag set the lead of the correlation window over the error power period, so that
  // the period ends from 5 cycles before the event to 3 cycles into the window
  task automatic run_adjacent();
    for (int lead = PERIOD - 8; lead <= PERIOD + 1; lead++) begin
      int rollbacks, snaps;
      start(pick_cd(), 0);
      while (matched_after_flush < 5 * PERIOD + 40) step();
      snaps = eqa_dpi_snapshots(u_check.handle);
      if (snaps == 0) $fatal(1, "TEST FAILED: no snapshot after five periods");
      mismatch_left = lead % PERIOD;
      while (mismatch_left > 0) step();
      // the next matched output beat opens a period
      while (matched_after_flush % PERIOD != 0) step();
      style = 2;
      rollbacks = total_rollbacks;
      for (int c = 0; c < 2 * PERIOD + LR + 100 && (total_rollbacks == rollbacks || cyc < last_sing + LR + 20); c++)
        step();
      style = 0;
      run(40);
    end
    $display("rollbacks next to a singularity: %0d rollbacks, %0d events in all", total_rollbacks, total_events);
  endtask

  // every row of both tables with both signs, through a start and a requested rebuild
  task automatic run_tables();
    for (int row = 0; row < 32; row++)
      for (int sign = 0; sign < 2; sign++) begin
        start(sign ? -32 * row : 32 * row, 0);
        run(rnd(30, 80));
        request(-8);
        step();
        while (req_hold) step();
        run(LR + 20);
      end
    $display("table rows: 32 rows, both signs, each through a start and a rebuild");
  endtask

  // everything at random
  task automatic run_random(input int ncycles);
    start(pick_cd(), 0);
    for (int c = 0; c < ncycles; c++) begin
      int r;
      valid_pct = (c / 3000) % 2 ? 100 : 85;
      r = $urandom_range(9999, 0);
      if (r < 6) style = $urandom_range(2, 0);
      else if (r < 10) pulse_init(pick_cd());
      else if (r < 16 && !req_hold) request($urandom_range(3, 0) == 0 ? -8 : rnd(-8, 7));
      else if (r < 20) commit_taps(1 + 2 * $urandom_range(15, 0));
      else if (r < 24) mode <= 2'($urandom_range(2, 0));
      else if (r < 28) mismatch_left = rnd(1, 40);
      else if (r < 30) cd_target <= 16'(pick_cd());
      else if (r < 31) begin
        do_reset(2);
        stream_on = 1'b1;
        pulse_init(pick_cd());
        mode <= 2'd1;
      end
      // keep the stream singular often enough for windows to close on it
      if (r >= 9990 && style == 0) style = 1;
      step();
    end
    style = 0;
    run(LR + 40);
  endtask

  int seed;
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = SEED;
    if ($test$plusargs("trace")) trace = 1;
    $display("sbr_eqa VARIANT %0d NTAPS %0d", u_eqa.VARIANT, u_eqa.NTAPS);
    void'($urandom(seed));
    for (int l = 0; l < 4; l++) begin
      tr_s[l] = '0;
      eq_s[l] = '0;
      fb_s[l] = '0;
    end
    @(negedge clk);
    run_requested();
    run_detected();
    run_adjacent();
    run_tables();
    run_random(RANDOM_CYCLES);
    collect();
    $display("events %0d, rebuilds written %0d, abandoned %0d, rollbacks %0d, periods not judged %0d",
             total_events, total_rebuilds, total_abandoned, total_rollbacks, total_unjudged);
    $display("requests taken as d = 0 after a window %0d, rebuilds from restored taps %0d, acknowledges %0d",
             total_stale, total_restored, total_acks);
    $display("tap loads checked against the model: %0d of %0d, level starts %0d", u_check.loads_checked,
             total_loads, total_level_starts);
    if (total_rebuilds == 0 || total_abandoned == 0 || total_unjudged == 0 || total_stale == 0 || total_restored == 0)
      $fatal(1, "TEST FAILED: a window case was not reached");
    if (total_level_starts == 0) $fatal(1, "TEST FAILED: no initialization came before a first level");
    $display("TEST PASSED");
    $finish;
  end

endmodule
