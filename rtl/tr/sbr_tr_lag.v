`include "sbr_defs.vh"

module sbr_tr_lag #(
    parameter P = 8
) (
    input clk,
    input rst_n,

    // dispersion setting, taken while the loop is off
    input [`SBR_CD_W-1:0] ctl_cd_target,
    input seq_tr_en,

    // interpolants, lanes past the block's symbols are zero
    input in_valid,
    input [1:0] in_count,
    input [`SBR_SW*(2*P+2)-1:0] in_xi,
    input [`SBR_SW*(2*P+2)-1:0] in_xq,
    input [`SBR_SW*(2*P+2)-1:0] in_yi,
    input [`SBR_SW*(2*P+2)-1:0] in_yq,

    // lagged power and quadrature products, laid out as in sbr_tr_ted
    output [17*4*(2*P+2)-1:0] rprod,
    output [17*4*(2*P+2)-1:0] qprod,

    // lagged cross products of x and y in both orders, four real and four imaginary terms per lane
    output [17*8*(2*P+2)-1:0] rcross,
    output [17*8*(2*P+2)-1:0] qcross,

    // quarter turns of the lagged tone against the unlagged one, L mod 4
    output [1:0] turn
);

  localparam SW = `SBR_SW;
  localparam CW = `SBR_CD_W;
  localparam NI = 2 * P + 2;
  localparam DW = 8;
  localparam PW = 17;
  localparam LAGW = 4;
  localparam DEPTH = 17;
  localparam EW = DW * (DEPTH + NI + 1);
  localparam SCALEW = CW + 7;
  localparam SCALE_SHIFT = 12;
  localparam [SCALEW-1:0] SCALE_HALF = 23'd2048;
  localparam [SCALEW-SCALE_SHIFT-1:0] LAG_MAX = 11'd15;

  // lag from the dispersion setting, registered once because abs, scale and round do not fit a cycle
  reg [CW:0] cd_abs;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cd_abs <= {(CW + 1) {1'b0}};
    end else begin
      cd_abs <= ctl_cd_target[CW-1] ? {(CW + 1) {1'b0}} - {1'b1, ctl_cd_target} : {1'b0, ctl_cd_target};
    end
  end

  // scale by 62 / 4096 and round
  wire [SCALEW-1:0] cd_scaled = {cd_abs, 6'd0} - {5'd0, cd_abs, 1'b0};
  wire [SCALEW-1:0] cd_rounded = cd_scaled + SCALE_HALF;
  wire [SCALEW-SCALE_SHIFT-1:0] lag_full = cd_rounded[SCALEW-1:SCALE_SHIFT];
  wire [LAGW-1:0] lag_new = (lag_full > LAG_MAX) ? LAG_MAX[LAGW-1:0] : lag_full[LAGW-1:0];
  wire unused_round = &{1'b0, cd_rounded[SCALE_SHIFT-1:0]};
  reg [LAGW-1:0] lag;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lag <= {LAGW{1'b0}};
    end else if (!seq_tr_en) begin
      lag <= lag_new;
    end
  end

  // delay line of the latest samples and lagged mates
  wire plain = (lag == {LAGW{1'b0}});
  wire [4*SW*NI-1:0] comps = {in_yq, in_yi, in_xq, in_xi};
  reg [4*DW*DEPTH-1:0] line;
  reg [PW*4*NI-1:0] rprod_s8;
  reg [PW*4*NI-1:0] qprod_s8;
  wire [(DW+1)*4*NI-1:0] plus_all;
  wire [(DW+1)*4*NI-1:0] minus_all;
  wire [(DW+1)*4*NI-1:0] mate_r_all;
  wire [(DW+1)*4*NI-1:0] mate_q_all;

  genvar c;
  genvar k;
  generate
    for (c = 0; c < 4; c = c + 1) begin : g_comp
      wire [DW*NI-1:0] lanes;

      for (k = 0; k < NI; k = k + 1) begin : g_pick
        wire unused_lsb = &{1'b0, comps[SW*(NI*c+k)+:SW-DW]};

        assign lanes[DW*k+:DW] = comps[SW*(NI*c+k)+SW-DW+:DW];
      end

      wire [EW-1:0] stream = {{DW{1'b0}}, lanes, line[DW*DEPTH*c+:DW*DEPTH]};
      wire [EW-1:0] shifted = stream << (DW * lag);
      wire unused_shift = &{1'b0, shifted[DW*(DEPTH-2)-1:0]};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          line[DW*DEPTH*c+:DW*DEPTH] <= {(DW * DEPTH) {1'b0}};
        end else if (in_valid) begin
          line[DW*DEPTH*c+:DW*DEPTH] <= (in_count == 2'd0) ? stream[DW*(2*P-2)+:DW*DEPTH] :
              (in_count == 2'd1) ? stream[DW*(2*P)+:DW*DEPTH] : stream[DW*(2*P+2)+:DW*DEPTH];
        end
      end

      for (k = 0; k < NI; k = k + 1) begin : g_lane
        wire signed [DW-1:0] v = lanes[DW*k+:DW];
        wire signed [DW-1:0] back2 = shifted[DW*(DEPTH+k-2)+:DW];
        wire signed [DW-1:0] back1 = shifted[DW*(DEPTH+k-1)+:DW];
        wire signed [DW-1:0] here = shifted[DW*(DEPTH+k)+:DW];
        wire signed [DW-1:0] ahead1 = shifted[DW*(DEPTH+k+1)+:DW];
        wire signed [DW:0] v_ext = {v[DW-1], v};

        // mates, two lags half a symbol apart once the lag is set
        wire signed [DW:0] mate_r = plain ? $signed({here[DW-1], here}) : here - back2;
        wire signed [DW:0] mate_q = plain ? $signed({back1[DW-1], back1}) : back1 - ahead1;

        wire negate = (k % 2 == 1) ^ lag[0];
        wire signed [DW:0] v_plus = negate ? -v_ext : v_ext;
        wire signed [DW:0] v_minus = negate ? v_ext : -v_ext;
        wire signed [PW-1:0] rp = v_plus * mate_r;
        wire signed [PW-1:0] qp = v_minus * mate_q;

        assign plus_all[(DW+1)*(NI*c+k)+:DW+1]   = v_plus;
        assign minus_all[(DW+1)*(NI*c+k)+:DW+1]  = v_minus;
        assign mate_r_all[(DW+1)*(NI*c+k)+:DW+1] = mate_r;
        assign mate_q_all[(DW+1)*(NI*c+k)+:DW+1] = mate_q;

        // the quadrature pair reaching back into the block before takes the edge slot
        localparam QSLOT = (k == 0) ? (NI - 1) * 4 + c : (NI - 1) * c + k - 1;

        always @(posedge clk) begin
          rprod_s8[PW*(NI*c+k)+:PW] <= rp;
          qprod_s8[PW*QSLOT+:PW] <= qp;
        end
      end
    end
  endgenerate

  // cross products, x against the y mate and the x mate against y
  reg [PW*8*NI-1:0] rcross_s8;
  reg [PW*8*NI-1:0] qcross_s8;

  generate
    for (k = 0; k < NI; k = k + 1) begin : g_cross
      wire signed [DW:0] plus_xi = plus_all[(DW+1)*k+:DW+1];
      wire signed [DW:0] plus_xq = plus_all[(DW+1)*(NI+k)+:DW+1];
      wire signed [DW:0] plus_yi = plus_all[(DW+1)*(2*NI+k)+:DW+1];
      wire signed [DW:0] plus_yq = plus_all[(DW+1)*(3*NI+k)+:DW+1];
      wire signed [DW:0] minus_xi = minus_all[(DW+1)*k+:DW+1];
      wire signed [DW:0] minus_xq = minus_all[(DW+1)*(NI+k)+:DW+1];
      wire signed [DW:0] minus_yi = minus_all[(DW+1)*(2*NI+k)+:DW+1];
      wire signed [DW:0] minus_yq = minus_all[(DW+1)*(3*NI+k)+:DW+1];
      wire signed [DW:0] mr_xi = mate_r_all[(DW+1)*k+:DW+1];
      wire signed [DW:0] mr_xq = mate_r_all[(DW+1)*(NI+k)+:DW+1];
      wire signed [DW:0] mr_yi = mate_r_all[(DW+1)*(2*NI+k)+:DW+1];
      wire signed [DW:0] mr_yq = mate_r_all[(DW+1)*(3*NI+k)+:DW+1];
      wire signed [DW:0] mq_xi = mate_q_all[(DW+1)*k+:DW+1];
      wire signed [DW:0] mq_xq = mate_q_all[(DW+1)*(NI+k)+:DW+1];
      wire signed [DW:0] mq_yi = mate_q_all[(DW+1)*(2*NI+k)+:DW+1];
      wire signed [DW:0] mq_yq = mate_q_all[(DW+1)*(3*NI+k)+:DW+1];

      // each product is registered alone, because an add after the shift, difference and
      // multiply does not fit the cycle
      always @(posedge clk) begin
        rcross_s8[PW*(4*k)+:PW] <= plus_xi * mr_yi;
        rcross_s8[PW*(4*k+1)+:PW] <= plus_xq * mr_yq;
        rcross_s8[PW*(4*k+2)+:PW] <= mr_xi * plus_yi;
        rcross_s8[PW*(4*k+3)+:PW] <= mr_xq * plus_yq;
        rcross_s8[PW*(4*NI+4*k)+:PW] <= plus_xq * mr_yi;
        rcross_s8[PW*(4*NI+4*k+1)+:PW] <= minus_xi * mr_yq;
        rcross_s8[PW*(4*NI+4*k+2)+:PW] <= mr_xq * plus_yi;
        rcross_s8[PW*(4*NI+4*k+3)+:PW] <= mr_xi * minus_yq;
        qcross_s8[PW*(4*k)+:PW] <= minus_xi * mq_yi;
        qcross_s8[PW*(4*k+1)+:PW] <= minus_xq * mq_yq;
        qcross_s8[PW*(4*k+2)+:PW] <= mq_xi * minus_yi;
        qcross_s8[PW*(4*k+3)+:PW] <= mq_xq * minus_yq;
        qcross_s8[PW*(4*NI+4*k)+:PW] <= minus_xq * mq_yi;
        qcross_s8[PW*(4*NI+4*k+1)+:PW] <= plus_xi * mq_yq;
        qcross_s8[PW*(4*NI+4*k+2)+:PW] <= mq_xq * minus_yi;
        qcross_s8[PW*(4*NI+4*k+3)+:PW] <= mq_xi * plus_yq;
      end
    end
  endgenerate

  assign rprod  = rprod_s8;
  assign qprod  = qprod_s8;
  assign rcross = rcross_s8;
  assign qcross = qcross_s8;
  assign turn   = lag[1:0];

endmodule
