module sbr_eqa_chk #(
    parameter P = 8,
    parameter NTAPS = 15,
    parameter VARIANT = 0
) (
    input clk,
    input rst_n,
    input init,
    input level_start,
    input rollback_q,
    input kick_q,
    input sing_q,
    input align_q,
    input block_valid,
    input [NTAPS-1:0] mask_active_q,
    input [4*NTAPS*2*10-1:0] eqa_taps,
    input eqa_taps_load,
    input eqa_cmt_ack,
    input eqa_evt_diverge,
    input eqa_evt_sing
);

  localparam NE = P / 8 + 1;
  localparam LV = $clog2(NE);
  localparam LOAD_LAT = 8 + LV;
  localparam CAMPUS = VARIANT == 1;
  localparam LR = 128;

  // a load follows a used block or an initialization
  logic [LOAD_LAT:0] block_hist;
  logic init_q;
  logic restore_q;

  // campus rebuild window, counted from the event: cycle e + n has age n
  logic [7:0] age;
  logic rebuild_due;
  logic level_started;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      block_hist <= '0;
      init_q <= 1'b0;
      restore_q <= 1'b0;
      age <= '0;
      rebuild_due <= 1'b0;
      level_started <= 1'b0;
    end else begin
      level_started <= level_started || level_start;
      block_hist <= (init || rollback_q || kick_q || sing_q || align_q) ? '0 :
          {block_hist[LOAD_LAT-1:0], block_valid};
      init_q <= init;
      restore_q <= rollback_q || kick_q || align_q && !(CAMPUS && sing_q) || !CAMPUS && sing_q;
      rebuild_due <= CAMPUS && age == LR && !init;
      if (CAMPUS && eqa_evt_sing && !init) begin
        age <= 8'd1;
      end else if (age != 0 && (init || age == LR)) begin
        age <= '0;
      end else if (age != 0) begin
        age <= age + 1'b1;
      end
    end
  end

  a_load_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
    eqa_taps_load |-> (init_q || restore_q || rebuild_due || block_hist[LOAD_LAT-1]));

  // the rebuilt set loads exactly LR + 1 cycles after its event, and nothing loads before it
  a_rebuild_load :
  assert property (@(posedge clk) disable iff (!rst_n) rebuild_due |-> eqa_taps_load);

  a_window_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) age != 0 |-> !eqa_taps_load);

  a_block_load :
  assert property (@(posedge clk) disable iff (!rst_n)
    block_hist[LOAD_LAT-1] |-> eqa_taps_load);

  // taps within range, inactive taps zero
  function automatic bit taps_ok(input logic [4*NTAPS*2*10-1:0] taps, input logic [NTAPS-1:0] mask);
    for (int k = 0; k < 8 * NTAPS; k++) begin
      if (taps[10*k+:10] == 10'h200) return 1'b0;
      if (!mask[(k/2)%NTAPS] && taps[10*k+:10] != 10'd0) return 1'b0;
    end
    return 1'b1;
  endfunction

  a_tap_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    eqa_taps_load |-> taps_ok(eqa_taps, $past(mask_active_q)));

  a_ack_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) eqa_cmt_ack |=> !eqa_cmt_ack);

  a_level_start_once :
  assert property (@(posedge clk) disable iff (!rst_n) level_start |-> !level_started);

  a_rollback_event :
  assert property (@(posedge clk) disable iff (!rst_n) eqa_evt_diverge == rollback_q);

  a_sing_event :
  assert property (@(posedge clk) disable iff (!rst_n) eqa_evt_sing == sing_q);

endmodule

bind sbr_eqa sbr_eqa_chk #(
    .P(P),
    .NTAPS(NTAPS),
    .VARIANT(VARIANT)
) u_sbr_eqa_chk (
    .clk(clk),
    .rst_n(rst_n),
    .init(init),
    .level_start(level_start),
    .rollback_q(rollback_q),
    .kick_q(kick_q),
    .sing_q(sing_q),
    .align_q(align_q),
    .block_valid(block_valid),
    .mask_active_q(mask_active_q),
    .eqa_taps(eqa_taps),
    .eqa_taps_load(eqa_taps_load),
    .eqa_cmt_ack(eqa_cmt_ack),
    .eqa_evt_diverge(eqa_evt_diverge),
    .eqa_evt_sing(eqa_evt_sing)
);
