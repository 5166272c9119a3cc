`timescale 1ns / 1ps

module tb;

  parameter P = 8;
  parameter NTAPS = 15;
  parameter SEED = 3;
  parameter LOOP_CYCLES = 16000;
  parameter LOOP_MU = 5;

  localparam W = P + 1;
  localparam NS = 2 * W;
  localparam C = (NTAPS - 1) / 2;
  localparam D = (NTAPS - 3) / 4;
  localparam NE = P / 8 + 1;
  localparam LV = $clog2(NE);
  localparam TAPSW = 4 * NTAPS * 20;
  localparam NSYM = (LOOP_CYCLES + 18000) * W;
  localparam real PI = 3.14159265358979;

`include "eqa_loop.svh"

  longint cyc = 0;
  always @(posedge clk) cyc <= cyc + 1;

  // channel: QPSK at T/2 with linear interpolation, mild ISI per polarization,
  // a fixed polarization rotation, noise and 10-bit quantization
  int sx_re[], sx_im[], sy_re[], sy_im[];
  int rx[4][];

  function automatic real gauss();
    real u1, u2;
    u1 = ($urandom_range(1000000, 1) + 0.0) / 1000001.0;
    u2 = ($urandom_range(1000000, 0) + 0.0) / 1000001.0;
    return $sqrt(-2.0 * $ln(u1)) * $cos(2.0 * PI * u2);
  endfunction

  task automatic make_channel();
    real ux_re[], ux_im[], uy_re[], uy_im[];
    real hx[3], hy[3];
    real th, ph, ps, ar, ai, br, bi, scale, sigma;
    int ns;
    ns = 2 * NSYM;
    sx_re = new[NSYM + 1];
    sx_im = new[NSYM + 1];
    sy_re = new[NSYM + 1];
    sy_im = new[NSYM + 1];
    for (int n = 0; n <= NSYM; n++) begin
      sx_re[n] = $urandom_range(1, 0) ? 1 : -1;
      sx_im[n] = $urandom_range(1, 0) ? 1 : -1;
      sy_re[n] = $urandom_range(1, 0) ? 1 : -1;
      sy_im[n] = $urandom_range(1, 0) ? 1 : -1;
    end
    ux_re = new[ns];
    ux_im = new[ns];
    uy_re = new[ns];
    uy_im = new[ns];
    for (int n = 0; n < NSYM; n++) begin
      ux_re[2*n] = sx_re[n];
      ux_im[2*n] = sx_im[n];
      uy_re[2*n] = sy_re[n];
      uy_im[2*n] = sy_im[n];
      ux_re[2*n+1] = 0.5 * (sx_re[n] + sx_re[n+1]);
      ux_im[2*n+1] = 0.5 * (sx_im[n] + sx_im[n+1]);
      uy_re[2*n+1] = 0.5 * (sy_re[n] + sy_re[n+1]);
      uy_im[2*n+1] = 0.5 * (sy_im[n] + sy_im[n+1]);
    end
    hx = '{0.12, 1.0, 0.18};
    hy = '{-0.08, 1.0, 0.1};
    th = 0.55;
    ph = 0.3;
    ps = -0.7;
    ar = $cos(th) * $cos(ph);
    ai = $cos(th) * $sin(ph);
    br = $sin(th) * $cos(ps);
    bi = $sin(th) * $sin(ps);
    // unit symbol energy is 2 before scaling, complex rms 170 after
    scale = 170.0 / $sqrt(2.0);
    sigma = 0.1;
    for (int l = 0; l < 4; l++) rx[l] = new[ns];
    for (int k = 0; k < ns; k++) begin
      real fxr, fxi, fyr, fyi, vxr, vxi, vyr, vyi;
      fxr = 0;
      fxi = 0;
      fyr = 0;
      fyi = 0;
      for (int i = 0; i < 3; i++) begin
        int kk;
        kk = k + 1 - i;
        if (kk >= 0 && kk < ns) begin
          fxr += hx[i] * ux_re[kk];
          fxi += hx[i] * ux_im[kk];
          fyr += hy[i] * uy_re[kk];
          fyi += hy[i] * uy_im[kk];
        end
      end
      // [a -b*; b a*] rotation
      vxr = ar * fxr - ai * fxi - (br * fyr + bi * fyi);
      vxi = ar * fxi + ai * fxr - (br * fyi - bi * fyr);
      vyr = br * fxr - bi * fxi + (ar * fyr + ai * fyi);
      vyi = br * fxi + bi * fxr + (ar * fyi - ai * fyr);
      vxr += sigma * gauss();
      vxi += sigma * gauss();
      vyr += sigma * gauss();
      vyi += sigma * gauss();
      rx[0][k] = quant(vxr * scale);
      rx[1][k] = quant(vxi * scale);
      rx[2][k] = quant(vyr * scale);
      rx[3][k] = quant(vyi * scale);
    end
  endtask

  function automatic int quant(input real v);
    int q;
    q = $rtoi(v + (v >= 0 ? 0.5 : -0.5));
    if (q > 511) q = 511;
    if (q < -512) q = -512;
    return q;
  endfunction

  function automatic int sx12(input logic [11:0] v);
    return int'($signed(v));
  endfunction

  // outputs of the closed loop for the measurement window
  int out_first;
  int y_re[2][], y_im[2][];
  int collect = 0;

  always @(posedge clk) begin
    if (rst_n && eq_valid && collect) begin
      for (int m = 0; m < W; m++) begin
        int n;
        n = int'(eq_index) + m - D - out_first;
        if (n >= 0 && n < y_re[0].size()) begin
          y_re[0][n] = sx12(eq_xi[12*m+:12]);
          y_im[0][n] = sx12(eq_xq[12*m+:12]);
          y_re[1][n] = sx12(eq_yi[12*m+:12]);
          y_im[1][n] = sx12(eq_yq[12*m+:12]);
        end
      end
    end
  end

  // |correlation| of output o with a source over lags -4..4, best lag
  function automatic real corr(input int o, input int src, input int base);
    real best;
    best = 0.0;
    for (int lag = -4; lag <= 4; lag++) begin
      real cr, ci, py, ps;
      cr = 0;
      ci = 0;
      py = 0;
      ps = 0;
      for (int n = 8; n < y_re[o].size() - 8; n++) begin
        int sr, si, k;
        k = base + n + lag;
        sr = src ? sy_re[k] : sx_re[k];
        si = src ? sy_im[k] : sx_im[k];
        cr += y_re[o][n] * sr + y_im[o][n] * si;
        ci += y_im[o][n] * sr - y_re[o][n] * si;
        py += y_re[o][n] * y_re[o][n] + y_im[o][n] * y_im[o][n];
        ps += sr * sr + si * si;
      end
      if ($sqrt(cr * cr + ci * ci) / $sqrt(py * ps) > best) best = $sqrt(cr * cr + ci * ci) / $sqrt(py * ps);
    end
    return best;
  endfunction

  int next_sym;
  int nwin = 4000;
  int degenerate = 0;

  task automatic traffic(input int ncycles);
    for (int c = 0; c < ncycles; c++) begin
      tr_valid <= 1'b0;
      if ($urandom_range(99, 0) < 90 && next_sym + W < NSYM) begin
        tr_valid <= 1'b1;
        tr_index <= 32'(next_sym);
        for (int k = 0; k < NS; k++) begin
          tr_xi[10*k+:10] <= 10'(rx[0][2*next_sym+k]);
          tr_xq[10*k+:10] <= 10'(rx[1][2*next_sym+k]);
          tr_yi[10*k+:10] <= 10'(rx[degenerate ? 0 : 2][2*next_sym+k]);
          tr_yq[10*k+:10] <= 10'(rx[degenerate ? 1 : 3][2*next_sym+k]);
        end
        next_sym += W;
      end
      @(posedge clk);
    end
  endtask

  task automatic set_mu(input int mu);
    cmt_now <= 1'b1;
    cmt_mu <= 4'(mu);
    cmt_ntaps <= 6'(NTAPS);
    cmt_mod <= 1'b0;
    @(posedge clk);
    cmt_now <= 1'b0;
  endtask

  // traffic, then the constellation and separation over the last symbols
  task automatic measure(input int ncycles, input string what);
    real rad_err, rad_mean, c00, c01, c10, c11;
    traffic(ncycles - 700);
    out_first = next_sym + 40 * W;
    collect = 1;
    traffic(700);
    tr_valid <= 1'b0;
    repeat (40) @(posedge clk);
    collect = 0;
    rad_err = 0;
    rad_mean = 0;
    for (int n = 0; n < nwin; n++) begin
      for (int o = 0; o < 2; o++) begin
        real r;
        r = $sqrt(real'(y_re[o][n] * y_re[o][n] + y_im[o][n] * y_im[o][n]));
        rad_mean += r;
        rad_err += (r - 512.0) * (r - 512.0);
      end
    end
    rad_mean = rad_mean / (2 * nwin);
    rad_err = $sqrt(rad_err / (2 * nwin)) / 512.0;
    c00 = corr(0, 0, out_first);
    c01 = corr(0, 1, out_first);
    c10 = corr(1, 0, out_first);
    c11 = corr(1, 1, out_first);
    $display("%s: mean radius %0.1f, rms radius error %0.4f, corr X/x %0.3f X/y %0.3f Y/x %0.3f Y/y %0.3f",
             what, rad_mean, rad_err, c00, c01, c10, c11);
    $display("%s: err_power %0d converged %0d tap set %0d rollbacks %0d", what, err_power, converged,
             eq_tapset, rollback_count);
    if (rad_err > 0.12 || rad_mean < 480.0 || rad_mean > 545.0)
      $fatal(1, "TEST FAILED: radius not converged");
    if (!((c00 > 0.95 && c01 < 0.2 && c11 > 0.95 && c10 < 0.2) ||
          (c01 > 0.95 && c00 < 0.2 && c10 > 0.95 && c11 < 0.2)))
      $fatal(1, "TEST FAILED: polarizations not separated");
    if (!converged) $fatal(1, "TEST FAILED: convergence flag not set");
    if (sing_count != 16'd0) $fatal(1, "TEST FAILED: singularity declared on a separable channel");
  endtask

  import "DPI-C" function int eqa_dpi_gain(input int h);
  import "DPI-C" function int eqa_dpi_period_ends(input int h);
  import "DPI-C" function int eqa_dpi_period_power(input int h);
  import "DPI-C" function int eqa_dpi_period_good(input int h);
  import "DPI-C" function int eqa_dpi_period_blocks(input int h);
  import "DPI-C" function int eqa_dpi_snapshots(input int h);
  import "DPI-C" function int eqa_dpi_snapshot_period(input int h);

  localparam PERIOD = 8192 / P;
  int n_diverge = 0;
  int rollback_checked = 0;
  logic diverge_q = 1'b0;
  int n_sing = 0;
  int sing_checked = 0;
  logic sing_seen_q = 1'b0;

  // period ends and snapshots of the closed loop, as the model counts them
  function automatic int periods();
    return eqa_dpi_period_ends(u_loop_check.handle);
  endfunction

  function automatic int n_snaps();
    return eqa_dpi_snapshots(u_loop_check.handle);
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (diverge_q) begin
        if (!taps_load) $fatal(1, "TEST FAILED: no load after a rollback");
        rollback_checked++;
      end
      if (evt_diverge) begin
        // the sequencer's reaction: hold adaptation until the step is fixed
        mode <= 2'd0;
        n_diverge++;
      end
    end
    diverge_q <= rst_n && evt_diverge;
  end

  function automatic int tap_of(input logic [TAPSW-1:0] set, input int f, input int t, input int k);
    return int'($signed(set[10*(2*(f*NTAPS+t)+k)+:10]));
  endfunction

  // after a singularity the Y filters are the conjugated, time-reversed X filters
  always @(posedge clk) begin
    sing_seen_q <= rst_n && evt_sing;
    if (rst_n && evt_sing) n_sing++;
    if (rst_n && sing_seen_q) begin
      if (!taps_load) $fatal(1, "TEST FAILED: no load after a singularity");
      for (int t = 0; t < NTAPS; t++) begin
        if (tap_of(taps, 2, t, 0) != -tap_of(taps, 1, NTAPS - 1 - t, 0) ||
            tap_of(taps, 2, t, 1) != tap_of(taps, 1, NTAPS - 1 - t, 1) ||
            tap_of(taps, 3, t, 0) != tap_of(taps, 0, NTAPS - 1 - t, 0) ||
            tap_of(taps, 3, t, 1) != -tap_of(taps, 0, NTAPS - 1 - t, 1)) begin
          $display("singularity: tap %0d of the Y filters is not orthogonal", t);
          $fatal(1, "TEST FAILED");
        end
      end
      sing_checked++;
    end
  end

  task automatic run_loop();
    make_channel();
    next_sym = 0;
    for (int o = 0; o < 2; o++) begin
      y_re[o] = new[nwin];
      y_im[o] = new[nwin];
    end
    @(posedge clk);
    set_mu(LOOP_MU);
    mode <= 2'd1;
    measure(LOOP_CYCLES, "cma");
    // a far too large step diverges, the last snapshot comes back
    if (n_snaps() == 0) $fatal(1, "TEST FAILED: no snapshot while converged");
    set_mu(0);
    for (int c = 0; c < 160 && n_diverge == 0; c++) traffic(50);
    if (n_diverge != 1) $fatal(1, "TEST FAILED: no divergence detected");
    // blocks of beats already stored carry the large step, so they stay held
    set_mu(LOOP_MU);
    traffic(60);
    mode <= 2'd1;
    measure(8000, "after rollback");
    if (rollback_count != 16'd1 || rollback_checked != 1)
      $fatal(1, "TEST FAILED: %0d rollbacks counted, %0d checked", rollback_count, rollback_checked);
    // one source on both inputs: both outputs must end up on it
    degenerate = 1;
    for (int c = 0; c < 200 && n_sing < 2; c++) traffic(50);
    tr_valid <= 1'b0;
    repeat (4) @(posedge clk);
    $display("singular input: %0d singularities, count %0d", n_sing, sing_count);
    if (n_sing < 2 || sing_count != 16'(n_sing) || sing_checked != n_sing)
      $fatal(1, "TEST FAILED: singularity handling");
  endtask

  task automatic pulse_init();
    init <= 1'b1;
    @(posedge clk);
    init <= 1'b0;
  endtask

  task automatic pulse_swap();
    swap_ack <= 1'b1;
    @(posedge clk);
    swap_ack <= 1'b0;
  endtask

  // a snapshot is taken in the cycle after the period end
  task automatic wait_periods(input int n, input string what);
    int target;
    target = periods() + n;
    for (int c = 0; c < 4000 * n && periods() < target; c++) traffic(1);
    if (periods() < target) $fatal(1, "TEST FAILED: %s, %0d period ends missing", what, target - periods());
    traffic(2);
  endtask

  task automatic converge_again(input string what);
    int snaps;
    snaps = n_snaps();
    set_mu(LOOP_MU);
    pulse_init();
    mode <= 2'd1;
    for (int c = 0; c < 600 && n_snaps() == snaps; c++) traffic(50);
    if (n_snaps() == snaps) $fatal(1, "TEST FAILED: no snapshot %s", what);
  endtask

  // a snapshot taken before a bank swap is never restored after it
  task automatic run_swap_hold();
    int rollbacks, first, snaps;
    degenerate = 0;
    next_sym = 0;
    converge_again("before the first swap");

    // the first period end after the swap is good but takes no snapshot, so nothing is
    // restored when the next periods diverge
    pulse_swap();
    traffic(8);
    snaps = n_snaps();
    wait_periods(1, "after the first swap");
    if (!eqa_dpi_period_good(u_loop_check.handle))
      $fatal(1, "TEST FAILED: period after the swap not good, error power %0d",
             eqa_dpi_period_power(u_loop_check.handle));
    if (n_snaps() != snaps) $fatal(1, "TEST FAILED: snapshot in the period after a swap");
    first = periods();
    rollbacks = n_diverge;
    set_mu(0);
    wait_periods(2, "while diverging after the swap");
    if (eqa_dpi_period_power(u_loop_check.handle) <= int'(div_thresh))
      $fatal(1, "TEST FAILED: no divergence after the swap");
    if (n_diverge != rollbacks) $fatal(1, "TEST FAILED: rollback to a snapshot from before the bank swap");
    $display("swap hold: no rollback over %0d periods, error power %0d", periods() - first,
             eqa_dpi_period_power(u_loop_check.handle));

    // the second period end after a swap takes the snapshot that a divergence restores
    next_sym = 0;
    converge_again("before the second swap");
    pulse_swap();
    traffic(8);
    snaps = n_snaps();
    first = periods();
    wait_periods(2, "after the second swap");
    if (n_snaps() != snaps + 1 || eqa_dpi_snapshot_period(u_loop_check.handle) != first + 2)
      $fatal(1, "TEST FAILED: snapshot of period %0d after the swap, expected the second",
             eqa_dpi_snapshot_period(u_loop_check.handle) - first);
    rollbacks = n_diverge;
    set_mu(0);
    for (int c = 0; c < 160 && n_diverge == rollbacks; c++) traffic(50);
    traffic(4);
    if (n_diverge != rollbacks + 1 || rollback_checked != n_diverge)
      $fatal(1, "TEST FAILED: %0d rollbacks after the second swap, %0d checked", n_diverge - rollbacks,
             rollback_checked);
    $display("swap hold: rollback to the snapshot of period %0d after the swap",
             eqa_dpi_snapshot_period(u_loop_check.handle) - first);
    set_mu(LOOP_MU);
    mode <= 2'd0;
  endtask

  // exact update
  logic ex_rst_n = 1'b0;
  logic ex_tr_valid = 1'b0;
  logic [31:0] ex_tr_index = 32'd0;
  logic [NS*10-1:0] ex_tr_s[4];
  logic ex_eq_valid = 1'b0;
  logic [31:0] ex_eq_index = 32'd0;
  logic [W*12-1:0] ex_eq_s[4];
  logic ex_fb_valid = 1'b0;
  logic [31:0] ex_fb_index = 32'd0;
  logic [W*12-1:0] ex_fb_s[4];
  logic [1:0] ex_mode = 2'd0;
  logic ex_init = 1'b0;
  logic ex_cmt_now = 1'b0;
  logic [5:0] ex_cmt_ntaps = 6'(NTAPS);
  logic [3:0] ex_cmt_mu = 4'd6;
  logic [3:0] ex_cmt_mu_track = 4'd10;
  logic ex_track = 1'b0;
  logic ex_cmt_mod = 1'b0;
  logic ex_cmt_valid = 1'b0;
  logic [15:0] ex_cmt_frame = 16'd0;
  logic ex_grid_valid = 1'b0;
  logic [31:0] ex_grid_start = 32'd0;
  logic [15:0] ex_grid_frame = 16'd0;
  int ex_acks = 0;
  wire [TAPSW-1:0] ex_taps;
  wire ex_load;
  wire ex_ack;
  wire [15:0] ex_power;
  wire ex_conv;
  wire [15:0] ex_rb, ex_sc;
  wire ex_dv, ex_sg;
  wire ex_align_ack;
  wire [31:0] ex_align_index;

  sbr_eqa #(
      .P(P),
      .NTAPS(NTAPS)
  ) u_exact (
      .clk(clk),
      .rst_n(ex_rst_n),
      .tr_valid(ex_tr_valid),
      .tr_index(ex_tr_index),
      .tr_xi(ex_tr_s[0]),
      .tr_xq(ex_tr_s[1]),
      .tr_yi(ex_tr_s[2]),
      .tr_yq(ex_tr_s[3]),
      .eq_valid(ex_eq_valid),
      .eq_index(ex_eq_index),
      .eq_xi(ex_eq_s[0]),
      .eq_xq(ex_eq_s[1]),
      .eq_yi(ex_eq_s[2]),
      .eq_yq(ex_eq_s[3]),
      .cpr_fb_valid(ex_fb_valid),
      .cpr_fb_index(ex_fb_index),
      .cpr_fb_xi(ex_fb_s[0]),
      .cpr_fb_xq(ex_fb_s[1]),
      .cpr_fb_yi(ex_fb_s[2]),
      .cpr_fb_yq(ex_fb_s[3]),
      .cdc_swap_ack(1'b0),
      .seq_eqa_mode(ex_mode),
      .seq_eqa_init(ex_init),
      .seq_eqa_track(ex_track),
      .ctl_eqa_div_thresh(16'h4000),
      .grid_valid(ex_grid_valid),
      .grid_start(ex_grid_start),
      .grid_frame(ex_grid_frame),
      .cmt_valid(ex_cmt_valid),
      .cmt_now(ex_cmt_now),
      .cmt_frame(ex_cmt_frame),
      .cmt_ntaps(ex_cmt_ntaps),
      .cmt_mu(ex_cmt_mu),
      .cmt_mu_track(ex_cmt_mu_track),
      .cmt_mod(ex_cmt_mod),
      .eqa_cmt_ack(ex_ack),
      .eqa_taps(ex_taps),
      .eqa_taps_load(ex_load),
      .eqa_sts_err_power(ex_power),
      .eqa_sts_converged(ex_conv),
      .eqa_sts_rollback_count(ex_rb),
      .eqa_sts_sing_count(ex_sc),
      .eqa_evt_diverge(ex_dv),
      .eqa_evt_sing(ex_sg),
      .fs_align_req(1'b0),
      .fs_align_skew(4'd0),
      .eqa_align_ack(ex_align_ack),
      .eqa_align_index(ex_align_index)
  );

  eqa_model_check #(
      .P(P),
      .NTAPS(NTAPS)
  ) u_exact_check (
      .clk(clk),
      .rst_n(ex_rst_n),
      .tr_valid(ex_tr_valid),
      .tr_index(ex_tr_index),
      .tr_xi(ex_tr_s[0]),
      .tr_xq(ex_tr_s[1]),
      .tr_yi(ex_tr_s[2]),
      .tr_yq(ex_tr_s[3]),
      .eq_valid(ex_eq_valid),
      .eq_index(ex_eq_index),
      .eq_xi(ex_eq_s[0]),
      .eq_xq(ex_eq_s[1]),
      .eq_yi(ex_eq_s[2]),
      .eq_yq(ex_eq_s[3]),
      .cpr_fb_valid(ex_fb_valid),
      .cpr_fb_index(ex_fb_index),
      .cpr_fb_xi(ex_fb_s[0]),
      .cpr_fb_xq(ex_fb_s[1]),
      .cpr_fb_yi(ex_fb_s[2]),
      .cpr_fb_yq(ex_fb_s[3]),
      .cdc_swap_ack(1'b0),
      .seq_eqa_mode(ex_mode),
      .seq_eqa_init(ex_init),
      .seq_eqa_track(ex_track),
      .ctl_eqa_div_thresh(16'h4000),
      .grid_valid(ex_grid_valid),
      .grid_start(ex_grid_start),
      .grid_frame(ex_grid_frame),
      .cmt_valid(ex_cmt_valid),
      .cmt_now(ex_cmt_now),
      .cmt_frame(ex_cmt_frame),
      .cmt_ntaps(ex_cmt_ntaps),
      .cmt_mu(ex_cmt_mu),
      .cmt_mu_track(ex_cmt_mu_track),
      .cmt_mod(ex_cmt_mod),
      .fs_align_req(1'b0),
      .fs_align_skew(4'd0),
      .eqa_cmt_ack(ex_ack),
      .eqa_taps(ex_taps),
      .eqa_taps_load(ex_load),
      .eqa_sts_err_power(ex_power),
      .eqa_sts_converged(ex_conv),
      .eqa_sts_rollback_count(ex_rb),
      .eqa_sts_sing_count(ex_sc),
      .eqa_evt_diverge(ex_dv),
      .eqa_evt_sing(ex_sg),
      .eqa_align_ack(ex_align_ack),
      .eqa_align_index(ex_align_index)
  );

  function automatic int ex_gain();
    return eqa_dpi_gain(u_exact_check.handle);
  endfunction

  function automatic int ex_period_blocks();
    return eqa_dpi_period_blocks(u_exact_check.handle);
  endfunction

  longint ex_eq_cycle, ex_fb_cycle, ex_load_cycle, ex_level_cycle;
  int ex_loads = 0;
  int ex_level_starts = 0;
  always @(posedge clk) begin
    if (ex_rst_n && u_exact.level_start) begin
      ex_level_cycle = cyc;
      ex_level_starts++;
    end
    if (ex_rst_n && ex_eq_valid) ex_eq_cycle = cyc;
    if (ex_rst_n && ex_fb_valid) ex_fb_cycle = cyc;
    if (ex_rst_n && ex_ack) ex_acks++;
    if (ex_rst_n && ex_load) begin
      ex_load_cycle = cyc;
      ex_loads++;
    end
  end

  int ex_index;


  function automatic int rnd_sym(input int radius);
    return $signed($urandom_range(2 * radius, 0)) - radius;
  endfunction

  // one block: input beat, output beat and, for DD, decision beat
  task automatic exact_block(input int blk_mode, input int mu, input int ntaps, input int qam,
                             input int amp, input int yamp, input int bad_tag, input int now = 1,
                             input int track = 0, input int mu_track = 10);
    int value;
    int loads_before;
    int level_before;
    longint expect_cycle;
    if (now) begin
      ex_cmt_now <= 1'b1;
      ex_cmt_mu <= 4'(mu);
      ex_cmt_mu_track <= 4'(mu_track);
      ex_cmt_ntaps <= 6'(ntaps);
      ex_cmt_mod <= qam[0];
    end
    ex_mode <= 2'(blk_mode);
    ex_track <= track[0];
    @(posedge clk);
    ex_cmt_now <= 1'b0;
    @(posedge clk);

    // input beat
    for (int l = 0; l < 4; l++)
    for (int k = 0; k < NS; k++) begin
      value = rnd_sym(amp);
      if (value > 511) value = 511;
      ex_tr_s[l][10*k+:10] <= 10'(value);
    end
    ex_tr_valid <= 1'b1;
    ex_tr_index <= 32'(ex_index);
    @(posedge clk);
    ex_tr_valid <= 1'b0;
    repeat (16) @(posedge clk);

    // output beat
    for (int l = 0; l < 4; l++)
    for (int m = 0; m < W; m++) ex_eq_s[l][12*m+:12] <= 12'(rnd_sym(yamp));
    ex_eq_valid <= 1'b1;
    ex_eq_index <= 32'(ex_index);
    @(posedge clk);
    ex_eq_valid <= 1'b0;
    loads_before = ex_loads;
    level_before = ex_level_starts;

    // every output beat has its decision beat, as in the receiver
    repeat (20) @(posedge clk);
    for (int l = 0; l < 4; l++)
    for (int m = 0; m < W; m++) ex_fb_s[l][12*m+:12] <= 12'(rnd_sym(yamp));
    ex_fb_valid <= 1'b1;
    ex_fb_index <= 32'(ex_index + bad_tag);
    @(posedge clk);
    ex_fb_valid <= 1'b0;
    repeat ((blk_mode == 3 ? 12 : 1) + LV) @(posedge clk);
    ex_index += W;

    // load count and latency, unless a level start initialized the unit
    if (ex_level_starts != level_before) return;
    if (blk_mode == 0 || bad_tag != 0) begin
      if (ex_loads != loads_before) $fatal(1, "TEST FAILED: load without a used block");
      return;
    end
    if (ex_loads != loads_before + 1) $fatal(1, "TEST FAILED: %0d loads after a block", ex_loads - loads_before);
    expect_cycle = (blk_mode == 3) ? ex_fb_cycle + 10 + LV : ex_eq_cycle + 14 + LV;
    if (ex_load_cycle != expect_cycle)
      $fatal(1, "TEST FAILED: load in cycle %0d, expected %0d", ex_load_cycle, expect_cycle);
  endtask

  // a HOLD block of fixed samples, which leaves the random sequence of the later tests as it was
  task automatic hold_block(input int b);
    ex_mode <= 2'd0;
    @(posedge clk);
    @(posedge clk);
    for (int l = 0; l < 4; l++)
      for (int k = 0; k < NS; k++) ex_tr_s[l][10*k+:10] <= 10'((97 * (8 * b + NS * l + k)) % 601 - 300);
    ex_tr_valid <= 1'b1;
    ex_tr_index <= 32'(ex_index);
    @(posedge clk);
    ex_tr_valid <= 1'b0;
    repeat (16) @(posedge clk);
    for (int l = 0; l < 4; l++)
      for (int m = 0; m < W; m++) ex_eq_s[l][12*m+:12] <= 12'((53 * (b + W * l + m)) % 1201 - 600);
    ex_eq_valid <= 1'b1;
    ex_eq_index <= 32'(ex_index);
    @(posedge clk);
    ex_eq_valid <= 1'b0;
    repeat (20) @(posedge clk);
    for (int l = 0; l < 4; l++)
      for (int m = 0; m < W; m++) ex_fb_s[l][12*m+:12] <= 12'((71 * (b + W * l + m)) % 1201 - 600);
    ex_fb_valid <= 1'b1;
    ex_fb_index <= 32'(ex_index);
    @(posedge clk);
    ex_fb_valid <= 1'b0;
    repeat (1 + LV) @(posedge clk);
    ex_index += W;
  endtask

  task automatic run_exact();
    int nblk;
    nblk = 0;
    for (int l = 0; l < 4; l++) begin
      ex_tr_s[l] = '0;
      ex_eq_s[l] = '0;
      ex_fb_s[l] = '0;
    end
    // traffic, then a reset in the middle of a block
    ex_rst_n <= 1'b1;
    ex_index = 1000;
    exact_block(1, 3, NTAPS, 0, 300, 700, 0);
    ex_tr_valid <= 1'b1;
    ex_tr_index <= 32'(ex_index);
    @(posedge clk);
    ex_rst_n <= 1'b0;
    ex_tr_valid <= 1'b0;
    repeat (3) @(posedge clk);
    ex_rst_n <= 1'b1;
    ex_index = 32'hffff_ffd3;
    // directed and random blocks in every mode
    exact_block(1, 0, NTAPS, 0, 200, 600, 0);
    exact_block(1, 1, NTAPS, 0, 200, 600, 0);
    exact_block(2, 2, NTAPS, 1, 300, 700, 0);
    exact_block(1, 3, NTAPS, 0, 200, 600, 0);
    exact_block(1, 12, NTAPS, 0, 300, 400, 0);
    exact_block(2, 6, NTAPS, 1, 511, 700, 0);
    exact_block(3, 4, NTAPS, 0, 300, 600, 0);
    exact_block(3, 5, NTAPS, 0, 300, 600, 7);
    exact_block(0, 5, NTAPS, 0, 300, 600, 0);
    exact_block(1, 9, 5, 1, 250, 2047, 0);
    for (int b = 0; b < 24; b++) begin
      int md;
      md = 1 + $urandom_range(2, 0);
      exact_block(md, $urandom_range(15, 0), 1 + 2 * $urandom_range(C, 0), $urandom_range(1, 0),
                  50 + $urandom_range(461, 0), 100 + $urandom_range(1900, 0), 0, 1, b % 2,
                  (7 * b) % 16);
      nblk++;
    end
    // step size, tap count and modulation scheduled for frame 100, which starts at the
    // third beat from here
    exact_block(1, 9, NTAPS, 0, 300, 900, 0);
    ex_grid_valid <= 1'b1;
    ex_grid_start <= 32'(ex_index + 2 * W);
    ex_grid_frame <= 16'd100;
    @(posedge clk);
    ex_cmt_valid <= 1'b1;
    ex_cmt_frame <= 16'd100;
    ex_cmt_mu <= 4'd5;
    ex_cmt_mu_track <= 4'd11;
    ex_cmt_ntaps <= 6'd9;
    ex_cmt_mod <= 1'b1;
    @(posedge clk);
    ex_cmt_valid <= 1'b0;
    exact_block(1, 9, NTAPS, 0, 300, 900, 0, 0);
    exact_block(1, 9, NTAPS, 0, 300, 900, 0, 0);
    if (ex_acks != 0) $fatal(1, "TEST FAILED: commit acknowledged early");
    exact_block(1, 5, 9, 1, 300, 900, 0, 0, 0, 11);
    exact_block(1, 5, 9, 1, 300, 900, 0, 0, 0, 11);
    exact_block(3, 5, 9, 1, 300, 900, 0, 0, 1, 11);
    if (ex_acks != 1) $fatal(1, "TEST FAILED: %0d commit acknowledgements", ex_acks);
    ex_grid_valid <= 1'b0;
    // initialization
    ex_init <= 1'b1;
    @(posedge clk);
    ex_init <= 1'b0;
    repeat (3) @(posedge clk);
    exact_block(1, 2, NTAPS, 0, 511, 1500, 0);
    $display("exact: %0d blocks checked", nblk + 18);
  endtask

  // the tracking step and the decision-directed gain, after the closed loop so that the loop
  // sees the same random sequence as before these blocks existed
  task automatic run_exact_gain();
    int nblk;
    nblk = 0;
    // the initialization of run_exact came before the first level, which initializes again
    for (int b = 0; b < 2 * 2048 / P && ex_level_starts == 0; b++) hold_block(b);
    if (ex_level_starts != 1 || ex_load_cycle != ex_level_cycle + 1)
      $fatal(1, "TEST FAILED: %0d level starts, load in cycle %0d after the level start", ex_level_starts,
             ex_load_cycle - ex_level_cycle);
    $display("exact: level start after the initialization, start set loaded in the next cycle");
    exact_block(3, 4, NTAPS, 0, 300, 600, 0, 1, 1, 9);
    // a whole period of decision-directed blocks sets the gain, which the next blocks use
    ex_init <= 1'b1;
    @(posedge clk);
    ex_init <= 1'b0;
    repeat (3) @(posedge clk);
    for (int b = 0; b < PERIOD; b++) exact_block(3, 12, NTAPS, 0, 300, 30 + (b % 7) * 10, 0, 1, b % 2, 13);
    if (ex_gain() == 16384) $fatal(1, "TEST FAILED: gain not set by the period");
    $display("exact: gain %0d after a decision-directed period, error power %0d", ex_gain(), ex_power);
    exact_block(3, 6, NTAPS, 1, 300, 1500, 0);
    exact_block(3, 6, NTAPS, 1, 300, 1500, 0, 1, 1, 7);
    exact_block(3, 6, NTAPS, 1, 300, 1500, 0, 1, 1, 10);
    exact_block(3, 9, NTAPS, 1, 300, 1500, 0, 1, 1, 1);
    // a blind block after DD ones drops the open period and keeps the gain
    begin
      int gain_before, nloop;
      nloop = 0;
      while (ex_period_blocks() != PERIOD - 1) begin
        exact_block(3, 12, NTAPS, 0, 300, 40 + (nloop % 5) * 10, 0);
        nloop++;
      end
      gain_before = ex_gain();
      exact_block(1, 12, NTAPS, 0, 300, 40, 0);
      if (ex_period_blocks() != 1 || ex_gain() != gain_before)
        $fatal(1, "TEST FAILED: blind block after DD ones did not open a period");
      // the DD block after it opens a new period
      exact_block(3, 6, NTAPS, 1, 300, 1500, 0);
      if (ex_period_blocks() != 1) $fatal(1, "TEST FAILED: DD block after a blind one did not open a period");
      nblk += nloop;
    end
    $display("exact: %0d gain blocks checked", nblk + PERIOD + 5);
  endtask

  // kicks: CMA on outputs that each carry an even mixture of two QPSK sources rests on a plateau
  // and reads deep, so every fourth period kicks; the mixture has no phase difference between the
  // outputs, so its verdict reads not odd and every kick is even; separated outputs then converge
  import "DPI-C" function int eqa_dpi_kicks(input int h);
  int ex_kicks = 0;
  int ex_kicks_checked = 0;
  logic ex_kick_q = 1'b0;
  logic [TAPSW-1:0] ex_kick_from;

  function automatic int half(input int v);
    return v >>> 1;
  endfunction

  always @(posedge clk) begin
    if (ex_rst_n && ex_kick_q) begin
      if (!ex_load) $fatal(1, "TEST FAILED: no load after a kick");
      for (int t = 0; t < NTAPS; t++)
        for (int i = 0; i < 2; i++) begin
          int xr, xi, yr, yi, nxr, nxi, nyr, nyi;
          xr = tap_of(ex_kick_from, i, t, 0);
          xi = tap_of(ex_kick_from, i, t, 1);
          yr = tap_of(ex_kick_from, i + 2, t, 0);
          yi = tap_of(ex_kick_from, i + 2, t, 1);
          nxr = half(xr + yr);
          nxi = half(xi + yi);
          nyr = half(yr - xr);
          nyi = half(yi - xi);
          if (tap_of(ex_taps, i, t, 0) != nxr || tap_of(ex_taps, i, t, 1) != nxi ||
              tap_of(ex_taps, i + 2, t, 0) != nyr || tap_of(ex_taps, i + 2, t, 1) != nyi) begin
            $display("kick %0d: tap %0d of input %0d is not the half sum and difference", ex_kicks, t, i);
            $fatal(1, "TEST FAILED");
          end
        end
      ex_kicks_checked++;
    end
    ex_kick_q <= ex_rst_n && u_exact.kick_q;
    if (ex_rst_n && u_exact.kick_q) begin
      ex_kicks++;
      ex_kick_from <= ex_taps;
    end
  end

  // one beat per cycle, the output beat 16 beats behind its input beat
  task automatic kick_traffic(input int nbeats, input int mixed);
    for (int b = 0; b < nbeats + 16; b++) begin
      ex_tr_valid <= 1'b0;
      ex_eq_valid <= 1'b0;
      if (b < nbeats) begin
        for (int l = 0; l < 4; l++)
          for (int k = 0; k < NS; k++) ex_tr_s[l][10*k+:10] <= 10'(rnd_sym(200));
        ex_tr_valid <= 1'b1;
        ex_tr_index <= 32'(ex_index + b * W);
      end
      if (b >= 16) begin
        for (int m = 0; m < W; m++) begin
          int xr, xi, yr, yi;
          xr = $urandom_range(1, 0) ? 1 : -1;
          xi = $urandom_range(1, 0) ? 1 : -1;
          yr = $urandom_range(1, 0) ? 1 : -1;
          yi = $urandom_range(1, 0) ? 1 : -1;
          // rms radius 512
          if (mixed) begin
            ex_eq_s[0][12*m+:12] <= 12'(256 * (xr + yr));
            ex_eq_s[1][12*m+:12] <= 12'(256 * (xi + yi));
            ex_eq_s[2][12*m+:12] <= 12'(256 * (xr - yr));
            ex_eq_s[3][12*m+:12] <= 12'(256 * (xi - yi));
          end else begin
            ex_eq_s[0][12*m+:12] <= 12'(362 * xr);
            ex_eq_s[1][12*m+:12] <= 12'(362 * xi);
            ex_eq_s[2][12*m+:12] <= 12'(362 * yr);
            ex_eq_s[3][12*m+:12] <= 12'(362 * yi);
          end
        end
        ex_eq_valid <= 1'b1;
        ex_eq_index <= 32'(ex_index + (b - 16) * W);
      end
      @(posedge clk);
    end
    ex_tr_valid <= 1'b0;
    ex_eq_valid <= 1'b0;
    ex_index += nbeats * W;
  endtask

  task automatic run_exact_kick();
    ex_rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    ex_rst_n <= 1'b1;
    ex_index = 0;
    ex_cmt_now <= 1'b1;
    ex_cmt_mu <= 4'd9;
    ex_cmt_ntaps <= 6'(NTAPS);
    ex_cmt_mod <= 1'b0;
    ex_mode <= 2'd1;
    @(posedge clk);
    ex_cmt_now <= 1'b0;
    kick_traffic(9 * PERIOD, 1);
    $display("kick: %0d kicks on an even mixture, %0d checked, the model counts %0d", ex_kicks,
             ex_kicks_checked, eqa_dpi_kicks(u_exact_check.handle));
    if (ex_kicks != 2 || ex_kicks_checked != 2 || eqa_dpi_kicks(u_exact_check.handle) != 2)
      $fatal(1, "TEST FAILED: two kicks expected on an even mixture");
    if (ex_conv) $fatal(1, "TEST FAILED: convergence flag on an even mixture");
    kick_traffic(6 * PERIOD, 0);
    $display("kick: none on separated outputs, converged %0d, error power %0d", ex_conv, ex_power);
    if (ex_kicks != 2 || eqa_dpi_kicks(u_exact_check.handle) != 2)
      $fatal(1, "TEST FAILED: kick on separated outputs");
    if (!ex_conv) $fatal(1, "TEST FAILED: separated outputs did not converge");
    ex_mode <= 2'd0;
  endtask

  import "DPI-C" function int eqa_dpi_level_shift(input int h);

  // one level window of samples low and low + 1 on symbol lane 0, with as many of low + 1 as
  // put M on the threshold, or one fewer; the other samples must not count. Beat gap, if any,
  // has eight zero samples, and restart resets the unit first.
  task automatic level_window(input int low, input int threshold, input int fewer, input int expect_n,
                              input int gap = -1, input int restart = 1);
    int beats, raised, sum, mean, seen;
    beats = 2048 / P;
    raised = (8 * beats * (threshold - low * low) + 2 * low) / (2 * low + 1) - fewer;
    ex_mode <= 2'd0;
    if (restart) begin
      ex_rst_n <= 1'b0;
      repeat (3) @(posedge clk);
      ex_rst_n <= 1'b1;
      @(posedge clk);
    end

    sum = 0;
    for (int b = 0; b < beats; b++) begin
      for (int l = 0; l < 4; l++)
        for (int k = 0; k < NS; k++) begin
          int value;
          value = 500;
          if (k < 2) begin
            value = (8 * b + 2 * l + k < raised) ? low + 1 : low;
            if (k == 1) value = -value;
            if (b == gap) value = 0;
            sum += value * value;
          end
          ex_tr_s[l][10*k+:10] <= 10'(value);
        end
      ex_tr_valid <= 1'b1;
      ex_tr_index <= 32'(ex_index);
      ex_index += W;
      @(posedge clk);
      if (b % 5 == 4) begin
        ex_tr_valid <= 1'b0;
        @(posedge clk);
      end
    end
    ex_tr_valid <= 1'b0;
    repeat (8) @(posedge clk);

    mean = sum >> (14 - $clog2(P));
    seen = int'(u_exact.u_level.level_shift);
    $display("level: M %0d, n %0d, model %0d", mean, seen, eqa_dpi_level_shift(u_exact_check.handle));
    if (gap < 0 && mean != threshold - fewer)
      $fatal(1, "TEST FAILED: window gave M = %0d, meant %0d", mean, threshold - fewer);
    if (seen != expect_n || eqa_dpi_level_shift(u_exact_check.handle) != expect_n)
      $fatal(1, "TEST FAILED: n %0d, model %0d, expected %0d at M = %0d", seen,
             eqa_dpi_level_shift(u_exact_check.handle), expect_n, mean);
  endtask

  // n on both sides of the thresholds of 23,170 and 11,585, a window with a zero beat that
  // leaves n, and blocks that use it
  task automatic run_level();
    level_window(152, 23170, 0, 1);
    exact_block(1, 6, NTAPS, 0, 300, 700, 0);
    exact_block(3, 15, NTAPS, 0, 300, 600, 0);
    level_window(152, 23170, 1, 0);
    level_window(107, 11585, 0, 0);
    level_window(107, 11585, 1, -1);
    level_window(152, 23170, 0, -1, 7, 0);
    exact_block(1, 6, NTAPS, 0, 300, 700, 0);
    exact_block(1, 0, NTAPS, 0, 300, 700, 0);
    exact_block(2, 1, NTAPS, 1, 300, 700, 0);
    $display("level: 5 windows and 5 blocks checked");
  endtask

  // sequence
  int seed;
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = SEED;
    void'($urandom(seed));
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    run_exact();
    run_loop();
    run_exact_gain();
    run_swap_hold();
    run_exact_kick();
    run_level();
    $display("tap loads checked against the model: loop %0d, exact %0d", u_loop_check.loads_checked,
             u_exact_check.loads_checked);
    $display("TEST PASSED");
    $finish;
  end

endmodule
