`include "sbr_defs.vh"

module sbr_tr_det #(
    parameter P = 8,
    parameter VARIANT = 0
) (
    input clk,
    input rst_n,

    // interpolants, as seen by the summed tone
    input [`SBR_SW*(2*P+2)-1:0] in_xi,
    input [`SBR_SW*(2*P+2)-1:0] in_xq,
    input [`SBR_SW*(2*P+2)-1:0] in_yi,
    input [`SBR_SW*(2*P+2)-1:0] in_yq,

    // last interpolant of the previous block, 8 bits per component
    input [4*8-1:0] in_last,

    // power and lag products of the summed tone, odd lanes negated
    input [17*4*(2*P+2)-1:0] in_rprod,
    input [17*4*(2*P+2)-1:0] in_qprod,

    // lagged cross products of the campus detector
    input [17*8*(2*P+2)-1:0] in_rcross,
    input [17*8*(2*P+2)-1:0] in_qcross,

    // loop block framing of the summed tone
    input sum_valid,
    input sum_first,
    input block_done,

    // lag of the last block of the loop block is odd, with block_done
    input block_odd,

    // determinant of the loop block, scaled for the loop angle
    output out_valid,
    output signed [13:0] out_re,
    output signed [13:0] out_im,

    output mode
);

  localparam SW = `SBR_SW;
  localparam NI = 2 * P + 2;
  localparam DW = 8;
  localparam PW = 17;
  localparam TW = 18;
  localparam DEEP = (P > 32) ? 1 : 0;
  localparam AW = 28;
  localparam NV = 8;
  localparam NW = 11;
  localparam SMAX = AW - NW;
  localparam SHW = 5;
  localparam XW = NW + 1;
  localparam DTW = 25;
  localparam UW = 12;
  localparam PRW = 25;
  localparam CW = 32;
  localparam VW = CW + 4;
  localparam WINW = 5;

  localparam CAMPUS = (VARIANT != 0);

  // sum channels: rxx ryy rxy.re rxy.im qxx qyy qxy.re qxy.im
  localparam NT_AUTO = 2 * NI;
  localparam NT_R = CAMPUS ? 4 * NI : NI;
  localparam NT_Q = CAMPUS ? 4 * NI : NI + 1;

  wire [4*SW*NI-1:0] comps = {in_yq, in_yi, in_xq, in_xi};

  wire [4*DW-1:0] last = in_last;

  genvar c;
  genvar j;

  // cross products, odd lanes negated through x
  wire [TW*NT_R-1:0] rxy_re_terms;
  wire [TW*NT_R-1:0] rxy_im_terms;
  wire [TW*NT_Q-1:0] qxy_re_terms;
  wire [TW*NT_Q-1:0] qxy_im_terms;

  generate
    if (CAMPUS) begin : g_cross_lagged
      wire unused_plain = &{1'b0, comps, last};

      for (j = 0; j < 4 * NI; j = j + 1) begin : g_term
        wire [PW-1:0] rre = in_rcross[PW*j+:PW];
        wire [PW-1:0] rim = in_rcross[PW*(4*NI+j)+:PW];
        wire [PW-1:0] qre = in_qcross[PW*j+:PW];
        wire [PW-1:0] qim = in_qcross[PW*(4*NI+j)+:PW];

        assign rxy_re_terms[TW*j+:TW] = {rre[PW-1], rre};
        assign rxy_im_terms[TW*j+:TW] = {rim[PW-1], rim};
        assign qxy_re_terms[TW*j+:TW] = {qre[PW-1], qre};
        assign qxy_im_terms[TW*j+:TW] = {qim[PW-1], qim};
      end
    end else begin : g_cross_plain
      wire unused_lagged = &{1'b0, in_rcross, in_qcross};
      reg [TW*NT_R-1:0] rxy_re_s8;
      reg [TW*NT_R-1:0] rxy_im_s8;
      reg [TW*NT_Q-1:0] qxy_re_s8;
      reg [TW*NT_Q-1:0] qxy_im_s8;

      wire signed [DW-1:0] prev_xi = last[0+:DW];
      wire signed [DW-1:0] prev_xq = last[DW+:DW];
      wire signed [DW-1:0] prev_yi = last[2*DW+:DW];
      wire signed [DW-1:0] prev_yq = last[3*DW+:DW];
      wire signed [DW-1:0] first_yi = comps[SW*(NI*2)+SW-DW+:DW];
      wire signed [DW-1:0] first_yq = comps[SW*(NI*3)+SW-DW+:DW];

      // -x_-1 conj(y_0), the pair that straddles the blocks
      wire signed [TW-1:0] edge_re = -(prev_xi * first_yi) - (prev_xq * first_yq);
      wire signed [TW-1:0] edge_im = (prev_xi * first_yq) - (prev_xq * first_yi);

      always @(posedge clk) begin
        qxy_re_s8[TW*NI+:TW] <= edge_re;
        qxy_im_s8[TW*NI+:TW] <= edge_im;
      end

      for (j = 0; j < NI; j = j + 1) begin : g_lane
        wire signed [DW-1:0] xi = comps[SW*j+SW-DW+:DW];
        wire signed [DW-1:0] xq = comps[SW*(NI+j)+SW-DW+:DW];
        wire signed [DW-1:0] yi = comps[SW*(2*NI+j)+SW-DW+:DW];
        wire signed [DW-1:0] yq = comps[SW*(3*NI+j)+SW-DW+:DW];
        wire unused_lsb = &{1'b0, comps[SW*j+:SW-DW], comps[SW*(NI+j)+:SW-DW],
                            comps[SW*(2*NI+j)+:SW-DW], comps[SW*(3*NI+j)+:SW-DW]};
        wire signed [DW:0] xi_ext = {xi[DW-1], xi};
        wire signed [DW:0] xq_ext = {xq[DW-1], xq};
        wire signed [DW:0] xi_s = (j % 2 == 1) ? -xi_ext : xi_ext;
        wire signed [DW:0] xq_s = (j % 2 == 1) ? -xq_ext : xq_ext;

        // y_(j+1) - y_(j-1), zero past the last lane
        wire signed [DW-1:0] yi_next;
        wire signed [DW-1:0] yq_next;
        wire signed [DW-1:0] yi_prev;
        wire signed [DW-1:0] yq_prev;

        if (j < NI - 1) begin : g_next
          assign yi_next = comps[SW*(2*NI+j+1)+SW-DW+:DW];
          assign yq_next = comps[SW*(3*NI+j+1)+SW-DW+:DW];
        end else begin : g_next_none
          assign yi_next = {DW{1'b0}};
          assign yq_next = {DW{1'b0}};
        end

        if (j > 0) begin : g_prev
          assign yi_prev = comps[SW*(2*NI+j-1)+SW-DW+:DW];
          assign yq_prev = comps[SW*(3*NI+j-1)+SW-DW+:DW];
        end else begin : g_prev_last
          assign yi_prev = prev_yi;
          assign yq_prev = prev_yq;
        end

        wire signed [DW:0] wi = {yi_next[DW-1], yi_next} - {yi_prev[DW-1], yi_prev};
        wire signed [DW:0] wq = {yq_next[DW-1], yq_next} - {yq_prev[DW-1], yq_prev};

        always @(posedge clk) begin
          rxy_re_s8[TW*j+:TW] <= xi_s * yi + xq_s * yq;
          rxy_im_s8[TW*j+:TW] <= xq_s * yi - xi_s * yq;
          qxy_re_s8[TW*j+:TW] <= xi_s * wi + xq_s * wq;
          qxy_im_s8[TW*j+:TW] <= xq_s * wi - xi_s * wq;
        end
      end

      assign rxy_re_terms = rxy_re_s8;
      assign rxy_im_terms = rxy_im_s8;
      assign qxy_re_terms = qxy_re_s8;
      assign qxy_im_terms = qxy_im_s8;
    end
  endgenerate

  // per polarization power and lag products, widened to one term width
  wire [TW*NT_AUTO-1:0] rxx_terms;
  wire [TW*NT_AUTO-1:0] ryy_terms;
  wire [TW*NT_AUTO-1:0] qxx_terms;
  wire [TW*NT_AUTO-1:0] qyy_terms;

  generate
    for (j = 0; j < NT_AUTO; j = j + 1) begin : g_auto
      wire [PW-1:0] rx = in_rprod[PW*j+:PW];
      wire [PW-1:0] ry = in_rprod[PW*(NT_AUTO+j)+:PW];
      assign rxx_terms[TW*j+:TW] = {rx[PW-1], rx};
      assign ryy_terms[TW*j+:TW] = {ry[PW-1], ry};
    end

    for (j = 0; j < 2 * (NI - 1); j = j + 1) begin : g_lag
      wire [PW-1:0] qx = in_qprod[PW*j+:PW];
      wire [PW-1:0] qy = in_qprod[PW*(2*(NI-1)+j)+:PW];
      assign qxx_terms[TW*j+:TW] = {qx[PW-1], qx};
      assign qyy_terms[TW*j+:TW] = {qy[PW-1], qy};
    end

    for (c = 0; c < 2; c = c + 1) begin : g_lag_edge
      wire [PW-1:0] qx = in_qprod[PW*(4*(NI-1)+c)+:PW];
      wire [PW-1:0] qy = in_qprod[PW*(4*(NI-1)+2+c)+:PW];
      assign qxx_terms[TW*(2*(NI-1)+c)+:TW] = {qx[PW-1], qx};
      assign qyy_terms[TW*(2*(NI-1)+c)+:TW] = {qy[PW-1], qy};
    end
  endgenerate

  // eight loop block sums
  wire [AW*NV-1:0] acc;

  sbr_tr_det_acc #(
      .N   (NT_AUTO),
      .IW  (TW),
      .AW  (AW),
      .DEEP(DEEP)
  ) u_rxx (
      .clk      (clk),
      .rst_n    (rst_n),
      .terms    (rxx_terms),
      .sum_valid(sum_valid),
      .sum_first(sum_first),
      .acc      (acc[0+:AW])
  );

  sbr_tr_det_acc #(
      .N   (NT_AUTO),
      .IW  (TW),
      .AW  (AW),
      .DEEP(DEEP)
  ) u_ryy (
      .clk      (clk),
      .rst_n    (rst_n),
      .terms    (ryy_terms),
      .sum_valid(sum_valid),
      .sum_first(sum_first),
      .acc      (acc[AW+:AW])
  );

  sbr_tr_det_acc #(
      .N   (NT_R),
      .IW  (TW),
      .AW  (AW),
      .DEEP(DEEP)
  ) u_rxy_re (
      .clk      (clk),
      .rst_n    (rst_n),
      .terms    (rxy_re_terms),
      .sum_valid(sum_valid),
      .sum_first(sum_first),
      .acc      (acc[2*AW+:AW])
  );

  sbr_tr_det_acc #(
      .N   (NT_R),
      .IW  (TW),
      .AW  (AW),
      .DEEP(DEEP)
  ) u_rxy_im (
      .clk      (clk),
      .rst_n    (rst_n),
      .terms    (rxy_im_terms),
      .sum_valid(sum_valid),
      .sum_first(sum_first),
      .acc      (acc[3*AW+:AW])
  );

  sbr_tr_det_acc #(
      .N   (NT_AUTO),
      .IW  (TW),
      .AW  (AW),
      .DEEP(DEEP)
  ) u_qxx (
      .clk      (clk),
      .rst_n    (rst_n),
      .terms    (qxx_terms),
      .sum_valid(sum_valid),
      .sum_first(sum_first),
      .acc      (acc[4*AW+:AW])
  );

  sbr_tr_det_acc #(
      .N   (NT_AUTO),
      .IW  (TW),
      .AW  (AW),
      .DEEP(DEEP)
  ) u_qyy (
      .clk      (clk),
      .rst_n    (rst_n),
      .terms    (qyy_terms),
      .sum_valid(sum_valid),
      .sum_first(sum_first),
      .acc      (acc[5*AW+:AW])
  );

  sbr_tr_det_acc #(
      .N   (NT_Q),
      .IW  (TW),
      .AW  (AW),
      .DEEP(DEEP)
  ) u_qxy_re (
      .clk      (clk),
      .rst_n    (rst_n),
      .terms    (qxy_re_terms),
      .sum_valid(sum_valid),
      .sum_first(sum_first),
      .acc      (acc[6*AW+:AW])
  );

  sbr_tr_det_acc #(
      .N   (NT_Q),
      .IW  (TW),
      .AW  (AW),
      .DEEP(DEEP)
  ) u_qxy_im (
      .clk      (clk),
      .rst_n    (rst_n),
      .terms    (qxy_im_terms),
      .sum_valid(sum_valid),
      .sum_first(sum_first),
      .acc      (acc[7*AW+:AW])
  );

  // common shift into 11 bits, the cross lag sums at half scale, and in campus the cross power
  // sums too, because they add both orders of each pair
  wire signed [AW-1:0] rxy_re_acc = acc[2*AW+:AW];
  wire signed [AW-1:0] rxy_im_acc = acc[3*AW+:AW];
  wire signed [AW-1:0] qxy_re_acc = acc[6*AW+:AW];
  wire signed [AW-1:0] qxy_im_acc = acc[7*AW+:AW];
  wire signed [AW-1:0] rxy_re_value = CAMPUS ? rxy_re_acc >>> 1 : rxy_re_acc;
  wire signed [AW-1:0] rxy_im_value = CAMPUS ? rxy_im_acc >>> 1 : rxy_im_acc;
  wire [AW*NV-1:0] values = {
    qxy_im_acc >>> 1, qxy_re_acc >>> 1, acc[4*AW+:2*AW], rxy_im_value, rxy_re_value, acc[0+:2*AW]
  };

  wire [SMAX:0] fits;
  genvar s;
  genvar i;
  generate
    for (s = 0; s <= SMAX; s = s + 1) begin : g_fit
      wire [NV-1:0] each;
      for (i = 0; i < NV; i = i + 1) begin : g_value
        wire [AW-NW-s:0] top = values[AW*i+NW-1+s+:AW-NW+1-s];
        assign each[i] = (top == {(AW - NW + 1 - s) {1'b0}}) || (top == {(AW - NW + 1 - s) {1'b1}});
      end
      assign fits[s] = &each;
    end
  endgenerate

  reg [SHW-1:0] shift;
  integer k;

  always @(*) begin
    shift = SMAX[SHW-1:0];
    for (k = SMAX; k >= 0; k = k - 1) begin
      if (fits[k]) begin
        shift = k[SHW-1:0];
      end
    end
  end

  reg [NW*NV-1:0] norm_s1;

  generate
    for (i = 0; i < NV; i = i + 1) begin : g_norm
      wire signed [AW-1:0] v = values[AW*i+:AW];
      wire signed [AW-1:0] shifted = v >>> shift;
      wire unused_top = &{1'b0, shifted[AW-1:NW]};

      always @(posedge clk) begin
        norm_s1[NW*i+:NW] <= shifted[NW-1:0];
      end
    end
  endgenerate

  // txx tyy and txy tyx products, and the trace
  wire signed [NW-1:0] n0 = norm_s1[0+:NW];
  wire signed [NW-1:0] n1 = norm_s1[NW+:NW];
  wire signed [NW-1:0] n2 = norm_s1[2*NW+:NW];
  wire signed [NW-1:0] n3 = norm_s1[3*NW+:NW];
  wire signed [NW-1:0] n4 = norm_s1[4*NW+:NW];
  wire signed [NW-1:0] n5 = norm_s1[5*NW+:NW];
  wire signed [NW-1:0] n6 = norm_s1[6*NW+:NW];
  wire signed [NW-1:0] n7 = norm_s1[7*NW+:NW];

  wire signed [XW-1:0] txy_re = {n2[NW-1], n2} - {n7[NW-1], n7};
  wire signed [XW-1:0] txy_im = {n3[NW-1], n3} + {n6[NW-1], n6};
  wire signed [XW-1:0] tyx_re = {n2[NW-1], n2} + {n7[NW-1], n7};
  wire signed [XW-1:0] tyx_im = {n6[NW-1], n6} - {n3[NW-1], n3};

  reg signed [2*NW-1:0] auto_s2[0:3];
  reg signed [2*XW-1:0] cross_s2[0:3];
  reg signed [XW-1:0] trace_re_s2;
  reg signed [XW-1:0] trace_im_s2;

  always @(posedge clk) begin
    auto_s2[0]  <= n0 * n1;
    auto_s2[1]  <= n4 * n5;
    auto_s2[2]  <= n0 * n5;
    auto_s2[3]  <= n4 * n1;
    cross_s2[0] <= txy_re * tyx_re;
    cross_s2[1] <= txy_im * tyx_im;
    cross_s2[2] <= txy_re * tyx_im;
    cross_s2[3] <= txy_im * tyx_re;
    trace_re_s2 <= {n0[NW-1], n0} + {n1[NW-1], n1};
    trace_im_s2 <= {n4[NW-1], n4} + {n5[NW-1], n5};
  end

  // determinant
  reg signed [DTW-1:0] det_re_s3;
  reg signed [DTW-1:0] det_im_s3;
  reg signed [XW-1:0] trace_re_s3;
  reg signed [XW-1:0] trace_im_s3;

  wire signed [DTW-1:0] auto_term[0:3];
  wire signed [DTW-1:0] cross_term[0:3];

  generate
    for (i = 0; i < 4; i = i + 1) begin : g_term
      assign auto_term[i]  = {{(DTW - 2 * NW) {auto_s2[i][2*NW-1]}}, auto_s2[i]};
      assign cross_term[i] = {{(DTW - 2 * XW) {cross_s2[i][2*XW-1]}}, cross_s2[i]};
    end
  endgenerate

  always @(posedge clk) begin
    det_re_s3   <= auto_term[0] - auto_term[1] - cross_term[0] + cross_term[1];
    det_im_s3   <= auto_term[2] + auto_term[3] - cross_term[2] - cross_term[3];
    trace_re_s3 <= trace_re_s2;
    trace_im_s3 <= trace_im_s2;
  end

  reg [2:0] valid_pipe;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe <= 3'd0;
    end else begin
      valid_pipe <= {valid_pipe[1:0], block_done};
    end
  end

  wire valid_s3 = valid_pipe[2];

  // turn of the determinant and the trace since the previous loop block
  wire signed [UW-1:0] det_u_re = det_re_s3[DTW-1:DTW-UW];
  wire signed [UW-1:0] det_u_im = det_im_s3[DTW-1:DTW-UW];
  reg signed [UW-1:0] det_prev_re;
  reg signed [UW-1:0] det_prev_im;
  reg signed [XW-1:0] trace_prev_re;
  reg signed [XW-1:0] trace_prev_im;
  reg turn_valid_s4;
  reg signed [PRW-1:0] det_turn_re_s4;
  reg signed [PRW-1:0] det_turn_im_s4;
  reg signed [PRW-1:0] trace_turn_re_s4;
  reg signed [PRW-1:0] trace_turn_im_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      det_prev_re   <= {UW{1'b0}};
      det_prev_im   <= {UW{1'b0}};
      trace_prev_re <= {XW{1'b0}};
      trace_prev_im <= {XW{1'b0}};
      turn_valid_s4 <= 1'b0;
    end else begin
      turn_valid_s4 <= valid_s3;
      if (valid_s3) begin
        det_prev_re   <= det_u_re;
        det_prev_im   <= det_u_im;
        trace_prev_re <= trace_re_s3;
        trace_prev_im <= trace_im_s3;
      end
    end
  end

  always @(posedge clk) begin
    det_turn_re_s4   <= det_u_re * det_prev_re + det_u_im * det_prev_im;
    det_turn_im_s4   <= det_u_im * det_prev_re - det_u_re * det_prev_im;
    trace_turn_re_s4 <= trace_re_s3 * trace_prev_re + trace_im_s3 * trace_prev_im;
    trace_turn_im_s4 <= trace_im_s3 * trace_prev_re - trace_re_s3 * trace_prev_im;
  end

  // window sums of the turns and of their magnitudes
  wire [PRW-1:0] det_turn_mag_re = det_turn_re_s4[PRW-1] ? ~det_turn_re_s4 : det_turn_re_s4;
  wire [PRW-1:0] det_turn_mag_im = det_turn_im_s4[PRW-1] ? ~det_turn_im_s4 : det_turn_im_s4;
  wire [PRW-1:0] trace_turn_mag_re = trace_turn_re_s4[PRW-1] ? ~trace_turn_re_s4 : trace_turn_re_s4;
  wire [PRW-1:0] trace_turn_mag_im = trace_turn_im_s4[PRW-1] ? ~trace_turn_im_s4 : trace_turn_im_s4;

  wire signed [CW-1:0] det_turn_re_ext = {{(CW - PRW) {det_turn_re_s4[PRW-1]}}, det_turn_re_s4};
  wire signed [CW-1:0] det_turn_im_ext = {{(CW - PRW) {det_turn_im_s4[PRW-1]}}, det_turn_im_s4};
  wire signed [CW-1:0] trace_turn_re_ext = {
    {(CW - PRW) {trace_turn_re_s4[PRW-1]}}, trace_turn_re_s4
  };
  wire signed [CW-1:0] trace_turn_im_ext = {
    {(CW - PRW) {trace_turn_im_s4[PRW-1]}}, trace_turn_im_s4
  };
  wire [CW-1:0] det_turn_mag = {{(CW - PRW) {1'b0}}, det_turn_mag_re} + {{(CW - PRW) {1'b0}}, det_turn_mag_im};
  wire [CW-1:0] trace_turn_mag = {{(CW - PRW) {1'b0}}, trace_turn_mag_re} + {{(CW - PRW) {1'b0}}, trace_turn_mag_im};

  reg [WINW-1:0] window_count;
  reg window_done;
  reg signed [CW-1:0] det_coh_re;
  reg signed [CW-1:0] det_coh_im;
  reg [CW-1:0] det_mag_sum;
  reg signed [CW-1:0] trace_coh_re;
  reg signed [CW-1:0] trace_coh_im;
  reg [CW-1:0] trace_mag_sum;

  wire window_first = (window_count == {WINW{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_count <= {WINW{1'b0}};
      window_done <= 1'b0;
      det_coh_re <= {CW{1'b0}};
      det_coh_im <= {CW{1'b0}};
      det_mag_sum <= {CW{1'b0}};
      trace_coh_re <= {CW{1'b0}};
      trace_coh_im <= {CW{1'b0}};
      trace_mag_sum <= {CW{1'b0}};
    end else begin
      window_done <= turn_valid_s4 && (window_count == {WINW{1'b1}});
      if (turn_valid_s4) begin
        window_count <= window_count + 1'b1;
        det_coh_re <= (window_first ? {CW{1'b0}} : det_coh_re) + det_turn_re_ext;
        det_coh_im <= (window_first ? {CW{1'b0}} : det_coh_im) + det_turn_im_ext;
        det_mag_sum <= (window_first ? {CW{1'b0}} : det_mag_sum) + det_turn_mag;
        trace_coh_re <= (window_first ? {CW{1'b0}} : trace_coh_re) + trace_turn_re_ext;
        trace_coh_im <= (window_first ? {CW{1'b0}} : trace_coh_im) + trace_turn_im_ext;
        trace_mag_sum <= (window_first ? {CW{1'b0}} : trace_mag_sum) + trace_turn_mag;
      end
    end
  end

  // window votes and the mode counter. the magnitudes are registered first,
  // because an add and a compare of 36 bits in series do not fit one cycle.
  wire [CW-1:0] det_coh_mag_re = det_coh_re[CW-1] ? ~det_coh_re : det_coh_re;
  wire [CW-1:0] det_coh_mag_im = det_coh_im[CW-1] ? ~det_coh_im : det_coh_im;
  wire [CW-1:0] trace_coh_mag_re = trace_coh_re[CW-1] ? ~trace_coh_re : trace_coh_re;
  wire [CW-1:0] trace_coh_mag_im = trace_coh_im[CW-1] ? ~trace_coh_im : trace_coh_im;
  wire [VW-1:0] trace_mag_ext = {{(VW - CW) {1'b0}}, trace_mag_sum};

  reg vote_valid;
  reg [VW-1:0] det_coh_mag;
  reg [VW-1:0] trace_coh_mag;
  reg [VW-1:0] det_mag_all;
  reg [VW-1:0] trace_mag_all;
  reg [VW-1:0] trace_mag_triple;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vote_valid <= 1'b0;
    end else begin
      vote_valid <= window_done;
    end
  end

  always @(posedge clk) begin
    det_coh_mag <= {{(VW - CW) {1'b0}}, det_coh_mag_re} + {{(VW - CW) {1'b0}}, det_coh_mag_im};
    trace_coh_mag <= {{(VW - CW) {1'b0}}, trace_coh_mag_re} + {{(VW - CW) {1'b0}}, trace_coh_mag_im};
    det_mag_all <= {{(VW - CW) {1'b0}}, det_mag_sum};
    trace_mag_all <= trace_mag_ext;
    trace_mag_triple <= {trace_mag_ext[VW-2:0], 1'b0} + trace_mag_ext;
  end

  wire vote_det = ({det_coh_mag[VW-2:0], 1'b0} >= det_mag_all)
      && ({trace_coh_mag[VW-4:0], 3'b000} < trace_mag_triple);
  wire vote_sum = ({trace_coh_mag[VW-2:0], 1'b0} >= trace_mag_all);

  reg [1:0] mode_count;
  reg mode_r;

  wire count_up = vote_det;
  wire count_down = !vote_det && (vote_sum || !mode_r);
  wire [1:0] count_next = (count_up && mode_count != 2'd3) ? mode_count + 2'd1 :
      (count_down && mode_count != 2'd0) ? mode_count - 2'd1 : mode_count;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_count <= 2'd0;
      mode_r <= 1'b0;
    end else if (vote_valid) begin
      mode_count <= count_next;
      if (count_next == 2'd3) begin
        mode_r <= 1'b1;
      end else if (count_next == 2'd0) begin
        mode_r <= 1'b0;
      end
    end
  end

  wire unused_det = &{1'b0, det_coh_mag[VW-1], trace_coh_mag[VW-1]};

  // an odd lag turns the determinant by a half turn, so campus negates it before the angle.
  // the turn tests above keep the value as formed.
  wire signed [DTW-1:0] angle_re;
  wire signed [DTW-1:0] angle_im;

  generate
    if (CAMPUS) begin : g_negate
      reg [2:0] odd_pipe;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          odd_pipe <= 3'd0;
        end else begin
          odd_pipe <= {odd_pipe[1:0], block_odd};
        end
      end

      assign angle_re = odd_pipe[2] ? -det_re_s3 : det_re_s3;
      assign angle_im = odd_pipe[2] ? -det_im_s3 : det_im_s3;
    end else begin : g_plain
      wire unused_odd = &{1'b0, block_odd};

      assign angle_re = det_re_s3;
      assign angle_im = det_im_s3;
    end
  endgenerate

  wire unused_low = &{1'b0, angle_re[10:0], angle_im[10:0]};

  assign out_valid = valid_s3;
  assign out_re = angle_re[DTW-1:11];
  assign out_im = angle_im[DTW-1:11];
  assign mode = mode_r;

endmodule
