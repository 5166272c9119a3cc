`include "sbr_defs.vh"

module sbr_tr_ted #(
    parameter P = 8,
    parameter VARIANT = 0
) (
    input clk,
    input rst_n,

    // campus lag setting
    input [`SBR_CD_W-1:0] ctl_cd_target,
    input seq_tr_en,

    // interpolants, lanes past the block's symbols are zero
    input in_valid,
    input [1:0] in_count,
    input [`SBR_SW*(2*P+2)-1:0] in_xi,
    input [`SBR_SW*(2*P+2)-1:0] in_xq,
    input [`SBR_SW*(2*P+2)-1:0] in_yi,
    input [`SBR_SW*(2*P+2)-1:0] in_yq,

    // normalized loop tone, one per loop block, from the determinant in half mode
    output loop_valid,
    output signed [13:0] loop_re,
    output signed [13:0] loop_im,
    output loop_half,

    // scaled sub-block tone, one per 8 loop blocks
    output sub_valid,
    output signed [15:0] sub_re,
    output signed [15:0] sub_im
);

  localparam SW = `SBR_SW;
  localparam NI = 2 * P + 2;
  localparam DW = 8;
  localparam PW = 17;
  localparam NR = 4 * NI;
  localparam NQ = 4 * NI;
  localparam L1W = PW + 3;
  localparam L2W = PW + 6;
  localparam NR1 = (NR + 7) / 8;
  localparam NQ1 = (NQ + 7) / 8;
  localparam NR2 = (NR1 + 7) / 8;
  localparam NQ2 = (NQ1 + 7) / 8;
  localparam DEEP = (P > 32) ? 1 : 0;
  localparam G3 = 3;
  localparam L3W = L2W + 2;
  localparam NR3 = (NR2 + G3 - 1) / G3;
  localparam NQ3 = (NQ2 + G3 - 1) / G3;
  localparam LW = DEEP ? L3W : L2W;
  localparam NRL = DEEP ? NR3 : NR2;
  localparam NQL = DEEP ? NQ3 : NQ2;
  localparam AW = 28;
  localparam SUBW = 32;
  localparam NW = 14;
  localparam MW = 16;
  localparam BLOCK_CYCLES = (P >= 64) ? 1 : 64 / P;
  localparam CNTW = 4;
  localparam [CNTW-1:0] BLOCK_LAST = BLOCK_CYCLES[CNTW-1:0] - 1'b1;
  localparam signed [SUBW-1:0] MAG_MAX = 32'sd32767;
  localparam signed [SUBW-1:0] MAG_MIN = -32'sd32767;
  localparam CAMPUS = (VARIANT != 0);

  // power and lag-one products, odd lanes negated
  wire [4*SW*NI-1:0] comps = {in_yq, in_yi, in_xq, in_xi};
  reg [PW*NR-1:0] rprod_s8;
  reg [PW*NQ-1:0] qprod_s8;
  wire [4*DW-1:0] last;

  genvar c;
  genvar j;
  generate
    // last interpolant of the previous block, shared with the determinant. campus keeps no
    // copy here, because its delay line in sbr_tr_lag holds the same sample as its newest
    // entry and its determinant does not read in_last.
    for (c = 0; c < 4; c = c + 1) begin : g_last
      if (CAMPUS) begin : g_none
        assign last[DW*c+:DW] = {DW{1'b0}};
      end else begin : g_held
        wire [DW-1:0] last_low = comps[SW*(NI*c+2*P-3)+SW-DW+:DW];
        wire [DW-1:0] last_nom = comps[SW*(NI*c+2*P-1)+SW-DW+:DW];
        wire [DW-1:0] last_high = comps[SW*(NI*c+2*P+1)+SW-DW+:DW];
        reg  [DW-1:0] held;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            held <= {DW{1'b0}};
          end else if (in_valid) begin
            held <= (in_count == 2'd0) ? last_low : (in_count == 2'd1) ? last_nom : last_high;
          end
        end

        assign last[DW*c+:DW] = held;
      end
    end

    // campus forms its products in sbr_tr_lag
    for (c = 0; c < (CAMPUS ? 0 : 4); c = c + 1) begin : g_comp
      // the last interpolant pairs with lane 0
      wire signed [  DW:0] last_neg = -$signed({last[DW*c+DW-1], last[DW*c+:DW]});
      wire signed [DW-1:0] first = comps[SW*(NI*c)+SW-DW+:DW];
      wire signed [  DW:0] first_ext = {first[DW-1], first};
      wire signed [PW-1:0] edge_prod = last_neg * first_ext;

      always @(posedge clk) begin
        qprod_s8[PW*((NI-1)*4+c)+:PW] <= edge_prod;
      end

      for (j = 0; j < NI; j = j + 1) begin : g_lane
        wire signed [DW-1:0] v = comps[SW*(NI*c+j)+SW-DW+:DW];
        wire unused_lsb = &{1'b0, comps[SW*(NI*c+j)+:SW-DW]};
        wire signed [DW:0] v_ext = {v[DW-1], v};
        wire signed [DW:0] v_signed = (j % 2 == 1) ? -v_ext : v_ext;
        wire signed [PW-1:0] rp = v_signed * v_ext;

        always @(posedge clk) begin
          rprod_s8[PW*(NI*c+j)+:PW] <= rp;
        end

        if (j < NI - 1) begin : g_lag
          wire signed [DW-1:0] w = comps[SW*(NI*c+j+1)+SW-DW+:DW];
          wire signed [  DW:0] w_ext = {w[DW-1], w};
          wire signed [PW-1:0] qp = v_signed * w_ext;

          always @(posedge clk) begin
            qprod_s8[PW*((NI-1)*c+j)+:PW] <= qp;
          end
        end
      end
    end
  endgenerate

  // campus pairs samples a dispersion-matched lag apart
  wire [  PW*NR-1:0] rterm_s8;
  wire [  PW*NQ-1:0] qterm_s8;
  wire [PW*8*NI-1:0] rcross_s8;
  wire [PW*8*NI-1:0] qcross_s8;
  wire [       1:0] turn;

  generate
    if (CAMPUS) begin : g_campus
      sbr_tr_lag #(
          .P(P)
      ) u_lag (
          .clk          (clk),
          .rst_n        (rst_n),
          .ctl_cd_target(ctl_cd_target),
          .seq_tr_en    (seq_tr_en),
          .in_valid     (in_valid),
          .in_count     (in_count),
          .in_xi        (in_xi),
          .in_xq        (in_xq),
          .in_yi        (in_yi),
          .in_yq        (in_yq),
          .rprod        (rterm_s8),
          .qprod        (qterm_s8),
          .rcross       (rcross_s8),
          .qcross       (qcross_s8),
          .turn         (turn)
      );
    end else begin : g_metro
      wire unused_lag = &{1'b0, ctl_cd_target, seq_tr_en};

      assign rterm_s8 = rprod_s8;
      assign qterm_s8 = qprod_s8;
      assign turn = 2'b00;

      // cross products only for the lagged determinant
      for (j = 0; j < NI; j = j + 1) begin : g_no_cross
        assign rcross_s8[PW*8*j+:PW*8] = {(PW * 8) {1'b0}};
        assign qcross_s8[PW*8*j+:PW*8] = {(PW * 8) {1'b0}};
      end
    end
  endgenerate

  // adder tree
  wire [L1W*NR1-1:0] rsum_s9;
  wire [L1W*NQ1-1:0] qsum_s9;
  wire [L2W*NR2-1:0] rsum_s10;
  wire [L2W*NQ2-1:0] qsum_s10;

  sbr_tr_sum #(
      .N (NR),
      .IW(PW),
      .OW(L1W)
  ) u_rsum1 (
      .clk  (clk),
      .terms(rterm_s8),
      .sums (rsum_s9)
  );

  sbr_tr_sum #(
      .N (NQ),
      .IW(PW),
      .OW(L1W)
  ) u_qsum1 (
      .clk  (clk),
      .terms(qterm_s8),
      .sums (qsum_s9)
  );

  sbr_tr_sum #(
      .N (NR1),
      .IW(L1W),
      .OW(L2W)
  ) u_rsum2 (
      .clk  (clk),
      .terms(rsum_s9),
      .sums (rsum_s10)
  );

  sbr_tr_sum #(
      .N (NQ1),
      .IW(L1W),
      .OW(L2W)
  ) u_qsum2 (
      .clk  (clk),
      .terms(qsum_s9),
      .sums (qsum_s10)
  );

  // a third level at large P keeps the final add within the clock period
  wire [LW*NRL-1:0] rsum_last;
  wire [LW*NQL-1:0] qsum_last;
  reg  [  2+DEEP:0] valid_pipe;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe <= {(3 + DEEP) {1'b0}};
    end else begin
      valid_pipe <= {valid_pipe[1+DEEP:0], in_valid};
    end
  end

  wire valid_last = valid_pipe[2+DEEP];

  // lag turn of each block, in step with its sums
  wire [1:0] turn_last;

  generate
    if (CAMPUS) begin : g_turn
      reg [2*(3+DEEP)-1:0] turn_pipe;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          turn_pipe <= {(2 * (3 + DEEP)) {1'b0}};
        end else begin
          turn_pipe <= {turn_pipe[2*(2+DEEP)-1:0], turn};
        end
      end

      assign turn_last = turn_pipe[2*(2+DEEP)+:2];
    end else begin : g_no_turn
      wire unused_turn = &{1'b0, turn};

      assign turn_last = 2'b00;
    end
  endgenerate

  generate
    if (DEEP != 0) begin : g_level3
      sbr_tr_sum #(
          .N (NR2),
          .IW(L2W),
          .OW(L3W),
          .G (G3)
      ) u_rsum3 (
          .clk  (clk),
          .terms(rsum_s10),
          .sums (rsum_last)
      );

      sbr_tr_sum #(
          .N (NQ2),
          .IW(L2W),
          .OW(L3W),
          .G (G3)
      ) u_qsum3 (
          .clk  (clk),
          .terms(qsum_s10),
          .sums (qsum_last)
      );
    end else begin : g_level2
      assign rsum_last = rsum_s10;
      assign qsum_last = qsum_s10;
    end
  endgenerate

  // final sum, turned by the lag, and loop block accumulation
  reg signed [AW-1:0] rtot;
  reg signed [AW-1:0] qtot;
  integer k;

  always @(*) begin
    rtot = {AW{1'b0}};
    qtot = {AW{1'b0}};
    for (k = 0; k < NRL; k = k + 1) begin
      rtot = rtot + {{(AW - LW) {rsum_last[LW*k+LW-1]}}, rsum_last[LW*k+:LW]};
    end
    for (k = 0; k < NQL; k = k + 1) begin
      qtot = qtot + {{(AW - LW) {qsum_last[LW*k+LW-1]}}, qsum_last[LW*k+:LW]};
    end
  end

  reg [CNTW-1:0] block_count;
  reg block_done;
  reg block_odd;
  reg signed [AW-1:0] racc;
  reg signed [AW-1:0] qacc;

  // (R, Q) becomes (R, Q), (-Q, R), (-R, -Q) or (Q, -R). the accumulator add takes the sign,
  // so the turn adds no carry chain behind the final sum.
  wire turn_swap = turn_last[0];
  wire turn_rneg = turn_last[0] ^ turn_last[1];
  wire turn_qneg = turn_last[1];
  wire signed [AW-1:0] rpick = turn_swap ? qtot : rtot;
  wire signed [AW-1:0] qpick = turn_swap ? rtot : qtot;
  wire signed [AW-1:0] rbase = (block_count == {CNTW{1'b0}}) ? {AW{1'b0}} : racc;
  wire signed [AW-1:0] qbase = (block_count == {CNTW{1'b0}}) ? {AW{1'b0}} : qacc;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_count <= {CNTW{1'b0}};
      block_done <= 1'b0;
      block_odd <= 1'b0;
      racc <= {AW{1'b0}};
      qacc <= {AW{1'b0}};
    end else begin
      block_done <= valid_last && (block_count == BLOCK_LAST);
      block_odd <= turn_last[0];
      if (valid_last) begin
        block_count <= (block_count == BLOCK_LAST) ? {CNTW{1'b0}} : block_count + 1'b1;
        racc <= turn_rneg ? rbase - rpick : rbase + rpick;
        qacc <= turn_qneg ? qbase - qpick : qbase + qpick;
      end
    end
  end

  // normalize into 14 bits for the angle
  wire [NW:0] fits;
  genvar s;
  generate
    for (s = 0; s <= NW; s = s + 1) begin : g_fit
      assign fits[s] = (racc[AW-1:NW-1+s] == {(AW - NW + 1 - s) {racc[AW-1]}})
          && (qacc[AW-1:NW-1+s] == {(AW - NW + 1 - s) {qacc[AW-1]}});
    end
  endgenerate

  reg [3:0] norm_shift;

  always @(*) begin
    norm_shift = NW[3:0];
    for (k = NW; k >= 0; k = k - 1) begin
      if (fits[k]) begin
        norm_shift = k[3:0];
      end
    end
  end

  wire signed [AW-1:0] rnorm = racc >>> norm_shift;
  wire signed [AW-1:0] qnorm = qacc >>> norm_shift;

  // tone sub-blocks
  reg [2:0] sub_count;
  reg sub_done;
  reg signed [SUBW-1:0] rsub;
  reg signed [SUBW-1:0] qsub;

  wire signed [SUBW-1:0] racc_ext = {{(SUBW - AW) {racc[AW-1]}}, racc};
  wire signed [SUBW-1:0] qacc_ext = {{(SUBW - AW) {qacc[AW-1]}}, qacc};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sub_count <= 3'd0;
      sub_done <= 1'b0;
      rsub <= {SUBW{1'b0}};
      qsub <= {SUBW{1'b0}};
    end else begin
      sub_done <= block_done && (sub_count == 3'd7);
      if (block_done) begin
        sub_count <= sub_count + 1'b1;
        if (sub_count == 3'd0) begin
          rsub <= racc_ext;
          qsub <= qacc_ext;
        end else begin
          rsub <= rsub + racc_ext;
          qsub <= qsub + qacc_ext;
        end
      end
    end
  end

  wire signed [SUBW-1:0] rsub_scaled = rsub >>> 4;
  wire signed [SUBW-1:0] qsub_scaled = qsub >>> 4;
  wire signed [SUBW-1:0] rsub_sat = (rsub_scaled > MAG_MAX) ? MAG_MAX :
      (rsub_scaled < MAG_MIN) ? MAG_MIN : rsub_scaled;
  wire signed [SUBW-1:0] qsub_sat = (qsub_scaled > MAG_MAX) ? MAG_MAX :
      (qsub_scaled < MAG_MIN) ? MAG_MIN : qsub_scaled;

  // determinant of the polarization tone matrix
  wire det_valid;
  wire signed [NW-1:0] det_re;
  wire signed [NW-1:0] det_im;
  wire det_mode;

  sbr_tr_det #(
      .P      (P),
      .VARIANT(VARIANT)
  ) u_det (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_xi     (in_xi),
      .in_xq     (in_xq),
      .in_yi     (in_yi),
      .in_yq     (in_yq),
      .in_last   (last),
      .in_rprod  (rterm_s8),
      .in_qprod  (qterm_s8),
      .in_rcross (rcross_s8),
      .in_qcross (qcross_s8),
      .sum_valid (valid_last),
      .sum_first (block_count == {CNTW{1'b0}}),
      .block_done(block_done),
      .block_odd (block_odd),
      .out_valid (det_valid),
      .out_re    (det_re),
      .out_im    (det_im),
      .mode      (det_mode)
  );

  wire unused_high = &{1'b0, rnorm[AW-1:NW], qnorm[AW-1:NW], rsub_sat[SUBW-1:MW], qsub_sat[SUBW-1:MW]};

  assign loop_valid = det_mode ? det_valid : block_done;
  assign loop_re = det_mode ? det_re : rnorm[NW-1:0];
  assign loop_im = det_mode ? det_im : qnorm[NW-1:0];
  assign loop_half = det_mode;
  assign sub_valid = sub_done;
  assign sub_re = rsub_sat[MW-1:0];
  assign sub_im = qsub_sat[MW-1:0];

endmodule
