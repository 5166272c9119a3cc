`timescale 1ns / 1ps

module tb;

  parameter P = 8;
  parameter NTAPS = 15;
  parameter SEED = 1;
  parameter NCYCLES = 6000;

  localparam W = P + 1;
  localparam NS = 2 * W;
  localparam H = NTAPS - 2;
  localparam C = (NTAPS - 1) / 2;
  localparam LAT = 10 + $clog2(2 * NTAPS);
  localparam TAPSW = 4 * NTAPS * 20;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic tr_valid = 1'b0;
  logic [31:0] tr_index = 32'd0;
  logic [NS*10-1:0] tr_xi, tr_xq, tr_yi, tr_yq;
  logic [TAPSW-1:0] eqa_taps;
  logic eqa_taps_load = 1'b0;
  logic grid_valid = 1'b0;
  logic [31:0] grid_start = 32'd0;
  logic [15:0] grid_frame = 16'd0;
  logic cmt_valid = 1'b0;
  logic cmt_now = 1'b0;
  logic [15:0] cmt_frame = 16'd0;
  logic [5:0] cmt_ntaps = 6'd0;
  wire eq_cmt_ack;
  wire eq_valid;
  wire [31:0] eq_index;
  wire [W*12-1:0] eq_xi, eq_xq, eq_yi, eq_yq;
  wire [7:0] eq_tapset;

  sbr_eq #(
      .P(P),
      .NTAPS(NTAPS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .tr_valid(tr_valid),
      .tr_index(tr_index),
      .tr_xi(tr_xi),
      .tr_xq(tr_xq),
      .tr_yi(tr_yi),
      .tr_yq(tr_yq),
      .eqa_taps(eqa_taps),
      .eqa_taps_load(eqa_taps_load),
      .grid_valid(grid_valid),
      .grid_start(grid_start),
      .grid_frame(grid_frame),
      .cmt_valid(cmt_valid),
      .cmt_now(cmt_now),
      .cmt_frame(cmt_frame),
      .cmt_ntaps(cmt_ntaps),
      .eq_cmt_ack(eq_cmt_ack),
      .eq_valid(eq_valid),
      .eq_index(eq_index),
      .eq_xi(eq_xi),
      .eq_xq(eq_xq),
      .eq_yi(eq_yi),
      .eq_yq(eq_yq),
      .eq_tapset(eq_tapset)
  );

  // model
  // written from the unit specification: window, tap indexing, rounding,
  // tap-set timing (load in cycle t used from beats of cycle t-1), mask rule
  // and frame-scheduled tap count
  int m_taps[4][NTAPS][2];
  int m_taps_new;
  int m_tapset;
  int m_mask[NTAPS];
  int m_pend;
  int m_pend_frame;
  int m_pend_ntaps;
  int m_hist[4][H];

  typedef struct {
    longint cycle;
    int index;
    int tapset;
    int y[4][W];
  } exp_t;
  exp_t exp_q[$];
  longint ack_q[$];

  // beat captured in the previous cycle
  int b_valid;
  int b_index;
  int b_gv;
  int b_gs;
  int b_gf;
  int b_s[4][NS];
  longint b_cycle;

  longint cyc = 0;
  int n_beats = 0;
  int n_acks = 0;
  int n_switch = 0;
  int errors = 0;

  function automatic int sx(input int v, input int bits);
    return (v << (32 - bits)) >>> (32 - bits);
  endfunction

  function automatic void set_mask(input int n);
    for (int t = 0; t < NTAPS; t++) m_mask[t] = ((t > C ? t - C : C - t) <= (n / 2));
  endfunction

  function automatic void model_reset();
    for (int f = 0; f < 4; f++)
    for (int t = 0; t < NTAPS; t++) begin
      m_taps[f][t][0] = 0;
      m_taps[f][t][1] = 0;
    end
    m_taps[0][C][0] = 256;
    m_taps[3][C][0] = 256;
    m_taps_new = 0;
    m_tapset = 0;
    set_mask(NTAPS);
    m_pend = 0;
    for (int l = 0; l < 4; l++) for (int k = 0; k < H; k++) m_hist[l][k] = 0;
    exp_q.delete();
    ack_q.delete();
    b_valid = 0;
  endfunction

  function automatic int rnd_sat(input longint s);
    longint r;
    r = (s + 32) >>> 6;
    if (r > 2047) r = 2047;
    if (r < -2047) r = -2047;
    return int'(r);
  endfunction

  function automatic void model_beat();
    int win[4][H+NS];
    exp_t e;
    int frame;
    if (m_pend && b_gv) begin
      frame = (b_gf + (((b_index - b_gs) >>> 12) & 16'hffff)) & 16'hffff;
      if ((((frame - m_pend_frame) & 16'hffff) & 16'h8000) == 0) begin
        set_mask(m_pend_ntaps);
        m_pend = 0;
        ack_q.push_back(b_cycle + 3);
        n_switch++;
      end
    end
    m_tapset = (m_tapset + m_taps_new) & 255;
    m_taps_new = 0;
    for (int l = 0; l < 4; l++) begin
      for (int k = 0; k < H; k++) win[l][k] = m_hist[l][k];
      for (int k = 0; k < NS; k++) win[l][H+k] = b_s[l][k];
      for (int k = 0; k < H; k++) m_hist[l][k] = win[l][NS+k];
    end
    e.cycle = b_cycle + LAT;
    e.index = b_index;
    e.tapset = m_tapset;
    for (int m = 0; m < W; m++) begin
      for (int o = 0; o < 2; o++) begin
        longint sr, si;
        sr = 0;
        si = 0;
        for (int t = 0; t < NTAPS; t++) begin
          int k;
          k = 2 * m + NTAPS - 1 - t;
          if (m_mask[t]) begin
            for (int inp = 0; inp < 2; inp++) begin
              int f, hr, hi, xr, xi;
              f = 2 * o + inp;
              hr = m_taps[f][t][0];
              hi = m_taps[f][t][1];
              xr = win[2*inp][k];
              xi = win[2*inp+1][k];
              sr += longint'(hr) * xr - longint'(hi) * xi;
              si += longint'(hr) * xi + longint'(hi) * xr;
            end
          end
        end
        e.y[2*o][m]   = rnd_sat(sr);
        e.y[2*o+1][m] = rnd_sat(si);
      end
    end
    exp_q.push_back(e);
  endfunction

  // model and checker, evaluated at the edge ending each cycle
  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (!rst_n) begin
      model_reset();
    end else begin
      // settings presented this cycle
      if (eqa_taps_load) begin
        for (int f = 0; f < 4; f++)
        for (int t = 0; t < NTAPS; t++) begin
          m_taps[f][t][0] = sx(int'(eqa_taps[10*(2*(f*NTAPS+t))+:10]), 10);
          m_taps[f][t][1] = sx(int'(eqa_taps[10*(2*(f*NTAPS+t)+1)+:10]), 10);
        end
        m_taps_new = 1;
      end
      if (cmt_now) begin
        set_mask(cmt_ntaps);
        m_pend = 0;
      end else if (cmt_valid) begin
        m_pend = 1;
        m_pend_frame = cmt_frame;
        m_pend_ntaps = cmt_ntaps;
      end
      // beat of the previous cycle
      if (b_valid) model_beat();
      b_valid = tr_valid;
      if (tr_valid) begin
        b_index = tr_index;
        b_gv = grid_valid;
        b_gs = grid_start;
        b_gf = grid_frame;
        b_cycle = cyc;
        for (int k = 0; k < NS; k++) begin
          b_s[0][k] = sx(int'(tr_xi[10*k+:10]), 10);
          b_s[1][k] = sx(int'(tr_xq[10*k+:10]), 10);
          b_s[2][k] = sx(int'(tr_yi[10*k+:10]), 10);
          b_s[3][k] = sx(int'(tr_yq[10*k+:10]), 10);
        end
      end
      // outputs of this cycle
      if (eq_cmt_ack) begin
        if (ack_q.size() == 0 || ack_q[0] != cyc) begin
          $display("ack mismatch: cycle %0d, expected %0d", cyc, ack_q.size() ? ack_q[0] : -1);
          $fatal(1, "TEST FAILED");
        end
        void'(ack_q.pop_front());
        n_acks++;
      end else if (ack_q.size() != 0 && ack_q[0] <= cyc) begin
        $display("missing ack: expected at cycle %0d", ack_q[0]);
        $fatal(1, "TEST FAILED");
      end
      if (eq_valid) begin
        exp_t e;
        if (exp_q.size() == 0) begin
          $display("unexpected beat at cycle %0d index %0d", cyc, eq_index);
          $fatal(1, "TEST FAILED");
        end
        e = exp_q.pop_front();
        if (e.cycle != cyc || e.index != int'(eq_index) || e.tapset != int'(eq_tapset)) begin
          $display("beat tag mismatch: expected cycle %0d index %0d set %0d, seen cycle %0d index %0d set %0d",
                   e.cycle, e.index, e.tapset, cyc, eq_index, eq_tapset);
          $fatal(1, "TEST FAILED");
        end
        for (int m = 0; m < W; m++) begin
          int seen[4];
          seen[0] = sx(int'(eq_xi[12*m+:12]), 12);
          seen[1] = sx(int'(eq_xq[12*m+:12]), 12);
          seen[2] = sx(int'(eq_yi[12*m+:12]), 12);
          seen[3] = sx(int'(eq_yq[12*m+:12]), 12);
          for (int l = 0; l < 4; l++) begin
            if (seen[l] != e.y[l][m]) begin
              $display("data mismatch: index %0d lane %0d component %0d expected %0d seen %0d",
                       e.index, m, l, e.y[l][m], seen[l]);
              errors++;
              if (errors > 5) $fatal(1, "TEST FAILED");
            end
          end
        end
        n_beats++;
      end else if (exp_q.size() != 0 && exp_q[0].cycle <= cyc) begin
        $display("missing beat: expected index %0d at cycle %0d", exp_q[0].index, exp_q[0].cycle);
        $fatal(1, "TEST FAILED");
      end
    end
  end

  // stimulus
  int seed;
  int amp;
  int tap_amp;
  int frame_now;

  task automatic drive_random_taps(input int a);
    for (int k = 0; k < 8 * NTAPS; k++) begin
      int v;
      v = $signed($urandom_range(2 * a, 0)) - a;
      if (v < -512) v = -512;
      if (v > 511) v = 511;
      eqa_taps[10*k+:10] <= 10'(v);
    end
  endtask

  task automatic drive_beat();
    for (int k = 0; k < NS; k++) begin
      tr_xi[10*k+:10] <= 10'($signed($urandom_range(2 * amp, 0)) - amp);
      tr_xq[10*k+:10] <= 10'($signed($urandom_range(2 * amp, 0)) - amp);
      tr_yi[10*k+:10] <= 10'($signed($urandom_range(2 * amp, 0)) - amp);
      tr_yq[10*k+:10] <= 10'($signed($urandom_range(2 * amp, 0)) - amp);
    end
  endtask

  function automatic int frame_of(input int index);
    return (grid_frame + (((index - grid_start) >>> 12) & 16'hffff)) & 16'hffff;
  endfunction

  int next_index;
  int phase;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = SEED;
    void'($urandom(seed));
    model_reset();
    eqa_taps = '0;
    tr_xi = '0;
    tr_xq = '0;
    tr_yi = '0;
    tr_yq = '0;
    next_index = 32'hffff_f000 - 40 * W;
    amp = 200;
    tap_amp = 40;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    grid_valid <= 1'b1;
    grid_start <= 32'hffff_f000 + 123;
    grid_frame <= 16'hfffe;
    @(posedge clk);
    for (int c = 0; c < NCYCLES; c++) begin
      phase = c * 8 / NCYCLES;
      // beats: mostly present, random gaps
      tr_valid <= 1'b0;
      if ($urandom_range(99, 0) < 88) begin
        tr_valid <= 1'b1;
        tr_index <= next_index;
        next_index += W;
        amp = (phase == 5) ? 511 : 200;
        drive_beat();
      end
      // tap loads: random times, sometimes back to back
      eqa_taps_load <= 1'b0;
      if ($urandom_range(99, 0) < ((phase == 2) ? 60 : 6)) begin
        tap_amp = (phase == 5) ? 511 : (($urandom_range(3, 0) == 0) ? 300 : 40);
        drive_random_taps(tap_amp);
        eqa_taps_load <= 1'b1;
      end
      // immediate tap count while the phase starts
      cmt_now <= 1'b0;
      cmt_valid <= 1'b0;
      if (c % 1400 == 690) begin
        cmt_now <= 1'b1;
        cmt_ntaps <= 6'($urandom_range(NTAPS + 2, 0));
      end
      // frame-scheduled tap count a few frames ahead
      if (c % 700 == 100) begin
        cmt_valid <= 1'b1;
        cmt_frame <= 16'(frame_of(next_index) + 1);
        cmt_ntaps <= 6'(1 + 2 * $urandom_range(C, 0));
      end
      // reset in mid traffic
      if (c == NCYCLES / 2 || c == NCYCLES / 2 + 500) begin
        rst_n <= 1'b0;
        tr_valid <= 1'b0;
        @(posedge clk);
        @(posedge clk);
        rst_n <= 1'b1;
        cmt_now <= 1'b0;
        cmt_valid <= 1'b0;
        eqa_taps_load <= 1'b0;
        tr_valid <= 1'b0;
        if (c == NCYCLES / 2 + 500) begin
          // beat in the first cycle after reset
          tr_valid <= 1'b1;
          tr_index <= next_index;
          next_index += W;
          drive_beat();
        end
      end
      @(posedge clk);
    end

    // full-scale operands: the imaginary part of a centre product reaches 2^19 and the outer
    // and cross taps cancel it down to 32, so any clipping of a product shows in the output
    tr_valid <= 1'b0;
    cmt_valid <= 1'b0;
    cmt_now <= 1'b1;
    cmt_ntaps <= 6'(NTAPS);
    eqa_taps_load <= 1'b1;
    for (int f = 0; f < 4; f++) begin
      for (int t = 0; t < NTAPS; t++) begin
        int v;
        v = 0;
        if (f % 2 == 0 && t == C) v = -512;
        if (f % 2 == 0 && t == 0) v = 511;
        if (f % 2 == 1 && t == C) v = -496;
        eqa_taps[10*(2*(f*NTAPS+t))+:10] <= 10'(v);
        eqa_taps[10*(2*(f*NTAPS+t)+1)+:10] <= 10'(v);
      end
    end
    @(posedge clk);
    cmt_now <= 1'b0;
    eqa_taps_load <= 1'b0;
    for (int b = 0; b < 4; b++) begin
      tr_valid <= 1'b1;
      tr_index <= next_index;
      next_index += W;
      for (int k = 0; k < NS; k++) begin
        tr_xi[10*k+:10] <= -10'sd512;
        tr_xq[10*k+:10] <= -10'sd512;
        tr_yi[10*k+:10] <= 10'sd1;
        tr_yq[10*k+:10] <= 10'sd1;
      end
      @(posedge clk);
    end
    tr_valid <= 1'b0;
    eqa_taps_load <= 1'b0;
    cmt_now <= 1'b0;
    cmt_valid <= 1'b0;
    repeat (LAT + 4) @(posedge clk);
    if (exp_q.size() != 0) $fatal(1, "TEST FAILED: %0d beats missing", exp_q.size());
    if (errors != 0) $fatal(1, "TEST FAILED: %0d data errors", errors);
    if (n_switch < 4) $fatal(1, "TEST FAILED: only %0d frame-scheduled switches", n_switch);
    $display("beats %0d, scheduled switches %0d, acks %0d, final set %0d", n_beats, n_switch, n_acks,
             m_tapset);
    $display("TEST PASSED");
    $finish;
  end

endmodule
