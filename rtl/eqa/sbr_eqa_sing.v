`include "sbr_defs.vh"

// correlation and cross cumulant of the two outputs over windows of equalizer beats
module sbr_eqa_sing (
    input clk,
    input rst_n,

    input flush,
    input beat_valid,
    // slot 0 output symbol: X re, X im, Y re, Y im
    input [4*`SBR_YW-1:0] sym,

    output reg singular,

    // latest separation verdict, none after a flush
    output reg separated,
    output reg deep,
    output reg odd,

    // a new verdict replaces the latest one at the end of this cycle
    output verdict_new,
    output verdict_separated
);

  localparam YW = `SBR_YW;
  localparam SHIFT = 4;
  localparam AW = YW - SHIFT;
  localparam PW = 2 * AW;
  localparam WINDOW_LOG2 = 10;
  localparam CORW = PW + 1 + WINDOW_LOG2;
  localparam POWW = PW + WINDOW_LOG2;
  localparam RW = CORW - WINDOW_LOG2;
  localparam QW = 2 * RW;
  localparam SEP_LOG2 = 8;
  localparam UVW = 2 * PW;
  localparam SUW = PW + SEP_LOG2;
  localparam SCW = PW + 1 + SEP_LOG2;
  localparam SQW = UVW + SEP_LOG2;
  localparam CW = PW + 1;
  localparam KW = UVW + 3;
  localparam AUTOW = UVW + 3;
  localparam VW = KW + 7;
  localparam OW = UVW + 2;
  localparam SEP_EXT = WINDOW_LOG2 - SEP_LOG2;

  wire signed [AW-1:0] xr = sym[SHIFT+:AW];
  wire signed [AW-1:0] xi = sym[YW+SHIFT+:AW];
  wire signed [AW-1:0] yr = sym[2*YW+SHIFT+:AW];
  wire signed [AW-1:0] yi = sym[3*YW+SHIFT+:AW];
  wire [4*SHIFT-1:0] unused_lsb = {
    sym[0+:SHIFT], sym[YW+:SHIFT], sym[2*YW+:SHIFT], sym[3*YW+:SHIFT]
  };

  // stage 1: products
  reg valid_q1;
  reg signed [PW-1:0] rr_q1;
  reg signed [PW-1:0] ii_q1;
  reg signed [PW-1:0] ir_q1;
  reg signed [PW-1:0] ri_q1;
  reg signed [PW-1:0] xx_re_q1;
  reg signed [PW-1:0] xx_im_q1;
  reg signed [PW-1:0] yy_re_q1;
  reg signed [PW-1:0] yy_im_q1;

  always @(posedge clk) begin
    rr_q1 <= xr * yr;
    ii_q1 <= xi * yi;
    ir_q1 <= xi * yr;
    ri_q1 <= xr * yi;
    xx_re_q1 <= xr * xr;
    xx_im_q1 <= xi * xi;
    yy_re_q1 <= yr * yr;
    yy_im_q1 <= yi * yi;
  end

  // stage 2: x times conjugated y, powers
  reg valid_q2;
  reg signed [PW:0] cor_re_q2;
  reg signed [PW:0] cor_im_q2;
  reg [PW-1:0] pow_x_q2;
  reg [PW-1:0] pow_y_q2;
  reg signed [PW:0] mul_re_q2;
  reg signed [PW:0] mul_im_q2;

  always @(posedge clk) begin
    cor_re_q2 <= {rr_q1[PW-1], rr_q1} + {ii_q1[PW-1], ii_q1};
    cor_im_q2 <= {ir_q1[PW-1], ir_q1} - {ri_q1[PW-1], ri_q1};
    mul_re_q2 <= {rr_q1[PW-1], rr_q1} - {ii_q1[PW-1], ii_q1};
    mul_im_q2 <= {ri_q1[PW-1], ri_q1} + {ir_q1[PW-1], ir_q1};
    pow_x_q2  <= xx_re_q1 + xx_im_q1;
    pow_y_q2  <= yy_re_q1 + yy_im_q1;
  end

  // stage 3: separation sums over 256 beats, those of the power products and of w one stage later
  reg [WINDOW_LOG2-1:0] count;
  reg [SUW-1:0] sep_x;
  reg [SUW-1:0] sep_y;
  reg signed [SCW-1:0] sep_cor_re;
  reg signed [SCW-1:0] sep_cor_im;
  reg signed [SCW-1:0] sep_mul_re;
  reg signed [SCW-1:0] sep_mul_im;
  reg uv_valid_q3;
  reg sep_last_q3;
  reg [UVW-1:0] uv_q3;
  reg [UVW-1:0] uu_q3;
  reg [UVW-1:0] vv_q3;
  reg [SQW-1:0] sep_uv;
  reg [SQW-1:0] sep_uu;
  reg [SQW-1:0] sep_vv;
  reg [UVW-2:0] cor_re_square_q3;
  reg signed [SQW-1:0] sep_w;
  reg done_q3;
  wire last = count == {WINDOW_LOG2{1'b1}};
  wire sep_last = count[0+:SEP_LOG2] == {SEP_LOG2{1'b1}};
  wire first_quarter = count[SEP_LOG2+:SEP_EXT] == {SEP_EXT{1'b0}};
  wire [SUW-1:0] sep_x_next = sep_x + {{SEP_LOG2{1'b0}}, pow_x_q2};
  wire [SUW-1:0] sep_y_next = sep_y + {{SEP_LOG2{1'b0}}, pow_y_q2};
  wire signed [SCW-1:0] sep_cor_re_next = sep_cor_re + {{SEP_LOG2{cor_re_q2[PW]}}, cor_re_q2};
  wire signed [SCW-1:0] sep_cor_im_next = sep_cor_im + {{SEP_LOG2{cor_im_q2[PW]}}, cor_im_q2};
  wire signed [SCW-1:0] sep_mul_re_next = sep_mul_re + {{SEP_LOG2{mul_re_q2[PW]}}, mul_re_q2};
  wire signed [SCW-1:0] sep_mul_im_next = sep_mul_im + {{SEP_LOG2{mul_im_q2[PW]}}, mul_im_q2};
  wire [SQW-1:0] sep_uv_next = sep_uv + {{SEP_LOG2{1'b0}}, uv_q3};
  wire [SQW-1:0] sep_uu_next = sep_uu + {{SEP_LOG2{1'b0}}, uu_q3};
  wire [SQW-1:0] sep_vv_next = sep_vv + {{SEP_LOG2{1'b0}}, vv_q3};

  // w = p_re^2 - p_im^2 of p = a conj(b) is summed as 2 p_re^2 - u v, exact because
  // |p|^2 = u v, which saves the square of p_im
  wire signed [SQW-1:0] sep_w_next = sep_w +
      $signed({{(SQW - UVW) {1'b0}}, cor_re_square_q3, 1'b0}) - $signed({{SEP_LOG2{1'b0}}, uv_q3});

  always @(posedge clk) begin
    uv_q3 <= pow_x_q2 * pow_y_q2;
    uu_q3 <= pow_x_q2 * pow_x_q2;
    vv_q3 <= pow_y_q2 * pow_y_q2;
    cor_re_square_q3 <= cor_re_q2 * cor_re_q2;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q1 <= 1'b0;
      valid_q2 <= 1'b0;
      count <= {WINDOW_LOG2{1'b0}};
      sep_x <= {SUW{1'b0}};
      sep_y <= {SUW{1'b0}};
      sep_cor_re <= {SCW{1'b0}};
      sep_cor_im <= {SCW{1'b0}};
      sep_mul_re <= {SCW{1'b0}};
      sep_mul_im <= {SCW{1'b0}};
      sep_uv <= {SQW{1'b0}};
      sep_uu <= {SQW{1'b0}};
      sep_vv <= {SQW{1'b0}};
      sep_w <= {SQW{1'b0}};
      uv_valid_q3 <= 1'b0;
      sep_last_q3 <= 1'b0;
      done_q3 <= 1'b0;
    end else if (flush) begin
      valid_q1 <= 1'b0;
      valid_q2 <= 1'b0;
      count <= {WINDOW_LOG2{1'b0}};
      sep_x <= {SUW{1'b0}};
      sep_y <= {SUW{1'b0}};
      sep_cor_re <= {SCW{1'b0}};
      sep_cor_im <= {SCW{1'b0}};
      sep_mul_re <= {SCW{1'b0}};
      sep_mul_im <= {SCW{1'b0}};
      sep_uv <= {SQW{1'b0}};
      sep_uu <= {SQW{1'b0}};
      sep_vv <= {SQW{1'b0}};
      sep_w <= {SQW{1'b0}};
      uv_valid_q3 <= 1'b0;
      sep_last_q3 <= 1'b0;
      done_q3 <= 1'b0;
    end else begin
      valid_q1 <= beat_valid;
      valid_q2 <= valid_q1;
      uv_valid_q3 <= valid_q2;
      sep_last_q3 <= valid_q2 & sep_last;
      done_q3 <= valid_q2 & last;
      if (valid_q2) begin
        count <= count + 1'b1;
        if (sep_last) begin
          sep_x <= {SUW{1'b0}};
          sep_y <= {SUW{1'b0}};
          sep_cor_re <= {SCW{1'b0}};
          sep_cor_im <= {SCW{1'b0}};
          sep_mul_re <= {SCW{1'b0}};
          sep_mul_im <= {SCW{1'b0}};
        end else begin
          sep_x <= sep_x_next;
          sep_y <= sep_y_next;
          sep_cor_re <= sep_cor_re_next;
          sep_cor_im <= sep_cor_im_next;
          sep_mul_re <= sep_mul_re_next;
          sep_mul_im <= sep_mul_im_next;
        end
      end
      if (uv_valid_q3) begin
        sep_uv <= sep_last_q3 ? {SQW{1'b0}} : sep_uv_next;
        sep_uu <= sep_last_q3 ? {SQW{1'b0}} : sep_uu_next;
        sep_vv <= sep_last_q3 ? {SQW{1'b0}} : sep_vv_next;
        sep_w <= sep_last_q3 ? {SQW{1'b0}} : sep_w_next;
      end
    end
  end

  // singularity sums over four separation windows, each added with its last beat; the total of
  // the fourth holds until the next window ends, which the squares of stage 4 rely on
  reg signed [CORW-1:0] sing_re;
  reg signed [CORW-1:0] sing_im;
  reg [POWW-1:0] sing_x;
  reg [POWW-1:0] sing_y;
  wire signed [CORW-1:0] base_re = first_quarter ? {CORW{1'b0}} : sing_re;
  wire signed [CORW-1:0] base_im = first_quarter ? {CORW{1'b0}} : sing_im;
  wire [POWW-1:0] base_x = first_quarter ? {POWW{1'b0}} : sing_x;
  wire [POWW-1:0] base_y = first_quarter ? {POWW{1'b0}} : sing_y;

  // Reset although the first window masks them, because the netlist's adders can mix the masked
  // bits into the sum and a gate-level run would then carry unknowns from power-up.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sing_re <= {CORW{1'b0}};
      sing_im <= {CORW{1'b0}};
      sing_x  <= {POWW{1'b0}};
      sing_y  <= {POWW{1'b0}};
    end else if (valid_q2 && sep_last) begin
      sing_re <= base_re + {{SEP_EXT{sep_cor_re[SCW-1]}}, sep_cor_re} +
          {{WINDOW_LOG2{cor_re_q2[PW]}}, cor_re_q2};
      sing_im <= base_im + {{SEP_EXT{sep_cor_im[SCW-1]}}, sep_cor_im} +
          {{WINDOW_LOG2{cor_im_q2[PW]}}, cor_im_q2};
      sing_x <= base_x + {{SEP_EXT{1'b0}}, sep_x} + {{WINDOW_LOG2{1'b0}}, pow_x_q2};
      sing_y <= base_y + {{SEP_EXT{1'b0}}, sep_y} + {{WINDOW_LOG2{1'b0}}, pow_y_q2};
    end
  end

  // stage 4: squares of the scaled sums
  wire signed [RW-1:0] mean_re = sing_re[WINDOW_LOG2+:RW];
  wire signed [RW-1:0] mean_im = sing_im[WINDOW_LOG2+:RW];
  wire [PW-1:0] mean_x = sing_x[WINDOW_LOG2+:PW];
  wire [PW-1:0] mean_y = sing_y[WINDOW_LOG2+:PW];
  reg done_q4;
  reg [QW-1:0] cor_re2_q4;
  reg [QW-1:0] cor_im2_q4;
  reg [2*PW-1:0] pow_q4;

  always @(posedge clk) begin
    cor_re2_q4 <= mean_re * mean_re;
    cor_im2_q4 <= mean_im * mean_im;
    pow_q4 <= mean_x * mean_y;
  end

  // stage 5: |c|^2
  reg done_q5;
  reg [QW:0] cor2_q5;
  reg [2*PW-1:0] pow_q5;

  always @(posedge clk) begin
    cor2_q5 <= {1'b0, cor_re2_q4} + {1'b0, cor_im2_q4};
    pow_q5  <= pow_q4;
  end

  // stage 6: |rho|^2 above one half
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q4  <= 1'b0;
      done_q5  <= 1'b0;
      singular <= 1'b0;
    end else if (flush) begin
      done_q4  <= 1'b0;
      done_q5  <= 1'b0;
      singular <= 1'b0;
    end else begin
      done_q4  <= done_q3;
      done_q5  <= done_q4;
      singular <= done_q5 && ({cor2_q5, 1'b0} > {{(QW + 2 - 2 * PW) {1'b0}}, pow_q5});
    end
  end

  // window means: the sums of the last beat one cycle before the means of the power products
  reg [PW-1:0] mean_u_s1;
  reg [PW-1:0] mean_v_s1;
  reg signed [CW-1:0] mean_cor_re_s1;
  reg signed [CW-1:0] mean_cor_im_s1;
  reg signed [CW-1:0] mean_mul_re_s1;
  reg signed [CW-1:0] mean_mul_im_s1;
  wire [SEP_LOG2-1:0] unused_sep_means = sep_x_next[0+:SEP_LOG2] ^ sep_y_next[0+:SEP_LOG2] ^
      sep_cor_re_next[0+:SEP_LOG2] ^ sep_cor_im_next[0+:SEP_LOG2] ^ sep_mul_re_next[0+:SEP_LOG2] ^
      sep_mul_im_next[0+:SEP_LOG2] ^ sep_uv_next[0+:SEP_LOG2] ^ sep_uu_next[0+:SEP_LOG2] ^
      sep_vv_next[0+:SEP_LOG2] ^ sep_w_next[0+:SEP_LOG2];

  always @(posedge clk) begin
    if (valid_q2 && sep_last) begin
      mean_u_s1 <= sep_x_next[SEP_LOG2+:PW];
      mean_v_s1 <= sep_y_next[SEP_LOG2+:PW];
      mean_cor_re_s1 <= sep_cor_re_next[SEP_LOG2+:CW];
      mean_cor_im_s1 <= sep_cor_im_next[SEP_LOG2+:CW];
      mean_mul_re_s1 <= sep_mul_re_next[SEP_LOG2+:CW];
      mean_mul_im_s1 <= sep_mul_im_next[SEP_LOG2+:CW];
    end
  end

  // products of the means
  reg sep_s1;
  reg sep_s2;
  reg sep_s3;
  reg sep_s4;
  reg [UVW-1:0] prod_uv_s2;
  reg [UVW-1:0] prod_cor_re_s2;
  reg [UVW-1:0] prod_cor_im_s2;
  reg [UVW-1:0] prod_mul_re_s2;
  reg [UVW-1:0] prod_mul_im_s2;
  reg [UVW-1:0] square_u_s2;
  reg [UVW-1:0] square_v_s2;
  reg [UVW-1:0] mean_uv_s2;
  reg [UVW-1:0] mean_uu_s2;
  reg [UVW-1:0] mean_vv_s2;
  reg signed [UVW-1:0] mean_w_s2;
  wire signed [UVW-1:0] square_cor_re = mean_cor_re_s1 * mean_cor_re_s1;
  wire signed [UVW-1:0] square_cor_im = mean_cor_im_s1 * mean_cor_im_s1;
  wire signed [UVW-1:0] square_mul_re = mean_mul_re_s1 * mean_mul_re_s1;
  wire signed [UVW-1:0] square_mul_im = mean_mul_im_s1 * mean_mul_im_s1;

  always @(posedge clk) begin
    prod_uv_s2 <= mean_u_s1 * mean_v_s1;
    square_u_s2 <= mean_u_s1 * mean_u_s1;
    square_v_s2 <= mean_v_s1 * mean_v_s1;
    prod_cor_re_s2 <= square_cor_re;
    prod_cor_im_s2 <= square_cor_im;
    prod_mul_re_s2 <= square_mul_re;
    prod_mul_im_s2 <= square_mul_im;
    if (uv_valid_q3 && sep_last_q3) begin
      mean_uv_s2 <= sep_uv_next[SEP_LOG2+:UVW];
      mean_uu_s2 <= sep_uu_next[SEP_LOG2+:UVW];
      mean_vv_s2 <= sep_vv_next[SEP_LOG2+:UVW];
      mean_w_s2 <= sep_w_next[SEP_LOG2+:UVW];
    end
  end

  // partial sums of the cross cumulant, auto cumulants, fourth moments
  reg [KW-1:0] square_sum_s3;
  reg signed [KW:0] rest_s3;
  reg [UVW:0] cor_square_s3;
  reg signed [AUTOW-1:0] auto_s3;
  reg settled_s3;
  wire [UVW+1:0] limit_u = {1'b0, square_u_s2, 1'b0} + {2'b00, square_u_s2};
  wire [UVW+1:0] limit_v = {1'b0, square_v_s2, 1'b0} + {2'b00, square_v_s2};

  always @(posedge clk) begin
    square_sum_s3 <= {3'd0, prod_cor_re_s2} + {3'd0, prod_cor_im_s2} + {3'd0, prod_mul_re_s2};
    cor_square_s3 <= {1'b0, prod_cor_re_s2} + {1'b0, prod_cor_im_s2};
    rest_s3 <= $signed({4'd0, prod_mul_im_s2}) + $signed({4'd0, prod_uv_s2}) -
        $signed({4'd0, mean_uv_s2});
    auto_s3 <= $signed({3'd0, mean_uu_s2}) + $signed({3'd0, mean_vv_s2}) -
        $signed({2'd0, square_u_s2, 1'b0}) - $signed({2'd0, square_v_s2, 1'b0});
    settled_s3 <= ({1'b0, mean_uu_s2, 1'b0} < limit_u) && ({1'b0, mean_vv_s2, 1'b0} < limit_v);
  end

  // signs of 8K - A, 16K - 5A and 4A + mu^2 + mv^2, with K = -(square_sum + rest) the cross
  // cumulant and A = Kx + Ky; each is one sum so that it maps to a single carry-save tree
  wire signed [VW-1:0] square_8 = {{(VW - KW - 3) {1'b0}}, square_sum_s3, 3'd0};
  wire signed [VW-1:0] rest_8 = {{(VW - KW - 4) {rest_s3[KW]}}, rest_s3, 3'd0};
  wire signed [VW-1:0] square_16 = {{(VW - KW - 4) {1'b0}}, square_sum_s3, 4'd0};
  wire signed [VW-1:0] rest_16 = {{(VW - KW - 5) {rest_s3[KW]}}, rest_s3, 4'd0};
  wire signed [VW-1:0] auto_one = {{(VW - AUTOW) {auto_s3[AUTOW-1]}}, auto_s3};
  wire signed [VW-1:0] auto_four = {{(VW - AUTOW - 2) {auto_s3[AUTOW-1]}}, auto_s3, 2'd0};
  wire signed [VW-1:0] margin_separated = -square_8 - rest_8 - auto_one;
  wire signed [VW-1:0] margin_deep = -square_16 - rest_16 - auto_four - auto_one;
  wire signed [VW-1:0] margin_power = auto_four + $signed({{(VW - UVW) {1'b0}}, square_u_s2}) +
      $signed({{(VW - UVW) {1'b0}}, square_v_s2});
  reg cross_low_s4;
  reg cross_high_s4;
  reg auto_negative_s4;

  always @(posedge clk) begin
    cross_low_s4 <= ~margin_separated[VW-1];
    cross_high_s4 <= margin_deep[VW-1];
    auto_negative_s4 <= margin_power[VW-1];
  end

  // verdict; the flags of stages 3 and 4 hold with the means until the next window ends, and
  // two outputs on one source are left to the singularity recovery, never kicked
  wire coherent = {cor_square_s3, 1'b0} > {2'b00, prod_uv_s2};
  wire separated_next = settled_s3 & cross_low_s4;
  wire deep_next = cross_high_s4 & auto_negative_s4 & ~coherent;

  // r = mean w - 2 (c_re^2 - c_im^2); odd for r >= 0
  wire signed [OW-1:0] margin_odd = $signed({{(OW - UVW) {mean_w_s2[UVW-1]}}, mean_w_s2}) -
      $signed({1'b0, prod_cor_re_s2, 1'b0}) + $signed({1'b0, prod_cor_im_s2, 1'b0});
  wire odd_next = ~margin_odd[OW-1];

  assign verdict_new = sep_s4 & ~flush;
  assign verdict_separated = separated_next;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sep_s1 <= 1'b0;
      sep_s2 <= 1'b0;
      sep_s3 <= 1'b0;
      sep_s4 <= 1'b0;
      separated <= 1'b0;
      deep <= 1'b0;
      odd <= 1'b0;
    end else if (flush) begin
      sep_s1 <= 1'b0;
      sep_s2 <= 1'b0;
      sep_s3 <= 1'b0;
      sep_s4 <= 1'b0;
      separated <= 1'b0;
      deep <= 1'b0;
      odd <= 1'b0;
    end else begin
      sep_s1 <= valid_q2 & sep_last;
      sep_s2 <= sep_s1;
      sep_s3 <= sep_s2;
      sep_s4 <= sep_s3;
      if (sep_s4) begin
        separated <= separated_next;
        deep <= deep_next;
        odd <= odd_next;
      end
    end
  end

endmodule
