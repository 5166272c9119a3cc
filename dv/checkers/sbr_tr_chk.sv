`include "sbr_defs.vh"

module sbr_tr_chk #(
    parameter P = 8
) (
    input logic clk,
    input logic rst_n,
    input logic signed [15:0] freq,
    input logic nco_valid,
    input logic [1:0] nco_count,
    input logic [2*(2*P+2)-1:0] nco_offset,
    input logic [10*(2*P+2)-1:0] nco_mu,
    input logic [2*P+1:0] lane_on,
    input logic interp_valid,
    input logic [1:0] interp_count,
    input logic [`SBR_SW*(2*P+2)-1:0] interp_xi,
    input logic [`SBR_SW*(2*P+2)-1:0] tr_xi,
    input logic [7:0] eb_fill,
    input logic [7:0] eb_write_count,
    input logic eb_emit,
    input logic tr_valid,
    input logic [31:0] tr_index,
    input logic seq_tr_en,
    input logic tr_sts_lock,
    input logic [18:0] lock_sum,
    input logic [3:0] ctl_tr_kp,
    input logic [3:0] ctl_tr_ki,
    input logic [3:0] kp_used,
    input logic [3:0] ki_used
);

  localparam int W = P + 1;
  localparam int DEPTH = 2 * W - 1;
  localparam int NCO_TO_EB = 4;
  localparam int LOCK_ON = 98304;
  localparam int LOCK_OFF = (P <= 32) ? 196608 : 229376;
  localparam int SUM_START = 262144;

  // running symbol counts
  longint nco_symbols;
  longint interp_symbols;
  longint written;
  longint emitted;
  longint beats;
  longint nco_history[NCO_TO_EB];

  function automatic int symbols(input logic [1:0] code);
    return P - 1 + int'(code);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nco_symbols <= 0;
      interp_symbols <= 0;
      written <= 0;
      emitted <= 0;
      beats <= 0;
      for (int i = 0; i < NCO_TO_EB; i++) nco_history[i] <= 0;
    end else begin
      if (nco_valid) nco_symbols <= nco_symbols + symbols(nco_count);
      if (interp_valid) interp_symbols <= interp_symbols + symbols(interp_count);
      written <= written + eb_write_count;
      if (eb_emit) emitted <= emitted + W;
      if (tr_valid) beats <= beats + 1;
      nco_history[0] <= nco_symbols;
      for (int i = 1; i < NCO_TO_EB; i++) nco_history[i] <= nco_history[i-1];
    end
  end

  // every block holds P - 1 to P + 1 symbols
  a_nco_count :
  assert property (@(posedge clk) disable iff (!rst_n) nco_valid |-> nco_count <= 2'd2);

  // every nco symbol reaches the elastic buffer, none is added
  a_nco_to_eb :
  assert property (@(posedge clk) disable iff (!rst_n) interp_symbols == nco_history[NCO_TO_EB-1]);

  // the buffer holds exactly what was written and not emitted
  a_conserve :
  assert property (@(posedge clk) disable iff (!rst_n) longint'(eb_fill) == written - emitted);

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) eb_fill <= DEPTH);

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) eb_emit |-> eb_fill >= W);

  // symbols taken and not yet delivered, within the buffer and its two stages
  a_held_bound :
  assert property (@(posedge clk) disable iff (!rst_n) interp_symbols - beats * W <= DEPTH + 2 * W);

  // a symbol picked at random, about one block in 64, is followed to its beat
  localparam int SLOT = 2 * `SBR_SW;
  localparam int BLOCKS_MAX = (W + P - 2) / (P - 1) + 2;
  logic watching;
  logic [SLOT-1:0] watched;
  longint ahead;
  int blocks;
  wire arrive = watching && tr_valid && ahead < W;

  always_ff @(posedge clk or negedge rst_n) begin : watch
    int pick;
    if (!rst_n) begin
      watching <= 1'b0;
      watched <= '0;
      ahead <= 0;
      blocks <= 0;
    end else if (!watching && interp_valid && $urandom_range(63) == 0) begin
      pick = $urandom_range(symbols(interp_count) - 1);
      watching <= 1'b1;
      watched <= interp_xi[SLOT*pick+:SLOT];
      ahead <= interp_symbols - beats * W + pick - (tr_valid ? W : 0);
      blocks <= 0;
    end else if (arrive) begin
      watching <= 1'b0;
    end else if (watching) begin
      if (tr_valid) ahead <= ahead - W;
      if (interp_valid) blocks <= blocks + 1;
    end
  end

  a_symbol_order :
  assert property (@(posedge clk) disable iff (!rst_n) arrive |-> tr_xi[SLOT*ahead+:SLOT] == watched);

  a_symbol_progress :
  assert property (@(posedge clk) disable iff (!rst_n) watching |-> blocks <= BLOCKS_MAX);

  c_symbol_followed :
  cover property (@(posedge clk) disable iff (!rst_n) arrive);

  // reference symbol instants: the first instant of each block relative to its first sample, in
  // 2^-24 samples, stepped by 2 + 2f 2^-24 with the frequency word of the cycle before
  localparam int NI = 2 * P + 2;
  localparam longint BLOCK = longint'(2 * P) <<< 24;
  longint instant;
  longint spacing;
  int block_symbols;
  int expected_symbols;
  int run_age;
  logic signed [15:0] freq_s1;
  logic [12*NI-1:0] expected_position;

  always_comb begin
    spacing = (longint'(1) <<< 25) + 2 * longint'(freq_s1);
    block_symbols = 0;
    for (int m = 0; m <= P + 1; m++) if (instant + m * spacing < BLOCK) block_symbols++;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_age <= 0;
      freq_s1 <= '0;
      instant <= 0;
      expected_symbols <= 0;
      expected_position <= '0;
    end else begin
      if (run_age < 2) run_age <= run_age + 1;
      freq_s1 <= freq;
      if (run_age == 2) instant <= instant + block_symbols * spacing - BLOCK;
      expected_symbols <= block_symbols;
      for (int j = 0; j < NI; j++) expected_position[12*j+:12] <= 12'((instant + j * longint'(freq_s1)) >>> 14);
    end
  end

  // every symbol instant of a block is emitted in that block, at its own position
  a_symbol_interval :
  assert property (@(posedge clk) disable iff (!rst_n) nco_valid |-> symbols(nco_count) == expected_symbols)
  else $error("tr: block of %0d symbols where the instants give %0d", symbols(nco_count), expected_symbols);

  a_symbol_position :
  assert property (@(posedge clk) disable iff (!rst_n) nco_valid |-> position_match(nco_offset, nco_mu, expected_position));

  // interpolant lanes 0 .. 2n - 1 carry the block's symbols
  a_lane_mask :
  assert property (@(posedge clk) disable iff (!rst_n) interp_valid |-> $past(lane_on) == lane_mask(interp_count));

  function automatic bit position_match(input logic [2*NI-1:0] offset, input logic [10*NI-1:0] mu,
                                        input logic [12*NI-1:0] expected);
    for (int j = 0; j < NI; j++) if ({offset[2*j+:2], mu[10*j+:10]} != expected[12*j+:12]) return 0;
    return 1;
  endfunction

  function automatic logic [NI-1:0] lane_mask(input logic [1:0] code);
    logic [NI-1:0] mask = '0;
    for (int j = 0; j < 2 * symbols(code); j++) mask[j] = 1'b1;
    return mask;
  endfunction

  // blocks of each size into the buffer
  c_block_short :
  cover property (@(posedge clk) disable iff (!rst_n) interp_valid && interp_count == 2'd0);
  c_block_nominal :
  cover property (@(posedge clk) disable iff (!rst_n) interp_valid && interp_count == 2'd1);
  c_block_long :
  cover property (@(posedge clk) disable iff (!rst_n) interp_valid && interp_count == 2'd2);

  // one beat per emit, indices without gap or repeat
  a_beat_follows_emit :
  assert property (@(posedge clk) disable iff (!rst_n) tr_valid == $past(eb_emit));

  a_index :
  assert property (@(posedge clk) disable iff (!rst_n) tr_valid |-> tr_index == 32'(beats * W));

  // lock follows the error sum thresholds
  a_lock_rise :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(tr_sts_lock) |-> int'(lock_sum) < LOCK_ON);

  a_lock_fall :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(tr_sts_lock) |-> int'(lock_sum) >= LOCK_OFF);

  a_sum_held :
  assert property (@(posedge clk) disable iff (!rst_n) !seq_tr_en |=> int'(lock_sum) == SUM_START && !tr_sts_lock);

  // locked, the loop runs on the programmed gains
  a_tracking_gains :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(tr_sts_lock) |-> kp_used == $past(ctl_tr_kp) && ki_used == $past(ctl_tr_ki));

endmodule

bind sbr_tr sbr_tr_chk #(
    .P(P)
) u_sbr_tr_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .freq          (freq),
    .nco_valid     (nco_valid),
    .nco_count     (nco_count),
    .nco_offset    (nco_offset),
    .nco_mu        (nco_mu),
    .lane_on       (lane_on_s6),
    .interp_valid  (interp_valid),
    .interp_count  (interp_count),
    .interp_xi     (u_eb.in_xi),
    .tr_xi         (tr_xi),
    .eb_fill       (eb_fill),
    .eb_write_count(eb_write_count),
    .eb_emit       (eb_emit),
    .tr_valid      (tr_valid),
    .tr_index      (tr_index),
    .seq_tr_en     (seq_tr_en),
    .tr_sts_lock   (tr_sts_lock),
    .lock_sum      (u_lf.err_sum),
    .ctl_tr_kp     (ctl_tr_kp),
    .ctl_tr_ki     (ctl_tr_ki),
    .kp_used       (u_lf.kp_r),
    .ki_used       (u_lf.ki_r)
);
