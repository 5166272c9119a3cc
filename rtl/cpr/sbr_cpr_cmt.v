`include "sbr_defs.vh"

module sbr_cpr_cmt #(
    parameter P = 8
) (
    input clk,
    input rst_n,

    input in_valid,
    input [`SBR_IDXW-1:0] in_index,

    input grid_valid,
    input grid_load,
    input [`SBR_IDXW-1:0] grid_start,
    input [`SBR_FRW-1:0] grid_frame,

    input cmt_valid,
    input cmt_now,
    input [`SBR_FRW-1:0] cmt_frame,
    input cmt_mod,

    // modulation per lane, registered in cycle 1
    output [P:0] lane_mod_s1,
    output ack
);

  localparam W = P + 1;
  localparam IDXW = `SBR_IDXW;
  localparam FRW = `SBR_FRW;
  localparam FRAME_BITS = 12;

  reg active_mod;
  reg pend_valid;
  reg pend_mod;
  reg [FRW-1:0] pend_frame;

  // switch index, one cycle behind its sources
  reg [IDXW-1:0] switch_index;
  reg switch_ready;

  wire [FRW-1:0] frame_diff = pend_frame - grid_frame;
  wire [IDXW-1:0] frame_step = {{(IDXW - FRW - FRAME_BITS) {frame_diff[FRW-1]}}, frame_diff, {FRAME_BITS{1'b0}}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      switch_index <= {IDXW{1'b0}};
      switch_ready <= 1'b0;
    end else begin
      switch_index <= grid_start + frame_step;
      switch_ready <= pend_valid && grid_valid && !grid_load && !cmt_valid && !cmt_now;
    end
  end

  // lanes at or past the switch index
  localparam LOW = 7;
  localparam HIGH = IDXW - LOW;
  wire [LOW:0] distance_low = {1'b0, in_index[LOW-1:0]} - {1'b0, switch_index[LOW-1:0]};
  wire [HIGH-1:0] index_high = in_index[IDXW-1:LOW];
  wire [HIGH-1:0] switch_high = switch_index[IDXW-1:LOW];
  wire [HIGH-1:0] high_less = index_high - switch_high - 1'b1;
  wire [HIGH-1:0] high_same = index_high - switch_high;
  wire [HIGH-1:0] high_more = index_high - switch_high + 1'b1;
  wire armed = in_valid && pend_valid && switch_ready;
  reg [W-1:0] past;
  reg [LOW:0] lane_low;
  reg negative;
  integer m;

  // the high part of distance + m is one of three sums, picked by the borrow of the low part and
  // the carry of the lane, so that no subtraction spans the whole index
  always @(*) begin
    for (m = 0; m < W; m = m + 1) begin
      lane_low = {1'b0, distance_low[LOW-1:0]} + m[LOW:0];
      case ({distance_low[LOW], lane_low[LOW]})
        2'b10: negative = high_less[HIGH-1];
        2'b01: negative = high_more[HIGH-1];
        default: negative = high_same[HIGH-1];
      endcase
      past[m] = armed && !negative;
    end
  end

  wire switching = |past;

  reg [W-1:0] lane_mod_q;
  reg ack_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_mod <= 1'b0;
      pend_valid <= 1'b0;
      pend_mod <= 1'b0;
      pend_frame <= {FRW{1'b0}};
      lane_mod_q <= {W{1'b0}};
      ack_q <= 1'b0;
    end else begin
      for (m = 0; m < W; m = m + 1) begin
        lane_mod_q[m] <= past[m] ? pend_mod : active_mod;
      end
      ack_q <= switching && !cmt_now;
      if (cmt_now) begin
        active_mod <= cmt_mod;
        pend_valid <= 1'b0;
      end else if (cmt_valid) begin
        pend_valid <= 1'b1;
        pend_mod <= cmt_mod;
        pend_frame <= cmt_frame;
        if (switching) begin
          active_mod <= pend_mod;
        end
      end else if (switching) begin
        active_mod <= pend_mod;
        pend_valid <= 1'b0;
      end
    end
  end

  assign lane_mod_s1 = lane_mod_q;
  assign ack = ack_q;

endmodule
