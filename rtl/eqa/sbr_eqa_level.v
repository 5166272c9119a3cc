`include "sbr_defs.vh"

// input level class from the mean square of symbol lane 0 over 2048 / P beats
module sbr_eqa_level #(
    parameter P = 8
) (
    input clk,
    input rst_n,

    input beat_valid,
    // xi, xq, yi, yq, two samples each, sample 0 first
    input [8*`SBR_SW-1:0] samples,
    input init,

    // n, from -1 to 2
    output reg signed [2:0] level_shift,
    // initialization again with the first n, when one came before it
    output reg level_start
);

  localparam SW = `SBR_SW;
  localparam SQW = 2 * SW - 1;
  localparam QW = SQW + 3;
  localparam BEATS = 2048 / P;
  localparam CW = $clog2(BEATS);
  localparam SUMW = QW + CW;
  localparam MEAN_SHIFT = 14 - $clog2(P);
  localparam [SUMW-1:0] NO_STEP = 11585;
  localparam [SUMW-1:0] ONE_STEP = 23170;
  localparam [SUMW-1:0] TWO_STEPS = 46341;
  localparam integer LAST = BEATS - 1;
  localparam [CW-1:0] LAST_BEAT = LAST[CW-1:0];

  // stage 1: squares
  reg valid_r1;
  reg [8*SQW-1:0] squares_r1;

  // stage 2: beat sum
  reg valid_r2;
  reg [QW-1:0] beat_sum_r2;

  // stage 3: window sum
  reg [SUMW-1:0] window_sum;
  reg [CW-1:0] beat_count;
  reg window_gap;
  reg done_r3;
  reg [SUMW-1:0] total_r3;

  // first level
  reg measured;
  reg init_seen;

  integer k;
  reg [QW-1:0] beat_sum;

  always @(*) begin
    beat_sum = {QW{1'b0}};
    for (k = 0; k < 8; k = k + 1) begin
      beat_sum = beat_sum + {3'b000, squares_r1[SQW*k+:SQW]};
    end
  end

  genvar s;
  generate
    for (s = 0; s < 8; s = s + 1) begin : g_square
      wire signed [SW-1:0] sample = samples[SW*s+:SW];
      wire signed [2*SW-1:0] square = sample * sample;
      wire unused_sign = square[2*SW-1];

      always @(posedge clk) begin
        squares_r1[SQW*s+:SQW] <= square[SQW-1:0];
      end
    end
  endgenerate

  always @(posedge clk) begin
    beat_sum_r2 <= beat_sum;
  end

  // A beat of eight zero samples comes only before the signal reaches the input. Its window
  // leaves n unchanged, because a window only partly filled would lower n at any input level.
  wire zero_beat = (beat_sum_r2 == {QW{1'b0}});
  wire [SUMW-1:0] window_next = window_sum + {{CW{1'b0}}, beat_sum_r2};
  wire [SUMW-1:0] mean_square = total_r3 >> MEAN_SHIFT;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_r1 <= 1'b0;
      valid_r2 <= 1'b0;
      window_sum <= {SUMW{1'b0}};
      beat_count <= {CW{1'b0}};
      window_gap <= 1'b0;
      done_r3 <= 1'b0;
      total_r3 <= {SUMW{1'b0}};
      level_shift <= 3'sd0;
      measured <= 1'b0;
      init_seen <= 1'b0;
      level_start <= 1'b0;
    end else begin
      valid_r1 <= beat_valid;
      valid_r2 <= valid_r1;
      done_r3 <= valid_r2 && (beat_count == LAST_BEAT) && !window_gap && !zero_beat;
      if (valid_r2) begin
        if (beat_count == LAST_BEAT) begin
          total_r3 <= window_next;
          window_sum <= {SUMW{1'b0}};
          beat_count <= {CW{1'b0}};
          window_gap <= 1'b0;
        end else begin
          window_sum <= window_next;
          beat_count <= beat_count + 1'b1;
          window_gap <= window_gap | zero_beat;
        end
      end
      level_start <= done_r3 & ~measured & (init_seen | init);
      if (init & ~measured) begin
        init_seen <= 1'b1;
      end
      if (done_r3) begin
        measured <= 1'b1;
        if (mean_square >= TWO_STEPS) begin
          level_shift <= 3'sd2;
        end else if (mean_square >= ONE_STEP) begin
          level_shift <= 3'sd1;
        end else if (mean_square >= NO_STEP) begin
          level_shift <= 3'sd0;
        end else begin
          level_shift <= -3'sd1;
        end
      end
    end
  end

endmodule
