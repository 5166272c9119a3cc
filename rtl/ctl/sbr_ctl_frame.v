`include "sbr_defs.vh"

module sbr_ctl_frame #(
    parameter P = 8,
    parameter OFFW = 28
) (
    input clk,
    input rst_n,

    input tr_valid,
    input [OFFW-1:0] tr_index,
    input grid_valid,
    input [OFFW-1:0] grid_start,
    input [`SBR_FRW-1:0] grid_frame,

    output [`SBR_FRW-1:0] frm_current,
    output [`SBR_FRW-1:0] frm_lead,
    output frm_known,
    output frm_seen,
    output frm_counting,
    output frm_tick
);

  `include "sbr_params.vh"

  localparam POSW = FRAME_LEN_LOG2;

  reg off_valid_s1;
  reg [OFFW-1:0] offset_s1;
  reg [`SBR_FRW-1:0] frame_s1;
  reg [`SBR_FRW-1:0] lead_s1;
  reg [`SBR_FRW-1:0] frame_q;
  reg [`SBR_FRW-1:0] lead_q;
  reg [POSW-1:0] pos_q;
  reg tick_q;
  reg known_q;
  reg seen_q;

  wire [POSW:0] pos_next = {1'b0, pos_q} + P[POSW:0];
  wire computed = off_valid_s1 & grid_valid;
  wire [`SBR_FRW-1:0] frame_computed = frame_s1 + offset_s1[OFFW-1:POSW];

  // offset from the grid
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      off_valid_s1 <= 1'b0;
      offset_s1 <= {OFFW{1'b0}};
      frame_s1 <= {`SBR_FRW{1'b0}};
      lead_s1 <= {`SBR_FRW{1'b0}};
    end else begin
      off_valid_s1 <= tr_valid & grid_valid;
      if (tr_valid & grid_valid) begin
        offset_s1 <= tr_index - grid_start;
        frame_s1  <= grid_frame;
        lead_s1   <= grid_frame + COMMIT_LEAD_FRAMES[`SBR_FRW-1:0];
      end
    end
  end

  // frame from the grid, or counted from the clock without one
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_q <= {`SBR_FRW{1'b0}};
      lead_q  <= {`SBR_FRW{1'b0}};
      pos_q   <= {POSW{1'b0}};
      tick_q  <= 1'b0;
      known_q <= 1'b0;
      seen_q  <= 1'b0;
    end else begin
      if (computed) begin
        frame_q <= frame_computed;
        lead_q  <= lead_s1 + offset_s1[OFFW-1:POSW];
        pos_q   <= offset_s1[POSW-1:0];
        tick_q  <= 1'b0;
        known_q <= 1'b1;
        seen_q  <= 1'b1;
      end else if (!grid_valid) begin
        known_q <= 1'b0;
        if (seen_q) begin
          pos_q  <= pos_next[POSW-1:0];
          tick_q <= pos_next[POSW];
          if (tick_q) begin
            frame_q <= frame_q + 1'b1;
            lead_q  <= lead_q + 1'b1;
          end
        end
      end
    end
  end

  assign frm_current = frame_q;
  assign frm_lead = lead_q;
  assign frm_known = known_q;
  assign frm_seen = seen_q;
  assign frm_counting = seen_q & ~grid_valid;

  // a new frame number from the grid, never one counted from the clock
  assign frm_tick = computed & (frame_computed != frame_q);

endmodule
