`include "sbr_defs.vh"

// position of the largest X tap, the first one on a tie, three cycles after the taps
module sbr_eqa_peak #(
    parameter NTAPS = 15
) (
    input clk,
    input rst_n,

    // xx then xy, real and imaginary part of each tap
    input [2*NTAPS*2*`SBR_TAPW-1:0] x_taps,

    output reg [3:0] peak
);

  localparam TAPW = `SBR_TAPW;
  localparam MW = TAPW + 2;
  localparam GROUPS = (NTAPS + 3) / 4;
  localparam [3:0] CENTER = (NTAPS - 1) / 2;

  // stage 1: L1 magnitude per tap
  reg valid_r1;
  reg [NTAPS*MW-1:0] magnitude_r1;

  // stage 2: best of each group of four
  reg valid_r2;
  reg [GROUPS*MW-1:0] group_best_r2;
  reg [GROUPS*4-1:0] group_at_r2;

  genvar t;
  generate
    for (t = 0; t < NTAPS; t = t + 1) begin : g_tap
      wire signed [TAPW-1:0] xx_re = x_taps[TAPW*(2*t)+:TAPW];
      wire signed [TAPW-1:0] xx_im = x_taps[TAPW*(2*t+1)+:TAPW];
      wire signed [TAPW-1:0] xy_re = x_taps[TAPW*(2*(NTAPS+t))+:TAPW];
      wire signed [TAPW-1:0] xy_im = x_taps[TAPW*(2*(NTAPS+t)+1)+:TAPW];
      wire [TAPW-1:0] abs_xx_re = xx_re[TAPW-1] ? -xx_re : xx_re;
      wire [TAPW-1:0] abs_xx_im = xx_im[TAPW-1] ? -xx_im : xx_im;
      wire [TAPW-1:0] abs_xy_re = xy_re[TAPW-1] ? -xy_re : xy_re;
      wire [TAPW-1:0] abs_xy_im = xy_im[TAPW-1] ? -xy_im : xy_im;

      always @(posedge clk) begin
        magnitude_r1[MW*t+:MW] <= {2'b00, abs_xx_re} + {2'b00, abs_xx_im} + {2'b00, abs_xy_re} + {2'b00, abs_xy_im};
      end
    end
  endgenerate

  // taps past NTAPS read zero and never win
  wire [4*GROUPS*MW-1:0] padded = {{((4 * GROUPS - NTAPS) * MW) {1'b0}}, magnitude_r1};

  integer g;
  integer m;
  reg [3:0] at;
  reg [GROUPS*MW-1:0] group_best;
  reg [GROUPS*4-1:0] group_at;

  always @(*) begin
    group_best = {GROUPS * MW{1'b0}};
    group_at = {GROUPS * 4{1'b0}};
    for (g = 0; g < GROUPS; g = g + 1) begin
      group_best[MW*g+:MW] = padded[MW*(4*g)+:MW];
      at = g[1:0] << 2;
      group_at[4*g+:4] = at;
      for (m = 1; m < 4; m = m + 1) begin
        if (padded[MW*(4*g+m)+:MW] > group_best[MW*g+:MW]) begin
          group_best[MW*g+:MW] = padded[MW*(4*g+m)+:MW];
          at = {g[1:0], m[1:0]};
          group_at[4*g+:4] = at;
        end
      end
    end
  end

  always @(posedge clk) begin
    group_best_r2 <= group_best;
    group_at_r2 <= group_at;
  end

  reg [MW-1:0] final_best;
  reg [3:0] final_at;

  always @(*) begin
    final_best = group_best_r2[MW-1:0];
    final_at = group_at_r2[3:0];
    for (g = 1; g < GROUPS; g = g + 1) begin
      if (group_best_r2[MW*g+:MW] > final_best) begin
        final_best = group_best_r2[MW*g+:MW];
        final_at = group_at_r2[4*g+:4];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_r1 <= 1'b0;
      valid_r2 <= 1'b0;
      peak <= CENTER;
    end else begin
      valid_r1 <= 1'b1;
      valid_r2 <= valid_r1;
      peak <= valid_r2 ? final_at : CENTER;
    end
  end

endmodule
