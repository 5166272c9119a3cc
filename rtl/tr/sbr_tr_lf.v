`include "sbr_defs.vh"

module sbr_tr_lf #(
    parameter P = 8
) (
    input clk,
    input rst_n,

    input enable,
    input [`SBR_SHIFT_W-1:0] kp,
    input [`SBR_SHIFT_W-1:0] ki,

    // phase error, 2^-16 turn, of the determinant when half is set
    input err_valid,
    input signed [15:0] err,
    input err_half,

    output signed [15:0] freq,
    output signed [`SBR_FREQ_W-1:0] integ,
    output lock
);

  localparam FW = `SBR_FREQ_W;
  localparam EW = 17;
  localparam GW = EW + 8;
  localparam SUMW = GW + 2;
  localparam signed [EW:0] TURN_HI = 18'sd32768;
  localparam signed [EW:0] TURN_LO = -18'sd32768;
  localparam signed [SUMW-1:0] LIMIT_HI = (27'sd1 <<< 22) - 27'sd1;
  localparam signed [SUMW-1:0] LIMIT_LO = -(27'sd1 <<< 22);
  localparam ESUMW = 19;
  localparam SUM_SHIFT = 4;
  localparam [ESUMW-1:0] SUM_START = 19'd262144;
  localparam [ESUMW-1:0] LOCK_ON = 19'd98304;
  // higher at P = 64, where the overshoot after an early lock can pass 196,608 without a slip
  localparam [ESUMW-1:0] LOCK_OFF = (P <= 32) ? 19'd196608 : 19'd229376;
  localparam GEAR = (P <= 32) ? 1 : 0;
  localparam [1:0] RISE_WAIT = (P <= 32) ? 2'd0 : 2'd3;
  localparam DW = 21;
  localparam signed [DW:0] DRIFT_LIMIT = 22'sd98304;
  localparam [5:0] SLIP_HOLD = 6'd48;
  localparam signed [EW-1:0] X_HI = 17'sd32768;
  localparam signed [EW-1:0] X_LO = -17'sd32768;
  localparam [`SBR_SHIFT_W-1:0] ACQ_KP_STEP = 4'd1;
  localparam [`SBR_SHIFT_W-1:0] ACQ_KI_STEP = 4'd2;

  // unwrap while unlocked, so that pull-in sees no sawtooth
  reg signed [EW-1:0] ext;
  reg ext_valid;
  reg ext_half;
  reg [ESUMW-1:0] err_sum;
  reg [1:0] below_count;
  reg lock_r;

  wire [15:0] wrap_diff = err - ext[15:0];
  wire signed [EW:0] ext_sum = {ext[EW-1], ext} + {{(EW - 15) {wrap_diff[15]}}, wrap_diff};
  wire signed [EW:0] ext_sat = (ext_sum > TURN_HI) ? TURN_HI : (ext_sum < TURN_LO) ? TURN_LO : ext_sum;

  // leaky sum of the error magnitude, sixteen times its mean. the magnitude is
  // taken as a ones' complement, so that -32768 still fits 15 bits.
  wire [14:0] err_mag = err[15] ? ~err[14:0] : err[14:0];
  wire [ESUMW-1:0] err_mag_ext = {{(ESUMW - 15) {1'b0}}, err_mag};
  wire [ESUMW-1:0] err_sum_next = err_sum - (err_sum >> SUM_SHIFT) + err_mag_ext;

  // frequency condition. a leaky mean of X and a lagged copy of it differ by
  // about 256 times the phase drift per loop block. after X leaves its limit
  // the errors show the step of the proportional path only one loop delay
  // later, so the lock bit waits 48 second steps from then.
  reg signed [DW-1:0] x_mean;
  reg signed [DW-1:0] x_lag;
  reg [5:0] since_limit;

  // the sign extension is kept out of the sum, because an unsigned operand
  // there would make the shifts logical
  wire signed [EW-1:0] x_gained = ext_half ? (ext >>> 1) : ext;
  wire signed [DW-1:0] x_add = {{(DW - EW) {x_gained[EW-1]}}, x_gained};
  wire signed [DW-1:0] x_mean_next = x_mean - (x_mean >>> 4) + x_add;
  wire signed [DW-1:0] x_lag_next = x_lag - (x_lag >>> 4) + (x_mean >>> 4);
  wire signed [DW:0] drift = {x_mean[DW-1], x_mean} - {x_lag[DW-1], x_lag};
  wire at_limit = (ext == X_HI) || (ext == X_LO);
  wire steady = (drift < DRIFT_LIMIT) && (drift > -DRIFT_LIMIT) && (since_limit == SLIP_HOLD);

  // with the long loop delay the error swings through zero during pull-in, so
  // the lock bit waits for four small sums in a row there
  wire below = err_sum_next < LOCK_ON;
  wire rise = below && steady && ((RISE_WAIT == 2'd0) || (below_count == RISE_WAIT));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ext <= {EW{1'b0}};
      ext_valid <= 1'b0;
      ext_half <= 1'b0;
      err_sum <= SUM_START;
      below_count <= 2'd0;
      lock_r <= 1'b0;
    end else if (!enable) begin
      ext <= {EW{1'b0}};
      ext_valid <= 1'b0;
      ext_half <= 1'b0;
      err_sum <= SUM_START;
      below_count <= 2'd0;
      lock_r <= 1'b0;
    end else begin
      ext_valid <= err_valid;
      if (err_valid) begin
        ext_half <= err_half;
        ext <= lock_r ? {{(EW - 16) {err[15]}}, err} : ext_sat[EW-1:0];
        err_sum <= err_sum_next;
        below_count <= !below ? 2'd0 : (below_count == 2'd3) ? 2'd3 : below_count + 2'd1;
        if (!lock_r && rise) begin
          lock_r <= 1'b1;
        end else if (lock_r && err_sum_next >= LOCK_OFF) begin
          lock_r <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      x_mean <= {DW{1'b0}};
      x_lag <= {DW{1'b0}};
      since_limit <= SLIP_HOLD;
    end else if (!enable) begin
      x_mean <= {DW{1'b0}};
      x_lag <= {DW{1'b0}};
      since_limit <= SLIP_HOLD;
    end else if (ext_valid) begin
      x_mean <= x_mean_next;
      x_lag <= x_lag_next;
      since_limit <= at_limit ? 6'd0 : (since_limit == SLIP_HOLD) ? SLIP_HOLD : since_limit + 6'd1;
    end
  end

  // gains are registered here because the ports arrive late in the cycle.
  // until lock the loop runs wider, except where the loop delay is too long.
  wire acquire = (GEAR != 0) && !lock_r;
  wire [`SBR_SHIFT_W-1:0] kp_acq = (kp > ACQ_KP_STEP) ? kp - ACQ_KP_STEP : {`SBR_SHIFT_W{1'b0}};
  wire [`SBR_SHIFT_W-1:0] ki_acq = (ki > ACQ_KI_STEP) ? ki - ACQ_KI_STEP : {`SBR_SHIFT_W{1'b0}};
  reg [`SBR_SHIFT_W-1:0] kp_r;
  reg [`SBR_SHIFT_W-1:0] ki_r;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kp_r <= {`SBR_SHIFT_W{1'b0}};
      ki_r <= {`SBR_SHIFT_W{1'b0}};
    end else begin
      kp_r <= acquire ? kp_acq : kp;
      ki_r <= acquire ? ki_acq : ki;
    end
  end

  // proportional and integral paths, at half gain on the determinant, which
  // turns twice per symbol of timing
  wire signed [GW-1:0] gained = ext_half ? {ext[EW-1], ext, 7'd0} : {ext, 8'd0};
  wire signed [GW-1:0] inc = gained >>> ki_r;
  wire signed [GW-1:0] prop = gained >>> kp_r;

  reg signed [FW-1:0] integ_r;
  reg signed [FW-1:0] out_r;

  wire signed [SUMW-1:0] integ_ext = {{(SUMW - FW) {integ_r[FW-1]}}, integ_r};
  wire signed [SUMW-1:0] inc_ext = {{(SUMW - GW) {inc[GW-1]}}, inc};
  wire signed [SUMW-1:0] prop_ext = {{(SUMW - GW) {prop[GW-1]}}, prop};
  wire signed [SUMW-1:0] integ_sum = integ_ext + inc_ext;
  wire signed [SUMW-1:0] out_sum = integ_ext + inc_ext + prop_ext;

  wire signed [SUMW-1:0] integ_sat = (integ_sum > LIMIT_HI) ? LIMIT_HI :
      (integ_sum < LIMIT_LO) ? LIMIT_LO : integ_sum;
  wire signed [SUMW-1:0] out_sat = (out_sum > LIMIT_HI) ? LIMIT_HI :
      (out_sum < LIMIT_LO) ? LIMIT_LO : out_sum;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      integ_r <= {FW{1'b0}};
      out_r   <= {FW{1'b0}};
    end else if (!enable) begin
      integ_r <= {FW{1'b0}};
      out_r   <= {FW{1'b0}};
    end else if (ext_valid) begin
      integ_r <= integ_sat[FW-1:0];
      out_r   <= out_sat[FW-1:0];
    end
  end

  wire unused_sat = &{1'b0, integ_sat[SUMW-1:FW], out_sat[SUMW-1:FW], out_r[7:0], ext_sat[EW]};

  assign freq  = out_r[FW-1:8];
  assign integ = integ_r;
  assign lock  = lock_r;

endmodule
