module sbr_cpr_bps_metric (
    input clk,

    // rotated window and modulation per symbol, cycle 0
    input [32*13-1:0] in_i,
    input [32*13-1:0] in_q,
    input [31:0] in_mod,

    // window metric in four partial sums, registered in cycle 3, and whole in cycle 4
    output [4*20-1:0] out_part,
    output [21:0] out_metric
);

  localparam N = 32;
  localparam RW = 13;
  localparam MW = 8;
  localparam DW = 2 * MW + 1;
  localparam TW = DW + 3;
  localparam SW = DW + 5;

  localparam [RW:0] LEVEL_QPSK = 14'd181;
  localparam [RW:0] LEVEL_INNER = 14'd81;
  localparam [RW:0] LEVEL_OUTER = 14'd243;
  localparam [RW-1:0] INNER_LIMIT = 13'd162;

  // distance of neg + x from a level, both ways round in parallel, so one carry chain deep
  function [RW:0] level_distance;
    input [RW-1:0] x;
    input neg;
    input [RW:0] level;
    reg [RW:0] up;
    reg [RW:0] down;
    begin
      up = {1'b0, x} + ~level + {{RW{1'b0}}, 1'b1} + {{RW{1'b0}}, neg};
      down = level + ~{1'b0, x} + {{RW{1'b0}}, !neg};
      level_distance = up[RW] ? down : up;
    end
  endfunction

  // rotated component to clipped distance from the nearest level
  // A negative component enters as its complement with the missing one as a carry, which
  // keeps the magnitude off the critical path.
  function [MW-1:0] level_error;
    input [RW-1:0] r;
    input qam;
    reg neg;
    reg [RW-1:0] x;
    reg outer;
    reg [RW:0] level;
    reg [RW:0] diff;
    begin
      neg = r[RW-1];
      x = neg ? ~r : r;
      outer = neg ? (x >= INNER_LIMIT - 13'd1) : (x >= INNER_LIMIT);
      if (!qam) begin
        level = LEVEL_QPSK;
      end else if (outer) begin
        level = LEVEL_OUTER;
      end else begin
        level = LEVEL_INNER;
      end
      diff = level_distance(x, neg, level);
      level_error = (diff[RW:MW] != 0) ? {MW{1'b1}} : diff[MW-1:0];
    end
  endfunction

  integer sym;
  integer q;

  // distance to the nearest level
  reg [MW-1:0] err_i[0:N-1];
  reg [MW-1:0] err_q[0:N-1];

  always @(posedge clk) begin
    for (sym = 0; sym < N; sym = sym + 1) begin
      err_i[sym] <= level_error(in_i[sym*RW+:RW], in_mod[sym]);
      err_q[sym] <= level_error(in_q[sym*RW+:RW], in_mod[sym]);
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

  assign out_part = {part[3], part[2], part[1], part[0]};
  assign out_metric = total;

endmodule
