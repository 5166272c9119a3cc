`include "sbr_defs.vh"

module sbr_ctl_seq #(
    parameter P = 8,
    parameter VARIANT = 0
) (
    input clk,
    input rst_n,

    // requests
    input dp_rst_n,
    input ctl_acq_start,
    input ctl_acq_stop,
    input ctl_soft_rst,
    input ctl_cnt_clear,
    input imm_restart,
    input ctl_scan_en,
    input ctl_cd_retarget,
    input act_mod,
    input [16*10-1:0] ctl_seq_times,
    input [15:0] ctl_div_window,
    input mon_los_event,
    input mon_outage,
    input mon_low_snr,
    input ctl_health_restart_en,

    // unit status
    input fe_nodata,
    input cdg_sts_busy,
    input cdg_sts_scan_done,
    input tr_sts_lock,
    input eqa_sts_converged,
    input foe_sts_coarse_done,
    input cpr_sts_lock,
    input fs_sts_lock,
    input fs_sts_frnum_ok,
    input fs_evt_lost,
    input eqa_evt_diverge,
    input eqa_evt_sing,

    // sequencer outputs
    output seq_cd_load,
    output seq_scan_go,
    output seq_tr_en,
    output [`SBR_MODE_W-1:0] seq_eqa_mode,
    output seq_eqa_init,
    output seq_eqa_track,
    output seq_foe_go,
    output seq_foe_fine_en,
    output seq_cpr_en,
    output seq_fs_en,
    output seq_cd_direct,

    // status
    output [3:0] seq_state,
    output seq_tracking,
    output [3:0] seq_cause,
    output [3:0] seq_from,
    output [3:0] seq_to,
    output [15:0] seq_restarts,
    output evt_locked,
    output evt_restart,
    output evt_timeout
);

  `include "sbr_params.vh"

  // states
  localparam [3:0] S_IDLE = 4'd0;
  localparam [3:0] S_SETTLE = 4'd1;
  localparam [3:0] S_CD = 4'd2;
  localparam [3:0] S_TR = 4'd3;
  localparam [3:0] S_CMA = 4'd4;
  localparam [3:0] S_FOE = 4'd5;
  localparam [3:0] S_CPR = 4'd6;
  localparam [3:0] S_FS = 4'd7;
  localparam [3:0] S_RDE = 4'd8;
  localparam [3:0] S_TRACK = 4'd9;

  // restart causes
  localparam [3:0] C_START = 4'd1;
  localparam [3:0] C_IMM = 4'd2;
  localparam [3:0] C_SOFT_RST = 4'd3;
  localparam [3:0] C_TIMEOUT = 4'd4;
  localparam [3:0] C_LOST = 4'd5;
  localparam [3:0] C_DIVERGE = 4'd6;
  localparam [3:0] C_LOS = 4'd7;
  localparam [3:0] C_LOW_SNR = 4'd8;
  localparam [3:0] C_NOT_CONVERGED = 4'd9;

  localparam TW = 24;
  localparam [TW-1:0] MIN_DWELL = 24'd16;
  localparam [2:0] RESTART_GAP = 3'd4;

  // times count units of 2048 symbols, 2048 / P cycles
  localparam UNIT_LOG2 = 11 - $clog2(P);

  reg [3:0] state_q;
  reg [2:0] gap_q;
  reg entry_q;
  reg [TW-1:0] timer_q;
  reg scan_seen_q;
  reg div_seen_q;
  reg [TW-1:0] div_timer_q;
  reg [3:0] cause_q;
  reg [3:0] from_q;
  reg [3:0] to_q;
  reg [15:0] restarts_q;
  reg evt_locked_q;
  reg evt_restart_q;
  reg evt_timeout_q;
  reg track_q;
  reg blind_q;
  reg [TW-1:0] quiet_q;
  reg [TW-1:0] unconverged_q;

  wire [15:0] t_settle = ctl_seq_times[15:0];
  wire [15:0] t_cd = ctl_seq_times[31:16];
  wire [15:0] t_scan = ctl_seq_times[47:32];
  wire [15:0] t_tr = ctl_seq_times[63:48];
  wire [15:0] t_cma = ctl_seq_times[79:64];
  wire [15:0] t_foe = ctl_seq_times[95:80];
  wire [15:0] t_cpr = ctl_seq_times[111:96];
  wire [15:0] t_fs = ctl_seq_times[127:112];
  wire [15:0] t_rde = ctl_seq_times[143:128];
  wire [15:0] t_track = ctl_seq_times[159:144];

  function [TW-1:0] cycles;
    input [15:0] units;
    begin
      cycles = {{(TW - 16) {1'b0}}, units} << UNIT_LOG2;
    end
  endfunction

  wire in_gap = gap_q != 3'd0;
  wire [3:0] rank = in_gap ? state_q - 1'b1 : state_q;
  wire dwell_ok = timer_q >= MIN_DWELL;

  // step condition, successor and time-out
  reg step_cond;
  reg [3:0] step_next;
  reg [15:0] step_limit;
  reg [3:0] timeout_to;
  always @(*) begin
    step_cond  = 1'b0;
    step_next  = state_q;
    step_limit = 16'd0;
    timeout_to = S_SETTLE;
    case (state_q)
      S_SETTLE: begin
        step_cond = ~fe_nodata & (timer_q >= cycles(t_settle));
        step_next = (VARIANT == 0) ? S_CD : S_TR;
      end
      S_CD: begin
        step_cond  = ctl_scan_en ? scan_seen_q : ~cdg_sts_busy;
        step_next  = S_TR;
        step_limit = ctl_scan_en ? t_scan : t_cd;
      end
      S_TR: begin
        step_cond  = tr_sts_lock;
        step_next  = S_CMA;
        step_limit = t_tr;
      end
      S_CMA: begin
        step_cond  = eqa_sts_converged;
        step_next  = S_FOE;
        step_limit = t_cma;
        timeout_to = S_TR;
      end
      S_FOE: begin
        step_cond  = foe_sts_coarse_done;
        step_next  = S_CPR;
        step_limit = t_foe;
        timeout_to = S_CMA;
      end
      S_CPR: begin
        step_cond  = cpr_sts_lock;
        step_next  = S_FS;
        step_limit = t_cpr;
        timeout_to = S_FOE;
      end
      S_FS: begin
        step_cond  = fs_sts_lock & fs_sts_frnum_ok & eqa_sts_converged;
        step_next  = ((act_mod == MOD_16QAM) && (t_rde != 16'd0)) ? S_RDE : S_TRACK;
        step_limit = t_fs;
        timeout_to = S_CMA;
      end
      S_RDE: begin
        step_cond = timer_q >= cycles(t_rde);
        step_next = S_TRACK;
      end
      default: ;
    endcase
  end

  wire running = state_q != S_IDLE;
  wire stepping = running & ~in_gap & (state_q != S_TRACK);
  wire step_done = stepping & dwell_ok & step_cond;
  wire step_timeout = stepping & ~step_done & (step_limit != 16'd0) &
      (timer_q >= cycles(step_limit));
  wire div_uncured = eqa_evt_diverge & div_seen_q & (div_timer_q < cycles(ctl_div_window));

  // run without convergence in TRACK, bounded by CMA_TO
  wire unconverged_watch = (state_q == S_TRACK) & ~in_gap & ~eqa_sts_converged;
  wire [TW-1:0] unconverged_next = (unconverged_q == {TW{1'b1}}) ? unconverged_q :
      unconverged_q + 1'b1;
  wire not_converged = unconverged_watch & (t_cma != 16'd0) &
      (unconverged_next >= cycles(t_cma));

  // fault arbitration, first match wins
  reg restart;
  reg [3:0] restart_to;
  reg [3:0] restart_cause;
  always @(*) begin
    restart = 1'b1;
    restart_to = S_SETTLE;
    restart_cause = C_START;
    if (ctl_acq_start) begin
      restart_cause = C_START;
    end else if (imm_restart) begin
      restart_cause = C_IMM;
    end else if (ctl_soft_rst & running) begin
      restart_cause = C_SOFT_RST;
    end else if (mon_los_event & (state_q >= S_CD)) begin
      restart_cause = C_LOS;
    end else if (step_timeout) begin
      restart_cause = C_TIMEOUT;
      restart_to = timeout_to;
    end else if (fs_evt_lost & (state_q >= S_RDE)) begin
      restart_cause = C_LOST;
      restart_to = S_FOE;
    end else if (div_uncured & (state_q >= S_FOE)) begin
      restart_cause = C_DIVERGE;
      restart_to = S_CMA;
    end else if (not_converged) begin
      restart_cause = C_NOT_CONVERGED;
      restart_to = S_CMA;
    end else if (mon_low_snr & ctl_health_restart_en & (state_q == S_TRACK)) begin
      restart_cause = C_LOW_SNR;
      restart_to = S_CMA;
    end else begin
      restart = 1'b0;
    end
  end

  // state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= S_IDLE;
      gap_q <= 3'd0;
      entry_q <= 1'b0;
      timer_q <= {TW{1'b0}};
      scan_seen_q <= 1'b0;
    end else if (ctl_acq_stop) begin
      state_q <= S_IDLE;
      gap_q   <= 3'd0;
      entry_q <= 1'b0;
      timer_q <= {TW{1'b0}};
    end else if (restart) begin
      state_q <= restart_to;
      gap_q   <= RESTART_GAP;
      entry_q <= 1'b0;
      timer_q <= {TW{1'b0}};
    end else if (in_gap) begin
      if (gap_q != 3'd1) begin
        gap_q <= gap_q - 1'b1;
      end else if (dp_rst_n) begin
        gap_q <= 3'd0;
        entry_q <= 1'b1;
        scan_seen_q <= 1'b0;
      end
    end else if (step_done) begin
      state_q <= step_next;
      entry_q <= 1'b1;
      timer_q <= {TW{1'b0}};
      scan_seen_q <= 1'b0;
    end else begin
      entry_q <= 1'b0;
      // only an outage restarts the settle time, because a front end that drops a valid now
      // and then rarely gives a thousand data cycles in a row
      if ((state_q == S_SETTLE) & mon_outage) begin
        timer_q <= {TW{1'b0}};
      end else if (running & (timer_q != {TW{1'b1}})) begin
        timer_q <= timer_q + 1'b1;
      end
      if ((state_q == S_CD) & (timer_q >= 24'd2) & cdg_sts_scan_done) begin
        scan_seen_q <= 1'b1;
      end
    end
  end

  // divergence record
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      div_seen_q  <= 1'b0;
      div_timer_q <= {TW{1'b0}};
    end else if (restart) begin
      div_seen_q  <= 1'b0;
      div_timer_q <= {TW{1'b0}};
    end else if (eqa_evt_diverge) begin
      div_seen_q  <= 1'b1;
      div_timer_q <= {{(TW - 1) {1'b0}}, 1'b1};
    end else if (div_timer_q != {TW{1'b1}}) begin
      div_timer_q <= div_timer_q + 1'b1;
    end
  end

  // cycles since the last dispersion load
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet_q <= {TW{1'b1}};
    end else if (cdg_sts_busy) begin
      quiet_q <= {TW{1'b0}};
    end else if (quiet_q != {TW{1'b1}}) begin
      quiet_q <= quiet_q + 1'b1;
    end
  end

  // convergence run
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unconverged_q <= {TW{1'b0}};
    end else begin
      unconverged_q <= unconverged_watch ? unconverged_next : {TW{1'b0}};
    end
  end

  // tracking step once decision-directed adaptation has settled
  wire track_go = (state_q == S_TRACK) & ~in_gap & dwell_ok & (timer_q >= cycles(t_track)) &
      (quiet_q >= cycles(t_track)) & eqa_sts_converged;

  // a dispersion step moves the optimum taps, so the acquisition step follows every load
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_q <= 1'b0;
    end else if (ctl_acq_stop | restart | (state_q != S_TRACK) | cdg_sts_busy) begin
      track_q <= 1'b0;
    end else if (track_go) begin
      track_q <= 1'b1;
    end
  end

  // A singularity in FS rebuilds the y filters, which decisions cannot pull in while they still
  // carry the error of the rebuild, so adaptation stays blind until it has converged again.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blind_q <= 1'b0;
    end else if (ctl_acq_stop | restart | step_done) begin
      blind_q <= 1'b0;
    end else begin
      blind_q <= ((state_q == S_FS) & ~in_gap & eqa_evt_sing) | (blind_q & ~eqa_sts_converged);
    end
  end

  // restart record and events
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cause_q <= 4'd0;
      from_q <= 4'd0;
      to_q <= 4'd0;
      restarts_q <= 16'd0;
      evt_locked_q <= 1'b0;
      evt_restart_q <= 1'b0;
      evt_timeout_q <= 1'b0;
    end else begin
      evt_locked_q  <= ~ctl_acq_stop & ~restart & step_done & (step_next == S_TRACK);
      evt_restart_q <= ~ctl_acq_stop & restart;
      evt_timeout_q <= ~ctl_acq_stop & restart & (restart_cause == C_TIMEOUT);
      if (ctl_cnt_clear) begin
        restarts_q <= 16'd0;
      end else if (~ctl_acq_stop & restart & (restarts_q != 16'hffff)) begin
        restarts_q <= restarts_q + 1'b1;
      end
      if (~ctl_acq_stop & restart) begin
        cause_q <= restart_cause;
        from_q <= state_q;
        to_q <= restart_to;
      end
    end
  end

  // outputs
  wire cd_entry_load = entry_q & (state_q == S_CD) & ~ctl_scan_en;
  wire cd_late_load = ctl_cd_retarget & ((state_q > S_CD) | ((state_q == S_CD) & ~ctl_scan_en));
  assign seq_cd_load = (VARIANT == 0) & (cd_entry_load | cd_late_load);
  assign seq_scan_go = (VARIANT == 0) & entry_q & (state_q == S_CD) & ctl_scan_en;
  assign seq_eqa_init = entry_q & (state_q == S_CMA);
  assign seq_foe_go = entry_q & (state_q == S_FOE);
  assign seq_eqa_track = track_q;
  assign seq_cd_direct = (VARIANT == 0) & (state_q == S_CD);
  assign seq_tr_en = rank >= S_TR;
  assign seq_foe_fine_en = rank >= S_CPR;
  assign seq_cpr_en = rank >= S_CPR;
  assign seq_fs_en = rank >= S_FS;
  // decision-directed from frame search on, once the carrier phase is locked
  assign seq_eqa_mode = (rank == S_RDE) ? EQA_MODE_RDE : ((rank == S_FS) & blind_q) ? EQA_MODE_CMA :
      (rank >= S_FS) ? EQA_MODE_DD : (rank >= S_CMA) ? EQA_MODE_CMA : EQA_MODE_HOLD;
  assign seq_state = state_q;
  assign seq_tracking = (state_q == S_TRACK) & ~in_gap;
  assign seq_cause = cause_q;
  assign seq_from = from_q;
  assign seq_to = to_q;
  assign seq_restarts = restarts_q;
  assign evt_locked = evt_locked_q;
  assign evt_restart = evt_restart_q;
  assign evt_timeout = evt_timeout_q;

endmodule
