module sbr_cpr_chk #(
    parameter P = 8
) (
    input clk,
    input rst_n,
    input foe_valid,
    input [31:0] foe_index,
    input cpr_valid,
    input [31:0] cpr_index,
    input cpr_fb_valid,
    input [31:0] cpr_fb_index,
    input cpr_cmt_ack,
    input cpr_evt_slip,
    input [15:0] cpr_sts_slip_count
);

  localparam W = P + 1;
  localparam FB_LAT = 19;
  localparam LAT = 20 + 256 / P + 4;

  reg [31:0] last_index;
  reg seen;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen <= 1'b0;
      last_index <= 32'd0;
    end else if (foe_valid) begin
      seen <= 1'b1;
      last_index <= foe_index;
    end
  end

  // input tags grow by W per beat
  a_index_step :
  assert property (@(posedge clk) disable iff (!rst_n) foe_valid && seen |-> foe_index == last_index + W);

  // both output streams keep the valid pattern and tags with fixed latency
  a_valid_lat :
  assert property (@(posedge clk) disable iff (!rst_n) ##LAT cpr_valid == $past(foe_valid, LAT));

  a_index_lat :
  assert property (@(posedge clk) disable iff (!rst_n) ##LAT cpr_valid |-> cpr_index == $past(foe_index, LAT));

  a_fb_valid_lat :
  assert property (@(posedge clk) disable iff (!rst_n) ##FB_LAT cpr_fb_valid == $past(foe_valid, FB_LAT));

  a_fb_index_lat :
  assert property (@(posedge clk) disable iff (!rst_n) ##FB_LAT cpr_fb_valid |-> cpr_fb_index == $past(foe_index, FB_LAT));

  // acknowledge and slip event are single-cycle pulses
  a_ack_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) cpr_cmt_ack |=> !cpr_cmt_ack);

  // the slip count only moves with a slip event
  a_count_event :
  assert property (@(posedge clk) disable iff (!rst_n) cpr_sts_slip_count != $past(cpr_sts_slip_count) |-> cpr_evt_slip);

endmodule

bind sbr_cpr sbr_cpr_chk #(
    .P(P)
) u_sbr_cpr_chk (
    .clk(clk),
    .rst_n(rst_n),
    .foe_valid(foe_valid),
    .foe_index(foe_index),
    .cpr_valid(cpr_valid),
    .cpr_index(cpr_index),
    .cpr_fb_valid(cpr_fb_valid),
    .cpr_fb_index(cpr_fb_index),
    .cpr_cmt_ack(cpr_cmt_ack),
    .cpr_evt_slip(cpr_evt_slip),
    .cpr_sts_slip_count(cpr_sts_slip_count)
);
