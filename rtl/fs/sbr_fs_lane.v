`include "sbr_defs.vh"

module sbr_fs_lane (
    input clk,

    // 64 quantized symbols, element 0 the candidate start
    input [64*4-1:0] win_i,
    input [64*4-1:0] win_q,

    // decision five cycles later
    output reg hit,
    output reg seq,
    output reg conj,
    output reg [1:0] quad
);

  `include "sbr_params.vh"

  // known sequence generator, output n of the register at bit n
  function [255:0] fs_prbs;
    input [14:0] seed;
    integer n;
    reg [14:0] state;
    reg fb;
    begin
      state   = seed;
      fs_prbs = 256'd0;
      for (n = 0; n < 256; n = n + 1) begin
        fb = state[14] ^ state[13];
        state = {state[13:0], fb};
        fs_prbs[n] = fb;
      end
    end
  endfunction

  // every other output, starting at first
  function [127:0] fs_bits_of;
    input [255:0] outputs;
    input first;
    integer n;
    begin
      fs_bits_of = 128'd0;
      for (n = 0; n < 128; n = n + 1) fs_bits_of[n] = outputs[2*n+first];
    end
  endfunction

  localparam QW = 4;
  localparam GW = 8;
  localparam SW = 10;
  localparam CW = 11;
  localparam GROUPS = 4;
  localparam GLEN = 16;
  localparam [CW-1:0] THRESH = 11'd448;

  // training taps, bit set means the tap is -1
  localparam [255:0] TRAIN_X_RAW = fs_prbs(SEED_TRAIN_X);
  localparam [255:0] TRAIN_Y_RAW = fs_prbs(SEED_TRAIN_Y);
  localparam [127:0] TX_B0 = fs_bits_of(TRAIN_X_RAW, 1'b0);
  localparam [127:0] TX_B1 = fs_bits_of(TRAIN_X_RAW, 1'b1);
  localparam [127:0] TY_B0 = fs_bits_of(TRAIN_Y_RAW, 1'b0);
  localparam [127:0] TY_B1 = fs_bits_of(TRAIN_Y_RAW, 1'b1);
  localparam [127:0] TAP_A = {TY_B0[63:0], TX_B0[63:0]};
  localparam [127:0] TAP_B = {TY_B1[63:0], TX_B1[63:0]};

  function signed [GW-1:0] sum16;
    input [GLEN*QW-1:0] vals;
    input [GLEN-1:0] neg;
    integer n;
    reg signed [GW-1:0] acc;
    reg [QW-1:0] v;
    begin
      acc = {GW{1'b0}};
      for (n = 0; n < GLEN; n = n + 1) begin
        v = vals[QW*n+:QW];
        if (neg[n]) acc = acc - {{(GW - QW) {v[QW-1]}}, v};
        else acc = acc + {{(GW - QW) {v[QW-1]}}, v};
      end
      sum16 = acc;
    end
  endfunction

  function signed [SW-1:0] widen_group;
    input [GW-1:0] v;
    begin
      widen_group = {{(SW - GW) {v[GW-1]}}, v};
    end
  endfunction

  function signed [CW-1:0] widen_sum;
    input [SW-1:0] v;
    begin
      widen_sum = {{(CW - SW) {v[SW-1]}}, v};
    end
  endfunction

  function [CW-1:0] absval;
    input signed [CW-1:0] v;
    begin
      absval = v[CW-1] ? -v : v;
    end
  endfunction

  // group sums, index (s*4 + type)*4 + g, types a*qI, b*qQ, a*qQ, b*qI
  reg [32*GW-1:0] grp_s2;
  genvar s;
  genvar g;

  generate
    for (s = 0; s < 2; s = s + 1) begin : g_seq
      for (g = 0; g < GROUPS; g = g + 1) begin : g_group
        always @(posedge clk) begin
          grp_s2[GW*((s*4+0)*4+g)+:GW] <= sum16(
              win_i[QW*GLEN*g+:GLEN*QW], TAP_A[64*s+GLEN*g+:GLEN]
          );
          grp_s2[GW*((s*4+1)*4+g)+:GW] <= sum16(
              win_q[QW*GLEN*g+:GLEN*QW], TAP_B[64*s+GLEN*g+:GLEN]
          );
          grp_s2[GW*((s*4+2)*4+g)+:GW] <= sum16(
              win_q[QW*GLEN*g+:GLEN*QW], TAP_A[64*s+GLEN*g+:GLEN]
          );
          grp_s2[GW*((s*4+3)*4+g)+:GW] <= sum16(
              win_i[QW*GLEN*g+:GLEN*QW], TAP_B[64*s+GLEN*g+:GLEN]
          );
        end
      end
    end
  endgenerate

  // full sums, index s*4 + type
  reg [8*SW-1:0] sum_s3;
  genvar t;

  generate
    for (t = 0; t < 8; t = t + 1) begin : g_sum
      always @(posedge clk) begin
        sum_s3[SW*t+:SW] <= widen_group(grp_s2[GW*(4*t+0)+:GW]) + widen_group(grp_s2[GW*(4*t+1)+:GW]
            ) + widen_group(grp_s2[GW*(4*t+2)+:GW]) + widen_group(grp_s2[GW*(4*t+3)+:GW]);
      end
    end
  endgenerate

  // correlation, index (s*2 + c)*2 + (0 re, 1 im)
  reg [8*CW-1:0] corr_s4;

  generate
    for (s = 0; s < 2; s = s + 1) begin : g_corr
      wire signed [CW-1:0] sa = widen_sum(sum_s3[SW*(4*s+0)+:SW]);
      wire signed [CW-1:0] sb = widen_sum(sum_s3[SW*(4*s+1)+:SW]);
      wire signed [CW-1:0] sc = widen_sum(sum_s3[SW*(4*s+2)+:SW]);
      wire signed [CW-1:0] sd = widen_sum(sum_s3[SW*(4*s+3)+:SW]);

      always @(posedge clk) begin
        corr_s4[CW*(4*s+0)+:CW] <= sa + sb;
        corr_s4[CW*(4*s+1)+:CW] <= sc - sd;
        corr_s4[CW*(4*s+2)+:CW] <= sa - sb;
        corr_s4[CW*(4*s+3)+:CW] <= sc + sd;
      end
    end
  endgenerate

  // metric and quadrant per pair s*2 + c
  reg [4*CW-1:0] metric_s5;
  reg [ 4*2-1:0] quad_s5;

  generate
    for (t = 0; t < 4; t = t + 1) begin : g_metric
      wire signed [CW-1:0] re = corr_s4[CW*(2*t+0)+:CW];
      wire signed [CW-1:0] im = corr_s4[CW*(2*t+1)+:CW];
      wire [CW-1:0] re_abs = absval(re);
      wire [CW-1:0] im_abs = absval(im);

      always @(posedge clk) begin
        if (re_abs >= im_abs) begin
          metric_s5[CW*t+:CW] <= re_abs;
          quad_s5[2*t+:2] <= re[CW-1] ? 2'd2 : 2'd0;
        end else begin
          metric_s5[CW*t+:CW] <= im_abs;
          quad_s5[2*t+:2] <= im[CW-1] ? 2'd3 : 2'd1;
        end
      end
    end
  endgenerate

  // best pair, later pairs win only when strictly larger
  wire [CW-1:0] metric_0 = metric_s5[0+:CW];
  wire [CW-1:0] metric_1 = metric_s5[CW+:CW];
  wire [CW-1:0] metric_2 = metric_s5[2*CW+:CW];
  wire [CW-1:0] metric_3 = metric_s5[3*CW+:CW];
  wire take_1 = metric_1 > metric_0;
  wire [CW-1:0] metric_01 = take_1 ? metric_1 : metric_0;
  wire [1:0] pair_01 = take_1 ? 2'd1 : 2'd0;
  wire take_2 = metric_2 > metric_01;
  wire [CW-1:0] metric_012 = take_2 ? metric_2 : metric_01;
  wire [1:0] pair_012 = take_2 ? 2'd2 : pair_01;
  wire take_3 = metric_3 > metric_012;
  wire [CW-1:0] metric_best = take_3 ? metric_3 : metric_012;
  wire [1:0] pair_best = take_3 ? 2'd3 : pair_012;

  always @(posedge clk) begin
    hit  <= metric_best >= THRESH;
    seq  <= pair_best[1];
    conj <= pair_best[0];
    quad <= quad_s5[2*pair_best+:2];
  end

endmodule
