`timescale 1ns / 1ps
`include "sbr_defs.vh"

// frequency offset and carrier phase units in closed loop: coarse estimate, fine tracking from the
// window reports, and the symbol errors of the carrier phase output
module tb;

  parameter P = 8;
  localparam W = P + 1;
  localparam YW = `SBR_YW;
  localparam PHW = `SBR_PHW;
  localparam real PI = 3.14159265358979323846;
  localparam real BAUD = 30.72e9;

  int nlanes = W;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #1 clk = ~clk;

  reg eq_valid = 1'b0;
  reg [31:0] eq_index = 32'd0;
  reg [W*YW-1:0] eq_xi = '0;
  reg [W*YW-1:0] eq_xq = '0;
  reg [W*YW-1:0] eq_yi = '0;
  reg [W*YW-1:0] eq_yq = '0;
  reg seq_foe_go = 1'b0;
  reg seq_foe_fine_en = 1'b0;
  reg seq_cpr_en = 1'b0;

  wire foe_valid;
  wire [31:0] foe_index;
  wire [W*YW-1:0] foe_xi;
  wire [W*YW-1:0] foe_xq;
  wire [W*YW-1:0] foe_yi;
  wire [W*YW-1:0] foe_yq;
  wire [W*PHW-1:0] foe_phase;
  wire [23:0] foe_sts_freq;
  wire foe_sts_coarse_done;
  wire cpr_phase_valid;
  wire [PHW-1:0] cpr_phase_x;
  wire [PHW-1:0] cpr_phase_y;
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
  wire cpr_cmt_ack;
  wire cpr_sts_lock;
  wire [15:0] cpr_sts_slip_count;
  wire cpr_evt_slip;

  sbr_foe #(
      .P(P)
  ) u_foe (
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
      .ctl_foe_log2n(5'd12),
      .ctl_foe_fine_shift(4'd7),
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

  sbr_cpr #(
      .P(P)
  ) u_cpr (
      .clk(clk),
      .rst_n(rst_n),
      .foe_valid(foe_valid),
      .foe_index(foe_index),
      .foe_xi(foe_xi),
      .foe_xq(foe_xq),
      .foe_yi(foe_yi),
      .foe_yq(foe_yq),
      .foe_phase(foe_phase),
      .grid_valid(1'b0),
      .grid_load(1'b0),
      .grid_start(32'd0),
      .grid_frame(16'd0),
      .grid_swap(1'b0),
      .grid_conj(1'b0),
      .grid_quad_x(2'd0),
      .grid_quad_y(2'd0),
      .cmt_valid(1'b0),
      .cmt_now(1'b0),
      .cmt_frame(16'd0),
      .cmt_mod(1'b0),
      .cpr_cmt_ack(cpr_cmt_ack),
      .seq_cpr_en(seq_cpr_en),
      .ctl_cpr_slip_n(3'd3),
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
      .grid_valid(1'b0),
      .grid_load(1'b0),
      .grid_start(32'd0),
      .grid_frame(16'd0),
      .grid_swap(1'b0),
      .grid_conj(1'b0),
      .grid_quad_x(2'd0),
      .grid_quad_y(2'd0),
      .cmt_valid(1'b0),
      .cmt_now(1'b0),
      .cmt_frame(16'd0),
      .cmt_mod(1'b0),
      .seq_cpr_en(seq_cpr_en),
      .ctl_cpr_slip_n(3'd3),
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

  function automatic int round_real(real v);
    return (v >= 0.0) ? $rtoi(v + 0.5) : -$rtoi(-v + 0.5);
  endfunction

  function automatic int clamp12(real v);
    int r;
    r = round_real(v);
    if (r > 2047) r = 2047;
    if (r < -2047) r = -2047;
    return r;
  endfunction

  function automatic int lane(input [W*YW-1:0] bus, int m);
    return $signed(bus[m*YW+:YW]);
  endfunction

  // transmitter and channel: QPSK, offset, laser phase noise, AWGN
  int seed = 5;
  longint sym_index = 0;
  real offset_hz;
  real phase[2];
  real wiener = 0.0064;  // about 200 kHz combined linewidth
  real noise = 36.0;
  bit tx_neg_i[2][longint];
  bit tx_neg_q[2][longint];

  task automatic make_beat();
    real si, sq, ri, rq, walk;
    for (int m = 0; m < nlanes; m++) begin
      // one laser, so both polarizations take the same phase walk
      walk = 2.0 * PI * offset_hz / BAUD + wiener * $dist_normal(seed, 0, 1000) / 1000.0;
      for (int p = 0; p < 2; p++) begin
        si = $urandom_range(0, 1) ? 362.0 : -362.0;
        sq = $urandom_range(0, 1) ? 362.0 : -362.0;
        tx_neg_i[p][sym_index+m] = si < 0;
        tx_neg_q[p][sym_index+m] = sq < 0;
        phase[p] += walk;
        ri = si * $cos(phase[p]) - sq * $sin(phase[p]) + noise * $dist_normal(seed, 0, 1000) / 1000.0;
        rq = si * $sin(phase[p]) + sq * $cos(phase[p]) + noise * $dist_normal(seed, 0, 1000) / 1000.0;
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

  task automatic run(int cycles);
    for (int i = 0; i < cycles; i++) begin
      if ($urandom_range(0, 999) >= 1000 / W) begin
        make_beat();
        eq_valid = 1'b1;
      end
      @(posedge clk);
      @(negedge clk);
      eq_valid = 1'b0;
      seq_foe_go = 1'b0;
    end
  endtask

  // symbol errors up to a common quadrant per polarization and block of 4,096 symbols
  bit counting = 0;
  real freq_sum;
  longint freq_samples;
  int hits[2][4];
  longint block_symbols;
  longint errors_total;
  longint symbols_total;

  function automatic int quadrant(bit neg_i, bit neg_q);
    if (!neg_i && !neg_q) return 0;
    if (neg_i && !neg_q) return 1;
    if (neg_i && neg_q) return 2;
    return 3;
  endfunction

  task automatic close_block();
    int best;
    for (int p = 0; p < 2; p++) begin
      best = 0;
      for (int q = 0; q < 4; q++) if (hits[p][q] > best) best = hits[p][q];
      errors_total += block_symbols - best;
      symbols_total += block_symbols;
      for (int q = 0; q < 4; q++) hits[p][q] = 0;
    end
    block_symbols = 0;
  endtask

  always @(posedge clk) begin
    if (counting) begin
      freq_sum += $signed(foe_sts_freq);
      freq_samples++;
    end
    if (counting && cpr_valid) begin
      for (int m = 0; m < nlanes; m++) begin
        longint i;
        int d;
        i = cpr_index + m;
        for (int p = 0; p < 2; p++) begin
          d = (quadrant(lane(p ? cpr_yi : cpr_xi, m) < 0, lane(p ? cpr_yq : cpr_xq, m) < 0) -
               quadrant(tx_neg_i[p][i], tx_neg_q[p][i])) & 3;
          hits[p][d]++;
          tx_neg_i[p].delete(i);
          tx_neg_q[p].delete(i);
        end
        block_symbols++;
      end
      if (block_symbols >= 4096) close_block();
    end
  end

  task automatic loop_case(real f_hz);
    real err_hz, ser;
    offset_hz = f_hz;
    seq_foe_fine_en = 1'b0;
    seq_foe_go = 1'b1;
    run(1);
    while (!foe_sts_coarse_done) run(1);
    err_hz = $signed(foe_sts_freq) * BAUD / 16777216.0 - f_hz;
    $display("offset %0.2f GHz: coarse error %0.3f MHz", f_hz / 1e9, err_hz / 1e6);
    seq_foe_fine_en = 1'b1;
    run(6000);
    freq_sum = 0.0;
    freq_samples = 0;
    errors_total = 0;
    symbols_total = 0;
    block_symbols = 0;
    for (int p = 0; p < 2; p++) for (int q = 0; q < 4; q++) hits[p][q] = 0;
    counting = 1;
    run(4000);
    counting = 0;
    err_hz = freq_sum / freq_samples * BAUD / 16777216.0 - f_hz;
    ser = real'(errors_total) / symbols_total;
    $display("offset %0.2f GHz: mean tracked error %0.3f MHz, lock %0d, symbol error rate %g over %0d",
             f_hz / 1e9, err_hz / 1e6, cpr_sts_lock, ser, symbols_total);
    if (err_hz > 1.0e6 || err_hz < -1.0e6) $fatal(1, "fine tracking did not converge");
    if (!cpr_sts_lock) $fatal(1, "no carrier phase lock");
    if (ser > 1.0e-4) $fatal(1, "symbol errors after tracking");
  endtask

  initial begin
    phase[0] = 0.7;
    phase[1] = -1.2;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    seq_cpr_en = 1'b1;
    loop_case(2.0e9);
    loop_case(-2.5e9);
    $display("carrier phase beats checked against the model: %0d", u_check.beats_checked);
    if (u_check.errors != 0) $fatal(1, "carrier phase output differs from the model");
    $display("TEST PASSED");
    $finish;
  end

endmodule
