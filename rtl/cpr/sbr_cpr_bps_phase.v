module sbr_cpr_bps_phase #(
    parameter FIXED = 0,
    parameter [17:0] K_FIXED = 18'd0
) (
    input clk,

    // window symbols and test phase, cycle 0
    input [32*10-1:0] in_i,
    input [32*10-1:0] in_q,
    input signed [8:0] k_cos,
    input signed [8:0] k_sin,
    // modulation per symbol, one cycle later
    input [31:0] in_mod_s1,

    // window metric in four partial sums, registered in cycle 4, and whole in cycle 5
    output [4*20-1:0] part_s4,
    output [21:0] metric_s5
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
  localparam signed [PW+1:0] ROUND = 64;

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

  // coarse phases are constants, so their products reduce to shifts and adds
  wire signed [KW-1:0] cos_k;
  wire signed [KW-1:0] sin_k;

  generate
    if (FIXED != 0) begin : g_fixed
      wire unused_k = &{1'b0, k_cos, k_sin};
      assign cos_k = K_FIXED[2*KW-1:KW];
      assign sin_k = K_FIXED[KW-1:0];
    end else begin : g_input
      assign cos_k = k_cos;
      assign sin_k = k_sin;
    end
  endgenerate

  integer sym;
  integer q;

  // rotate
  reg signed [PW-1:0] p_ic[0:N-1];
  reg signed [PW-1:0] p_qs[0:N-1];
  reg signed [PW-1:0] p_qc[0:N-1];
  reg signed [PW-1:0] p_is[0:N-1];

  always @(posedge clk) begin
    for (sym = 0; sym < N; sym = sym + 1) begin
      p_ic[sym] <= $signed(in_i[sym*UW+:UW]) * cos_k;
      p_qs[sym] <= $signed(in_q[sym*UW+:UW]) * sin_k;
      p_qc[sym] <= $signed(in_q[sym*UW+:UW]) * cos_k;
      p_is[sym] <= $signed(in_i[sym*UW+:UW]) * sin_k;
    end
  end

  // distance to the nearest level
  reg signed [PW+1:0] sum_i[0:N-1];
  reg signed [PW+1:0] sum_q[0:N-1];
  reg [MW-1:0] err_i[0:N-1];
  reg [MW-1:0] err_q[0:N-1];

  always @(*) begin
    for (sym = 0; sym < N; sym = sym + 1) begin
      sum_i[sym] = $signed({{2{p_ic[sym][PW-1]}}, p_ic[sym]} + {{2{p_qs[sym][PW-1]}}, p_qs[sym]} + ROUND) >>> 7;
      sum_q[sym] = $signed({{2{p_qc[sym][PW-1]}}, p_qc[sym]} - {{2{p_is[sym][PW-1]}}, p_is[sym]} + ROUND) >>> 7;
    end
  end

  always @(posedge clk) begin
    for (sym = 0; sym < N; sym = sym + 1) begin
      err_i[sym] <= level_error(sum_i[sym][RW-1:0], in_mod_s1[sym]);
      err_q[sym] <= level_error(sum_q[sym][RW-1:0], in_mod_s1[sym]);
    end
  end

  // squared distance and window sum in two steps
  reg [TW-1:0] distance[0:N-1];
  reg [TW-1:0] part[0:3];
  reg [SW-1:0] total;

  always @(posedge clk) begin
    for (sym = 0; sym < N; sym = sym + 1) begin
      distance[sym] <= {{(TW - MW) {1'b0}}, err_i[sym]} * {{(TW - MW) {1'b0}}, err_i[sym]} +
          {{(TW - MW) {1'b0}}, err_q[sym]} * {{(TW - MW) {1'b0}}, err_q[sym]};
    end
    for (q = 0; q < 4; q = q + 1) begin
      part[q] <= distance[8*q] + distance[8*q+1] + distance[8*q+2] + distance[8*q+3] +
          distance[8*q+4] + distance[8*q+5] + distance[8*q+6] + distance[8*q+7];
    end
    total <= {2'b00, part[0]} + {2'b00, part[1]} + {2'b00, part[2]} + {2'b00, part[3]};
  end

  assign part_s4 = {part[3], part[2], part[1], part[0]};
  assign metric_s5 = total;

endmodule
