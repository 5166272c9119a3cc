module tb;
  parameter P = 8;
  localparam W = P + 1;
  localparam YW = 12;
  localparam NVAR_DEFAULT = 3277;

  int lanes = W;
  int slots = P;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #1 clk = ~clk;

  reg fs_valid = 1'b0;
  reg [31:0] fs_index = 32'd0;
  reg [W*YW-1:0] fs_xi = '0;
  reg [W*YW-1:0] fs_xq = '0;
  reg [W*YW-1:0] fs_yi = '0;
  reg [W*YW-1:0] fs_yq = '0;
  reg grid_valid = 1'b0;
  reg [31:0] grid_start = 32'd0;
  reg [15:0] grid_frame = 16'd0;
  reg cmt_valid = 1'b0;
  reg cmt_now = 1'b0;
  reg [15:0] cmt_frame = 16'd0;
  reg cmt_mod = 1'b0;

  wire dmap_cmt_ack;
  wire [P*48-1:0] m_axis_tdata;
  wire m_axis_tvalid;
  wire m_axis_tlast;
  wire [9:0] m_axis_tuser;
  wire [15:0] dmap_sts_nvar_x;
  wire [15:0] dmap_sts_nvar_y;

  sbr_dmap #(
      .P(P)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .fs_valid(fs_valid),
      .fs_index(fs_index),
      .fs_xi(fs_xi),
      .fs_xq(fs_xq),
      .fs_yi(fs_yi),
      .fs_yq(fs_yq),
      .grid_valid(grid_valid),
      .grid_start(grid_start),
      .grid_frame(grid_frame),
      .cmt_valid(cmt_valid),
      .cmt_now(cmt_now),
      .cmt_frame(cmt_frame),
      .cmt_mod(cmt_mod),
      .dmap_cmt_ack(dmap_cmt_ack),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tlast(m_axis_tlast),
      .m_axis_tuser(m_axis_tuser),
      .dmap_sts_nvar_x(dmap_sts_nvar_x),
      .dmap_sts_nvar_y(dmap_sts_nvar_y)
  );

  // reference model, written from the unit specification
  typedef struct {
    longint gq;
    longint gm;
    longint om;
  } gains_t;

  function automatic gains_t gains_of(input longint nvar);
    gains_t g;
    longint n;
    longint e;
    longint mq;
    longint i;
    longint t;
    longint c;
    longint r;
    n = (nvar < 32) ? 32 : nvar;
    e = 0;
    while ((n >> (e + 1)) != 0) e++;
    mq = n << (15 - e);
    i = (mq / 512) % 64;
    t = (65536 * 2 + (129 + 2 * i)) / (2 * (129 + 2 * i));
    c = (longint'(1) << 25) - mq * t;
    r = (t * c) >> 18;
    if (r > 65535) r = 65535;
    g.gq = (362 * r) >> (e - 1);
    g.gm = (162 * r) >> (e - 1);
    if (g.gq > 1048575) g.gq = 1048575;
    if (g.gm > 1048575) g.gm = 1048575;
    g.om = 162 * g.gm;
    if (g.om > 67108863) g.om = 67108863;
    return g;
  endfunction

  function automatic int nearest(input int v, input bit qam);
    if (!qam) return (v >= 0) ? 362 : -362;
    if (v > 324) return 486;
    if (v >= 0) return 162;
    if (v >= -324) return -162;
    return -486;
  endfunction

  function automatic longint sqerr(input int v, input bit qam);
    int e;
    e = v - nearest(v, qam);
    if (e < 0) e = -e;
    if (e > 511) e = 511;
    return longint'(e) * e;
  endfunction

  function automatic bit [5:0] finish_llr(input longint u, input bit hard_one);
    longint l;
    l = (u + 32768) >>> 16;
    if (l > 31) l = 31;
    if (l < -31) l = -31;
    if (l == 0) l = hard_one ? -1 : 1;
    return 6'(l);
  endfunction

  function automatic bit [23:0] llr_pol(input int vi, input int vq, input bit qam, input gains_t g);
    bit [23:0] r;
    longint z;
    longint u;
    int v;
    r = 0;
    for (int c = 0; c < 2; c++) begin
      v = (c == 0) ? vi : vq;
      z = longint'(v) * (qam ? g.gm : g.gq);
      if (!qam || (v <= 324 && v >= -324)) u = z;
      else if (v > 324) u = 2 * z - 2 * g.om;
      else u = 2 * z + 2 * g.om;
      r[6*c+:6] = finish_llr(u, v < 0);
      if (qam) begin
        u = ((z < 0) ? -z : z) - 2 * g.om;
        r[12+6*c+:6] = finish_llr(u, (v <= 324 && v >= -324));
      end
    end
    return r;
  endfunction

  // the model's llr signs against the transmitter's symbol maps
  function automatic void check_maps();
    gains_t g;
    bit [3:0] b;
    bit [23:0] r;
    int vi;
    int vq;
    g = gains_of(NVAR_DEFAULT);
    for (int k = 0; k < 16; k++) begin
      b  = 4'(k);
      vi = (1 - 2 * b[0]) * (3 - 2 * b[2]) * 162;
      vq = (1 - 2 * b[1]) * (3 - 2 * b[3]) * 162;
      r  = llr_pol(vi, vq, 1'b1, g);
      if ({r[23], r[17], r[11], r[5]} !== b)
        $fatal(1, "16qam map: bits %b point (%0d, %0d) llrs %h", b, vi, vq, r);
      if (k < 4) begin
        vi = (1 - 2 * b[0]) * 362;
        vq = (1 - 2 * b[1]) * 362;
        r  = llr_pol(vi, vq, 1'b0, g);
        if ({r[11], r[5]} !== b[1:0] || r[23:12] !== 12'd0)
          $fatal(1, "qpsk map: bits %b point (%0d, %0d) llrs %h", b[1:0], vi, vq, r);
      end
    end
  endfunction

  // model state
  bit m_held;
  longint m_hstart;
  bit [15:0] m_hframe;
  bit m_emit;
  bit m_qam;
  bit m_active;
  bit m_pending;
  bit [15:0] m_pframe;
  bit m_pqam;
  gains_t m_latest_x;
  gains_t m_latest_y;
  gains_t m_next_x;
  gains_t m_next_y;
  gains_t m_cur_x;
  gains_t m_cur_y;
  longint m_sum_x;
  longint m_sum_y;
  int m_slot;
  bit m_first;
  bit [P*48-1:0] m_beat;
  bit [P*48-1:0] exp_data[$];
  bit [9:0] exp_user[$];
  bit exp_last[$];
  longint ack_cycles[$];
  longint nvar_cycle[$];
  int nvar_x_exp[$];
  int nvar_y_exp[$];
  int frames_out;
  int qam_frames;

  longint cycle;

  task automatic fail(input string msg);
    $display("FAIL cycle %0d: %s", cycle, msg);
    $fatal(1, "mismatch");
  endtask

  function automatic void model_reset();
    m_held = 0;
    m_emit = 0;
    m_qam = 0;
    m_active = 0;
    m_pending = 0;
    m_latest_x = gains_of(NVAR_DEFAULT);
    m_latest_y = m_latest_x;
    m_next_x = m_latest_x;
    m_next_y = m_latest_x;
    m_cur_x = m_latest_x;
    m_cur_y = m_latest_x;
    m_sum_x = 0;
    m_sum_y = 0;
    m_slot = 0;
    m_beat = 0;
    exp_data.delete();
    exp_user.delete();
    exp_last.delete();
    ack_cycles.delete();
    nvar_cycle.delete();
    nvar_x_exp.delete();
    nvar_y_exp.delete();
  endfunction

  function automatic void push_beat(input bit last);
    bit [9:0] u;
    u = 0;
    u[0] = m_first;
    u[1] = m_qam;
    u[9:2] = 8'(m_slot);
    exp_data.push_back(m_beat);
    exp_user.push_back(u);
    exp_last.push_back(last);
    m_beat = 0;
    m_slot = 0;
    m_first = 0;
  endfunction

  function automatic longint est(input longint s);
    longint v;
    v = ((s >> 12) * 34362) >> 18;
    return (v > 65535) ? 65535 : v;
  endfunction

  // one beat as the unit sees it on its port in this cycle
  function automatic void model_beat(input bit [31:0] index, input bit [4*W*YW-1:0] data);
    int pos;
    longint off;
    bit [15:0] fnum;
    int xi;
    int xq;
    int yi;
    int yq;
    longint nx;
    longint ny;
    bit start_lane;
    for (int m = 0; m < lanes; m++) begin
      off = longint'(32'(index + 32'(m) - 32'(m_hstart)));
      pos = int'(off % 4096);
      fnum = m_hframe + 16'(off >> 12);
      xi = int'($signed(data[YW*m+:YW]));
      xq = int'($signed(data[W*YW+YW*m+:YW]));
      yi = int'($signed(data[2*W*YW+YW*m+:YW]));
      yq = int'($signed(data[3*W*YW+YW*m+:YW]));
      if (pos > 64 && pos % 32 != 0 && m_emit) begin
        m_beat[48*m_slot+:24] = llr_pol(xi, xq, m_qam, m_cur_x);
        m_beat[48*m_slot+24+:24] = llr_pol(yi, yq, m_qam, m_cur_y);
        m_slot++;
        m_sum_x += sqerr(xi, m_qam) + sqerr(xq, m_qam);
        m_sum_y += sqerr(yi, m_qam) + sqerr(yq, m_qam);
        if (pos == 4095) begin
          push_beat(1);
          frames_out++;
          if (m_qam) qam_frames++;
          nx = est(m_sum_x);
          ny = est(m_sum_y);
          nvar_cycle.push_back(cycle + 15);
          nvar_x_exp.push_back(int'(nx));
          nvar_y_exp.push_back(int'(ny));
          m_next_x = m_latest_x;
          m_next_y = m_latest_y;
          m_latest_x = gains_of(nx);
          m_latest_y = gains_of(ny);
          m_sum_x = 0;
          m_sum_y = 0;
        end else if (m_slot == slots) begin
          push_beat(0);
        end
      end
      start_lane = (pos == 0);
      if (start_lane) begin
        if (m_pending && 16'(fnum - m_pframe) < 16'h8000) begin
          m_active = m_pqam;
          m_pending = 0;
          ack_cycles.push_back(cycle + 2);
        end
        m_qam  = m_active;
        m_emit = g_valid;
        if (m_emit) begin
          m_cur_x = m_next_x;
          m_cur_y = m_next_y;
          m_first = 1;
          m_slot = 0;
          m_beat = 0;
        end
      end
    end
  endfunction

  // stimulus
  longint fs0;
  bit [15:0] f0;
  longint next_index;
  longint qam_from;
  int noise;
  int credit;
  bit [P*48-1:0] got;

  function automatic int gauss(input int sigma);
    int s;
    s = 0;
    for (int k = 0; k < 4; k++) s += $urandom_range(2 * sigma) - sigma;
    return s / 2;
  endfunction

  function automatic int clip(input int v);
    if (v > 2047) return 2047;
    if (v < -2048) return -2048;
    return v;
  endfunction

  function automatic int tx_comp(input longint i);
    longint n;
    int lvl;
    n = (i - fs0) / 4096;
    if ($urandom_range(499) == 0) return $urandom_range(1) ? 2047 : -2048;
    if (n >= qam_from) lvl = $urandom_range(1) ? 486 : 162;
    else lvl = 362;
    return clip(($urandom_range(1) ? lvl : -lvl) + gauss(noise));
  endfunction

  task automatic check_outputs();
    if (m_axis_tvalid) begin
      if (exp_data.size() == 0) fail("unexpected output beat");
      got = m_axis_tdata;
      if (got !== exp_data[0] || m_axis_tuser !== exp_user[0] || m_axis_tlast !== exp_last[0]) begin
        $display("expected user %h last %0d data %h", exp_user[0], exp_last[0], exp_data[0]);
        $display("seen     user %h last %0d data %h", m_axis_tuser, m_axis_tlast, got);
        fail("output beat");
      end
      void'(exp_data.pop_front());
      void'(exp_user.pop_front());
      void'(exp_last.pop_front());
    end else if (m_axis_tdata !== '0 || m_axis_tuser !== '0 || m_axis_tlast) begin
      fail("idle output not zero");
    end
    if (dmap_cmt_ack !== (ack_cycles.size() > 0 && ack_cycles[0] == cycle)) fail("commit ack");
    if (dmap_cmt_ack) void'(ack_cycles.pop_front());
    if (nvar_cycle.size() > 0 && nvar_cycle[0] == cycle) begin
      if (dmap_sts_nvar_x !== 16'(nvar_x_exp[0]) || dmap_sts_nvar_y !== 16'(nvar_y_exp[0])) begin
        $display("nvar expected %0d %0d seen %0d %0d", nvar_x_exp[0], nvar_y_exp[0],
                 dmap_sts_nvar_x, dmap_sts_nvar_y);
        fail("noise variance");
      end
      void'(nvar_cycle.pop_front());
      void'(nvar_x_exp.pop_front());
      void'(nvar_y_exp.pop_front());
    end
  endtask

  // commit requests for the next cycle
  bit req_valid;
  bit req_now;
  bit [15:0] req_frame;
  bit req_mod;
  bit [3:0] gap_left;
  bit g_valid;
  bit [31:0] g_start;
  bit [15:0] g_frame;

  task automatic step();
    bit v;
    bit [4*W*YW-1:0] data;
    @(negedge clk);
    cycle++;
    check_outputs();
    cmt_valid <= req_valid;
    cmt_now <= req_now;
    cmt_frame <= req_frame;
    cmt_mod <= req_mod;
    if (rst_n && req_now) begin
      m_active = req_mod;
      m_qam = req_mod;
      m_pending = 0;
    end else if (rst_n && req_valid) begin
      m_pending = 1;
      m_pframe = req_frame;
      m_pqam = req_mod;
    end
    req_valid = 0;
    req_now = 0;
    grid_valid <= g_valid;
    grid_start <= g_start;
    grid_frame <= g_frame;
    credit += P;
    v = rst_n && credit >= W && gap_left == 0 && $urandom_range(19) != 0;
    if (gap_left != 0) gap_left--;
    fs_valid <= v;
    if (v) begin
      credit -= W;
      for (int m = 0; m < lanes; m++) begin
        data[YW*m+:YW] = YW'(tx_comp(next_index + m));
        data[W*YW+YW*m+:YW] = YW'(tx_comp(next_index + m));
        data[2*W*YW+YW*m+:YW] = YW'(tx_comp(next_index + m));
        data[3*W*YW+YW*m+:YW] = YW'(tx_comp(next_index + m));
      end
      fs_index <= 32'(next_index);
      fs_xi <= data[0+:W*YW];
      fs_xq <= data[W*YW+:W*YW];
      fs_yi <= data[2*W*YW+:W*YW];
      fs_yq <= data[3*W*YW+:W*YW];
      if (m_held) model_beat(32'(next_index), data);
      next_index += W;
    end
    // held grid, released at a frame start without a grid
    if (v && m_held && start_in_beat(32'(next_index - W)) && !g_valid) m_held = 0;
    else if (!m_held && g_valid && rst_n) begin
      m_held = 1;
      m_hstart = g_start;
      m_hframe = g_frame;
    end
  endtask

  function automatic bit start_in_beat(input bit [31:0] index);
    int p0;
    p0 = int'(32'(index - 32'(m_hstart)) % 4096);
    return p0 == 0 || p0 > 4096 - lanes;
  endfunction

  function automatic longint frame_of(input longint i);
    return (i - fs0) / 4096;
  endfunction

  task automatic wait_frame_pos(input longint n, input int pos);
    while (next_index <= fs0 + 4096 * n + pos) step();
  endtask

  task automatic drain();
    repeat (40) begin
      credit = 0;
      step();
    end
    if (exp_data.size() != 0) fail($sformatf("%0d beats missing", exp_data.size()));
  endtask

  task automatic do_reset();
    rst_n = 1'b0;
    model_reset();
    g_valid = 1'b0;
    repeat (2) step();
    rst_n = 1'b1;
    req_now = 1;
    req_mod = 0;
  endtask

  // publish a grid naming frame k of the stream
  task automatic publish(input longint k);
    g_valid = 1'b1;
    g_start = 32'(fs0 + 4096 * k);
    g_frame = f0 + 16'(k);
  endtask

  longint n;
  int f;

  initial begin
    void'($urandom(7));
    check_maps();
    cycle = 0;
    credit = 0;
    gap_left = 0;
    noise = 60;
    frames_out = 0;
    qam_frames = 0;
    req_valid = 0;
    req_now = 0;
    g_valid = 0;
    model_reset();
    next_index = longint'($urandom());
    fs0 = next_index - 4096 * 5 + $urandom_range(4095);
    f0 = 16'hfffd;
    qam_from = 1 << 30;
    repeat (3) step();
    do_reset();

    // qpsk frames, grid taken mid-frame, numbering wraps past 0xffff
    n = frame_of(next_index);
    wait_frame_pos(n + 1, 1000);
    publish(n + 3);
    for (f = 0; f < 3; f++) begin
      noise = 30 + 40 * f;
      wait_frame_pos(n + 2 + f, 2000);
    end
    $display("qpsk frames passed, %0d out", frames_out);

    // modulation change at a committed frame
    n = frame_of(next_index);
    qam_from = n + 2;
    req_valid = 1;
    req_frame = f0 + 16'(n + 2);
    req_mod = 1;
    noise = 25;
    wait_frame_pos(n + 4, 3000);
    if (qam_frames < 2) fail("no 16qam frames");
    $display("modulation change passed, %0d out", frames_out);

    // a late commit takes effect at the next frame start
    n = frame_of(next_index);
    wait_frame_pos(n, 2500);
    qam_from = n + 1;
    req_valid = 1;
    req_frame = f0 + 16'(n - 3);
    req_mod = 1;
    noise = 40;
    wait_frame_pos(n + 2, 100);

    // grid lost in mid-frame, the frame completes and the next is not emitted
    n = frame_of(next_index);
    wait_frame_pos(n, 1500);
    g_valid = 1'b0;
    f = frames_out;
    wait_frame_pos(n + 2, 200);
    drain();
    if (frames_out != f + 1) fail("frame after grid loss");
    $display("grid loss passed, %0d out", frames_out);

    // grid returns naming an earlier frame, back to qpsk by commit
    n = frame_of(next_index);
    publish(n - 40);
    qam_from = n + 3;
    req_valid = 1;
    req_frame = f0 + 16'(n + 3);
    req_mod = 0;
    wait_frame_pos(n + 5, 100);
    qam_from = 1 << 30;

    // reset in mid-traffic, then a fresh grid
    n = frame_of(next_index);
    wait_frame_pos(n, 2222);
    do_reset();
    publish(n + 1);
    noise = 120;
    wait_frame_pos(n + 4, 100);
    drain();
    $display("reset in traffic passed, %0d frames out", frames_out);

    // wide noise, saturation and floor of the estimate
    noise = 400;
    n = frame_of(next_index);
    wait_frame_pos(n + 3, 100);
    noise = 2;
    wait_frame_pos(n + 6, 100);
    drain();
    $display("%0d frames, %0d 16qam", frames_out, qam_frames);
    $display("TEST PASSED");
    $finish;
  end

endmodule
