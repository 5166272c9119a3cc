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

  integer sym;

  // the window arrives late in cycle 0 through the collection select, so it is registered
  // here and the whole rotation follows in cycle 1, ahead of the level error
  reg [N*UW-1:0] in_i_s1;
  reg [N*UW-1:0] in_q_s1;

  always @(posedge clk) begin
    in_i_s1 <= in_i;
    in_q_s1 <= in_q;
  end

  // rotate
  reg signed [PW-1:0] p_ic[0:N-1];
  reg signed [PW-1:0] p_qs[0:N-1];
  reg signed [PW-1:0] p_qc[0:N-1];
  reg signed [PW-1:0] p_is[0:N-1];

  always @(*) begin
    for (sym = 0; sym < N; sym = sym + 1) begin
      p_ic[sym] = $signed(in_i_s1[sym*UW+:UW]) * COS_K;
      p_qs[sym] = $signed(in_q_s1[sym*UW+:UW]) * SIN_K;
      p_qc[sym] = $signed(in_q_s1[sym*UW+:UW]) * COS_K;
      p_is[sym] = $signed(in_i_s1[sym*UW+:UW]) * SIN_K;
    end
  end

  reg signed [PW+1:0] sum_i[0:N-1];
  reg signed [PW+1:0] sum_q[0:N-1];
  reg [N*RW-1:0] rot_i;
  reg [N*RW-1:0] rot_q;

  always @(*) begin
    for (sym = 0; sym < N; sym = sym + 1) begin
      sum_i[sym] = $signed({{2{p_ic[sym][PW-1]}}, p_ic[sym]} + {{2{p_qs[sym][PW-1]}}, p_qs[sym]} +
                           ROUND) >>> 7;
      sum_q[sym] = $signed({{2{p_qc[sym][PW-1]}}, p_qc[sym]} - {{2{p_is[sym][PW-1]}}, p_is[sym]} +
                           ROUND) >>> 7;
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
