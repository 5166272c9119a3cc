module sbr_eq_chk #(
    parameter P = 8,
    parameter NTAPS = 15,
    parameter TAPSW = 4 * NTAPS * 2 * 10,
    parameter NCOPY = 2
) (
    input clk,
    input rst_n,
    input tr_valid,
    input [31:0] tr_index,
    input eq_valid,
    input [31:0] eq_index,
    input [7:0] eq_tapset,
    input eq_cmt_ack,
    input valid_s3,
    input [TAPSW-1:0] taps_s3[0:NCOPY-1]
);

  localparam W = P + 1;
  localparam LAT = 10 + $clog2(2 * NTAPS);

  int unsigned since_reset;
  logic seen_beat;
  logic [7:0] last_tapset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_reset <= 0;
      seen_beat <= 1'b0;
      last_tapset <= 8'd0;
    end else begin
      if (since_reset < LAT + 2) since_reset <= since_reset + 1;
      if (eq_valid) begin
        seen_beat <= 1'b1;
        last_tapset <= eq_tapset;
      end
    end
  end

  // valid pattern and tag after the fixed latency
  a_latency_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
    (since_reset >= LAT) |-> (eq_valid == $past(tr_valid, LAT)));

  a_latency_index :
  assert property (@(posedge clk) disable iff (!rst_n)
    (since_reset >= LAT && eq_valid) |-> (eq_index == $past(tr_index, LAT)));

  // set tags step by at most one between beats
  a_tapset_step :
  assert property (@(posedge clk) disable iff (!rst_n)
    (eq_valid && seen_beat) |-> ((8'(eq_tapset - last_tapset)) <= 8'd1));

  a_ack_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) eq_cmt_ack |=> !eq_cmt_ack);

  // every replica of a beat holds the same masked set
  genvar g;
  generate
    for (g = 1; g < NCOPY; g++) begin : g_copy
      a_replica :
      assert property (@(posedge clk) disable iff (!rst_n)
        valid_s3 |-> (taps_s3[g] == taps_s3[0]));
    end
  endgenerate

endmodule

bind sbr_eq sbr_eq_chk #(
    .P(P),
    .NTAPS(NTAPS),
    .TAPSW(TAPSW),
    .NCOPY(NCOPY)
) u_sbr_eq_chk (
    .clk(clk),
    .rst_n(rst_n),
    .tr_valid(tr_valid),
    .tr_index(tr_index),
    .eq_valid(eq_valid),
    .eq_index(eq_index),
    .eq_tapset(eq_tapset),
    .eq_cmt_ack(eq_cmt_ack),
    .valid_s3(valid_s3),
    .taps_s3(taps_s3)
);
