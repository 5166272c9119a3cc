module sbr_cdg_chk #(
    parameter P = 8
) (
    input clk,
    input rst_n,
    input cdg_wr_en,
    input [7:0] cdg_wr_addr,
    input cdg_swap_req,
    input cdc_swap_ack,
    input cdg_sts_busy,
    input cdg_sts_scan_busy,
    input window_count
);

  // earliest window cycle after an acknowledge, from the compensator's first new-bank output word
  // and the input reach and output latency of one tone sub-block of timing recovery
  localparam FIRST_WORD = (P == 8) ? 56 : (P == 16) ? 51 : (P == 32) ? 48 : 47;
  localparam TONE_REACH = 8 * ((P < 64) ? 64 / P : 1) + ((P > 32) ? 16 : 15) + 3;
  localparam SETTLE = FIRST_WORD + TONE_REACH;

  // swap outstanding from request to acknowledge
  reg outstanding;
  reg [255:0] written;
  reg [8:0] write_count;

  // cycles since the last acknowledge, saturated, and the window of the cycle before
  integer since_ack;
  reg window_count_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= 1'b0;
      written <= 256'd0;
      write_count <= 9'd0;
      since_ack <= SETTLE + 1;
      window_count_q <= 1'b0;
    end else begin
      window_count_q <= window_count;
      if (cdc_swap_ack) begin
        since_ack <= 1;
      end else if (since_ack <= SETTLE) begin
        since_ack <= since_ack + 1;
      end

      if (cdc_swap_ack) begin
        outstanding <= 1'b0;
        written <= 256'd0;
        write_count <= 9'd0;
      end else begin
        if (cdg_swap_req) begin
          outstanding <= 1'b1;
        end
        if (cdg_wr_en && !written[cdg_wr_addr]) begin
          written[cdg_wr_addr] <= 1'b1;
          write_count <= write_count + 9'd1;
        end
      end
    end
  end

  a_no_write_while_swap :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding |-> !cdg_wr_en);

  a_no_write_with_request :
  assert property (@(posedge clk) disable iff (!rst_n) cdg_swap_req |-> !cdg_wr_en);

  a_request_after_full_bank :
  assert property (@(posedge clk) disable iff (!rst_n) cdg_swap_req |-> write_count == 9'd256);

  a_one_request :
  assert property (@(posedge clk) disable iff (!rst_n) cdg_swap_req |-> !outstanding);

  a_request_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) cdg_swap_req |=> !cdg_swap_req);

  a_write_busy :
  assert property (@(posedge clk) disable iff (!rst_n) cdg_wr_en |-> cdg_sts_busy);

  a_scan_busy :
  assert property (@(posedge clk) disable iff (!rst_n) cdg_sts_scan_busy |-> cdg_sts_busy);

  a_window_settled :
  assert property (@(posedge clk) disable iff (!rst_n) window_count |-> !cdc_swap_ack && since_ack >= SETTLE)
  else $error("cdg: tone counted %0d cycles after the swap acknowledge, settle time %0d", since_ack, SETTLE);

  a_window_on_time :
  assert property (@(posedge clk) disable iff (!rst_n) window_count && !window_count_q |-> since_ack == SETTLE)
  else $error("cdg: window opened %0d cycles after the swap acknowledge, settle time %0d", since_ack, SETTLE);

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {cdg_wr_en, cdg_swap_req, cdg_sts_busy, cdg_sts_scan_busy}
  ));

endmodule

bind sbr_cdg sbr_cdg_chk #(
    .P(P)
) u_sbr_cdg_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cdg_wr_en(cdg_wr_en),
    .cdg_wr_addr(cdg_wr_addr),
    .cdg_swap_req(cdg_swap_req),
    .cdc_swap_ack(cdc_swap_ack),
    .cdg_sts_busy(cdg_sts_busy),
    .cdg_sts_scan_busy(cdg_sts_scan_busy),
    .window_count(window_count)
);
