`include "sbr_defs.vh"

module sbr_ctl_commit #(
    parameter NTAPS = 15,
    parameter [2*`SBR_SHIFT_W-1:0] STEPS_RESET = 8'ha6
) (
    input clk,
    input rst_n,

    // request from the register file
    input req_valid,
    input req_imm,
    input [`SBR_FRW-1:0] req_frame,
    input req_mod,
    input [`SBR_NTAP_W-1:0] req_ntaps,
    input [2*`SBR_SHIFT_W-1:0] req_steps,

    // frame tracking
    input grid_valid,
    input [`SBR_FRW-1:0] frm_current,
    input [`SBR_FRW-1:0] frm_lead,
    input frm_known,
    input frm_counting,

    // datapath reset
    input dp_rst_n,
    input dp_release,

    // unit acknowledgements
    input eq_cmt_ack,
    input eqa_cmt_ack,
    input cpr_cmt_ack,
    input dmap_cmt_ack,

    // commit bus
    output cmt_valid,
    output cmt_now,
    output [`SBR_FRW-1:0] cmt_frame,
    output cmt_mod,
    output [`SBR_NTAP_W-1:0] cmt_ntaps,
    output [2*`SBR_SHIFT_W-1:0] cmt_steps,

    // status
    output cs_pending,
    output cs_sent,
    output cs_late,
    output cs_overdue,
    output [3:0] cs_acks,
    output [`SBR_FRW-1:0] cs_frame,
    output [`SBR_FRW-1:0] cs_applied_frame,
    output cs_applied_valid,
    output cs_applied_imm,
    output act_mod,
    output [`SBR_NTAP_W-1:0] act_ntaps,
    output [2*`SBR_SHIFT_W-1:0] act_steps,

    // events
    output evt_done,
    output evt_late,
    output evt_overdue
);

  `include "sbr_params.vh"

  localparam [`SBR_FRW-1:0] LEAD = COMMIT_LEAD_FRAMES[`SBR_FRW-1:0];

  reg pending_q;
  reg sent_q;
  reg late_q;
  reg overdue_q;
  reg [3:0] acks_q;
  reg [`SBR_FRW-1:0] eff_frame_q;
  reg pend_mod_q;
  reg [`SBR_NTAP_W-1:0] pend_ntaps_q;
  reg [2*`SBR_SHIFT_W-1:0] pend_steps_q;
  reg act_mod_q;
  reg [`SBR_NTAP_W-1:0] act_ntaps_q;
  reg [2*`SBR_SHIFT_W-1:0] act_steps_q;
  reg [`SBR_FRW-1:0] applied_frame_q;
  reg applied_valid_q;
  reg applied_imm_q;
  reg now_req_q;
  reg cmt_valid_q;
  reg cmt_now_q;
  reg [`SBR_FRW-1:0] cmt_frame_q;
  reg cmt_mod_q;
  reg [`SBR_NTAP_W-1:0] cmt_ntaps_q;
  reg [2*`SBR_SHIFT_W-1:0] cmt_steps_q;
  reg evt_done_q;
  reg evt_late_q;
  reg evt_overdue_q;

  wire req_normal = req_valid & ~req_imm;
  wire req_now = req_valid & req_imm;

  // serial distance to the current frame
  wire [`SBR_FRW-1:0] distance = eff_frame_q - frm_current;
  wire behind = distance[`SBR_FRW-1];
  wire too_close = ~behind & (distance < LEAD);
  wire started = behind | (distance == {`SBR_FRW{1'b0}});

  wire now_fire = dp_release | (now_req_q & dp_rst_n);
  wire send = pending_q & ~sent_q & frm_known & grid_valid & dp_rst_n & ~now_fire & ~req_now;
  wire send_late = overdue_q | behind | too_close;
  wire [3:0] acks_in = {dmap_cmt_ack, cpr_cmt_ack, eqa_cmt_ack, eq_cmt_ack};
  wire [3:0] acks_all = acks_q | acks_in;
  wire complete = pending_q & sent_q & (&acks_all) & ~req_now;
  wire lost = ~grid_valid | ~dp_rst_n;
  wire overdue_set = pending_q & ~overdue_q & frm_counting & started & ~req_now;

  // pending commit
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
      sent_q <= 1'b0;
      late_q <= 1'b0;
      overdue_q <= 1'b0;
      acks_q <= 4'd0;
      eff_frame_q <= {`SBR_FRW{1'b0}};
      pend_mod_q <= MOD_QPSK;
      pend_ntaps_q <= NTAPS[`SBR_NTAP_W-1:0];
      pend_steps_q <= STEPS_RESET;
    end else if (req_now) begin
      pending_q <= 1'b0;
      sent_q <= 1'b0;
      late_q <= 1'b0;
      overdue_q <= 1'b0;
      acks_q <= 4'd0;
    end else if (req_normal) begin
      pending_q <= 1'b1;
      sent_q <= 1'b0;
      late_q <= 1'b0;
      overdue_q <= 1'b0;
      acks_q <= 4'd0;
      eff_frame_q <= req_frame;
      pend_mod_q <= req_mod;
      pend_ntaps_q <= req_ntaps;
      pend_steps_q <= req_steps;
    end else if (complete) begin
      pending_q <= 1'b0;
      sent_q <= 1'b0;
      overdue_q <= 1'b0;
      acks_q <= 4'd0;
    end else if (send) begin
      sent_q <= 1'b1;
      acks_q <= 4'd0;
      if (send_late) begin
        late_q <= 1'b1;
        eff_frame_q <= frm_lead;
      end
    end else if (sent_q & lost) begin
      sent_q <= 1'b0;
      acks_q <= 4'd0;
    end else begin
      // acks while unsent belong to an earlier send and are dropped
      if (sent_q) begin
        acks_q <= acks_all;
      end
      if (overdue_set) begin
        overdue_q <= 1'b1;
      end
    end
  end

  // active copy and last completed commit
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      act_mod_q <= MOD_QPSK;
      act_ntaps_q <= NTAPS[`SBR_NTAP_W-1:0];
      act_steps_q <= STEPS_RESET;
      applied_frame_q <= {`SBR_FRW{1'b0}};
      applied_valid_q <= 1'b0;
      applied_imm_q <= 1'b0;
    end else if (req_now) begin
      act_mod_q <= req_mod;
      act_ntaps_q <= req_ntaps;
      act_steps_q <= req_steps;
      applied_frame_q <= {`SBR_FRW{1'b0}};
      applied_valid_q <= 1'b1;
      applied_imm_q <= 1'b1;
    end else if (complete) begin
      act_mod_q <= pend_mod_q;
      act_ntaps_q <= pend_ntaps_q;
      act_steps_q <= pend_steps_q;
      applied_frame_q <= eff_frame_q;
      applied_valid_q <= 1'b1;
      applied_imm_q <= 1'b0;
    end
  end

  // commit bus
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      now_req_q <= 1'b0;
      cmt_valid_q <= 1'b0;
      cmt_now_q <= 1'b0;
      cmt_frame_q <= {`SBR_FRW{1'b0}};
      cmt_mod_q <= MOD_QPSK;
      cmt_ntaps_q <= NTAPS[`SBR_NTAP_W-1:0];
      cmt_steps_q <= STEPS_RESET;
    end else begin
      cmt_valid_q <= send;
      cmt_now_q   <= now_fire;
      if (req_now) begin
        now_req_q <= 1'b1;
      end else if (now_fire) begin
        now_req_q <= 1'b0;
      end
      if (now_fire) begin
        cmt_mod_q <= act_mod_q;
        cmt_ntaps_q <= act_ntaps_q;
        cmt_steps_q <= act_steps_q;
      end else if (send) begin
        cmt_frame_q <= send_late ? frm_lead : eff_frame_q;
        cmt_mod_q <= pend_mod_q;
        cmt_ntaps_q <= pend_ntaps_q;
        cmt_steps_q <= pend_steps_q;
      end
    end
  end

  // events
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_done_q <= 1'b0;
      evt_late_q <= 1'b0;
      evt_overdue_q <= 1'b0;
    end else begin
      evt_done_q <= complete | req_now;
      evt_late_q <= send & send_late;
      evt_overdue_q <= overdue_set & ~req_normal & ~complete & ~send & ~(sent_q & lost);
    end
  end

  // a send registered in the cycle the grid or the datapath goes away is withdrawn, and the
  // lost branch above clears SENT, so the commit is sent again
  assign cmt_valid = cmt_valid_q & grid_valid & dp_rst_n;
  assign cmt_now = cmt_now_q;
  assign cmt_frame = cmt_frame_q;
  assign cmt_mod = cmt_mod_q;
  assign cmt_ntaps = cmt_ntaps_q;
  assign cmt_steps = cmt_steps_q;
  assign cs_pending = pending_q;
  assign cs_sent = sent_q;
  assign cs_late = late_q;
  assign cs_overdue = overdue_q;
  assign cs_acks = acks_q;
  assign cs_frame = eff_frame_q;
  assign cs_applied_frame = applied_frame_q;
  assign cs_applied_valid = applied_valid_q;
  assign cs_applied_imm = applied_imm_q;
  assign act_mod = act_mod_q;
  assign act_ntaps = act_ntaps_q;
  assign act_steps = act_steps_q;
  assign evt_done = evt_done_q;
  assign evt_late = evt_late_q;
  assign evt_overdue = evt_overdue_q;

endmodule
