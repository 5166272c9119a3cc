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
  localparam PW = UW + KW;
  localparam RW = 13;
  localparam MW = 8;
  localparam DW = 2 * MW + 1;
  localparam TW = DW + 3;
  localparam SW = DW + 5;
  localparam PH = 8;
  localparam FINE_DELAY = 5;
  localparam MOD_DELAY = 6;
  localparam signed [PW+1:0] ROUND = 64;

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

  // rotated component to clipped distance from the nearest level
  function [MW-1:0] level_error;
    input signed [RW-1:0] r;
    input qam;
    reg [RW-1:0] mag;
    reg [RW-1:0] lvl;
    reg [RW-1:0] diff;
    begin
      mag = r[RW-1] ? -r : r;
      if (!qam) begin
        lvl = 13'd181;
      end else if (mag >= 13'd162) begin
        lvl = 13'd243;
      end else begin
        lvl = 13'd81;
      end
      diff = (mag >= lvl) ? mag - lvl : lvl - mag;
      level_error = (diff > 13'd255) ? 8'd255 : diff[MW-1:0];
    end
  endfunction

  // one search stage: rotate, distance, window sum, smallest metric
  // coarse: phases k in 0..7, fine: phases 8 * c + j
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

  // both stages share one layout: entry st * 256 + phase * 32 + symbol
  localparam NE = 2 * PH * N;

  reg signed [KW-1:0] k_cos[0:2*PH-1];
  reg signed [KW-1:0] k_sin[0:2*PH-1];
  reg [N*UW-1:0] src_i[0:1];
  reg [N*UW-1:0] src_q[0:1];
  reg [N-1:0] src_mod[0:1];
  reg [2*KW-1:0] k_pair;
  integer st;
  integer ph;
  integer sym;
  integer x;

  always @(*) begin
    src_i[0] = in_i;
    src_q[0] = in_q;
    src_mod[0] = in_mod_s1;
    src_i[1] = win_i_d[FINE_DELAY+1];
    src_q[1] = win_q_d[FINE_DELAY+1];
    src_mod[1] = mod_d[MOD_DELAY+1];
    for (ph = 0; ph < PH; ph = ph + 1) begin
      k_pair = coarse_const(ph[2:0]);
      k_cos[ph] = k_pair[2*KW-1:KW];
      k_sin[ph] = k_pair[KW-1:0];
      k_pair = fine_const({coarse_best_s6, ph[2:0]});
      k_cos[PH+ph] = k_pair[2*KW-1:KW];
      k_sin[PH+ph] = k_pair[KW-1:0];
    end
  end

  // rotate
  reg signed [PW-1:0] p_ic[0:NE-1];
  reg signed [PW-1:0] p_qs[0:NE-1];
  reg signed [PW-1:0] p_qc[0:NE-1];
  reg signed [PW-1:0] p_is[0:NE-1];

  always @(posedge clk) begin
    for (st = 0; st < 2; st = st + 1) begin
      for (ph = 0; ph < PH; ph = ph + 1) begin
        for (sym = 0; sym < N; sym = sym + 1) begin
          x = (st * PH + ph) * N + sym;
          p_ic[x] <= $signed(src_i[st][sym*UW+:UW]) * k_cos[st*PH+ph];
          p_qs[x] <= $signed(src_q[st][sym*UW+:UW]) * k_sin[st*PH+ph];
          p_qc[x] <= $signed(src_q[st][sym*UW+:UW]) * k_cos[st*PH+ph];
          p_is[x] <= $signed(src_i[st][sym*UW+:UW]) * k_sin[st*PH+ph];
        end
      end
    end
  end

  // distance to the nearest level
  reg signed [PW+1:0] sum_i[0:NE-1];
  reg signed [PW+1:0] sum_q[0:NE-1];
  reg [MW-1:0] err_i[0:NE-1];
  reg [MW-1:0] err_q[0:NE-1];

  always @(*) begin
    for (x = 0; x < NE; x = x + 1) begin
      sum_i[x] = $signed({{2{p_ic[x][PW-1]}}, p_ic[x]} + {{2{p_qs[x][PW-1]}}, p_qs[x]} + ROUND) >>> 7;
      sum_q[x] = $signed({{2{p_qc[x][PW-1]}}, p_qc[x]} - {{2{p_is[x][PW-1]}}, p_is[x]} + ROUND) >>> 7;
    end
  end

  always @(posedge clk) begin
    for (x = 0; x < NE; x = x + 1) begin
      err_i[x] <= level_error(sum_i[x][RW-1:0], src_mod[x/(PH*N)][x%N]);
      err_q[x] <= level_error(sum_q[x][RW-1:0], src_mod[x/(PH*N)][x%N]);
    end
  end

  // squared distance and window sum in two steps
  reg [TW-1:0] distance[0:NE-1];
  reg [TW-1:0] part[0:2*PH*4-1];
  reg [SW-1:0] total[0:2*PH-1];
  reg [PH*SW-1:0] metric[0:1];
  integer q;

  always @(posedge clk) begin
    for (x = 0; x < NE; x = x + 1) begin
      distance[x] <= {{(TW - MW) {1'b0}}, err_i[x]} * {{(TW - MW) {1'b0}}, err_i[x]} +
          {{(TW - MW) {1'b0}}, err_q[x]} * {{(TW - MW) {1'b0}}, err_q[x]};
    end
    for (x = 0; x < 2 * PH; x = x + 1) begin
      for (q = 0; q < 4; q = q + 1) begin
        part[x*4+q] <= distance[x*N+8*q] + distance[x*N+8*q+1] + distance[x*N+8*q+2] +
            distance[x*N+8*q+3] + distance[x*N+8*q+4] + distance[x*N+8*q+5] +
            distance[x*N+8*q+6] + distance[x*N+8*q+7];
      end
      total[x] <= {2'b00, part[x*4]} + {2'b00, part[x*4+1]} + {2'b00, part[x*4+2]} +
          {2'b00, part[x*4+3]};
    end
  end

  always @(*) begin
    for (st = 0; st < 2; st = st + 1) begin
      for (ph = 0; ph < PH; ph = ph + 1) begin
        metric[st][ph*SW+:SW] = total[st*PH+ph];
      end
    end
  end

  wire [PH*SW-1:0] coarse_metric_s5 = metric[0];
  wire [PH*SW-1:0] fine_metric_s11 = metric[1];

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
