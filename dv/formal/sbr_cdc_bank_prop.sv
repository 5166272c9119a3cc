`include "sbr_defs.vh"

module sbr_cdc_bank_prop #(
    parameter P = 8
) (
    input clk,
    input rst_n,
    input fe_valid,
    input cdg_wr_en,
    input [7:0] cdg_wr_addr,
    input [`SBR_CW-1:0] cdg_wr_re,
    input [`SBR_CW-1:0] cdg_wr_im,
    input cdg_swap_req,
    input pick
);

  localparam SW = `SBR_SW;
  localparam T = 64 / P;
  localparam PHW = (T > 1) ? $clog2(T) : 1;
  localparam K = (P == 8) ? 5 : (P == 16) ? 3 : 2;
  localparam LAT = (P == 8) ? 108 : (P == 16) ? 97 : (P == 32) ? 91 : 89;
  localparam ACK_DELAY = T + 40;
  localparam READ_DELAY = ACK_DELAY - 1;
  localparam OUT_FIRST = LAT - K;
  localparam OUT_LAST = OUT_FIRST + T - 1;
  localparam [PHW-1:0] PHASE_AT_RESET = (T - K % T) % T;
  localparam [PHW-1:0] PHASE_LAST = T - 1;
  localparam [PHW-1:0] READ_SKEW = READ_DELAY % T;
  localparam TAG_DELAY = OUT_FIRST - 1;

  wire cdc_active_bank;
  wire cdc_swap_ack;
  wire cdc_valid;
  wire cdc_bank;
  wire [2*P*SW-1:0] cdc_xi;
  wire [2*P*SW-1:0] cdc_xq;
  wire [2*P*SW-1:0] cdc_yi;
  wire [2*P*SW-1:0] cdc_yq;

  sbr_cdc #(
      .P(P)
  ) u_cdc (
      .clk            (clk),
      .rst_n          (rst_n),
      .fe_valid       (fe_valid),
      .fe_xi          ({(2 * P * SW) {1'b0}}),
      .fe_xq          ({(2 * P * SW) {1'b0}}),
      .fe_yi          ({(2 * P * SW) {1'b0}}),
      .fe_yq          ({(2 * P * SW) {1'b0}}),
      .cdg_wr_en      (cdg_wr_en),
      .cdg_wr_addr    (cdg_wr_addr),
      .cdg_wr_re      (cdg_wr_re),
      .cdg_wr_im      (cdg_wr_im),
      .cdg_swap_req   (cdg_swap_req),
      .cdc_active_bank(cdc_active_bank),
      .cdc_swap_ack   (cdc_swap_ack),
      .cdc_valid      (cdc_valid),
      .cdc_xi         (cdc_xi),
      .cdc_xq         (cdc_xq),
      .cdc_yi         (cdc_yi),
      .cdc_yq         (cdc_yq),
      .cdc_bank       (cdc_bank)
  );

  // both polarizations take their coefficients from this one select
  wire read_bank = u_cdc.read_bank;
  wire [PHW-1:0] read_phase = u_cdc.read_phase;

  // internal state named in the inductive lemmas
  wire [PHW-1:0] cdc_feed_phase = u_cdc.feed_phase;
  wire cdc_pending = u_cdc.swap_pending;
  wire [ACK_DELAY-1:0] cdc_ack_line = u_cdc.ack_line;
  wire [TAG_DELAY-1:0] cdc_tag_line = u_cdc.tag_line;

  // one reset at the start
  reg first = 1'b1;

  always @(posedge clk) begin
    first <= 1'b0;
  end

  // generator protocol: no write and no new request from a request to its acknowledge
  reg outstanding;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) outstanding <= 1'b0;
    else if (cdg_swap_req) outstanding <= 1'b1;
    else if (cdc_swap_ack) outstanding <= 1'b0;
  end

  always @* begin
    assume (first ? !rst_n : rst_n);
    assume (!outstanding || cdc_swap_ack || !cdg_swap_req);
    assume (!outstanding || cdc_swap_ack || !cdg_wr_en);
  end

  // reference swap: pending until the boundary that closes feed phase T - 1
  reg [PHW-1:0] feed_phase;
  reg pending;
  reg active;
  reg [ACK_DELAY-1:0] ack_line;

  wire boundary = feed_phase == PHASE_LAST;
  wire toggle = boundary && (pending || cdg_swap_req);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      feed_phase <= PHASE_AT_RESET;
      pending <= 1'b0;
      active <= 1'b0;
      ack_line <= {ACK_DELAY{1'b0}};
    end else begin
      feed_phase <= boundary ? {PHW{1'b0}} : feed_phase + 1'b1;
      pending <= !boundary && (pending || cdg_swap_req);
      if (toggle) active <= !active;
      ack_line <= {ack_line[ACK_DELAY-2:0], toggle};
    end
  end

  // one block picked by the solver, followed from its first feed cycle to its last output word
  reg watching;
  reg tag;
  reg dirty;
  reg [7:0] age;

  wire start = !watching && pick && feed_phase == {PHW{1'b0}};
  wire feeding = watching && age < T;
  wire reading = watching && age >= READ_DELAY && age < READ_DELAY + T;
  wire leaving = watching && age >= OUT_FIRST && age <= OUT_LAST;
  wire [7:0] read_step = age - READ_DELAY;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watching <= 1'b0;
      tag <= 1'b0;
      dirty <= 1'b0;
      age <= 8'd0;
    end else if (start) begin
      watching <= 1'b1;
      tag <= cdc_active_bank;
      dirty <= 1'b0;
      age <= 8'd1;
    end else if (watching) begin
      watching <= age != OUT_LAST;
      age <= age + 8'd1;
      if (cdg_wr_en && !cdc_active_bank == tag) dirty <= 1'b1;
    end
  end

  // lemmas: the reference matches the unit's counters, the watched block's tag sits in the tag
  // line at its feed cycles, and a swap away from it is unacknowledged until its reads are done
  wire [7:0] away_window = age - T + 1;
  wire [ACK_DELAY-1:0] away_mask = ({{(ACK_DELAY - 1) {1'b0}}, 1'b1} << away_window) - 1'b1;
  wire [T-1:0] tag_held;

  genvar i;
  generate
    for (i = 0; i < T; i = i + 1) begin : g_tag_held
      wire [7:0] slot = age - 8'd1 - i;
      assign tag_held[i] = !(watching && age > i && slot < TAG_DELAY) || cdc_tag_line[slot] == tag;
    end
  endgenerate

  always @* begin
    if (rst_n && !first) begin
      assert (cdc_feed_phase == feed_phase);
      assert (cdc_pending == pending);
      assert (cdc_ack_line == ack_line);
      assert (read_phase == feed_phase - READ_SKEW);
      assert (!watching || (age != 8'd0 && age <= OUT_LAST));
      assert (!watching || feed_phase == age[PHW-1:0]);
      assert (&tag_held);
      assert ((ack_line & (ack_line - 1'b1)) == 0);
      assert (!pending || (outstanding && ack_line == 0));
      assert (!outstanding || pending || ack_line != 0);
      assert (ack_line[ACK_DELAY-2:0] == 0 || outstanding);
      assert (!(watching && cdc_active_bank != tag && age < READ_DELAY + T) || (ack_line & away_mask) != 0);
    end
  end

  always @* begin
    if (rst_n && !first) begin
      assert (cdc_active_bank == active);
      assert (cdc_swap_ack == ack_line[ACK_DELAY-1]);
      assert (!feeding || start || cdc_active_bank == tag);
      assert (!reading || (read_bank == tag && read_phase == read_step[PHW-1:0]));
      assert (!(watching && age < READ_DELAY + T && dirty));
      assert (!leaving || cdc_bank == tag);
    end
  end

  always @* begin
    if (rst_n && !first) begin
      cover (reading && tag && read_step == T - 1);
      cover (cdc_swap_ack);
    end
  end

endmodule

// transform datapath left out: only the bank select and the tag path are kept
module sbr_cdc_feed #(
    parameter P = 8,
    parameter DW = 18,
    parameter FRAC = 6
) (
    input clk,
    input [2*P*`SBR_SW-1:0] in_i,
    input [2*P*`SBR_SW-1:0] in_q,
    input [((64/P > 1) ? $clog2(64/P) : 1)-1:0] phase,
    output [2*DW*4*P-1:0] x
);
  assign x = {(2 * DW * 4 * P) {1'b0}};
endmodule

module sbr_cdc_xform #(
    parameter P = 8,
    parameter INVERSE = 0,
    parameter PHASE0 = 0,
    parameter DW = 18,
    parameter FRAC = 6,
    parameter OUTW = 18
) (
    input clk,
    input rst_n,
    input [2*DW*4*P-1:0] x,
    output [2*OUTW*4*P-1:0] y
);
  assign y = {(2 * OUTW * 4 * P) {1'b0}};
endmodule

module sbr_cdc_binmul #(
    parameter P  = 8,
    parameter DW = 18
) (
    input clk,
    input [2*DW*4*P-1:0] x,
    input [2*`SBR_CW*4*P-1:0] coef,
    output [2*DW*4*P-1:0] y
);
  assign y = {(2 * DW * 4 * P) {1'b0}};
endmodule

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
  assign out_i = {(2 * P * `SBR_SW) {1'b0}};
  assign out_q = {(2 * P * `SBR_SW) {1'b0}};
endmodule
