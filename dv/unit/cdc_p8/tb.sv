`timescale 1ns / 1ps

module tb;
  parameter P = 8;

  localparam int T = 64 / P;
  localparam int WORD = 2 * P;
  localparam int SW = 10;
  localparam int CW = 12;

  // values from the specification tables
  localparam int LAT = (P == 8) ? 108 : (P == 16) ? 97 : (P == 32) ? 91 : 89;
  localparam int LEAD = (P == 8) ? 5 : (P == 16) ? 3 : 2;
  localparam int SWAP_TO_VALID = (P == 8) ? 104 : (P == 16) ? 95 : (P == 32) ? 90 : 88;
  localparam int ACK_TO_VALID = (P == 8) ? 56 : (P == 16) ? 51 : (P == 32) ? 48 : 47;

  localparam int MAXC = 24000;

  localparam real PI = 3.14159265358979323846;
  localparam real LAMBDA = 1550.0e-9;
  localparam real LIGHT = 299792458.0;
  localparam real FS = 61.44e9;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #1 clk = ~clk;

  reg fe_valid;
  reg [2*P*SW-1:0] fe_xi, fe_xq, fe_yi, fe_yq;
  reg cdg_wr_en;
  reg [7:0] cdg_wr_addr;
  reg [CW-1:0] cdg_wr_re, cdg_wr_im;
  reg cdg_swap_req;
  wire cdc_active_bank, cdc_swap_ack, cdc_valid, cdc_bank;
  wire [2*P*SW-1:0] cdc_xi, cdc_xq, cdc_yi, cdc_yq;

  sbr_cdc #(
      .P(P)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .fe_valid(fe_valid),
      .fe_xi(fe_xi),
      .fe_xq(fe_xq),
      .fe_yi(fe_yi),
      .fe_yq(fe_yq),
      .cdg_wr_en(cdg_wr_en),
      .cdg_wr_addr(cdg_wr_addr),
      .cdg_wr_re(cdg_wr_re),
      .cdg_wr_im(cdg_wr_im),
      .cdg_swap_req(cdg_swap_req),
      .cdc_active_bank(cdc_active_bank),
      .cdc_swap_ack(cdc_swap_ack),
      .cdc_valid(cdc_valid),
      .cdc_xi(cdc_xi),
      .cdc_xq(cdc_xq),
      .cdc_yi(cdc_yi),
      .cdc_yq(cdc_yq),
      .cdc_bank(cdc_bank)
  );

  // stimulus record
  int s_re[2][MAXC*WORD], s_im[2][MAXC*WORD];
  int o_re[2][MAXC*WORD], o_im[2][MAXC*WORD];
  int coef_re[256], coef_im[256];
  int cyc;
  bit in_reset;
  bit prev_active;

  // first swap, acknowledge and valid word since reset
  int first_swap, first_ack, first_valid;
  bit epoch_gap;

  // statistics
  int rises_after_swap, rises_after_input, unloaded_words;
  int swaps_at_phase [T];
  int checked_words;
  bit measure;
  real meas_sig, meas_err;
  bit ideal_on;
  real ideal_sig, ideal_err;
  int ideal_blocks;

  // stimulus sources
  int source;  // 0 random full scale, 1 random quarter scale, 2 periodic test signal
  int drop_from, drop_to;
  bit inject_error;

  import "DPI-C" function void cdc_dpi_new(input int p);
  import "DPI-C" function void cdc_dpi_reset();
  import "DPI-C" function void cdc_dpi_present();
  import "DPI-C" function int cdc_dpi_valid();
  import "DPI-C" function int cdc_dpi_sample(input int lane, input int k);
  import "DPI-C" function int cdc_dpi_active_bank();
  import "DPI-C" function int cdc_dpi_swap_ack();
  import "DPI-C" function int cdc_dpi_bank();
  import "DPI-C" function void cdc_dpi_input(input int lane, input int k, input int value);
  import "DPI-C" function void cdc_dpi_clock(input int valid, input int wr_en, input int wr_addr, input int wr_re,
                                             input int wr_im, input int swap_req);
  import "DPI-C" function void cdc_dpi_generator(input int setting, input int k, output int re, output int im);

  import "DPI-C" function void cdc_ideal_block(
    input int  xr [256],
    input int  xi [256],
    input int  qr [256],
    input int  qi [256],
    input int  yr [256],
    input int  yi [256],
    inout real sig,
    inout real err
  );
  import "DPI-C" function real cdc_make_signal(
    input real d_ps_nm,
    input int  seed
  );
  import "DPI-C" function int cdc_dispersed(
    input int pol,
    input int n,
    input int imag
  );
  import "DPI-C" function real cdc_reference(
    input int pol,
    input int n,
    input int imag
  );

  function automatic int rnd_real(real v);
    return int'($floor(v + 0.5));
  endfunction

  // the rise of cdc_valid after reset, from the Valid tables
  task automatic check_rise();
    int expect_rise;
    first_valid = cyc;
    if (first_swap < 0) fail("cdc_valid before the first swap since reset");
    if (epoch_gap) return;
    expect_rise = first_swap + SWAP_TO_VALID;
    if (expect_rise >= T + LAT) begin
      if (first_ack < 0 || cyc - first_ack != ACK_TO_VALID)
        fail($sformatf(
             "cdc_valid rose %0d cycles after the first acknowledge (cycle %0d), expected %0d",
             cyc - first_ack,
             first_ack,
             ACK_TO_VALID
             ));
      rises_after_swap++;
    end else begin
      expect_rise = T + LAT;
      rises_after_input++;
    end
    if (cyc != expect_rise)
      fail($sformatf(
           "cdc_valid rose in cycle %0d, first swap in cycle %0d, expected cycle %0d",
           cyc,
           first_swap,
           expect_rise
           ));
  endtask

  // float filter of one block, once its last word is out, with the coefficients last loaded
  task automatic ideal_block(int b);
    int xr[256], xi[256], yr[256], yi[256];
    if (b < 1) return;
    for (int pol = 0; pol < 2; pol++) begin
      for (int n = 0; n < 256; n++) begin
        xr[n] = s_re[pol][128*b-64+n];
        xi[n] = s_im[pol][128*b-64+n];
        yr[n] = 0;
        yi[n] = 0;
      end
      for (int m = 64; m < 192; m++) begin
        yr[m] = o_re[pol][128*b+m-64];
        yi[m] = o_im[pol][128*b+m-64];
      end
      cdc_ideal_block(xr, xi, coef_re, coef_im, yr, yi, ideal_sig, ideal_err);
    end
    ideal_blocks++;
  endtask

  function automatic int field(input [2*P*SW-1:0] bus, int j);
    return $signed(bus[SW*j+:SW]);
  endfunction

  task automatic fail(string what);
    $display("MISMATCH cycle %0d (since reset): %s", cyc, what);
    $fatal(1, "cdc unit test failed");
  endtask

  task automatic check_outputs();
    int ci;
    if (in_reset) begin
      if (cdc_valid !== 1'b0) fail("cdc_valid high during reset");
      return;
    end
    cdc_dpi_present();
    if (cdc_active_bank !== 1'(cdc_dpi_active_bank()))
      fail($sformatf("cdc_active_bank %0b, expected %0d", cdc_active_bank, cdc_dpi_active_bank()));
    if (cdc_swap_ack !== 1'(cdc_dpi_swap_ack()))
      fail($sformatf("cdc_swap_ack %0b, expected %0d", cdc_swap_ack, cdc_dpi_swap_ack()));
    if (cdc_active_bank != prev_active && first_swap < 0) first_swap = cyc - 1;
    prev_active = cdc_active_bank;
    if (cdc_swap_ack && first_ack < 0) first_ack = cyc;
    if (cdc_valid !== 1'(cdc_dpi_valid())) fail($sformatf("cdc_valid %0b, expected %0d", cdc_valid, cdc_dpi_valid()));
    if (!cdc_valid) begin
      if (cyc >= T + LAT && !epoch_gap && first_swap < 0) unloaded_words++;
      return;
    end
    if (first_valid < 0) check_rise();
    if (cdc_bank !== 1'(cdc_dpi_bank())) fail($sformatf("cdc_bank %0b, expected %0d", cdc_bank, cdc_dpi_bank()));
    ci = cyc - LAT;
    for (int j = 0; j < WORD; j++) begin
      int i = WORD * ci + j;
      int seen[4];
      int expected[4];
      seen[0] = field(cdc_xi, j);
      seen[1] = field(cdc_xq, j);
      seen[2] = field(cdc_yi, j);
      seen[3] = field(cdc_yq, j);
      for (int l = 0; l < 4; l++) expected[l] = cdc_dpi_sample(l, j);
      if (seen[0] != expected[0] || seen[1] != expected[1] || seen[2] != expected[2] || seen[3] != expected[3])
        fail($sformatf(
             "word %0d sample %0d: expected X (%0d,%0d) Y (%0d,%0d), seen X (%0d,%0d) Y (%0d,%0d)",
             ci, j, expected[0], expected[1], expected[2], expected[3], seen[0], seen[1], seen[2], seen[3]
             ));
      o_re[0][i] = seen[0];
      o_im[0][i] = seen[1];
      o_re[1][i] = seen[2];
      o_im[1][i] = seen[3];
      if (measure) begin
        for (int pol = 0; pol < 2; pol++) begin
          real rr = cdc_reference(pol, i, 0), ri = cdc_reference(pol, i, 1);
          real er = o_re[pol][i] - rr, ei = o_im[pol][i] - ri;
          meas_sig += rr * rr + ri * ri;
          meas_err += er * er + ei * ei;
        end
      end
    end
    if (ideal_on && ci % T == T - 1) ideal_block(ci / T);
    checked_words++;
  endtask

  function automatic int sample_for(int pol, int i, bit imag);
    case (source)
      0: return $urandom_range(1023) - 512;
      1: return $urandom_range(255) - 128;
      default: return cdc_dispersed(pol, i, int'(imag));
    endcase
  endfunction

  // one cycle: check outputs, drive inputs, clock the model, advance
  task automatic step();
    check_outputs();
    if (!in_reset) begin
      if (cyc >= MAXC - 1) $fatal(1, "test too long for the stimulus arrays");
      fe_valid = !(cyc >= drop_from && cyc < drop_to);
      if (!fe_valid) epoch_gap = 1;
      for (int j = 0; j < WORD; j++) begin
        int i = WORD * cyc + j;
        for (int pol = 0; pol < 2; pol++) begin
          s_re[pol][i] = sample_for(pol, i, 0);
          s_im[pol][i] = sample_for(pol, i, 1);
          cdc_dpi_input(2 * pol, j, s_re[pol][i]);
          cdc_dpi_input(2 * pol + 1, j, s_im[pol][i]);
        end
        fe_xi[SW*j+:SW] = s_re[0][i][SW-1:0];
        fe_xq[SW*j+:SW] = s_im[0][i][SW-1:0];
        fe_yi[SW*j+:SW] = s_re[1][i][SW-1:0];
        fe_yq[SW*j+:SW] = s_im[1][i][SW-1:0];
      end
      if (cdg_swap_req) swaps_at_phase[((cyc-LEAD)%T+T)%T]++;
      cdc_dpi_clock(int'(fe_valid), int'(cdg_wr_en), int'(cdg_wr_addr), int'($signed(cdg_wr_re)),
                    int'($signed(cdg_wr_im)), int'(cdg_swap_req));
    end else begin
      fe_valid = $urandom_range(1);
      fe_xi = {
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom,
        $urandom
      };
      fe_yi = fe_xi;
    end
    @(negedge clk);
    if (!in_reset) cyc++;
  endtask

  task automatic begin_epoch();
    cyc = 0;
    prev_active = 0;
    first_swap = -1;
    first_ack = -1;
    first_valid = -1;
    epoch_gap = 0;
    drop_from = -1;
    drop_to = -1;
    cdc_dpi_reset();
  endtask

  task automatic do_reset(int len);
    in_reset = 1;
    rst_n = 1'b0;
    #0.1;
    cdg_wr_en = 0;
    cdg_swap_req = 0;
    repeat (len) step();
    rst_n = 1'b1;
    in_reset = 0;
    begin_epoch();
  endtask

  // coefficient set kinds: 0 identity, 1 random phases, 2 dispersion, 3 random values,
  // 4 the generator's set, from the reference model
  task automatic coef_value(int kind, real dval, int k, output int re, output int im);
    real f, ph;
    case (kind)
      0: begin
        re = 2047;
        im = 0;
      end
      1: begin
        ph = 2.0 * PI * $urandom_range(65535) / 65536.0;
        re = rnd_real(2047.0 * $cos(ph));
        im = rnd_real(2047.0 * $sin(ph));
      end
      2: begin
        f  = ((k < 128) ? k : k - 256) * FS / 256.0;
        ph = PI * LAMBDA * LAMBDA * (dval * 1.0e-3) * f * f / LIGHT;
        re = rnd_real(2047.0 * $cos(ph));
        im = rnd_real(2047.0 * $sin(ph));
      end
      4: cdc_dpi_generator(int'(dval), k, re, im);
      default: begin
        re = $urandom_range(4095) - 2048;
        im = $urandom_range(4095) - 2048;
      end
    endcase
  endtask

  task automatic load_bank(int kind, real dval);
    for (int k = 0; k < 256; k++) begin
      int re, im;
      coef_value(kind, dval, k, re, im);
      coef_re[k] = re;
      coef_im[k] = im;
      cdg_wr_en   = 1;
      cdg_wr_addr = k[7:0];
      cdg_wr_re   = re[CW-1:0];
      cdg_wr_im   = im[CW-1:0];
      step();
    end
    cdg_wr_en = 0;
  endtask

  task automatic swap_at(int phase);
    int guard = 0;
    while ((((cyc - LEAD) % T + T) % T) != phase) step();
    cdg_swap_req = 1;
    step();
    cdg_swap_req = 0;
    // checker self-test only: a write into the bank that is about to be read
    if (inject_error) begin
      cdg_wr_en   = 1;
      cdg_wr_addr = 8'd0;
      step();
      cdg_wr_en = 0;
    end
    while (!cdc_swap_ack) begin
      step();
      guard++;
      if (guard > 200) fail("no swap acknowledge");
    end
  endtask

  task automatic run(int n);
    repeat (n) step();
  endtask

  task automatic dispersion_case(real dval, bit generator, real limit);
    real snr, raw;
    raw = cdc_make_signal(dval, 77 + P);
    source = 2;
    load_bank(generator ? 4 : 2, dval);
    swap_at($urandom_range(T - 1));
    run(LAT + 2 * T);
    meas_sig = 0.0;
    meas_err = 0.0;
    measure  = 1;
    run(20 * T + 40);
    measure = 0;
    snr = 10.0 * $log10(meas_sig / meas_err);
    $display("dispersion %0.0f ps/nm, %s coefficients: input SNR %0.1f dB, compensated SNR %0.1f dB",
             dval, generator ? "generator" : "full-band", raw, snr);
    if (snr < limit)
      fail($sformatf("compensated SNR %0.1f dB below %0.0f dB at %0.0f ps/nm", snr, limit, dval));
    if (dval != 0.0 && raw > 10.0) fail("dispersion too weak to test");
  endtask

  initial begin
    int rounds;
    real snr_full, snr_quarter;
    void'($urandom(1234 + P));
    fe_valid = 0;
    fe_xi = '0;
    fe_xq = '0;
    fe_yi = '0;
    fe_yq = '0;
    cdg_wr_en = 0;
    cdg_wr_addr = 0;
    cdg_wr_re = 0;
    cdg_wr_im = 0;
    cdg_swap_req = 0;
    inject_error = $test$plusargs("cdc_inject_error");
    source = 0;
    measure = 0;
    ideal_on = 0;
    checked_words = 0;
    rises_after_swap = 0;
    rises_after_input = 0;
    unloaded_words = 0;
    ideal_blocks = 0;
    cdc_dpi_new(P);
    for (int i = 0; i < T; i++) swaps_at_phase[i] = 0;
    @(negedge clk);
    do_reset(4);

    // fill both banks
    load_bank(1, 0.0);
    swap_at(0);
    load_bank(1, 0.0);
    swap_at(T - 1);

    // swaps at every block phase, random data
    for (int r = 0; r < 2; r++) begin
      for (int ph = 0; ph < T; ph++) begin
        load_bank((ph % 4 == 3) ? 3 : 1, 0.0);
        run($urandom_range(3 * T));
        swap_at((ph + r * 3) % T);
      end
    end

    // write and swap in the first cycle after a block boundary and right after an acknowledge
    load_bank(1, 0.0);
    swap_at(0);
    load_bank(1, 0.0);
    swap_at(T - 1);

    // input valid gap
    drop_from = cyc + 5;
    drop_to   = cyc + 5 + 2 * T + 1;
    run(LAT + 12 * T);

    // reset in mid-traffic, with a swap in flight
    load_bank(1, 0.0);
    while ((((cyc - LEAD) % T + T) % T) != 1 % T) step();
    cdg_swap_req = 1;
    step();
    cdg_swap_req = 0;
    run(T + 3);
    do_reset(3 + $urandom_range(5));

    // first cycle after reset: write and request
    load_bank(1, 0.0);
    swap_at(T / 2);
    run(LAT + 4 * T);
    do_reset(2);
    run(2 * LAT + 3 * T);

    // path noise against a float reference
    load_bank(0, 0.0);
    swap_at(0);
    run(LAT + 2 * T);
    ideal_on  = 1;
    ideal_sig = 0.0;
    ideal_err = 0.0;
    run(30 * T);
    ideal_on = 0;
    run(LAT);
    snr_full = 10.0 * $log10(ideal_sig / ideal_err);
    source   = 1;
    load_bank(1, 0.0);
    swap_at(1 % T);
    run(LAT + 2 * T);
    ideal_on  = 1;
    ideal_sig = 0.0;
    ideal_err = 0.0;
    run(30 * T);
    ideal_on = 0;
    run(LAT);
    snr_quarter = 10.0 * $log10(ideal_sig / ideal_err);
    $display(
        "path SNR: full-scale random, unit coefficients %0.1f dB; quarter-scale, random phases %0.1f dB",
        snr_full, snr_quarter);
    if (snr_full < 64.0 || snr_quarter < 45.5) fail("path SNR below the specification");

    // dispersion compensation
    dispersion_case(2000.0, 0, 25.0);
    dispersion_case(-3500.0, 0, 25.0);
    dispersion_case(5000.0, 0, 25.0);

    // band-limited coefficients of the generator
    dispersion_case(0.0, 1, 30.0);
    dispersion_case(2500.0, 1, 30.0);
    dispersion_case(-2500.0, 1, 30.0);
    dispersion_case(5000.0, 1, 30.0);
    dispersion_case(-5000.0, 1, 30.0);

    // request in the first cycle after reset, with the banks still full
    do_reset(3);
    cdg_swap_req = 1;
    step();
    cdg_swap_req = 0;
    run(LAT + 4 * T);

    for (int i = 0; i < T; i++) begin
      $display("swap requests at block phase %0d: %0d", i, swaps_at_phase[i]);
      if (swaps_at_phase[i] == 0) fail("block phase without a swap request");
    end
    $display("valid rises after reset: %0d set by the first swap, %0d by the input",
             rises_after_swap, rises_after_input);
    $display("output words held invalid before the first swap: %0d", unloaded_words);
    if (rises_after_swap < 3 || rises_after_input < 1 || unloaded_words == 0)
      fail("valid after reset not covered");
    $display("checked %0d output words, %0d blocks against the float filter", checked_words, ideal_blocks);
    $display("TEST PASSED");
    $finish;
  end

endmodule
