`include "sbr_defs.vh"

module sbr_tr_mupow #(
    parameter P = 8
) (
    input clk,
    input rst_n,

    // from the nco
    input in_valid,
    input [1:0] in_count,
    input [2*(2*P+2)-1:0] in_offset,
    input [10*(2*P+2)-1:0] in_mu,

    // to the interpolators
    output [2*(2*P+2)-1:0] offset,
    output [10*(2*P+2)-1:0] mu1,
    output [10*(2*P+2)-1:0] mu2,
    output [10*(2*P+2)-1:0] mu3,
    output [2*P+1:0] lane_on,

    // aligned with the interpolants
    output out_valid,
    output [1:0] out_count
);

  localparam NI = 2 * P + 2;
  localparam MUW = 10;
  localparam [1:0] COUNT_LOW = 2'd0;
  localparam [1:0] COUNT_NOM = 2'd1;

  reg [2*NI-1:0] offset_s4;
  reg [MUW*NI-1:0] mu1_s4;
  reg [MUW*NI-1:0] mu1_s5;
  reg [MUW*NI-1:0] mu2_s4;
  reg [MUW*NI-1:0] mu2_s5;
  reg [MUW*NI-1:0] mu3_s5;
  reg [NI-1:0] lane_on_s6;

  always @(posedge clk) begin
    offset_s4 <= in_offset;
    mu1_s4 <= in_mu;
    mu1_s5 <= mu1_s4;
    mu2_s5 <= mu2_s4;
  end

  genvar j;
  generate
    for (j = 0; j < NI; j = j + 1) begin : g_pow
      wire [2*MUW-1:0] sq = in_mu[MUW*j+:MUW] * in_mu[MUW*j+:MUW];
      wire [2*MUW-1:0] cube = mu2_s4[MUW*j+:MUW] * mu1_s4[MUW*j+:MUW];

      always @(posedge clk) begin
        mu2_s4[MUW*j+:MUW] <= sq[2*MUW-1:MUW];
        mu3_s5[MUW*j+:MUW] <= cube[2*MUW-1:MUW];
      end

      wire unused_low = &{1'b0, sq[MUW-1:0], cube[MUW-1:0]};
    end
  endgenerate

  // valid flags and symbol count along the pipe
  reg [3:0] valid_pipe;
  reg [7:0] count_pipe;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe <= 4'd0;
      count_pipe <= {4{COUNT_NOM}};
    end else begin
      valid_pipe <= {valid_pipe[2:0], in_valid};
      count_pipe <= {count_pipe[5:0], in_count};
    end
  end

  // lanes 0 .. 2n-1 carry interpolants
  wire [1:0] count_s5 = count_pipe[3:2];

  generate
    for (j = 0; j < NI; j = j + 1) begin : g_mask
      always @(posedge clk) begin
        if (j < 2 * P - 2) begin
          lane_on_s6[j] <= 1'b1;
        end else if (j < 2 * P) begin
          lane_on_s6[j] <= (count_s5 != COUNT_LOW);
        end else begin
          lane_on_s6[j] <= (count_s5 != COUNT_LOW) && (count_s5 != COUNT_NOM);
        end
      end
    end
  endgenerate

  assign offset = offset_s4;
  assign mu1 = mu1_s5;
  assign mu2 = mu2_s5;
  assign mu3 = mu3_s5;
  assign lane_on = lane_on_s6;
  assign out_valid = valid_pipe[3];
  assign out_count = count_pipe[7:6];

endmodule
