`timescale 1ns / 1ps
`include "sbr_defs.vh"

module tb;

  parameter P = 8;
  localparam W = P + 1;
  localparam YW = `SBR_YW;
  localparam PHW = `SBR_PHW;
  localparam real PI = 3.14159265358979323846;
  localparam HOLD = 256 / P + 4;
  localparam OUT_LAT = 20 + HOLD;

  int nlanes = W;
  int npol = 2;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #1 clk = ~clk;

  // stimulus and dut
  reg foe_valid = 1'b0;
  reg [31:0] foe_index = 32'd0;
  reg [W*YW-1:0] foe_xi = '0;
  reg [W*YW-1:0] foe_xq = '0;
  reg [W*YW-1:0] foe_yi = '0;
  reg [W*YW-1:0] foe_yq = '0;
  reg [W*PHW-1:0] foe_phase = '0;
  reg grid_valid = 1'b0;
  reg grid_load = 1'b0;
  reg [31:0] grid_start = 32'd0;
  reg [15:0] grid_frame = 16'd0;
  reg grid_swap = 1'b0;
  reg grid_conj = 1'b0;
  reg [1:0] grid_quad_x = 2'd0;
  reg [1:0] grid_quad_y = 2'd0;
  reg cmt_valid = 1'b0;
  reg cmt_now = 1'b0;
  reg [15:0] cmt_frame = 16'd0;
  reg cmt_mod = 1'b0;
  reg seq_cpr_en = 1'b0;
  reg [2:0] ctl_cpr_slip_n = 3'd3;

  wire cpr_cmt_ack;
  wire cpr_valid;
  wire [31:0] cpr_index;
  wire [W*YW-1:0] cpr_xi;
  wire [W*YW-1:0] cpr_xq;
  wire [W*YW-1:0] cpr_yi;
  wire [W*YW-1:0] cpr_yq;
  wire cpr_fb_valid;
  wire [31:0] cpr_fb_index;
  wire [W*YW-1:0] cpr_fb_xi;
  wire [W*YW-1:0] cpr_fb_xq;
  wire [W*YW-1:0] cpr_fb_yi;
  wire [W*YW-1:0] cpr_fb_yq;
  wire cpr_phase_valid;
  wire [PHW-1:0] cpr_phase_x;
  wire [PHW-1:0] cpr_phase_y;
  wire cpr_sts_lock;
  wire [15:0] cpr_sts_slip_count;
  wire cpr_evt_slip;

  sbr_cpr #(
      .P(P)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .foe_valid(foe_valid),
      .foe_index(foe_index),
      .foe_xi(foe_xi),
      .foe_xq(foe_xq),
      .foe_yi(foe_yi),
      .foe_yq(foe_yq),
      .foe_phase(foe_phase),
      .grid_valid(grid_valid),
      .grid_load(grid_load),
      .grid_start(grid_start),
      .grid_frame(grid_frame),
      .grid_swap(grid_swap),
      .grid_conj(grid_conj),
      .grid_quad_x(grid_quad_x),
      .grid_quad_y(grid_quad_y),
      .cmt_valid(cmt_valid),
      .cmt_now(cmt_now),
      .cmt_frame(cmt_frame),
      .cmt_mod(cmt_mod),
      .cpr_cmt_ack(cpr_cmt_ack),
      .seq_cpr_en(seq_cpr_en),
      .ctl_cpr_slip_n(ctl_cpr_slip_n),
      .cpr_valid(cpr_valid),
      .cpr_index(cpr_index),
      .cpr_xi(cpr_xi),
      .cpr_xq(cpr_xq),
      .cpr_yi(cpr_yi),
      .cpr_yq(cpr_yq),
      .cpr_fb_valid(cpr_fb_valid),
      .cpr_fb_index(cpr_fb_index),
      .cpr_fb_xi(cpr_fb_xi),
      .cpr_fb_xq(cpr_fb_xq),
      .cpr_fb_yi(cpr_fb_yi),
      .cpr_fb_yq(cpr_fb_yq),
      .cpr_phase_valid(cpr_phase_valid),
      .cpr_phase_x(cpr_phase_x),
      .cpr_phase_y(cpr_phase_y),
      .cpr_sts_lock(cpr_sts_lock),
      .cpr_sts_slip_count(cpr_sts_slip_count),
      .cpr_evt_slip(cpr_evt_slip)
  );

  function automatic int round_real(real v);
    return (v >= 0.0) ? $rtoi(v + 0.5) : -$rtoi(-v + 0.5);
  endfunction

  function automatic longint sext(longint v, int bits);
    longint m;
    m = v & ((64'sd1 <<< bits) - 1);
    if (m >= (64'sd1 <<< (bits - 1))) m = m - (64'sd1 <<< bits);
    return m;
  endfunction

  function automatic int quadrant(bit neg_i, bit neg_q);
    if (!neg_i && !neg_q) return 0;
    if (neg_i && !neg_q) return 1;
    if (neg_i && neg_q) return 2;
    return 3;
  endfunction

  // pilot sequences from the frame format
  bit pilot_seq[2][252];

  function automatic void make_pilots();
    int seed[2];
    int st, b;
    seed[0] = 'h1234;
    seed[1] = 'h4321;
    for (int p = 0; p < 2; p++) begin
      st = seed[p];
      for (int t = 0; t < 252; t++) begin
        b = ((st >> 14) ^ (st >> 13)) & 1;
        st = ((st << 1) | b) & 'h7fff;
        pilot_seq[p][t] = b;
      end
    end
  endfunction

  function automatic bit codeword_bit(int frame, int k);
    int crc, fb;
    crc = 0;
    for (int t = 15; t >= 0; t--) begin
      fb = ((crc >> 7) ^ (frame >> t)) & 1;
      crc = (crc << 1) & 'hff;
      if (fb) crc = crc ^ 'h07;
    end
    if (k < 16) return (frame >> (15 - k)) & 1;
    return (crc >> (23 - k)) & 1;
  endfunction

  int errors = 0;

  function automatic longint lane(input [W*YW-1:0] bus, int m);
    return sext(bus[m*YW+:YW], YW);
  endfunction

  task automatic fail(string what);
    $display("FAIL at %0t: %s", $time, what);
    errors++;
    if (errors > 10) $fatal(1, "too many mismatches");
  endtask

  cpr_model_check #(
      .P(P)
  ) u_check (
      .clk(clk),
      .rst_n(rst_n),
      .foe_valid(foe_valid),
      .foe_index(foe_index),
      .foe_xi(foe_xi),
      .foe_xq(foe_xq),
      .foe_yi(foe_yi),
      .foe_yq(foe_yq),
      .foe_phase(foe_phase),
      .grid_valid(grid_valid),
      .grid_load(grid_load),
      .grid_start(grid_start),
      .grid_frame(grid_frame),
      .grid_swap(grid_swap),
      .grid_conj(grid_conj),
      .grid_quad_x(grid_quad_x),
      .grid_quad_y(grid_quad_y),
      .cmt_valid(cmt_valid),
      .cmt_now(cmt_now),
      .cmt_frame(cmt_frame),
      .cmt_mod(cmt_mod),
      .seq_cpr_en(seq_cpr_en),
      .ctl_cpr_slip_n(ctl_cpr_slip_n),
      .cpr_cmt_ack(cpr_cmt_ack),
      .cpr_valid(cpr_valid),
      .cpr_index(cpr_index),
      .cpr_xi(cpr_xi),
      .cpr_xq(cpr_xq),
      .cpr_yi(cpr_yi),
      .cpr_yq(cpr_yq),
      .cpr_fb_valid(cpr_fb_valid),
      .cpr_fb_index(cpr_fb_index),
      .cpr_fb_xi(cpr_fb_xi),
      .cpr_fb_xq(cpr_fb_xq),
      .cpr_fb_yi(cpr_fb_yi),
      .cpr_fb_yq(cpr_fb_yq),
      .cpr_phase_valid(cpr_phase_valid),
      .cpr_phase_x(cpr_phase_x),
      .cpr_phase_y(cpr_phase_y),
      .cpr_sts_lock(cpr_sts_lock),
      .cpr_sts_slip_count(cpr_sts_slip_count),
      .cpr_evt_slip(cpr_evt_slip)
  );

  // transmitter and channel
  int seed = 11;
  longint sym_index;
  longint frame_origin;  // index of the first symbol of frame tx_frame0
  int tx_frame0;
  int qam_from_frame;  // frames at or after this number are 16QAM
  real ch_phase[2];
  real ch_step;  // rad per symbol
  real ch_drift;  // rad per symbol on Y alone
  real ch_wiener;  // rad rms per symbol
  real ch_noise;
  bit ch_swap;
  bit ch_conj;
  real gap_prob = 1.0 / W;
  int gap_prob_k = 1000 / W;
  longint jump_index[2];
  real jump_size[2];
  // transmitted symbols for the error count, by index
  int tx_i[2][longint];
  int tx_q[2][longint];
  bit tx_qam[longint];

  function automatic bit frame_is_qam(int f);
    return ((f - qam_from_frame) & 16'hffff) < 16'h8000;
  endfunction

  task automatic tx_symbol(longint i, output real si[2], output real sq[2], output bit qam);
    longint off;
    int pos, f, k, flip;
    real a;
    off = i - frame_origin;
    pos = off & 12'hfff;
    f = (tx_frame0 + (off >>> 12)) & 16'hffff;
    qam = frame_is_qam(f);
    for (int p = 0; p < 2; p++) begin
      if (pos < 64 || pos % 32 == 0) begin
        a = qam ? 486.0 : 362.0;
        if (pos >= 64) begin
          k = (pos - 64) / 32;
          flip = (k < 24) ? codeword_bit(f, k) : 0;
          si[p] = (pilot_seq[p][2*k] ^ flip) ? -a : a;
          sq[p] = (pilot_seq[p][2*k+1] ^ flip) ? -a : a;
        end else begin
          si[p] = $urandom_range(0, 1) ? a : -a;
          sq[p] = $urandom_range(0, 1) ? a : -a;
        end
      end else if (qam) begin
        si[p] = ($urandom_range(0, 1) ? 162.0 : 486.0) * ($urandom_range(0, 1) ? 1.0 : -1.0);
        sq[p] = ($urandom_range(0, 1) ? 162.0 : 486.0) * ($urandom_range(0, 1) ? 1.0 : -1.0);
      end else begin
        si[p] = $urandom_range(0, 1) ? 362.0 : -362.0;
        sq[p] = $urandom_range(0, 1) ? 362.0 : -362.0;
      end
    end
  endtask

  function automatic longint clamp12(real v);
    int r;
    r = round_real(v);
    if (r > 2047) r = 2047;
    if (r < -2047) r = -2047;
    return r;
  endfunction

  task automatic make_beat();
    real si[2], sq[2], ri, rq, ci, cq, ang, walk;
    bit qam;
    int lp;
    for (int m = 0; m < nlanes; m++) begin
      tx_symbol(sym_index + m, si, sq, qam);
      // one laser, so both polarizations take the same phase walk
      walk = ch_step + ch_wiener * $dist_normal(seed, 0, 1000) / 1000.0;
      tx_qam[sym_index+m] = qam;
      for (int p = 0; p < npol; p++) begin
        // what the unit should output on lane p after swap and conjugation
        lp = ch_swap ? 1 - p : p;
        tx_i[p][sym_index+m] = round_real(si[lp]);
        tx_q[p][sym_index+m] = round_real(ch_conj ? -sq[lp] : sq[lp]);
        ci = si[lp];
        cq = ch_conj ? -sq[lp] : sq[lp];
        ch_phase[p] += walk;
        if (p == 1) ch_phase[p] += ch_drift;
        if (sym_index + m == jump_index[p]) ch_phase[p] += jump_size[p];
        ang = ch_phase[p];
        ri = ci * $cos(ang) - cq * $sin(ang) + ch_noise * $dist_normal(seed, 0, 1000) / 1000.0;
        rq = ci * $sin(ang) + cq * $cos(ang) + ch_noise * $dist_normal(seed, 0, 1000) / 1000.0;
        if (p == 0) begin
          foe_xi[m*YW+:YW] = clamp12(ri);
          foe_xq[m*YW+:YW] = clamp12(rq);
        end else begin
          foe_yi[m*YW+:YW] = clamp12(ri);
          foe_yq[m*YW+:YW] = clamp12(rq);
        end
      end
      foe_phase[m*PHW+:PHW] = $urandom_range(0, 65535);
    end
    foe_index = sym_index[31:0];
    sym_index += W;
  endtask

  // symbol errors on the dut output
  longint err_count[2];
  longint err_total;
  bit err_on;

  function automatic int decide(longint v, bit qam);
    longint a;
    if (!qam) return (v < 0) ? -362 : 362;
    a = (v < 0) ? -v : v;
    return ((v < 0) ? -1 : 1) * ((a >= 324) ? 486 : 162);
  endfunction

  always @(posedge clk) begin
    if (rst_n && err_on && cpr_valid) begin
      for (int m = 0; m < nlanes; m++) begin
        longint i;
        i = cpr_index + m;
        for (int p = 0; p < npol; p++) begin
          if (!tx_i[p].exists(i)) continue;
          if (decide(lane(p ? cpr_yi : cpr_xi, m), tx_qam[i]) != tx_i[p][i] ||
              decide(lane(p ? cpr_yq : cpr_xq, m), tx_qam[i]) != tx_q[p][i])
            err_count[p]++;
        end
        err_total++;
      end
    end
  end

  // the frame synchronizer's view: quadrant of the output pilots against the known ones
  int seen_quad[2];

  always @(posedge clk) begin
    if (rst_n && cpr_valid) begin
      for (int m = 0; m < nlanes; m++) begin
        longint i, off;
        int pos;
        i = cpr_index + m;
        off = i - frame_origin;
        pos = off & 12'hfff;
        if (pos >= 64 && pos % 32 == 0 && tx_i[0].exists(i)) begin
          for (int p = 0; p < npol; p++)
            seen_quad[p] = (quadrant(lane(p ? cpr_yi : cpr_xi, m) < 0, lane(p ? cpr_yq : cpr_xq, m) < 0) -
                            quadrant(tx_i[p][i] < 0, tx_q[p][i] < 0)) & 3;
        end
      end
    end
  end

  // moves of the Y offset across a multiple of a quarter turn, seen as its low bits passing 7 and 0
  int offset_wraps;
  reg [2:0] offset_seen;

  always @(posedge clk) begin
    if (rst_n && err_on && dut.offset_y[2:0] != offset_seen &&
        ((dut.offset_y[2:0] == 3'd0 && offset_seen == 3'd7) || (dut.offset_y[2:0] == 3'd7 && offset_seen == 3'd0)))
      offset_wraps++;
    offset_seen <= dut.offset_y[2:0];
  end

  // windows of a beat that follow an offset move by the 64th window of that beat, which are
  // measured against the offset before the move
  int after_move;

  always @(posedge clk) begin
    if (rst_n && seq_cpr_en && dut.u_unwrap.close && dut.u_unwrap.offset_c != dut.u_unwrap.offset_q)
      after_move += int'(dut.u_unwrap.offset_count_c);
  end

  // offset state against the model after every edge, because the outputs show a difference only
  // when it changes a later move
  import "DPI-C" function int cpr_dpi_offset(input int which);

  always @(negedge clk) begin
    if (rst_n && (int'(dut.u_unwrap.offset_q) != cpr_dpi_offset(0) ||
                  int'($signed(dut.u_unwrap.offset_acc)) != cpr_dpi_offset(1) ||
                  int'(dut.u_unwrap.offset_count) != cpr_dpi_offset(2)))
      fail($sformatf("offset state (%0d, %0d, %0d), model (%0d, %0d, %0d)", dut.u_unwrap.offset_q,
                     $signed(dut.u_unwrap.offset_acc), dut.u_unwrap.offset_count, cpr_dpi_offset(0),
                     cpr_dpi_offset(1), cpr_dpi_offset(2)));
  end

  // cycles with a slip event
  int evt_cycles;

  always @(posedge clk) begin
    if (rst_n && err_on && cpr_evt_slip) evt_cycles++;
  end

  // sequences
  task automatic tick();
    @(posedge clk);
    @(negedge clk);
    foe_valid = 1'b0;
    grid_load = 1'b0;
    cmt_valid = 1'b0;
    cmt_now = 1'b0;
  endtask

  // durations are given for P = 8 and scaled to the same number of symbols
  task automatic run_traffic(int cycles);
    int scaled;
    scaled = (cycles * 8 + P - 1) / P;
    for (int i = 0; i < scaled; i++) begin
      if ($urandom_range(0, 999) >= gap_prob * 1000) begin
        make_beat();
        foe_valid = 1'b1;
      end
      tick();
    end
  endtask

  // let the beats derotated before a change leave the unit
  task automatic settle();
    int keep;
    keep = gap_prob_k;
    for (int i = 0; i < OUT_LAT + 8; i++) begin
      if ($urandom_range(0, 999) >= keep) begin
        make_beat();
        foe_valid = 1'b1;
      end
      tick();
    end
  endtask

  task automatic do_reset(int hold);
    @(negedge clk);
    rst_n = 1'b0;
    foe_valid = 1'b0;
    repeat (hold) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic publish_grid();
    longint cur;
    int f;
    cur = sym_index - frame_origin;
    f = (tx_frame0 + (cur >>> 12)) & 16'hffff;
    grid_start = (frame_origin + ((cur >>> 12) << 12)) & 32'hffffffff;
    grid_frame = f[15:0];
    grid_swap = ch_swap;
    grid_conj = ch_conj;
    grid_quad_x = seen_quad[0][1:0];
    grid_quad_y = seen_quad[1][1:0];
    grid_valid = 1'b1;
    grid_load = 1'b1;
    $display("grid at index %0d: start %0d frame %0d swap %0d conj %0d quad (%0d,%0d)", sym_index,
             grid_start, grid_frame, grid_swap, grid_conj, grid_quad_x, grid_quad_y);
    tick();
  endtask

  // the frame is lost while the offset learns a new polarization difference, then found again
  task automatic relearn();
    grid_valid = 1'b0;
    run_traffic(700);
    publish_grid();
    settle();
  endtask

  // the difference drifts by two coarse steps, so the offset moves across 7.5 and a multiple of
  // a quarter turn with the grid loaded, with no symbol error and no slip
  task automatic drift_across(string name);
    int slips;
    slips = cpr_sts_slip_count;
    offset_wraps = 0;
    ch_drift = 2.0 * (PI / 16.0) / 8192.0;
    measure(name, 1000, 0.0);
    ch_drift = 0.0;
    if (offset_wraps == 0) fail($sformatf("%s: the offset did not pass between 7 and 0", name));
    if (cpr_sts_slip_count != slips) fail($sformatf("%s: %0d slips counted", name, cpr_sts_slip_count - slips));
  endtask

  // a quarter turn on X from the start of a window, with the N = 7 run decided span cycles after
  // the beat holding the first symbol of that window
  task automatic slip_with_span(string name, int span, int max_span);
    longint start, pilot_at, first;
    int pos, beats, late, slips;
    start = ((sym_index >> 5) + 12) << 5;
    pos = (start + 8 - frame_origin) & 12'hfff;
    while (pos < 64 || pos > 4096 - 7 * 32) begin
      start += 32;
      pos = (start + 8 - frame_origin) & 12'hfff;
    end
    pilot_at = start + 8 + 6 * 32;
    jump_index[0] = start;
    jump_size[0] = PI / 2.0;
    slips = cpr_sts_slip_count;
    err_count[0] = 0;
    err_count[1] = 0;
    err_total = 0;
    err_on = 1;
    while (sym_index + W <= start) begin
      if ($urandom_range(0, 999) >= gap_prob_k) begin
        make_beat();
        foe_valid = 1'b1;
      end
      tick();
    end
    first = sym_index;
    make_beat();
    foe_valid = 1'b1;
    tick();
    beats = (pilot_at - first) / W;
    repeat (span - beats) tick();
    repeat (beats) begin
      make_beat();
      foe_valid = 1'b1;
      tick();
    end
    run_traffic(200);
    err_on = 0;
    // beyond the limit the symbols of the first beat from the window start stay turned
    late = (span > max_span) ? first + W - start : 0;
    $display("%s: span %0d cycles (limit %0d), symbol errors x %0d y %0d, slips %0d", name, span, max_span,
             err_count[0], err_count[1], cpr_sts_slip_count);
    if (err_count[0] != late || err_count[1] != 0)
      fail($sformatf("%s: symbol errors x %0d y %0d, expected %0d and 0", name, err_count[0], err_count[1], late));
    if (cpr_sts_slip_count != slips + 1) fail($sformatf("%s: %0d slips counted", name, cpr_sts_slip_count - slips));
  endtask

  task automatic measure(string name, int cycles, real max_ser);
    real ser;
    err_count[0] = 0;
    err_count[1] = 0;
    err_total = 0;
    err_on = 1;
    run_traffic(cycles);
    err_on = 0;
    ser = real'(err_count[0] + err_count[1]) / (2.0 * err_total);
    $display("%s: %0d symbols per polarization, symbol errors x %0d y %0d, lock %0d, slips %0d", name,
             err_total, err_count[0], err_count[1], cpr_sts_lock, cpr_sts_slip_count);
    if (ser > max_ser) fail($sformatf("%s: symbol error rate %g above %g", name, ser, max_ser));
  endtask

  initial begin
    make_pilots();
    sym_index = 64'd4000;
    frame_origin = 64'd1000 + 4096 * 3;
    tx_frame0 = 16'hfff0;
    qam_from_frame = 16'h7000;
    ch_phase[0] = 0.3;
    ch_phase[1] = -2.0;
    ch_step = 0.0;
    ch_drift = 0.0;
    ch_wiener = 0.004;
    ch_noise = 36.0;
    ch_swap = 0;
    ch_conj = 0;
    jump_index[0] = -1;
    jump_index[1] = -1;
    do_reset(3);
    cmt_now = 1'b1;
    cmt_mod = 1'b0;
    seq_cpr_en = 1'b1;
    tick();

    // blind: constant phase and phase noise, unwrap only
    run_traffic(1500);
    if (!cpr_sts_lock) fail("no lock on QPSK");

    // grid with the quadrant seen on the output
    publish_grid();
    settle();
    measure("QPSK after quadrant load", 1500, 0.0);

    // a quarter-turn jump at a window boundary on X, then on Y; the pilots find it and the
    // symbols already derotated are turned back in the hold buffer
    jump_index[0] = ((sym_index >> 5) + 40) << 5;
    jump_size[0] = PI / 2.0;
    jump_index[1] = ((sym_index >> 5) + 80) << 5;
    jump_size[1] = -PI / 2.0;
    measure("QPSK across two slips", 1000, 0.0);
    if (cpr_sts_slip_count != 2) fail($sformatf("slips counted %0d, expected 2", cpr_sts_slip_count));

    // residual frequency, so that the quadrant counter steps
    ch_step = 2.0 * PI * 4.0e6 / 30.72e9;
    measure("QPSK with 4 MHz residual", 3000, 0.0);
    ch_step = 0.0;

    // scheduled switch to 16QAM two frames ahead
    ch_noise = 12.0;
    begin
      longint cur;
      int f;
      cur = sym_index - frame_origin;
      f = (tx_frame0 + (cur >>> 12) + 2) & 16'hffff;
      qam_from_frame = f;
      cmt_frame = f[15:0];
      cmt_mod = 1'b1;
      cmt_valid = 1'b1;
      tick();
    end
    run_traffic(1400);
    measure("16QAM", 2000, 1.0e-3);

    // enable low for a while, then back
    seq_cpr_en = 1'b0;
    run_traffic(200);
    seq_cpr_en = 1'b1;
    run_traffic(800);

    // reset in mid-traffic, then a swapped and conjugated link at P of this build
    run_traffic(7);
    do_reset(2);
    grid_valid = 1'b0;
    cmt_now = 1'b1;
    cmt_mod = 1'b0;
    ch_noise = 36.0;
    qam_from_frame = 16'h7000;
    ch_swap = 1;
    ch_conj = 1;
    ch_wiener = 0.006;
    // a beat in the first cycle after reset
    make_beat();
    foe_valid = 1'b1;
    tick();
    run_traffic(1500);
    publish_grid();
    settle();
    measure("QPSK swapped and conjugated", 1500, 0.0);
    ctl_cpr_slip_n = 3'd5;
    jump_index[1] = ((sym_index >> 5) + 30) << 5;
    jump_size[1] = PI;
    measure("QPSK across a half-turn slip", 1000, 0.0);
    if (cpr_sts_slip_count != 1) fail($sformatf("slips counted %0d, expected 1", cpr_sts_slip_count));

    // Y set 6.9 coarse steps on from X, then a slow drift across the offset 7/0 boundary
    ch_phase[1] = ch_phase[0] + 6.9 * PI / 16.0;
    relearn();
    drift_across("QPSK with the difference drifting across the offset boundary");

    // the link swapped in traffic turns the difference to about -8.9 steps, 7.1 modulo 8, and the
    // drift then crosses the boundary again
    begin
      real swap_phase;
      ch_swap = !ch_swap;
      swap_phase = ch_phase[0];
      ch_phase[0] = ch_phase[1];
      ch_phase[1] = swap_phase;
    end
    relearn();
    drift_across("QPSK after a swap in traffic");

    // the same for a conjugation of the link
    ch_conj = !ch_conj;
    ch_phase[0] = -ch_phase[0];
    ch_phase[1] = -ch_phase[1];
    relearn();
    drift_across("QPSK after a conjugation in traffic");

    // both outputs turned in the same window, as by a wrong step of the shared unwrap counter: two
    // declarations in one cycle count two slips and raise one event
    begin
      int slips;
      slips = cpr_sts_slip_count;
      evt_cycles = 0;
      jump_index[0] = ((sym_index >> 5) + 30) << 5;
      jump_index[1] = jump_index[0];
      jump_size[0] = PI / 2.0;
      jump_size[1] = PI / 2.0;
      measure("QPSK with both outputs turned at once", 800, 0.0);
      if (cpr_sts_slip_count != slips + 2 || evt_cycles != 1)
        fail($sformatf("joint turn: %0d slips in %0d event cycles, expected 2 in 1", cpr_sts_slip_count - slips,
                       evt_cycles));
    end

    // N = 7 with the valid gaps at the hold-buffer limit and one cycle beyond it
    ctl_cpr_slip_n = 3'd7;
    slip_with_span("QPSK N = 7 run at the hold limit", HOLD - 1, HOLD - 1);
    slip_with_span("QPSK N = 7 run beyond the hold limit", HOLD, HOLD - 1);
    ctl_cpr_slip_n = 3'd5;

    // reset in mid-traffic with the offset state away from zero
    $display("before reset: offset %0d, accumulator %0d, windows %0d", dut.u_unwrap.offset_q,
             $signed(dut.u_unwrap.offset_acc), dut.u_unwrap.offset_count);
    if (dut.u_unwrap.offset_q == 0 || dut.u_unwrap.offset_count == 0) fail("offset state at zero before the reset");
    run_traffic(5);
    do_reset(2);
    grid_valid = 1'b0;
    if (dut.u_unwrap.offset_q != 0 || dut.u_unwrap.offset_acc != 0 || dut.u_unwrap.offset_count != 0)
      fail("offset state not cleared by reset");
    make_beat();
    foe_valid = 1'b1;
    tick();
    run_traffic(700);
    publish_grid();
    settle();
    measure("QPSK after a reset in traffic", 600, 0.0);

    run_traffic(40);
    $display("windows after an offset move in their beat %0d", after_move);
    if (P >= 32 && after_move == 0) fail("no window followed an offset move in its beat");
    $display("beats checked %0d, reports checked %0d, errors %0d", u_check.beats_checked, u_check.reports_checked,
             errors + u_check.errors);
    if (errors != 0 || u_check.errors != 0) $fatal(1, "cpr test failed");
    $display("TEST PASSED");
    $finish;
  end

endmodule
