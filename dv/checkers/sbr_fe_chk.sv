module sbr_fe_chk #(
    parameter P = 8
) (
    input clk,
    input rst_n,
    input ctl_fe_ovr_clear,
    input fe_valid,
    input fe_nodata,
    input [2*P*10-1:0] fe_xi,
    input [2*P*10-1:0] fe_xq,
    input [2*P*10-1:0] fe_yi,
    input [2*P*10-1:0] fe_yq,
    input [63:0] fe_sts_ovr_count
);

  // fixed rate: once valid, valid on every cycle until reset
  a_valid_holds :
  assert property (@(posedge clk) disable iff (!rst_n) fe_valid |=> fe_valid);

  a_nodata_in_stream :
  assert property (@(posedge clk) disable iff (!rst_n) fe_nodata |-> fe_valid);

  a_valid_fills :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(rst_n) |-> ##11 fe_valid);

  a_data_known :
  assert property (@(posedge clk) disable iff (!rst_n) fe_valid |-> !$isunknown(
      {fe_xi, fe_xq, fe_yi, fe_yq, fe_nodata}
  ));

  // counters only grow, saturate or clear
  genvar lane;
  generate
    for (lane = 0; lane < 4; lane = lane + 1) begin : g_lane
      a_count_monotonic :
      assert property (@(posedge clk) disable iff (!rst_n) !$past(
          ctl_fe_ovr_clear
      ) && $past(
          rst_n
      ) |-> fe_sts_ovr_count[16*lane+:16] >= $past(
          fe_sts_ovr_count[16*lane+:16]
      ));

      a_count_cleared :
      assert property (@(posedge clk) disable iff (!rst_n)
        ctl_fe_ovr_clear |=> fe_sts_ovr_count[16*lane+:16] == 16'd0);

      a_count_known :
      assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
          fe_sts_ovr_count[16*lane+:16]
      ));
    end
  endgenerate

endmodule

bind sbr_fe sbr_fe_chk #(
    .P(P)
) u_sbr_fe_chk (
    .clk(clk),
    .rst_n(rst_n),
    .ctl_fe_ovr_clear(ctl_fe_ovr_clear),
    .fe_valid(fe_valid),
    .fe_nodata(fe_nodata),
    .fe_xi(fe_xi),
    .fe_xq(fe_xq),
    .fe_yi(fe_yi),
    .fe_yq(fe_yq),
    .fe_sts_ovr_count(fe_sts_ovr_count)
);
