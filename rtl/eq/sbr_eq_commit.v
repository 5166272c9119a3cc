`include "sbr_defs.vh"

// frame tracking of a beat stream for frame-scheduled commits
module sbr_eq_commit (
    input clk,
    input rst_n,

    input beat_valid,
    input [`SBR_IDXW-1:0] beat_index,

    input grid_valid,
    input [`SBR_IDXW-1:0] grid_start,
    input [`SBR_FRW-1:0] grid_frame,

    input cmt_valid,
    input cmt_now,
    input [`SBR_FRW-1:0] cmt_frame,

    // high while the beat in stage 2 takes the pending settings
    output apply_s2
);

  localparam FRAME_LSB = 12;
  localparam OFFSET_MSB = FRAME_LSB + `SBR_FRW;

  // offset from the grid start
  reg valid_s1;
  reg grid_valid_s1;
  reg [`SBR_FRW-1:0] offset_s1;
  wire [`SBR_IDXW-1:0] offset = beat_index - grid_start;
  reg [`SBR_FRW-1:0] grid_frame_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      grid_valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= beat_valid;
      grid_valid_s1 <= grid_valid;
    end
  end

  always @(posedge clk) begin
    offset_s1 <= offset[FRAME_LSB+:`SBR_FRW];
    grid_frame_s1 <= grid_frame;
  end

  // frame of symbol 0
  reg valid_s2;
  reg grid_valid_s2;
  reg [`SBR_FRW-1:0] frame_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= 1'b0;
      grid_valid_s2 <= 1'b0;
    end else begin
      valid_s2 <= valid_s1;
      grid_valid_s2 <= grid_valid_s1;
    end
  end

  always @(posedge clk) begin
    frame_s2 <= grid_frame_s1 + offset_s1;
  end

  // pending commit
  reg pend_q;
  reg [`SBR_FRW-1:0] pend_frame_q;
  wire [`SBR_FRW-1:0] frame_diff = frame_s2 - pend_frame_q;
  wire reached = ~frame_diff[`SBR_FRW-1];

  assign apply_s2 = valid_s2 & grid_valid_s2 & pend_q & reached;

  wire [`SBR_IDXW-OFFSET_MSB+FRAME_LSB-1:0] unused_offset = {
    offset[`SBR_IDXW-1:OFFSET_MSB], offset[FRAME_LSB-1:0]
  };
  wire [`SBR_FRW-2:0] unused_diff = frame_diff[`SBR_FRW-2:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_q <= 1'b0;
      pend_frame_q <= {`SBR_FRW{1'b0}};
    end else if (cmt_now) begin
      pend_q <= 1'b0;
    end else if (cmt_valid) begin
      pend_q <= 1'b1;
      pend_frame_q <= cmt_frame;
    end else if (apply_s2) begin
      pend_q <= 1'b0;
    end
  end

endmodule
