`include "sbr_defs.vh"

module sbr_cdc_bank #(
    parameter P = 8
) (
    input clk,

    // write port, always into the idle bank
    input active_bank,
    input wr_en,
    input [7:0] wr_addr,
    input [`SBR_CW-1:0] wr_re,
    input [`SBR_CW-1:0] wr_im,

    // read, one coefficient per lane
    input read_bank,
    input [((64/P > 1) ? $clog2(64/P) : 1)-1:0] read_phase,
    output [2*`SBR_CW*4*P-1:0] coef
);

  localparam CW = `SBR_CW;
  localparam T = 64 / P;
  localparam L = 4 * P;

  function integer bit_reverse8;
    input integer n;
    integer b;
    begin
      bit_reverse8 = 0;
      for (b = 0; b < 8; b = b + 1) begin
        if (((n >> b) & 1) == 1) begin
          bit_reverse8 = bit_reverse8 | (1 << (7 - b));
        end
      end
    end
  endfunction

  reg [2*CW-1:0] bank0[0:255];
  reg [2*CW-1:0] bank1[0:255];

  always @(posedge clk) begin
    if (wr_en) begin
      if (active_bank) begin
        bank0[wr_addr] <= {wr_im, wr_re};
      end else begin
        bank1[wr_addr] <= {wr_im, wr_re};
      end
    end
  end

  // position t*L + l holds bin bitrev8(t*L + l)
  genvar l;
  genvar t;
  generate
    for (l = 0; l < L; l = l + 1) begin : g_lane
      wire [2*CW*2*T-1:0] cand;

      for (t = 0; t < T; t = t + 1) begin : g_phase
        localparam integer BIN = bit_reverse8(t * L + l);
        assign cand[2*CW*(2*t)+:2*CW]   = bank0[BIN];
        assign cand[2*CW*(2*t+1)+:2*CW] = bank1[BIN];
      end

      wire [2*CW-1:0] pick;

      if (T > 1) begin : g_select
        assign pick = cand[2*CW*{read_phase, read_bank}+:2*CW];
      end else begin : g_fixed
        wire unused_phase = &{1'b0, read_phase};
        assign pick = read_bank ? cand[2*CW+:2*CW] : cand[0+:2*CW];
      end

      reg [2*CW-1:0] coef_reg;

      always @(posedge clk) begin
        coef_reg <= pick;
      end

      assign coef[2*CW*l+:2*CW] = coef_reg;
    end
  endgenerate

endmodule
