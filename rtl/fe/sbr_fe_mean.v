`include "sbr_defs.vh"

module sbr_fe_mean #(
    parameter P  = 8,
    parameter XW = 13
) (
    input clk,
    input rst_n,

    // deskewed samples and the raw capture
    input [2*P*XW-1:0] x_s4,
    input [2*P*`SBR_ADC_W-1:0] adc_s1,
    input valid_s4,
    input valid_s7,

    // configuration
    input [`SBR_SHIFT_W-1:0] dc_shift,
    input dc_settled,
    input ovr_clear,

    // results
    output [2*P*XW-1:0] y_s5,
    output [`SBR_CNTW-1:0] ovr_count
);

  localparam N = 2 * P;
  localparam LOGN = $clog2(N);
  localparam AW = `SBR_ADC_W;
  localparam SUMW = XW + LOGN;
  localparam MW = 32;
  localparam EW = 32;
  localparam MRW = 16;
  localparam CNTW = `SBR_CNTW;
  localparam DC_GEAR = 7 - LOGN;
  localparam [AW-1:0] CODE_MIN = 8'h80;
  localparam [AW-1:0] CODE_MAX = 8'h7f;

  integer j;

  // block sum for the mean
  wire signed [SUMW-1:0] sum_s7;

  sbr_fe_sum #(
      .N (N),
      .IW(XW),
      .OW(SUMW)
  ) u_dc_sum (
      .clk  (clk),
      .terms(x_s4),
      .sum  (sum_s7)
  );

  // dc loop, two cycles from mean to mean
  localparam signed [MW-1:0] ROUND_MEAN = 2 ** 15;
  wire signed [MW-1:0] block_mean = $signed(
      {{(MW - XW - 16) {sum_s7[SUMW-1]}}, sum_s7, {(16 - LOGN) {1'b0}}}
  );
  reg signed [EW-1:0] dc_err;
  reg signed [MW-1:0] dc_mean;
  reg signed [MRW-1:0] dc_mean_round;
  wire signed [MW-1:0] dc_step_fast = dc_err >>> dc_shift;
  wire signed [MW-1:0] dc_step = dc_settled ? dc_step_fast >>> DC_GEAR : dc_step_fast;
  wire signed [MW-1:0] dc_mean_inc = dc_mean + ROUND_MEAN;
  wire unused_mean_fraction = &{1'b0, dc_mean_inc[15:0]};
  wire dc_off = dc_shift == {`SBR_SHIFT_W{1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_err <= {EW{1'b0}};
      dc_mean <= {MW{1'b0}};
      dc_mean_round <= {MRW{1'b0}};
    end else begin
      if (dc_off || !valid_s7) begin
        dc_err <= {EW{1'b0}};
      end else begin
        dc_err <= block_mean - dc_mean;
      end
      if (dc_off) begin
        dc_mean <= {MW{1'b0}};
      end else begin
        dc_mean <= dc_mean + dc_step;
      end
      dc_mean_round <= $signed(dc_mean_inc[MW-1-:MRW]);
    end
  end

  // stage 5: mean removal
  localparam DW = MRW + 1;
  localparam signed [DW-1:0] Y_MAX = 2 ** (XW - 1) - 1;
  localparam signed [DW-1:0] Y_MIN = -(2 ** (XW - 1));
  reg [N*XW-1:0] y_next;
  reg [N*XW-1:0] y_q;
  reg signed [DW-1:0] diff;

  always @(*) begin
    y_next = {N * XW{1'b0}};
    for (j = 0; j < N; j = j + 1) begin
      diff = $signed({{(DW - XW) {x_s4[j*XW+XW-1]}}, x_s4[j*XW+:XW]}) -
          $signed({{(DW - MRW) {dc_mean_round[MRW-1]}}, dc_mean_round});
      if (diff > Y_MAX) begin
        y_next[j*XW+:XW] = Y_MAX[XW-1:0];
      end else if (diff < Y_MIN) begin
        y_next[j*XW+:XW] = Y_MIN[XW-1:0];
      end else begin
        y_next[j*XW+:XW] = diff[XW-1:0];
      end
    end
  end

  always @(posedge clk) begin
    y_q <= y_next;
  end

  assign y_s5 = y_q;

  // overrange count
  localparam OVRW = LOGN + 2;
  reg [N*2-1:0] ovr_hits;
  wire signed [OVRW-1:0] ovr_s4;
  reg [CNTW-1:0] ovr_q;
  wire [CNTW:0] ovr_sum = {1'b0, ovr_q} + {{(CNTW + 1 - OVRW) {1'b0}}, ovr_s4};

  always @(*) begin
    for (j = 0; j < N; j = j + 1) begin
      ovr_hits[j*2+:2] = {1'b0, adc_s1[j*AW+:AW] == CODE_MIN || adc_s1[j*AW+:AW] == CODE_MAX};
    end
  end

  sbr_fe_sum #(
      .N (N),
      .IW(2),
      .OW(OVRW)
  ) u_ovr_sum (
      .clk  (clk),
      .terms(ovr_hits),
      .sum  (ovr_s4)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ovr_q <= {CNTW{1'b0}};
    end else begin
      if (ovr_clear) begin
        ovr_q <= {CNTW{1'b0}};
      end else if (!valid_s4) begin
        ovr_q <= ovr_q;
      end else if (ovr_sum[CNTW]) begin
        ovr_q <= {CNTW{1'b1}};
      end else begin
        ovr_q <= ovr_sum[CNTW-1:0];
      end
    end
  end

  assign ovr_count = ovr_q;

endmodule
