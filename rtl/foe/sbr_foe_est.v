`include "sbr_defs.vh"

module sbr_foe_est #(
    parameter P = 8
) (
    input clk,
    input rst_n,

    input in_valid,
    input [(P+1)*`SBR_YW-1:0] in_xi,
    input [(P+1)*`SBR_YW-1:0] in_xq,
    input [(P+1)*`SBR_YW-1:0] in_yi,
    input [(P+1)*`SBR_YW-1:0] in_yq,

    input go,
    input [4:0] log2n,

    output est_valid,
    output [`SBR_FREQ_W-1:0] est_freq,
    output busy
);

  function integer clog2;
    input integer value;
    integer v;
    begin
      clog2 = 0;
      v = value - 1;
      while (v > 0) begin
        clog2 = clog2 + 1;
        v = v >> 1;
      end
    end
  endfunction

  localparam W = P + 1;
  localparam YW = `SBR_YW;
  localparam Z1W = 15;
  localparam Z2W = 15;
  localparam Z4W = 17;
  localparam CW = 17;
  localparam POW_LAT = 15;
  localparam TERMS = 2 * W;
  localparam TREE_LEV = clog2(TERMS);
  localparam SUMW = Z4W + TREE_LEV;
  localparam ACCW = 36;
  localparam XW = 27;
  localparam ZW = 28;
  localparam [4:0] LOG2N_MAX = 5'd16;
  localparam [31:0] W_WORD = W;
  localparam [CW-1:0] W_CNT = W_WORD[CW-1:0];

  // previous symbol per polarization
  reg [YW-1:0] prev_xi;
  reg [YW-1:0] prev_xq;
  reg [YW-1:0] prev_yi;
  reg [YW-1:0] prev_yq;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_xi <= {YW{1'b0}};
      prev_xq <= {YW{1'b0}};
      prev_yi <= {YW{1'b0}};
      prev_yq <= {YW{1'b0}};
    end else if (in_valid) begin
      prev_xi <= in_xi[(W-1)*YW+:YW];
      prev_xq <= in_xq[(W-1)*YW+:YW];
      prev_yi <= in_yi[(W-1)*YW+:YW];
      prev_yq <= in_yq[(W-1)*YW+:YW];
    end
  end

  // symbol count and lane mask
  reg armed;
  reg running;
  reg [CW-1:0] count;
  reg [CW-1:0] nsym;
  reg [3:0] shift;

  wire active_beat = in_valid && (armed || running);
  wire [CW-1:0] count_cur = armed ? {CW{1'b0}} : count;
  wire [CW-1:0] remain = nsym - count_cur;
  wire [CW-1:0] count_next = count_cur + W_CNT;
  wire last_beat = active_beat && (count_next >= nsym);
  wire [4:0] log2n_sat = (log2n > LOG2N_MAX) ? LOG2N_MAX : log2n;

  reg [W-1:0] mask;
  integer m;

  always @(*) begin
    for (m = 0; m < W; m = m + 1) begin
      mask[m] = active_beat && (m < remain);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed <= 1'b0;
      running <= 1'b0;
      count <= {CW{1'b0}};
      nsym <= {CW{1'b0}};
      shift <= 4'd0;
    end else if (go) begin
      armed <= 1'b1;
      running <= 1'b0;
      count <= {CW{1'b0}};
      nsym <= {{(CW - 1) {1'b0}}, 1'b1} << log2n_sat;
      shift <= (log2n_sat > 5'd7) ? log2n_sat[3:0] - 4'd7 : 4'd0;
    end else if (active_beat) begin
      armed <= 1'b0;
      running <= !last_beat;
      count <= count_next;
    end
  end

  // mask and last flag follow the power chain
  reg [W-1:0] mask_d[0:POW_LAT-1];
  reg last_d[0:POW_LAT-1];
  reg beat_d[0:POW_LAT-1];
  integer s;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (s = 0; s < POW_LAT; s = s + 1) begin
        mask_d[s] <= {W{1'b0}};
        last_d[s] <= 1'b0;
        beat_d[s] <= 1'b0;
      end
    end else if (go) begin
      for (s = 0; s < POW_LAT; s = s + 1) begin
        mask_d[s] <= {W{1'b0}};
        last_d[s] <= 1'b0;
        beat_d[s] <= 1'b0;
      end
    end else begin
      mask_d[0] <= mask;
      last_d[0] <= last_beat;
      beat_d[0] <= active_beat;
      for (s = 1; s < POW_LAT; s = s + 1) begin
        mask_d[s] <= mask_d[s-1];
        last_d[s] <= last_d[s-1];
        beat_d[s] <= beat_d[s-1];
      end
    end
  end

  // differential fourth power per lane
  wire [TERMS*Z4W-1:0] terms_re;
  wire [TERMS*Z4W-1:0] terms_im;

  genvar k;
  genvar pol;
  generate
    for (pol = 0; pol < 2; pol = pol + 1) begin : g_pol
      wire [W*YW-1:0] src_i = (pol == 0) ? in_xi : in_yi;
      wire [W*YW-1:0] src_q = (pol == 0) ? in_xq : in_yq;
      wire [YW-1:0] prev_i = (pol == 0) ? prev_xi : prev_yi;
      wire [YW-1:0] prev_q = (pol == 0) ? prev_xq : prev_yq;
      for (k = 0; k < W; k = k + 1) begin : g_lane
        wire signed [YW-1:0] cur_i = src_i[k*YW+:YW];
        wire signed [YW-1:0] cur_q = src_q[k*YW+:YW];
        wire signed [YW-1:0] old_i;
        wire signed [YW-1:0] old_q;
        wire signed [YW:0] old_q_neg;
        wire signed [Z1W-1:0] z1_re;
        wire signed [Z1W-1:0] z1_im;
        wire signed [Z2W-1:0] z2_re;
        wire signed [Z2W-1:0] z2_im;
        wire signed [Z4W-1:0] z4_re;
        wire signed [Z4W-1:0] z4_im;
        if (k == 0) begin : g_first
          assign old_i = prev_i;
          assign old_q = prev_q;
        end else begin : g_next
          assign old_i = src_i[(k-1)*YW+:YW];
          assign old_q = src_q[(k-1)*YW+:YW];
        end
        assign old_q_neg = -{old_q[YW-1], old_q};

        sbr_cmul #(
            .AW(YW),
            .BW(YW + 1),
            .OW(Z1W),
            .SHIFT(6)
        ) u_z1 (
            .clk(clk),
            .a_re(cur_i),
            .a_im(cur_q),
            .b_re({old_i[YW-1], old_i}),
            .b_im(old_q_neg),
            .p_re(z1_re),
            .p_im(z1_im)
        );

        sbr_cmul #(
            .AW(Z1W),
            .BW(Z1W),
            .OW(Z2W),
            .SHIFT(12)
        ) u_z2 (
            .clk(clk),
            .a_re(z1_re),
            .a_im(z1_im),
            .b_re(z1_re),
            .b_im(z1_im),
            .p_re(z2_re),
            .p_im(z2_im)
        );

        sbr_cmul #(
            .AW(Z2W),
            .BW(Z2W),
            .OW(Z4W),
            .SHIFT(12)
        ) u_z4 (
            .clk(clk),
            .a_re(z2_re),
            .a_im(z2_im),
            .b_re(z2_re),
            .b_im(z2_im),
            .p_re(z4_re),
            .p_im(z4_im)
        );

        assign terms_re[(pol*W+k)*Z4W+:Z4W] = mask_d[POW_LAT-1][k] ? z4_re : {Z4W{1'b0}};
        assign terms_im[(pol*W+k)*Z4W+:Z4W] = mask_d[POW_LAT-1][k] ? z4_im : {Z4W{1'b0}};
      end
    end
  endgenerate

  // lane sums
  wire signed [SUMW-1:0] sum_re;
  wire signed [SUMW-1:0] sum_im;

  sbr_foe_sum #(
      .N (TERMS),
      .IW(Z4W),
      .OW(SUMW)
  ) u_sum_re (
      .clk  (clk),
      .terms(terms_re),
      .sum  (sum_re)
  );

  sbr_foe_sum #(
      .N (TERMS),
      .IW(Z4W),
      .OW(SUMW)
  ) u_sum_im (
      .clk  (clk),
      .terms(terms_im),
      .sum  (sum_im)
  );

  reg tree_beat[0:TREE_LEV-1];
  reg tree_last[0:TREE_LEV-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (s = 0; s < TREE_LEV; s = s + 1) begin
        tree_beat[s] <= 1'b0;
        tree_last[s] <= 1'b0;
      end
    end else if (go) begin
      for (s = 0; s < TREE_LEV; s = s + 1) begin
        tree_beat[s] <= 1'b0;
        tree_last[s] <= 1'b0;
      end
    end else begin
      tree_beat[0] <= beat_d[POW_LAT-1];
      tree_last[0] <= last_d[POW_LAT-1];
      for (s = 1; s < TREE_LEV; s = s + 1) begin
        tree_beat[s] <= tree_beat[s-1];
        tree_last[s] <= tree_last[s-1];
      end
    end
  end

  // accumulation
  reg signed [ACCW-1:0] acc_re;
  reg signed [ACCW-1:0] acc_im;
  reg final_q;
  reg cordic_armed;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_re <= {ACCW{1'b0}};
      acc_im <= {ACCW{1'b0}};
      final_q <= 1'b0;
    end else if (go) begin
      acc_re <= {ACCW{1'b0}};
      acc_im <= {ACCW{1'b0}};
      final_q <= 1'b0;
    end else begin
      if (tree_beat[TREE_LEV-1]) begin
        acc_re <= acc_re + {{(ACCW - SUMW) {sum_re[SUMW-1]}}, sum_re};
        acc_im <= acc_im + {{(ACCW - SUMW) {sum_im[SUMW-1]}}, sum_im};
      end
      final_q <= tree_last[TREE_LEV-1];
    end
  end

  // angle of the sum
  wire signed [ACCW-1:0] scaled_re = acc_re >>> shift;
  wire signed [ACCW-1:0] scaled_im = acc_im >>> shift;
  wire cordic_valid;
  wire signed [ZW-1:0] cordic_z;

  sbr_foe_cordic #(
      .XW  (XW),
      .ZW  (ZW),
      .ITER(16)
  ) u_cordic (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(final_q),
      .in_x(scaled_re[XW-1:0]),
      .in_y(scaled_im[XW-1:0]),
      .out_valid(cordic_valid),
      .out_z(cordic_z)
  );

  reg busy_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cordic_armed <= 1'b0;
      busy_q <= 1'b0;
    end else if (go) begin
      cordic_armed <= 1'b0;
      busy_q <= 1'b1;
    end else if (final_q) begin
      cordic_armed <= 1'b1;
    end else if (cordic_valid && cordic_armed) begin
      cordic_armed <= 1'b0;
      busy_q <= 1'b0;
    end
  end

  wire signed [ZW-1:0] quarter_z = cordic_z >>> 2;
  wire unused_bits = &{1'b0, quarter_z[ZW-1:`SBR_FREQ_W], scaled_re[ACCW-1:XW], scaled_im[ACCW-1:XW]};

  assign est_valid = cordic_valid && cordic_armed;
  assign est_freq = quarter_z[`SBR_FREQ_W-1:0];
  assign busy = busy_q;

endmodule
