module sbr_cpr_bps (
    input clk,
    input rst_n,

    // window symbols of both polarizations, combinational in cycle 0
    input in_valid,
    input [32*10-1:0] in_xi,
    input [32*10-1:0] in_xq,
    input [32*10-1:0] in_yi,
    input [32*10-1:0] in_yq,
    // offset of Y in coarse steps, cycle 0
    input [2:0] in_offset,
    // modulation per symbol, one cycle later
    input [31:0] in_mod_s1,

    // shared estimate n, Y index and quadrant carry, own coarse winners, 12 cycles after the window
    output out_valid,
    output [5:0] out_index,
    output [5:0] out_index_y,
    output out_carry,
    output [2:0] out_coarse_x,
    output [2:0] out_coarse_y
);

  localparam N = 32;
  localparam UW = 10;
  localparam KW = 9;
  localparam MW = 8;
  localparam DW = 2 * MW + 1;
  localparam TW = DW + 3;
  localparam SW = DW + 5;
  localparam JW = SW + 1;
  localparam PH = 8;
  localparam FINE_DELAY = 5;
  localparam MOD_DELAY = 6;

  // search constants
  function [2*KW-1:0] fine_const;
    input [5:0] n;
    reg [4:0] idx;
    reg [KW-1:0] c;
    reg [KW-1:0] s;
    begin
      idx = n[5] ? n[4:0] : ~n[4:0];
      case (idx)
        5'd0: begin c = 9'd255; s = 9'd3; end
        5'd1: begin c = 9'd255; s = 9'd9; end
        5'd2: begin c = 9'd255; s = 9'd16; end
        5'd3: begin c = 9'd254; s = 9'd22; end
        5'd4: begin c = 9'd253; s = 9'd28; end
        5'd5: begin c = 9'd253; s = 9'd34; end
        5'd6: begin c = 9'd252; s = 9'd41; end
        5'd7: begin c = 9'd251; s = 9'd47; end
        5'd8: begin c = 9'd249; s = 9'd53; end
        5'd9: begin c = 9'd248; s = 9'd59; end
        5'd10: begin c = 9'd247; s = 9'd65; end
        5'd11: begin c = 9'd245; s = 9'd71; end
        5'd12: begin c = 9'd243; s = 9'd77; end
        5'd13: begin c = 9'd241; s = 9'd83; end
        5'd14: begin c = 9'd239; s = 9'd89; end
        5'd15: begin c = 9'd237; s = 9'd95; end
        5'd16: begin c = 9'd234; s = 9'd100; end
        5'd17: begin c = 9'd232; s = 9'd106; end
        5'd18: begin c = 9'd229; s = 9'd112; end
        5'd19: begin c = 9'd226; s = 9'd117; end
        5'd20: begin c = 9'd223; s = 9'd123; end
        5'd21: begin c = 9'd220; s = 9'd128; end
        5'd22: begin c = 9'd217; s = 9'd134; end
        5'd23: begin c = 9'd214; s = 9'd139; end
        5'd24: begin c = 9'd210; s = 9'd144; end
        5'd25: begin c = 9'd207; s = 9'd149; end
        5'd26: begin c = 9'd203; s = 9'd154; end
        5'd27: begin c = 9'd199; s = 9'd159; end
        5'd28: begin c = 9'd195; s = 9'd164; end
        5'd29: begin c = 9'd191; s = 9'd169; end
        5'd30: begin c = 9'd187; s = 9'd174; end
        default: begin c = 9'd183; s = 9'd178; end
      endcase
      fine_const = {c, n[5] ? s : -s};
    end
  endfunction

  function [2*KW-1:0] coarse_const;
    input [2:0] k;
    reg [KW-1:0] c;
    reg [KW-1:0] s;
    begin
      case (k[2] ? k[1:0] : ~k[1:0])
        2'd0: begin c = 9'd254; s = 9'd25; end
        2'd1: begin c = 9'd244; s = 9'd74; end
        2'd2: begin c = 9'd225; s = 9'd120; end
        default: begin c = 9'd197; s = 9'd162; end
      endcase
      coarse_const = {c, k[2] ? s : -s};
    end
  endfunction

  // windows held for the fine stage, offset carried with its window
  reg [N*UW-1:0] win_xi_d[1:FINE_DELAY + 1];
  reg [N*UW-1:0] win_xq_d[1:FINE_DELAY + 1];
  reg [N*UW-1:0] win_yi_d[1:FINE_DELAY + 1];
  reg [N*UW-1:0] win_yq_d[1:FINE_DELAY + 1];
  reg [N-1:0] mod_d[2:MOD_DELAY + 1];
  reg [2:0] offset_d[1:FINE_DELAY + 1];
  reg valid_d[1:11];
  integer d;

  always @(posedge clk) begin
    win_xi_d[1] <= in_xi;
    win_xq_d[1] <= in_xq;
    win_yi_d[1] <= in_yi;
    win_yq_d[1] <= in_yq;
    offset_d[1] <= in_offset;
    for (d = 2; d <= FINE_DELAY + 1; d = d + 1) begin
      win_xi_d[d] <= win_xi_d[d-1];
      win_xq_d[d] <= win_xq_d[d-1];
      win_yi_d[d] <= win_yi_d[d-1];
      win_yq_d[d] <= win_yq_d[d-1];
      offset_d[d] <= offset_d[d-1];
    end
    mod_d[2] <= in_mod_s1;
    for (d = 3; d <= MOD_DELAY + 1; d = d + 1) begin
      mod_d[d] <= mod_d[d-1];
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

  // coarse winners, registered in cycle 6
  reg [2:0] coarse_best_s6;
  reg [2:0] coarse_x_s6;
  reg [2:0] coarse_y_s6;

  // fine phases around the coarse winner, Y shifted by the offset
  wire [3:0] coarse_sum_y = {1'b0, coarse_best_s6} + {1'b0, offset_d[FINE_DELAY+1]};
  wire [2:0] coarse_best_y = coarse_sum_y[2:0];
  reg signed [KW-1:0] fine_cos_x[0:PH-1];
  reg signed [KW-1:0] fine_sin_x[0:PH-1];
  reg signed [KW-1:0] fine_cos_y[0:PH-1];
  reg signed [KW-1:0] fine_sin_y[0:PH-1];
  reg [2*KW-1:0] k_pair_x;
  reg [2*KW-1:0] k_pair_y;
  integer ph;

  always @(*) begin
    for (ph = 0; ph < PH; ph = ph + 1) begin
      k_pair_x = fine_const({coarse_best_s6, ph[2:0]});
      k_pair_y = fine_const({coarse_best_y, ph[2:0]});
      fine_cos_x[ph] = k_pair_x[2*KW-1:KW];
      fine_sin_x[ph] = k_pair_x[KW-1:0];
      fine_cos_y[ph] = k_pair_y[2*KW-1:KW];
      fine_sin_y[ph] = k_pair_y[KW-1:0];
    end
  end

  // one metric per polarization and test phase, coarse in cycles 0 to 5 and fine in cycles 6 to 11
  wire [PH*4*TW-1:0] coarse_part_x_s4;
  wire [PH*4*TW-1:0] coarse_part_y_s4;
  wire [PH*SW-1:0] coarse_metric_x_s5;
  wire [PH*SW-1:0] coarse_metric_y_s5;
  wire [PH*4*TW-1:0] fine_part_x_s10;
  wire [PH*4*TW-1:0] fine_part_y_s10;
  wire [PH*SW-1:0] fine_total_x_unused;
  wire [PH*SW-1:0] fine_total_y_unused;

  genvar g;
  generate
    for (g = 0; g < PH; g = g + 1) begin : g_phase
      localparam [2:0] PHASE = g;

      sbr_cpr_bps_phase #(
          .FIXED  (1),
          .K_FIXED(coarse_const(PHASE))
      ) u_coarse_x (
          .clk(clk),
          .in_i(in_xi),
          .in_q(in_xq),
          .k_cos({KW{1'b0}}),
          .k_sin({KW{1'b0}}),
          .in_mod_s1(in_mod_s1),
          .part_s4(coarse_part_x_s4[g*4*TW+:4*TW]),
          .metric_s5(coarse_metric_x_s5[g*SW+:SW])
      );

      sbr_cpr_bps_phase #(
          .FIXED  (1),
          .K_FIXED(coarse_const(PHASE))
      ) u_coarse_y (
          .clk(clk),
          .in_i(in_yi),
          .in_q(in_yq),
          .k_cos({KW{1'b0}}),
          .k_sin({KW{1'b0}}),
          .in_mod_s1(in_mod_s1),
          .part_s4(coarse_part_y_s4[g*4*TW+:4*TW]),
          .metric_s5(coarse_metric_y_s5[g*SW+:SW])
      );

      sbr_cpr_bps_phase #(
          .FIXED(0)
      ) u_fine_x (
          .clk(clk),
          .in_i(win_xi_d[FINE_DELAY+1]),
          .in_q(win_xq_d[FINE_DELAY+1]),
          .k_cos(fine_cos_x[g]),
          .k_sin(fine_sin_x[g]),
          .in_mod_s1(mod_d[MOD_DELAY+1]),
          .part_s4(fine_part_x_s10[g*4*TW+:4*TW]),
          .metric_s5(fine_total_x_unused[g*SW+:SW])
      );

      sbr_cpr_bps_phase #(
          .FIXED(0)
      ) u_fine_y (
          .clk(clk),
          .in_i(win_yi_d[FINE_DELAY+1]),
          .in_q(win_yq_d[FINE_DELAY+1]),
          .k_cos(fine_cos_y[g]),
          .k_sin(fine_sin_y[g]),
          .in_mod_s1(mod_d[MOD_DELAY+1]),
          .part_s4(fine_part_y_s10[g*4*TW+:4*TW]),
          .metric_s5(fine_total_y_unused[g*SW+:SW])
      );
    end
  endgenerate

  wire unused_fine_totals = &{1'b0, fine_total_x_unused, fine_total_y_unused};

  // joint metrics: the eight partial sums of both polarizations in one adder, Y coarse sums
  // taken from the test phase that the offset pairs with each X phase
  function [JW-1:0] joint_sum;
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

  reg [PH*JW-1:0] coarse_joint_c;
  reg [PH*JW-1:0] fine_joint_c;
  reg [PH*JW-1:0] coarse_joint_s5;
  reg [PH*JW-1:0] fine_joint_s11;
  reg [2:0] pair;
  integer c;

  always @(*) begin
    for (c = 0; c < PH; c = c + 1) begin
      pair = c[2:0] + offset_d[4];
      coarse_joint_c[c*JW+:JW] =
          joint_sum(coarse_part_x_s4[c*4*TW+:4*TW], coarse_part_y_s4[pair*4*TW+:4*TW]);
      fine_joint_c[c*JW+:JW] =
          joint_sum(fine_part_x_s10[c*4*TW+:4*TW], fine_part_y_s10[c*4*TW+:4*TW]);
    end
  end

  always @(posedge clk) begin
    coarse_joint_s5 <= coarse_joint_c;
    fine_joint_s11 <= fine_joint_c;
  end

  // smallest metric, lowest index on a tie
  function [2:0] argmin;
    input [PH*JW-1:0] values;
    reg [JW-1:0] best;
    integer i;
    begin
      argmin = 3'd0;
      best = values[JW-1:0];
      for (i = 1; i < PH; i = i + 1) begin
        if (values[i*JW+:JW] < best) begin
          best = values[i*JW+:JW];
          argmin = i[2:0];
        end
      end
    end
  endfunction

  function [PH*JW-1:0] widen;
    input [PH*SW-1:0] values;
    integer i;
    begin
      for (i = 0; i < PH; i = i + 1) begin
        widen[i*JW+:JW] = {1'b0, values[i*SW+:SW]};
      end
    end
  endfunction

  reg [2:0] coarse_best_d[7:11];
  reg [2:0] coarse_best_y_d[7:11];
  reg carry_d[7:11];
  reg [2:0] coarse_x_d[7:11];
  reg [2:0] coarse_y_d[7:11];
  reg [5:0] index_s12;
  reg [5:0] index_y_s12;
  reg carry_s12;
  reg [2:0] coarse_x_s12;
  reg [2:0] coarse_y_s12;
  reg valid_s12;
  reg [2:0] fine_best;

  always @(*) begin
    fine_best = argmin(fine_joint_s11);
  end

  always @(posedge clk) begin
    coarse_best_s6 <= argmin(coarse_joint_s5);
    coarse_x_s6 <= argmin(widen(coarse_metric_x_s5));
    coarse_y_s6 <= argmin(widen(coarse_metric_y_s5));
    coarse_best_d[7] <= coarse_best_s6;
    coarse_best_y_d[7] <= coarse_best_y;
    carry_d[7] <= coarse_sum_y[3];
    coarse_x_d[7] <= coarse_x_s6;
    coarse_y_d[7] <= coarse_y_s6;
    for (d = 8; d <= 11; d = d + 1) begin
      coarse_best_d[d] <= coarse_best_d[d-1];
      coarse_best_y_d[d] <= coarse_best_y_d[d-1];
      carry_d[d] <= carry_d[d-1];
      coarse_x_d[d] <= coarse_x_d[d-1];
      coarse_y_d[d] <= coarse_y_d[d-1];
    end
    index_s12 <= {coarse_best_d[11], fine_best};
    index_y_s12 <= {coarse_best_y_d[11], fine_best};
    carry_s12 <= carry_d[11];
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
  assign out_carry = carry_s12;
  assign out_coarse_x = coarse_x_s12;
  assign out_coarse_y = coarse_y_s12;

endmodule
