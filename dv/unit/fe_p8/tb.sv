`timescale 1ns / 1ps

module tb;

  parameter P = 8;

  localparam N = 2 * P;
  localparam LOGN = $clog2(N);
  localparam K = 16 - LOGN;
  localparam RING = 32;
  localparam SRING = 1024;

  // modes of the stimulus generator
  localparam MODE_UNIFORM = 0;
  localparam MODE_GAUSS = 1;
  localparam MODE_IMPULSE = 2;
  localparam MODE_FLOOD = 3;
  localparam MODE_ZERO = 4;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #1 clk = ~clk;

  reg [N*8-1:0] adc_xi;
  reg [N*8-1:0] adc_xq;
  reg [N*8-1:0] adc_yi;
  reg [N*8-1:0] adc_yq;
  reg adc_valid;
  reg [23:0] ctl_fe_skew_int;
  reg [19:0] ctl_fe_skew_frac;
  reg [3:0] ctl_fe_dc_shift;
  reg ctl_fe_gs_en;
  reg [3:0] ctl_fe_gs_shift;
  reg ctl_fe_ovr_clear;
  wire fe_valid;
  wire [N*10-1:0] fe_xi;
  wire [N*10-1:0] fe_xq;
  wire [N*10-1:0] fe_yi;
  wire [N*10-1:0] fe_yq;
  wire fe_nodata;
  wire [63:0] fe_sts_ovr_count;

  sbr_fe #(
      .P(P)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .adc_xi(adc_xi),
      .adc_xq(adc_xq),
      .adc_yi(adc_yi),
      .adc_yq(adc_yq),
      .adc_valid(adc_valid),
      .ctl_fe_skew_int(ctl_fe_skew_int),
      .ctl_fe_skew_frac(ctl_fe_skew_frac),
      .ctl_fe_dc_shift(ctl_fe_dc_shift),
      .ctl_fe_gs_en(ctl_fe_gs_en),
      .ctl_fe_gs_shift(ctl_fe_gs_shift),
      .ctl_fe_ovr_clear(ctl_fe_ovr_clear),
      .fe_valid(fe_valid),
      .fe_xi(fe_xi),
      .fe_xq(fe_xq),
      .fe_yi(fe_yi),
      .fe_yq(fe_yq),
      .fe_nodata(fe_nodata),
      .fe_sts_ovr_count(fe_sts_ovr_count)
  );

  // reference model

  int taps[32][4] = '{
      '{0, 0, 1024, 0},
      '{-5, 32, 1007, -10},
      '{-11, 66, 988, -19},
      '{-16, 100, 968, -28},
      '{-21, 135, 945, -35},
      '{-26, 171, 920, -41},
      '{-31, 207, 895, -47},
      '{-36, 243, 869, -52},
      '{-40, 280, 840, -56},
      '{-44, 317, 810, -59},
      '{-48, 354, 780, -62},
      '{-52, 392, 748, -64},
      '{-55, 429, 715, -65},
      '{-58, 466, 682, -66},
      '{-60, 503, 647, -66},
      '{-62, 540, 611, -65},
      '{-64, 576, 576, -64},
      '{-65, 612, 539, -62},
      '{-66, 647, 503, -60},
      '{-66, 681, 467, -58},
      '{-65, 715, 429, -55},
      '{-64, 748, 392, -52},
      '{-62, 780, 354, -48},
      '{-59, 810, 317, -44},
      '{-56, 840, 280, -40},
      '{-52, 868, 244, -36},
      '{-47, 895, 207, -31},
      '{-41, 921, 170, -26},
      '{-35, 945, 135, -21},
      '{-28, 967, 101, -16},
      '{-19, 988, 66, -11},
      '{-10, 1007, 32, -5}
  };

  int smp[4][SRING];
  longint xb[RING][4][N];
  longint yb[RING][4][N];
  longint q1b[RING][2][N];
  longint qob[RING][2][N];
  longint ecb[RING][2];
  longint egb[RING][2];
  int ovrb[RING][4];
  bit nodb[RING];

  longint m_e[4];
  longint m_m[4];
  longint m_mr[4];
  longint m_c[2];
  longint m_g[2];
  longint m_c16[2];
  longint m_g16[2];
  longint m_dc[2];
  longint m_dg[2];
  int m_cnt[4];
  int m_ovr4[4];
  int m_dc_shift;
  int m_gs_en;
  int m_gs_shift;
  int mk;

  int exp_valid;
  int exp_nodata;
  int exp_out[4][N];
  int exp_cnt[4];

  function automatic longint sat(longint v, longint lo, longint hi);
    return v < lo ? lo : (v > hi ? hi : v);
  endfunction

  function automatic longint step_scale(longint err, int shift);
    if (K >= shift) return err <<< (K - shift);
    return err >>> (shift - K);
  endfunction

  function automatic int sample_at(int lane, int t);
    if (t < 0) return 0;
    return smp[lane][t%SRING];
  endfunction

  function automatic void model_reset();
    mk = 0;
    for (int l = 0; l < 4; l++) begin
      m_e[l] = 0;
      m_m[l] = 0;
      m_mr[l] = 0;
      m_cnt[l] = 0;
      m_ovr4[l] = 0;
    end
    for (int p = 0; p < 2; p++) begin
      m_c[p]   = 0;
      m_g[p]   = 64'd1 << 30;
      m_c16[p] = 0;
      m_g16[p] = 16384;
      m_dc[p]  = 0;
      m_dg[p]  = 0;
    end
    m_dc_shift = 0;
    m_gs_en = 0;
    m_gs_shift = 0;
  endfunction

  // one cycle: block mk enters, outputs of cycle mk are predicted, registers advance
  function automatic void model_cycle(input int codes[4][N], input bit valid, input int skew[4],
                                      input int frac[4], input int dc_shift, input int gs_en,
                                      input int gs_shift, input bit clear);
    int n;
    longint acc;
    longint pc;
    longint q1;
    longint qo;
    longint ec;
    longint eg;
    longint sum;
    longint e_new[4];
    longint m_new[4];
    longint mr_new[4];
    int cnt_new[4];
    int ovr4_new[4];
    longint c_new[2];
    longint g_new[2];
    longint dc_new[2];
    longint dg_new[2];
    int r;

    r = mk % RING;
    for (int l = 0; l < 4; l++) begin
      ovrb[r][l] = 0;
      for (int j = 0; j < N; j++) begin
        smp[l][(mk*N+j)%SRING] = valid ? codes[l][j] : 0;
        if (valid && (codes[l][j] == -128 || codes[l][j] == 127)) ovrb[r][l]++;
      end
    end
    nodb[r] = !valid;

    // deskew
    for (int l = 0; l < 4; l++) begin
      for (int j = 0; j < N; j++) begin
        acc = 0;
        for (int i = 0; i < 4; i++) begin
          acc += taps[frac[l]][i] * sample_at(l, mk * N + j - skew[l] - 3 + i);
        end
        xb[r][l][j] = (acc + 32) >>> 6;
      end
    end

    // dc removal of block mk-4
    if (mk >= 4) begin
      n = (mk - 4) % RING;
      for (int l = 0; l < 4; l++)
      for (int j = 0; j < N; j++) yb[n][l][j] = sat(xb[n][l][j] - m_mr[l], -4096, 4095);
    end

    // orthogonalization of block mk-5
    if (mk >= 5) begin
      n = (mk - 5) % RING;
      for (int p = 0; p < 2; p++) begin
        ec = 0;
        for (int j = 0; j < N; j++) begin
          pc = m_c16[p] * yb[n][2*p][j];
          q1 = sat(yb[n][2*p+1][j] - ((pc + 8192) >>> 14), -4096, 4095);
          q1b[n][p][j] = q1;
          if (q1 > 0) ec += yb[n][2*p][j];
          else if (q1 < 0) ec -= yb[n][2*p][j];
        end
        ecb[n][p] = ec;
      end
    end

    // gain of block mk-8
    if (mk >= 8) begin
      n = (mk - 8) % RING;
      for (int p = 0; p < 2; p++) begin
        eg = 0;
        for (int j = 0; j < N; j++) begin
          qo = sat((m_g16[p] * q1b[n][p][j] + 8192) >>> 14, -4096, 4095);
          qob[n][p][j] = qo;
          eg += (yb[n][2*p][j] < 0 ? -yb[n][2*p][j] : yb[n][2*p][j]) - (qo < 0 ? -qo : qo);
        end
        egb[n][p] = eg;
      end
    end

    // outputs of this cycle
    exp_valid  = mk >= 11;
    exp_nodata = 0;
    if (mk >= 11) begin
      n = (mk - 11) % RING;
      exp_nodata = nodb[n];
      for (int p = 0; p < 2; p++) begin
        for (int j = 0; j < N; j++) begin
          exp_out[2*p][j]   = int'(sat((yb[n][2*p][j] + 2) >>> 2, -512, 511));
          exp_out[2*p+1][j] = int'(sat((qob[n][p][j] + 2) >>> 2, -512, 511));
        end
      end
    end
    for (int l = 0; l < 4; l++) exp_cnt[l] = m_cnt[l];

    // register updates at the end of the cycle
    for (int l = 0; l < 4; l++) begin
      if (m_dc_shift == 0 || mk < 7) begin
        e_new[l] = 0;
      end else begin
        sum = 0;
        for (int j = 0; j < N; j++) sum += xb[(mk-7)%RING][l][j];
        e_new[l] = (sum <<< (16 - LOGN)) - m_m[l];
      end
      m_new[l] = m_dc_shift == 0 ? 0 : m_m[l] + (m_e[l] >>> m_dc_shift);
      mr_new[l] = (m_m[l] + 32768) >>> 16;
      ovr4_new[l] = mk >= 3 ? ovrb[(mk-3)%RING][l] : 0;
      cnt_new[l] = clear ? 0 : int'(sat(m_cnt[l] + m_ovr4[l], 0, 65535));
    end
    for (int p = 0; p < 2; p++) begin
      dc_new[p] = mk >= 12 ? step_scale(ecb[(mk-12)%RING][p], m_gs_shift) : 0;
      dg_new[p] = mk >= 14 ? step_scale(egb[(mk-14)%RING][p], m_gs_shift) : 0;
      c_new[p] = m_gs_en ? sat(m_c[p] + m_dc[p], -(64'd1 << 31), (64'd1 << 31) - 1) : 0;
      g_new[p] = m_gs_en ? sat(m_g[p] + m_dg[p], 0, (64'd1 << 31) - 1) : (64'd1 << 30);
      m_c16[p] = m_c[p] >>> 16;
      m_g16[p] = m_g[p] >>> 16;
      m_c[p] = c_new[p];
      m_g[p] = g_new[p];
      m_dc[p] = dc_new[p];
      m_dg[p] = dg_new[p];
    end
    for (int l = 0; l < 4; l++) begin
      m_e[l] = e_new[l];
      m_m[l] = m_new[l];
      m_mr[l] = mr_new[l];
      m_cnt[l] = cnt_new[l];
      m_ovr4[l] = ovr4_new[l];
    end
    m_dc_shift = dc_shift;
    m_gs_en = gs_en;
    m_gs_shift = gs_shift;
    mk++;
  endfunction

  // stimulus

  int unsigned rng_state = 32'h1234_5678;

  function automatic int unsigned rnd();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic real urand();
    return real'(rnd()) / 4294967296.0;
  endfunction

  function automatic real grand();
    return (urand() + urand() + urand() + urand() - 2.0) * 1.7320508;
  endfunction

  function automatic int clip(real v);
    int c;
    c = $rtoi(v < 0.0 ? v - 0.5 : v + 0.5);
    return c < -128 ? -128 : (c > 127 ? 127 : c);
  endfunction

  int mode = MODE_UNIFORM;
  real sigma = 24.0;
  real dc_level[4] = '{0.0, 0.0, 0.0, 0.0};
  real iq_gain[2] = '{1.0, 1.0};
  real iq_phase[2] = '{0.0, 0.0};
  real drop_prob = 0.0;
  real ovr_prob = 0.0;
  int burst_left = 0;
  longint impulse_at = -1;
  longint sample_count = 0;
  int direct_ovr[4];
  bit in_reset = 1'b1;
  int checked_cycles = 0;
  int errors = 0;

  // output statistics for the functional checks
  bit measure = 1'b0;
  real st_sum[4];
  real st_sq[4];
  real st_cross[2];
  int st_count;
  int peak_pos[4];
  int peak_val[4];
  longint out_count = 0;

  task automatic clear_stats();
    for (int l = 0; l < 4; l++) begin
      st_sum[l] = 0.0;
      st_sq[l] = 0.0;
      peak_pos[l] = -1;
      peak_val[l] = 0;
    end
    st_cross[0] = 0.0;
    st_cross[1] = 0.0;
    st_count = 0;
  endtask

  function automatic int field10(input [N*10-1:0] bus, int j);
    return int'($signed(bus[j*10+:10]));
  endfunction

  always @(negedge clk) begin
    int  codes [4] [N];
    int  skew  [4];
    int  frac  [4];
    bit  valid;
    real i_val;
    real q_val;
    int  seen  [4] [N];

    // drive block
    valid = 1'b1;
    if (burst_left > 0) begin
      valid = 1'b0;
      burst_left--;
    end else if (urand() < drop_prob) begin
      valid = 1'b0;
    end
    for (int j = 0; j < N; j++) begin
      for (int p = 0; p < 2; p++) begin
        case (mode)
          MODE_UNIFORM: begin
            codes[2*p][j]   = int'(rnd() % 256) - 128;
            codes[2*p+1][j] = int'(rnd() % 256) - 128;
          end
          MODE_GAUSS: begin
            i_val = sigma * grand();
            q_val = sigma * grand();
            codes[2*p][j] = clip(i_val + dc_level[2*p]);
            codes[2*p+1][j] = clip(iq_gain[p] * ($sin(iq_phase[p]) * i_val +
                                                 $cos(iq_phase[p]) * q_val) + dc_level[2*p+1]);
          end
          MODE_IMPULSE: begin
            codes[2*p][j]   = (sample_count + j == impulse_at) ? 100 : 0;
            codes[2*p+1][j] = codes[2*p][j];
          end
          MODE_FLOOD: begin
            codes[2*p][j]   = 127;
            codes[2*p+1][j] = -128;
          end
          default: begin
            codes[2*p][j]   = 0;
            codes[2*p+1][j] = 0;
          end
        endcase
      end
      for (int l = 0; l < 4; l++) begin
        if (mode == MODE_GAUSS && urand() < ovr_prob) codes[l][j] = (rnd() % 2) ? 127 : -128;
        if (valid && !in_reset && (codes[l][j] == 127 || codes[l][j] == -128)) direct_ovr[l]++;
      end
    end
    sample_count += N;
    for (int j = 0; j < N; j++) begin
      adc_xi[j*8+:8] = codes[0][j][7:0];
      adc_xq[j*8+:8] = codes[1][j][7:0];
      adc_yi[j*8+:8] = codes[2][j][7:0];
      adc_yq[j*8+:8] = codes[3][j][7:0];
    end
    adc_valid = valid;

    if (!in_reset) begin
      for (int l = 0; l < 4; l++) begin
        skew[l] = int'(ctl_fe_skew_int[6*l+:6]);
        frac[l] = int'(ctl_fe_skew_frac[5*l+:5]);
      end
      model_cycle(codes, valid, skew, frac, int'(ctl_fe_dc_shift), int'(ctl_fe_gs_en),
                  int'(ctl_fe_gs_shift), ctl_fe_ovr_clear);

      // compare this cycle
      for (int j = 0; j < N; j++) begin
        seen[0][j] = field10(fe_xi, j);
        seen[1][j] = field10(fe_xq, j);
        seen[2][j] = field10(fe_yi, j);
        seen[3][j] = field10(fe_yq, j);
      end
      if (fe_valid !== exp_valid[0]) begin
        $display("cycle %0d: fe_valid expected %0d seen %0b", mk - 1, exp_valid, fe_valid);
        errors++;
      end
      if (exp_valid) begin
        checked_cycles++;
        if (fe_nodata !== exp_nodata[0]) begin
          $display("cycle %0d: fe_nodata expected %0d seen %0b", mk - 1, exp_nodata, fe_nodata);
          errors++;
        end
        for (int l = 0; l < 4; l++) begin
          for (int j = 0; j < N; j++) begin
            if (seen[l][j] != exp_out[l][j]) begin
              if (errors < 10)
                $display(
                    "cycle %0d lane %0d sample %0d: expected %0d seen %0d (skew %0d frac %0d dc %0d gs %0d/%0d)",
                    mk - 1,
                    l,
                    j,
                    exp_out[l][j],
                    seen[l][j],
                    skew[l],
                    frac[l],
                    ctl_fe_dc_shift,
                    ctl_fe_gs_en,
                    ctl_fe_gs_shift
                );
              errors++;
            end
          end
        end
        if (measure) begin
          for (int l = 0; l < 4; l++) begin
            for (int j = 0; j < N; j++) begin
              st_sum[l] += seen[l][j];
              st_sq[l] += seen[l][j] * seen[l][j];
              if ((seen[l][j] < 0 ? -seen[l][j] : seen[l][j]) > peak_val[l]) begin
                peak_val[l] = seen[l][j] < 0 ? -seen[l][j] : seen[l][j];
                peak_pos[l] = int'(out_count) + j;
              end
            end
          end
          for (int p = 0; p < 2; p++)
          for (int j = 0; j < N; j++) st_cross[p] += seen[2*p][j] * seen[2*p+1][j];
          st_count += N;
        end
        out_count += N;
      end
      for (int l = 0; l < 4; l++) begin
        if (fe_sts_ovr_count[16*l+:16] !== exp_cnt[l][15:0]) begin
          $display("cycle %0d lane %0d: overrange count expected %0d seen %0d", mk - 1, l,
                   exp_cnt[l], fe_sts_ovr_count[16*l+:16]);
          errors++;
        end
      end
      if (errors > 20) $fatal(1, "too many mismatches");
    end
  end

  // test sequence

  task automatic cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  // reset changes half way through the high phase, so the next negedge drives block 0
  task automatic do_reset(int hold);
    @(posedge clk);
    #0.5 rst_n = 1'b0;
    in_reset = 1'b1;
    repeat (hold) @(posedge clk);
    model_reset();
    for (int l = 0; l < 4; l++) direct_ovr[l] = 0;
    out_count = 0;
    #0.5 rst_n = 1'b1;
    in_reset = 1'b0;
  endtask

  task automatic set_config(int skew[4], int frac[4], int dc_shift, int gs_en, int gs_shift);
    for (int l = 0; l < 4; l++) begin
      ctl_fe_skew_int[6*l+:6]  = skew[l][5:0];
      ctl_fe_skew_frac[5*l+:5] = frac[l][4:0];
    end
    ctl_fe_dc_shift = dc_shift[3:0];
    ctl_fe_gs_en = gs_en[0];
    ctl_fe_gs_shift = gs_shift[3:0];
  endtask

  task automatic expect_true(bit cond, string what);
    if (!cond) begin
      $display("FAILED: %s", what);
      $fatal(1, "functional check failed");
    end
  endtask

  task automatic pulse_clear();
    @(posedge clk);
    #0.2 ctl_fe_ovr_clear = 1'b1;
    @(posedge clk);
    #0.2 ctl_fe_ovr_clear = 1'b0;
  endtask

  real mean_val;
  real rho;
  real ratio;
  int skew_set[4];
  int frac_set[4];
  int expect_pos;

  initial begin
    ctl_fe_ovr_clear = 1'b0;
    skew_set = '{0, 0, 0, 0};
    frac_set = '{0, 0, 0, 0};
    set_config(skew_set, frac_set, 0, 0, 0);
    adc_valid = 1'b0;
    model_reset();
    cycles(3);
    do_reset(2);

    // transparent path, full-range codes: out = 4c one sample later
    mode = MODE_UNIFORM;
    cycles(200);
    $display("transparent path checked");

    // impulse through each lane's integer and fractional delay
    skew_set = '{0, 17, 40, 63};
    frac_set = '{0, 5, 16, 31};
    set_config(skew_set, frac_set, 0, 0, 0);
    mode = MODE_ZERO;
    cycles(20);
    clear_stats();
    measure = 1'b1;
    impulse_at = sample_count + 3 * N + 5;
    expect_pos = int'(out_count) + 11 * N + 3 * N + 5;
    mode = MODE_IMPULSE;
    cycles(6);
    mode = MODE_ZERO;
    cycles(30);
    measure = 1'b0;
    for (int l = 0; l < 4; l++) begin
      $display("lane %0d: impulse peak at +%0d (delay %0d + %0d/32)", l, peak_pos[l] - expect_pos,
               skew_set[l], frac_set[l]);
      expect_true(peak_pos[l] - expect_pos == 1 + skew_set[l] + (frac_set[l] > 16 ? 1 : 0),
                  "impulse lands at 1 + d samples");
    end

    // random data through random skews, with missing cycles
    mode = MODE_UNIFORM;
    for (int r = 0; r < 8; r++) begin
      for (int l = 0; l < 4; l++) begin
        skew_set[l] = int'(rnd() % 64);
        frac_set[l] = int'(rnd() % 32);
      end
      set_config(skew_set, frac_set, 0, 0, 0);
      drop_prob = 0.1;
      cycles(60);
    end
    drop_prob  = 0.0;
    burst_left = 25;
    cycles(60);
    $display("deskew and missing data checked");

    // dc step removed
    skew_set = '{3, 0, 9, 1};
    frac_set = '{7, 0, 20, 3};
    set_config(skew_set, frac_set, 3, 0, 0);
    mode = MODE_GAUSS;
    sigma = 20.0;
    dc_level = '{0.0, 0.0, 0.0, 0.0};
    cycles(200);
    dc_level = '{15.0, -10.0, 5.5, -20.0};
    cycles(400);
    clear_stats();
    measure = 1'b1;
    cycles(300);
    measure = 1'b0;
    for (int l = 0; l < 4; l++) begin
      mean_val = st_sum[l] / st_count;
      $display("lane %0d: output mean after dc step %f (input dc %f codes)", l, mean_val,
               dc_level[l]);
      expect_true(mean_val < 1.5 && mean_val > -1.5, "dc removed");
    end

    // i/q gain and phase error removed
    dc_level = '{2.0, -3.0, 1.0, 0.0};
    iq_gain  = '{0.75, 1.25};
    iq_phase = '{0.21, -0.14};
    skew_set = '{5, 5, 12, 12};
    frac_set = '{9, 9, 0, 0};
    set_config(skew_set, frac_set, 4, 0, 1);
    cycles(300);
    clear_stats();
    measure = 1'b1;
    cycles(200);
    measure = 1'b0;
    rho = st_cross[0] / $sqrt(st_sq[0] * st_sq[1]);
    $display("x polarization before: correlation %f power ratio %f", rho, st_sq[1] / st_sq[0]);
    expect_true(rho > 0.1, "impairment visible before adaptation");
    set_config(skew_set, frac_set, 4, 1, 1);
    cycles(2000);
    clear_stats();
    measure = 1'b1;
    cycles(500);
    measure = 1'b0;
    for (int p = 0; p < 2; p++) begin
      rho   = st_cross[p] / $sqrt(st_sq[2*p] * st_sq[2*p+1]);
      ratio = st_sq[2*p+1] / st_sq[2*p];
      $display("pol %0d after adaptation: correlation %f power ratio %f", p, rho, ratio);
      expect_true(rho < 0.03 && rho > -0.03, "i/q orthogonal");
      expect_true(ratio > 0.95 && ratio < 1.05, "i/q balanced");
    end

    // reset in mid-traffic, then random settings and missing data
    ovr_prob  = 0.01;
    drop_prob = 0.05;
    do_reset(3);
    set_config(skew_set, frac_set, 2, 1, 0);
    for (int r = 0; r < 10; r++) begin
      for (int l = 0; l < 4; l++) begin
        skew_set[l] = int'(rnd() % 64);
        frac_set[l] = int'(rnd() % 32);
      end
      set_config(skew_set, frac_set, 1 + int'(rnd() % 15), int'(rnd() % 4 != 0),
                 2 + int'(rnd() % 8));
      cycles(100 + int'(rnd() % 50));
    end
    $display("reset in traffic and random settings checked");

    // overrange counts, clear and saturation
    drop_prob = 0.0;
    mode = MODE_ZERO;
    cycles(5);
    pulse_clear();
    for (int l = 0; l < 4; l++) direct_ovr[l] = 0;
    mode = MODE_GAUSS;
    drop_prob = 0.05;
    cycles(200);
    drop_prob = 0.0;
    mode = MODE_ZERO;
    cycles(5);
    for (int l = 0; l < 4; l++) begin
      $display("lane %0d: overrange count %0d, injected %0d", l, fe_sts_ovr_count[16*l+:16],
               direct_ovr[l]);
      expect_true(fe_sts_ovr_count[16*l+:16] == direct_ovr[l][15:0], "overrange count");
      expect_true(direct_ovr[l] > 0, "overrange injected");
    end
    mode = MODE_FLOOD;
    cycles(65536 / N + 20);
    mode = MODE_ZERO;
    cycles(5);
    expect_true(fe_sts_ovr_count == {4{16'hffff}}, "overrange saturates");
    pulse_clear();
    cycles(3);
    expect_true(fe_sts_ovr_count == 64'd0, "overrange clears");
    mode = MODE_UNIFORM;
    cycles(100);

    if (errors != 0) $fatal(1, "%0d mismatches", errors);
    $display("%0d cycles compared against the model", checked_cycles);
    $display("TEST PASSED");
    $finish;
  end

endmodule
