`include "sbr_defs.vh"

module sbr_cpr #(
    parameter P = 8
) (
    input clk,
    input rst_n,

    // input beats
    input foe_valid,
    input [`SBR_IDXW-1:0] foe_index,
    input [(P+1)*`SBR_YW-1:0] foe_xi,
    input [(P+1)*`SBR_YW-1:0] foe_xq,
    input [(P+1)*`SBR_YW-1:0] foe_yi,
    input [(P+1)*`SBR_YW-1:0] foe_yq,
    input [(P+1)*`SBR_PHW-1:0] foe_phase,

    // frame grid
    input grid_valid,
    input grid_load,
    input [`SBR_IDXW-1:0] grid_start,
    input [`SBR_FRW-1:0] grid_frame,
    input grid_swap,
    input grid_conj,
    input [1:0] grid_quad_x,
    input [1:0] grid_quad_y,

    // commit
    input cmt_valid,
    input cmt_now,
    input [`SBR_FRW-1:0] cmt_frame,
    input cmt_mod,
    output cpr_cmt_ack,

    // sequencer and configuration
    input seq_cpr_en,
    input [2:0] ctl_cpr_slip_n,

    // output beats
    output cpr_valid,
    output [`SBR_IDXW-1:0] cpr_index,
    output [(P+1)*`SBR_YW-1:0] cpr_xi,
    output [(P+1)*`SBR_YW-1:0] cpr_xq,
    output [(P+1)*`SBR_YW-1:0] cpr_yi,
    output [(P+1)*`SBR_YW-1:0] cpr_yq,

    // decision references for adaptation
    output cpr_fb_valid,
    output [`SBR_IDXW-1:0] cpr_fb_index,
    output [(P+1)*`SBR_YW-1:0] cpr_fb_xi,
    output [(P+1)*`SBR_YW-1:0] cpr_fb_xq,
    output [(P+1)*`SBR_YW-1:0] cpr_fb_yi,
    output [(P+1)*`SBR_YW-1:0] cpr_fb_yq,

    // window phase for fine frequency
    output cpr_phase_valid,
    output [`SBR_PHW-1:0] cpr_phase_x,
    output [`SBR_PHW-1:0] cpr_phase_y,

    // status and events
    output cpr_sts_lock,
    output [`SBR_CNTW-1:0] cpr_sts_slip_count,
    output cpr_evt_slip
);

  localparam W = P + 1;
  localparam YW = `SBR_YW;
  localparam PHW = `SBR_PHW;
  localparam IDXW = `SBR_IDXW;
  localparam CNTW = `SBR_CNTW;
  localparam E = P / 32 + 1;
  localparam NS = (W + 31) / 32;
  localparam WIN = 32;
  localparam UW = 10;
  localparam GW = 4 * UW;
  localparam EST_LAT = 12;
  localparam READ_LAT = 13;
  localparam DEC_LAT = 18;
  localparam PILOT_LAT = 3;
  localparam [CNTW-1:0] COUNT_MAX = {CNTW{1'b1}};

  // window collection

  wire [W*GW-1:0] lanes_u;

  genvar m;
  generate
    for (m = 0; m < W; m = m + 1) begin : g_reduce
      assign lanes_u[m*GW+0*UW+:UW] = foe_xi[m*YW+2+:UW];
      assign lanes_u[m*GW+1*UW+:UW] = foe_xq[m*YW+2+:UW];
      assign lanes_u[m*GW+2*UW+:UW] = foe_yi[m*YW+2+:UW];
      assign lanes_u[m*GW+3*UW+:UW] = foe_yq[m*YW+2+:UW];
      wire unused_fraction = &{1'b0, foe_xi[m*YW+:2], foe_xq[m*YW+:2], foe_yi[m*YW+:2], foe_yq[m*YW+:2]};
    end
  endgenerate

  wire [E*WIN*GW-1:0] win_data;
  wire [E-1:0] win_done;
  wire [E-1:0] win_full;

  sbr_cpr_gather #(
      .P (P),
      .DW(GW)
  ) u_gather (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(foe_valid),
      .in_offset(foe_index[4:0]),
      .in_data(lanes_u),
      .out_data(win_data),
      .out_done(win_done),
      .out_full(win_full)
  );

  // modulation per lane, one cycle later
  wire [W-1:0] lane_mod_s1;
  reg valid_s1;
  reg [4:0] offset_s1;

  sbr_cpr_cmt #(
      .P(P)
  ) u_cmt (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(foe_valid),
      .in_index(foe_index),
      .grid_valid(grid_valid),
      .grid_load(grid_load),
      .grid_start(grid_start),
      .grid_frame(grid_frame),
      .cmt_valid(cmt_valid),
      .cmt_now(cmt_now),
      .cmt_frame(cmt_frame),
      .cmt_mod(cmt_mod),
      .lane_mod_s1(lane_mod_s1),
      .ack(cpr_cmt_ack)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= foe_valid;
    end
  end

  always @(posedge clk) begin
    offset_s1 <= foe_index[4:0];
  end

  wire [E*WIN-1:0] win_mod_s1;
  wire [E-1:0] mod_done_unused;
  wire [E-1:0] mod_full_unused;

  sbr_cpr_gather #(
      .P (P),
      .DW(1)
  ) u_gather_mod (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(valid_s1),
      .in_offset(offset_s1),
      .in_data(lane_mod_s1),
      .out_data(win_mod_s1),
      .out_done(mod_done_unused),
      .out_full(mod_full_unused)
  );

  wire unused_mod_flags = &{1'b0, mod_done_unused, mod_full_unused};

  // phase search

  wire [4:0] offset_y;
  wire [E-1:0] est_valid;
  wire [E*6-1:0] est_n;
  wire [E*6-1:0] est_n_y;
  wire [E*2-1:0] est_quad_y;
  wire [E*3-1:0] est_coarse_x;
  wire [E*3-1:0] est_coarse_y;

  genvar e;
  genvar o;
  generate
    for (e = 0; e < E; e = e + 1) begin : g_engine
      wire [WIN*UW-1:0] x_i;
      wire [WIN*UW-1:0] x_q;
      wire [WIN*UW-1:0] y_i;
      wire [WIN*UW-1:0] y_q;
      for (o = 0; o < WIN; o = o + 1) begin : g_slot
        assign x_i[o*UW+:UW] = win_data[(e*WIN+o)*GW+0*UW+:UW];
        assign x_q[o*UW+:UW] = win_data[(e*WIN+o)*GW+1*UW+:UW];
        assign y_i[o*UW+:UW] = win_data[(e*WIN+o)*GW+2*UW+:UW];
        assign y_q[o*UW+:UW] = win_data[(e*WIN+o)*GW+3*UW+:UW];
      end

      sbr_cpr_bps u_bps (
          .clk(clk),
          .rst_n(rst_n),
          .in_valid(win_done[e] && win_full[e]),
          .in_xi(x_i),
          .in_xq(x_q),
          .in_yi(y_i),
          .in_yq(y_q),
          .in_offset(offset_y),
          .in_mod_s1(win_mod_s1[e*WIN+:WIN]),
          .out_valid(est_valid[e]),
          .out_index(est_n[e*6+:6]),
          .out_index_y(est_n_y[e*6+:6]),
          .out_quad_y(est_quad_y[e*2+:2]),
          .out_coarse_x(est_coarse_x[e*3+:3]),
          .out_coarse_y(est_coarse_y[e*3+:3])
      );
    end
  endgenerate

  // finished windows and their history slots, carried to the estimates
  reg [E-1:0] done_d[1:EST_LAT];
  reg [3*E-1:0] slot_d[1:EST_LAT];
  reg [3*E-1:0] slot_c;
  integer i;
  integer k;

  always @(*) begin
    for (k = 0; k < E; k = k + 1) begin
      slot_c[k*3+:3] = foe_index[7:5] + k[2:0];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 1; i <= EST_LAT; i = i + 1) begin
        done_d[i] <= {E{1'b0}};
      end
    end else begin
      done_d[1] <= win_done;
      for (i = 2; i <= EST_LAT; i = i + 1) begin
        done_d[i] <= done_d[i-1];
      end
    end
  end

  always @(posedge clk) begin
    slot_d[1] <= slot_c;
    for (i = 2; i <= EST_LAT; i = i + 1) begin
      slot_d[i] <= slot_d[i-1];
    end
  end

  // unwrap, history and window reports
  wire [1:0] qc_x;
  wire [1:0] qc_y;
  wire [8*9-1:0] hist_x_flat;
  wire [8*9-1:0] hist_y_flat;
  wire report_q;
  wire [PHW-1:0] report_x_q;
  wire [PHW-1:0] report_y_q;
  wire lock;

  sbr_cpr_unwrap #(
      .P(P)
  ) u_unwrap (
      .clk(clk),
      .rst_n(rst_n),
      .enable(seq_cpr_en),
      .done(done_d[EST_LAT]),
      .slot(slot_d[EST_LAT]),
      .est_valid(est_valid),
      .est_n(est_n),
      .est_n_y(est_n_y),
      .est_quad_y(est_quad_y),
      .est_coarse_x(est_coarse_x),
      .est_coarse_y(est_coarse_y),
      .hist_x_flat(hist_x_flat),
      .hist_y_flat(hist_y_flat),
      .offset(offset_y),
      .report_valid(report_q),
      .report_x(report_x_q),
      .report_y(report_y_q),
      .lock_out(lock)
  );

  // symbol delay to the history read

  reg valid_d[1:DEC_LAT + 1];
  reg [IDXW-1:0] index_d[1:DEC_LAT + 1];
  reg [W*YW-1:0] xi_d[1:READ_LAT];
  reg [W*YW-1:0] xq_d[1:READ_LAT];
  reg [W*YW-1:0] yi_d[1:READ_LAT];
  reg [W*YW-1:0] yq_d[1:READ_LAT];
  reg [W*PHW-1:0] phase_d[1:READ_LAT];
  reg [W-1:0] mod_d[2:DEC_LAT];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = 1; i <= DEC_LAT + 1; i = i + 1) begin
        valid_d[i] <= 1'b0;
      end
    end else begin
      valid_d[1] <= foe_valid;
      for (i = 2; i <= DEC_LAT + 1; i = i + 1) begin
        valid_d[i] <= valid_d[i-1];
      end
    end
  end

  always @(posedge clk) begin
    index_d[1] <= foe_index;
    xi_d[1] <= foe_xi;
    xq_d[1] <= foe_xq;
    yi_d[1] <= foe_yi;
    yq_d[1] <= foe_yq;
    phase_d[1] <= foe_phase;
    for (i = 2; i <= DEC_LAT + 1; i = i + 1) begin
      index_d[i] <= index_d[i-1];
    end
    for (i = 2; i <= READ_LAT; i = i + 1) begin
      xi_d[i] <= xi_d[i-1];
      xq_d[i] <= xq_d[i-1];
      yi_d[i] <= yi_d[i-1];
      yq_d[i] <= yq_d[i-1];
      phase_d[i] <= phase_d[i-1];
    end
    mod_d[2] <= lane_mod_s1;
    for (i = 3; i <= DEC_LAT; i = i + 1) begin
      mod_d[i] <= mod_d[i-1];
    end
  end

  // derotation and decisions

  reg [1:0] qc_read_x_d[14:DEC_LAT-1];
  reg [1:0] qc_read_y_d[14:DEC_LAT-1];
  reg [W-1:0] est_x_d[14:DEC_LAT-1];
  reg [W-1:0] est_y_d[14:DEC_LAT-1];
  wire [W-1:0] est_x_rd;
  wire [W-1:0] est_y_rd;
  wire [W*YW-1:0] rot_xi;
  wire [W*YW-1:0] rot_xq;
  wire [W*YW-1:0] rot_yi;
  wire [W*YW-1:0] rot_yq;
  wire [W*YW-1:0] out_xi;
  wire [W*YW-1:0] out_xq;
  wire [W*YW-1:0] out_yi;
  wire [W*YW-1:0] out_yq;
  wire [W*YW-1:0] fb_xi;
  wire [W*YW-1:0] fb_xq;
  wire [W*YW-1:0] fb_yi;
  wire [W*YW-1:0] fb_yq;

  always @(posedge clk) begin
    qc_read_x_d[14] <= qc_x;
    qc_read_y_d[14] <= qc_y;
    est_x_d[14] <= est_x_rd;
    est_y_d[14] <= est_y_rd;
    for (i = 15; i <= DEC_LAT - 1; i = i + 1) begin
      qc_read_x_d[i] <= qc_read_x_d[i-1];
      qc_read_y_d[i] <= qc_read_y_d[i-1];
      est_x_d[i] <= est_x_d[i-1];
      est_y_d[i] <= est_y_d[i-1];
    end
  end

  genvar pol;
  generate
    for (m = 0; m < W; m = m + 1) begin : g_lane
      localparam [7:0] LANE = m;
      wire [7:0] lane_pos = index_d[READ_LAT][7:0] + LANE;
      // a window is derotated with the estimate of the window before it, which is always
      // ready by cycle 13 however the windows fall into beats
      wire [2:0] read_slot = lane_pos[7:5] - 3'd1;
      wire unused_pos = &{1'b0, lane_pos[4:0]};
      wire mod_late = mod_d[DEC_LAT][m];

      for (pol = 0; pol < 2; pol = pol + 1) begin : g_pol
        wire [8:0] entry = (pol == 0) ? hist_x_flat[read_slot*9+:9] : hist_y_flat[read_slot*9+:9];
        wire [YW-1:0] rot_i;
        wire [YW-1:0] rot_q;
        wire [YW-1:0] lane_i;
        wire [YW-1:0] lane_q;
        wire [YW-1:0] lane_fb_i;
        wire [YW-1:0] lane_fb_q;

        sbr_cpr_derot u_derot (
            .clk(clk),
            .entry(entry),
            .qc_cur((pol == 0) ? qc_x : qc_y),
            .in_i((pol == 0) ? xi_d[READ_LAT][m*YW+:YW] : yi_d[READ_LAT][m*YW+:YW]),
            .in_q((pol == 0) ? xq_d[READ_LAT][m*YW+:YW] : yq_d[READ_LAT][m*YW+:YW]),
            .in_phase(phase_d[READ_LAT][m*PHW+:PHW]),
            .mod_s16(mod_d[16][m]),
            .mod_s18(mod_late),
            .rot_i(rot_i),
            .rot_q(rot_q),
            .out_i(lane_i),
            .out_q(lane_q),
            .fb_i(lane_fb_i),
            .fb_q(lane_fb_q)
        );

        if (pol == 0) begin : g_x
          assign rot_xi[m*YW+:YW] = rot_i;
          assign rot_xq[m*YW+:YW] = rot_q;
          assign est_x_rd[m] = entry[8];
          assign out_xi[m*YW+:YW] = lane_i;
          assign out_xq[m*YW+:YW] = lane_q;
          assign fb_xi[m*YW+:YW] = lane_fb_i;
          assign fb_xq[m*YW+:YW] = lane_fb_q;
        end else begin : g_y
          assign rot_yi[m*YW+:YW] = rot_i;
          assign rot_yq[m*YW+:YW] = rot_q;
          assign est_y_rd[m] = entry[8];
          assign out_yi[m*YW+:YW] = lane_i;
          assign out_yq[m*YW+:YW] = lane_q;
          assign fb_yi[m*YW+:YW] = lane_fb_i;
          assign fb_yq[m*YW+:YW] = lane_fb_q;
        end
      end
    end
  endgenerate

  // pilots and slips

  wire [NS-1:0] slot_valid_s3;
  wire [NS*7-1:0] slot_lane_s3;
  wire [NS*2-1:0] slot_quad_x_s3;
  wire [NS*2-1:0] slot_quad_y_s3;

  sbr_cpr_pilot #(
      .P(P)
  ) u_pilot (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(foe_valid),
      .in_index(foe_index[27:0]),
      .grid_valid(grid_valid),
      .grid_start(grid_start[27:0]),
      .grid_frame(grid_frame),
      .grid_swap(grid_swap),
      .grid_conj(grid_conj),
      .slot_valid(slot_valid_s3),
      .slot_lane(slot_lane_s3),
      .slot_quad_x(slot_quad_x_s3),
      .slot_quad_y(slot_quad_y_s3)
  );

  reg [NS-1:0] slot_valid_d[PILOT_LAT+1:DEC_LAT-1];
  reg [NS*7-1:0] slot_lane_d[PILOT_LAT+1:DEC_LAT-1];
  reg [NS*2-1:0] slot_quad_x_d[PILOT_LAT+1:DEC_LAT-1];
  reg [NS*2-1:0] slot_quad_y_d[PILOT_LAT+1:DEC_LAT-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (i = PILOT_LAT + 1; i <= DEC_LAT - 1; i = i + 1) begin
        slot_valid_d[i] <= {NS{1'b0}};
      end
    end else begin
      slot_valid_d[PILOT_LAT+1] <= slot_valid_s3;
      for (i = PILOT_LAT + 2; i <= DEC_LAT - 1; i = i + 1) begin
        slot_valid_d[i] <= slot_valid_d[i-1];
      end
    end
  end

  always @(posedge clk) begin
    slot_lane_d[PILOT_LAT+1] <= slot_lane_s3;
    slot_quad_x_d[PILOT_LAT+1] <= slot_quad_x_s3;
    slot_quad_y_d[PILOT_LAT+1] <= slot_quad_y_s3;
    for (i = PILOT_LAT + 2; i <= DEC_LAT - 1; i = i + 1) begin
      slot_lane_d[i] <= slot_lane_d[i-1];
      slot_quad_x_d[i] <= slot_quad_x_d[i-1];
      slot_quad_y_d[i] <= slot_quad_y_d[i-1];
    end
  end

  wire [W-1:0] neg_xi;
  wire [W-1:0] neg_xq;
  wire [W-1:0] neg_yi;
  wire [W-1:0] neg_yq;

  generate
    for (m = 0; m < W; m = m + 1) begin : g_sign
      assign neg_xi[m] = rot_xi[m*YW+YW-1];
      assign neg_xq[m] = rot_xq[m*YW+YW-1];
      assign neg_yi[m] = rot_yi[m*YW+YW-1];
      assign neg_yq[m] = rot_yq[m*YW+YW-1];
    end
  endgenerate

  wire [1:0] corr_x;
  wire [1:0] corr_y;
  wire declared_x;
  wire declared_y;
  wire [7:0] start_x;
  wire [7:0] start_y;

  sbr_cpr_slip #(
      .P(P)
  ) u_slip_x (
      .clk(clk),
      .rst_n(rst_n),
      .enable(seq_cpr_en),
      .slip_n(ctl_cpr_slip_n),
      .slot_valid(slot_valid_d[DEC_LAT-1]),
      .slot_lane(slot_lane_d[DEC_LAT-1]),
      .slot_quad(slot_quad_x_d[DEC_LAT-1]),
      .lane_est(est_x_d[DEC_LAT-1]),
      .qc_read(qc_read_x_d[DEC_LAT-1]),
      .index_low(index_d[DEC_LAT-1][12:0]),
      .lane_neg_i(neg_xi),
      .lane_neg_q(neg_xq),
      .load(grid_load),
      .load_quad(grid_quad_x),
      .qc(qc_x),
      .corr(corr_x),
      .declared(declared_x),
      .start_window(start_x)
  );

  sbr_cpr_slip #(
      .P(P)
  ) u_slip_y (
      .clk(clk),
      .rst_n(rst_n),
      .enable(seq_cpr_en),
      .slip_n(ctl_cpr_slip_n),
      .slot_valid(slot_valid_d[DEC_LAT-1]),
      .slot_lane(slot_lane_d[DEC_LAT-1]),
      .slot_quad(slot_quad_y_d[DEC_LAT-1]),
      .lane_est(est_y_d[DEC_LAT-1]),
      .qc_read(qc_read_y_d[DEC_LAT-1]),
      .index_low(index_d[DEC_LAT-1][12:0]),
      .lane_neg_i(neg_yi),
      .lane_neg_q(neg_yq),
      .load(grid_load),
      .load_quad(grid_quad_y),
      .qc(qc_y),
      .corr(corr_y),
      .declared(declared_y),
      .start_window(start_y)
  );

  // slip count and event
  reg [CNTW-1:0] slip_count;
  reg slip_evt;
  wire [1:0] declared_sum = {1'b0, declared_x} + {1'b0, declared_y};
  wire [CNTW:0] count_sum = {1'b0, slip_count} + {{(CNTW - 1) {1'b0}}, declared_sum};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slip_count <= {CNTW{1'b0}};
      slip_evt <= 1'b0;
    end else begin
      slip_count <= count_sum[CNTW] ? COUNT_MAX : count_sum[CNTW-1:0];
      slip_evt <= (declared_sum != 2'd0);
    end
  end

  // hold buffer and retroactive slip correction
  wire [3:0] hold_gen;
  // slip generation seen by each beat at its history read
  reg [3:0] beat_gen_d[14:DEC_LAT + 1];

  always @(posedge clk) begin
    beat_gen_d[14] <= hold_gen;
    for (i = 15; i <= DEC_LAT + 1; i = i + 1) begin
      beat_gen_d[i] <= beat_gen_d[i-1];
    end
  end

  sbr_cpr_hold #(
      .P(P)
  ) u_hold (
      .clk(clk),
      .rst_n(rst_n),
      .declared_x(declared_x),
      .corr_x(corr_x),
      .start_x(start_x),
      .declared_y(declared_y),
      .corr_y(corr_y),
      .start_y(start_y),
      .gen(hold_gen),
      .in_valid(valid_d[DEC_LAT+1]),
      .in_index(index_d[DEC_LAT+1]),
      .in_gen(beat_gen_d[DEC_LAT+1]),
      .in_xi(out_xi),
      .in_xq(out_xq),
      .in_yi(out_yi),
      .in_yq(out_yq),
      .out_valid(cpr_valid),
      .out_index(cpr_index),
      .out_xi(cpr_xi),
      .out_xq(cpr_xq),
      .out_yi(cpr_yi),
      .out_yq(cpr_yq)
  );

  // outputs

  assign cpr_fb_valid = valid_d[DEC_LAT+1];
  assign cpr_fb_index = index_d[DEC_LAT+1];
  assign cpr_fb_xi = fb_xi;
  assign cpr_fb_xq = fb_xq;
  assign cpr_fb_yi = fb_yi;
  assign cpr_fb_yq = fb_yq;
  assign cpr_phase_valid = report_q;
  assign cpr_phase_x = report_x_q;
  assign cpr_phase_y = report_y_q;
  assign cpr_sts_lock = lock;
  assign cpr_sts_slip_count = slip_count;
  assign cpr_evt_slip = slip_evt;

endmodule
