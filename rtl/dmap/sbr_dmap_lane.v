`include "sbr_defs.vh"

module sbr_dmap_lane (
    input clk,

    // one symbol per polarization and the frame's settings
    input [`SBR_YW-1:0] xi,
    input [`SBR_YW-1:0] xq,
    input [`SBR_YW-1:0] yi,
    input [`SBR_YW-1:0] yq,
    input used,
    input qam,
    // gains one cycle ahead of the symbols
    input [19:0] gain_x_d1,
    input [19:0] gain_y_d1,
    input [26:0] minus_offset_x,
    input [26:0] minus_offset_y,

    // three cycles later
    output reg [47:0] slot,
    output reg [18:0] dist_x,
    output reg [18:0] dist_y
);

  localparam YW = `SBR_YW;
  localparam ZW = 33;
  localparam VW = 35;
  localparam EW = 10;
  localparam [YW-1:0] QPSK_LEVEL = 12'd362;
  localparam [YW-1:0] INNER_LEVEL = 12'd162;
  localparam [YW-1:0] OUTER_LEVEL = 12'd486;
  localparam [YW:0] OUTER_EDGE = 13'd324;
  localparam signed [VW-1:0] ROUND = 35'sd32768;
  localparam signed [VW-1:0] LLR_MAX = 31;
  localparam signed [VW-1:0] LLR_MIN = -31;

  function [YW:0] magnitude;
    input [YW-1:0] v;
    begin
      magnitude = v[YW-1] ? -{v[YW-1], v} : {1'b0, v};
    end
  endfunction

  // nearest point of the active constellation on one axis
  function [EW-2:0] axis_error;
    input [YW-1:0] v;
    input use_qam;
    reg signed [YW+1:0] point;
    reg signed [YW+1:0] err;
    begin
      if (!use_qam) point = v[YW-1] ? -$signed({2'b00, QPSK_LEVEL}) : $signed({2'b00, QPSK_LEVEL});
      else if (magnitude(v) > OUTER_EDGE)
        point = v[YW-1] ? -$signed({2'b00, OUTER_LEVEL}) : $signed({2'b00, OUTER_LEVEL});
      else point = v[YW-1] ? -$signed({2'b00, INNER_LEVEL}) : $signed({2'b00, INNER_LEVEL});
      err = $signed({{2{v[YW-1]}}, v}) - point;
      if (err[YW+1]) err = -err;
      if (err > 511) axis_error = 9'd511;
      else axis_error = err[EW-2:0];
    end
  endfunction

  function [5:0] llr_round;
    input signed [VW-1:0] v;
    input hard_one;
    reg signed [VW-1:0] r;
    begin
      r = (v + ROUND) >>> 16;
      if (r > LLR_MAX) r = LLR_MAX;
      else if (r < LLR_MIN) r = LLR_MIN;
      if (r == 0) llr_round = hard_one ? 6'h3f : 6'h01;
      else llr_round = r[5:0];
    end
  endfunction

  reg [19:0] gain_x;
  reg [19:0] gain_y;

  always @(posedge clk) begin
    gain_x <= gain_x_d1;
    gain_y <= gain_y_d1;
  end

  // products and decisions
  reg signed [ZW-1:0] z_s1[0:3];
  reg [3:0] neg_s1;
  reg [3:0] outer_s1;
  reg [EW-2:0] err_s1[0:3];
  reg used_s1;
  reg qam_s1;
  reg [26:0] minus_offset_x_s1;
  reg [26:0] minus_offset_y_s1;
  wire [YW-1:0] comp[0:3];

  assign comp[0] = xi;
  assign comp[1] = xq;
  assign comp[2] = yi;
  assign comp[3] = yq;

  genvar c;
  generate
    for (c = 0; c < 4; c = c + 1) begin : g_comp_s1
      wire [19:0] gain = (c < 2) ? gain_x : gain_y;

      always @(posedge clk) begin
        z_s1[c] <= $signed(comp[c]) * $signed({1'b0, gain});
        neg_s1[c] <= comp[c][YW-1];
        outer_s1[c] <= magnitude(comp[c]) > OUTER_EDGE;
        err_s1[c] <= axis_error(comp[c], qam);
      end
    end
  endgenerate

  always @(posedge clk) begin
    used_s1 <= used;
    qam_s1 <= qam;
    minus_offset_x_s1 <= minus_offset_x;
    minus_offset_y_s1 <= minus_offset_y;
  end

  // piecewise llr values and squared errors
  reg signed [VW-1:0] sign_v_s2[0:3];
  reg signed [VW-1:0] level_v_s2[0:3];
  reg [17:0] sq_s2[0:3];
  reg [3:0] neg_s2;
  reg [3:0] outer_s2;
  reg used_s2;
  reg qam_s2;

  generate
    for (c = 0; c < 4; c = c + 1) begin : g_comp_s2
      wire signed [VW-1:0] z = {{(VW - ZW) {z_s1[c][ZW-1]}}, z_s1[c]};
      wire [26:0] minus_om = (c < 2) ? minus_offset_x_s1 : minus_offset_y_s1;
      wire signed [VW-1:0] minus_offset = {{(VW - 28) {minus_om[26]}}, minus_om, 1'b0};
      wire signed [VW-1:0] z2 = {z[VW-2:0], 1'b0};
      wire signed [VW-1:0] z_folded = z[VW-1] ? ~z : z;
      wire signed [VW-1:0] level_addend = {minus_offset[VW-1:1], z[VW-1]};

      always @(posedge clk) begin
        if (!qam_s1 || !outer_s1[c]) sign_v_s2[c] <= z;
        else if (neg_s1[c]) sign_v_s2[c] <= z2 - minus_offset;
        else sign_v_s2[c] <= z2 + minus_offset;
        // |z| - 2 Om in one adder: ~z is -z - 1, and the missing 1 fills the free lsb of the
        // even offset
        level_v_s2[c] <= z_folded + level_addend;
        sq_s2[c] <= err_s1[c] * err_s1[c];
      end
    end
  endgenerate

  always @(posedge clk) begin
    neg_s2   <= neg_s1;
    outer_s2 <= outer_s1;
    used_s2  <= used_s1;
    qam_s2   <= qam_s1;
  end

  // round, saturate and pack
  wire [5:0] llr_b0_x = llr_round(sign_v_s2[0], neg_s2[0]);
  wire [5:0] llr_b1_x = llr_round(sign_v_s2[1], neg_s2[1]);
  wire [5:0] llr_b2_x = llr_round(level_v_s2[0], !outer_s2[0]);
  wire [5:0] llr_b3_x = llr_round(level_v_s2[1], !outer_s2[1]);
  wire [5:0] llr_b0_y = llr_round(sign_v_s2[2], neg_s2[2]);
  wire [5:0] llr_b1_y = llr_round(sign_v_s2[3], neg_s2[3]);
  wire [5:0] llr_b2_y = llr_round(level_v_s2[2], !outer_s2[2]);
  wire [5:0] llr_b3_y = llr_round(level_v_s2[3], !outer_s2[3]);

  always @(posedge clk) begin
    if (!used_s2) slot <= 48'd0;
    else if (qam_s2)
      slot <= {llr_b3_y, llr_b2_y, llr_b1_y, llr_b0_y, llr_b3_x, llr_b2_x, llr_b1_x, llr_b0_x};
    else slot <= {12'd0, llr_b1_y, llr_b0_y, 12'd0, llr_b1_x, llr_b0_x};
    dist_x <= used_s2 ? {1'b0, sq_s2[0]} + {1'b0, sq_s2[1]} : 19'd0;
    dist_y <= used_s2 ? {1'b0, sq_s2[2]} + {1'b0, sq_s2[3]} : 19'd0;
  end

endmodule
