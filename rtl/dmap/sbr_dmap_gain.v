`include "sbr_defs.vh"

module sbr_dmap_gain #(
    parameter P = 8
) (
    input clk,
    input rst_n,

    // squared distances of one polarization, zero for unused lanes
    input beat_valid,
    input beat_last,
    input [(P+1)*19-1:0] distance,

    // frame events, a frame uses the estimate of the emitted frame two before it
    input frame_end,
    input frame_start,

    // latest estimate and the gains of the current frame
    output reg [15:0] nvar,
    output reg [19:0] gain_qpsk,
    output reg [19:0] gain_qam,
    output reg [25:0] offset_qam
);

  localparam W = P + 1;
  localparam DW = 19;
  localparam GLEN = 8;
  localparam NG = (W + GLEN - 1) / GLEN;
  localparam PW = 22;
  localparam BW = 26;
  localparam AW = 32;
  localparam [15:0] NVAR_DEFAULT = 16'd3277;
  localparam [15:0] NVAR_FLOOR = 16'd32;
  localparam [15:0] NVAR_SCALE = 16'd34362;
  localparam [8:0] QPSK_LEVEL = 9'd362;
  localparam [8:0] INNER_LEVEL = 9'd162;

  // reciprocal seed, round(65536 / (129 + 2i))
  function [9*64-1:0] seed_table;
    input integer unused;
    integer i;
    integer q;
    begin
      seed_table = {9 * 64{1'b0}};
      for (i = 0; i < 64; i = i + 1) begin
        q = (131072 + 129 + 2 * i) / (2 * (129 + 2 * i)) + unused;
        seed_table[9*i+:9] = (q > 511) ? 9'd511 : q[8:0];
      end
    end
  endfunction

  localparam [9*64-1:0] SEED = seed_table(0);

  function [3:0] leading_one;
    input [15:0] v;
    integer b;
    begin
      leading_one = 4'd0;
      for (b = 0; b < 16; b = b + 1) if (v[b]) leading_one = b[3:0];
    end
  endfunction

  // same arithmetic as the pipeline, for the reset value
  function [65:0] gains_of;
    input [15:0] nv;
    reg [15:0] nf;
    reg [ 3:0] e;
    reg [15:0] mq;
    reg [ 8:0] t;
    reg [24:0] prod;
    reg [25:0] corr;
    reg [34:0] r1;
    reg [24:0] gq;
    reg [24:0] gm;
    reg [28:0] off;
    begin
      nf = (nv < NVAR_FLOOR) ? NVAR_FLOOR : nv;
      e = leading_one(nf);
      mq = nf << (4'd15 - e);
      t = SEED[9*mq[14:9]+:9];
      prod = mq * t;
      corr = 26'h2000000 - {1'b0, prod};
      r1 = (t * corr) >> 18;
      if (r1 > 35'hffff) r1 = 35'hffff;
      gq = (QPSK_LEVEL * r1[15:0]) >> (e - 4'd1);
      gm = (INNER_LEVEL * r1[15:0]) >> (e - 4'd1);
      if (gq > 25'hfffff) gq = 25'hfffff;
      if (gm > 25'hfffff) gm = 25'hfffff;
      off = INNER_LEVEL * gm[19:0];
      if (off > 29'h3ffffff) off = 29'h3ffffff;
      gains_of = {gq[19:0], gm[19:0], off[25:0]};
    end
  endfunction

  localparam [65:0] GAINS_DEFAULT = gains_of(NVAR_DEFAULT);

  // group sums
  reg valid_a;
  reg last_a;
  reg [NG*PW-1:0] part_a;
  genvar g;

  generate
    for (g = 0; g < NG; g = g + 1) begin : g_part
      integer k;
      reg [PW-1:0] acc;

      always @* begin
        acc = {PW{1'b0}};
        for (k = 0; k < GLEN; k = k + 1) begin
          if (g * GLEN + k < W) acc = acc + {{(PW - DW) {1'b0}}, distance[DW*(g*GLEN+k)+:DW]};
        end
      end

      always @(posedge clk) part_a[PW*g+:PW] <= acc;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_a <= 1'b0;
      last_a  <= 1'b0;
    end else begin
      valid_a <= beat_valid;
      last_a  <= beat_valid && beat_last;
    end
  end

  // beat total
  reg valid_b;
  reg last_b;
  reg [BW-1:0] total_b;
  reg [BW-1:0] total;
  integer n;

  always @* begin
    total = {BW{1'b0}};
    for (n = 0; n < NG; n = n + 1) total = total + {{(BW - PW) {1'b0}}, part_a[PW*n+:PW]};
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_b <= 1'b0;
      last_b  <= 1'b0;
    end else begin
      valid_b <= valid_a;
      last_b  <= last_a;
    end
  end

  always @(posedge clk) total_b <= total;

  // frame sum
  reg [AW-1:0] acc_frame;
  reg done_c;
  reg [AW-1:0] sum_c;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_frame <= {AW{1'b0}};
      done_c <= 1'b0;
      sum_c <= {AW{1'b0}};
    end else begin
      done_c <= valid_b && last_b;
      if (valid_b) begin
        if (last_b) begin
          sum_c <= acc_frame + {{(AW - BW) {1'b0}}, total_b};
          acc_frame <= {AW{1'b0}};
        end else begin
          acc_frame <= acc_frame + {{(AW - BW) {1'b0}}, total_b};
        end
      end
    end
  end

  // mean squared distance, 32768 is unit energy
  reg done_1;
  reg [15:0] nvar_1;
  wire [AW-1:0] sum_shift = sum_c >> 12;
  wire [AW+15:0] scaled = (sum_shift * NVAR_SCALE) >> 18;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_1 <= 1'b0;
      nvar_1 <= 16'd0;
    end else begin
      done_1 <= done_c;
      if (done_c) nvar_1 <= (scaled > 48'hffff) ? 16'hffff : scaled[15:0];
    end
  end

  // normalize
  reg done_2;
  reg [15:0] nvar_2;
  reg [3:0] exp_2;
  reg [15:0] mant_2;
  wire [15:0] floored = (nvar_1 < NVAR_FLOOR) ? NVAR_FLOOR : nvar_1;
  wire [3:0] floored_exp = leading_one(floored);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_2 <= 1'b0;
      nvar_2 <= 16'd0;
      exp_2  <= 4'd0;
      mant_2 <= 16'd0;
    end else begin
      done_2 <= done_1;
      nvar_2 <= nvar_1;
      exp_2  <= floored_exp;
      mant_2 <= floored << (4'd15 - floored_exp);
    end
  end

  // seed and first product
  reg done_3;
  reg [15:0] nvar_3;
  reg [3:0] exp_3;
  reg [8:0] seed_3;
  reg [24:0] prod_3;
  wire [8:0] seed = SEED[9*mant_2[14:9]+:9];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_3 <= 1'b0;
      nvar_3 <= 16'd0;
      exp_3  <= 4'd0;
      seed_3 <= 9'd0;
      prod_3 <= 25'd0;
    end else begin
      done_3 <= done_2;
      nvar_3 <= nvar_2;
      exp_3  <= exp_2;
      seed_3 <= seed;
      prod_3 <= mant_2 * seed;
    end
  end

  // newton correction
  reg done_4;
  reg [15:0] nvar_4;
  reg [3:0] exp_4;
  reg [8:0] seed_4;
  reg [25:0] corr_4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_4 <= 1'b0;
      nvar_4 <= 16'd0;
      exp_4  <= 4'd0;
      seed_4 <= 9'd0;
      corr_4 <= 26'd0;
    end else begin
      done_4 <= done_3;
      nvar_4 <= nvar_3;
      exp_4  <= exp_3;
      seed_4 <= seed_3;
      corr_4 <= 26'h2000000 - {1'b0, prod_3};
    end
  end

  // refined reciprocal, 32768 / mantissa
  reg done_5;
  reg [15:0] nvar_5;
  reg [3:0] exp_5;
  reg [15:0] recip_5;
  wire [34:0] recip_full = (seed_4 * corr_4) >> 18;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_5  <= 1'b0;
      nvar_5  <= 16'd0;
      exp_5   <= 4'd0;
      recip_5 <= 16'd0;
    end else begin
      done_5  <= done_4;
      nvar_5  <= nvar_4;
      exp_5   <= exp_4;
      recip_5 <= (recip_full > 35'hffff) ? 16'hffff : recip_full[15:0];
    end
  end

  // gains, 16 fraction bits
  reg done_6;
  reg [15:0] nvar_6;
  reg [19:0] gq_6;
  reg [19:0] gm_6;
  wire [24:0] gq_full = QPSK_LEVEL * recip_5;
  wire [24:0] gm_full = INNER_LEVEL * recip_5;
  wire [24:0] gq_shift = gq_full >> (exp_5 - 4'd1);
  wire [24:0] gm_shift = gm_full >> (exp_5 - 4'd1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_6 <= 1'b0;
      nvar_6 <= 16'd0;
      gq_6   <= 20'd0;
      gm_6   <= 20'd0;
    end else begin
      done_6 <= done_5;
      nvar_6 <= nvar_5;
      gq_6   <= (gq_shift > 25'hfffff) ? 20'hfffff : gq_shift[19:0];
      gm_6   <= (gm_shift > 25'hfffff) ? 20'hfffff : gm_shift[19:0];
    end
  end

  // level offset and update
  wire [28:0] offset_full = INNER_LEVEL * gm_6;
  reg  [65:0] latest;
  reg  [65:0] next;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nvar   <= 16'd0;
      latest <= GAINS_DEFAULT;
    end else if (done_6) begin
      nvar   <= nvar_6;
      latest <= {gq_6, gm_6, (offset_full > 29'h3ffffff) ? 26'h3ffffff : offset_full[25:0]};
    end
  end

  // hand-over at frame boundaries, bypassed when one beat ends a frame and starts the next
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next <= GAINS_DEFAULT;
      gain_qpsk <= GAINS_DEFAULT[65:46];
      gain_qam <= GAINS_DEFAULT[45:26];
      offset_qam <= GAINS_DEFAULT[25:0];
    end else begin
      if (frame_end) next <= latest;
      if (frame_start) begin
        gain_qpsk  <= frame_end ? latest[65:46] : next[65:46];
        gain_qam   <= frame_end ? latest[45:26] : next[45:26];
        offset_qam <= frame_end ? latest[25:0] : next[25:0];
      end
    end
  end

endmodule
