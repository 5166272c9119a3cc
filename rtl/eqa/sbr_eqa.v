`include "sbr_defs.vh"

module sbr_eqa #(
    parameter P = 8,
    parameter NTAPS = 15,
    parameter VARIANT = (NTAPS > 15) ? 1 : 0
) (
    input clk,
    input rst_n,

    // equalizer input beats
    input tr_valid,
    input [`SBR_IDXW-1:0] tr_index,
    input [2*(P+1)*`SBR_SW-1:0] tr_xi,
    input [2*(P+1)*`SBR_SW-1:0] tr_xq,
    input [2*(P+1)*`SBR_SW-1:0] tr_yi,
    input [2*(P+1)*`SBR_SW-1:0] tr_yq,

    // equalizer output beats
    input eq_valid,
    input [`SBR_IDXW-1:0] eq_index,
    input [(P+1)*`SBR_YW-1:0] eq_xi,
    input [(P+1)*`SBR_YW-1:0] eq_xq,
    input [(P+1)*`SBR_YW-1:0] eq_yi,
    input [(P+1)*`SBR_YW-1:0] eq_yq,

    // decision references from carrier phase, in the equalizer output frame
    input cpr_fb_valid,
    input [`SBR_IDXW-1:0] cpr_fb_index,
    input [(P+1)*`SBR_YW-1:0] cpr_fb_xi,
    input [(P+1)*`SBR_YW-1:0] cpr_fb_xq,
    input [(P+1)*`SBR_YW-1:0] cpr_fb_yi,
    input [(P+1)*`SBR_YW-1:0] cpr_fb_yq,

    // bank swap invalidates snapshots
    input cdc_swap_ack,

    // sequencer and configuration
    input [`SBR_MODE_W-1:0] seq_eqa_mode,
    input seq_eqa_init,
    input seq_eqa_track,
    input [15:0] ctl_eqa_div_thresh,
    input [`SBR_CD_W-1:0] ctl_cd_target,

    // frame grid
    input grid_valid,
    input [`SBR_IDXW-1:0] grid_start,
    input [`SBR_FRW-1:0] grid_frame,

    // commit
    input cmt_valid,
    input cmt_now,
    input [`SBR_FRW-1:0] cmt_frame,
    input [`SBR_NTAP_W-1:0] cmt_ntaps,
    input [`SBR_SHIFT_W-1:0] cmt_mu,
    input [`SBR_SHIFT_W-1:0] cmt_mu_track,
    input cmt_mod,
    output eqa_cmt_ack,

    // tap sets
    output [4*NTAPS*2*`SBR_TAPW-1:0] eqa_taps,
    output eqa_taps_load,

    // status and events
    output [15:0] eqa_sts_err_power,
    output eqa_sts_converged,
    output [`SBR_CNTW-1:0] eqa_sts_rollback_count,
    output [`SBR_CNTW-1:0] eqa_sts_sing_count,
    output eqa_evt_diverge,
    output eqa_evt_sing,

    // polarization alignment
    input fs_align_req,
    input [3:0] fs_align_skew,
    output eqa_align_ack,
    output [`SBR_IDXW-1:0] eqa_align_index
);

  `include "sbr_params.vh"

  localparam NE = P / 8 + 1;
  localparam LV = $clog2(NE);
  localparam SW = `SBR_SW;
  localparam YW = `SBR_YW;
  localparam IDXW = `SBR_IDXW;
  localparam NTAPW = `SBR_NTAP_W;
  localparam MUW = `SBR_SHIFT_W;
  localparam CENTER = (NTAPS - 1) / 2;
  localparam XW = 4 * NTAPS * SW;
  localparam SYMW = 4 * YW;
  localparam ERRW = 64;
  localparam XSTW = IDXW + NE * XW;
  localparam YSTW = IDXW + NE * SYMW;
  localparam ADDRW = 6;
  localparam DEPTH = 1 << ADDRW;
  localparam CFGW = 2 * MUW + 1;
  localparam UW = 26 + LV;
  localparam CMA_LAT = 5;
  localparam GRAD_LAT = 5 + LV;
  localparam integer MU_ACQ = 6 + $clog2(P / 8);
  localparam [`SBR_SHIFT_W-1:0] MU_RESET = MU_ACQ[`SBR_SHIFT_W-1:0];
  localparam [`SBR_SHIFT_W-1:0] MU_TRACK_RESET = 4'd10;
  localparam GW = 15;
  localparam [GW-1:0] GAIN_UNIT = 15'd16384;
  localparam [GW-1:0] GAIN_MIN = 15'd8192;
  localparam signed [YW+GW:0] GAIN_ROUND = 8192;
  localparam CAMPUS = (VARIANT == 1);

  function [NTAPS-1:0] tap_mask;
    input [NTAPW-2:0] half_count;
    integer t;
    integer distance;
    integer half;
    begin
      tap_mask = {NTAPS{1'b0}};
      half = $signed({{(33 - NTAPW) {1'b0}}, half_count});
      for (t = 0; t < NTAPS; t = t + 1) begin
        distance = (t > CENTER) ? t - CENTER : CENTER - t;
        tap_mask[t] = (distance <= half);
      end
    end
  endfunction

  // blocks in flight are dropped by an initialization, a rollback, a kick, a singularity, a tap
  // shift or a cycle of a rebuild window
  reg rollback_q;
  reg kick_q;
  reg sing_found_q;
  wire align_q;
  wire align_rebuild;
  wire sing_q = sing_found_q | align_rebuild;
  wire rebuild_window;
  wire rebuild_last;
  wire in_window = CAMPUS ? sing_q | rebuild_window : 1'b0;
  // the first level after seq_eqa_init initializes again
  wire level_start;
  wire init = seq_eqa_init | level_start;
  wire flush = init | rollback_q | kick_q | sing_q | align_q | rebuild_window;

  // input side: stored samples of the error slots
  wire valid_t2;
  wire [IDXW-1:0] index_t2;
  wire [NE*XW-1:0] slots_t2;

  sbr_eqa_window #(
      .P(P),
      .NTAPS(NTAPS)
  ) u_window (
      .clk(clk),
      .rst_n(rst_n),
      .tr_valid(tr_valid),
      .tr_index(tr_index),
      .tr_xi(tr_xi),
      .tr_xq(tr_xq),
      .tr_yi(tr_yi),
      .tr_yq(tr_yq),
      .valid_s2(valid_t2),
      .index_s2(index_t2),
      .slots_s2(slots_t2)
  );

  // committed settings on the input stream
  wire cmt_apply_s2;

  sbr_eq_commit u_commit (
      .clk(clk),
      .rst_n(rst_n),
      .beat_valid(tr_valid),
      .beat_index(tr_index),
      .grid_valid(grid_valid),
      .grid_start(grid_start),
      .grid_frame(grid_frame),
      .cmt_valid(cmt_valid),
      .cmt_now(cmt_now),
      .cmt_frame(cmt_frame),
      .apply_s2(cmt_apply_s2)
  );

  // an even count keeps the next odd number of taps
  wire unused_ntaps_lsb = cmt_ntaps[0];

  reg [NTAPS-1:0] mask_active_q;
  reg [NTAPS-1:0] mask_pending_q;
  reg [MUW-1:0] mu_active_q;
  reg [MUW-1:0] mu_pending_q;
  reg [MUW-1:0] mu_track_active_q;
  reg [MUW-1:0] mu_track_pending_q;
  reg mod_active_q;
  reg mod_pending_q;
  reg ack_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_active_q <= {NTAPS{1'b1}};
      mask_pending_q <= {NTAPS{1'b1}};
      mu_active_q <= MU_RESET;
      mu_pending_q <= MU_RESET;
      mu_track_active_q <= MU_TRACK_RESET;
      mu_track_pending_q <= MU_TRACK_RESET;
      mod_active_q <= MOD_QPSK;
      mod_pending_q <= MOD_QPSK;
      ack_q <= 1'b0;
    end else begin
      ack_q <= cmt_apply_s2;
      if (cmt_valid) begin
        mask_pending_q <= tap_mask(cmt_ntaps[NTAPW-1:1]);
        mu_pending_q   <= cmt_mu;
        mu_track_pending_q <= cmt_mu_track;
        mod_pending_q  <= cmt_mod;
      end
      if (cmt_now) begin
        mask_active_q <= tap_mask(cmt_ntaps[NTAPW-1:1]);
        mu_active_q   <= cmt_mu;
        mu_track_active_q <= cmt_mu_track;
        mod_active_q  <= cmt_mod;
      end else if (cmt_apply_s2) begin
        mask_active_q <= mask_pending_q;
        mu_active_q   <= mu_pending_q;
        mu_track_active_q <= mu_track_pending_q;
        mod_active_q  <= mod_pending_q;
      end
    end
  end

  assign eqa_cmt_ack = ack_q;

  wire [CFGW-1:0] cfg_beat = cmt_apply_s2 ? {mod_pending_q, mu_track_pending_q, mu_pending_q} :
      {mod_active_q, mu_track_active_q, mu_active_q};

  // stores
  reg [ADDRW-1:0] in_ptr;
  reg [ADDRW-1:0] out_ptr;
  reg [ADDRW-1:0] fb_ptr;
  reg [CFGW-1:0] cfg_store[0:DEPTH-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_ptr  <= {ADDRW{1'b0}};
      out_ptr <= {ADDRW{1'b0}};
      fb_ptr  <= {ADDRW{1'b0}};
    end else begin
      if (valid_t2) begin
        in_ptr <= in_ptr + 1'b1;
      end
      if (eq_valid) begin
        out_ptr <= out_ptr + 1'b1;
      end
      if (cpr_fb_valid) begin
        fb_ptr <= fb_ptr + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (valid_t2) begin
      cfg_store[in_ptr] <= cfg_beat;
    end
  end

  wire x_rd_en;
  wire [ADDRW-1:0] x_rd_addr;
  wire [XSTW-1:0] x_rd_data;

  sbr_ram_1r1w #(
      .DW(XSTW),
      .AW(ADDRW)
  ) u_in_store (
      .clk(clk),
      .wr_en(valid_t2),
      .wr_addr(in_ptr),
      .wr_data({slots_t2, index_t2}),
      .rd_en(x_rd_en),
      .rd_addr(x_rd_addr),
      .rd_data(x_rd_data)
  );

  // output side: slots of the equalizer output
  wire [NE*SYMW-1:0] out_sym_e1;
  wire [NE-1:0] out_exists_e1;

  sbr_eqa_pick #(
      .P(P)
  ) u_pick_out (
      .clk(clk),
      .index_low(eq_index[2:0]),
      .lane_xi(eq_xi),
      .lane_xq(eq_xq),
      .lane_yi(eq_yi),
      .lane_yq(eq_yq),
      .slot_sym(out_sym_e1),
      .slot_exists(out_exists_e1)
  );

  reg valid_e1;
  reg adapt_e1;
  reg cma_e1;
  reg rde_e1;
  reg [IDXW-1:0] index_e1;
  reg [ADDRW-1:0] addr_e1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_e1 <= 1'b0;
      adapt_e1 <= 1'b0;
      cma_e1   <= 1'b0;
    end else begin
      valid_e1 <= eq_valid;
      adapt_e1 <= eq_valid & ~flush & (seq_eqa_mode != EQA_MODE_HOLD);
      cma_e1 <= eq_valid & ~flush & (seq_eqa_mode == EQA_MODE_CMA || seq_eqa_mode == EQA_MODE_RDE);
    end
  end

  always @(posedge clk) begin
    rde_e1   <= seq_eqa_mode == EQA_MODE_RDE;
    index_e1 <= eq_index;
    addr_e1  <= out_ptr;
  end

  // decision-directed gain on the stored output
  reg [GW-1:0] gain_q;
  reg valid_e2;
  reg [IDXW-1:0] index_e2;
  reg [ADDRW-1:0] addr_e2;
  reg [NE*SYMW-1:0] out_gain_e2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_e2 <= 1'b0;
    end else begin
      valid_e2 <= valid_e1;
    end
  end

  always @(posedge clk) begin
    index_e2 <= index_e1;
    addr_e2  <= addr_e1;
  end

  genvar k;
  generate
    for (k = 0; k < 4 * NE; k = k + 1) begin : g_gain
      wire signed [YW-1:0] part = out_sym_e1[YW*k+:YW];
      wire signed [YW+GW:0] product = part * $signed({1'b0, gain_q}) + GAIN_ROUND;
      wire [YW+GW:0] unused_product = product;

      always @(posedge clk) begin
        out_gain_e2[YW*k+:YW] <= product[14+:YW];
      end
    end
  endgenerate

  wire [YSTW-1:0] y_rd_data;

  sbr_ram_1r1w #(
      .DW(YSTW),
      .AW(ADDRW)
  ) u_out_store (
      .clk(clk),
      .wr_en(valid_e2),
      .wr_addr(addr_e2),
      .wr_data({out_gain_e2, index_e2}),
      .rd_en(cpr_fb_valid),
      .rd_addr(fb_ptr),
      .rd_data(y_rd_data)
  );

  // constant-modulus errors
  wire qam_e1 = cfg_store[addr_e1][2*MUW];
  wire [NE*ERRW-1:0] cma_err_e6;

  genvar j;
  genvar o;
  generate
    for (j = 0; j < NE; j = j + 1) begin : g_cma_slot
      for (o = 0; o < 2; o = o + 1) begin : g_pol
        sbr_eqa_cma u_cma (
            .clk (clk),
            .y_re(out_sym_e1[SYMW*j+2*YW*o+:YW]),
            .y_im(out_sym_e1[SYMW*j+2*YW*o+YW+:YW]),
            .rde (rde_e1),
            .qam (qam_e1),
            .c_re(cma_err_e6[ERRW*j+32*o+:16]),
            .c_im(cma_err_e6[ERRW*j+32*o+16+:16])
        );
      end
    end
  endgenerate

  reg [CMA_LAT-1:0] cma_pipe;
  reg [IDXW-1:0] index_pipe[0:CMA_LAT-1];
  reg [ADDRW-1:0] addr_pipe[0:CMA_LAT-1];
  reg [NE-1:0] exists_pipe[0:CMA_LAT-1];
  reg [CMA_LAT-1:0] rde_pipe;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cma_pipe <= {CMA_LAT{1'b0}};
    end else if (flush) begin
      cma_pipe <= {CMA_LAT{1'b0}};
    end else begin
      cma_pipe <= {cma_pipe[CMA_LAT-2:0], cma_e1};
    end
  end

  integer s;
  always @(posedge clk) begin
    index_pipe[0]  <= index_e1;
    addr_pipe[0]   <= addr_e1;
    exists_pipe[0] <= out_exists_e1;
    rde_pipe       <= {rde_pipe[CMA_LAT-2:0], rde_e1};
    for (s = 1; s < CMA_LAT; s = s + 1) begin
      index_pipe[s]  <= index_pipe[s-1];
      addr_pipe[s]   <= addr_pipe[s-1];
      exists_pipe[s] <= exists_pipe[s-1];
    end
  end

  // stage e5 requests the stored input, e6 meets it
  wire cma_e5 = cma_pipe[CMA_LAT-2];
  wire [ADDRW-1:0] addr_e5 = addr_pipe[CMA_LAT-2];
  wire [IDXW-1:0] index_e6 = index_pipe[CMA_LAT-1];
  wire [NE-1:0] exists_e6 = exists_pipe[CMA_LAT-1];
  wire rde_e6 = rde_pipe[CMA_LAT-1];

  // decision side
  wire [NE*SYMW-1:0] fb_sym_f1;
  wire [NE-1:0] fb_exists_f1;

  sbr_eqa_pick #(
      .P(P)
  ) u_pick_fb (
      .clk(clk),
      .index_low(cpr_fb_index[2:0]),
      .lane_xi(cpr_fb_xi),
      .lane_xq(cpr_fb_xq),
      .lane_yi(cpr_fb_yi),
      .lane_yq(cpr_fb_yq),
      .slot_sym(fb_sym_f1),
      .slot_exists(fb_exists_f1)
  );

  reg dd_f1;
  reg track_f1;
  reg [IDXW-1:0] index_f1;
  reg [ADDRW-1:0] addr_f1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dd_f1 <= 1'b0;
    end else begin
      dd_f1 <= cpr_fb_valid & ~flush & (seq_eqa_mode == EQA_MODE_DD);
    end
  end

  always @(posedge clk) begin
    track_f1 <= seq_eqa_track;
    index_f1 <= cpr_fb_index;
    addr_f1  <= fb_ptr;
  end

  wire [IDXW-1:0] y_tag_f1 = y_rd_data[IDXW-1:0];
  wire [NE*SYMW-1:0] y_sym_f1 = y_rd_data[IDXW+:NE*SYMW];
  reg dd_f2;
  reg y_tag_ok_f2;
  reg [IDXW-1:0] index_f2;
  reg [NE*ERRW-1:0] dd_err_f2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dd_f2 <= 1'b0;
    end else begin
      dd_f2 <= dd_f1 & ~flush;
    end
  end

  always @(posedge clk) begin
    y_tag_ok_f2 <= y_tag_f1 == index_f1;
    index_f2 <= index_f1;
  end

  generate
    for (j = 0; j < NE; j = j + 1) begin : g_dd_slot
      for (o = 0; o < 2; o = o + 1) begin : g_pol
        wire signed [YW-1:0] y_re = y_sym_f1[SYMW*j+2*YW*o+:YW];
        wire signed [YW-1:0] y_im = y_sym_f1[SYMW*j+2*YW*o+YW+:YW];
        wire signed [YW-1:0] d_re = fb_sym_f1[SYMW*j+2*YW*o+:YW];
        wire signed [YW-1:0] d_im = fb_sym_f1[SYMW*j+2*YW*o+YW+:YW];
        wire signed [  YW:0] diff_re = y_re - d_re;
        wire signed [  YW:0] diff_im = d_im - y_im;

        always @(posedge clk) begin
          if (fb_exists_f1[j]) begin
            dd_err_f2[ERRW*j+32*o+:16] <= {{(15 - YW - 2) {diff_re[YW]}}, diff_re, 2'b00};
            dd_err_f2[ERRW*j+32*o+16+:16] <= {{(15 - YW - 2) {diff_im[YW]}}, diff_im, 2'b00};
          end else begin
            dd_err_f2[ERRW*j+32*o+:32] <= 32'd0;
          end
        end
      end
    end
  endgenerate

  // stored input read, decision blocks first
  reg sel_dd_q;
  reg sel_cma_q;
  reg [MUW-1:0] mu_q;
  reg qam_q;

  assign x_rd_en   = dd_f1 | cma_e5;
  assign x_rd_addr = dd_f1 ? addr_f1 : addr_e5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_dd_q  <= 1'b0;
      sel_cma_q <= 1'b0;
    end else if (flush) begin
      sel_dd_q  <= 1'b0;
      sel_cma_q <= 1'b0;
    end else begin
      sel_dd_q  <= dd_f1;
      sel_cma_q <= cma_e5 & ~dd_f1;
    end
  end

  // tracking step for decision-directed blocks once the sequencer shifts gear
  wire [MUW-1:0] mu_entry = cfg_store[x_rd_addr][MUW-1:0];
  wire [MUW-1:0] mu_track_entry = cfg_store[x_rd_addr][2*MUW-1:MUW];
  wire qam_entry = cfg_store[x_rd_addr][2*MUW];

  // 16QAM tracks faster because a polarization rotation costs it more, but never faster than the
  // smaller of its two steps. With 31 taps the lead is one shift, because the misadjustment
  // doubles with the tap count.
  localparam [MUW:0] QAM_TRACK_LEAD = (NTAPS > 15) ? 1 : 2;
  wire [MUW:0] mu_track_less = {1'b0, mu_track_entry} - QAM_TRACK_LEAD;
  wire [MUW-1:0] mu_track_floor = (mu_entry < mu_track_entry) ? mu_entry : mu_track_entry;
  wire use_floor = mu_track_less[MUW] | (mu_track_less[MUW-1:0] < mu_track_floor);
  wire [MUW-1:0] mu_track_qam = use_floor ? mu_track_floor : mu_track_less[MUW-1:0];

  // one more step shift per doubling of the input power, one less below 26.9 codes
  wire signed [2:0] level_shift;
  reg signed [2:0] level_q;

  sbr_eqa_level #(
      .P(P)
  ) u_level (
      .clk(clk),
      .rst_n(rst_n),
      .beat_valid(tr_valid),
      .samples({tr_yq[2*SW-1:0], tr_yi[2*SW-1:0], tr_xq[2*SW-1:0], tr_xi[2*SW-1:0]}),
      .init(seq_eqa_init),
      .level_shift(level_shift),
      .level_start(level_start)
  );

  always @(posedge clk) begin
    qam_q <= qam_entry;
    level_q <= level_shift;
    if (dd_f1 & track_f1) begin
      mu_q <= qam_entry ? mu_track_qam : mu_track_entry;
    end else begin
      mu_q <= mu_entry;
    end
  end

  // block selection
  wire [IDXW-1:0] x_tag = x_rd_data[IDXW-1:0];
  wire [NE*XW-1:0] x_slots = x_rd_data[IDXW+:NE*XW];
  reg [NE*ERRW-1:0] cma_err_masked;
  integer slot;

  always @(*) begin
    for (slot = 0; slot < NE; slot = slot + 1) begin
      cma_err_masked[ERRW*slot+:ERRW] = exists_e6[slot] ? cma_err_e6[ERRW*slot+:ERRW] : {ERRW{1'b0}};
    end
  end

  wire [NE*ERRW-1:0] block_err = sel_dd_q ? dd_err_f2 : cma_err_masked;
  wire tag_ok = sel_dd_q ? (x_tag == index_f2) & dd_f2 & y_tag_ok_f2 : (x_tag == index_e6);
  wire block_valid = (sel_dd_q | sel_cma_q) & tag_ok & ~flush;

  // gradient
  wire [4*NTAPS*2*UW-1:0] grad_sums;

  sbr_eqa_grad #(
      .P(P),
      .NTAPS(NTAPS)
  ) u_grad (
      .clk(clk),
      .errors(block_err),
      .samples(x_slots),
      .sums(grad_sums)
  );

  reg [GRAD_LAT-1:0] grad_valid_pipe;
  reg [MUW-1:0] grad_mu_pipe[0:GRAD_LAT-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grad_valid_pipe <= {GRAD_LAT{1'b0}};
    end else if (flush) begin
      grad_valid_pipe <= {GRAD_LAT{1'b0}};
    end else begin
      grad_valid_pipe <= {grad_valid_pipe[GRAD_LAT-2:0], block_valid};
    end
  end

  // s + n held to the range of the shift field
  wire signed [MUW+1:0] mu_level = $signed({2'b00, mu_q}) + $signed({{(MUW - 1) {level_q[2]}}, level_q});
  wire mu_under = mu_level[MUW+1];
  wire mu_over = ~mu_level[MUW+1] & mu_level[MUW];

  always @(posedge clk) begin
    if (mu_under) begin
      grad_mu_pipe[0] <= {MUW{1'b0}};
    end else if (mu_over) begin
      grad_mu_pipe[0] <= {MUW{1'b1}};
    end else begin
      grad_mu_pipe[0] <= mu_level[MUW-1:0];
    end
    for (s = 1; s < GRAD_LAT; s = s + 1) begin
      grad_mu_pipe[s] <= grad_mu_pipe[s-1];
    end
  end

  // taps
  localparam NACC = 4 * NTAPS * 2;
  localparam ACCW = 24;

  localparam HALF = NACC * ACCW / 2;

  wire [NACC*ACCW-1:0] acc_state;
  wire [NACC*ACCW-1:0] snapshot;
  wire [NACC*ACCW-1:0] align_acc;
  wire [NACC*ACCW-1:0] kick_acc;
  reg kick_odd_q;
  wire [NTAPS*2*`SBR_TAPW-1:0] start_taps;
  wire rebuild_write;
  wire [3:0] x_peak;

  sbr_eqa_taps #(
      .NTAPS(NTAPS),
      .VARIANT(VARIANT),
      .UW(UW)
  ) u_taps (
      .clk(clk),
      .rst_n(rst_n),
      .init(init),
      .level(level_shift),
      .start_taps(start_taps),
      .restore(rollback_q | kick_q | (align_q & ~align_rebuild)),
      .restore_acc(rollback_q ? snapshot : (kick_q ? kick_acc : align_acc)),
      .orthogonal(CAMPUS ? rebuild_write : sing_q),
      .peak(x_peak),
      .rebuild_acc(snapshot[HALF+:HALF]),
      .freeze(in_window),
      .sum_valid(grad_valid_pipe[GRAD_LAT-1]),
      .sum_mu(grad_mu_pipe[GRAD_LAT-1]),
      .sums(grad_sums),
      .active(mask_active_q),
      .taps(eqa_taps),
      .acc_state(acc_state),
      .taps_load(eqa_taps_load)
  );

  // status
  wire period_end;
  wire period_good;
  wire period_bad;
  wire period_dd;
  wire period_kick;
  wire separated;
  wire deep;
  wire odd;
  wire verdict_new;
  wire verdict_separated;

  sbr_eqa_stat #(
      .P(P)
  ) u_stat (
      .clk(clk),
      .rst_n(rst_n),
      .init(flush),
      .div_thresh(ctl_eqa_div_thresh),
      .block_valid(block_valid),
      .block_dd(sel_dd_q),
      .block_rde(rde_e6),
      .block_qam(qam_q),
      .errors(block_err[ERRW*(P/8)-1:0]),
      .separated(separated),
      .deep(deep),
      .verdict_new(verdict_new),
      .verdict_separated(verdict_separated),
      .err_power(eqa_sts_err_power),
      .converged(eqa_sts_converged),
      .period_end(period_end),
      .period_good(period_good),
      .period_bad(period_bad),
      .period_dd(period_dd),
      .period_kick(period_kick)
  );

  // gain from the error power of a decision-directed period
  wire [16:0] gain_next = {2'b00, GAIN_UNIT} - {1'b0, eqa_sts_err_power};
  wire [16-GW:0] unused_gain = gain_next[16:GW];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gain_q <= GAIN_UNIT;
    end else if (init) begin
      gain_q <= GAIN_UNIT;
    end else if (period_end & period_dd) begin
      gain_q <= (eqa_sts_err_power >= {1'b0, GAIN_MIN}) ? GAIN_MIN : gain_next[GW-1:0];
    end
  end

  // snapshots and rollback
  reg snap_take_q;
  reg snap_valid_q;
  reg swap_hold_q;
  reg [`SBR_CNTW-1:0] rollback_count_q;
  wire rebuild_start = CAMPUS ? sing_q & ~init : 1'b0;
  wire rollback = period_end & period_bad & snap_valid_q & ~align_q & ~in_window;
  wire kick = period_end & period_kick & ~(period_bad & snap_valid_q) & ~align_q & ~in_window;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rollback_q <= 1'b0;
      kick_q <= 1'b0;
      kick_odd_q <= 1'b0;
      snap_take_q <= 1'b0;
      snap_valid_q <= 1'b0;
      swap_hold_q <= 1'b0;
      rollback_count_q <= {`SBR_CNTW{1'b0}};
    end else begin
      rollback_q  <= rollback & ~init;
      kick_q <= kick & ~init;
      snap_take_q <= period_end & period_good & ~init & ~cdc_swap_ack & ~swap_hold_q &
          ~align_q & ~kick_q & ~in_window;

      // taken from the verdict of the judging cycle, which a new one can replace at its end
      kick_odd_q <= odd;

      // the period that ends first after a swap still holds taps of the old bank
      if (cdc_swap_ack) begin
        swap_hold_q <= 1'b1;
      end else if (period_end) begin
        swap_hold_q <= 1'b0;
      end

      if (init || cdc_swap_ack || align_q || kick_q || rebuild_start) begin
        snap_valid_q <= 1'b0;
      end else if (snap_take_q) begin
        snap_valid_q <= 1'b1;
      end
      if (rollback_q && rollback_count_q != {`SBR_CNTW{1'b1}}) begin
        rollback_count_q <= rollback_count_q + 1'b1;
      end
    end
  end

  assign eqa_sts_rollback_count = rollback_count_q;
  assign eqa_evt_diverge = rollback_q;

  // polarization singularity
  wire singular;
  reg [`SBR_CNTW-1:0] sing_count_q;

  sbr_eqa_sing u_sing (
      .clk(clk),
      .rst_n(rst_n),
      .flush(flush),
      .beat_valid(adapt_e1),
      .sym(out_sym_e1[SYMW-1:0]),
      .singular(singular),
      .separated(separated),
      .deep(deep),
      .odd(odd),
      .verdict_new(verdict_new),
      .verdict_separated(verdict_separated)
  );

  sbr_eqa_kick #(
      .NTAPS(NTAPS)
  ) u_kick (
      .odd(kick_odd_q),
      .acc_state(acc_state),
      .kick_acc(kick_acc)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sing_found_q <= 1'b0;
      sing_count_q <= {`SBR_CNTW{1'b0}};
    end else begin
      sing_found_q <= singular & ~init & ~rollback & ~kick & ~in_window;
      if (sing_q && sing_count_q != {`SBR_CNTW{1'b1}}) begin
        sing_count_q <= sing_count_q + 1'b1;
      end
    end
  end

  assign eqa_sts_sing_count = sing_count_q;
  assign eqa_evt_sing = sing_q;

  // polarization alignment through the restore path, and a request for one source through the
  // singularity path
  wire shift_hold;
  wire shift_stale;

  sbr_eqa_shift #(
      .P(P),
      .NTAPS(NTAPS)
  ) u_shift (
      .clk(clk),
      .rst_n(rst_n),
      .tr_valid(tr_valid),
      .tr_index(tr_index),
      .align_req(fs_align_req),
      .align_skew(fs_align_skew),
      .blocked(init | rollback | kick | singular | shift_hold),
      .stale(shift_stale),
      .acc_state(acc_state),
      .shift_acc(align_acc),
      .shift(align_q),
      .rebuild(align_rebuild),
      .next_index(eqa_align_index)
  );

  // campus dispersion start and rebuild, the snapshot holding its sources and results
  generate
    if (CAMPUS) begin : g_campus
      wire [5:0] start_select;
      reg [5:0] held_select_q;
      reg window_align_q;
      reg stale_q;
      wire result_valid;
      wire [2*`SBR_TAPW-1:0] result_yx;
      wire [2*`SBR_TAPW-1:0] result_yy;
      localparam TAPW = `SBR_TAPW;
      localparam FRAC = 14;
      localparam [FRAC-1:0] ACC_HALF = 14'h2000;
      wire [2*NTAPS*2*TAPW-1:0] sources;
      reg [HALF-1:0] snap_x;
      reg [HALF-1:0] snap_y;

      sbr_eqa_start #(
          .NTAPS(NTAPS)
      ) u_start (
          .cd(ctl_cd_target),
          .level(level_shift),
          .select(start_select),
          .taps(start_taps)
      );

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          held_select_q <= 6'd0;
          window_align_q <= 1'b0;
          stale_q <= 1'b0;
        end else begin
          if (init) begin
            held_select_q <= start_select;
          end
          if (rebuild_start) begin
            window_align_q <= align_rebuild;
          end
          stale_q <= shift_stale & ~align_q;
        end
      end

      sbr_eqa_rebuild #(
          .NTAPS(NTAPS)
      ) u_rebuild (
          .clk(clk),
          .rst_n(rst_n),
          .start(rebuild_start),
          .stop(init),
          .select(held_select_q),
          .sources(sources),
          .window(rebuild_window),
          .last(rebuild_last),
          .result_valid(result_valid),
          .result_yx(result_yx),
          .result_yy(result_yy)
      );

      assign rebuild_write = rebuild_last & ~init;

      // x taps of the event cycle feed the rebuild
      always @(posedge clk) begin
        if (snap_take_q || rebuild_start) begin
          snap_x <= acc_state[HALF-1:0];
        end
      end

      genvar tap;
      genvar part;
      for (tap = 0; tap < 2 * NTAPS; tap = tap + 1) begin : g_source
        for (part = 0; part < 2; part = part + 1) begin : g_part
          assign sources[TAPW*(2*tap+part)+:TAPW] = snap_x[ACCW*(2*tap+part)+FRAC+:TAPW];
        end
      end

      // rebuilt y taps enter at the last tap and move down, one tap of each filter at a time
      for (tap = 0; tap < 2 * NTAPS; tap = tap + 1) begin : g_result
        localparam TOP = (tap == NTAPS - 1) || (tap == 2 * NTAPS - 1);
        wire [2*ACCW-1:0] entering;

        if (TOP) begin : g_top
          wire [2*TAPW-1:0] result = (tap < NTAPS) ? result_yx : result_yy;

          assign entering = {result[TAPW+:TAPW], ACC_HALF, result[TAPW-1:0], ACC_HALF};
        end else begin : g_next
          assign entering = snap_y[2*ACCW*(tap+1)+:2*ACCW];
        end

        always @(posedge clk) begin
          if (snap_take_q) begin
            snap_y[2*ACCW*tap+:2*ACCW] <= acc_state[HALF+2*ACCW*tap+:2*ACCW];
          end else if (result_valid) begin
            snap_y[2*ACCW*tap+:2*ACCW] <= entering;
          end
        end
      end

      assign snapshot = {snap_y, snap_x};

      // no shift in the window, and a -8 request is acknowledged by its write
      wire window_ack = rebuild_window & window_align_q & (rebuild_last | init);

      assign eqa_align_ack = (align_q & (~align_rebuild | init)) | window_ack;
      assign shift_hold = sing_q | (rebuild_window & ~rebuild_last) | eqa_align_ack;
      assign shift_stale = stale_q |
          (rebuild_last & ~window_align_q & ~init & fs_align_req);
      assign x_peak = 4'd0;
    end else begin : g_metro
      localparam TAP_LSB = 14;
      reg [NACC*ACCW-1:0] snap_all;
      wire [2*NTAPS*2*`SBR_TAPW-1:0] x_taps;

      // the rebuilt Y filters are centred on the X peak
      for (k = 0; k < 2 * NTAPS * 2; k = k + 1) begin : g_x_tap
        assign x_taps[`SBR_TAPW*k+:`SBR_TAPW] = acc_state[ACCW*k+TAP_LSB+:`SBR_TAPW];
      end

      sbr_eqa_peak #(
          .NTAPS(NTAPS)
      ) u_peak (
          .clk(clk),
          .rst_n(rst_n),
          .x_taps(x_taps),
          .peak(x_peak)
      );

      wire unused_campus = &{1'b0, ctl_cd_target, rebuild_last};

      always @(posedge clk) begin
        if (snap_take_q) begin
          snap_all <= acc_state;
        end
      end

      assign snapshot = snap_all;
      assign start_taps = {NTAPS * 2 * `SBR_TAPW{1'b0}};
      assign rebuild_window = 1'b0;
      assign rebuild_last = 1'b0;
      assign rebuild_write = 1'b0;
      assign eqa_align_ack = align_q;
      assign shift_hold = 1'b0;
      assign shift_stale = 1'b0;
    end
  endgenerate

endmodule
