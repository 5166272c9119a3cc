module sbr_cpr_bps_phase #(
    parameter [17:0] K = 18'd0
) (
    input clk,

    // window symbols, cycle 0
    input [32*10-1:0] in_i,
    input [32*10-1:0] in_q,
    // modulation per symbol, one cycle later
    input [31:0] in_mod_s1,

    // rotated window for the fine stage, combinational in cycle 1
    output [32*12-1:0] rot_i_s1,
    output [32*12-1:0] rot_q_s1,
    // window metric in four partial sums, registered in cycle 4, and whole in cycle 5
    output [4*20-1:0] part_s4,
    output [21:0] metric_s5
);

  localparam N = 32;
  localparam UW = 10;
  localparam KW = 9;
  localparam PW = UW + KW;
  localparam RW = 13;
  localparam HW = 12;
  localparam signed [PW+1:0] ROUND = 64;

  // the phase is a constant, so the products reduce to shifts and adds
  localparam signed [KW-1:0] COS_K = K[2*KW-1:KW];
  localparam signed [KW-1:0] SIN_K = K[KW-1:0];

  // digits of +1 and -1 in the non-adjacent form of the magnitude of k
  function [KW:0] digits;
    input signed [KW-1:0] k;
    input positive;
    integer v;
    integer b;
    begin
      digits = {(KW + 1) {1'b0}};
      v = {{(32 - KW) {k[KW-1]}}, k};
      v = (v < 0) ? -v : v;
      for (b = 0; b <= KW; b = b + 1) begin
        if (v % 4 == 1) begin
          digits[b] = positive;
          v = v - 1;
        end else if (v % 4 == 3) begin
          digits[b] = !positive;
          v = v + 1;
        end
        v = v / 2;
      end
    end
  endfunction

  localparam [KW:0] COS_PLUS = digits(COS_K, COS_K >= 0);
  localparam [KW:0] COS_MINUS = digits(COS_K, COS_K < 0);
  localparam [KW:0] SIN_PLUS = digits(SIN_K, SIN_K >= 0);
  localparam [KW:0] SIN_MINUS = digits(SIN_K, SIN_K < 0);

  // the shifted copies of both products and the rounding constant are one sum, so synthesis
  // builds a single carry-save tree with one carry chain
  function signed [PW+1:0] rotate;
    input signed [UW-1:0] a;
    input signed [UW-1:0] b;
    input [KW:0] a_plus;
    input [KW:0] a_minus;
    input [KW:0] b_plus;
    input [KW:0] b_minus;
    reg signed [PW+1:0] wide_a;
    reg signed [PW+1:0] wide_b;
    integer d;
    begin
      wide_a = {{(PW + 2 - UW) {a[UW-1]}}, a};
      wide_b = {{(PW + 2 - UW) {b[UW-1]}}, b};
      rotate = ROUND;
      for (d = 0; d <= KW; d = d + 1) begin
        if (a_plus[d]) rotate = rotate + (wide_a <<< d);
        if (a_minus[d]) rotate = rotate - (wide_a <<< d);
        if (b_plus[d]) rotate = rotate + (wide_b <<< d);
        if (b_minus[d]) rotate = rotate - (wide_b <<< d);
      end
    end
  endfunction

  integer sym;

  // the window arrives late in cycle 0 through the collection select, so it is registered
  // here and the whole rotation follows in cycle 1, ahead of the level error
  reg [N*UW-1:0] in_i_s1;
  reg [N*UW-1:0] in_q_s1;

  always @(posedge clk) begin
    in_i_s1 <= in_i;
    in_q_s1 <= in_q;
  end

  // rotate: rI = uI c + uQ s and rQ = uQ c - uI s, rounded
  reg signed [PW+1:0] sum_i[0:N-1];
  reg signed [PW+1:0] sum_q[0:N-1];
  reg [N*RW-1:0] rot_i;
  reg [N*RW-1:0] rot_q;

  always @(*) begin
    for (sym = 0; sym < N; sym = sym + 1) begin
      sum_i[sym] = rotate(in_i_s1[sym*UW+:UW], in_q_s1[sym*UW+:UW], COS_PLUS, COS_MINUS, SIN_PLUS,
                          SIN_MINUS) >>> 7;
      sum_q[sym] = rotate(in_q_s1[sym*UW+:UW], in_i_s1[sym*UW+:UW], COS_PLUS, COS_MINUS, SIN_MINUS,
                          SIN_PLUS) >>> 7;
      rot_i[sym*RW+:RW] = sum_i[sym][RW-1:0];
      rot_q[sym*RW+:RW] = sum_q[sym][RW-1:0];
    end
  end

  // the rotated components stay within +-1436, so 12 bits carry them to the fine stage
  genvar g;
  generate
    for (g = 0; g < N; g = g + 1) begin : g_hold
      assign rot_i_s1[g*HW+:HW] = rot_i[g*RW+:HW];
      assign rot_q_s1[g*HW+:HW] = rot_q[g*RW+:HW];
      wire unused_top = &{1'b0, rot_i[g*RW+HW], rot_q[g*RW+HW]};
    end
  endgenerate

  // distance, squares and window sum
  sbr_cpr_bps_metric u_metric (
      .clk(clk),
      .in_i(rot_i),
      .in_q(rot_q),
      .in_mod(in_mod_s1),
      .out_part(part_s4),
      .out_metric(metric_s5)
  );

endmodule
