`include "sbr_defs.vh"

module sbr_cpr_hold #(
    parameter P = 8
) (
    input clk,
    input rst_n,

    // slips declared in this cycle
    input declared_x,
    input [1:0] corr_x,
    input [7:0] start_x,
    input declared_y,
    input [1:0] corr_y,
    input [7:0] start_y,

    // generations for the beats reading the history
    output [3:0] gen,

    // derotated beats, cycle 19
    input in_valid,
    input [`SBR_IDXW-1:0] in_index,
    input [3:0] in_gen,
    input [(P+1)*`SBR_YW-1:0] in_xi,
    input [(P+1)*`SBR_YW-1:0] in_xq,
    input [(P+1)*`SBR_YW-1:0] in_yi,
    input [(P+1)*`SBR_YW-1:0] in_yq,

    // corrected beats, HOLD + 1 cycles later
    output out_valid,
    output [`SBR_IDXW-1:0] out_index,
    output [(P+1)*`SBR_YW-1:0] out_xi,
    output [(P+1)*`SBR_YW-1:0] out_xq,
    output [(P+1)*`SBR_YW-1:0] out_yi,
    output [(P+1)*`SBR_YW-1:0] out_yq
);

  localparam W = P + 1;
  localparam YW = `SBR_YW;
  localparam IDXW = `SBR_IDXW;
  localparam HOLD = 256 / P + 4;
  localparam HOLD_AW = (HOLD > 32) ? 6 : ((HOLD > 16) ? 5 : ((HOLD > 8) ? 4 : 3));
  localparam [31:0] HOLD_WORD = HOLD - 1;
  localparam [HOLD_AW-1:0] HOLD_BACK = HOLD_WORD[HOLD_AW-1:0];

  integer i;

  // the last two slips per polarization, tagged with the generation that they started
  reg [1:0] gen_x;
  reg [1:0] gen_y;
  reg [1:0] rec_gen_x[0:1];
  reg [1:0] rec_gen_y[0:1];
  reg [7:0] rec_win_x[0:1];
  reg [7:0] rec_win_y[0:1];
  reg [1:0] rec_off_x[0:1];
  reg [1:0] rec_off_y[0:1];
  reg [1:0] rec_valid_x;
  reg [1:0] rec_valid_y;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_x <= 2'd0;
      gen_y <= 2'd0;
      rec_valid_x <= 2'b00;
      rec_valid_y <= 2'b00;
      for (i = 0; i < 2; i = i + 1) begin
        rec_gen_x[i] <= 2'd0;
        rec_gen_y[i] <= 2'd0;
        rec_win_x[i] <= 8'd0;
        rec_win_y[i] <= 8'd0;
        rec_off_x[i] <= 2'd0;
        rec_off_y[i] <= 2'd0;
      end
    end else begin
      if (declared_x) begin
        gen_x <= gen_x + 2'd1;
        rec_valid_x <= {rec_valid_x[0], 1'b1};
        rec_gen_x[1] <= rec_gen_x[0];
        rec_win_x[1] <= rec_win_x[0];
        rec_off_x[1] <= rec_off_x[0];
        rec_gen_x[0] <= gen_x + 2'd1;
        rec_win_x[0] <= start_x;
        rec_off_x[0] <= corr_x;
      end
      if (declared_y) begin
        gen_y <= gen_y + 2'd1;
        rec_valid_y <= {rec_valid_y[0], 1'b1};
        rec_gen_y[1] <= rec_gen_y[0];
        rec_win_y[1] <= rec_win_y[0];
        rec_off_y[1] <= rec_off_y[0];
        rec_gen_y[0] <= gen_y + 2'd1;
        rec_win_y[0] <= start_y;
        rec_off_y[0] <= corr_y;
      end
    end
  end

  // hold buffer
  localparam HW = 4 * W * YW + IDXW + 4;

  reg [HOLD_AW-1:0] hold_wr;
  reg hold_valid[1:HOLD];
  wire [HW-1:0] hold_rd_data;
  wire [HOLD_AW-1:0] hold_rd = hold_wr - HOLD_BACK;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_wr <= {HOLD_AW{1'b0}};
      for (i = 1; i <= HOLD; i = i + 1) begin
        hold_valid[i] <= 1'b0;
      end
    end else begin
      hold_wr <= hold_wr + {{(HOLD_AW - 1) {1'b0}}, 1'b1};
      hold_valid[1] <= in_valid;
      for (i = 2; i <= HOLD; i = i + 1) begin
        hold_valid[i] <= hold_valid[i-1];
      end
    end
  end

  sbr_ram_1r1w #(
      .DW(HW),
      .AW(HOLD_AW)
  ) u_hold (
      .clk(clk),
      .wr_en(1'b1),
      .wr_addr(hold_wr),
      .wr_data({in_gen, in_index, in_yq, in_yi, in_xq, in_xi}),
      .rd_en(1'b1),
      .rd_addr(hold_rd),
      .rd_data(hold_rd_data)
  );

  wire [W*YW-1:0] held_xi = hold_rd_data[0*W*YW+:W*YW];
  wire [W*YW-1:0] held_xq = hold_rd_data[1*W*YW+:W*YW];
  wire [W*YW-1:0] held_yi = hold_rd_data[2*W*YW+:W*YW];
  wire [W*YW-1:0] held_yq = hold_rd_data[3*W*YW+:W*YW];
  wire [IDXW-1:0] held_index = hold_rd_data[4*W*YW+:IDXW];
  wire [1:0] held_gen_x = hold_rd_data[4*W*YW+IDXW+:2];
  wire [1:0] held_gen_y = hold_rd_data[4*W*YW+IDXW+2+:2];

  reg [W*YW-1:0] final_xi;
  reg [W*YW-1:0] final_xq;
  reg [W*YW-1:0] final_yi;
  reg [W*YW-1:0] final_yq;
  reg [IDXW-1:0] final_index;
  reg hold_out_valid;

  // a slip declared after the beat read its phase applies to its windows from the start of the run
  function [1:0] undo;
    input [7:0] window;
    input [1:0] beat_gen;
    input [1:0] valid;
    input [1:0] gen0;
    input [7:0] win0;
    input [1:0] off0;
    input [1:0] gen1;
    input [7:0] win1;
    input [1:0] off1;
    reg [1:0] age0;
    reg [1:0] age1;
    begin
      age0 = gen0 - beat_gen;
      age1 = gen1 - beat_gen;
      undo = 2'd0;
      if (valid[0] && (age0 == 2'd1 || age0 == 2'd2) && (window - win0 < 8'd128)) begin
        undo = undo + off0;
      end
      if (valid[1] && (age1 == 2'd1 || age1 == 2'd2) && (window - win1 < 8'd128)) begin
        undo = undo + off1;
      end
    end
  endfunction

  function [2*YW-1:0] turn_back;
    input [YW-1:0] re;
    input [YW-1:0] im;
    input [1:0] quarter;
    begin
      case (quarter)
        2'd0: turn_back = {im, re};
        2'd1: turn_back = {-re, im};
        2'd2: turn_back = {-im, -re};
        default: turn_back = {re, -im};
      endcase
    end
  endfunction

  genvar m;
  generate
    for (m = 0; m < W; m = m + 1) begin : g_undo
      localparam [7:0] LANE = m;
      wire [IDXW-1:0] lane_index = held_index + {{(IDXW - 8) {1'b0}}, LANE};
      wire [7:0] window = lane_index[12:5];
      wire unused_index = &{1'b0, lane_index[IDXW-1:13], lane_index[4:0]};
      wire [1:0] undo_x = undo(window, held_gen_x, rec_valid_x, rec_gen_x[0], rec_win_x[0], rec_off_x[0],
                               rec_gen_x[1], rec_win_x[1], rec_off_x[1]);
      wire [1:0] undo_y = undo(window, held_gen_y, rec_valid_y, rec_gen_y[0], rec_win_y[0], rec_off_y[0],
                               rec_gen_y[1], rec_win_y[1], rec_off_y[1]);
      wire [2*YW-1:0] fixed_x = turn_back(held_xi[m*YW+:YW], held_xq[m*YW+:YW], undo_x);
      wire [2*YW-1:0] fixed_y = turn_back(held_yi[m*YW+:YW], held_yq[m*YW+:YW], undo_y);

      always @(posedge clk) begin
        final_xi[m*YW+:YW] <= fixed_x[YW-1:0];
        final_xq[m*YW+:YW] <= fixed_x[2*YW-1:YW];
        final_yi[m*YW+:YW] <= fixed_y[YW-1:0];
        final_yq[m*YW+:YW] <= fixed_y[2*YW-1:YW];
      end
    end
  endgenerate

  always @(posedge clk) begin
    final_index <= held_index;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_out_valid <= 1'b0;
    end else begin
      hold_out_valid <= hold_valid[HOLD];
    end
  end

  assign gen = {gen_y, gen_x};
  assign out_valid = hold_out_valid;
  assign out_index = final_index;
  assign out_xi = final_xi;
  assign out_xq = final_xq;
  assign out_yi = final_yi;
  assign out_yq = final_yq;

endmodule
