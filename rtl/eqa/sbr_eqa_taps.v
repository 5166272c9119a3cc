`include "sbr_defs.vh"

// step scaling and tap accumulators
module sbr_eqa_taps #(
    parameter NTAPS = 15,
    parameter VARIANT = 0,
    parameter UW = 27
) (
    input clk,
    input rst_n,

    input init,
    input signed [2:0] level,
    input [NTAPS*2*`SBR_TAPW-1:0] start_taps,
    input restore,
    input [4*NTAPS*2*24-1:0] restore_acc,
    input orthogonal,
    input [3:0] peak,
    input [2*NTAPS*2*24-1:0] rebuild_acc,
    input freeze,
    input sum_valid,
    input [`SBR_SHIFT_W-1:0] sum_mu,
    input [4*NTAPS*2*UW-1:0] sums,
    input [NTAPS-1:0] active,

    output [4*NTAPS*2*`SBR_TAPW-1:0] taps,
    output [4*NTAPS*2*24-1:0] acc_state,
    output reg taps_load
);

  localparam TAPW = `SBR_TAPW;
  localparam MUW = `SBR_SHIFT_W;
  localparam NACC = 4 * NTAPS * 2;
  localparam AW = 24;
  localparam FRAC = 14;
  localparam DW = 25;
  // the finer tap grid of 31 taps doubles the gradient, which keeps the step of a shift
  localparam GRAD_GAIN = (NTAPS > 15) ? 1 : 0;
  localparam RW = UW + 1 + GRAD_GAIN;
  localparam CENTER = (NTAPS - 1) / 2;
  localparam signed [AW-1:0] ACC_ZERO = 24'sd8192;
  localparam signed [AW-1:0] ACC_UNIT = (NTAPS > 15) ? 24'sd8380416 : 24'sd4202496;
  localparam signed [AW+1:0] ACC_MAX = 26'sd8388607;
  localparam signed [AW+1:0] ACC_MIN = -26'sd8372224;
  localparam signed [RW-1:0] STEP_MAX = (1 << (DW - 1)) - 1;
  localparam signed [RW-1:0] STEP_MIN = -(1 << (DW - 1));
  localparam FILT_XX = 0;
  localparam FILT_XY = 1;
  localparam FILT_YX = 2;
  localparam FILT_YY = 3;

  // matched-filter start: root-raised-cosine (roll-off 0.2) at two samples per symbol, taps
  // summing to about unit gain, so that noise outside the signal band is rejected from the start
  function integer matched_tap;
    input integer t;
    integer offset;
    begin
      offset = (t > CENTER) ? t - CENTER : CENTER - t;
      matched_tap = 0;
      if (NTAPS == 15) begin
        case (offset)
          0: matched_tap = 139;
          1: matched_tap = 83;
          2: matched_tap = -7;
          3: matched_tap = -24;
          4: matched_tap = 6;
          5: matched_tap = 11;
          6: matched_tap = -5;
          7: matched_tap = -5;
          default: matched_tap = 0;
        endcase
      end else begin
        matched_tap = (offset == 0) ? 256 : 0;
      end
    end
  endfunction

  // start accumulator of a tap value scaled by gain / 256
  function [AW-1:0] start_acc;
    input integer value;
    input integer gain;
    integer scaled;
    begin
      scaled = (value * gain + 128) >>> 8;
      if (scaled > 511) begin
        scaled = 511;
      end else if (scaled < -511) begin
        scaled = -511;
      end
      start_acc = (scaled[AW-1:0] << FRAC) + ACC_ZERO;
    end
  endfunction

  generate
    if (VARIANT != 1) begin : g_metro_inputs
      wire unused_campus = &{1'b0, start_taps, rebuild_acc};
    end else begin : g_campus_inputs
      wire unused_metro = &{1'b0, peak, level};
    end
  endgenerate

  // stage 1: rounding offset
  reg valid_r1;
  reg [MUW-1:0] mu_r1;
  reg [NACC*RW-1:0] sums_r1;
  wire [RW-1:0] half = (sum_mu == {MUW{1'b0}}) ? {RW{1'b0}} : ({{(RW - 1) {1'b0}}, 1'b1} << (sum_mu - 1'b1));

  // stage 2: shift and clamp
  reg valid_r2;
  reg [NACC*DW-1:0] steps_r2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_r1  <= 1'b0;
      valid_r2  <= 1'b0;
      taps_load <= 1'b0;
    end else begin
      valid_r1  <= sum_valid & ~init & ~restore & ~orthogonal & ~freeze;
      valid_r2  <= valid_r1 & ~init & ~restore & ~orthogonal & ~freeze;
      taps_load <= init | restore | orthogonal | (valid_r2 & ~freeze);
    end
  end

  always @(posedge clk) begin
    mu_r1 <= sum_mu;
  end

  genvar k;
  generate
    for (k = 0; k < NACC; k = k + 1) begin : g_acc
      localparam TAP = (k / 2) % NTAPS;
      localparam FILT = k / (2 * NTAPS);
      localparam IS_IM = k % 2;
      localparam IS_SPIKE = (IS_IM == 0) && (TAP == CENTER) && (FILT == FILT_XX || FILT == FILT_YY);
      localparam signed [AW-1:0] ACC_RESET = IS_SPIKE ? ACC_UNIT : ACC_ZERO;
      localparam IS_MAIN = (IS_IM == 0) && (FILT == FILT_XX || FILT == FILT_YY);
      localparam IS_Y = (FILT == FILT_YX) || (FILT == FILT_YY);
      wire signed [AW-1:0] init_acc;
      wire signed [AW-1:0] ortho_acc;

      if (VARIANT == 1) begin : g_campus
        // dispersion start on xx and yy, rebuilt y filters from the rebuild engine
        localparam IS_START = (FILT == FILT_XX) || (FILT == FILT_YY);
        localparam START_K = 2 * TAP + IS_IM;
        localparam Y_K = IS_Y ? k - 4 * NTAPS : 0;
        wire [TAPW-1:0] start_tap = start_taps[TAPW*START_K+:TAPW];

        assign init_acc  = IS_START ? {start_tap, ACC_ZERO[FRAC-1:0]} : ACC_ZERO;
        assign ortho_acc = active[TAP] ? rebuild_acc[AW*Y_K+:AW] : ACC_ZERO;
      end else begin : g_metro
        // yx from xy and yy from xx, reversed about the X peak and conjugated, yx negated
        localparam SRC_FILT = (FILT == FILT_YX) ? FILT_XY : FILT_XX;
        localparam NEGATE = (FILT == FILT_YX) ? (IS_IM == 0) : (IS_IM == 1);
        wire [TAPW-1:0] candidate[0:15];
        genvar c;

        for (c = 0; c < 16; c = c + 1) begin : g_candidate
          localparam integer SRC = 2 * c - TAP;
          if (SRC >= 0 && SRC < NTAPS) begin : g_inside
            assign candidate[c] = acc_state[AW*(2*(SRC_FILT*NTAPS+SRC)+IS_IM)+FRAC+:TAPW];
          end else begin : g_outside
            assign candidate[c] = {TAPW{1'b0}};
          end
        end

        // matched filter scaled by 2^(-n/2) for the level shift n
        localparam integer MATCHED = matched_tap(TAP);
        localparam [AW-1:0] INIT_WEAK = IS_MAIN ? start_acc(MATCHED, 362) : ACC_ZERO;
        localparam [AW-1:0] INIT_NOMINAL = IS_MAIN ? start_acc(MATCHED, 256) : ACC_ZERO;
        localparam [AW-1:0] INIT_STRONG = IS_MAIN ? start_acc(MATCHED, 181) : ACC_ZERO;
        localparam [AW-1:0] INIT_STRONGEST = IS_MAIN ? start_acc(MATCHED, 128) : ACC_ZERO;
        reg [AW-1:0] matched_acc;

        always @(*) begin
          case (level)
            -3'sd1: matched_acc = INIT_WEAK;
            3'sd1: matched_acc = INIT_STRONG;
            3'sd2: matched_acc = INIT_STRONGEST;
            default: matched_acc = INIT_NOMINAL;
          endcase
        end

        wire signed [TAPW-1:0] src_tap = candidate[peak];
        wire signed [TAPW-1:0] ortho_tap = (NEGATE == 1) ? -src_tap : src_tap;

        assign init_acc  = matched_acc;
        assign ortho_acc = active[TAP] ? {ortho_tap, ACC_ZERO[FRAC-1:0]} : ACC_ZERO;
      end

      wire signed [  UW-1:0] sum_k = sums[UW*k+:UW];
      wire signed [  RW-1:0] sum_wide = {{(RW - UW) {sum_k[UW-1]}}, sum_k};
      wire signed [  RW-1:0] sum_scaled = sum_wide <<< GRAD_GAIN;
      wire signed [  RW-1:0] rounded_r1 = sums_r1[RW*k+:RW];
      wire signed [  RW-1:0] shifted = rounded_r1 >>> mu_r1;
      wire signed [  DW-1:0] step_r2 = steps_r2[DW*k+:DW];
      reg signed  [  AW-1:0] acc;
      wire signed [  AW+1:0] acc_wide = {{2{acc[AW-1]}}, acc};
      wire signed [  AW+1:0] step_wide = {step_r2[DW-1], step_r2};
      wire signed [  AW+1:0] acc_next = (IS_IM == 1) ? acc_wide + step_wide : acc_wide - step_wide;

      always @(posedge clk) begin
        sums_r1[RW*k+:RW] <= sum_scaled + $signed(half);
        if (shifted > STEP_MAX) begin
          steps_r2[DW*k+:DW] <= STEP_MAX[DW-1:0];
        end else if (shifted < STEP_MIN) begin
          steps_r2[DW*k+:DW] <= STEP_MIN[DW-1:0];
        end else begin
          steps_r2[DW*k+:DW] <= shifted[DW-1:0];
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          acc <= ACC_RESET;
        end else if (init) begin
          acc <= active[TAP] ? init_acc : ACC_ZERO;
        end else if (restore) begin
          acc <= active[TAP] ? restore_acc[AW*k+:AW] : ACC_ZERO;
        end else if (orthogonal) begin
          if (IS_Y == 1) begin
            acc <= ortho_acc;
          end else if (VARIANT == 1 && !active[TAP]) begin
            acc <= ACC_ZERO;
          end
        end else if (!active[TAP]) begin
          acc <= ACC_ZERO;
        end else if (valid_r2 && !freeze) begin
          if (acc_next > ACC_MAX) begin
            acc <= ACC_MAX[AW-1:0];
          end else if (acc_next < ACC_MIN) begin
            acc <= ACC_MIN[AW-1:0];
          end else begin
            acc <= acc_next[AW-1:0];
          end
        end
      end

      assign taps[TAPW*k+:TAPW]  = acc[FRAC+:TAPW];
      assign acc_state[AW*k+:AW] = acc;
    end
  endgenerate

endmodule
