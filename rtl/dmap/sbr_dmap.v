`include "sbr_defs.vh"

module sbr_dmap #(
    parameter P = 8
) (
    input clk,
    input rst_n,

    // input beats
    input fs_valid,
    input [`SBR_IDXW-1:0] fs_index,
    input [(P+1)*`SBR_YW-1:0] fs_xi,
    input [(P+1)*`SBR_YW-1:0] fs_xq,
    input [(P+1)*`SBR_YW-1:0] fs_yi,
    input [(P+1)*`SBR_YW-1:0] fs_yq,

    // frame grid
    input grid_valid,
    input [`SBR_IDXW-1:0] grid_start,
    input [`SBR_FRW-1:0] grid_frame,

    // commit
    input cmt_valid,
    input cmt_now,
    input [`SBR_FRW-1:0] cmt_frame,
    input cmt_mod,
    output reg dmap_cmt_ack,

    // llr stream
    output [P*48-1:0] m_axis_tdata,
    output m_axis_tvalid,
    output m_axis_tlast,
    output [`SBR_TUSER_W-1:0] m_axis_tuser,

    // status
    output [15:0] dmap_sts_nvar_x,
    output [15:0] dmap_sts_nvar_y
);

  `include "sbr_params.vh"

  localparam W = P + 1;
  localparam YW = `SBR_YW;
  localparam OFFW = (P > 32) ? 6 : (P > 16) ? 5 : (P > 8) ? 4 : 3;
  localparam integer START_EDGE_I = 4096 - W;
  localparam integer FIRST_LOW_I = 66 - W;
  localparam [11:0] START_EDGE = START_EDGE_I[11:0];
  localparam [11:0] LAST_EDGE = START_EDGE_I[11:0];
  localparam [11:0] FIRST_LOW = FIRST_LOW_I[11:0];
  localparam [11:0] FIRST_DATA = 12'd65;
  localparam integer HEAD_I = 63;
  localparam [OFFW-1:0] HEAD = HEAD_I[OFFW-1:0];

  // working grid, taken while idle and released at a frame start without a grid
  reg grid_held;
  reg [`SBR_IDXW-1:0] held_start;
  reg [`SBR_FRW-1:0] held_frame;
  wire [11:0] pos_now = fs_index[11:0] - held_start[11:0];
  wire start_now = fs_valid && grid_held && (pos_now == 12'd0 || pos_now > START_EDGE);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grid_held  <= 1'b0;
      held_start <= {`SBR_IDXW{1'b0}};
      held_frame <= {`SBR_FRW{1'b0}};
    end else if (start_now && !grid_valid) begin
      grid_held <= 1'b0;
    end else if (!grid_held && grid_valid) begin
      grid_held  <= 1'b1;
      held_start <= grid_start;
      held_frame <= grid_frame;
    end
  end

  // position of lane 0
  reg valid_d1;
  reg start_d1;
  reg emit_d1;
  reg [11:0] pos_d1;
  reg [`SBR_FRW-1:0] frames_d1;
  reg [`SBR_FRW-1:0] frame_d1;
  reg [W*YW-1:0] xi_d1;
  reg [W*YW-1:0] xq_d1;
  reg [W*YW-1:0] yi_d1;
  reg [W*YW-1:0] yq_d1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_d1 <= 1'b0;
      start_d1 <= 1'b0;
      emit_d1  <= 1'b0;
    end else begin
      valid_d1 <= fs_valid && grid_held;
      start_d1 <= start_now;
      emit_d1  <= start_now && grid_valid;
    end
  end

  always @(posedge clk) begin
    pos_d1 <= pos_now;
    frames_d1 <= fs_index[27:12] - held_start[27:12] - {15'd0, fs_index[11:0] < held_start[11:0]};
    frame_d1 <= held_frame;
    xi_d1 <= fs_xi;
    xq_d1 <= fs_xq;
    yi_d1 <= fs_yi;
    yq_d1 <= fs_yq;
  end

  // lane positions and packing offsets
  reg [12:0] lane_pos;
  reg [W-1:0] data_lane;
  reg [2*W-1:0] skip_lane;
  integer m;
  wire [OFFW-1:0] base = pos_d1[OFFW-1:0] - HEAD - pos_d1[OFFW+4:5];
  wire last_d1 = pos_d1 >= LAST_EDGE;
  wire first_d1 = pos_d1 >= FIRST_LOW && pos_d1 <= FIRST_DATA;
  wire [`SBR_FRW-1:0] start_frame = frame_d1 + frames_d1 + {15'd0, pos_d1 != 12'd0};

  always @* begin
    for (m = 0; m < W; m = m + 1) begin
      lane_pos = {1'b0, pos_d1} + m[12:0];
      data_lane[m] = lane_pos[11:0] > 12'd64 && lane_pos[4:0] != 5'd0 && !lane_pos[12];
      skip_lane[2*m+:2] = lane_pos[6:5] - pos_d1[6:5];
    end
  end

  // frame state: emission, modulation and gains
  reg frame_emit;
  reg frame_qam;
  reg active_qam;
  reg pending;
  reg [`SBR_FRW-1:0] pending_frame;
  reg pending_qam;
  wire [`SBR_FRW-1:0] pending_diff = start_frame - pending_frame;
  wire switch_now = valid_d1 && start_d1 && pending && pending_diff < 16'h8000;
  wire [15:0] nvar_x;
  wire [15:0] nvar_y;
  wire [19:0] cur_gq_x;
  wire [19:0] cur_gm_x;
  wire [25:0] cur_off_x;
  wire [19:0] cur_gq_y;
  wire [19:0] cur_gm_y;
  wire [25:0] cur_off_y;
  wire frame_end = valid_d1 && last_d1 && frame_emit;
  wire frame_start = valid_d1 && start_d1 && emit_d1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_emit <= 1'b0;
      frame_qam <= MOD_QPSK;
      active_qam <= MOD_QPSK;
      pending <= 1'b0;
      pending_frame <= {`SBR_FRW{1'b0}};
      pending_qam <= MOD_QPSK;
      dmap_cmt_ack <= 1'b0;
    end else begin
      dmap_cmt_ack <= 1'b0;
      if (valid_d1 && start_d1) begin
        frame_emit <= emit_d1;
        frame_qam  <= switch_now ? pending_qam : active_qam;
      end
      if (switch_now) begin
        active_qam <= pending_qam;
        pending <= 1'b0;
        dmap_cmt_ack <= 1'b1;
      end
      if (cmt_now) begin
        active_qam <= cmt_mod;
        frame_qam <= cmt_mod;
        pending <= 1'b0;
      end else if (cmt_valid) begin
        pending <= 1'b1;
        pending_frame <= cmt_frame;
        pending_qam <= cmt_mod;
      end
    end
  end

  // beat registers for the lanes
  reg valid_d2;
  reg [W-1:0] used_d2;
  reg [2*W-1:0] skip_d2;
  reg [OFFW-1:0] offset_d2;
  reg qam_d2;
  reg first_d2;
  reg last_d2;
  reg [26:0] minus_off_x_d2;
  reg [26:0] minus_off_y_d2;
  reg [W*YW-1:0] xi_d2;
  reg [W*YW-1:0] xq_d2;
  reg [W*YW-1:0] yi_d2;
  reg [W*YW-1:0] yq_d2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_d2 <= 1'b0;
      used_d2  <= {W{1'b0}};
    end else begin
      valid_d2 <= valid_d1;
      used_d2  <= (valid_d1 && frame_emit) ? data_lane : {W{1'b0}};
    end
  end

  always @(posedge clk) begin
    skip_d2 <= skip_lane;
    offset_d2 <= base;
    qam_d2 <= frame_qam;
    first_d2 <= first_d1;
    last_d2 <= last_d1;
    minus_off_x_d2 <= -{1'b0, cur_off_x};
    minus_off_y_d2 <= -{1'b0, cur_off_y};
    xi_d2 <= xi_d1;
    xq_d2 <= xq_d1;
    yi_d2 <= yi_d1;
    yq_d2 <= yq_d1;
  end

  // llr lanes
  // every lane registers its own copy of the gains, because one register driving all
  // lanes misses the clock at P = 64 on its fan-out
  wire [19:0] gain_x_d1 = frame_qam ? cur_gm_x : cur_gq_x;
  wire [19:0] gain_y_d1 = frame_qam ? cur_gm_y : cur_gq_y;
  wire [W*48-1:0] lane_slot;
  wire [W*19-1:0] lane_dist_x;
  wire [W*19-1:0] lane_dist_y;
  genvar g;

  generate
    for (g = 0; g < W; g = g + 1) begin : g_lane
      sbr_dmap_lane u_lane (
          .clk(clk),
          .xi(xi_d2[YW*g+:YW]),
          .xq(xq_d2[YW*g+:YW]),
          .yi(yi_d2[YW*g+:YW]),
          .yq(yq_d2[YW*g+:YW]),
          .used(used_d2[g]),
          .qam(qam_d2),
          .gain_x_d1(gain_x_d1),
          .gain_y_d1(gain_y_d1),
          .minus_offset_x(minus_off_x_d2),
          .minus_offset_y(minus_off_y_d2),
          .slot(lane_slot[48*g+:48]),
          .dist_x(lane_dist_x[19*g+:19]),
          .dist_y(lane_dist_y[19*g+:19])
      );
    end
  endgenerate

  // beat tags along the lane pipeline
  reg [2:0] valid_pipe;
  reg [3*W-1:0] used_pipe;
  reg [3*2*W-1:0] skip_pipe;
  reg [3*OFFW-1:0] offset_pipe;
  reg [2:0] qam_pipe;
  reg [2:0] first_pipe;
  reg [2:0] last_pipe;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe <= 3'd0;
      used_pipe  <= {3 * W{1'b0}};
    end else begin
      valid_pipe <= {valid_pipe[1:0], valid_d2};
      used_pipe  <= {used_pipe[2*W-1:0], used_d2};
    end
  end

  always @(posedge clk) begin
    skip_pipe <= {skip_pipe[4*W-1:0], skip_d2};
    offset_pipe <= {offset_pipe[2*OFFW-1:0], offset_d2};
    qam_pipe <= {qam_pipe[1:0], qam_d2};
    first_pipe <= {first_pipe[1:0], first_d2};
    last_pipe <= {last_pipe[1:0], last_d2};
  end

  wire valid_d5 = valid_pipe[2];
  wire [W-1:0] used_d5 = used_pipe[2*W+:W];
  wire beat_used_d5 = valid_d5 && (|used_d5);

  // noise estimates
  sbr_dmap_gain #(
      .P(P)
  ) u_gain_x (
      .clk(clk),
      .rst_n(rst_n),
      .beat_valid(beat_used_d5),
      .beat_last(last_pipe[2]),
      .distance(lane_dist_x),
      .frame_end(frame_end),
      .frame_start(frame_start),
      .nvar(nvar_x),
      .gain_qpsk(cur_gq_x),
      .gain_qam(cur_gm_x),
      .offset_qam(cur_off_x)
  );

  sbr_dmap_gain #(
      .P(P)
  ) u_gain_y (
      .clk(clk),
      .rst_n(rst_n),
      .beat_valid(beat_used_d5),
      .beat_last(last_pipe[2]),
      .distance(lane_dist_y),
      .frame_end(frame_end),
      .frame_start(frame_start),
      .nvar(nvar_y),
      .gain_qpsk(cur_gq_y),
      .gain_qam(cur_gm_y),
      .offset_qam(cur_off_y)
  );

  assign dmap_sts_nvar_x = nvar_x;
  assign dmap_sts_nvar_y = nvar_y;

  // packing
  sbr_dmap_pack #(
      .P(P),
      .OFFW(OFFW)
  ) u_pack (
      .clk(clk),
      .rst_n(rst_n),
      .beat_valid(valid_d5),
      .words(lane_slot),
      .used(used_d5),
      .skip(skip_pipe[4*W+:2*W]),
      .offset(offset_pipe[2*OFFW+:OFFW]),
      .qam(qam_pipe[2]),
      .first(first_pipe[2]),
      .last(last_pipe[2]),
      .m_axis_tdata(m_axis_tdata),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tlast(m_axis_tlast),
      .m_axis_tuser(m_axis_tuser)
  );

endmodule
