module sbr_cpr_slip #(
    parameter P = 8
) (
    input clk,
    input rst_n,

    input enable,
    input [2:0] slip_n,

    // pilot slots, their estimate flags and the index, cycle 17
    input [(P+32)/32-1:0] slot_valid,
    input [(P+32)/32*7-1:0] slot_lane,
    input [(P+32)/32*2-1:0] slot_quad,
    input [P:0] lane_est,
    input [1:0] qc_read,
    input [12:0] index_low,

    // derotated beat, cycle 18
    input [P:0] lane_neg_i,
    input [P:0] lane_neg_q,

    // quadrant load from the frame grid
    input load,
    input [1:0] load_quad,

    // quadrant correction Qc, registered
    output [1:0] qc,

    // declared correction of cycle 19 and the first window of its run
    output [1:0] corr,
    output declared,
    output [7:0] start_window
);

  localparam W = P + 1;
  localparam NS = (W + 31) / 32;

  // slot selects, cycle 18
  reg  [  NS-1:0] pilot_s18;
  reg  [NS*8-1:0] window_s18;

  // pilot quadrants less their expected quadrants, cycle 19
  reg  [  NS-1:0] pilot_s19;
  reg  [NS*8-1:0] window_s19;
  reg  [NS*2-1:0] relative_s19;
  wire [NS*2-1:0] base;

  // Qc is kept here and not in the parent, so that the run logic starts from registers only
  reg  [     1:0] qc_now;

  // The pilots of a beat are 32 symbols apart, so slot r always lies in lanes 32r to 32r + 31
  // and only the low five bits of its lane select.
  genvar r;
  genvar j;
  generate
    for (r = 0; r < NS; r = r + 1) begin : g_slot
      localparam LANES = (W - 32 * r < 32) ? W - 32 * r : 32;
      wire [6:0] lane = slot_lane[r*7+:7];
      wire [12:0] lane_pos = index_low + {6'd0, lane};
      wire [LANES-1:0] select_c;
      reg [LANES-1:0] select_s18;
      reg [1:0] expect_s18;
      wire unused_slot = &{1'b0, lane[6:5], lane_pos[4:0]};

      for (j = 0; j < LANES; j = j + 1) begin : g_select
        assign select_c[j] = (lane[4:0] == j);
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pilot_s18[r] <= 1'b0;
          pilot_s19[r] <= 1'b0;
        end else begin
          pilot_s18[r] <= slot_valid[r] && |(lane_est[32*r+:LANES] & select_c);
          pilot_s19[r] <= pilot_s18[r];
        end
      end

      always @(posedge clk) begin
        select_s18 <= select_c;
        expect_s18 <= slot_quad[r*2+:2] - qc_read;
        window_s18[r*8+:8] <= lane_pos[12:5];
      end

      // the signs are taken from the whole beat, so they are registered before the run logic
      wire neg_i = |(lane_neg_i[32*r+:LANES] & select_s18);
      wire neg_q = |(lane_neg_q[32*r+:LANES] & select_s18);

      always @(posedge clk) begin
        relative_s19[r*2+:2] <= {neg_q, neg_i ^ neg_q} - expect_s18;
        window_s19[r*8+:8]   <= window_s18[r*8+:8];
      end

      // offset after the corrections made since the pilot's read
      assign base[r*2+:2] = relative_s19[r*2+:2] - qc_now;
    end
  endgenerate

  // run state
  reg [2:0] run;
  reg [1:0] run_offset;
  reg [7:0] run_window;

  wire [2:0] limit = (slip_n < 3'd3) ? 3'd3 : slip_n;

  // Every run needs at least three pilots and a beat holds at most three, so at most one slip is
  // declared in a cycle, and no pilot before it sees a correction of this cycle. The outputs are
  // therefore found from the plain offsets, and only the next run state takes the pilots after
  // the slip with its offset removed.
  reg [2:0] find_run;
  reg [1:0] find_offset;
  reg [7:0] find_window;
  reg [1:0] corr_c;
  reg declared_c;
  reg [7:0] start_c;
  integer k;

  always @(*) begin
    find_run = run;
    find_offset = run_offset;
    find_window = run_window;
    corr_c = 2'd0;
    declared_c = 1'b0;
    start_c = 8'd0;
    for (k = 0; k < NS; k = k + 1) begin
      if (pilot_s19[k]) begin
        if (base[k*2+:2] == 2'd0) begin
          find_run = 3'd0;
        end else if (find_run != 3'd0 && base[k*2+:2] == find_offset) begin
          find_run = find_run + 3'd1;
        end else begin
          find_run = 3'd1;
          find_offset = base[k*2+:2];
          find_window = window_s19[k*8+:8];
        end
        if (find_run >= limit && !declared_c) begin
          corr_c = base[k*2+:2];
          declared_c = 1'b1;
          start_c = find_window;
        end
      end
    end
  end

  // the enable from the port gates the result only
  wire [1:0] corr_en = enable ? corr_c : 2'd0;
  wire declared_en = enable && declared_c;
  wire [7:0] start_en = enable ? start_c : 8'd0;

  reg [2:0] run_c;
  reg [1:0] run_offset_c;
  reg [7:0] run_window_c;
  reg [1:0] offset;
  reg [1:0] applied;

  always @(*) begin
    run_c = run;
    run_offset_c = run_offset;
    run_window_c = run_window;
    applied = 2'd0;
    for (k = 0; k < NS; k = k + 1) begin
      offset = base[k*2+:2] - applied;
      if (enable && pilot_s19[k]) begin
        if (offset == 2'd0) begin
          run_c = 3'd0;
        end else if (run_c != 3'd0 && offset == run_offset_c) begin
          run_c = run_c + 3'd1;
        end else begin
          run_c = 3'd1;
          run_offset_c = offset;
          run_window_c = window_s19[k*8+:8];
        end
        if (run_c >= limit) begin
          run_c   = 3'd0;
          applied = offset;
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

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qc_now <= 2'd0;
    end else if (!enable) begin
      qc_now <= 2'd0;
    end else begin
      qc_now <= qc_now + corr_en + (load ? load_quad : 2'd0);
    end
  end

  assign qc = qc_now;
  assign corr = corr_en;
  assign declared = declared_en;
  assign start_window = start_en;

endmodule
