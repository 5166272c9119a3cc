`include "sbr_defs.vh"

module sbr_tr_nco #(
    parameter P = 8
) (
    input clk,
    input rst_n,

    // spacing word from the loop filter
    input signed [15:0] freq,

    // per-lane basepoint and fraction
    output nco_valid,
    output [1:0] nco_count,
    output [2*(2*P+2)-1:0] nco_offset,
    output [10*(2*P+2)-1:0] nco_mu
);

  localparam NI = 2 * P + 2;
  localparam PHW = 26;
  localparam CW = 28;
  localparam JW = 24;
  localparam MUW = 10;
  localparam FRAC = 24;

  localparam [1:0] COUNT_LOW = 2'd0;
  localparam [1:0] COUNT_NOM = 2'd1;
  localparam [1:0] COUNT_HIGH = 2'd2;

  localparam signed [CW-1:0] TWO = 28'sd1 <<< (FRAC + 1);
  localparam integer LOW_SYMBOLS2 = 2 * (P - 1);
  localparam integer NOM_SYMBOLS2 = 2 * P;
  localparam integer HIGH_SYMBOLS2 = 2 * (P + 1);
  localparam signed [CW-1:0] MUL_LOW = LOW_SYMBOLS2[CW-1:0];
  localparam signed [CW-1:0] MUL_NOM = NOM_SYMBOLS2[CW-1:0];
  localparam signed [CW-1:0] MUL_HIGH = HIGH_SYMBOLS2[CW-1:0];

  wire signed [CW-1:0] freq_ext = {{(CW - 16) {freq[15]}}, freq};
  wire signed [JW-1:0] freq_lane = {{(JW - 16) {freq[15]}}, freq};

  // hold phase_0 until input block 0 reaches the window
  reg [1:0] warm;
  wire run = warm[1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      warm <= 2'b00;
    end else begin
      warm <= {warm[0], 1'b1};
    end
  end

  // step candidates and lane offsets
  reg signed [CW-1:0] step_low_s1;
  reg signed [CW-1:0] step_nom_s1;
  reg signed [CW-1:0] step_high_s1;
  reg [JW*NI-1:0] lane_step_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_low_s1  <= -TWO;
      step_nom_s1  <= {CW{1'b0}};
      step_high_s1 <= TWO;
    end else begin
      step_low_s1  <= freq_ext * MUL_LOW - TWO;
      step_nom_s1  <= freq_ext * MUL_NOM;
      step_high_s1 <= freq_ext * MUL_HIGH + TWO;
    end
  end

  genvar j;
  generate
    for (j = 0; j < NI; j = j + 1) begin : g_lane_step
      localparam signed [JW-1:0] LANE = j;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          lane_step_s1[JW*j+:JW] <= {JW{1'b0}};
        end else begin
          lane_step_s1[JW*j+:JW] <= freq_lane * LANE;
        end
      end
    end
  endgenerate

  // phase accumulator
  reg [PHW-1:0] phase;

  wire signed [CW-1:0] phase_ext = $signed({{(CW - PHW) {1'b0}}, phase});
  wire signed [CW-1:0] cand_low = phase_ext + step_low_s1;
  wire signed [CW-1:0] cand_nom = phase_ext + step_nom_s1;
  wire signed [CW-1:0] cand_high = phase_ext + step_high_s1;

  reg [1:0] count_next;
  reg [PHW-1:0] phase_next;

  always @(*) begin
    if (!cand_low[CW-1]) begin
      count_next = COUNT_LOW;
      phase_next = cand_low[PHW-1:0];
    end else if (!cand_nom[CW-1]) begin
      count_next = COUNT_NOM;
      phase_next = cand_nom[PHW-1:0];
    end else begin
      count_next = COUNT_HIGH;
      phase_next = cand_high[PHW-1:0];
    end
  end

  wire unused_top = &{1'b0, cand_high[CW-1:PHW]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase <= {PHW{1'b0}};
    end else if (run) begin
      phase <= phase_next;
    end
  end

  // interpolant positions
  reg valid_s2;
  reg [1:0] count_s2;
  reg [2*NI-1:0] offset_s2;
  reg [MUW*NI-1:0] mu_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
      count_s2 <= COUNT_NOM;
    end else begin
      valid_s2 <= run;
      count_s2 <= count_next;
    end
  end

  generate
    for (j = 0; j < NI; j = j + 1) begin : g_pos
      wire signed [CW-1:0] lane_step = {
        {(CW - JW) {lane_step_s1[JW*j+JW-1]}}, lane_step_s1[JW*j+:JW]
      };
      wire signed [CW-1:0] pos = phase_ext + lane_step;

      wire unused_pos = &{1'b0, pos[CW-1:FRAC+2], pos[FRAC-MUW-1:0]};

      always @(posedge clk) begin
        offset_s2[2*j+:2] <= pos[FRAC+1:FRAC];
        mu_s2[MUW*j+:MUW] <= pos[FRAC-1:FRAC-MUW];
      end
    end
  endgenerate

  assign nco_valid = valid_s2;
  assign nco_count = count_s2;
  assign nco_offset = offset_s2;
  assign nco_mu = mu_s2;

endmodule
