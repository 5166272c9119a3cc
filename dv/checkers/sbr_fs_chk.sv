module sbr_fs_chk #(
    parameter P = 8,
    parameter NTAPS = 15
) (
    input clk,
    input rst_n,
    input cpr_valid,
    input [31:0] cpr_index,
    input fs_valid,
    input [31:0] fs_index,
    input grid_valid,
    input grid_load,
    input [31:0] grid_start,
    input [15:0] grid_frame,
    input grid_swap,
    input grid_conj,
    input [1:0] grid_quad_x,
    input [1:0] grid_quad_y,
    input fs_evt_lost,
    input [1:0] grid_state,
    input [1:0] track_x_state,
    input [1:0] track_y_state,
    input fs_align_req,
    input [3:0] fs_align_skew,
    input eqa_align_ack
);

  localparam int MAX_SKEW = ((NTAPS - 1) / 2 > 7) ? 7 : (NTAPS - 1) / 2;

  // cycles since reset, so that $past never reaches into reset
  int unsigned age;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) age <= 0;
    else if (age < 8) age <= age + 1;
  end

  // output beats follow the input by two cycles
  a_valid_latency :
  assert property (@(posedge clk) disable iff (!rst_n) age >= 2 |-> fs_valid == $past(
      cpr_valid, 2
  ));

  a_index_latency :
  assert property (@(posedge clk) disable iff (!rst_n) age >= 2 && fs_valid |-> fs_index == $past(
      cpr_index, 2
  ));

  // the grid is published with a load pulse and then held
  a_load_rises :
  assert property (@(posedge clk) disable iff (!rst_n) grid_load |-> grid_valid && !$past(
      grid_valid
  ));

  a_rise_loads :
  assert property (@(posedge clk) disable iff (!rst_n) age >= 1 && $rose(grid_valid) |-> grid_load);

  a_grid_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      age >= 1 && grid_valid && !grid_load |->
      $stable(
      grid_start
  ) && $stable(
      grid_frame
  ) && $stable(
      grid_swap
  ) && $stable(
      grid_conj
  ) && $stable(
      grid_quad_x
  ) && $stable(
      grid_quad_y
  ));

  a_lost_drops :
  assert property (@(posedge clk) disable iff (!rst_n) fs_evt_lost |-> !grid_valid && $past(
      grid_valid
  ));

  a_load_single :
  assert property (@(posedge clk) disable iff (!rst_n) grid_load |=> !grid_load);

  // legal states
  a_grid_state :
  assert property (@(posedge clk) disable iff (!rst_n) grid_state != 2'd3);
  a_track_x_state :
  assert property (@(posedge clk) disable iff (!rst_n) track_x_state != 2'd3);
  a_track_y_state :
  assert property (@(posedge clk) disable iff (!rst_n) track_y_state != 2'd3);

  // alignment handshake
  a_req_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      fs_align_req && !eqa_align_ack |=> fs_align_req && $stable(fs_align_skew));

  a_req_released :
  assert property (@(posedge clk) disable iff (!rst_n) eqa_align_ack |=> !fs_align_req);

  wire signed [3:0] skew_value = fs_align_skew;
  // -8 asks for the y filters to be rebuilt when both inputs carry one training
  wire skew_legal = (skew_value != 0 && skew_value <= MAX_SKEW && skew_value >= -MAX_SKEW) || skew_value == -8;

  a_skew_range :
  assert property (@(posedge clk) disable iff (!rst_n) fs_align_req |-> skew_legal);

  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {fs_valid, grid_valid, grid_load, fs_align_req}
  ));

endmodule

bind sbr_fs sbr_fs_chk #(
    .P(P),
    .NTAPS(NTAPS)
) u_sbr_fs_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cpr_valid(cpr_valid),
    .cpr_index(cpr_index),
    .fs_valid(fs_valid),
    .fs_index(fs_index),
    .grid_valid(grid_valid),
    .grid_load(grid_load),
    .grid_start(grid_start),
    .grid_frame(grid_frame),
    .grid_swap(grid_swap),
    .grid_conj(grid_conj),
    .grid_quad_x(grid_quad_x),
    .grid_quad_y(grid_quad_y),
    .fs_evt_lost(fs_evt_lost),
    .grid_state(grid_state),
    .track_x_state(u_track_x.state),
    .track_y_state(u_track_y.state),
    .fs_align_req(fs_align_req),
    .fs_align_skew(fs_align_skew),
    .eqa_align_ack(eqa_align_ack)
);
