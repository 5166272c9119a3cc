`include "sbr_defs.vh"

module sbr_fs_track #(
    parameter P = 8
) (
    input clk,
    input rst_n,

    // correlator beats of one polarization
    input corr_valid,
    input [11:0] corr_index,
    input [P:0] corr_hit,
    input [P:0] corr_seq,
    input [P:0] corr_conj,
    input [2*(P+1)-1:0] corr_quad,

    // control
    input enable,
    input clear_quad,
    input [3:0] lock_n,
    input [3:0] unlock_n,

    // state
    output locked,
    output reg [11:0] pos,
    output reg seq,
    output reg conj,
    output reg [1:0] quad
);

  localparam W = P + 1;
  localparam LW = (W > 64) ? 7 : (W > 32) ? 6 : (W > 16) ? 5 : (W > 8) ? 4 : 3;
  localparam [11:0] HIST_OFFSET = 12'd63;
  localparam [1:0] ST_HUNT = 2'd0;
  localparam [1:0] ST_VERIFY = 2'd1;
  localparam [1:0] ST_LOCKED = 2'd2;

  // check lane and first hit
  reg check_valid_s7;
  reg check_pass_s7;
  reg check_quad_ok_s7;
  reg [1:0] check_quad_s7;
  reg [11:0] check_pos_s7;
  reg first_valid_s7;
  reg [11:0] first_pos_s7;
  reg first_seq_s7;
  reg first_conj_s7;
  reg [1:0] first_quad_s7;

  wire [11:0] start0 = corr_index - HIST_OFFSET;
  wire [11:0] check_lane = pos - start0;
  wire check_in = corr_valid && ({20'd0, check_lane} < W);
  reg [LW-1:0] first_lane;
  reg first_found;
  reg first_seq;
  reg first_conj;
  reg [1:0] first_quad;
  reg check_hit;
  reg check_seq;
  reg check_conj;
  reg [1:0] check_quad;
  integer m;

  always @* begin
    first_lane  = {LW{1'b0}};
    first_found = 1'b0;
    first_seq   = 1'b0;
    first_conj  = 1'b0;
    first_quad  = 2'd0;
    check_hit   = 1'b0;
    check_seq   = 1'b0;
    check_conj  = 1'b0;
    check_quad  = 2'd0;
    for (m = W - 1; m >= 0; m = m - 1) begin
      if (corr_hit[m]) begin
        first_lane  = m[LW-1:0];
        first_found = 1'b1;
        first_seq   = corr_seq[m];
        first_conj  = corr_conj[m];
        first_quad  = corr_quad[2*m+:2];
      end
      if (check_lane == m[11:0]) begin
        check_hit  = corr_hit[m];
        check_seq  = corr_seq[m];
        check_conj = corr_conj[m];
        check_quad = corr_quad[2*m+:2];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_valid_s7 <= 1'b0;
      first_valid_s7 <= 1'b0;
    end else begin
      check_valid_s7 <= check_in;
      first_valid_s7 <= corr_valid && first_found;
    end
  end

  always @(posedge clk) begin
    check_pos_s7 <= pos;
    check_pass_s7 <= check_hit && check_seq == seq && check_conj == conj;
    check_quad_s7 <= check_quad;
    check_quad_ok_s7 <= check_quad == quad;
    first_pos_s7 <= start0 + {{(12 - LW) {1'b0}}, first_lane};
    first_seq_s7 <= first_seq;
    first_conj_s7 <= first_conj;
    first_quad_s7 <= first_quad;
  end

  // tracking state
  reg [1:0] state;
  reg [3:0] good_count;
  reg [3:0] fail_count;
  wire [3:0] lock_target = (lock_n == 4'd0) ? 4'd1 : lock_n;
  wire [3:0] unlock_target = (unlock_n == 4'd0) ? 4'd1 : unlock_n;
  wire check_now = check_valid_s7 && check_pos_s7 == pos;

  assign locked = (state == ST_LOCKED);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_HUNT;
      good_count <= 4'd0;
      fail_count <= 4'd0;
      pos <= 12'd0;
      seq <= 1'b0;
      conj <= 1'b0;
      quad <= 2'd0;
    end else if (!enable) begin
      state <= ST_HUNT;
      good_count <= 4'd0;
      fail_count <= 4'd0;
    end else begin
      case (state)
        ST_HUNT: begin
          if (first_valid_s7) begin
            pos <= first_pos_s7;
            seq <= first_seq_s7;
            conj <= first_conj_s7;
            quad <= first_quad_s7;
            good_count <= 4'd1;
            fail_count <= 4'd0;
            state <= (lock_target == 4'd1) ? ST_LOCKED : ST_VERIFY;
          end
        end
        ST_VERIFY: begin
          if (check_now) begin
            if (check_pass_s7 && check_quad_ok_s7) begin
              good_count <= good_count + 4'd1;
              if (good_count + 4'd1 >= lock_target) state <= ST_LOCKED;
            end else begin
              good_count <= 4'd0;
              state <= ST_HUNT;
            end
          end
        end
        default: begin
          if (check_now) begin
            if (check_pass_s7) begin
              fail_count <= 4'd0;
              quad <= check_quad_s7;
            end else if (fail_count + 4'd1 >= unlock_target) begin
              fail_count <= 4'd0;
              good_count <= 4'd0;
              state <= ST_HUNT;
            end else begin
              fail_count <= fail_count + 4'd1;
            end
          end
          if (clear_quad) quad <= 2'd0;
        end
      endcase
    end
  end

endmodule
