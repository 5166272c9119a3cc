module sbr_cpr_bps_fine #(
    parameter integer COS = 256,
    parameter integer SIN = 0
) (
    input clk,

    // rotated window of the coarse winner, cycle 0
    input [32*12-1:0] in_i,
    input [32*12-1:0] in_q,
    // modulation per symbol, one cycle later
    input [31:0] in_mod_s1,

    // window metric in four partial sums, registered in cycle 4, and whole in cycle 5
    output [4*20-1:0] out_part,
    output [21:0] out_metric
);

  localparam N = 32;
  localparam HW = 12;
  localparam RW = 13;
  localparam FW = HW + 10;
  localparam integer COS_TRIM = 256 - COS;
  localparam integer SIN_MAG = (SIN < 0) ? -SIN : SIN;
  localparam signed [FW-1:0] ROUND = 128;

  // multiply by a constant below 32 as a sum of shifted copies
  function signed [FW-1:0] times_small;
    input signed [HW-1:0] x;
    input [4:0] mag;
    reg signed [FW-1:0] wide;
    integer b;
    begin
      wide = {{(FW - HW) {x[HW-1]}}, x};
      times_small = {FW{1'b0}};
      for (b = 0; b < 5; b = b + 1) begin
        if (mag[b]) begin
          times_small = times_small + (wide <<< b);
        end
      end
    end
  endfunction

  integer sym;
  reg signed [FW-1:0] wide_i;
  reg signed [FW-1:0] wide_q;
  reg signed [FW-1:0] cos_i;
  reg signed [FW-1:0] cos_q;
  reg signed [FW-1:0] sin_i;
  reg signed [FW-1:0] sin_q;
  reg signed [FW-1:0] sum_i[0:N-1];
  reg signed [FW-1:0] sum_q[0:N-1];
  reg [N*RW-1:0] rot_i;
  reg [N*RW-1:0] rot_q;

  // rotate by the small offset
  always @(*) begin
    for (sym = 0; sym < N; sym = sym + 1) begin
      wide_i = {{(FW - HW) {in_i[sym*HW+HW-1]}}, in_i[sym*HW+:HW]};
      wide_q = {{(FW - HW) {in_q[sym*HW+HW-1]}}, in_q[sym*HW+:HW]};
      cos_i  = (wide_i <<< 8) - times_small(in_i[sym*HW+:HW], COS_TRIM[4:0]);
      cos_q  = (wide_q <<< 8) - times_small(in_q[sym*HW+:HW], COS_TRIM[4:0]);
      sin_i  = times_small(in_i[sym*HW+:HW], SIN_MAG[4:0]);
      sin_q  = times_small(in_q[sym*HW+:HW], SIN_MAG[4:0]);
      if (SIN < 0) begin
        sum_i[sym] = (cos_i - sin_q + ROUND) >>> 8;
        sum_q[sym] = (cos_q + sin_i + ROUND) >>> 8;
      end else begin
        sum_i[sym] = (cos_i + sin_q + ROUND) >>> 8;
        sum_q[sym] = (cos_q - sin_i + ROUND) >>> 8;
      end
      rot_i[sym*RW+:RW] = sum_i[sym][RW-1:0];
      rot_q[sym*RW+:RW] = sum_q[sym][RW-1:0];
    end
  end

  // the rotation and the level error do not fit one cycle together
  reg [N*RW-1:0] rot_i_s1;
  reg [N*RW-1:0] rot_q_s1;

  always @(posedge clk) begin
    rot_i_s1 <= rot_i;
    rot_q_s1 <= rot_q;
  end

  // distance, squares and window sum
  sbr_cpr_bps_metric u_metric (
      .clk(clk),
      .in_i(rot_i_s1),
      .in_q(rot_q_s1),
      .in_mod(in_mod_s1),
      .out_part(out_part),
      .out_metric(out_metric)
  );

endmodule
