`include "sbr_defs.vh"

module sbr_cdc_unload #(
    parameter P = 8,
    parameter PHASE0 = 0,
    parameter EMIT = 0
) (
    input clk,
    input rst_n,
    input [2*`SBR_SW*4*P-1:0] y,
    output [2*P*`SBR_SW-1:0] out_i,
    output [2*P*`SBR_SW-1:0] out_q
);

  localparam SW = `SBR_SW;
  localparam T = 64 / P;
  localparam L = 4 * P;
  localparam WORD = 2 * P;
  localparam PHW = (T > 1) ? $clog2(T) : 1;
  localparam KEEP_FIRST = 64;
  localparam PHASE_WRAP = 256 * T;

  // transform word that holds the first sample of output word u
  function integer source_word;
    input integer u;
    begin
      source_word = (KEEP_FIRST + WORD * u) / L;
    end
  endfunction

  function integer max_age;
    input integer words;
    integer u;
    integer age;
    begin
      max_age = 0;
      for (u = 0; u < words; u = u + 1) begin
        age = u + EMIT - source_word(u);
        if (age > max_age) begin
          max_age = age;
        end
      end
    end
  endfunction

  localparam DEPTH = max_age(T);
  localparam SELECT0 = (PHASE_WRAP + PHASE0 - EMIT) % T;

  // recent transform words, entry 0 is the current one
  wire [2*SW*L-1:0] recent[0:DEPTH];

  assign recent[0] = y;

  genvar d;
  generate
    for (d = 1; d <= DEPTH; d = d + 1) begin : g_age
      reg [2*SW*L-1:0] held;
      always @(posedge clk) begin
        held <= recent[d-1];
      end
      assign recent[d] = held;
    end
  endgenerate

  // candidates per output word
  wire [2*SW*WORD*T-1:0] cand;

  genvar u;
  genvar j;
  generate
    for (u = 0; u < T; u = u + 1) begin : g_word
      localparam integer AGE = u + EMIT - source_word(u);
      localparam integer FIRST = (KEEP_FIRST + WORD * u) % L;
      for (j = 0; j < WORD; j = j + 1) begin : g_sample
        assign cand[2*SW*(WORD*u+j)+:2*SW] = recent[AGE][2*SW*(FIRST+j)+:2*SW];
      end
    end
  endgenerate

  wire [2*SW*WORD-1:0] pick;

  generate
    if (T > 1) begin : g_select
      reg [PHW-1:0] select;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          select <= SELECT0[PHW-1:0];
        end else begin
          select <= select + 1'b1;
        end
      end

      assign pick = cand[2*SW*WORD*select+:2*SW*WORD];
    end else begin : g_fixed
      wire unused_reset = rst_n;
      assign pick = cand;
    end
  endgenerate

  reg [SW*WORD-1:0] word_i;
  reg [SW*WORD-1:0] word_q;

  integer n;

  always @(posedge clk) begin
    for (n = 0; n < WORD; n = n + 1) begin
      word_i[SW*n+:SW] <= pick[2*SW*n+:SW];
      word_q[SW*n+:SW] <= pick[2*SW*n+SW+:SW];
    end
  end

  assign out_i = word_i;
  assign out_q = word_q;

endmodule
