module sbr_tr_interp_prop #(
    parameter P = 2
) (
    input clk,
    input rst_n,
    input signed [15:0] freq
);

  localparam NI = 2 * P + 2;
  localparam FRAC = 24;
  localparam RW = 40;
  localparam signed [RW-1:0] BLOCK = (40'sd2 * P) <<< FRAC;
  localparam signed [RW-1:0] SYMBOL = 40'sd1 <<< (FRAC + 1);
  localparam signed [RW-1:0] LANE_LO = -(40'sd1 <<< FRAC);
  localparam signed [RW-1:0] LANE_HI = 40'sd3 <<< FRAC;
  localparam signed [15:0] FREQ_MAX = 16'sd16383;
  localparam signed [15:0] FREQ_MIN = -16'sd16384;

  // one reset at the start, and the frequency word within the loop filter's clamp
  reg first = 1'b1;

  always @(posedge clk) begin
    first <= 1'b0;
  end

  always @* begin
    assume (first ? !rst_n : rst_n);
    assume (freq >= FREQ_MIN && freq <= FREQ_MAX);
  end

  wire nco_valid;
  wire [1:0] nco_count;
  wire [2*NI-1:0] nco_offset;
  wire [10*NI-1:0] nco_mu;
  wire [2*NI-1:0] offset;
  wire [10*NI-1:0] mu1;
  wire [10*NI-1:0] mu2;
  wire [10*NI-1:0] mu3;
  wire [NI-1:0] lane_on;
  wire out_valid;
  wire [1:0] out_count;

  sbr_tr_nco #(
      .P(P)
  ) u_nco (
      .clk       (clk),
      .rst_n     (rst_n),
      .freq      (freq),
      .nco_valid (nco_valid),
      .nco_count (nco_count),
      .nco_offset(nco_offset),
      .nco_mu    (nco_mu)
  );

  sbr_tr_mupow #(
      .P(P)
  ) u_mupow (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (nco_valid),
      .in_count (nco_count),
      .in_offset(nco_offset),
      .in_mu    (nco_mu),
      .offset   (offset),
      .mu1      (mu1),
      .mu2      (mu2),
      .mu3      (mu3),
      .lane_on  (lane_on),
      .out_valid(out_valid),
      .out_count(out_count)
  );

  // reference time line: the first symbol instant of the block, relative to its first sample,
  // advanced by the symbol spacing 2 + 2f 2^-24 samples from the frequency word of the cycle before
  reg [2:0] cycle;
  reg signed [15:0] freq_s1;
  reg signed [RW-1:0] instant;

  wire run = cycle >= 3'd2;
  wire signed [RW-1:0] spacing = SYMBOL + 2 * freq_s1;

  // symbols m = 0 .. P + 1 whose instant lies inside the block
  wire [P+1:0] in_block;
  genvar m;
  generate
    for (m = 0; m <= P + 1; m = m + 1) begin : g_inside
      wire signed [RW-1:0] at = instant + m * spacing;
      assign in_block[m] = at < BLOCK;
    end
  endgenerate

  reg [7:0] symbols;
  integer k;

  always @* begin
    symbols = 8'd0;
    for (k = 0; k <= P + 1; k = k + 1) symbols = symbols + {7'd0, in_block[k]};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle <= 3'd0;
      freq_s1 <= 16'sd0;
      instant <= {RW{1'b0}};
    end else begin
      if (cycle != 3'd7) cycle <= cycle + 3'd1;
      freq_s1 <= freq;
      if (run) instant <= instant + symbols * spacing - BLOCK;
    end
  end

  // expected lane positions: whole-sample offset and 10 fraction bits of each interpolant
  reg [12*NI-1:0] position_d1;
  reg [NI-1:0] position_ok_d1;
  integer j;

  always @(posedge clk) begin
    for (j = 0; j < NI; j = j + 1) begin
      position_d1[12*j+:12] <= (instant + j * freq_s1) >>> (FRAC - 10);
      position_ok_d1[j] <= instant + j * freq_s1 >= LANE_LO && instant + j * freq_s1 < LANE_HI;
    end
  end

  // expected block valid and symbol count along the pipe
  reg [5:1] run_d;
  reg [8*5-1:0] symbols_d;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_d <= 5'd0;
      symbols_d <= {5{8'd0}};
    end else begin
      run_d <= {run_d[4:1], run};
      symbols_d <= {symbols_d[31:0], symbols};
    end
  end

  wire [7:0] symbols_d1 = symbols_d[7:0];
  wire [7:0] symbols_d4 = symbols_d[31:24];
  wire [7:0] symbols_d5 = symbols_d[39:32];
  wire [7:0] count_d1 = P - 1 + nco_count;
  wire [7:0] count_d5 = P - 1 + out_count;

  wire [NI-1:0] lane_expected;
  wire [NI-1:0] position_match;
  generate
    for (m = 0; m < NI; m = m + 1) begin : g_lane
      assign lane_expected[m] = m < 2 * symbols_d4;
      assign position_match[m] = {nco_offset[2*m+:2], nco_mu[10*m+:10]} == position_d1[12*m+:12];
    end
  endgenerate

  // the reference instant is the phase the nco holds, which makes the proof inductive
  wire [25:0] nco_phase = u_nco.phase;

  always @* begin
    if (rst_n && !first) begin
      assert (instant == $signed({14'd0, nco_phase}));
      assert (!run || in_block[P-2]);
      assert (!run || !in_block[P+1]);
      assert (nco_valid == run_d[1]);
      assert (!nco_valid || count_d1 == symbols_d1);
      assert (!nco_valid || &position_ok_d1);
      assert (!nco_valid || &position_match);
      assert (out_valid == run_d[5]);
      assert (!out_valid || count_d5 == symbols_d5);
      assert (!run_d[4] || lane_on == lane_expected);
    end
  end

  always @* begin
    if (rst_n && !first && out_valid) begin
      cover (out_count == 2'd0);
      cover (out_count == 2'd2);
    end
  end

endmodule
