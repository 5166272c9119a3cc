`timescale 1ns / 1ps

module tb;

  localparam DELAY = 3;
  localparam SYMBOLS = 3000;
  localparam OM_MAX = 67108863;

  reg clk = 1'b0;
  always #1 clk = ~clk;

  reg [11:0] xi = 12'd0;
  reg [11:0] xq = 12'd0;
  reg [11:0] yi = 12'd0;
  reg [11:0] yq = 12'd0;
  reg used = 1'b0;
  reg qam = 1'b0;
  reg [19:0] gain_x_d1 = 20'd0;
  reg [19:0] gain_y_d1 = 20'd0;
  reg [26:0] minus_offset_x = 27'd0;
  reg [26:0] minus_offset_y = 27'd0;
  wire [47:0] slot;
  wire [18:0] dist_x;
  wire [18:0] dist_y;

  sbr_dmap_lane dut (
      .clk           (clk),
      .xi            (xi),
      .xq            (xq),
      .yi            (yi),
      .yq            (yq),
      .used          (used),
      .qam           (qam),
      .gain_x_d1     (gain_x_d1),
      .gain_y_d1     (gain_y_d1),
      .minus_offset_x(minus_offset_x),
      .minus_offset_y(minus_offset_y),
      .slot          (slot),
      .dist_x        (dist_x),
      .dist_y        (dist_y)
  );

  // llr of one bit from its value before rounding and its hard decision
  function automatic [5:0] llr_of(input longint u, input hard_one);
    longint r;
    begin
      r = (u + 32768) >>> 16;
      if (r > 31) r = 31;
      if (r < -31) r = -31;
      if (r == 0) r = hard_one ? -1 : 1;
      llr_of = r[5:0];
    end
  endfunction

  function automatic longint abs_of(input longint v);
    abs_of = v < 0 ? -v : v;
  endfunction

  // squared distance of one component to the nearest point of the constellation
  function automatic longint error_square(input longint v, input use_qam);
    longint level, e;
    begin
      if (!use_qam) level = v >= 0 ? 362 : -362;
      else if (v > 324) level = 486;
      else if (v >= 0) level = 162;
      else if (v >= -324) level = -162;
      else level = -486;
      e = abs_of(v - level);
      if (e > 511) e = 511;
      error_square = e * e;
    end
  endfunction

  // llrs of one polarization, bit k at [6k +: 6]
  function automatic [23:0] pol_llrs(input longint vi, input longint vq, input longint gain,
                                     input longint om, input use_qam);
    longint zi, zq, ui, uq;
    begin
      zi = vi * gain;
      zq = vq * gain;
      if (!use_qam) begin
        pol_llrs = {12'd0, llr_of(zq, vq < 0), llr_of(zi, vi < 0)};
      end else begin
        ui = abs_of(vi) <= 324 ? zi : (vi > 324 ? 2 * zi - 2 * om : 2 * zi + 2 * om);
        uq = abs_of(vq) <= 324 ? zq : (vq > 324 ? 2 * zq - 2 * om : 2 * zq + 2 * om);
        pol_llrs = {llr_of(abs_of(zq) - 2 * om, abs_of(vq) <= 324),
                    llr_of(abs_of(zi) - 2 * om, abs_of(vi) <= 324), llr_of(uq, vq < 0),
                    llr_of(ui, vi < 0)};
      end
    end
  endfunction

  function automatic [11:0] random_component(input use_qam);
    integer pick;
    begin
      pick = $urandom_range(9);
      // mostly near the constellation, sometimes anywhere, sometimes at a decision edge
      if (pick < 6)
        random_component = (use_qam ? (($urandom_range(1) ? 486 : 162)) : 362) + $urandom_range(240) - 120;
      else if (pick < 8) random_component = $urandom_range(4095);
      else random_component = (use_qam ? 324 : 0) + $urandom_range(2) - 1;
      if ($urandom_range(1)) random_component = -random_component;
    end
  endfunction

  function automatic longint signed12(input [11:0] v);
    signed12 = $signed(v);
  endfunction

  reg [85:0] expected[0:DELAY-1];
  reg [DELAY-1:0] live = {DELAY{1'b0}};
  integer errors = 0;
  integer checked = 0;
  integer qam_used = 0;
  integer saturated = 0;
  integer unsaturated = 0;

  always @(posedge clk) begin
    #0.5;
    if (live[DELAY-1]) begin
      checked = checked + 1;
      if ({slot, dist_x, dist_y} !== expected[DELAY-1]) begin
        errors = errors + 1;
        if (errors <= 10)
          $display("symbol %0d: slot %h dist %0d %0d, expected slot %h dist %0d %0d", checked, slot,
                   dist_x, dist_y, expected[DELAY-1][85:38], expected[DELAY-1][37:19],
                   expected[DELAY-1][18:0]);
      end
    end
  end

  longint gain_x;
  longint gain_y;
  longint om_x;
  longint om_y;
  longint next_gain_x;
  longint next_gain_y;
  reg next_qam;
  reg [47:0] slot_model;
  integer n, d, run;

  task automatic draw_gains;
    begin
      // gains of the demapper document: Gq = 362 / n and Gm = 162 / n in 16 fraction bits
      next_gain_x = $urandom_range(1048575 >> $urandom_range(12));
      next_gain_y = $urandom_range(1048575 >> $urandom_range(12));
    end
  endtask

  initial begin
    next_qam = 1'b0;
    run = 0;
    draw_gains;
    @(negedge clk);
    gain_x_d1 = next_gain_x;
    gain_y_d1 = next_gain_y;
    for (n = 0; n < SYMBOLS; n = n + 1) begin
      // the frame setting changes every few symbols
      if (run == 0) begin
        run = 1 + $urandom_range(20);
        next_qam = $urandom_range(1);
      end
      run = run - 1;
      gain_x = next_gain_x;
      gain_y = next_gain_y;
      om_x = 162 * gain_x > OM_MAX ? OM_MAX : 162 * gain_x;
      om_y = 162 * gain_y > OM_MAX ? OM_MAX : 162 * gain_y;
      draw_gains;
      @(negedge clk);
      qam = next_qam;
      used = $urandom_range(7) != 0;
      xi = random_component(qam);
      xq = random_component(qam);
      yi = random_component(qam);
      yq = random_component(qam);
      minus_offset_x = -om_x;
      minus_offset_y = -om_y;
      gain_x_d1 = next_gain_x;
      gain_y_d1 = next_gain_y;
      if (used && qam) qam_used = qam_used + 1;

      for (d = DELAY - 1; d > 0; d = d - 1) begin
        expected[d] = expected[d-1];
        live[d] = live[d-1];
      end
      if (used) begin
        slot_model = {pol_llrs(signed12(yi), signed12(yq), gain_y, om_y, qam),
                      pol_llrs(signed12(xi), signed12(xq), gain_x, om_x, qam)};
        if (slot_model[5:0] == 6'd31 || slot_model[5:0] == 6'h21) saturated = saturated + 1;
        else unsaturated = unsaturated + 1;
        expected[0] = {slot_model, 19'(error_square(signed12(xi), qam) + error_square(signed12(xq), qam)),
                       19'(error_square(signed12(yi), qam) + error_square(signed12(yq), qam))};
      end else expected[0] = 86'd0;
      live[0] = 1'b1;
    end

    // unused symbols flush the pipeline and must give zeros
    repeat (DELAY + 2) begin
      @(negedge clk);
      used = 1'b0;
      for (d = DELAY - 1; d > 0; d = d - 1) begin
        expected[d] = expected[d-1];
        live[d] = live[d-1];
      end
      expected[0] = 86'd0;
      live[0] = 1'b1;
    end
    @(negedge clk);
    $display("%0d symbols checked, %0d 16QAM, b0 of X saturated %0d and not %0d times, %0d errors",
             checked, qam_used, saturated, unsaturated, errors);
    if (errors == 0 && checked >= SYMBOLS && qam_used > SYMBOLS / 4 && saturated > 0 && unsaturated > 0)
      $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
