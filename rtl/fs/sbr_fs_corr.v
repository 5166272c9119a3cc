`include "sbr_defs.vh"

module sbr_fs_corr #(
    parameter P = 8
) (
    input clk,
    input rst_n,

    // input beats, one polarization
    input in_valid,
    input [11:0] in_index,
    input [(P+1)*`SBR_YW-1:0] in_i,
    input [(P+1)*`SBR_YW-1:0] in_q,

    // per-lane decisions, candidate start of lane m is out_index + m - 63
    output reg out_valid,
    output reg [11:0] out_index,
    output [P:0] out_hit,
    output [P:0] out_seq,
    output [P:0] out_conj,
    output [2*(P+1)-1:0] out_quad
);

  localparam HIST = 63;
  localparam QMAX = 7;
  localparam W = P + 1;
  localparam YW = `SBR_YW;
  localparam QW = 4;
  localparam WIN = W + HIST;
  localparam NFILL = (HIST + W - 1) / W;
  localparam FILLW = 3;
  localparam LATENCY = 6;
  localparam signed [YW:0] Q_ROUND = 32;
  localparam signed [YW:0] Q_HIGH = QMAX;
  localparam signed [YW:0] Q_LOW = -QMAX;

  function [QW-1:0] quantize;
    input [YW-1:0] r;
    reg signed [YW:0] t;
    begin
      t = ($signed({r[YW-1], r}) + Q_ROUND) >>> 6;
      if (t > Q_HIGH) t = Q_HIGH;
      else if (t < Q_LOW) t = Q_LOW;
      quantize = t[QW-1:0];
    end
  endfunction

  // fill count
  reg [FILLW-1:0] fill_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) fill_count <= {FILLW{1'b0}};
    else if (in_valid && fill_count != NFILL[FILLW-1:0]) fill_count <= fill_count + 1'b1;
  end

  // quantize
  reg [W*QW-1:0] qi_s1;
  reg [W*QW-1:0] qq_s1;
  genvar m;

  generate
    for (m = 0; m < W; m = m + 1) begin : g_quant
      always @(posedge clk) begin
        qi_s1[QW*m+:QW] <= quantize(in_i[YW*m+:YW]);
        qq_s1[QW*m+:QW] <= quantize(in_q[YW*m+:YW]);
      end
    end
  endgenerate

  // beat tags along the lane pipeline
  reg [LATENCY-1:0] valid_pipe;
  reg [LATENCY-1:0] full_pipe;
  reg [12*(LATENCY-1)-1:0] index_pipe;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe <= {LATENCY{1'b0}};
      out_valid  <= 1'b0;
    end else begin
      valid_pipe <= {valid_pipe[LATENCY-2:0], in_valid};
      out_valid  <= valid_pipe[LATENCY-2];
    end
  end

  always @(posedge clk) begin
    full_pipe  <= {full_pipe[LATENCY-2:0], fill_count == NFILL[FILLW-1:0]};
    index_pipe <= {index_pipe[12*(LATENCY-2)-1:0], in_index};
    out_index  <= index_pipe[12*(LATENCY-2)+:12];
  end

  // history of the newest 63 symbols, element 0 the oldest
  reg  [HIST*QW-1:0] hist_i;
  reg  [HIST*QW-1:0] hist_q;
  wire [ WIN*QW-1:0] win_i = {qi_s1, hist_i};
  wire [ WIN*QW-1:0] win_q = {qq_s1, hist_q};

  always @(posedge clk) begin
    if (valid_pipe[0]) begin
      hist_i <= win_i[W*QW+:HIST*QW];
      hist_q <= win_q[W*QW+:HIST*QW];
    end
  end

  // one correlator per lane
  wire [W-1:0] lane_hit;

  generate
    for (m = 0; m < W; m = m + 1) begin : g_lane
      sbr_fs_lane u_lane (
          .clk  (clk),
          .win_i(win_i[QW*m+:64*QW]),
          .win_q(win_q[QW*m+:64*QW]),
          .hit  (lane_hit[m]),
          .seq  (out_seq[m]),
          .conj (out_conj[m]),
          .quad (out_quad[2*m+:2])
      );
    end
  endgenerate

  assign out_hit = lane_hit & {W{full_pipe[LATENCY-1]}};

endmodule
