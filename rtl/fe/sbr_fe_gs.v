`include "sbr_defs.vh"

module sbr_fe_gs #(
    parameter P  = 8,
    parameter XW = 13
) (
    input clk,
    input rst_n,

    // dc-free samples of one polarization
    input [2*P*XW-1:0] i_s5,
    input [2*P*XW-1:0] q_s5,
    input valid_s12,
    input valid_s14,

    // configuration
    input gs_en,
    input [`SBR_SHIFT_W-1:0] gs_shift,

    // output samples
    output [2*P*`SBR_SW-1:0] i_s11,
    output [2*P*`SBR_SW-1:0] q_s11
);

  localparam N = 2 * P;
  localparam LOGN = $clog2(N);
  localparam SW = `SBR_SW;
  localparam KW = 16;
  localparam PRODW = KW + XW;
  localparam RW = XW + 2;
  localparam TW = XW + 1;
  localparam EW = TW + LOGN;
  // correlation terms are sign products, summed as -1, 0 and +1 and scaled by CORR_SHIFT after
  // the sum
  localparam CTW = 2;
  localparam CEW = CTW + LOGN;
  localparam CORR_SHIFT = 9;
  localparam AW = 32;
  // the step scale does not follow the block length, so the loop gain per sample is the same
  // at every P. A gain per cycle would let the noise of a 16-sample block move the Q gain by
  // over 1 % rms at P = 8.
  localparam K = 8;
  localparam signed [PRODW-1:0] ROUND_PROD = 2 ** 13;
  localparam signed [RW-1:0] SAT_MAX = 2 ** (XW - 1) - 1;
  localparam signed [RW-1:0] SAT_MIN = -(2 ** (XW - 1));
  localparam signed [XW:0] ROUND_OUT = 2;
  localparam signed [XW-2:0] OUT_MAX = 2 ** (SW - 1) - 1;
  localparam signed [XW-2:0] OUT_MIN = -(2 ** (SW - 1));
  localparam signed [AW:0] ACC_MAX = 2 ** (AW - 1) - 1;
  localparam signed [AW:0] ACC_MIN = -(2 ** (AW - 1));
  localparam signed [AW-1:0] GAIN_ONE = 2 ** 30;
  localparam signed [AW-1:0] ZERO = 0;
  localparam [CTW-1:0] CORR_ZERO = 2'b00;
  localparam [CTW-1:0] CORR_PLUS = 2'b01;
  localparam [CTW-1:0] CORR_MINUS = 2'b11;

  integer j;

  // coefficients, registered before fan-out
  reg signed [AW-1:0] corr_acc;
  reg signed [AW-1:0] gain_acc;
  reg signed [KW-1:0] corr_coef;
  reg signed [KW-1:0] gain_coef;

  // stage 6: correlation product
  reg [N*PRODW-1:0] corr_prod_s6;
  reg [N*XW-1:0] i_s6;
  reg [N*XW-1:0] q_s6;
  reg [N*PRODW-1:0] corr_prod_next;

  always @(*) begin
    for (j = 0; j < N; j = j + 1) begin
      corr_prod_next[j*PRODW+:PRODW] = corr_coef * $signed(i_s5[j*XW+:XW]);
    end
  end

  always @(posedge clk) begin
    corr_prod_s6 <= corr_prod_next;
    i_s6 <= i_s5;
    q_s6 <= q_s5;
  end

  // stage 7: round the I component
  reg [N*RW-1:0] corr_round_s7;
  reg [N*XW-1:0] i_s7;
  reg [N*XW-1:0] q_s7;
  reg [N*RW-1:0] corr_round_next;
  reg [N*PRODW-1:0] corr_sum;

  always @(*) begin
    for (j = 0; j < N; j = j + 1) begin
      corr_sum[j*PRODW+:PRODW]  = $unsigned($signed(corr_prod_s6[j*PRODW+:PRODW]) + ROUND_PROD);
      corr_round_next[j*RW+:RW] = corr_sum[j*PRODW+PRODW-1-:RW];
    end
  end

  always @(posedge clk) begin
    corr_round_s7 <= corr_round_next;
    i_s7 <= i_s6;
    q_s7 <= q_s6;
  end

  // stage 8: remove it from Q
  reg [N*XW-1:0] q1_s8;
  reg [N*XW-1:0] i_s8;
  reg [N*XW-1:0] q1_next;
  reg signed [RW-1:0] q1_diff;

  always @(*) begin
    for (j = 0; j < N; j = j + 1) begin
      q1_diff = $signed({{(RW - XW) {q_s7[j*XW+XW-1]}}, q_s7[j*XW+:XW]}) -
          $signed(corr_round_s7[j*RW+:RW]);
      if (q1_diff > SAT_MAX) begin
        q1_next[j*XW+:XW] = SAT_MAX[XW-1:0];
      end else if (q1_diff < SAT_MIN) begin
        q1_next[j*XW+:XW] = SAT_MIN[XW-1:0];
      end else begin
        q1_next[j*XW+:XW] = q1_diff[XW-1:0];
      end
    end
  end

  always @(posedge clk) begin
    q1_s8 <= q1_next;
    i_s8  <= i_s7;
  end

  // stage 9: gain product and correlation terms
  reg [N*PRODW-1:0] gain_prod_s9;
  reg [N*CTW-1:0] corr_term_s9;
  reg [N*XW-1:0] i_s9;
  reg [N*PRODW-1:0] gain_prod_next;
  reg [N*CTW-1:0] corr_term_next;

  // Take the product of the two signs, because the mean of I times the sign of q1 depends on the
  // carrier phase of 16QAM and leaves an orthogonal input skewed.
  always @(*) begin
    for (j = 0; j < N; j = j + 1) begin
      gain_prod_next[j*PRODW+:PRODW] = gain_coef * $signed(q1_s8[j*XW+:XW]);
      if (q1_s8[j*XW+:XW] == {XW{1'b0}} || i_s8[j*XW+:XW] == {XW{1'b0}}) begin
        corr_term_next[j*CTW+:CTW] = CORR_ZERO;
      end else if (q1_s8[j*XW+XW-1] == i_s8[j*XW+XW-1]) begin
        corr_term_next[j*CTW+:CTW] = CORR_PLUS;
      end else begin
        corr_term_next[j*CTW+:CTW] = CORR_MINUS;
      end
    end
  end

  always @(posedge clk) begin
    gain_prod_s9 <= gain_prod_next;
    corr_term_s9 <= corr_term_next;
    i_s9 <= i_s8;
  end

  // stage 10: balanced Q
  reg [N*XW-1:0] qo_s10;
  reg [N*XW-1:0] i_s10;
  reg [N*XW-1:0] qo_next;
  reg [N*PRODW-1:0] gain_sum;
  reg signed [RW-1:0] gain_round;

  always @(*) begin
    for (j = 0; j < N; j = j + 1) begin
      gain_sum[j*PRODW+:PRODW] = $unsigned($signed(gain_prod_s9[j*PRODW+:PRODW]) + ROUND_PROD);
      gain_round = $signed(gain_sum[j*PRODW+PRODW-1-:RW]);
      if (gain_round > SAT_MAX) begin
        qo_next[j*XW+:XW] = SAT_MAX[XW-1:0];
      end else if (gain_round < SAT_MIN) begin
        qo_next[j*XW+:XW] = SAT_MIN[XW-1:0];
      end else begin
        qo_next[j*XW+:XW] = gain_round[XW-1:0];
      end
    end
  end

  always @(posedge clk) begin
    qo_s10 <= qo_next;
    i_s10  <= i_s9;
  end

  // stage 11: output scale and gain terms
  reg [N*SW-1:0] i_out_s11;
  reg [N*SW-1:0] q_out_s11;
  reg [N*TW-1:0] gain_term_s11;
  reg [N*SW-1:0] i_out_next;
  reg [N*SW-1:0] q_out_next;
  reg [N*TW-1:0] gain_term_next;
  reg [TW-1:0] i_mag;
  reg [TW-1:0] qo_mag;
  reg [2*N*TW-1:0] out_round;
  reg signed [TW-3:0] out_value;


  function [SW-1:0] sat_out;
    input signed [TW-3:0] value;
    begin
      if (value > OUT_MAX) begin
        sat_out = OUT_MAX[SW-1:0];
      end else if (value < OUT_MIN) begin
        sat_out = OUT_MIN[SW-1:0];
      end else begin
        sat_out = value[SW-1:0];
      end
    end
  endfunction

  always @(*) begin
    for (j = 0; j < N; j = j + 1) begin
      out_round[j*TW+:TW] = $unsigned($signed({i_s10[j*XW+XW-1], i_s10[j*XW+:XW]}) + ROUND_OUT);
      out_round[(N+j)*TW+:TW] =
          $unsigned($signed({qo_s10[j*XW+XW-1], qo_s10[j*XW+:XW]}) + ROUND_OUT);
      out_value = $signed(out_round[j*TW+2+:TW-2]);
      i_out_next[j*SW+:SW] = sat_out(out_value);
      out_value = $signed(out_round[(N+j)*TW+2+:TW-2]);
      q_out_next[j*SW+:SW] = sat_out(out_value);
      i_mag = i_s10[j*XW+XW-1] ? -{1'b1, i_s10[j*XW+:XW]} : {1'b0, i_s10[j*XW+:XW]};
      qo_mag = qo_s10[j*XW+XW-1] ? -{1'b1, qo_s10[j*XW+:XW]} : {1'b0, qo_s10[j*XW+:XW]};
      gain_term_next[j*TW+:TW] = i_mag - qo_mag;
    end
  end

  always @(posedge clk) begin
    i_out_s11 <= i_out_next;
    q_out_s11 <= q_out_next;
    gain_term_s11 <= gain_term_next;
  end

  // rounding remainders
  wire unused_round_bits = ^{1'b0, corr_sum, gain_sum, out_round};

  assign i_s11 = i_out_s11;
  assign q_s11 = q_out_s11;

  // error sums
  wire signed [CEW-1:0] corr_err_s12;
  wire signed [EW-1:0] gain_err_s14;

  sbr_fe_sum #(
      .N (N),
      .IW(CTW),
      .OW(CEW)
  ) u_corr_sum (
      .clk  (clk),
      .terms(corr_term_s9),
      .sum  (corr_err_s12)
  );

  sbr_fe_sum #(
      .N (N),
      .IW(TW),
      .OW(EW)
  ) u_gain_sum (
      .clk  (clk),
      .terms(gain_term_s11),
      .sum  (gain_err_s14)
  );

  // step scaling
  wire signed [AW-1:0] corr_err_wide = $signed(
      {{(AW - CEW - K - CORR_SHIFT) {corr_err_s12[CEW-1]}}, corr_err_s12, {(K + CORR_SHIFT) {1'b0}}}
  );
  wire signed [AW-1:0] gain_err_wide = $signed(
      {{(AW - EW - K) {gain_err_s14[EW-1]}}, gain_err_s14, {K{1'b0}}}
  );
  wire signed [AW-1:0] corr_step = corr_err_wide >>> gs_shift;
  wire signed [AW-1:0] gain_step = gain_err_wide >>> gs_shift;
  reg signed [AW-1:0] corr_step_s13;
  reg signed [AW-1:0] gain_step_s15;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corr_step_s13 <= {AW{1'b0}};
      gain_step_s15 <= {AW{1'b0}};
    end else begin
      corr_step_s13 <= valid_s12 ? corr_step : ZERO;
      gain_step_s15 <= valid_s14 ? gain_step : ZERO;
    end
  end

  // accumulators
  wire signed [AW:0] corr_next = $signed(
      {corr_acc[AW-1], corr_acc}
  ) + $signed(
      {corr_step_s13[AW-1], corr_step_s13}
  );
  wire signed [AW:0] gain_next = $signed(
      {gain_acc[AW-1], gain_acc}
  ) + $signed(
      {gain_step_s15[AW-1], gain_step_s15}
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corr_acc  <= {AW{1'b0}};
      gain_acc  <= GAIN_ONE;
      corr_coef <= {KW{1'b0}};
      gain_coef <= $signed(GAIN_ONE[AW-1-:KW]);
    end else begin
      if (!gs_en) begin
        corr_acc <= ZERO;
        gain_acc <= GAIN_ONE;
      end else begin
        if (corr_next > ACC_MAX) begin
          corr_acc <= $signed(ACC_MAX[AW-1:0]);
        end else if (corr_next < ACC_MIN) begin
          corr_acc <= $signed(ACC_MIN[AW-1:0]);
        end else begin
          corr_acc <= $signed(corr_next[AW-1:0]);
        end
        if (gain_next > ACC_MAX) begin
          gain_acc <= $signed(ACC_MAX[AW-1:0]);
        end else if (gain_next[AW]) begin
          gain_acc <= ZERO;
        end else begin
          gain_acc <= $signed(gain_next[AW-1:0]);
        end
      end
      corr_coef <= $signed(corr_acc[AW-1-:KW]);
      gain_coef <= $signed(gain_acc[AW-1-:KW]);
    end
  end

endmodule
