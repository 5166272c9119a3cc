`timescale 1ns / 1ps
`include "sbr_defs.vh"

module tb;

  parameter P = 8;
  localparam W = P + 1;
  localparam YW = `SBR_YW;
  localparam PHW = `SBR_PHW;
  localparam FW = `SBR_FREQ_W;
  localparam LAT = 7;
  localparam real PI = 3.14159265358979323846;
  localparam real BAUD = 30.72e9;
  localparam REPORT_LOG2 = (P >= 64) ? 2 : ((P >= 32) ? 1 : 0);

  // loop bounds kept in variables so that the simulator does not unroll the model
  int nlanes = W;
  int npol = 2;
  int niter = 16;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #1 clk = ~clk;

  reg eq_valid = 1'b0;
  reg [31:0] eq_index = 32'd0;
  reg [W*YW-1:0] eq_xi = '0;
  reg [W*YW-1:0] eq_xq = '0;
  reg [W*YW-1:0] eq_yi = '0;
  reg [W*YW-1:0] eq_yq = '0;
  reg cpr_phase_valid = 1'b0;
  reg [PHW-1:0] cpr_phase_x = '0;
  reg [PHW-1:0] cpr_phase_y = '0;
  reg seq_foe_go = 1'b0;
  reg seq_foe_fine_en = 1'b0;
  reg [4:0] ctl_foe_log2n = 5'd10;
  reg [3:0] ctl_foe_fine_shift = 4'd2;

  wire foe_valid;
  wire [31:0] foe_index;
  wire [W*YW-1:0] foe_xi;
  wire [W*YW-1:0] foe_xq;
  wire [W*YW-1:0] foe_yi;
  wire [W*YW-1:0] foe_yq;
  wire [W*PHW-1:0] foe_phase;
  wire [FW-1:0] foe_sts_freq;
  wire foe_sts_coarse_done;

  sbr_foe #(
      .P(P)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .eq_valid(eq_valid),
      .eq_index(eq_index),
      .eq_xi(eq_xi),
      .eq_xq(eq_xq),
      .eq_yi(eq_yi),
      .eq_yq(eq_yq),
      .cpr_phase_valid(cpr_phase_valid),
      .cpr_phase_x(cpr_phase_x),
      .cpr_phase_y(cpr_phase_y),
      .seq_foe_go(seq_foe_go),
      .seq_foe_fine_en(seq_foe_fine_en),
      .ctl_foe_log2n(ctl_foe_log2n),
      .ctl_foe_fine_shift(ctl_foe_fine_shift),
      .foe_valid(foe_valid),
      .foe_index(foe_index),
      .foe_xi(foe_xi),
      .foe_xq(foe_xq),
      .foe_yi(foe_yi),
      .foe_yq(foe_yq),
      .foe_phase(foe_phase),
      .foe_sts_freq(foe_sts_freq),
      .foe_sts_coarse_done(foe_sts_coarse_done)
  );

  // reference arithmetic
  function automatic longint rshift(longint v, int s);
    return v >>> s;
  endfunction

  function automatic void cmul(input longint ar, input longint ai, input longint br, input longint bi,
                               input int shift, input int ow, output longint pr, output longint pi);
    longint re;
    longint im;
    longint lim;
    re = ar * br - ai * bi;
    im = ar * bi + ai * br;
    if (shift > 0) begin
      re = (re + (64'sd1 <<< (shift - 1))) >>> shift;
      im = (im + (64'sd1 <<< (shift - 1))) >>> shift;
    end
    lim = (64'sd1 <<< (ow - 1)) - 1;
    pr = (re > lim) ? lim : ((re < -lim) ? -lim : re);
    pi = (im > lim) ? lim : ((im < -lim) ? -lim : im);
  endfunction

  function automatic int round_real(real v);
    return (v >= 0.0) ? $rtoi(v + 0.5) : -$rtoi(-v + 0.5);
  endfunction

  // shared table: 10-bit index, centre of the step, amplitude 2047
  function automatic void table_cs(input int phase16, output longint c, output longint s);
    real ang;
    ang = ((phase16 >> 6) + 0.5) * 2.0 * PI / 1024.0;
    c = round_real(2047.0 * $cos(ang));
    s = round_real(2047.0 * $sin(ang));
  endfunction

  function automatic longint sext(longint v, int bits);
    longint m;
    m = v & ((64'sd1 <<< bits) - 1);
    if (m >= (64'sd1 <<< (bits - 1))) m = m - (64'sd1 <<< bits);
    return m;
  endfunction

  function automatic longint cordic_angle(longint x0, longint y0);
    longint x, y, z, xn, yn;
    longint atan_tab[16];
    atan_tab = '{2097152, 1238021, 654136, 332050, 166669, 83416, 41718, 20860, 10430, 5215,
                 2608, 1304, 652, 326, 163, 81};
    if (x0 >= 0) begin
      x = x0; y = y0; z = 0;
    end else if (y0 >= 0) begin
      x = y0; y = -x0; z = 64'sd1 <<< 22;
    end else begin
      x = -y0; y = x0; z = -(64'sd1 <<< 22);
    end
    for (int i = 0; i < niter; i++) begin
      if (y >= 0) begin
        xn = x + (y >>> i); yn = y - (x >>> i); z = z + atan_tab[i];
      end else begin
        xn = x - (y >>> i); yn = y + (x >>> i); z = z - atan_tab[i];
      end
      x = xn; y = yn;
    end
    return z;
  endfunction

  function automatic int clog2i(int v);
    int r;
    r = 0;
    while ((1 << r) < v) r++;
    return r;
  endfunction

  // reference state
  localparam COARSE_DELAY = 34;  // plus clog2(2W), from the last beat to the new word
  int coarse_delay = COARSE_DELAY + clog2i(2 * W);

  longint m_freq;  // value during the current cycle
  longint m_freq_hist[0:3];
  longint m_base;
  bit m_done;
  // estimator
  bit e_armed, e_running, e_busy;
  longint e_count, e_nsym, e_shift;
  longint e_acc_re, e_acc_im;
  longint e_prev[4];
  longint e_write_cycle;
  longint e_write_value;
  bit e_write_pending;
  // fine
  bit f_have_prev;
  longint f_prev_x, f_prev_y;
  bit f_upd_pending;
  longint f_upd_value;

  // expected outputs
  typedef struct {
    longint cycle;
    longint index;
    longint xi[W];
    longint xq[W];
    longint yi[W];
    longint yq[W];
    longint ph[W];
  } beat_t;
  beat_t expq[$];

  longint cycle = 0;
  bit model_on = 0;
  int errors = 0;
  int beats_checked = 0;

  task automatic model_reset();
    m_freq = 0;
    for (int i = 0; i < 4; i++) m_freq_hist[i] = 0;
    m_base = 0;
    m_done = 0;
    e_armed = 0; e_running = 0; e_busy = 0;
    e_count = 0; e_nsym = 0; e_shift = 0;
    e_acc_re = 0; e_acc_im = 0;
    for (int i = 0; i < 4; i++) e_prev[i] = 0;
    e_write_pending = 0;
    f_have_prev = 0;
    f_upd_pending = 0;
    expq.delete();
  endtask

  function automatic longint lane(input [W*YW-1:0] bus, int m);
    return sext(bus[m*YW+:YW], YW);
  endfunction

  // one model step per cycle, called with the inputs of this cycle
  task automatic model_step();
    longint fu;
    longint next_freq;
    bit next_done;
    beat_t b;
    longint ph24, c, s, pr, pi;
    longint cur[4], old[4];
    longint z1r, z1i, z2r, z2i, z4r, z4i;
    longint rem;
    bit take_fine;
    longint dx, dy, e, step;

    fu = m_freq_hist[1];  // value two cycles ago
    next_freq = m_freq;
    next_done = m_done;

    // derotation
    if (eq_valid) begin
      b.cycle = cycle + LAT;
      b.index = eq_index;
      for (int m = 0; m < nlanes; m++) begin
        ph24 = (m_base + m * fu) & 24'hffffff;
        b.ph[m] = ph24 >> 8;
        table_cs(b.ph[m], c, s);
        cmul(lane(eq_xi, m), lane(eq_xq, m), c, -s, 11, 12, pr, pi);
        b.xi[m] = pr; b.xq[m] = pi;
        cmul(lane(eq_yi, m), lane(eq_yq, m), c, -s, 11, 12, pr, pi);
        b.yi[m] = pr; b.yq[m] = pi;
      end
      expq.push_back(b);
      m_base = (m_base + W * fu) & 24'hffffff;
    end

    // coarse estimator
    if (seq_foe_go) begin
      int l;
      l = (ctl_foe_log2n > 16) ? 16 : ctl_foe_log2n;
      e_armed = 1; e_running = 0; e_busy = 1; e_count = 0;
      e_nsym = 1 << l; e_shift = (l > 7) ? l - 7 : 0;
      e_acc_re = 0; e_acc_im = 0; e_write_pending = 0;
      next_done = 0;
    end else if (eq_valid && (e_armed || e_running)) begin
      if (e_armed) e_count = 0;
      rem = e_nsym - e_count;
      for (int m = 0; m < nlanes; m++) begin
        cur[0] = lane(eq_xi, m); cur[1] = lane(eq_xq, m);
        cur[2] = lane(eq_yi, m); cur[3] = lane(eq_yq, m);
        if (m == 0) old = e_prev;
        else begin
          old[0] = lane(eq_xi, m - 1); old[1] = lane(eq_xq, m - 1);
          old[2] = lane(eq_yi, m - 1); old[3] = lane(eq_yq, m - 1);
        end
        if (m < rem) begin
          for (int p = 0; p < npol; p++) begin
            cmul(cur[2*p], cur[2*p+1], old[2*p], -old[2*p+1], 6, 15, z1r, z1i);
            cmul(z1r, z1i, z1r, z1i, 12, 15, z2r, z2i);
            cmul(z2r, z2i, z2r, z2i, 12, 17, z4r, z4i);
            e_acc_re += z4r;
            e_acc_im += z4i;
          end
        end
      end
      e_armed = 0;
      e_count += W;
      if (e_count >= e_nsym) begin
        e_running = 0;
        e_write_pending = 1;
        e_write_cycle = cycle + coarse_delay - 1;
        e_write_value = sext(cordic_angle(sext(e_acc_re >>> e_shift, 27),
                                          sext(e_acc_im >>> e_shift, 27)) >>> 2, 24);
      end else begin
        e_running = 1;
      end
    end
    if (eq_valid) begin
      e_prev[0] = lane(eq_xi, W - 1); e_prev[1] = lane(eq_xq, W - 1);
      e_prev[2] = lane(eq_yi, W - 1); e_prev[3] = lane(eq_yq, W - 1);
    end

    // frequency word
    if (!seq_foe_go && e_write_pending && cycle == e_write_cycle) begin
      next_freq = e_write_value;
      next_done = 1;
      e_write_pending = 0;
      e_busy = 0;
      f_upd_pending = 0;
    end else if (!seq_foe_go && f_upd_pending && !e_busy) begin
      next_freq = sext(m_freq + f_upd_value, 24);
    end
    f_upd_pending = 0;

    // fine tracking report
    take_fine = cpr_phase_valid && seq_foe_fine_en && !e_busy && !seq_foe_go;
    if (!seq_foe_fine_en || e_busy || seq_foe_go) begin
      f_have_prev = 0;
    end else if (take_fine) begin
      if (f_have_prev) begin
        dx = sext(cpr_phase_x - f_prev_x, 16);
        dy = sext(cpr_phase_y - f_prev_y, 16);
        e = dx + dy;
        step = (e <<< (2 - REPORT_LOG2)) >>> ctl_foe_fine_shift;
        f_upd_pending = 1;
        f_upd_value = step;
      end
      f_prev_x = cpr_phase_x;
      f_prev_y = cpr_phase_y;
      f_have_prev = 1;
    end

    for (int i = 3; i > 0; i--) m_freq_hist[i] = m_freq_hist[i-1];
    m_freq_hist[0] = m_freq;
    m_freq = next_freq;
    m_done = next_done;
  endtask

  // checks after the edge
  task automatic check_outputs();
    beat_t b;
    if (sext(foe_sts_freq, 24) != m_freq) begin
      $display("FAIL cycle %0d: freq expected %0d seen %0d", cycle, m_freq, sext(foe_sts_freq, 24));
      errors++;
    end
    if (foe_sts_coarse_done !== m_done) begin
      $display("FAIL cycle %0d: coarse_done expected %0d seen %0d", cycle, m_done, foe_sts_coarse_done);
      errors++;
    end
    if (expq.size() > 0 && expq[0].cycle == cycle) begin
      b = expq.pop_front();
      if (!foe_valid || foe_index !== b.index[31:0]) begin
        $display("FAIL cycle %0d: beat index %0d expected, valid %0d index %0d", cycle, b.index,
                 foe_valid, foe_index);
        errors++;
      end
      for (int m = 0; m < nlanes; m++) begin
        if (sext(foe_xi[m*YW+:YW], YW) != b.xi[m] || sext(foe_xq[m*YW+:YW], YW) != b.xq[m] ||
            sext(foe_yi[m*YW+:YW], YW) != b.yi[m] || sext(foe_yq[m*YW+:YW], YW) != b.yq[m] ||
            foe_phase[m*PHW+:PHW] != b.ph[m]) begin
          $display("FAIL cycle %0d index %0d lane %0d: expected x (%0d,%0d) y (%0d,%0d) ph %0d, seen x (%0d,%0d) y (%0d,%0d) ph %0d",
                   cycle, b.index, m, b.xi[m], b.xq[m], b.yi[m], b.yq[m], b.ph[m],
                   sext(foe_xi[m*YW+:YW], YW), sext(foe_xq[m*YW+:YW], YW),
                   sext(foe_yi[m*YW+:YW], YW), sext(foe_yq[m*YW+:YW], YW), foe_phase[m*PHW+:PHW]);
          errors++;
        end
      end
      beats_checked++;
    end else if (foe_valid) begin
      $display("FAIL cycle %0d: unexpected output beat", cycle);
      errors++;
    end
    if (errors > 10) $fatal(1, "too many mismatches");
  endtask

  // channel
  real ch_omega;  // rad per symbol
  real ch_phase;
  real ch_noise;  // standard deviation per component
  bit ch_qam;
  int seed = 7;
  longint sym_index = 0;
  real gap_prob = 0.11;

  function automatic longint clamp12(real v);
    int r;
    r = round_real(v);
    if (r > 2047) r = 2047;
    if (r < -2047) r = -2047;
    return r;
  endfunction

  function automatic real level();
    int u;
    u = $urandom_range(0, 1);
    if (ch_qam) return ($urandom_range(0, 1) ? 1.0 : 3.0) * 512.0 / $sqrt(10.0) * (u ? 1.0 : -1.0);
    return 512.0 / $sqrt(2.0) * (u ? 1.0 : -1.0);
  endfunction

  task automatic make_beat();
    real si, sq, ang, ri, rq;
    for (int m = 0; m < nlanes; m++) begin
      ang = ch_phase + ch_omega * (sym_index + m);
      for (int p = 0; p < npol; p++) begin
        si = level();
        sq = level();
        ri = si * $cos(ang) - sq * $sin(ang) + ch_noise * $dist_normal(seed, 0, 1000) / 1000.0;
        rq = si * $sin(ang) + sq * $cos(ang) + ch_noise * $dist_normal(seed, 0, 1000) / 1000.0;
        if (p == 0) begin
          eq_xi[m*YW+:YW] = clamp12(ri);
          eq_xq[m*YW+:YW] = clamp12(rq);
        end else begin
          eq_yi[m*YW+:YW] = clamp12(ri);
          eq_yq[m*YW+:YW] = clamp12(rq);
        end
      end
    end
    eq_index = sym_index[31:0];
    sym_index += W;
  endtask

  // model and checks run once per edge, on the inputs and outputs of the cycle that ends
  always @(posedge clk) begin
    if (rst_n && model_on) begin
      check_outputs();
      model_step();
      cycle++;
    end
  end

  // one clock: inputs were set before the call
  task automatic tick();
    @(posedge clk);
    @(negedge clk);
    eq_valid = 1'b0;
    seq_foe_go = 1'b0;
    cpr_phase_valid = 1'b0;
  endtask

  task automatic run_traffic(int cycles);
    for (int i = 0; i < cycles; i++) begin
      if ($urandom_range(0, 999) >= gap_prob * 1000) begin
        make_beat();
        eq_valid = 1'b1;
      end
      tick();
    end
  endtask

  task automatic do_reset();
    @(negedge clk);
    rst_n = 1'b0;
    model_on = 0;
    eq_valid = 1'b0;
    repeat (3) @(negedge clk);
    model_reset();
    cycle = 0;
    rst_n = 1'b1;
    model_on = 1;
  endtask

  // coarse estimate and its error against the true offset
  real worst_err_hz = 0.0;

  task automatic coarse_case(real f_hz, bit qam, real noise, int log2n, real tol_hz);
    real est_hz, err;
    ch_omega = 2.0 * PI * f_hz / BAUD;
    ch_qam = qam;
    ch_noise = noise;
    ctl_foe_log2n = log2n[4:0];
    seq_foe_go = 1'b1;
    tick();
    while (!foe_sts_coarse_done) run_traffic(1);
    run_traffic(4);
    est_hz = sext(foe_sts_freq, 24) * BAUD / 16777216.0;
    err = est_hz - f_hz;
    if (err < 0) err = -err;
    $display("coarse: offset %0.3f GHz %s N=2^%0d noise %0.1f -> estimate %0.4f GHz, error %0.3f MHz",
             f_hz / 1e9, qam ? "16QAM" : "QPSK", log2n, noise, est_hz / 1e9, err / 1e6);
    if (err > tol_hz) begin
      $display("FAIL coarse error %0.3f MHz above %0.3f MHz", err / 1e6, tol_hz / 1e6);
      errors++;
    end
  endtask

  // closed loop: a stand-in carrier phase unit reports the residual phase every 32R symbols
  task automatic fine_case(real f_hz, int reports, real tol_hz);
    real res, acc_x, acc_y, err;
    longint since;
    ch_omega = 2.0 * PI * f_hz / BAUD;
    seq_foe_fine_en = 1'b1;
    acc_x = 0.3;
    acc_y = -1.1;
    since = 0;
    for (int r = 0; r < reports;) begin
      if ($urandom_range(0, 999) >= gap_prob * 1000) begin
        make_beat();
        eq_valid = 1'b1;
        since += W;
      end
      if (since >= (32 << REPORT_LOG2)) begin
        res = ch_omega - 2.0 * PI * sext(foe_sts_freq, 24) / 16777216.0;
        acc_x += res * (32 << REPORT_LOG2) + 0.004 * $dist_normal(seed, 0, 1000) / 1000.0;
        acc_y += res * (32 << REPORT_LOG2) + 0.004 * $dist_normal(seed, 0, 1000) / 1000.0;
        cpr_phase_x = round_real(acc_x / (2.0 * PI) * 65536.0) & 16'hffff;
        cpr_phase_y = round_real(acc_y / (2.0 * PI) * 65536.0) & 16'hffff;
        cpr_phase_valid = 1'b1;
        since = 0;
        r++;
      end
      tick();
    end
    err = sext(foe_sts_freq, 24) * BAUD / 16777216.0 - f_hz;
    if (err < 0) err = -err;
    $display("fine: offset %0.3f GHz, after %0d reports error %0.3f MHz", f_hz / 1e9, reports, err / 1e6);
    if (err > tol_hz) begin
      $display("FAIL fine error %0.3f MHz above %0.3f MHz", err / 1e6, tol_hz / 1e6);
      errors++;
    end
    seq_foe_fine_en = 1'b0;
    tick();
  endtask

  initial begin
    ch_omega = 0.0;
    ch_phase = 0.4;
    ch_noise = 20.0;
    ch_qam = 0;
    model_reset();
    do_reset();
    run_traffic(40);

    // coarse estimates, QPSK at about 20 dB Es/N0
    coarse_case(0.0, 0, 36.0, 12, 10.0e6);
    coarse_case(1.0e9, 0, 36.0, 12, 10.0e6);
    coarse_case(-1.0e9, 0, 36.0, 12, 10.0e6);
    coarse_case(2.5e9, 0, 36.0, 12, 10.0e6);
    coarse_case(-2.5e9, 0, 36.0, 12, 10.0e6);
    coarse_case(2.5e9, 0, 0.0, 10, 0.5e6);

    // a restart in the middle of an estimate
    ctl_foe_log2n = 5'd14;
    seq_foe_go = 1'b1;
    tick();
    run_traffic(300);
    coarse_case(-1.7e9, 0, 36.0, 13, 10.0e6);

    // 16QAM over 2^16 symbols
    coarse_case(1.3e9, 1, 36.0, 16, 50.0e6);
    coarse_case(-2.5e9, 1, 36.0, 16, 50.0e6);

    // reset in mid-traffic, then fine tracking pulls in a residual
    run_traffic(30);
    do_reset();
    run_traffic(20);
    coarse_case(0.9e9, 0, 36.0, 8, 40.0e6);
    ctl_foe_fine_shift = 4'd3;
    fine_case(0.9e9, 400, 0.3e6);
    ctl_foe_fine_shift = 4'd1;
    fine_case(0.95e9, 200, 0.3e6);

    run_traffic(20);
    $display("beats checked %0d, errors %0d", beats_checked, errors);
    if (errors != 0) $fatal(1, "foe_p8 failed");
    $display("TEST PASSED");
    $finish;
  end

endmodule
