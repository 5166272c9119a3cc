`include "sbr_defs.vh"

module sbr_tr #(
    parameter P = 8,
    parameter VARIANT = 0
) (
    input clk,
    input rst_n,

    // input stream, 2P samples per lane
    input tr_in_valid,
    input [2*P*`SBR_SW-1:0] tr_in_xi,
    input [2*P*`SBR_SW-1:0] tr_in_xq,
    input [2*P*`SBR_SW-1:0] tr_in_yi,
    input [2*P*`SBR_SW-1:0] tr_in_yq,

    // configuration
    input [`SBR_SHIFT_W-1:0] ctl_tr_kp,
    input [`SBR_SHIFT_W-1:0] ctl_tr_ki,
    input seq_tr_en,
    input [`SBR_CD_W-1:0] ctl_cd_target,

    // output beats, 2W samples per lane
    output tr_valid,
    output [`SBR_IDXW-1:0] tr_index,
    output [2*(P+1)*`SBR_SW-1:0] tr_xi,
    output [2*(P+1)*`SBR_SW-1:0] tr_xq,
    output [2*(P+1)*`SBR_SW-1:0] tr_yi,
    output [2*(P+1)*`SBR_SW-1:0] tr_yq,

    // clock tone
    output tr_tone_valid,
    output [`SBR_TONE_W-1:0] tr_tone_mag,

    // status
    output tr_sts_lock,
    output [`SBR_FREQ_W-1:0] tr_sts_freq
);

  localparam SW = `SBR_SW;
  localparam NS = 2 * P;
  localparam NI = 2 * P + 2;
  localparam NWIN = 2 * P + 8;
  localparam BW = SW * NS;
  localparam IW = SW * NI;
  localparam MW = 18;
  localparam [MW-1:0] MAG_MAX = 18'd65535;

  // input blocks, zero before reset and while valid is low
  wire [  4*BW-1:0] in_all = {tr_in_yq, tr_in_yi, tr_in_xq, tr_in_xi};
  reg  [  4*BW-1:0] in_s1;
  reg  [  4*BW-1:0] in_s2;
  reg  [  4*BW-1:0] in_s3;
  reg  [4*2*SW-1:0] tail_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_s1 <= {(4 * BW) {1'b0}};
    end else begin
      in_s1 <= tr_in_valid ? in_all : {(4 * BW) {1'b0}};
    end
  end

  genvar c;
  generate
    for (c = 0; c < 4; c = c + 1) begin : g_tail
      always @(posedge clk) begin
        tail_s4[2*SW*c+:2*SW] <= in_s3[BW*c+BW-2*SW+:2*SW];
      end
    end
  endgenerate

  always @(posedge clk) begin
    in_s2 <= in_s1;
    in_s3 <= in_s2;
  end

  // nco
  wire signed [15:0] freq;
  wire nco_valid;
  wire [1:0] nco_count;
  wire [2*NI-1:0] nco_offset;
  wire [10*NI-1:0] nco_mu;

  sbr_tr_nco #(
      .P(P)
  ) u_nco (
      .clk       (clk),
      .rst_n     (rst_n),
      .freq      (freq),
      .nco_valid (nco_valid),
      .nco_count (nco_count),
      .nco_offset(nco_offset),
      .nco_mu    (nco_mu)
  );

  wire [2*NI-1:0] offset_s4;
  wire [10*NI-1:0] mu1_s5;
  wire [10*NI-1:0] mu2_s5;
  wire [10*NI-1:0] mu3_s5;
  wire [NI-1:0] lane_on_s6;
  wire interp_valid;
  wire [1:0] interp_count;

  sbr_tr_mupow #(
      .P(P)
  ) u_mupow (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (nco_valid),
      .in_count (nco_count),
      .in_offset(nco_offset),
      .in_mu    (nco_mu),
      .offset   (offset_s4),
      .mu1      (mu1_s5),
      .mu2      (mu2_s5),
      .mu3      (mu3_s5),
      .lane_on  (lane_on_s6),
      .out_valid(interp_valid),
      .out_count(interp_count)
  );

  // interpolators, one per lane
  wire [4*IW-1:0] interp;

  generate
    for (c = 0; c < 4; c = c + 1) begin : g_farrow
      wire [SW*NWIN-1:0] win = {in_s2[BW*c+:6*SW], in_s3[BW*c+:BW], tail_s4[2*SW*c+:2*SW]};

      sbr_tr_farrow #(
          .P(P)
      ) u_farrow (
          .clk    (clk),
          .win    (win),
          .offset (offset_s4),
          .mu1    (mu1_s5),
          .mu2    (mu2_s5),
          .mu3    (mu3_s5),
          .lane_on(lane_on_s6),
          .interp (interp[IW*c+:IW])
      );
    end
  endgenerate

  // clock tone
  wire loop_valid;
  wire signed [13:0] loop_re;
  wire signed [13:0] loop_im;
  wire loop_half;
  wire sub_valid;
  wire signed [15:0] sub_re;
  wire signed [15:0] sub_im;

  sbr_tr_ted #(
      .P      (P),
      .VARIANT(VARIANT)
  ) u_ted (
      .clk          (clk),
      .rst_n        (rst_n),
      .ctl_cd_target(ctl_cd_target),
      .seq_tr_en    (seq_tr_en),
      .in_valid  (interp_valid),
      .in_count  (interp_count),
      .in_xi     (interp[0+:IW]),
      .in_xq     (interp[IW+:IW]),
      .in_yi     (interp[2*IW+:IW]),
      .in_yq     (interp[3*IW+:IW]),
      .loop_valid(loop_valid),
      .loop_re   (loop_re),
      .loop_im   (loop_im),
      .loop_half (loop_half),
      .sub_valid (sub_valid),
      .sub_re    (sub_re),
      .sub_im    (sub_im)
  );

  wire err_valid;
  wire signed [15:0] err;
  wire [15:0] loop_mag;

  sbr_tr_cordic #(
      .IW    (14),
      .STAGES(3)
  ) u_loop_angle (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (loop_valid),
      .in_x     (loop_re),
      .in_y     (loop_im),
      .out_valid(err_valid),
      .out_angle(err),
      .out_mag  (loop_mag)
  );

  // the mode follows its tone through the angle pipeline
  reg [3:0] half_pipe;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      half_pipe <= 4'd0;
    end else begin
      half_pipe <= {half_pipe[2:0], loop_half};
    end
  end

  wire mag_valid;
  wire signed [15:0] mag_angle;
  wire [MW-1:0] mag;

  sbr_tr_cordic #(
      .IW    (16),
      .STAGES(4)
  ) u_tone_mag (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (sub_valid),
      .in_x     (sub_re),
      .in_y     (sub_im),
      .out_valid(mag_valid),
      .out_angle(mag_angle),
      .out_mag  (mag)
  );

  reg tone_valid_r;
  reg [`SBR_TONE_W-1:0] tone_mag_r;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tone_valid_r <= 1'b0;
      tone_mag_r   <= {`SBR_TONE_W{1'b0}};
    end else begin
      tone_valid_r <= mag_valid;
      if (mag_valid) begin
        tone_mag_r <= (mag > MAG_MAX) ? MAG_MAX[`SBR_TONE_W-1:0] : mag[`SBR_TONE_W-1:0];
      end
    end
  end

  // loop filter
  sbr_tr_lf #(
      .P(P)
  ) u_lf (
      .clk      (clk),
      .rst_n    (rst_n),
      .enable   (seq_tr_en),
      .kp       (ctl_tr_kp),
      .ki       (ctl_tr_ki),
      .err_valid(err_valid),
      .err      (err),
      .err_half (half_pipe[3]),
      .freq     (freq),
      .integ    (tr_sts_freq),
      .lock     (tr_sts_lock)
  );

  // elastic buffer
  wire [7:0] eb_fill;
  wire [7:0] eb_write_count;
  wire eb_emit;

  sbr_tr_eb #(
      .P(P)
  ) u_eb (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (interp_valid),
      .in_count   (interp_count),
      .in_xi      (interp[0+:IW]),
      .in_xq      (interp[IW+:IW]),
      .in_yi      (interp[2*IW+:IW]),
      .in_yq      (interp[3*IW+:IW]),
      .out_valid  (tr_valid),
      .out_index  (tr_index),
      .out_xi     (tr_xi),
      .out_xq     (tr_xq),
      .out_yi     (tr_yi),
      .out_yq     (tr_yq),
      .fill       (eb_fill),
      .write_count(eb_write_count),
      .emit       (eb_emit)
  );

  wire unused_side = &{1'b0, loop_mag, mag_angle, eb_fill, eb_write_count, eb_emit};

  assign tr_tone_valid = tone_valid_r;
  assign tr_tone_mag   = tone_mag_r;

endmodule
