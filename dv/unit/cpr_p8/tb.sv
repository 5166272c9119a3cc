`timescale 1ns / 1ps
`include "sbr_defs.vh"

module tb;

  parameter P = 8;
  localparam W = P + 1;
  localparam YW = `SBR_YW;
  localparam PHW = `SBR_PHW;
  localparam REPORT_LOG2 = (P >= 64) ? 2 : ((P >= 32) ? 1 : 0);
  localparam real PI = 3.14159265358979323846;
  localparam READ_LAT = 13;
  localparam DEC_LAT = 18;
  localparam SLIP_LAT = 19;
  localparam FB_LAT = 19;
  localparam HOLD = 256 / P + 4;
  localparam OUT_LAT = 20 + HOLD;
  localparam EST_LAT = 12;

  // loop bounds kept in variables so that the simulator does not unroll the model
  int nlanes = W;
  int nwin = 32;
  int nph = 8;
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

  // reference arithmetic
  function automatic int round_real(real v);
    return (v >= 0.0) ? $rtoi(v + 0.5) : -$rtoi(-v + 0.5);
  endfunction

  function automatic longint sext(longint v, int bits);
    longint m;
    m = v & ((64'sd1 <<< bits) - 1);
    if (m >= (64'sd1 <<< (bits - 1))) m = m - (64'sd1 <<< bits);
    return m;
  endfunction

  function automatic void cmul(input longint ar, input longint ai, input longint br, input longint bi,
                               input int shift, input int ow, output longint pr, output longint pi);
    longint re, im, lim;
    re = ar * br - ai * bi;
    im = ar * bi + ai * br;
    re = (re + (64'sd1 <<< (shift - 1))) >>> shift;
    im = (im + (64'sd1 <<< (shift - 1))) >>> shift;
    lim = (64'sd1 <<< (ow - 1)) - 1;
    pr = (re > lim) ? lim : ((re < -lim) ? -lim : re);
    pi = (im > lim) ? lim : ((im < -lim) ? -lim : im);
  endfunction

  // shared table: 10-bit index, centre of the step, amplitude 2047
  function automatic void table_cs(input longint phase16, output longint c, output longint s);
    real ang;
    ang = ((phase16 >> 6) + 0.5) * 2.0 * PI / 1024.0;
    c = round_real(2047.0 * $cos(ang));
    s = round_real(2047.0 * $sin(ang));
  endfunction

  function automatic int theta(int n);
    return 128 * (2 * n - 63);
  endfunction

  function automatic int quadrant(bit neg_i, bit neg_q);
    if (!neg_i && !neg_q) return 0;
    if (neg_i && !neg_q) return 1;
    if (neg_i && neg_q) return 2;
    return 3;
  endfunction

  // phase search, written from the specification
  int sc_cos[int];
  int sc_sin[int];

  function automatic void search_const(int t, output int c, output int s);
    if (!sc_cos.exists(t)) begin
      sc_cos[t] = round_real(255.0 * $cos(2.0 * PI * t / 65536.0));
      sc_sin[t] = round_real(255.0 * $sin(2.0 * PI * t / 65536.0));
    end
    c = sc_cos[t];
    s = sc_sin[t];
  endfunction

  function automatic int comp_err(longint r, bit qam);
    longint a, l, e;
    a = (r < 0) ? -r : r;
    if (!qam) l = 181;
    else if (a >= 162) l = 243;
    else l = 81;
    e = (a > l) ? a - l : l - a;
    return (e > 255) ? 255 : e;
  endfunction

  function automatic void coarse_rotate(input int ui[32], input int uq[32], input int t, output longint ri[32],
                                        output longint rq[32]);
    int c, s;
    search_const(t, c, s);
    for (int k = 0; k < nwin; k++) begin
      ri[k] = (ui[k] * c + uq[k] * s + 64) >>> 7;
      rq[k] = (uq[k] * c - ui[k] * s + 64) >>> 7;
    end
  endfunction

  function automatic void fine_rotate(input longint ci[32], input longint cq[32], input int j, output longint ri[32],
                                      output longint rq[32]);
    longint c, s;
    real delta;
    delta = 2.0 * PI * 128.0 * (2 * j - 7) / 65536.0;
    c = round_real(256.0 * $cos(delta));
    s = round_real(256.0 * $sin(delta));
    for (int k = 0; k < nwin; k++) begin
      ri[k] = (ci[k] * c + cq[k] * s + 128) >>> 8;
      rq[k] = (cq[k] * c - ci[k] * s + 128) >>> 8;
    end
  endfunction

  function automatic longint metric(input longint ri[32], input longint rq[32], input bit md[32]);
    longint sum, ei, eq;
    sum = 0;
    for (int k = 0; k < nwin; k++) begin
      ei = comp_err(ri[k], md[k]);
      eq = comp_err(rq[k], md[k]);
      sum += ei * ei + eq * eq;
    end
    return sum;
  endfunction

  typedef struct {
    int n;
    int n_y;
    int carry;
    int cx;
    int cy;
  } estimate_t;

  // joint search of both polarizations, Y paired with the test phase k coarse steps on
  function automatic estimate_t search(input int u[2][2][32], input bit md[32], input int k);
    longint best, mt;
    longint mc[2][8];
    longint ci[2][8][32], cq[2][8][32], fi[32], fq[32];
    int cbest, jbest, cy;
    estimate_t est;
    for (int c = 0; c < nph; c++) begin
      for (int p = 0; p < npol; p++) begin
        coarse_rotate(u[p][0], u[p][1], 1024 * (2 * c - 7), ci[p][c], cq[p][c]);
        mc[p][c] = metric(ci[p][c], cq[p][c], md);
      end
    end
    est.cx = 0;
    est.cy = 0;
    for (int c = 1; c < nph; c++) begin
      if (mc[0][c] < mc[0][est.cx]) est.cx = c;
      if (mc[1][c] < mc[1][est.cy]) est.cy = c;
    end
    best = -1;
    cbest = 0;
    for (int c = 0; c < nph; c++) begin
      mt = mc[0][c] + mc[1][(c+k)&7];
      if (best < 0 || mt < best) begin
        best = mt;
        cbest = c;
      end
    end
    cy = cbest + k;
    est.carry = (cy >= 8);
    cy = cy & 7;
    best = -1;
    jbest = 0;
    for (int j = 0; j < nph; j++) begin
      fine_rotate(ci[0][cbest], cq[0][cbest], j, fi, fq);
      mt = metric(fi, fq, md);
      fine_rotate(ci[1][cy], cq[1][cy], j, fi, fq);
      mt += metric(fi, fq, md);
      if (best < 0 || mt < best) begin
        best = mt;
        jbest = j;
      end
    end
    est.n = 8 * cbest + jbest;
    est.n_y = 8 * cy + jbest;
    return est;
  endfunction

  function automatic void rot_factor(int n, int q, bit valid, output longint c, output longint s);
    longint kc, ks;
    if (!valid) begin
      c = 2047;
      s = 0;
      return;
    end
    kc = round_real(2047.0 * $cos(2.0 * PI * theta(n) / 65536.0));
    ks = round_real(2047.0 * $sin(2.0 * PI * theta(n) / 65536.0));
    case (q & 3)
      0: begin c = kc; s = ks; end
      1: begin c = -ks; s = kc; end
      2: begin c = -kc; s = -ks; end
      default: begin c = ks; s = -kc; end
    endcase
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

  // reference model state
  typedef struct {
    bit v;
    int n;
    int qu;
  } entry_t;

  typedef struct {
    longint t_in;
    longint index;
    longint yi[2][W];
    longint yq[2][W];
    longint ph[W];
    bit md[W];
    bit pilot[W];
    int exp_quad[2][W];
    // filled at the history read
    longint vi[2][W];
    longint vq[2][W];
    longint fbi[2][W];
    longint fbq[2][W];
    bit est[2][W];
    int qc_read[2];
    int gen[2];
  } beat_t;

  typedef struct {
    int count;
    longint decl_cycle;
    int start_w;
    int off;
  } slip_t;

  typedef struct {
    longint cycle;
    int slot;
    bit full;
    estimate_t est;
    bit report;
  } window_t;

  entry_t hist[2][8];
  int qu, prev_n, qc[2];
  bit have;
  int offset, offset_acc, offset_count, offset_now;
  int good_run, bad_run;
  bit m_lock;
  int run_len[2], run_off[2], run_win[2];
  int gen[2];
  slip_t slips[2][$];
  longint m_slip_count;
  bit m_evt;
  bit m_ack;
  bit m_report;
  int m_report_ph[2];
  // open window
  longint open_w;
  bit open_started;
  int win_u[2][2][32];
  bit win_md[32];
  // commit
  bit act_mod, pend_valid, pend_mod;
  int pend_frame;
  bit sw_ready;
  longint sw_index;

  beat_t beats[$];
  beat_t pilots[$];
  window_t windows[$];
  longint cycle = 0;
  bit model_on = 0;
  int errors = 0;
  int beats_checked = 0;
  int reports_checked = 0;

  task automatic model_reset();
    for (int p = 0; p < 2; p++) begin
      for (int s = 0; s < 8; s++) hist[p][s] = '{0, 0, 0};
      qc[p] = 0;
      run_len[p] = 0; run_off[p] = 0; run_win[p] = 0;
      gen[p] = 0;
      slips[p].delete();
    end
    qu = 0; prev_n = 0; have = 0;
    offset = 0; offset_acc = 0; offset_count = 0;
    good_run = 0; bad_run = 0; m_lock = 0;
    m_slip_count = 0; m_evt = 0; m_ack = 0; m_report = 0;
    open_w = -1; open_started = 0;
    act_mod = 0; pend_valid = 0; pend_mod = 0; pend_frame = 0;
    sw_ready = 0; sw_index = 0;
    beats.delete();
    pilots.delete();
    windows.delete();
  endtask

  function automatic longint lane(input [W*YW-1:0] bus, int m);
    return sext(bus[m*YW+:YW], YW);
  endfunction

  // history read and derotation, cycle 13
  task automatic do_read(int bi);
    beat_t b;
    int slot, q;
    entry_t en;
    longint c, s, phi, cb, sb, di, dq, lv, vi, vq;
    b = beats[bi];
    for (int p = 0; p < npol; p++) begin
      b.qc_read[p] = qc[p];
      b.gen[p] = gen[p];
      for (int m = 0; m < nlanes; m++) begin
        slot = (((b.index + m) >> 5) - 1) & 7;
        en = hist[p][slot];
        q = (en.qu + qc[p]) & 3;
        rot_factor(en.n, q, en.v, c, s);
        phi = en.v ? ((theta(en.n) + 16384 * q) & 16'hffff) : 0;
        cmul(b.yi[p][m], b.yq[p][m], c, -s, 11, 12, vi, vq);
        b.vi[p][m] = vi;
        b.vq[p][m] = vq;
        b.est[p][m] = en.v;
        // decision and rotation back
        table_cs((phi + b.ph[m]) & 16'hffff, cb, sb);
        lv = (!b.md[m]) ? 362 : (((vi < 0 ? -vi : vi) >= 324) ? 486 : 162);
        di = (vi < 0) ? -lv : lv;
        lv = (!b.md[m]) ? 362 : (((vq < 0 ? -vq : vq) >= 324) ? 486 : 162);
        dq = (vq < 0) ? -lv : lv;
        b.fbi[p][m] = (di * cb - dq * sb + 1024) >>> 11;
        b.fbq[p][m] = (di * sb + dq * cb + 1024) >>> 11;
      end
    end
    beats[bi] = b;
  endtask

  // pilot comparison, cycle 19
  task automatic do_slip(beat_t b);
    int o, qcur;
    for (int p = 0; p < npol; p++) begin
      qcur = qc[p];
      for (int m = 0; m < nlanes; m++) begin
        if (!(b.pilot[m] && b.est[p][m] && seq_cpr_en)) continue;
        o = (quadrant(b.vi[p][m] < 0, b.vq[p][m] < 0) - b.exp_quad[p][m] - (qcur - b.qc_read[p])) & 3;
        if (o == 0) begin
          run_len[p] = 0;
        end else if (run_len[p] != 0 && o == run_off[p]) begin
          run_len[p]++;
        end else begin
          run_len[p] = 1;
          run_off[p] = o;
          run_win[p] = ((b.index + m) >> 5) & 255;
        end
        if (run_len[p] >= ((ctl_cpr_slip_n < 3) ? 3 : ctl_cpr_slip_n)) begin
          slip_t sl;
          run_len[p] = 0;
          qcur = (qcur + o) & 3;
          corr[p] = (corr[p] + o) & 3;
          declared++;
          gen_next[p] = gen[p] + 1;
          sl.count = gen[p] + 1;
          sl.decl_cycle = cycle;
          sl.start_w = run_win[p];
          sl.off = o;
          slips[p].push_back(sl);
        end
      end
    end
  endtask

  // unwrap, history and reports, cycle 12
  task automatic do_unwrap(window_t w);
    int d, dd;
    bit judged, good;
    entry_t en[2];
    en[0] = '{0, 0, 0};
    en[1] = '{0, 0, 0};
    if (seq_cpr_en && w.full) begin
      judged = have;
      d = w.est.n - prev_n;
      dd = d;
      if (have && d > 32) begin
        qu = (qu + 3) & 3;
        dd = d - 64;
      end else if (have && d < -32) begin
        qu = (qu + 1) & 3;
        dd = d + 64;
      end
      good = (dd <= 8 && dd >= -8);
      prev_n = w.est.n;
      have = 1;
      en[0] = '{1, w.est.n, qu};
      en[1] = '{1, w.est.n_y, (qu + w.est.carry) & 3};
      if (judged && good) begin
        bad_run = 0;
        if (good_run != 16) good_run++;
        if (good_run == 16) m_lock = 1;
      end else if (judged) begin
        good_run = 0;
        if (bad_run != 8) bad_run++;
        if (bad_run == 8) m_lock = 0;
      end
      offset_acc += ((w.est.cy - w.est.cx - offset + 4) & 7) - 4;
      offset_count++;
      if (offset_count == 64) begin
        offset = (offset + ((offset_acc + 32) >>> 6)) & 7;
        offset_acc = 0;
        offset_count = 0;
      end
      if (w.report) begin
        m_report = 1;
        m_report_ph[0] = (theta(w.est.n) + 16384 * qu) & 16'hffff;
        m_report_ph[1] = m_report_ph[0];
      end
    end
    writes.push_back(en[0]);
    writes.push_back(en[1]);
    wslot.push_back(w.slot);
  endtask

  // input beat, cycle 0
  task automatic do_input();
    beat_t b;
    window_t w;
    longint idx, off, sym_dist;
    int pos, k, f, srcp, b0, b1, flip, ngi, ngq;
    bit armed, switching;
    b.t_in = cycle;
    b.index = foe_index;
    armed = pend_valid && sw_ready;
    switching = 0;
    for (int m = 0; m < nlanes; m++) begin
      b.yi[0][m] = lane(foe_xi, m);
      b.yq[0][m] = lane(foe_xq, m);
      b.yi[1][m] = lane(foe_yi, m);
      b.yq[1][m] = lane(foe_yq, m);
      b.ph[m] = foe_phase[m*PHW+:PHW];
      // modulation per lane
      sym_dist = sext(foe_index + m - sw_index, 32);
      b.md[m] = act_mod;
      if (armed && sym_dist >= 0) begin
        b.md[m] = pend_mod;
        switching = 1;
      end
      // pilots
      b.pilot[m] = 0;
      if (grid_valid) begin
        off = (foe_index + m - grid_start) & 32'hffffffff;
        pos = off & 12'hfff;
        if (pos >= 64 && pos % 32 == 0) begin
          b.pilot[m] = 1;
          k = (pos - 64) / 32;
          f = (grid_frame + (off >> 12)) & 16'hffff;
          flip = (k < 24) ? codeword_bit(f, k) : 0;
          for (int p = 0; p < npol; p++) begin
            srcp = grid_swap ? 1 - p : p;
            b0 = pilot_seq[srcp][2*k];
            b1 = pilot_seq[srcp][2*k+1];
            ngi = b0 ^ flip;
            ngq = b1 ^ flip ^ grid_conj;
            b.exp_quad[p][m] = quadrant(ngi, ngq);
          end
        end
      end
      // window collection
      idx = (foe_index + m) & 32'hffffffff;
      if ((idx & 31) == 0) begin
        open_w = idx >> 5;
        open_started = 1;
      end else if ((idx >> 5) != open_w) begin
        open_w = idx >> 5;
        open_started = 0;
      end
      for (int p = 0; p < npol; p++) begin
        win_u[p][0][idx&31] = sext(b.yi[p][m] >>> 2, 10);
        win_u[p][1][idx&31] = sext(b.yq[p][m] >>> 2, 10);
      end
      win_md[idx&31] = b.md[m];
      if ((idx & 31) == 31) begin
        w.cycle = cycle + EST_LAT;
        w.slot = (idx >> 5) & 7;
        w.full = open_started;
        w.report = (((idx >> 5) & ((1 << REPORT_LOG2) - 1)) == 0);
        if (open_started) begin
          w.est = search(win_u, win_md, offset_now);
        end
        windows.push_back(w);
        open_started = 0;
      end
    end
    beats.push_back(b);
    // commit state
    m_ack = switching && !cmt_now;
    if (cmt_now) begin
      act_mod = cmt_mod;
      pend_valid = 0;
    end else if (cmt_valid) begin
      if (switching) act_mod = pend_mod;
      pend_valid = 1;
      pend_mod = cmt_mod;
      pend_frame = cmt_frame;
    end else if (switching) begin
      act_mod = pend_mod;
      pend_valid = 0;
    end
  endtask

  // expected outputs
  typedef struct {
    longint cycle;
    longint index;
    int gen[2];
    longint vi[2][W];
    longint vq[2][W];
    longint fbi[2][W];
    longint fbq[2][W];
  } out_t;
  out_t outq[$];
  out_t fbq[$];
  bit exp_report;
  int exp_report_ph[2];
  bit exp_lock;
  longint exp_count;
  bit exp_evt;
  bit exp_ack;

  int corr[2];
  int gen_next[2];
  int declared;
  entry_t writes[$];
  int wslot[$];

  task automatic model_step();
    out_t o;
    bit old_ready;
    longint new_index;

    corr[0] = 0;
    corr[1] = 0;
    offset_now = offset;
    gen_next = gen;
    declared = 0;
    m_report = 0;
    writes.delete();
    wslot.delete();

    // reads of this cycle
    foreach (beats[i]) if (beats[i].t_in + READ_LAT == cycle) do_read(i);

    // pilots of this cycle
    while (pilots.size() > 0 && pilots[0].t_in + SLIP_LAT == cycle) begin
      do_slip(pilots.pop_front());
    end

    // derotated beats of this cycle
    while (beats.size() > 0 && beats[0].t_in + DEC_LAT == cycle) begin
      beat_t b;
      b = beats.pop_front();
      pilots.push_back(b);
      o.cycle = b.t_in + FB_LAT;
      o.index = b.index;
      o.gen = b.gen;
      o.vi = b.vi;
      o.vq = b.vq;
      o.fbi = b.fbi;
      o.fbq = b.fbq;
      fbq.push_back(o);
      o.cycle = b.t_in + OUT_LAT;
      outq.push_back(o);
    end

    // windows of this cycle
    while (windows.size() > 0 && windows[0].cycle == cycle) begin
      window_t w;
      w = windows.pop_front();
      do_unwrap(w);
    end
    if (!seq_cpr_en) begin
      for (int p = 0; p < 2; p++) begin
        run_len[p] = 0; run_off[p] = 0;
      end
      qu = 0; have = 0;
      offset = 0; offset_acc = 0; offset_count = 0;
      good_run = 0; bad_run = 0; m_lock = 0;
    end

    // new beat
    m_ack = 0;
    old_ready = pend_valid && grid_valid && !grid_load && !cmt_valid && !cmt_now;
    new_index = (grid_start + (sext((pend_frame - grid_frame) & 16'hffff, 16) << 12)) & 32'hffffffff;
    if (foe_valid) do_input();
    else begin
      if (cmt_now) begin
        act_mod = cmt_mod; pend_valid = 0;
      end else if (cmt_valid) begin
        pend_valid = 1; pend_mod = cmt_mod; pend_frame = cmt_frame;
      end
    end
    sw_ready = old_ready;
    sw_index = new_index;

    // corrections
    for (int p = 0; p < 2; p++) begin
      if (!seq_cpr_en) qc[p] = 0;
      else qc[p] = (qc[p] + corr[p] + (grid_load ? (p == 0 ? grid_quad_x : grid_quad_y) : 0)) & 3;
    end
    gen = gen_next;
    m_slip_count += declared;
    if (m_slip_count > 65535) m_slip_count = 65535;
    m_evt = (declared != 0);
    for (int i = 0; i < wslot.size(); i++) begin
      hist[0][wslot[i]] = writes[2*i];
      hist[1][wslot[i]] = writes[2*i+1];
    end

    exp_report = m_report;
    exp_report_ph = m_report_ph;
    exp_lock = m_lock;
    exp_count = m_slip_count;
    exp_evt = m_evt;
    exp_ack = m_ack;
  endtask

  task automatic fail(string what);
    $display("FAIL cycle %0d: %s", cycle, what);
    errors++;
    if (errors > 10) $fatal(1, "too many mismatches");
  endtask

  task automatic check_outputs();
    out_t o;
    longint sv;
    if (cpr_sts_lock !== exp_lock) fail($sformatf("lock expected %0d seen %0d", exp_lock, cpr_sts_lock));
    if (cpr_sts_slip_count != exp_count[15:0])
      fail($sformatf("slip count expected %0d seen %0d", exp_count, cpr_sts_slip_count));
    if (cpr_evt_slip !== exp_evt) fail($sformatf("slip event expected %0d seen %0d", exp_evt, cpr_evt_slip));
    if (cpr_cmt_ack !== exp_ack) fail($sformatf("commit ack expected %0d seen %0d", exp_ack, cpr_cmt_ack));
    if (cpr_phase_valid !== exp_report) begin
      fail($sformatf("phase report valid expected %0d seen %0d", exp_report, cpr_phase_valid));
    end else if (exp_report) begin
      reports_checked++;
      if (cpr_phase_x != exp_report_ph[0][15:0] || cpr_phase_y != exp_report_ph[1][15:0])
        fail($sformatf("phase report expected (%0d,%0d) seen (%0d,%0d)", exp_report_ph[0],
                       exp_report_ph[1], cpr_phase_x, cpr_phase_y));
    end
    if (fbq.size() > 0 && fbq[0].cycle == cycle) begin
      o = fbq.pop_front();
      if (!cpr_fb_valid || cpr_fb_index !== o.index[31:0])
        fail($sformatf("decision beat %0d: valid %0d index %0d", o.index, cpr_fb_valid, cpr_fb_index));
      for (int m = 0; m < nlanes; m++) begin
        if (lane(cpr_fb_xi, m) != o.fbi[0][m] || lane(cpr_fb_xq, m) != o.fbq[0][m] ||
            lane(cpr_fb_yi, m) != o.fbi[1][m] || lane(cpr_fb_yq, m) != o.fbq[1][m])
          fail($sformatf("index %0d lane %0d decision expected x (%0d,%0d) y (%0d,%0d) seen x (%0d,%0d) y (%0d,%0d)",
                         o.index, m, o.fbi[0][m], o.fbq[0][m], o.fbi[1][m], o.fbq[1][m],
                         lane(cpr_fb_xi, m), lane(cpr_fb_xq, m), lane(cpr_fb_yi, m), lane(cpr_fb_yq, m)));
      end
    end else if (cpr_fb_valid) begin
      fail("unexpected decision beat");
    end
    if (outq.size() > 0 && outq[0].cycle == cycle) begin
      o = outq.pop_front();
      if (!cpr_valid || cpr_index !== o.index[31:0])
        fail($sformatf("beat %0d: valid %0d index %0d", o.index, cpr_valid, cpr_index));
      for (int m = 0; m < nlanes; m++) begin
        longint ei[2], eq[2], t;
        int u, age, w;
        w = ((o.index + m) >> 5) & 255;
        for (int p = 0; p < npol; p++) begin
          // slips declared after this beat read its phase, visible at the hold output
          u = 0;
          for (int r = slips[p].size() - 1, kept = 0; r >= 0 && kept < 2; r--) begin
            if (slips[p][r].decl_cycle > cycle - 2) continue;
            kept++;
            age = (slips[p][r].count - o.gen[p]) & 3;
            if ((age == 1 || age == 2) && (((w - slips[p][r].start_w) & 255) < 128)) u += slips[p][r].off;
          end
          ei[p] = o.vi[p][m];
          eq[p] = o.vq[p][m];
          for (int k = 0; k < (u & 3); k++) begin
            t = ei[p];
            ei[p] = eq[p];
            eq[p] = -t;
          end
        end
        if (lane(cpr_xi, m) != ei[0] || lane(cpr_xq, m) != eq[0] ||
            lane(cpr_yi, m) != ei[1] || lane(cpr_yq, m) != eq[1])
          fail($sformatf("index %0d lane %0d output expected x (%0d,%0d) y (%0d,%0d) seen x (%0d,%0d) y (%0d,%0d)",
                         o.index, m, ei[0], eq[0], ei[1], eq[1], lane(cpr_xi, m),
                         lane(cpr_xq, m), lane(cpr_yi, m), lane(cpr_yq, m)));
      end
      beats_checked++;
    end else if (cpr_valid) begin
      fail("unexpected output beat");
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && model_on) begin
      check_outputs();
      model_step();
      cycle++;
    end
  end

  // transmitter and channel
  int seed = 11;
  longint sym_index;
  longint frame_origin;  // index of the first symbol of frame tx_frame0
  int tx_frame0;
  int qam_from_frame;  // frames at or after this number are 16QAM
  real ch_phase[2];
  real ch_step;  // rad per symbol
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
    if (rst_n && model_on && err_on && cpr_valid) begin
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
    model_on = 0;
    foe_valid = 1'b0;
    repeat (hold) @(negedge clk);
    model_reset();
    outq.delete();
    fbq.delete();
    exp_report = 0; exp_lock = 0; exp_count = 0; exp_evt = 0; exp_ack = 0;
    cycle = 0;
    rst_n = 1'b1;
    model_on = 1;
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
    ch_wiener = 0.004;
    ch_noise = 36.0;
    ch_swap = 0;
    ch_conj = 0;
    jump_index[0] = -1;
    jump_index[1] = -1;
    model_reset();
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

    run_traffic(40);
    $display("beats checked %0d, reports checked %0d, errors %0d", beats_checked, reports_checked, errors);
    if (errors != 0) $fatal(1, "cpr test failed");
    $display("TEST PASSED");
    $finish;
  end

endmodule
