`include "sbr_defs.vh"

module sbr_dmap_pack #(
    parameter P = 8,
    parameter OFFW = 3
) (
    input clk,
    input rst_n,

    // lane words of one beat, at most one frame's data
    input beat_valid,
    input [(P+1)*48-1:0] words,
    input [P:0] used,
    input [2*(P+1)-1:0] skip,
    input [OFFW-1:0] offset,
    input qam,
    input first,
    input last,

    // llr stream
    output reg [P*48-1:0] m_axis_tdata,
    output reg m_axis_tvalid,
    output reg m_axis_tlast,
    output reg [`SBR_TUSER_W-1:0] m_axis_tuser
);

  localparam W = P + 1;
  localparam SW = 48;
  localparam BEATS = 8;
  localparam integer LAST_COUNT_I = (3905 % P) + 1;
  localparam [7:0] LAST_COUNT = LAST_COUNT_I[7:0];
  localparam [7:0] FULL_COUNT = P[7:0];

  // compaction, index j takes the used lane j + skip
  reg valid_c;
  reg [W*SW-1:0] comp_c;
  reg [W-1:0] comp_used_c;
  reg [OFFW-1:0] offset_c;
  reg qam_c;
  reg first_c;
  reg last_c;
  reg [W*SW-1:0] comp_next;
  reg [W-1:0] comp_used_next;
  integer j;
  integer k;

  always @* begin
    comp_next = {W * SW{1'b0}};
    comp_used_next = {W{1'b0}};
    for (j = 0; j < W; j = j + 1) begin
      for (k = 0; k < 4; k = k + 1) begin
        if (j + k < W) begin
          if (used[j+k] && skip[2*(j+k)+:2] == k[1:0]) begin
            comp_next[SW*j+:SW] = words[SW*(j+k)+:SW];
            comp_used_next[j]   = 1'b1;
          end
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_c <= 1'b0;
    else valid_c <= beat_valid && (|used);
  end

  always @(posedge clk) begin
    comp_c <= comp_next;
    comp_used_c <= comp_used_next;
    offset_c <= offset;
    qam_c <= qam;
    first_c <= first;
    last_c <= last;
  end

  // place into two beats, the lower one is the beat being filled
  reg valid_s;
  reg [P*SW-1:0] low_s;
  reg [P*SW-1:0] high_s;
  reg [P-1:0] low_used_s;
  reg [P-1:0] high_used_s;
  reg qam_s;
  reg first_s;
  reg last_low_s;
  reg last_high_s;
  wire [2*P*SW-1:0] window = {{(P - 1) * SW{1'b0}}, comp_c} << (SW * offset_c);
  wire [2*P-1:0] window_used = {{(P - 1) {1'b0}}, comp_used_c} << offset_c;
  wire low_empty = ~|window_used[P-1:0];
  wire high_any = |window_used[2*P-1:P];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_s <= 1'b0;
    else valid_s <= valid_c;
  end

  always @(posedge clk) begin
    qam_s   <= qam_c;
    first_s <= first_c;
    if (low_empty) begin
      low_s <= window[P*SW+:P*SW];
      low_used_s <= window_used[P+:P];
      high_s <= {P * SW{1'b0}};
      high_used_s <= {P{1'b0}};
      last_low_s <= last_c;
      last_high_s <= 1'b0;
    end else begin
      low_s <= window[0+:P*SW];
      low_used_s <= window_used[0+:P];
      high_s <= window[P*SW+:P*SW];
      high_used_s <= window_used[P+:P];
      last_low_s <= last_c && !high_any;
      last_high_s <= last_c && high_any;
    end
  end

  // beat buffer
  reg [P*SW-1:0] buffer[0:BEATS-1];
  reg [P-1:0] slot_used[0:BEATS-1];
  reg [BEATS-1:0] beat_first;
  reg [BEATS-1:0] beat_last;
  reg [BEATS-1:0] beat_qam;
  reg [2:0] fill;
  reg [2:0] rd;
  reg [3:0] complete;
  wire [2:0] fill_next = fill + 3'd1;
  wire low_done = valid_s && (low_used_s[P-1] || last_low_s);
  wire high_done = valid_s && (high_used_s[P-1] || last_high_s);
  wire [1:0] done_count = {1'b0, low_done} + {1'b0, high_done};
  wire read = complete != 4'd0;
  integer b;

  always @(posedge clk) begin
    if (valid_s) begin
      for (b = 0; b < P; b = b + 1) begin
        if (low_used_s[b]) buffer[fill][SW*b+:SW] <= low_s[SW*b+:SW];
        if (high_used_s[b]) buffer[fill_next][SW*b+:SW] <= high_s[SW*b+:SW];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (b = 0; b < BEATS; b = b + 1) slot_used[b] <= {P{1'b0}};
      beat_first <= {BEATS{1'b0}};
      beat_last <= {BEATS{1'b0}};
      beat_qam <= {BEATS{1'b0}};
      fill <= 3'd0;
      rd <= 3'd0;
      complete <= 4'd0;
    end else begin
      if (read) begin
        slot_used[rd] <= {P{1'b0}};
        beat_first[rd] <= 1'b0;
        beat_last[rd] <= 1'b0;
        rd <= rd + 3'd1;
      end
      if (valid_s) begin
        slot_used[fill] <= slot_used[fill] | low_used_s;
        slot_used[fill_next] <= slot_used[fill_next] | high_used_s;
        beat_qam[fill] <= qam_s;
        if (|high_used_s) beat_qam[fill_next] <= qam_s;
        if (first_s && low_used_s[0]) beat_first[fill] <= 1'b1;
        if (last_low_s) beat_last[fill] <= 1'b1;
        if (last_high_s) beat_last[fill_next] <= 1'b1;
        fill <= fill + {1'b0, done_count};
      end
      complete <= complete + {2'b00, done_count} - {3'b000, read};
    end
  end

  // output register
  integer s;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axis_tvalid <= 1'b0;
      m_axis_tlast  <= 1'b0;
      m_axis_tuser  <= {`SBR_TUSER_W{1'b0}};
      m_axis_tdata  <= {P * SW{1'b0}};
    end else begin
      m_axis_tvalid <= read;
      m_axis_tlast  <= read && beat_last[rd];
      m_axis_tuser  <= {`SBR_TUSER_W{1'b0}};
      m_axis_tdata  <= {P * SW{1'b0}};
      if (read) begin
        m_axis_tuser[0]   <= beat_first[rd];
        m_axis_tuser[1]   <= beat_qam[rd];
        m_axis_tuser[9:2] <= beat_last[rd] ? LAST_COUNT : FULL_COUNT;
        for (s = 0; s < P; s = s + 1) begin
          if (slot_used[rd][s]) m_axis_tdata[SW*s+:SW] <= buffer[rd][SW*s+:SW];
        end
      end
    end
  end

endmodule
