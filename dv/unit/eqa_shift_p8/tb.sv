`timescale 1ns / 1ps

module tb;

  parameter P = 8;
  parameter NTAPS = 15;

  localparam W = P + 1;
  localparam NS = 2 * W;
  localparam D = (NTAPS - 3) / 4;
  localparam NE = P / 8 + 1;
  localparam LV = $clog2(NE);
  localparam TAPSW = 4 * NTAPS * 20;
  localparam AMP = 90;

`include "eqa_loop.svh"

  // qpsk symbol of polarization p, component c, from a hash of its index
  function automatic int symbol(input int p, input longint n, input int c);
    longint unsigned h;
    h = 64'(n) * 64'h9e37_79b9_7f4a_7c15 + 64'(2 * p + c) * 64'hc2b2_ae3d_27d4_eb4f;
    h = h ^ (h >> 29);
    h = h * 64'hbf58_476d_1ce4_e5b9;
    return h[40] ? AMP : -AMP;
  endfunction

  // t/2 samples of an ideal channel: on-time symbol, then the mean of two neighbours
  function automatic logic [9:0] sample(input int p, input longint k, input int c);
    longint n;
    n = k >>> 1;
    if (k[0] == 1'b0) return 10'(symbol(p, n, c));
    return 10'((symbol(p, n, c) + symbol(p, n + 1, c)) / 2);
  endfunction

  longint cycle = 0;
  longint next_index = 0;
  longint last_index = -1;

  task automatic step();
    bit v;
    @(negedge clk);
    cycle++;
    v = rst_n && ($urandom_range(99) < 90);
    tr_valid <= v;
    if (v) begin
      tr_index <= 32'(next_index);
      for (int s = 0; s < NS; s++) begin
        tr_xi[10*s+:10] <= sample(0, 2 * next_index + s, 0);
        tr_xq[10*s+:10] <= sample(0, 2 * next_index + s, 1);
        tr_yi[10*s+:10] <= sample(1, 2 * next_index + s, 0);
        tr_yq[10*s+:10] <= sample(1, 2 * next_index + s, 1);
      end
      last_index = next_index;
      next_index += W;
    end
  endtask

  task automatic fail(input string msg);
    $display("FAIL cycle %0d: %s", cycle, msg);
    $fatal(1, "mismatch");
  endtask

  // output delays by symbol tag, checked on decisions
  int x_advance;
  int y_advance;
  longint check_from;
  int checked;
  int wrong;

  function automatic int sx12(input logic [11:0] v);
    return int'($signed(v));
  endfunction

  always @(posedge clk) begin
    if (rst_n && eq_valid && check_from >= 0 && longint'(eq_index) >= check_from) begin
      for (int m = 0; m < W; m++) begin
        longint tag;
        tag = longint'(eq_index) + m;
        checked++;
        if ((sx12(eq_xi[12*m+:12]) > 0) != (symbol(0, tag - D + x_advance, 0) > 0)) wrong++;
        if ((sx12(eq_xq[12*m+:12]) > 0) != (symbol(0, tag - D + x_advance, 1) > 0)) wrong++;
        if ((sx12(eq_yi[12*m+:12]) > 0) != (symbol(1, tag - D + y_advance, 0) > 0)) wrong++;
        if ((sx12(eq_yq[12*m+:12]) > 0) != (symbol(1, tag - D + y_advance, 1) > 0)) wrong++;
      end
    end
  end

  task automatic check_outputs(input string what);
    checked = 0;
    wrong = 0;
    while (checked < 200 * W) step();
    check_from = -1;
    if (wrong * 100 > checked) fail($sformatf("%s: %0d of %0d decisions wrong", what, wrong, 4 * checked));
    $display("%s: %0d decisions, %0d wrong", what, 4 * checked, wrong);
  endtask

  // one request and its checks; with_init raises the request together with seq_eqa_init
  task automatic request(input int skew, input bit with_init);
    longint r;
    longint a;
    longint fence;
    bit snap_before;
    r = cycle;
    align_req <= 1'b1;
    align_skew <= 4'(skew);
    init <= with_init;
    do begin
      fence = last_index + W;
      step();
      init <= 1'b0;
      if (cycle > r + 10) fail("no acknowledge");
    end while (!align_ack);
    a = cycle;
    if (a != r + (with_init ? 2 : 1)) fail($sformatf("acknowledge at %0d, request at %0d", a, r));
    if (evt_sing != (skew == -8)) fail($sformatf("singularity event %0d in the shift cycle of skew %0d", evt_sing, skew));
    if (align_index !== 32'(fence)) fail($sformatf("align index %0d, expected %0d", align_index, fence));
    snap_before = u_eqa.snap_valid_q;

    // the request stays high in the acknowledge cycle, as frame sync keeps it
    step();
    align_req <= 1'b0;
    if (!taps_load) fail("no load after the shift");
    if (u_eqa.snap_valid_q) fail("snapshot still valid after the shift");
    if (!snap_before && !with_init && skew == 2) fail("no snapshot before the first shift");
    for (int c = 0; c < 14; c++) begin
      step();
      if (taps_load) fail("block from before the shift loaded");
    end
    // the lagging output advances by a symbols and the leading one is delayed by b
    if (skew != 0 && skew != -8) begin
      int m, a, b;
      m = skew < 0 ? -skew : skew;
      a = m <= (NTAPS - 1) / 4 ? m : (m + 1) / 2;
      b = m <= (NTAPS - 1) / 4 ? 0 : m / 2;
      if (skew > 0) begin
        y_advance += a;
        x_advance -= b;
      end else begin
        x_advance += a;
        y_advance -= b;
      end
    end
    check_from = fence;
  endtask

  int sings;

  initial begin
    void'($urandom(7));
    x_advance = 0;
    y_advance = 0;
    check_from = -1;
    repeat (3) step();
    rst_n = 1'b1;
    mode = 2'd1;

    // converge, so that a snapshot exists and the taps are not a bare spike
    repeat (9000) step();
    if (!converged) fail("no convergence before the first shift");
    check_from = 0;
    check_outputs("before any shift");

    request(2, 0);
    check_outputs("y advanced by 2");
    repeat (200) step();

    request(-1, 0);
    check_outputs("x advanced by 1");

    // initialization in the request cycle delays the shift by one cycle and wins over it
    repeat (50) step();
    x_advance = 0;
    y_advance = 0;
    request(1, 1);
    check_outputs("spike start, y advanced by 1");

    // above (NTAPS - 1) / 4 both outputs move, which brings x back to the centre in the end
    repeat (50) step();
    request(-4, 0);
    check_outputs("x advanced by 2, y delayed by 2");
    repeat (50) step();
    request(5, 0);
    check_outputs("y advanced by 3, x delayed by 2");

    // a skew of 0 is acknowledged and moves nothing
    request(0, 0);
    check_outputs("skew 0 leaves the taps");

    // one source: y is rebuilt from the centred x filters, which gives y its centre delay back
    repeat (50) step();
    sings = sing_count;
    request(-8, 0);
    if (sing_count != sings + 1) fail("singularity count not incremented by the rebuild");
    y_advance = 0;
    check_outputs("skew -8 rebuilds y from x");

    // split shifts from centred spikes, y to tap 1 and x to tap 11, then x to tap 5 and y to tap 7
    repeat (50) step();
    x_advance = 0;
    y_advance = 0;
    request(0, 1);
    request(5, 0);
    check_outputs("y advanced by 3, x delayed by 2");
    repeat (200) step();
    request(-6, 0);
    check_outputs("x advanced by 3, y delayed by 3");

    $display("tap loads checked against the model: %0d", u_loop_check.loads_checked);
    $display("TEST PASSED");
    $finish;
  end

endmodule
