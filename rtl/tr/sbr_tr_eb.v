`include "sbr_defs.vh"

module sbr_tr_eb #(
    parameter P = 8
) (
    input clk,
    input rst_n,

    // interpolator blocks of P - 1 to P + 1 symbols
    input in_valid,
    input [1:0] in_count,
    input [`SBR_SW*(2*P+2)-1:0] in_xi,
    input [`SBR_SW*(2*P+2)-1:0] in_xq,
    input [`SBR_SW*(2*P+2)-1:0] in_yi,
    input [`SBR_SW*(2*P+2)-1:0] in_yq,

    // beats of W symbols
    output out_valid,
    output [`SBR_IDXW-1:0] out_index,
    output [`SBR_SW*(2*P+2)-1:0] out_xi,
    output [`SBR_SW*(2*P+2)-1:0] out_xq,
    output [`SBR_SW*(2*P+2)-1:0] out_yi,
    output [`SBR_SW*(2*P+2)-1:0] out_yq,

    // fill and write counts for the checker
    output [7:0] fill,
    output [7:0] write_count,
    output emit
);

  localparam SW = `SBR_SW;
  localparam W = P + 1;
  localparam DEPTH = 2 * W - 1;
  localparam YW = 8 * SW;
  localparam FILLW = 8;
  localparam SHW = 8;
  localparam [FILLW-1:0] W_F = W[FILLW-1:0];
  localparam [1:0] COUNT_LOW = 2'd0;
  localparam [1:0] COUNT_NOM = 2'd1;

  // symbol slots, on-time and half sample of each lane
  wire [YW*W-1:0] slots;

  genvar m;
  generate
    for (m = 0; m < W; m = m + 1) begin : g_slot
      assign slots[YW*m+:YW] = {
        in_yq[SW*(2*m+1)+:SW],
        in_yq[SW*(2*m)+:SW],
        in_yi[SW*(2*m+1)+:SW],
        in_yi[SW*(2*m)+:SW],
        in_xq[SW*(2*m+1)+:SW],
        in_xq[SW*(2*m)+:SW],
        in_xi[SW*(2*m+1)+:SW],
        in_xi[SW*(2*m)+:SW]
      };
    end
  endgenerate

  // write position and beat decision, one stage ahead
  wire [FILLW-1:0] in_symbols = (in_count == COUNT_LOW) ? W_F - 8'd2 :
      (in_count == COUNT_NOM) ? W_F - 8'd1 : W_F;

  reg [FILLW-1:0] fill_ahead;
  wire emit_ahead = (fill_ahead >= W_F);
  wire [FILLW-1:0] base_ahead = emit_ahead ? fill_ahead - W_F : fill_ahead;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_ahead <= {FILLW{1'b0}};
    end else if (in_valid) begin
      fill_ahead <= base_ahead + in_symbols;
    end
  end

  // shift the block to its write position
  wire [YW*DEPTH-1:0] shift_stage[0:SHW];

  generate
    for (m = 0; m < DEPTH; m = m + 1) begin : g_pad
      if (m < W) begin : g_used
        assign shift_stage[0][YW*m+:YW] = slots[YW*m+:YW];
      end else begin : g_empty
        assign shift_stage[0][YW*m+:YW] = {YW{1'b0}};
      end
    end
  endgenerate

  genvar b;
  generate
    for (b = 0; b < SHW; b = b + 1) begin : g_shift
      if ((1 << b) < W) begin : g_level
        assign shift_stage[b+1] = base_ahead[b] ?
            {shift_stage[b][YW*(DEPTH-(1<<b))-1:0], {(YW * (1 << b)) {1'b0}}} : shift_stage[b];
      end else begin : g_pass
        assign shift_stage[b+1] = shift_stage[b];
      end
    end
  endgenerate

  reg [YW*DEPTH-1:0] placed_s8;
  reg [FILLW-1:0] base_s8;
  reg [FILLW-1:0] symbols_s8;
  reg emit_s8;
  reg valid_s8;

  always @(posedge clk) begin
    placed_s8 <= shift_stage[SHW];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_s8 <= {FILLW{1'b0}};
      symbols_s8 <= {FILLW{1'b0}};
      emit_s8 <= 1'b0;
      valid_s8 <= 1'b0;
    end else begin
      base_s8 <= base_ahead;
      symbols_s8 <= in_symbols;
      emit_s8 <= in_valid && emit_ahead;
      valid_s8 <= in_valid;
    end
  end

  // buffer entries
  reg [YW*DEPTH-1:0] entries;

  genvar e;
  generate
    for (e = 0; e < DEPTH; e = e + 1) begin : g_entry
      localparam [FILLW-1:0] POS = e;

      always @(posedge clk) begin
        if (valid_s8) begin
          if (POS >= base_s8) begin
            entries[YW*e+:YW] <= placed_s8[YW*e+:YW];
          end else if (emit_s8) begin
            entries[YW*e+:YW] <= entries[YW*((e+W)%DEPTH)+:YW];
          end
        end
      end
    end
  endgenerate

  // output beat
  reg beat_valid;
  reg [`SBR_IDXW-1:0] beat_index;
  reg [`SBR_IDXW-1:0] next_index;
  reg [YW*W-1:0] beat;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid <= 1'b0;
      beat_index <= {`SBR_IDXW{1'b0}};
      next_index <= {`SBR_IDXW{1'b0}};
    end else begin
      beat_valid <= emit_s8;
      if (emit_s8) begin
        beat_index <= next_index;
        next_index <= next_index + W;
      end
    end
  end

  always @(posedge clk) begin
    if (emit_s8) begin
      beat <= entries[YW*W-1:0];
    end
  end

  generate
    for (m = 0; m < W; m = m + 1) begin : g_out
      assign out_xi[SW*(2*m)+:SW]   = beat[YW*m+:SW];
      assign out_xi[SW*(2*m+1)+:SW] = beat[YW*m+SW+:SW];
      assign out_xq[SW*(2*m)+:SW]   = beat[YW*m+2*SW+:SW];
      assign out_xq[SW*(2*m+1)+:SW] = beat[YW*m+3*SW+:SW];
      assign out_yi[SW*(2*m)+:SW]   = beat[YW*m+4*SW+:SW];
      assign out_yi[SW*(2*m+1)+:SW] = beat[YW*m+5*SW+:SW];
      assign out_yq[SW*(2*m)+:SW]   = beat[YW*m+6*SW+:SW];
      assign out_yq[SW*(2*m+1)+:SW] = beat[YW*m+7*SW+:SW];
    end
  endgenerate

  // fill as seen after this cycle's write
  reg [FILLW-1:0] fill_r;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_r <= {FILLW{1'b0}};
    end else if (valid_s8) begin
      fill_r <= base_s8 + symbols_s8;
    end
  end

  assign out_valid = beat_valid;
  assign out_index = beat_index;
  assign fill = fill_r;
  assign write_count = valid_s8 ? symbols_s8 : {FILLW{1'b0}};
  assign emit = emit_s8;

endmodule
