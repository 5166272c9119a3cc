`include "sbr_defs.vh"

// equalizer input samples of the error slots, two register stages
module sbr_eqa_window #(
    parameter P = 8,
    parameter NTAPS = 15
) (
    input clk,
    input rst_n,

    input tr_valid,
    input [`SBR_IDXW-1:0] tr_index,
    input [2*(P+1)*`SBR_SW-1:0] tr_xi,
    input [2*(P+1)*`SBR_SW-1:0] tr_xq,
    input [2*(P+1)*`SBR_SW-1:0] tr_yi,
    input [2*(P+1)*`SBR_SW-1:0] tr_yq,

    output reg valid_s2,
    output reg [`SBR_IDXW-1:0] index_s2,
    output [(P/8+1)*4*NTAPS*`SBR_SW-1:0] slots_s2
);

  localparam W = P + 1;
  localparam SW = `SBR_SW;
  localparam NE = P / 8 + 1;
  localparam NSAMP = 2 * W;
  localparam HIST = NTAPS - 2;
  localparam WINL = HIST + NSAMP;
  localparam SEGW = NTAPS * SW;
  localparam XW = 4 * SEGW;

  // stage 1: window and history
  reg valid_s1;
  reg [`SBR_IDXW-1:0] index_s1;
  reg [2:0] first_lane_s1;
  reg [HIST*SW-1:0] hist_xi;
  reg [HIST*SW-1:0] hist_xq;
  reg [HIST*SW-1:0] hist_yi;
  reg [HIST*SW-1:0] hist_yq;
  reg [WINL*SW-1:0] win_xi_s1;
  reg [WINL*SW-1:0] win_xq_s1;
  reg [WINL*SW-1:0] win_yi_s1;
  reg [WINL*SW-1:0] win_yq_s1;

  wire [WINL*SW-1:0] win_xi = {tr_xi, hist_xi};
  wire [WINL*SW-1:0] win_xq = {tr_xq, hist_xq};
  wire [WINL*SW-1:0] win_yi = {tr_yi, hist_yi};
  wire [WINL*SW-1:0] win_yq = {tr_yq, hist_yq};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      hist_xi  <= {HIST * SW{1'b0}};
      hist_xq  <= {HIST * SW{1'b0}};
      hist_yi  <= {HIST * SW{1'b0}};
      hist_yq  <= {HIST * SW{1'b0}};
    end else begin
      valid_s1 <= tr_valid;
      valid_s2 <= valid_s1;
      if (tr_valid) begin
        hist_xi <= win_xi[NSAMP*SW+:HIST*SW];
        hist_xq <= win_xq[NSAMP*SW+:HIST*SW];
        hist_yi <= win_yi[NSAMP*SW+:HIST*SW];
        hist_yq <= win_yq[NSAMP*SW+:HIST*SW];
      end
    end
  end

  always @(posedge clk) begin
    if (tr_valid) begin
      index_s1 <= tr_index;
      first_lane_s1 <= 3'd0 - tr_index[2:0];
      win_xi_s1 <= win_xi;
      win_xq_s1 <= win_xq;
      win_yi_s1 <= win_yi;
      win_yq_s1 <= win_yq;
    end
    index_s2 <= index_s1;
  end

  // stage 2: slot selection
  genvar j;
  genvar c;
  genvar t;
  generate
    for (j = 0; j < NE; j = j + 1) begin : g_slot
      wire [XW-1:0] candidate[0:7];
      reg  [XW-1:0] slot_q;

      for (c = 0; c < 8; c = c + 1) begin : g_cand
        if (c + 8 * j < W) begin : g_lane
          for (t = 0; t < NTAPS; t = t + 1) begin : g_tap
            assign candidate[c][SW*t+:SW] = win_xi_s1[SW*(2*(c+8*j)+NTAPS-1-t)+:SW];
            assign candidate[c][SEGW+SW*t+:SW] = win_xq_s1[SW*(2*(c+8*j)+NTAPS-1-t)+:SW];
            assign candidate[c][2*SEGW+SW*t+:SW] = win_yi_s1[SW*(2*(c+8*j)+NTAPS-1-t)+:SW];
            assign candidate[c][3*SEGW+SW*t+:SW] = win_yq_s1[SW*(2*(c+8*j)+NTAPS-1-t)+:SW];
          end
        end else begin : g_none
          assign candidate[c] = {XW{1'b0}};
        end
      end

      always @(posedge clk) begin
        slot_q <= candidate[first_lane_s1];
      end

      assign slots_s2[XW*j+:XW] = slot_q;
    end
  endgenerate

endmodule
