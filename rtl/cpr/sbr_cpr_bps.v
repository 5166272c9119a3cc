module sbr_cpr_bps (
    input clk,
    input rst_n,

    // window symbols, combinational in cycle 0
    input in_valid,
    input [32*10-1:0] in_i,
    input [32*10-1:0] in_q,
    // modulation per symbol, one cycle later
    input [31:0] in_mod_s1,

    // estimate n, registered, 12 cycles after the window
    output out_valid,
    output [5:0] out_index
);

  localparam N = 32;
  localparam HW = 12;
  localparam KW = 9;
  localparam MW = 8;
  localparam DW = 2 * MW + 1;
  localparam SW = DW + 5;
  localparam PH = 8;
  localparam MOD_DELAY = 6;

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
  reg valid_d[1:11];
  integer d;

  always @(posedge clk) begin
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

  // coarse phases k in 0..7, metrics in cycle 5
  wire [PH*N*HW-1:0] coarse_rot_i_s1;
  wire [PH*N*HW-1:0] coarse_rot_q_s1;
  wire [  PH*SW-1:0] coarse_metric_s5;

  genvar g;
  generate
    for (g = 0; g < PH; g = g + 1) begin : g_coarse
      localparam [2:0] PHASE = g;

      sbr_cpr_bps_phase #(
          .K(coarse_const(PHASE))
      ) u_coarse (
          .clk(clk),
          .in_i(in_i),
          .in_q(in_q),
          .in_mod_s1(in_mod_s1),
          .rot_i_s1(coarse_rot_i_s1[g*N*HW+:N*HW]),
          .rot_q_s1(coarse_rot_q_s1[g*N*HW+:N*HW]),
          .metric_s5(coarse_metric_s5[g*SW+:SW])
      );
    end
  endgenerate

  // rotated windows held until the coarse winner is known
  reg [PH*N*HW-1:0] coarse_rot_i_d[2:6];
  reg [PH*N*HW-1:0] coarse_rot_q_d[2:6];

  always @(posedge clk) begin
    coarse_rot_i_d[2] <= coarse_rot_i_s1;
    coarse_rot_q_d[2] <= coarse_rot_q_s1;
    for (d = 3; d <= 6; d = d + 1) begin
      coarse_rot_i_d[d] <= coarse_rot_i_d[d-1];
      coarse_rot_q_d[d] <= coarse_rot_q_d[d-1];
    end
  end

  // coarse winner, registered in cycle 6
  reg [2:0] coarse_best_s6;
  reg [2:0] coarse_best_d[7:11];

  // winner's rotated window
  reg [N*HW-1:0] pick_i;
  reg [N*HW-1:0] pick_q;
  integer ph;

  always @(*) begin
    pick_i = {N * HW{1'b0}};
    pick_q = {N * HW{1'b0}};
    for (ph = 0; ph < PH; ph = ph + 1) begin
      if (coarse_best_s6 == ph[2:0]) begin
        pick_i = pick_i | coarse_rot_i_d[6][ph*N*HW+:N*HW];
        pick_q = pick_q | coarse_rot_q_d[6][ph*N*HW+:N*HW];
      end
    end
  end

  // fine phases 8 * c + j around the winner, metrics in cycle 11
  wire [PH*SW-1:0] fine_metric_s11;

  generate
    for (g = 0; g < PH; g = g + 1) begin : g_fine
      localparam [2:0] OFFSET = g;

      sbr_cpr_bps_fine #(
          .COS(fine_cos(OFFSET)),
          .SIN(fine_sin(OFFSET))
      ) u_fine (
          .clk(clk),
          .in_i(pick_i),
          .in_q(pick_q),
          .in_mod_s1(mod_d[MOD_DELAY+1]),
          .out_metric(fine_metric_s11[g*SW+:SW])
      );
    end
  endgenerate

  // smallest metric, lowest index on a tie
  function [2:0] argmin;
    input [PH*SW-1:0] values;
    reg [SW-1:0] best;
    integer i;
    begin
      argmin = 3'd0;
      best   = values[SW-1:0];
      for (i = 1; i < PH; i = i + 1) begin
        if (values[i*SW+:SW] < best) begin
          best   = values[i*SW+:SW];
          argmin = i[2:0];
        end
      end
    end
  endfunction

  reg [5:0] index_s12;
  reg valid_s12;

  always @(posedge clk) begin
    coarse_best_s6   <= argmin(coarse_metric_s5);
    coarse_best_d[7] <= coarse_best_s6;
    for (d = 8; d <= 11; d = d + 1) begin
      coarse_best_d[d] <= coarse_best_d[d-1];
    end
    index_s12 <= {coarse_best_d[11], argmin(fine_metric_s11)};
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

endmodule
