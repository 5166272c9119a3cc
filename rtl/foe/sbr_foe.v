`include "sbr_defs.vh"

module sbr_foe #(
    parameter P = 8
) (
    input clk,
    input rst_n,

    // input beats
    input eq_valid,
    input [`SBR_IDXW-1:0] eq_index,
    input [(P+1)*`SBR_YW-1:0] eq_xi,
    input [(P+1)*`SBR_YW-1:0] eq_xq,
    input [(P+1)*`SBR_YW-1:0] eq_yi,
    input [(P+1)*`SBR_YW-1:0] eq_yq,

    // carrier phase for fine tracking
    input cpr_phase_valid,
    input [`SBR_PHW-1:0] cpr_phase_x,
    input [`SBR_PHW-1:0] cpr_phase_y,

    // sequencer and configuration
    input seq_foe_go,
    input seq_foe_fine_en,
    input [4:0] ctl_foe_log2n,
    input [`SBR_SHIFT_W-1:0] ctl_foe_fine_shift,

    // output beats
    output foe_valid,
    output [`SBR_IDXW-1:0] foe_index,
    output [(P+1)*`SBR_YW-1:0] foe_xi,
    output [(P+1)*`SBR_YW-1:0] foe_xq,
    output [(P+1)*`SBR_YW-1:0] foe_yi,
    output [(P+1)*`SBR_YW-1:0] foe_yq,
    output [(P+1)*`SBR_PHW-1:0] foe_phase,

    // status
    output [`SBR_FREQ_W-1:0] foe_sts_freq,
    output foe_sts_coarse_done
);

  localparam W = P + 1;
  localparam YW = `SBR_YW;
  localparam PHW = `SBR_PHW;
  localparam FW = `SBR_FREQ_W;
  localparam IDXW = `SBR_IDXW;
  localparam LAT = 7;
  localparam SC_LAT = 2;
  localparam EW = PHW + 1;
  // report spacing of the carrier phase unit is 32 * 2^REPORT_LOG2 symbols
  localparam REPORT_LOG2 = (P >= 64) ? 2 : ((P >= 32) ? 1 : 0);

  // frequency word
  reg [FW-1:0] freq;
  reg coarse_done;
  wire est_valid;
  wire [FW-1:0] est_freq;
  wire est_busy;

  sbr_foe_est #(
      .P(P)
  ) u_est (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(eq_valid),
      .in_xi(eq_xi),
      .in_xq(eq_xq),
      .in_yi(eq_yi),
      .in_yq(eq_yq),
      .go(seq_foe_go),
      .log2n(ctl_foe_log2n),
      .est_valid(est_valid),
      .est_freq(est_freq),
      .busy(est_busy)
  );

  // fine tracking
  reg [PHW-1:0] prev_phase_x;
  reg [PHW-1:0] prev_phase_y;
  reg have_prev;
  reg fine_valid_s1;
  reg signed [EW-1:0] fine_err_s1;

  wire [PHW-1:0] diff_x = cpr_phase_x - prev_phase_x;
  wire [PHW-1:0] diff_y = cpr_phase_y - prev_phase_y;
  wire signed [EW-1:0] fine_err = {diff_x[PHW-1], diff_x} + {diff_y[PHW-1], diff_y};
  wire fine_take = cpr_phase_valid && seq_foe_fine_en && !est_busy && !seq_foe_go;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_phase_x <= {PHW{1'b0}};
      prev_phase_y <= {PHW{1'b0}};
      have_prev <= 1'b0;
      fine_valid_s1 <= 1'b0;
      fine_err_s1 <= {EW{1'b0}};
    end else begin
      fine_valid_s1 <= 1'b0;
      if (!seq_foe_fine_en || est_busy || seq_foe_go) begin
        have_prev <= 1'b0;
      end else if (fine_take) begin
        prev_phase_x <= cpr_phase_x;
        prev_phase_y <= cpr_phase_y;
        have_prev <= 1'b1;
        fine_valid_s1 <= have_prev;
        fine_err_s1 <= fine_err;
      end
    end
  end

  wire signed [FW-1:0] fine_err_wide = {{(FW - EW) {fine_err_s1[EW-1]}}, fine_err_s1};
  wire signed [FW-1:0] fine_step = (fine_err_wide <<< (2 - REPORT_LOG2)) >>> ctl_foe_fine_shift;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freq <= {FW{1'b0}};
      coarse_done <= 1'b0;
    end else if (seq_foe_go) begin
      coarse_done <= 1'b0;
    end else if (est_valid) begin
      freq <= est_freq;
      coarse_done <= 1'b1;
    end else if (fine_valid_s1 && !est_busy) begin
      freq <= freq + fine_step;
    end
  end

  // lane offsets m * freq, split as (m mod 8) and (m div 8) to keep one add per stage
  reg [FW-1:0] off_lo[0:W];
  reg [FW-1:0] off_hi[0:W];
  reg [FW-1:0] off[0:W];

  genvar k;
  generate
    for (k = 0; k <= W; k = k + 1) begin : g_off
      localparam [FW-1:0] LO = k % 8;
      localparam [FW-1:0] HI = (k / 8) * 8;
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          off_lo[k] <= {FW{1'b0}};
          off_hi[k] <= {FW{1'b0}};
          off[k] <= {FW{1'b0}};
        end else begin
          off_lo[k] <= freq * LO;
          off_hi[k] <= freq * HI;
          off[k] <= off_lo[k] + off_hi[k];
        end
      end
    end
  endgenerate

  // base phase, advanced by W * freq per beat
  reg [FW-1:0] base;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base <= {FW{1'b0}};
    end else if (eq_valid) begin
      base <= base + off[W];
    end
  end

  // input delay to meet the table output
  reg [W*YW-1:0] xi_d[0:SC_LAT-1];
  reg [W*YW-1:0] xq_d[0:SC_LAT-1];
  reg [W*YW-1:0] yi_d[0:SC_LAT-1];
  reg [W*YW-1:0] yq_d[0:SC_LAT-1];
  integer s;

  always @(posedge clk) begin
    xi_d[0] <= eq_xi;
    xq_d[0] <= eq_xq;
    yi_d[0] <= eq_yi;
    yq_d[0] <= eq_yq;
    for (s = 1; s < SC_LAT; s = s + 1) begin
      xi_d[s] <= xi_d[s-1];
      xq_d[s] <= xq_d[s-1];
      yi_d[s] <= yi_d[s-1];
      yq_d[s] <= yq_d[s-1];
    end
  end

  // lane phase, table and derotation
  wire [W*PHW-1:0] lane_phase;

  generate
    for (k = 0; k < W; k = k + 1) begin : g_lane
      wire [FW-1:0] phase_full = base + off[k];
      wire signed [YW-1:0] cos_val;
      wire signed [YW-1:0] sin_val;
      wire signed [YW:0] sin_neg = -{sin_val[YW-1], sin_val};
      wire unused_fraction = &{1'b0, phase_full[FW-PHW-1:0]};

      assign lane_phase[k*PHW+:PHW] = phase_full[FW-1:FW-PHW];

      sbr_sincos u_sincos (
          .clk(clk),
          .phase(phase_full[FW-1:FW-PHW]),
          .cos_out(cos_val),
          .sin_out(sin_val)
      );

      sbr_cmul #(
          .AW(YW),
          .BW(YW + 1),
          .OW(YW),
          .SHIFT(11)
      ) u_rot_x (
          .clk(clk),
          .a_re(xi_d[SC_LAT-1][k*YW+:YW]),
          .a_im(xq_d[SC_LAT-1][k*YW+:YW]),
          .b_re({cos_val[YW-1], cos_val}),
          .b_im(sin_neg),
          .p_re(foe_xi[k*YW+:YW]),
          .p_im(foe_xq[k*YW+:YW])
      );

      sbr_cmul #(
          .AW(YW),
          .BW(YW + 1),
          .OW(YW),
          .SHIFT(11)
      ) u_rot_y (
          .clk(clk),
          .a_re(yi_d[SC_LAT-1][k*YW+:YW]),
          .a_im(yq_d[SC_LAT-1][k*YW+:YW]),
          .b_re({cos_val[YW-1], cos_val}),
          .b_im(sin_neg),
          .p_re(foe_yi[k*YW+:YW]),
          .p_im(foe_yq[k*YW+:YW])
      );
    end
  endgenerate

  // tags and phases follow the datapath
  reg valid_d[0:LAT-1];
  reg [IDXW-1:0] index_d[0:LAT-1];
  reg [W*PHW-1:0] phase_d[0:LAT-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (s = 0; s < LAT; s = s + 1) begin
        valid_d[s] <= 1'b0;
      end
    end else begin
      valid_d[0] <= eq_valid;
      for (s = 1; s < LAT; s = s + 1) begin
        valid_d[s] <= valid_d[s-1];
      end
    end
  end

  always @(posedge clk) begin
    index_d[0] <= eq_index;
    phase_d[0] <= lane_phase;
    for (s = 1; s < LAT; s = s + 1) begin
      index_d[s] <= index_d[s-1];
      phase_d[s] <= phase_d[s-1];
    end
  end

  assign foe_valid = valid_d[LAT-1];
  assign foe_index = index_d[LAT-1];
  assign foe_phase = phase_d[LAT-1];
  assign foe_sts_freq = freq;
  assign foe_sts_coarse_done = coarse_done;

endmodule
