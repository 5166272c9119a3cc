`include "sbr_defs.vh"

module sbr_fs #(
    parameter P = 8,
    parameter NTAPS = 15
) (
    input clk,
    input rst_n,

    // input beats
    input cpr_valid,
    input [`SBR_IDXW-1:0] cpr_index,
    input [(P+1)*`SBR_YW-1:0] cpr_xi,
    input [(P+1)*`SBR_YW-1:0] cpr_xq,
    input [(P+1)*`SBR_YW-1:0] cpr_yi,
    input [(P+1)*`SBR_YW-1:0] cpr_yq,

    // sequencer and configuration
    input seq_fs_en,
    input [3:0] ctl_fs_lock_n,
    input [3:0] ctl_fs_unlock_n,

    // output beats, swap and conjugation applied
    output reg fs_valid,
    output reg [`SBR_IDXW-1:0] fs_index,
    output reg [(P+1)*`SBR_YW-1:0] fs_xi,
    output reg [(P+1)*`SBR_YW-1:0] fs_xq,
    output reg [(P+1)*`SBR_YW-1:0] fs_yi,
    output reg [(P+1)*`SBR_YW-1:0] fs_yq,

    // frame grid
    output reg grid_valid,
    output reg grid_load,
    output reg [`SBR_IDXW-1:0] grid_start,
    output reg [`SBR_FRW-1:0] grid_frame,
    output reg grid_swap,
    output reg grid_conj,
    output reg [1:0] grid_quad_x,
    output reg [1:0] grid_quad_y,

    // status and events
    output reg fs_sts_lock,
    output reg fs_sts_frnum_ok,
    output reg [`SBR_CNTW-1:0] fs_sts_check_fail,
    output reg [11:0] fs_sts_pol_skew,
    output reg fs_evt_lost,

    // polarization alignment
    output reg fs_align_req,
    output reg [3:0] fs_align_skew,
    input eqa_align_ack,
    input [`SBR_IDXW-1:0] eqa_align_index
);

  `include "sbr_params.vh"

  localparam W = P + 1;
  localparam YW = `SBR_YW;
  localparam [YW-1:0] COMP_MIN = {1'b1, {(YW - 1) {1'b0}}};
  localparam [YW-1:0] COMP_MAX = {1'b0, {(YW - 1) {1'b1}}};
  localparam [1:0] GRID_ACQ = 2'd0;
  localparam [1:0] GRID_PUB = 2'd1;
  localparam [1:0] GRID_DROP = 2'd2;
  localparam TRACK_LAT = 7;
  // (NTAPS - 1) / 2, capped at the largest skew of the 4-bit request
  localparam integer SPAN_SKEW = (NTAPS - 1) / 2;
  localparam [11:0] MAX_SKEW = (SPAN_SKEW > 7) ? 12'd7 : SPAN_SKEW[11:0];

  function [YW-1:0] negate;
    input [YW-1:0] v;
    begin
      negate = (v == COMP_MIN) ? COMP_MAX : -v;
    end
  endfunction

  // input register
  reg valid_s1;
  reg [`SBR_IDXW-1:0] index_s1;
  reg [W*YW-1:0] xi_s1;
  reg [W*YW-1:0] xq_s1;
  reg [W*YW-1:0] yi_s1;
  reg [W*YW-1:0] yq_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_s1 <= 1'b0;
    else valid_s1 <= cpr_valid;
  end

  always @(posedge clk) begin
    index_s1 <= cpr_index;
    xi_s1 <= cpr_xi;
    xq_s1 <= cpr_xq;
    yi_s1 <= cpr_yi;
    yq_s1 <= cpr_yq;
  end

  // swap and conjugation
  reg apply_swap;
  reg apply_conj;
  integer m;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) fs_valid <= 1'b0;
    else fs_valid <= valid_s1;
  end

  always @(posedge clk) begin
    fs_index <= index_s1;
    fs_xi <= apply_swap ? yi_s1 : xi_s1;
    fs_yi <= apply_swap ? xi_s1 : yi_s1;
    for (m = 0; m < W; m = m + 1) begin
      if (apply_conj) begin
        fs_xq[YW*m+:YW] <= negate(apply_swap ? yq_s1[YW*m+:YW] : xq_s1[YW*m+:YW]);
        fs_yq[YW*m+:YW] <= negate(apply_swap ? xq_s1[YW*m+:YW] : yq_s1[YW*m+:YW]);
      end else begin
        fs_xq[YW*m+:YW] <= apply_swap ? yq_s1[YW*m+:YW] : xq_s1[YW*m+:YW];
        fs_yq[YW*m+:YW] <= apply_swap ? xq_s1[YW*m+:YW] : yq_s1[YW*m+:YW];
      end
    end
  end

  // correlators
  wire corr_x_valid;
  wire [11:0] corr_x_index;
  wire [W-1:0] corr_x_hit;
  wire [W-1:0] corr_x_seq;
  wire [W-1:0] corr_x_conj;
  wire [2*W-1:0] corr_x_quad;
  wire corr_y_valid;
  wire [11:0] corr_y_index;
  wire [W-1:0] corr_y_hit;
  wire [W-1:0] corr_y_seq;
  wire [W-1:0] corr_y_conj;
  wire [2*W-1:0] corr_y_quad;

  sbr_fs_corr #(
      .P(P)
  ) u_corr_x (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(cpr_valid),
      .in_index(cpr_index[11:0]),
      .in_i(cpr_xi),
      .in_q(cpr_xq),
      .out_valid(corr_x_valid),
      .out_index(corr_x_index),
      .out_hit(corr_x_hit),
      .out_seq(corr_x_seq),
      .out_conj(corr_x_conj),
      .out_quad(corr_x_quad)
  );

  sbr_fs_corr #(
      .P(P)
  ) u_corr_y (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(cpr_valid),
      .in_index(cpr_index[11:0]),
      .in_i(cpr_yi),
      .in_q(cpr_yq),
      .out_valid(corr_y_valid),
      .out_index(corr_y_index),
      .out_hit(corr_y_hit),
      .out_seq(corr_y_seq),
      .out_conj(corr_y_conj),
      .out_quad(corr_y_quad)
  );

  // tracker hold after a tap shift, released by the first beat at or above the fence
  reg align_wait;
  reg align_hold;
  reg [`SBR_IDXW-1:0] align_fence;
  reg [TRACK_LAT-1:0] release_pipe;
  wire fence_reached = $signed(cpr_index - align_fence) >= 0;
  wire release_in = align_wait && cpr_valid && fence_reached;
  wire release_now = release_pipe[TRACK_LAT-1];
  wire track_enable = seq_fs_en && !eqa_align_ack && !(align_hold && !release_now);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      align_wait   <= 1'b0;
      align_hold   <= 1'b0;
      align_fence  <= {`SBR_IDXW{1'b0}};
      release_pipe <= {TRACK_LAT{1'b0}};
    end else if (eqa_align_ack) begin
      align_wait   <= 1'b1;
      align_hold   <= 1'b1;
      align_fence  <= eqa_align_index;
      release_pipe <= {TRACK_LAT{1'b0}};
    end else begin
      if (release_in) align_wait <= 1'b0;
      if (release_now) align_hold <= 1'b0;
      release_pipe <= {release_pipe[TRACK_LAT-2:0], release_in};
    end
  end

  // trackers
  wire lock_x;
  wire [11:0] pos_x;
  wire seq_x;
  wire conj_x;
  wire [1:0] quad_x;
  wire lock_y;
  wire [11:0] pos_y;
  wire seq_y;
  wire conj_y;
  wire [1:0] quad_y;

  sbr_fs_track #(
      .P(P)
  ) u_track_x (
      .clk(clk),
      .rst_n(rst_n),
      .corr_valid(corr_x_valid),
      .corr_index(corr_x_index),
      .corr_hit(corr_x_hit),
      .corr_seq(corr_x_seq),
      .corr_conj(corr_x_conj),
      .corr_quad(corr_x_quad),
      .enable(track_enable),
      .clear_quad(grid_load),
      .lock_n(ctl_fs_lock_n),
      .unlock_n(ctl_fs_unlock_n),
      .locked(lock_x),
      .pos(pos_x),
      .seq(seq_x),
      .conj(conj_x),
      .quad(quad_x)
  );

  sbr_fs_track #(
      .P(P)
  ) u_track_y (
      .clk(clk),
      .rst_n(rst_n),
      .corr_valid(corr_y_valid),
      .corr_index(corr_y_index),
      .corr_hit(corr_y_hit),
      .corr_seq(corr_y_seq),
      .corr_conj(corr_y_conj),
      .corr_quad(corr_y_quad),
      .enable(track_enable),
      .clear_quad(grid_load),
      .lock_n(ctl_fs_lock_n),
      .unlock_n(ctl_fs_unlock_n),
      .locked(lock_y),
      .pos(pos_y),
      .seq(seq_y),
      .conj(conj_y),
      .quad(quad_y)
  );

  // frame-number reader
  wire read_done;
  wire read_stable;
  wire read_crc_ok;
  wire [`SBR_FRW-1:0] read_frame;
  wire [`SBR_IDXW-1:0] read_start;

  sbr_fs_frnum #(
      .P(P)
  ) u_frnum (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(valid_s1),
      .in_index(index_s1),
      .in_xi(xi_s1),
      .in_xq(xq_s1),
      .in_yi(yi_s1),
      .in_yq(yq_s1),
      .pos_x(pos_x),
      .seq_x(seq_x),
      .conj_x(conj_x),
      .quad_x(quad_x),
      .seq_y(seq_y),
      .conj_y(conj_y),
      .quad_y(quad_y),
      .read_done(read_done),
      .read_stable(read_stable),
      .read_crc_ok(read_crc_ok),
      .read_frame(read_frame),
      .read_start(read_start)
  );

  // grid state
  wire both_locked = lock_x && lock_y;
  wire pair_locked = both_locked && seq_x != seq_y && conj_x == conj_y;
  wire frame_lock = pair_locked && pos_x == pos_y;
  wire read_good = read_done && read_stable && read_crc_ok;
  wire read_borrow = read_start[11:0] < grid_start[11:0];
  wire [`SBR_FRW-1:0] read_frames = read_start[27:12] - grid_start[27:12] - {15'd0, read_borrow};
  wire [`SBR_FRW-1:0] predicted = grid_frame + read_frames;
  wire [11:0] boundary_lane = grid_start[11:0] - index_s1[11:0];
  wire boundary = valid_s1 && {20'd0, boundary_lane} < W;
  reg [1:0] grid_state;
  reg drop_lost;

  // alignment request
  // One training on both inputs is one source at two delays, which no shift can separate.
  // Code -8 then asks for the y filters to be rebuilt orthogonal to the x filters.
  wire [11:0] skew = pos_y - pos_x;
  wire skew_small = skew[11] ? (skew >= 12'd0 - MAX_SKEW) : (skew <= MAX_SKEW);
  wire one_source = both_locked && seq_x == seq_y;
  wire align_idle = grid_state == GRID_ACQ && seq_fs_en && !align_hold && !eqa_align_ack &&
      !fs_align_req;
  wire skew_found = pair_locked && pos_x != pos_y && skew_small;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fs_align_req  <= 1'b0;
      fs_align_skew <= 4'd0;
    end else if (eqa_align_ack) begin
      fs_align_req <= 1'b0;
    end else if (align_idle && one_source) begin
      fs_align_req  <= 1'b1;
      fs_align_skew <= `SBR_SKEW_ONE_SOURCE;
    end else if (align_idle && skew_found) begin
      fs_align_req  <= 1'b1;
      fs_align_skew <= skew[3:0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grid_state <= GRID_ACQ;
      drop_lost <= 1'b0;
      grid_valid <= 1'b0;
      grid_load <= 1'b0;
      grid_start <= {`SBR_IDXW{1'b0}};
      grid_frame <= {`SBR_FRW{1'b0}};
      grid_swap <= 1'b0;
      grid_conj <= 1'b0;
      grid_quad_x <= 2'd0;
      grid_quad_y <= 2'd0;
      apply_swap <= 1'b0;
      apply_conj <= 1'b0;
      fs_sts_lock <= 1'b0;
      fs_sts_frnum_ok <= 1'b0;
      fs_sts_check_fail <= {`SBR_CNTW{1'b0}};
      fs_sts_pol_skew <= 12'd0;
      fs_evt_lost <= 1'b0;
    end else begin
      grid_load <= 1'b0;
      fs_evt_lost <= 1'b0;
      fs_sts_lock <= frame_lock;
      fs_sts_pol_skew <= (pair_locked && pos_x != pos_y) ? pos_y - pos_x : 12'd0;

      // frame-number check while the grid is published, waiting drop included
      if (grid_state != GRID_ACQ && read_done) begin
        if (read_good && read_frame == predicted) begin
          fs_sts_frnum_ok <= 1'b1;
        end else begin
          fs_sts_frnum_ok <= 1'b0;
          if (fs_sts_check_fail != {`SBR_CNTW{1'b1}})
            fs_sts_check_fail <= fs_sts_check_fail + 1'b1;
        end
      end

      case (grid_state)
        GRID_ACQ: begin
          if (read_good && frame_lock && seq_fs_en) begin
            grid_state <= GRID_PUB;
            grid_valid <= 1'b1;
            grid_load <= 1'b1;
            grid_start <= read_start + FRAME_LEN;
            grid_frame <= read_frame + 1'b1;
            grid_swap <= seq_x;
            grid_conj <= conj_x;
            grid_quad_x <= quad_x;
            grid_quad_y <= quad_y;
            apply_swap <= seq_x;
            apply_conj <= conj_x;
            fs_sts_frnum_ok <= 1'b1;
          end
        end
        GRID_PUB: begin
          if (!both_locked || !seq_fs_en) begin
            grid_state <= GRID_DROP;
            drop_lost  <= seq_fs_en;
          end
        end
        default: begin
          if (boundary) begin
            grid_state <= GRID_ACQ;
            grid_valid <= 1'b0;
            // takes precedence over a good read decided in the same cycle
            fs_sts_frnum_ok <= 1'b0;
            fs_evt_lost <= drop_lost;
          end
        end
      endcase
    end
  end

endmodule
