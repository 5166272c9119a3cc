module sbr_foe_chk #(
    parameter P = 8
) (
    input clk,
    input rst_n,
    input eq_valid,
    input [31:0] eq_index,
    input foe_valid,
    input [31:0] foe_index,
    input seq_foe_go,
    input foe_sts_coarse_done
);

  localparam W = P + 1;
  localparam LAT = 7;

  reg [31:0] last_index;
  reg seen;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seen <= 1'b0;
      last_index <= 32'd0;
    end else if (eq_valid) begin
      seen <= 1'b1;
      last_index <= eq_index;
    end
  end

  // input tags grow by W per beat
  a_index_step :
  assert property (@(posedge clk) disable iff (!rst_n) eq_valid && seen |-> eq_index == last_index + W);

  // valid pattern and tag pass through with fixed latency
  a_valid_lat :
  assert property (@(posedge clk) disable iff (!rst_n) ##LAT foe_valid == $past(eq_valid, LAT));

  a_index_lat :
  assert property (@(posedge clk) disable iff (!rst_n) ##LAT foe_valid |-> foe_index == $past(eq_index, LAT));

  // a new estimate clears the done flag
  a_done_clear :
  assert property (@(posedge clk) disable iff (!rst_n) seq_foe_go |=> !foe_sts_coarse_done);

endmodule

bind sbr_foe sbr_foe_chk #(
    .P(P)
) u_sbr_foe_chk (
    .clk(clk),
    .rst_n(rst_n),
    .eq_valid(eq_valid),
    .eq_index(eq_index),
    .foe_valid(foe_valid),
    .foe_index(foe_index),
    .seq_foe_go(seq_foe_go),
    .foe_sts_coarse_done(foe_sts_coarse_done)
);
