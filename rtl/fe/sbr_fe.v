`include "sbr_defs.vh"

module sbr_fe #(
    parameter P = 8
) (
    input clk,
    input rst_n,

    // adc lanes
    input [2*P*`SBR_ADC_W-1:0] adc_xi,
    input [2*P*`SBR_ADC_W-1:0] adc_xq,
    input [2*P*`SBR_ADC_W-1:0] adc_yi,
    input [2*P*`SBR_ADC_W-1:0] adc_yq,
    input adc_valid,

    // configuration
    input [4*`SBR_SKEW_INT_W-1:0] ctl_fe_skew_int,
    input [4*`SBR_SKEW_FRAC_W-1:0] ctl_fe_skew_frac,
    input [`SBR_SHIFT_W-1:0] ctl_fe_dc_shift,
    input ctl_fe_gs_en,
    input [`SBR_SHIFT_W-1:0] ctl_fe_gs_shift,
    input ctl_fe_ovr_clear,

    // output stream
    output fe_valid,
    output [2*P*`SBR_SW-1:0] fe_xi,
    output [2*P*`SBR_SW-1:0] fe_xq,
    output [2*P*`SBR_SW-1:0] fe_yi,
    output [2*P*`SBR_SW-1:0] fe_yq,
    output fe_nodata,

    // status
    output [4*`SBR_CNTW-1:0] fe_sts_ovr_count
);

  localparam N = 2 * P;
  localparam AW = `SBR_ADC_W;
  localparam XW = 13;
  localparam LANES = 4;
  localparam LAST_STAGE = 14;
  localparam OUT_STAGE = 11;
  localparam IW = `SBR_SKEW_INT_W;
  localparam FW = `SBR_SKEW_FRAC_W;
  localparam SHW = `SBR_SHIFT_W;

  // configuration copies
  reg [LANES*IW-1:0] skew_int_q;
  reg [LANES*FW-1:0] skew_frac_q;
  reg [SHW-1:0] dc_shift_q;
  reg gs_en_q;
  reg [SHW-1:0] gs_shift_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skew_int_q <= {LANES * IW{1'b0}};
      skew_frac_q <= {LANES * FW{1'b0}};
      dc_shift_q <= {SHW{1'b0}};
      gs_en_q <= 1'b0;
      gs_shift_q <= {SHW{1'b0}};
    end else begin
      skew_int_q <= ctl_fe_skew_int;
      skew_frac_q <= ctl_fe_skew_frac;
      dc_shift_q <= ctl_fe_dc_shift;
      gs_en_q <= ctl_fe_gs_en;
      gs_shift_q <= ctl_fe_gs_shift;
    end
  end

  // block valid and missing-data flags per stage
  reg [LAST_STAGE:1] valid_q;
  reg [ OUT_STAGE:1] nodata_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q  <= {LAST_STAGE{1'b0}};
      nodata_q <= {OUT_STAGE{1'b0}};
    end else begin
      valid_q  <= {valid_q[LAST_STAGE-1:1], 1'b1};
      nodata_q <= {nodata_q[OUT_STAGE-1:1], ~adc_valid};
    end
  end

  assign fe_valid  = valid_q[OUT_STAGE];
  assign fe_nodata = nodata_q[OUT_STAGE];

  // dc step gear. After 2^(s + 3) cycles of DC removal the mean takes steps 2^DC_GEAR times
  // finer, the gain per sample of P = 64, because the mean of a short block is noisy.
  localparam DC_GEAR = 7 - $clog2(N);
  wire dc_settled;

  generate
    if (DC_GEAR > 0) begin : g_dc_gear
      localparam CW = 19;
      localparam [SHW:0] SETTLE_SHIFT = 3;
      reg [CW-1:0] dc_count_q;
      reg dc_settled_q;
      wire [SHW:0] dc_gear_exp = {1'b0, dc_shift_q} + SETTLE_SHIFT;
      wire [CW-1:0] dc_gear_limit = {{(CW - 1) {1'b0}}, 1'b1} << dc_gear_exp;
      wire dc_count_done = dc_count_q >= dc_gear_limit;
      wire dc_off = dc_shift_q == {SHW{1'b0}};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          dc_count_q   <= {CW{1'b0}};
          dc_settled_q <= 1'b0;
        end else begin
          if (dc_off) begin
            dc_count_q <= {CW{1'b0}};
          end else if (!dc_count_done) begin
            dc_count_q <= dc_count_q + 1'b1;
          end
          dc_settled_q <= !dc_off && dc_count_done;
        end
      end

      assign dc_settled = dc_settled_q;
    end else begin : g_dc_no_gear
      assign dc_settled = 1'b0;
    end
  endgenerate

  // lanes
  wire [LANES*N*AW-1:0] adc_lanes = {adc_yq, adc_yi, adc_xq, adc_xi};
  wire [LANES*N*XW-1:0] y_s5;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      sbr_fe_lane #(
          .P (P),
          .XW(XW)
      ) u_lane (
          .clk       (clk),
          .rst_n     (rst_n),
          .adc       (adc_lanes[lane*N*AW+:N*AW]),
          .adc_valid (adc_valid),
          .valid_s1  (valid_q[1]),
          .valid_s4  (valid_q[4]),
          .valid_s7  (valid_q[7]),
          .skew_int  (skew_int_q[lane*IW+:IW]),
          .skew_frac (skew_frac_q[lane*FW+:FW]),
          .dc_shift  (dc_shift_q),
          .dc_settled(dc_settled),
          .ovr_clear (ctl_fe_ovr_clear),
          .y_s5      (y_s5[lane*N*XW+:N*XW]),
          .ovr_count (fe_sts_ovr_count[lane*`SBR_CNTW+:`SBR_CNTW])
      );
    end
  endgenerate

  // gram-schmidt per polarization
  sbr_fe_gs #(
      .P (P),
      .XW(XW)
  ) u_gs_x (
      .clk      (clk),
      .rst_n    (rst_n),
      .i_s5     (y_s5[0+:N*XW]),
      .q_s5     (y_s5[N*XW+:N*XW]),
      .valid_s12(valid_q[12]),
      .valid_s14(valid_q[14]),
      .gs_en    (gs_en_q),
      .gs_shift (gs_shift_q),
      .i_s11    (fe_xi),
      .q_s11    (fe_xq)
  );

  sbr_fe_gs #(
      .P (P),
      .XW(XW)
  ) u_gs_y (
      .clk      (clk),
      .rst_n    (rst_n),
      .i_s5     (y_s5[2*N*XW+:N*XW]),
      .q_s5     (y_s5[3*N*XW+:N*XW]),
      .valid_s12(valid_q[12]),
      .valid_s14(valid_q[14]),
      .gs_en    (gs_en_q),
      .gs_shift (gs_shift_q),
      .i_s11    (fe_yi),
      .q_s11    (fe_yq)
  );

endmodule
