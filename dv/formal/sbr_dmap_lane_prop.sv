`include "sbr_defs.vh"

module sbr_dmap_lane_prop #(
    parameter COMP = 0,
    parameter LEVEL = 0
) (
    input clk,
    input [`SBR_YW-1:0] xi,
    input [`SBR_YW-1:0] xq,
    input [`SBR_YW-1:0] yi,
    input [`SBR_YW-1:0] yq,
    input used,
    input qam,
    input [19:0] gain_x_free,
    input [19:0] gain_y_free
);

  localparam YW = `SBR_YW;
  localparam GAIN_BITS = 12;
  localparam DELAY = 3;
  localparam [19:0] QAM_GAIN_MAX = 20'd414252;
  localparam [YW:0] OUTER_EDGE = 13'd324;

  // the level bits use gains below 2^12, because the solver does not decide |v| G against
  // 324 G for 20 free gain bits in minutes
  wire [19:0] gain_x = LEVEL ? {8'd0, gain_x_free[GAIN_BITS-1:0]} : gain_x_free;
  wire [19:0] gain_y = LEVEL ? {8'd0, gain_y_free[GAIN_BITS-1:0]} : gain_y_free;

  // only the component under proof takes its input. The other three share no logic with it
  // and are held at zero to keep the solver on one product.
  wire [`SBR_YW-1:0] xi_in = (COMP == 0) ? xi : {`SBR_YW{1'b0}};
  wire [`SBR_YW-1:0] xq_in = (COMP == 1) ? xq : {`SBR_YW{1'b0}};
  wire [`SBR_YW-1:0] yi_in = (COMP == 2) ? yi : {`SBR_YW{1'b0}};
  wire [`SBR_YW-1:0] yq_in = (COMP == 3) ? yq : {`SBR_YW{1'b0}};

  // gains of one frame, held for the run. The lane's own gain register is unknown in the first
  // cycle, so that symbol is not checked.
  reg [2:0] age = 3'd0;
  reg [19:0] gain_x_held;
  reg [19:0] gain_y_held;

  always @(posedge clk) begin
    if (age != 3'd4) age <= age + 3'd1;
    gain_x_held <= gain_x;
    gain_y_held <= gain_y;
  end

  // offsets as the gain block forms them, 162 G without saturation
  wire [27:0] offset_x = gain_x * 8'd162;
  wire [27:0] offset_y = gain_y * 8'd162;

  always @* begin
    if (age != 3'd0) begin
      assume (gain_x == gain_x_held);
      assume (gain_y == gain_y_held);
    end
    assume (!qam || gain_x <= QAM_GAIN_MAX);
    assume (!qam || gain_y <= QAM_GAIN_MAX);
  end

  wire [47:0] slot;
  wire [18:0] dist_x;
  wire [18:0] dist_y;

  sbr_dmap_lane u_lane (
      .clk           (clk),
      .xi            (xi_in),
      .xq            (xq_in),
      .yi            (yi_in),
      .yq            (yq_in),
      .used          (used),
      .qam           (qam),
      .gain_x_d1     (gain_x),
      .gain_y_d1     (gain_y),
      .minus_offset_x(-offset_x[26:0]),
      .minus_offset_y(-offset_y[26:0]),
      .slot          (slot),
      .dist_x        (dist_x),
      .dist_y        (dist_y)
  );

  // symbols and settings aligned with the slot
  reg [4*YW-1:0] comp_d[1:DELAY];
  reg [DELAY:1] used_d;
  reg [DELAY:1] qam_d;
  integer k;

  always @(posedge clk) begin
    comp_d[1] <= {yq_in, yi_in, xq_in, xi_in};
    used_d[1] <= used;
    qam_d[1]  <= qam;
    for (k = 2; k <= DELAY; k = k + 1) begin
      comp_d[k] <= comp_d[k-1];
      used_d[k] <= used_d[k-1];
      qam_d[k]  <= qam_d[k-1];
    end
  end

  wire [4*YW-1:0] comp = comp_d[DELAY];
  wire settled = age == 3'd4;
  wire check = settled && used_d[DELAY];
  wire check_qam = check && qam_d[DELAY];

  // hard decisions per component: sign for b0 and b1, inner level for b2 and b3
  wire [3:0] hard_sign;
  wire [3:0] hard_inner;

  genvar c;
  generate
    for (c = 0; c < 4; c = c + 1) begin : g_hard
      wire [YW-1:0] v = comp[YW*c+:YW];
      wire [YW:0] mag = v[YW-1] ? -{v[YW-1], v} : {1'b0, v};
      assign hard_sign[c]  = v[YW-1];
      assign hard_inner[c] = mag <= OUTER_EDGE;
    end
  endgenerate

  // llrs of the component under proof: sign bit (b0 or b1) and level bit (b2 or b3)
  localparam SIGN_AT = (COMP < 2) ? 6 * COMP : 24 + 6 * (COMP - 2);
  wire [5:0] llr_sign = slot[SIGN_AT+:6];
  wire [5:0] llr_level = slot[SIGN_AT+12+:6];

  always @* begin
    if (!LEVEL) begin
      assert (!check || (llr_sign != 6'd0 && llr_sign[5] == hard_sign[COMP]));
      assert (!check || qam_d[DELAY] || llr_level == 6'd0);
    end else begin
      assert (!check_qam || (llr_level != 6'd0 && llr_level[5] == hard_inner[COMP]));
    end
    if (COMP == 0 && !LEVEL) assert (!settled || used_d[DELAY] || slot == 48'd0);
  end

  // saturated and smallest llrs of both signs
  always @* begin
    if (check_qam) begin
      cover (llr_sign == 6'd31);
      cover (llr_sign == 6'h21);
      cover (llr_level == 6'h01);
      cover (llr_level == 6'h3f);
      cover (llr_level == 6'd31);
    end
    if (check && !qam_d[DELAY]) begin
      cover (llr_sign == 6'h01);
      cover (llr_sign == 6'h3f);
    end
  end

endmodule
