module sbr_cpr_bps (
    input clk,
    input rst_n,

    // window symbols of both polarizations, combinational in cycle 0
    input in_valid,
    input [32*10-1:0] in_xi,
    input [32*10-1:0] in_xq,
    input [32*10-1:0] in_yi,
    input [32*10-1:0] in_yq,
    // offset of Y in coarse steps, 32 per turn, cycle 0
    input [4:0] in_offset,
    // modulation per symbol, one cycle later
    input [31:0] in_mod_s1,

    // shared estimate n, Y index and quadrant, own coarse winners, 12 cycles after the window
    output out_valid,
    output [5:0] out_index,
    output [5:0] out_index_y,
    output [1:0] out_quad_y,
    output [2:0] out_coarse_x,
    output [2:0] out_coarse_y
);

  localparam N = 32;
  localparam HW = 12;
  localparam KW = 9;
  localparam MW = 8;
  localparam DW = 2 * MW + 1;
  localparam TW = DW + 3;
  localparam SW = DW + 5;
  localparam JW = SW + 1;
  localparam PH = 8;
  localparam MOD_DELAY = 6;
  localparam OFFSET_DELAY = 6;

  // search constants
  function [2*KW-1:0] coarse_const;
    input [2:0] k;
    reg [KW-1:0] c;
    reg [KW-1:0] s;
    begin
      case (k[2] ? k[1:0] : ~k[1:0])
        2'd0: begin
          c = 9'd254;
          s = 9'd25;
        end
        2'd1: begin
          c = 9'd244;
          s = 9'd74;
        end
        2'd2: begin
          c = 9'd225;
          s = 9'd120;
        end
        default: begin
          c = 9'd197;
          s = 9'd162;
        end
      endcase
      coarse_const = {c, k[2] ? s : -s};
    end
  endfunction

  // fine offsets of 128 (2j - 7) from the coarse phase, amplitude 256
  function integer fine_cos;
    input [2:0] j;
    begin
      fine_cos = (j == 3'd0 || j == 3'd7) ? 255 : 256;
    end
  endfunction

  function integer fine_sin;
    input [2:0] j;
    integer mag;
    begin
      case (j[2] ? j[1:0] : ~j[1:0])
        2'd0: mag = 3;
        2'd1: mag = 9;
        2'd2: mag = 16;
        default: mag = 22;
      endcase
      fine_sin = j[2] ? mag : -mag;
    end
  endfunction

  reg [N-1:0] mod_d[2:MOD_DELAY + 1];
  reg [4:0] offset_d[1:OFFSET_DELAY];
  reg valid_d[1:11];
  integer d;

  always @(posedge clk) begin
    mod_d[2] <= in_mod_s1;
    for (d = 3; d <= MOD_DELAY + 1; d = d + 1) begin
      mod_d[d] <= mod_d[d-1];
    end
    offset_d[1] <= in_offset;
    for (d = 2; d <= OFFSET_DELAY; d = d + 1) begin
      offset_d[d] <= offset_d[d-1];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (d = 1; d <= 11; d = d + 1) begin
        valid_d[d] <= 1'b0;
      end
    end else begin
      valid_d[1] <= in_valid;
      for (d = 2; d <= 11; d = d + 1) begin
        valid_d[d] <= valid_d[d-1];
      end
    end
  end

  // coarse phases k in 0..7 of each polarization, partial sums in cycle 4, metrics in cycle 5
  wire [PH*N*HW-1:0] coarse_rot_xi_s1;
  wire [PH*N*HW-1:0] coarse_rot_xq_s1;
  wire [PH*N*HW-1:0] coarse_rot_yi_s1;
  wire [PH*N*HW-1:0] coarse_rot_yq_s1;
  wire [PH*4*TW-1:0] coarse_part_x_s4;
  wire [PH*4*TW-1:0] coarse_part_y_s4;
  wire [PH*SW-1:0] coarse_metric_x_s5;
  wire [PH*SW-1:0] coarse_metric_y_s5;

  genvar g;
  generate
    for (g = 0; g < PH; g = g + 1) begin : g_coarse
      localparam [2:0] PHASE = g;

      sbr_cpr_bps_phase #(
          .K(coarse_const(PHASE))
      ) u_coarse_x (
          .clk(clk),
          .in_i(in_xi),
          .in_q(in_xq),
          .in_mod_s1(in_mod_s1),
          .rot_i_s1(coarse_rot_xi_s1[g*N*HW+:N*HW]),
          .rot_q_s1(coarse_rot_xq_s1[g*N*HW+:N*HW]),
          .part_s4(coarse_part_x_s4[g*4*TW+:4*TW]),
          .metric_s5(coarse_metric_x_s5[g*SW+:SW])
      );

      sbr_cpr_bps_phase #(
          .K(coarse_const(PHASE))
      ) u_coarse_y (
          .clk(clk),
          .in_i(in_yi),
          .in_q(in_yq),
          .in_mod_s1(in_mod_s1),
          .rot_i_s1(coarse_rot_yi_s1[g*N*HW+:N*HW]),
          .rot_q_s1(coarse_rot_yq_s1[g*N*HW+:N*HW]),
          .part_s4(coarse_part_y_s4[g*4*TW+:4*TW]),
          .metric_s5(coarse_metric_y_s5[g*SW+:SW])
      );
    end
  endgenerate

  // rotated windows held until the coarse winner is known
  reg [PH*N*HW-1:0] coarse_rot_xi_d[2:6];
  reg [PH*N*HW-1:0] coarse_rot_xq_d[2:6];
  reg [PH*N*HW-1:0] coarse_rot_yi_d[2:6];
  reg [PH*N*HW-1:0] coarse_rot_yq_d[2:6];

  always @(posedge clk) begin
    coarse_rot_xi_d[2] <= coarse_rot_xi_s1;
    coarse_rot_xq_d[2] <= coarse_rot_xq_s1;
    coarse_rot_yi_d[2] <= coarse_rot_yi_s1;
    coarse_rot_yq_d[2] <= coarse_rot_yq_s1;
    for (d = 3; d <= 6; d = d + 1) begin
      coarse_rot_xi_d[d] <= coarse_rot_xi_d[d-1];
      coarse_rot_xq_d[d] <= coarse_rot_xq_d[d-1];
      coarse_rot_yi_d[d] <= coarse_rot_yi_d[d-1];
      coarse_rot_yq_d[d] <= coarse_rot_yq_d[d-1];
    end
  end

  // joint metrics: the eight partial sums of both polarizations in one adder
  function automatic [JW-1:0] joint_sum;
    input [4*TW-1:0] part_x;
    input [4*TW-1:0] part_y;
    integer q;
    begin
      joint_sum = {JW{1'b0}};
      for (q = 0; q < 4; q = q + 1) begin
        joint_sum = joint_sum + {3'b000, part_x[q*TW+:TW]} + {3'b000, part_y[q*TW+:TW]};
      end
    end
  endfunction

  // each X coarse phase is paired with the Y phase the offset names
  reg [PH*JW-1:0] coarse_joint_c;
  reg [PH*JW-1:0] coarse_joint_s5;
  reg [2:0] pair;
  integer c;

  always @(*) begin
    for (c = 0; c < PH; c = c + 1) begin
      pair = c[2:0] + offset_d[4][2:0];
      coarse_joint_c[c*JW+:JW] =
          joint_sum(coarse_part_x_s4[c*4*TW+:4*TW], coarse_part_y_s4[pair*4*TW+:4*TW]);
    end
  end

  always @(posedge clk) begin
    coarse_joint_s5 <= coarse_joint_c;
  end

  // smallest metric, lowest index on a tie
  // A compare tree that keeps the left operand on a tie picks the same index as a scan from
  // index 0 and puts three compares in the cycle instead of seven.
  function automatic [2:0] argmin;
    input [PH*JW-1:0] values;
    reg [4*JW-1:0] win_1;
    reg [3:0] sel_1;
    reg [2*JW-1:0] win_2;
    reg [3:0] index_2;
    reg sel_3;
    integer k;
    begin
      for (k = 0; k < 4; k = k + 1) begin
        sel_1[k] = values[(2*k+1)*JW+:JW] < values[2*k*JW+:JW];
        win_1[k*JW+:JW] = sel_1[k] ? values[(2*k+1)*JW+:JW] : values[2*k*JW+:JW];
      end

      for (k = 0; k < 2; k = k + 1) begin
        if (win_1[(2*k+1)*JW+:JW] < win_1[2*k*JW+:JW]) begin
          win_2[k*JW+:JW] = win_1[(2*k+1)*JW+:JW];
          index_2[k*2+:2] = {1'b1, sel_1[2*k+1]};
        end else begin
          win_2[k*JW+:JW] = win_1[2*k*JW+:JW];
          index_2[k*2+:2] = {1'b0, sel_1[2*k]};
        end
      end

      sel_3  = win_2[JW+:JW] < win_2[0+:JW];
      argmin = sel_3 ? {1'b1, index_2[3:2]} : {1'b0, index_2[1:0]};
    end
  endfunction

  function automatic [PH*JW-1:0] widen;
    input [PH*SW-1:0] values;
    integer i;
    begin
      for (i = 0; i < PH; i = i + 1) begin
        widen[i*JW+:JW] = {1'b0, values[i*SW+:SW]};
      end
    end
  endfunction

  // coarse winners, registered in cycle 6
  reg [2:0] coarse_best_s6;
  reg [2:0] coarse_x_s6;
  reg [2:0] coarse_y_s6;

  always @(posedge clk) begin
    coarse_best_s6 <= argmin(coarse_joint_s5);
    coarse_x_s6 <= argmin(widen(coarse_metric_x_s5));
    coarse_y_s6 <= argmin(widen(coarse_metric_y_s5));
  end

  // winners' rotated windows, Y taken at the paired phase, and the quarter turns of the whole sum
  wire [4:0] coarse_sum_y = {2'b00, coarse_best_s6} + offset_d[OFFSET_DELAY];
  wire [2:0] coarse_best_y = coarse_sum_y[2:0];
  reg [N*HW-1:0] pick_xi;
  reg [N*HW-1:0] pick_xq;
  reg [N*HW-1:0] pick_yi;
  reg [N*HW-1:0] pick_yq;
  integer ph;

  always @(*) begin
    pick_xi = {N * HW{1'b0}};
    pick_xq = {N * HW{1'b0}};
    pick_yi = {N * HW{1'b0}};
    pick_yq = {N * HW{1'b0}};
    for (ph = 0; ph < PH; ph = ph + 1) begin
      if (coarse_best_s6 == ph[2:0]) begin
        pick_xi = pick_xi | coarse_rot_xi_d[6][ph*N*HW+:N*HW];
        pick_xq = pick_xq | coarse_rot_xq_d[6][ph*N*HW+:N*HW];
      end
      if (coarse_best_y == ph[2:0]) begin
        pick_yi = pick_yi | coarse_rot_yi_d[6][ph*N*HW+:N*HW];
        pick_yq = pick_yq | coarse_rot_yq_d[6][ph*N*HW+:N*HW];
      end
    end
  end

  // fine phases 8 * c + j around the winners, partial sums in cycle 10
  wire [PH*4*TW-1:0] fine_part_x_s10;
  wire [PH*4*TW-1:0] fine_part_y_s10;
  wire [PH*SW-1:0] fine_total_x_unused;
  wire [PH*SW-1:0] fine_total_y_unused;

  generate
    for (g = 0; g < PH; g = g + 1) begin : g_fine
      localparam [2:0] OFFSET = g;

      sbr_cpr_bps_fine #(
          .COS(fine_cos(OFFSET)),
          .SIN(fine_sin(OFFSET))
      ) u_fine_x (
          .clk(clk),
          .in_i(pick_xi),
          .in_q(pick_xq),
          .in_mod_s1(mod_d[MOD_DELAY+1]),
          .out_part(fine_part_x_s10[g*4*TW+:4*TW]),
          .out_metric(fine_total_x_unused[g*SW+:SW])
      );

      sbr_cpr_bps_fine #(
          .COS(fine_cos(OFFSET)),
          .SIN(fine_sin(OFFSET))
      ) u_fine_y (
          .clk(clk),
          .in_i(pick_yi),
          .in_q(pick_yq),
          .in_mod_s1(mod_d[MOD_DELAY+1]),
          .out_part(fine_part_y_s10[g*4*TW+:4*TW]),
          .out_metric(fine_total_y_unused[g*SW+:SW])
      );
    end
  endgenerate

  wire unused_fine_totals = &{1'b0, fine_total_x_unused, fine_total_y_unused};

  reg [PH*JW-1:0] fine_joint_c;
  reg [PH*JW-1:0] fine_joint_s11;

  always @(*) begin
    for (c = 0; c < PH; c = c + 1) begin
      fine_joint_c[c*JW+:JW] =
          joint_sum(fine_part_x_s10[c*4*TW+:4*TW], fine_part_y_s10[c*4*TW+:4*TW]);
    end
  end

  always @(posedge clk) begin
    fine_joint_s11 <= fine_joint_c;
  end

  // estimate
  reg [2:0] coarse_best_d[7:11];
  reg [2:0] coarse_best_y_d[7:11];
  reg [1:0] quad_y_d[7:11];
  reg [2:0] coarse_x_d[7:11];
  reg [2:0] coarse_y_d[7:11];
  reg [2:0] fine_best;
  reg [5:0] index_s12;
  reg [5:0] index_y_s12;
  reg [1:0] quad_y_s12;
  reg [2:0] coarse_x_s12;
  reg [2:0] coarse_y_s12;
  reg valid_s12;

  always @(*) begin
    fine_best = argmin(fine_joint_s11);
  end

  always @(posedge clk) begin
    coarse_best_d[7] <= coarse_best_s6;
    coarse_best_y_d[7] <= coarse_best_y;
    quad_y_d[7] <= coarse_sum_y[4:3];
    coarse_x_d[7] <= coarse_x_s6;
    coarse_y_d[7] <= coarse_y_s6;
    for (d = 8; d <= 11; d = d + 1) begin
      coarse_best_d[d] <= coarse_best_d[d-1];
      coarse_best_y_d[d] <= coarse_best_y_d[d-1];
      quad_y_d[d] <= quad_y_d[d-1];
      coarse_x_d[d] <= coarse_x_d[d-1];
      coarse_y_d[d] <= coarse_y_d[d-1];
    end
    index_s12 <= {coarse_best_d[11], fine_best};
    index_y_s12 <= {coarse_best_y_d[11], fine_best};
    quad_y_s12 <= quad_y_d[11];
    coarse_x_s12 <= coarse_x_d[11];
    coarse_y_s12 <= coarse_y_d[11];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s12 <= 1'b0;
    end else begin
      valid_s12 <= valid_d[11];
    end
  end

  assign out_valid = valid_s12;
  assign out_index = index_s12;
  assign out_index_y = index_y_s12;
  assign out_quad_y = quad_y_s12;
  assign out_coarse_x = coarse_x_s12;
  assign out_coarse_y = coarse_y_s12;

endmodule
