module tb;
  parameter P = 8;
  localparam W = P + 1;
  localparam YW = 12;
  localparam NFILL = (63 + W - 1) / W;

  int lanes = W;
  int bits16 = 16;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #1 clk = ~clk;

  reg cpr_valid = 1'b0;
  reg [31:0] cpr_index = 32'd0;
  reg [W*YW-1:0] cpr_xi = '0;
  reg [W*YW-1:0] cpr_xq = '0;
  reg [W*YW-1:0] cpr_yi = '0;
  reg [W*YW-1:0] cpr_yq = '0;
  reg seq_fs_en = 1'b0;
  reg [3:0] lock_n = 4'd2;
  reg [3:0] unlock_n = 4'd2;

  wire fs_valid;
  wire [31:0] fs_index;
  wire [W*YW-1:0] fs_xi;
  wire [W*YW-1:0] fs_xq;
  wire [W*YW-1:0] fs_yi;
  wire [W*YW-1:0] fs_yq;
  wire grid_valid;
  wire grid_load;
  wire [31:0] grid_start;
  wire [15:0] grid_frame;
  wire grid_swap;
  wire grid_conj;
  wire [1:0] grid_quad_x;
  wire [1:0] grid_quad_y;
  wire fs_sts_lock;
  wire fs_sts_frnum_ok;
  wire [15:0] fs_sts_check_fail;
  wire [11:0] fs_sts_pol_skew;
  wire fs_evt_lost;
  wire fs_align_req;
  wire [3:0] fs_align_skew;
  reg eqa_align_ack = 1'b0;
  reg [31:0] eqa_align_index = 32'd0;

  sbr_fs #(
      .P(P)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .cpr_valid(cpr_valid),
      .cpr_index(cpr_index),
      .cpr_xi(cpr_xi),
      .cpr_xq(cpr_xq),
      .cpr_yi(cpr_yi),
      .cpr_yq(cpr_yq),
      .seq_fs_en(seq_fs_en),
      .ctl_fs_lock_n(lock_n),
      .ctl_fs_unlock_n(unlock_n),
      .fs_valid(fs_valid),
      .fs_index(fs_index),
      .fs_xi(fs_xi),
      .fs_xq(fs_xq),
      .fs_yi(fs_yi),
      .fs_yq(fs_yq),
      .grid_valid(grid_valid),
      .grid_load(grid_load),
      .grid_start(grid_start),
      .grid_frame(grid_frame),
      .grid_swap(grid_swap),
      .grid_conj(grid_conj),
      .grid_quad_x(grid_quad_x),
      .grid_quad_y(grid_quad_y),
      .fs_sts_lock(fs_sts_lock),
      .fs_sts_frnum_ok(fs_sts_frnum_ok),
      .fs_sts_check_fail(fs_sts_check_fail),
      .fs_sts_pol_skew(fs_sts_pol_skew),
      .fs_evt_lost(fs_evt_lost),
      .fs_align_req(fs_align_req),
      .fs_align_skew(fs_align_skew),
      .eqa_align_ack(eqa_align_ack),
      .eqa_align_index(eqa_align_index)
  );

  // known sequences and check code, written from the frame format
  function automatic bit [255:0] prbs(input bit [14:0] seed);
    bit [14:0] s;
    bit b;
    bit [255:0] r;
    s = seed;
    for (int n = 0; n < 256; n++) begin
      b = s[14] ^ s[13];
      s = {s[13:0], b};
      r[n] = b;
    end
    return r;
  endfunction

  function automatic bit [7:0] crc8(input bit [15:0] v);
    bit [7:0] c;
    bit fb;
    c = 0;
    for (int n = bits16 - 1; n >= 0; n--) begin
      fb = c[7] ^ v[n];
      c = {c[6:0], 1'b0} ^ (fb ? 8'h07 : 8'h00);
    end
    return c;
  endfunction

  function automatic bit [23:0] codeword(input bit [15:0] f);
    bit [23:0] c;
    bit [7:0] r;
    r = crc8(f);
    for (int k = 0; k < bits16; k++) c[k] = f[15-k];
    for (int k = 0; k < bits16 / 2; k++) c[16+k] = r[7-k];
    return c;
  endfunction

  bit [255:0] train_raw[2];
  bit [255:0] pilot_raw[2];

  // scenario
  longint fs0;
  bit [15:0] f0;
  bit mod16;
  bit ch_swap;
  bit ch_conj;
  int ch_rot[2];
  int ydelay;
  int xdelay;
  int ydelay_new;
  int xdelay_new;
  longint fence;
  longint garble_first;
  longint garble_last;
  longint flip_frame;
  longint wrong_frame;
  longint next_index;
  int density;
  int noise;
  longint cycle;

  function automatic void tx_symbol(input int pol, input longint i, output int si, output int sq);
    longint d;
    longint n;
    int pos;
    int amp;
    int k;
    bit [15:0] f;
    bit [23:0] cw;
    bit neg;
    d = i - fs0;
    n = d / 4096;
    pos = int'(d % 4096);
    amp = mod16 ? 486 : 362;
    if (pos < 64 && !(n >= garble_first && n <= garble_last)) begin
      si = train_raw[pol][2*pos] ? -amp : amp;
      sq = train_raw[pol][2*pos+1] ? -amp : amp;
    end else if (pos >= 64 && pos % 32 == 0) begin
      k = pos / 32 - 2;
      f = f0 + 16'(n);
      if (n == wrong_frame) f = f + 16'd7;
      cw = codeword(f);
      neg = (k < 24) ? cw[k] : 1'b0;
      if (n == flip_frame && k == 5) neg = !neg;
      si = (pilot_raw[pol][2*k] ^ neg) ? -amp : amp;
      sq = (pilot_raw[pol][2*k+1] ^ neg) ? -amp : amp;
    end else if (mod16) begin
      si = ($urandom_range(1) ? 1 : -1) * ($urandom_range(1) ? 486 : 162);
      sq = ($urandom_range(1) ? 1 : -1) * ($urandom_range(1) ? 486 : 162);
    end else begin
      si = $urandom_range(1) ? 362 : -362;
      sq = $urandom_range(1) ? 362 : -362;
    end
  endfunction

  function automatic int clip(input int v);
    if (v > 2047) return 2047;
    if (v < -2048) return -2048;
    return v;
  endfunction

  function automatic void rx_symbol(input int pol, input longint i, output int ri, output int rq);
    int si;
    int sq;
    int t;
    int delay;
    if (i >= fence) delay = (pol == 1) ? ydelay_new : xdelay_new;
    else delay = (pol == 1) ? ydelay : xdelay;
    tx_symbol(ch_swap ? 1 - pol : pol, i - delay, si, sq);
    if (ch_conj) sq = -sq;
    for (int r = 0; r < ch_rot[pol]; r++) begin
      t  = si;
      si = -sq;
      sq = t;
    end
    ri = clip(si + $urandom_range(2 * noise) - noise);
    rq = clip(sq + $urandom_range(2 * noise) - noise);
  endfunction

  // beat history for the output check
  bit hist_valid[longint];
  bit [31:0] hist_index[longint];
  bit [4*W*YW-1:0] hist_data[longint];
  longint beat_cycle[longint];
  longint load_cycle;
  bit load_swap;
  bit load_conj;
  bit model_swap;
  bit model_conj;
  bit pend_apply;
  bit seen_load;
  bit seen_lost;
  longint lost_cycle;
  int errors;

  task automatic fail(input string msg);
    $display("FAIL cycle %0d: %s", cycle, msg);
    $fatal(1, "mismatch");
  endtask

  function automatic bit [YW-1:0] neg12(input bit [YW-1:0] v);
    if (v == 12'h800) return 12'h7ff;
    return -v;
  endfunction

  // drive one cycle
  task automatic step();
    int ri;
    int rq;
    bit v;
    bit [4*W*YW-1:0] data;
    @(negedge clk);
    cycle++;
    check_outputs();
    watch_alignment();
    v = rst_n && ($urandom_range(99) < density);
    cpr_valid <= v;
    hist_valid[cycle] = v;
    if (v) begin
      for (int m = 0; m < lanes; m++) begin
        rx_symbol(0, next_index + m, ri, rq);
        data[YW*m+:YW] = YW'(ri);
        data[W*YW+YW*m+:YW] = YW'(rq);
        rx_symbol(1, next_index + m, ri, rq);
        data[2*W*YW+YW*m+:YW] = YW'(ri);
        data[3*W*YW+YW*m+:YW] = YW'(rq);
        beat_cycle[next_index+m] = cycle;
      end
      cpr_index <= 32'(next_index);
      cpr_xi <= data[0+:W*YW];
      cpr_xq <= data[W*YW+:W*YW];
      cpr_yi <= data[2*W*YW+:W*YW];
      cpr_yq <= data[3*W*YW+:W*YW];
      hist_index[cycle] = 32'(next_index);
      hist_data[cycle] = data;
      next_index += W;
    end
  endtask

  // adaptation-unit stand-in: acknowledges a request after ack_delay cycles and moves the
  // lagging polarization for beats from ack_lag beats after the current one
  bit eqa_on;
  int ack_delay;
  int ack_lag;
  int ack_wait;
  int acks;
  longint req_cycle;
  longint ack_cycle;
  longint skew_cycle;
  longint skew_clear_cycle;
  int req_skew;
  bit last_req;
  bit [11:0] last_skew;
  bit last_lock;
  longint lock_cycle;

  task automatic watch_alignment();
    if (fs_align_req && !last_req) begin
      req_cycle = cycle;
      req_skew  = int'($signed(fs_align_skew));
    end
    if (fs_sts_pol_skew != 0 && last_skew == 0) skew_cycle = cycle;
    if (fs_sts_pol_skew == 0 && last_skew != 0) skew_clear_cycle = cycle;
    if (fs_sts_lock && !last_lock) lock_cycle = cycle;
    last_lock = fs_sts_lock;
    last_req = fs_align_req;
    last_skew = fs_sts_pol_skew;
    eqa_align_ack <= 1'b0;
    if (eqa_on && fs_align_req && !eqa_align_ack) begin
      if (ack_wait < ack_delay) begin
        ack_wait++;
      end else begin
        ack_wait = 0;
        acks++;
        ack_cycle = cycle;
        fence = next_index + longint'(W * ack_lag);
        eqa_align_index <= 32'(fence);
        if (req_skew > 0) ydelay_new = ydelay - req_skew;
        else xdelay_new = xdelay + req_skew;
        eqa_align_ack <= 1'b1;
      end
    end
  endtask

  task automatic check_outputs();
    bit [4*W*YW-1:0] d;
    bit [W*YW-1:0] exi;
    bit [W*YW-1:0] exq;
    bit [W*YW-1:0] eyi;
    bit [W*YW-1:0] eyq;
    bit sw;
    bit cj;
    if (grid_load) begin
      seen_load = 1;
      load_cycle = cycle;
      pend_apply = 1;
      load_swap = grid_swap;
      load_conj = grid_conj;
      if (!grid_valid) fail("grid_load without grid_valid");
      if (grid_quad_x !== 2'(exp_quad(0)) || grid_quad_y !== 2'(exp_quad(1))) begin
        $display("swap %0d conj %0d rotation %0d %0d: quad x %0d y %0d expected %0d %0d", ch_swap,
                 ch_conj, ch_rot[0], ch_rot[1], grid_quad_x, grid_quad_y, exp_quad(0), exp_quad(1));
        fail("grid quadrant");
      end
      apply_quadrant();
    end
    if (fs_evt_lost) begin
      seen_lost = 1;
      lost_cycle = cycle;
      if (grid_valid) fail("fs_evt_lost with grid_valid high");
    end
    if (!hist_valid.exists(cycle - 2)) return;
    if (fs_valid !== hist_valid[cycle-2]) fail("fs_valid pattern");
    if (!fs_valid) return;
    d = hist_data[cycle-2];
    if (pend_apply && cycle >= load_cycle + 1) begin
      pend_apply = 0;
      model_swap = load_swap;
      model_conj = load_conj;
    end
    sw = model_swap;
    cj = model_conj;
    exi = sw ? d[2*W*YW+:W*YW] : d[0+:W*YW];
    exq = sw ? d[3*W*YW+:W*YW] : d[W*YW+:W*YW];
    eyi = sw ? d[0+:W*YW] : d[2*W*YW+:W*YW];
    eyq = sw ? d[W*YW+:W*YW] : d[3*W*YW+:W*YW];
    if (cj) begin
      for (int m = 0; m < lanes; m++) begin
        exq[YW*m+:YW] = neg12(exq[YW*m+:YW]);
        eyq[YW*m+:YW] = neg12(eyq[YW*m+:YW]);
      end
    end
    if (fs_index !== hist_index[cycle-2]) fail("fs_index");
    if (fs_xi !== exi || fs_xq !== exq || fs_yi !== eyi || fs_yq !== eyq) begin
      $display("swap %0d conj %0d", sw, cj);
      fail("fs output symbols");
    end
  endtask

  // the carrier-phase unit adds the quadrant to its own X and Y counters, which derotates
  // each input polarization by j^-quad ahead of swap and conjugation
  function automatic void apply_quadrant();
    ch_rot[0] = (ch_rot[0] + 4 - int'(grid_quad_x)) % 4;
    ch_rot[1] = (ch_rot[1] + 4 - int'(grid_quad_y)) % 4;
  endfunction

  // start a new stream after a reset in mid-traffic
  task automatic restart(input int lane, input bit swap, input bit conj, input int kx, input int ky,
                         input bit m16, input int ndelay);
    longint base;
    repeat ($urandom_range(5)) step();
    rst_n = 1'b0;
    hist_valid.delete();
    hist_data.delete();
    hist_index.delete();
    beat_cycle.delete();
    step();
    step();
    rst_n = 1'b1;
    seen_load = 0;
    seen_lost = 0;
    load_swap = 0;
    load_conj = 0;
    model_swap = 0;
    model_conj = 0;
    pend_apply = 0;
    base = longint'($urandom()) + 64'h0000_0000_8000_0000 * longint'($urandom_range(1));
    next_index = base;
    // a frame start lands on the chosen lane of some beat
    fs0 = base + longint'(W * (3 + $urandom_range(20)) + lane) - 4096 * 8;
    f0 = 16'($urandom());
    ch_swap = swap;
    ch_conj = conj;
    ch_rot[0] = kx;
    ch_rot[1] = ky;
    mod16 = m16;
    ydelay = ndelay;
    xdelay = 0;
    ydelay_new = ndelay;
    xdelay_new = 0;
    fence = 64'h7fff_ffff_ffff_ffff;
    eqa_on = 0;
    acks = 0;
    ack_wait = 0;
    req_cycle = -1;
    ack_cycle = -1;
    skew_cycle = -1;
    skew_clear_cycle = -1;
    garble_first = -10;
    garble_last = -10;
    flip_frame = -10;
    wrong_frame = -10;
  endtask

  function automatic longint frame_of(input longint i);
    return (i - fs0) / 4096;
  endfunction

  // input p is j^ch_rot[p] times its expected symbol, whatever the swap and conjugation
  function automatic int exp_quad(input int p);
    return ch_rot[p] % 4;
  endfunction

  task automatic wait_frame_pos(input longint n, input int pos);
    while (next_index <= fs0 + 4096 * n + pos) step();
  endtask

  // the read of frame n has completed
  task automatic wait_read(input longint n);
    wait_frame_pos(n, 800);
    repeat (10) step();
  endtask

  // acquisition from a fresh stream, checks the published grid
  task automatic acquire(input longint first_frame);
    longint l;
    longint t800;
    l = first_frame + lock_n - 1;
    wait_frame_pos(l + 1, 64);
    if (!seen_load) fail($sformatf("no grid after frame %0d", l));
    t800 = beat_cycle[fs0+4096*l+800];
    if (load_cycle != t800 + 7) fail($sformatf("grid_load at %0d, expected %0d", load_cycle, t800 + 7));
    if (lock_cycle != beat_cycle[fs0+4096*l+63] + 9)
      fail($sformatf("fs_sts_lock rose at %0d, expected %0d", lock_cycle, beat_cycle[fs0+4096*l+63] + 9));
    if (grid_start !== 32'(fs0 + 4096 * (l + 1))) fail("grid_start");
    if (grid_frame !== 16'(f0 + 16'(l + 1))) fail("grid_frame");
    if (grid_swap !== ch_swap || grid_conj !== ch_conj) fail("grid swap or conj");
    if (!fs_sts_frnum_ok || !fs_sts_lock) fail("status after publication");
    if (ch_rot[0] != 0 || ch_rot[1] != 0) fail("quadrant convention leaves a rotation");
  endtask

  function automatic longint first_findable();
    longint first_start;
    longint n;
    first_start = next_index + NFILL * W - 63;
    n = (first_start - fs0 + 4095) / 4096;
    return n;
  endfunction

  // steady frames: every read must pass
  task automatic steady(input int frames);
    bit [15:0] fails;
    longint n;
    fails = fs_sts_check_fail;
    n = frame_of(next_index);
    wait_read(n + frames);
    if (!grid_valid || !fs_sts_frnum_ok || fs_sts_check_fail !== fails) fail("steady tracking");
  endtask

  int unsigned seed;
  int ncases;
  int kx;
  int ky;
  longint n;
  bit [15:0] fails0;

  initial begin
    seed = 1;
    void'($urandom(seed));
    train_raw[0] = prbs(15'h6b35);
    train_raw[1] = prbs(15'h1d2c);
    pilot_raw[0] = prbs(15'h1234);
    pilot_raw[1] = prbs(15'h4321);
    if (crc8(16'h0001) != 8'h07 || crc8(16'h1234) != 8'hf1) fail("crc reference");
    cycle = 0;
    density = 100 * P / W;
    noise = 40;
    errors = 0;
    fs0 = 0;
    next_index = 0;
    garble_first = -10;
    garble_last = -10;
    flip_frame = -10;
    wrong_frame = -10;
    seq_fs_en = 1'b1;

    // every combination of swap, conjugation and X quadrant, frame start on every lane
    // the Y quadrant always differs from the X one, so a mix-up of the two shows
    ncases = (W > 16) ? W : 16;
    for (int c = 0; c < ncases; c++) begin
      kx = (c >> 2) % 4;
      ky = (kx + 1 + c % 2) % 4;
      lock_n = (c % 3 == 2) ? 4'd3 : 4'd2;
      noise = (c % 4 == 3) ? 300 : 40;
      restart(c % W, c[0], c[1], kx, ky, c[2] ^ c[4], 0);
      acquire(first_findable());
      steady(2);
      $display("case %0d: swap %0d conj %0d quad %0d %0d lane %0d passed", c, c[0], c[1], kx, ky,
               c % W);
    end

    // frame-number check failures: a flipped pilot and a wrong number
    noise = 40;
    restart(3, 1, 0, 1, 2, 0, 0);
    lock_n = 2;
    acquire(first_findable());
    n = frame_of(next_index);
    flip_frame = n + 1;
    wrong_frame = n + 2;
    fails0 = fs_sts_check_fail;
    wait_read(n + 1);
    if (fs_sts_check_fail !== fails0 + 1 || fs_sts_frnum_ok) fail("flipped pilot not counted");
    wait_read(n + 2);
    if (fs_sts_check_fail !== fails0 + 2 || fs_sts_frnum_ok) fail("wrong number not counted");
    wait_read(n + 3);
    if (fs_sts_check_fail !== fails0 + 2 || !fs_sts_frnum_ok || !grid_valid) fail("recovery");
    $display("frame-number failures counted");

    // loss of lock and relock
    unlock_n = 3;
    n = frame_of(next_index) + 1;
    garble_first = n;
    garble_last = n + 2;
    wait_frame_pos(n + 2, 4000);
    if (!grid_valid || seen_lost) fail("grid dropped too early");
    wait_frame_pos(n + 3, 0);
    step();
    step();
    if (!seen_lost || grid_valid) fail("grid not dropped");
    if (lost_cycle != beat_cycle[fs0+4096*(n+3)] + 2) fail("drop timing");
    seen_load = 0;
    acquire(n + 3);
    steady(1);
    $display("loss of lock and relock passed");

    // the read of the frame that lost lock is still a check, good after a failed one
    n = frame_of(next_index) + 1;
    garble_first = n;
    garble_last = n + 2;
    flip_frame = n + 1;
    fails0 = fs_sts_check_fail;
    wait_frame_pos(n + 2, 4000);
    if (!grid_valid || !fs_sts_frnum_ok || fs_sts_check_fail !== fails0 + 1)
      fail("good read after loss of lock not passed");
    seen_lost = 0;
    wait_frame_pos(n + 3, 0);
    step();
    step();
    if (!seen_lost || grid_valid || fs_sts_frnum_ok) fail("grid not dropped after a good read");
    seen_load = 0;
    acquire(n + 3);

    // and a wrong number in that frame is counted
    n = frame_of(next_index) + 1;
    garble_first = n;
    garble_last = n + 2;
    wrong_frame = n + 2;
    fails0 = fs_sts_check_fail;
    wait_frame_pos(n + 2, 4000);
    if (!grid_valid || fs_sts_frnum_ok || fs_sts_check_fail !== fails0 + 1)
      fail("failed read after loss of lock not counted");
    seen_lost = 0;
    wait_frame_pos(n + 3, 0);
    step();
    step();
    if (!seen_lost || grid_valid) fail("grid not dropped after a failed read");
    seen_load = 0;
    acquire(n + 3);
    steady(1);
    $display("reads after loss of lock passed");

    // polarization skew without an answer: no grid, skew reported, request held
    restart(5, 0, 1, 3, 1, 0, 3);
    for (int f = 0; f < 5; f++) steady_wait();
    if (grid_valid || seen_load) fail("grid published with skew");
    if (fs_sts_pol_skew !== 12'd3) fail($sformatf("skew %0d", fs_sts_pol_skew));
    if (!fs_align_req || fs_align_skew !== 4'd3) fail("no request for a skew of 3");
    $display("skew reported");

    // a skew beyond (NTAPS - 1) / 4 is reported only
    restart(2, 1, 0, 0, 3, 0, -4);
    eqa_on = 1;
    for (int f = 0; f < 5; f++) steady_wait();
    if (grid_valid || seen_load) fail("grid published with skew");
    if (fs_sts_pol_skew !== 12'hffc) fail($sformatf("skew %0d", fs_sts_pol_skew));
    if (req_cycle >= 0) fail("request for a skew of -4");
    $display("large skew reported only");

    // aligned by the stand-in: y lags by 2, new taps shortly after the acknowledge
    align_case(4, 0, 0, 1, 2, 2, 1, 6);
    // x lags by 1, and the next old-delay training passes while the trackers are held
    align_case(7, 1, 1, 2, 0, -1, 3, 480);

    // disable withdraws the grid without a lost event
    restart(1, 0, 0, 2, 0, 1, 0);
    acquire(first_findable());
    seq_fs_en = 1'b0;
    n = frame_of(next_index) + 1;
    wait_frame_pos(n, 0);
    step();
    step();
    if (grid_valid || seen_lost) fail("disable");
    wait_frame_pos(n, 200);
    seq_fs_en = 1'b1;
    $display("disable passed");

    // the grid published after a silent withdrawal stays up
    seen_load = 0;
    acquire(n + 1);
    steady(2);
    if (seen_lost) fail("grid withdrawn after republication");
    $display("republication after disable passed");

    $display("TEST PASSED");
    $finish;
  end

  // the first frame of polarization p whose training starts at or after the given index
  function automatic longint first_frame_from(input longint index, input int delay);
    return (index - fs0 - delay + 4095) / 4096;
  endfunction

  task automatic align_case(input int lane, input bit swap, input bit conj, input int kx,
                            input int ky, input int skew, input int delay, input int lag);
    longint start;
    longint nx;
    longint ny;
    longint lock_index;
    longint lock_frame;
    longint t800;
    int aligned;
    lock_n = 2;
    restart(lane, swap, conj, kx, ky, 0, skew);
    eqa_on = 1;
    ack_delay = delay;
    ack_lag = lag;
    start = next_index + NFILL * W - 63;

    // request once both trackers lock: y is the second to reach its lock frame unless x is
    nx = first_frame_from(start, 0) + lock_n - 1;
    ny = first_frame_from(start, skew) + lock_n - 1;
    lock_index = fs0 + 4096 * nx + 63;
    if (fs0 + skew + 4096 * ny + 63 > lock_index) lock_index = fs0 + skew + 4096 * ny + 63;
    while (acks == 0) step();
    if (req_cycle != beat_cycle[lock_index] + 9)
      fail($sformatf("request at %0d, expected %0d", req_cycle, beat_cycle[lock_index] + 9));
    if (skew_cycle != req_cycle) fail("pol_skew and request differ in timing");
    if (req_skew != skew) fail($sformatf("request skew %0d, expected %0d", req_skew, skew));
    if (ack_cycle != req_cycle + delay) fail("stand-in timing");
    step();
    step();
    if (fs_align_req) fail("request held after the acknowledge");
    step();
    if (skew_clear_cycle != ack_cycle + 2) fail("pol_skew not cleared two cycles after the acknowledge");

    // both polarizations are found again from the first training after the fence
    aligned = (skew > 0) ? 0 : skew;
    lock_frame = first_frame_from(fence, aligned) + lock_n - 1;
    while (next_index <= fs0 + aligned + 4096 * (lock_frame + 1) + 64) step();
    if (!seen_load) fail($sformatf("no grid after frame %0d", lock_frame));
    t800 = beat_cycle[fs0+aligned+4096*lock_frame+800];
    if (load_cycle != t800 + 7) fail($sformatf("grid_load at %0d, expected %0d", load_cycle, t800 + 7));
    if (grid_start !== 32'(fs0 + aligned + 4096 * (lock_frame + 1))) fail("grid_start after alignment");
    if (grid_frame !== 16'(f0 + 16'(lock_frame + 1))) fail("grid_frame after alignment");
    if (grid_swap !== ch_swap || grid_conj !== ch_conj) fail("grid swap or conj after alignment");
    if (!fs_sts_lock || fs_sts_pol_skew !== 12'd0 || acks != 1) fail("status after alignment");
    $display("skew %0d aligned, grid after frame %0d", skew, lock_frame);
  endtask

  task automatic steady_wait();
    repeat (4096 / P) step();
  endtask

endmodule
