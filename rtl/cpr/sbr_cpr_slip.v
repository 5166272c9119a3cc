module sbr_cpr_slip #(
    parameter P = 8
) (
    input clk,
    input rst_n,

    input enable,
    input [2:0] slip_n,

    // pilot slots and the derotated beat, cycle 18
    input [(P+32)/32-1:0] slot_valid,
    input [(P+32)/32*7-1:0] slot_lane,
    input [(P+32)/32*2-1:0] slot_quad,
    input [P:0] lane_neg_i,
    input [P:0] lane_neg_q,
    input [P:0] lane_est,
    input [1:0] qc_read,
    input [1:0] qc_now,
    input [12:0] index_low,

    // declared correction of this cycle and the first window of its run
    output [1:0] corr,
    output declared,
    output [7:0] start_window
);

  localparam W = P + 1;
  localparam NS = (W + 31) / 32;

  reg [2:0] run;
  reg [1:0] run_offset;
  reg [7:0] run_window;

  reg [2:0] run_c;
  reg [1:0] run_offset_c;
  reg [1:0] qc_c;
  reg [1:0] corr_c;
  reg declared_c;
  reg [7:0] run_window_c;
  reg [7:0] start_c;
  reg [12:0] lane_pos;
  reg [1:0] recv;
  reg [1:0] offset;
  reg [6:0] lane;
  reg neg_i;
  reg neg_q;
  reg est;
  integer r;

  wire [127:0] neg_i_all = {{(128 - W) {1'b0}}, lane_neg_i};
  wire [127:0] neg_q_all = {{(128 - W) {1'b0}}, lane_neg_q};
  wire [127:0] est_all = {{(128 - W) {1'b0}}, lane_est};
  wire [2:0] limit = (slip_n < 3'd3) ? 3'd3 : slip_n;

  // pilots in index order
  always @(*) begin
    run_c = run;
    run_offset_c = run_offset;
    run_window_c = run_window;
    qc_c = qc_now;
    corr_c = 2'd0;
    declared_c = 1'b0;
    start_c = 8'd0;
    for (r = 0; r < NS; r = r + 1) begin
      lane = slot_lane[r*7+:7];
      lane_pos = index_low + {6'd0, lane};
      neg_i = neg_i_all[lane];
      neg_q = neg_q_all[lane];
      est = est_all[lane];
      recv = {neg_q, neg_i ^ neg_q};
      offset = recv - slot_quad[r*2+:2] - (qc_c - qc_read);
      if (enable && slot_valid[r] && est) begin
        if (offset == 2'd0) begin
          run_c = 3'd0;
        end else if (run_c != 3'd0 && offset == run_offset_c) begin
          run_c = run_c + 3'd1;
        end else begin
          run_c = 3'd1;
          run_offset_c = offset;
          run_window_c = lane_pos[12:5];
        end
        if (run_c >= limit) begin
          run_c = 3'd0;
          qc_c = qc_c + offset;
          corr_c = corr_c + offset;
          declared_c = 1'b1;
          start_c = run_window_c;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run <= 3'd0;
      run_offset <= 2'd0;
      run_window <= 8'd0;
    end else if (!enable) begin
      run <= 3'd0;
      run_offset <= 2'd0;
    end else begin
      run <= run_c;
      run_offset <= run_offset_c;
      run_window <= run_window_c;
    end
  end

  wire unused_low = &{1'b0, lane_pos[4:0]};

  assign corr = corr_c;
  assign declared = declared_c;
  assign start_window = start_c;

endmodule
