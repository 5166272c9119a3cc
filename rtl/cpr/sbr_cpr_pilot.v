`include "sbr_defs.vh"

module sbr_cpr_pilot #(
    parameter P = 8
) (
    input clk,
    input rst_n,

    input in_valid,
    input [27:0] in_index,
    input grid_valid,
    input [27:0] grid_start,
    input [`SBR_FRW-1:0] grid_frame,
    input grid_swap,
    input grid_conj,

    // pilot slots of the beat, registered in cycle 3
    output [(P+32)/32-1:0] slot_valid,
    output [(P+32)/32*7-1:0] slot_lane,
    output [(P+32)/32*2-1:0] slot_quad_x,
    output [(P+32)/32*2-1:0] slot_quad_y
);

`include "sbr_params.vh"

  localparam W = P + 1;
  localparam NS = (W + 31) / 32;
  localparam PSEQ = 2 * PILOT_COUNT;
  localparam [31:0] W_WORD = W;
  localparam [6:0] W_LANES = W_WORD[6:0];

  function [PSEQ-1:0] pilot_bits;
    input [14:0] seed;
    reg [14:0] state;
    reg b;
    integer t;
    begin
      state = seed;
      pilot_bits = {PSEQ{1'b0}};
      for (t = 0; t < PSEQ; t = t + 1) begin
        b = state[14] ^ state[13];
        state = {state[13:0], b};
        pilot_bits[t] = b;
      end
    end
  endfunction

  function [7:0] frame_crc;
    input [15:0] frame;
    reg [7:0] crc;
    reg fb;
    integer t;
    begin
      crc = 8'd0;
      for (t = 15; t >= 0; t = t - 1) begin
        fb = crc[7] ^ frame[t];
        crc = {crc[6:0], 1'b0} ^ (fb ? 8'h07 : 8'h00);
      end
      frame_crc = crc;
    end
  endfunction

  localparam [PSEQ-1:0] PILOT_X = pilot_bits(SEED_PILOT_X);
  localparam [PSEQ-1:0] PILOT_Y = pilot_bits(SEED_PILOT_Y);

  // offset from the grid
  reg [27:0] offset_s1;
  reg [`SBR_FRW-1:0] frame_s1;
  reg on_grid_s1;
  reg swap_s1;
  reg conj_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      on_grid_s1 <= 1'b0;
    end else begin
      on_grid_s1 <= in_valid && grid_valid;
    end
  end

  always @(posedge clk) begin
    offset_s1 <= in_index - grid_start;
    frame_s1 <= grid_frame;
    swap_s1 <= grid_swap;
    conj_s1 <= grid_conj;
  end

  // slot positions
  wire [11:0] pos0 = offset_s1[11:0];
  wire [`SBR_FRW-1:0] frame0 = frame_s1 + offset_s1[27:12];
  wire [4:0] first_lane = 5'd0 - pos0[4:0];

  reg [NS-1:0] pilot_s2;
  reg [6:0] pilot_num_s2[0:NS-1];
  reg [6:0] lane_s2[0:NS-1];
  reg [`SBR_FRW-1:0] frame_s2[0:NS-1];
  reg swap_s2;
  reg conj_s2;

  genvar r;
  generate
    for (r = 0; r < NS; r = r + 1) begin : g_slot
      localparam [6:0] BASE = 32 * r;
      wire [6:0] lane = {2'b00, first_lane} + BASE;
      wire [12:0] pos = {1'b0, pos0} + {6'd0, lane};
      wire in_beat = (lane < W_LANES);
      wire unused_pos = &{1'b0, pos[4:0]};

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pilot_s2[r] <= 1'b0;
        end else begin
          pilot_s2[r] <= on_grid_s1 && in_beat && (pos[11:6] != 6'd0);
        end
      end

      always @(posedge clk) begin
        pilot_num_s2[r] <= pos[11:5] - 7'd2;
        lane_s2[r] <= lane;
        frame_s2[r] <= frame0 + {{(`SBR_FRW - 1) {1'b0}}, pos[12]};
      end
    end
  endgenerate

  always @(posedge clk) begin
    swap_s2 <= swap_s1;
    conj_s2 <= conj_s1;
  end

  // expected quadrant per output polarization
  reg [NS-1:0] pilot_s3;
  reg [6:0] lane_s3[0:NS-1];
  reg [1:0] quad_x_s3[0:NS-1];
  reg [1:0] quad_y_s3[0:NS-1];

  generate
    for (r = 0; r < NS; r = r + 1) begin : g_expect
      wire [7:0] crc = frame_crc(frame_s2[r]);
      wire [23:0] codeword = {crc[0], crc[1], crc[2], crc[3], crc[4], crc[5], crc[6], crc[7],
                              frame_s2[r][0], frame_s2[r][1], frame_s2[r][2], frame_s2[r][3],
                              frame_s2[r][4], frame_s2[r][5], frame_s2[r][6], frame_s2[r][7],
                              frame_s2[r][8], frame_s2[r][9], frame_s2[r][10], frame_s2[r][11],
                              frame_s2[r][12], frame_s2[r][13], frame_s2[r][14], frame_s2[r][15]};
      wire [6:0] num = pilot_num_s2[r];
      wire flip = (num < 7'd24) && codeword[num[4:0]];
      wire [7:0] bit0 = {num, 1'b0};
      wire [7:0] bit1 = {num, 1'b1};
      wire x_b0 = PILOT_X[bit0];
      wire x_b1 = PILOT_X[bit1];
      wire y_b0 = PILOT_Y[bit0];
      wire y_b1 = PILOT_Y[bit1];
      wire xo_neg_i = (swap_s2 ? y_b0 : x_b0) ^ flip;
      wire xo_neg_q = (swap_s2 ? y_b1 : x_b1) ^ flip ^ conj_s2;
      wire yo_neg_i = (swap_s2 ? x_b0 : y_b0) ^ flip;
      wire yo_neg_q = (swap_s2 ? x_b1 : y_b1) ^ flip ^ conj_s2;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pilot_s3[r] <= 1'b0;
        end else begin
          pilot_s3[r] <= pilot_s2[r];
        end
      end

      always @(posedge clk) begin
        lane_s3[r] <= lane_s2[r];
        quad_x_s3[r] <= {xo_neg_q, xo_neg_i ^ xo_neg_q};
        quad_y_s3[r] <= {yo_neg_q, yo_neg_i ^ yo_neg_q};
      end

      assign slot_lane[r*7+:7] = lane_s3[r];
      assign slot_quad_x[r*2+:2] = quad_x_s3[r];
      assign slot_quad_y[r*2+:2] = quad_y_s3[r];
    end
  endgenerate

  assign slot_valid = pilot_s3;

endmodule
