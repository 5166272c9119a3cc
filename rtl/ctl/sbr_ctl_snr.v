module sbr_ctl_snr (
    input clk,
    input rst_n,
    input [15:0] nvar,
    output [15:0] snr
);

  // unit energy is 2^15 in noise variance units
  localparam [9:0] REF_Q4 = 10'd240;
  localparam [9:0] DB_PER_LOG2 = 10'd771;
  localparam [15:0] SNR_MAX = 16'h7fff;

  reg zero_s1;
  reg [3:0] exp_s1;
  reg [3:0] mant_s1;
  reg zero_s2;
  reg signed [19:0] prod_s2;
  reg [15:0] snr_s3;

  // leading one
  reg [3:0] msb;
  integer i;
  always @(*) begin
    msb = 4'd0;
    for (i = 0; i < 16; i = i + 1) begin
      if (nvar[i]) begin
        msb = i[3:0];
      end
    end
  end

  // four bits below the leading one, zero-filled
  reg [3:0] mant;
  integer k;
  integer pos;
  always @(*) begin
    mant = 4'd0;
    pos  = $signed({28'd0, msb});
    for (k = 0; k < 4; k = k + 1) begin
      if (pos + k >= 4) begin
        mant[k] = nvar[pos+k-4];
      end
    end
  end

  wire [9:0] log_q4 = {2'd0, exp_s1, mant_s1};
  wire signed [10:0] diff = $signed({1'b0, REF_Q4}) - $signed({1'b0, log_q4});
  wire signed [19:0] rounded = prod_s2 + 20'sd128;
  wire [7:0] unused_fraction = rounded[7:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zero_s1 <= 1'b1;
      exp_s1  <= 4'd0;
      mant_s1 <= 4'd0;
      zero_s2 <= 1'b1;
      prod_s2 <= 20'd0;
      snr_s3  <= SNR_MAX;
    end else begin
      zero_s1 <= nvar == 16'd0;
      exp_s1  <= msb;
      mant_s1 <= mant;
      zero_s2 <= zero_s1;
      prod_s2 <= diff * $signed({1'b0, DB_PER_LOG2});
      snr_s3  <= zero_s2 ? SNR_MAX : {{4{rounded[19]}}, rounded[19:8]};
    end
  end

  assign snr = snr_s3;

endmodule
