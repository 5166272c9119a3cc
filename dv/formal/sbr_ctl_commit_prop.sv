`include "sbr_defs.vh"

module sbr_ctl_commit_prop (
    input clk,
    input rst_n,
    input req_valid,
    input req_imm,
    input [`SBR_FRW-1:0] req_frame,
    input req_mod,
    input [`SBR_NTAP_W-1:0] req_ntaps,
    input [2*`SBR_SHIFT_W-1:0] req_steps,
    input grid_valid,
    input [`SBR_FRW-1:0] frm_current,
    input [`SBR_FRW-1:0] frm_lead,
    input frm_known,
    input frm_counting,
    input dp_rst_n,
    input dp_release,
    input eq_cmt_ack,
    input eqa_cmt_ack,
    input cpr_cmt_ack,
    input dmap_cmt_ack
);

  wire cmt_valid;
  wire cmt_now;
  wire [`SBR_FRW-1:0] cmt_frame;
  wire cmt_mod;
  wire [`SBR_NTAP_W-1:0] cmt_ntaps;
  wire [2*`SBR_SHIFT_W-1:0] cmt_steps;
  wire cs_pending;
  wire cs_sent;
  wire cs_late;
  wire cs_overdue;
  wire [3:0] cs_acks;
  wire [`SBR_FRW-1:0] cs_frame;
  wire [`SBR_FRW-1:0] cs_applied_frame;
  wire cs_applied_valid;
  wire cs_applied_imm;
  wire act_mod;
  wire [`SBR_NTAP_W-1:0] act_ntaps;
  wire [2*`SBR_SHIFT_W-1:0] act_steps;
  wire evt_done;
  wire evt_late;
  wire evt_overdue;

  sbr_ctl_commit u_commit (
      .clk             (clk),
      .rst_n           (rst_n),
      .req_valid       (req_valid),
      .req_imm         (req_imm),
      .req_frame       (req_frame),
      .req_mod         (req_mod),
      .req_ntaps       (req_ntaps),
      .req_steps       (req_steps),
      .grid_valid      (grid_valid),
      .frm_current     (frm_current),
      .frm_lead        (frm_lead),
      .frm_known       (frm_known),
      .frm_counting    (frm_counting),
      .dp_rst_n        (dp_rst_n),
      .dp_release      (dp_release),
      .eq_cmt_ack      (eq_cmt_ack),
      .eqa_cmt_ack     (eqa_cmt_ack),
      .cpr_cmt_ack     (cpr_cmt_ack),
      .dmap_cmt_ack    (dmap_cmt_ack),
      .cmt_valid       (cmt_valid),
      .cmt_now         (cmt_now),
      .cmt_frame       (cmt_frame),
      .cmt_mod         (cmt_mod),
      .cmt_ntaps       (cmt_ntaps),
      .cmt_steps       (cmt_steps),
      .cs_pending      (cs_pending),
      .cs_sent         (cs_sent),
      .cs_late         (cs_late),
      .cs_overdue      (cs_overdue),
      .cs_acks         (cs_acks),
      .cs_frame        (cs_frame),
      .cs_applied_frame(cs_applied_frame),
      .cs_applied_valid(cs_applied_valid),
      .cs_applied_imm  (cs_applied_imm),
      .act_mod         (act_mod),
      .act_ntaps       (act_ntaps),
      .act_steps       (act_steps),
      .evt_done        (evt_done),
      .evt_late        (evt_late),
      .evt_overdue     (evt_overdue)
  );

  // one reset at the start
  reg first = 1'b1;

  always @(posedge clk) begin
    first <= 1'b0;
  end

  // the register file refuses a commit while one is pending and an immediate one with a grid
  wire req_normal = req_valid && !req_imm;
  wire req_now = req_valid && req_imm;

  always @* begin
    assume (first ? !rst_n : rst_n);
    if (req_normal) assume (!cs_pending);
    if (req_now) assume (!grid_valid);
  end

  // the commit in flight and the settings it carries
  reg outstanding;
  reg want_mod;
  reg [`SBR_NTAP_W-1:0] want_ntaps;
  reg [2*`SBR_SHIFT_W-1:0] want_steps;
  reg was_mod;
  reg [`SBR_NTAP_W-1:0] was_ntaps;
  reg [2*`SBR_SHIFT_W-1:0] was_steps;
  wire applied = evt_done && !cs_applied_imm;

  always @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= 1'b0;
      want_mod <= 1'b0;
      want_ntaps <= {`SBR_NTAP_W{1'b0}};
      want_steps <= {(2 * `SBR_SHIFT_W) {1'b0}};
    end else if (req_now) begin
      outstanding <= 1'b0;
    end else if (req_normal) begin
      outstanding <= 1'b1;
      want_mod <= req_mod;
      want_ntaps <= req_ntaps;
      want_steps <= req_steps;
    end else if (applied) begin
      outstanding <= 1'b0;
    end
    was_mod <= act_mod;
    was_ntaps <= act_ntaps;
    was_steps <= act_steps;
  end

  always @* begin
    if (rst_n && !first) begin
      assert (outstanding == (cs_pending || applied));
      assert (!cs_sent || cs_pending);
      assert (!applied || outstanding);
      assert (!applied || (act_mod == want_mod && act_ntaps == want_ntaps && act_steps == want_steps));
      assert (evt_done || (act_mod == was_mod && act_ntaps == was_ntaps && act_steps == was_steps));
      assert (!cmt_valid || cs_pending);
      assert (!(cmt_valid && cmt_now));
    end
  end

  always @* begin
    if (rst_n && !first) begin
      cover (applied && cs_late);
      cover (applied && !cs_late);
    end
  end

endmodule
