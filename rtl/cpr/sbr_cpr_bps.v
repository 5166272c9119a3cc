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
  localparam UW = 10;
  localparam KW = 9;
  localparam MW = 8;
  localparam DW = 2 * MW + 1;
  localparam SW = DW + 5;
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

  // window held for the fine stage, coarse phases k in 0..7, fine phases 8 * c + j
  reg [N*UW-1:0] win_i_d[1:FINE_DELAY + 1];
  reg [N*UW-1:0] win_q_d[1:FINE_DELAY + 1];
  reg [N-1:0] mod_d[2:MOD_DELAY + 1];
  reg valid_d[1:11];
  integer d;

  always @(posedge clk) begin
    win_i_d[1] <= in_i;
    win_q_d[1] <= in_q;
    for (d = 2; d <= FINE_DELAY + 1; d = d + 1) begin
      win_i_d[d] <= win_i_d[d-1];
      win_q_d[d] <= win_q_d[d-1];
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

  // coarse winner, registered in cycle 6
  reg [2:0] coarse_best_s6;
  reg [2:0] coarse_best_d[7:11];

  // fine phases around the coarse winner
  reg signed [KW-1:0] fine_cos[0:PH-1];
  reg signed [KW-1:0] fine_sin[0:PH-1];
  reg [2*KW-1:0] k_pair;
  integer ph;

  always @(*) begin
    for (ph = 0; ph < PH; ph = ph + 1) begin
      k_pair = fine_const({coarse_best_s6, ph[2:0]});
      fine_cos[ph] = k_pair[2*KW-1:KW];
      fine_sin[ph] = k_pair[KW-1:0];
    end
  end

  // one metric per test phase, coarse in cycles 0 to 5 and fine in cycles 6 to 11
  wire [PH*SW-1:0] coarse_metric_s5;
  wire [PH*SW-1:0] fine_metric_s11;

  genvar g;
  generate
    for (g = 0; g < PH; g = g + 1) begin : g_phase
      localparam [2:0] PHASE = g;

      sbr_cpr_bps_phase #(
          .FIXED  (1),
          .K_FIXED(coarse_const(PHASE))
      ) u_coarse (
          .clk(clk),
          .in_i(in_i),
          .in_q(in_q),
          .k_cos({KW{1'b0}}),
          .k_sin({KW{1'b0}}),
          .in_mod_s1(in_mod_s1),
          .metric_s5(coarse_metric_s5[g*SW+:SW])
      );

      sbr_cpr_bps_phase #(
          .FIXED(0)
      ) u_fine (
          .clk(clk),
          .in_i(win_i_d[FINE_DELAY+1]),
          .in_q(win_q_d[FINE_DELAY+1]),
          .k_cos(fine_cos[g]),
          .k_sin(fine_sin[g]),
          .in_mod_s1(mod_d[MOD_DELAY+1]),
          .metric_s5(fine_metric_s11[g*SW+:SW])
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
      best = values[SW-1:0];
      for (i = 1; i < PH; i = i + 1) begin
        if (values[i*SW+:SW] < best) begin
          best = values[i*SW+:SW];
          argmin = i[2:0];
        end
      end
    end
  endfunction

  reg [5:0] index_s12;
  reg valid_s12;

  always @(posedge clk) begin
    coarse_best_s6 <= argmin(coarse_metric_s5);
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
