module sbr_cdc_chk #(
    parameter P = 8,
    parameter READ_DELAY = 47,
    parameter ACK_DELAY = 48,
    parameter OUT_DELAY = 102
) (
    input clk,
    input rst_n,
    input [((64/P > 1) ? $clog2(64/P) : 1)-1:0] feed_phase,
    input block_last,
    input active_bank,
    input swap_now,
    input read_bank,
    input cdg_wr_en,
    input cdg_swap_req,
    input cdc_swap_ack,
    input cdc_valid,
    input cdc_bank
);

  localparam T = 64 / P;
  localparam EXIT_DELAY = T - 1 + READ_DELAY;

  wire block_first = (feed_phase == 0);

  // bank tag of each feed cycle, aligned to its coefficient read
  reg [READ_DELAY-1:0] tag_line;
  reg [READ_DELAY-1:0] live_line;

  // block entries, aligned to the last coefficient read of the block
  reg [EXIT_DELAY-1:0] entry_line;
  reg [EXIT_DELAY-1:0] entry_tag_line;
  integer in_flight[0:1];

  // outstanding swap
  reg outstanding;
  integer request_age;
  reg [ACK_DELAY-1:0] ack_line;

  // cycles since the first swap after reset, -1 before it
  integer loaded_age;

  wire exit_valid = entry_line[EXIT_DELAY-1];
  wire exit_tag = entry_tag_line[EXIT_DELAY-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_line <= '0;
      live_line <= '0;
      entry_line <= '0;
      entry_tag_line <= '0;
      in_flight[0] <= 0;
      in_flight[1] <= 0;
      outstanding <= 1'b0;
      request_age <= -1;
      ack_line <= '0;
      loaded_age <= -1;
    end else begin
      tag_line <= {tag_line[READ_DELAY-2:0], active_bank};
      live_line <= {live_line[READ_DELAY-2:0], 1'b1};
      entry_line <= {entry_line[EXIT_DELAY-2:0], block_first};
      entry_tag_line <= {entry_tag_line[EXIT_DELAY-2:0], active_bank};
      in_flight[0] <= in_flight[0] + ((block_first && !active_bank) ? 1 : 0) - ((exit_valid && !exit_tag) ? 1 : 0);
      in_flight[1] <= in_flight[1] + ((block_first && active_bank) ? 1 : 0) - ((exit_valid && exit_tag) ? 1 : 0);
      if (cdg_swap_req) begin
        outstanding <= 1'b1;
      end else if (cdc_swap_ack) begin
        outstanding <= 1'b0;
      end
      if (swap_now) begin
        request_age <= -1;
      end else if (cdg_swap_req && request_age < 0) begin
        request_age <= 0;
      end else if (request_age >= 0) begin
        request_age <= request_age + 1;
      end
      ack_line <= {ack_line[ACK_DELAY-2:0], swap_now};
      if (swap_now && loaded_age < 0) begin
        loaded_age <= 0;
      end else if (loaded_age >= 0 && loaded_age <= OUT_DELAY) begin
        loaded_age <= loaded_age + 1;
      end
    end
  end

  // one bank per block
  a_tag_steady :
  assert property (@(posedge clk) disable iff (!rst_n) !block_first |-> active_bank == $past(
      active_bank
  ))
  else $error("cdc: active bank changed inside a block");

  a_read_one_bank :
  assert property (@(posedge clk) disable iff (!rst_n) live_line[READ_DELAY-1] |-> read_bank == tag_line[READ_DELAY-1])
  else $error("cdc: coefficient read used a bank other than the block tag");

  // no write into a bank that a block in flight reads
  a_write_idle :
  assert property (@(posedge clk) disable iff (!rst_n) cdg_wr_en |-> in_flight[!active_bank] == 0)
  else
    $error(
        "cdc: write into bank %0d while %0d blocks in flight read it",
        !active_bank,
        in_flight[!active_bank]
    );

  a_in_flight_bound :
  assert property (@(posedge clk) disable iff (!rst_n) in_flight[0] >= 0 && in_flight[1] >= 0 && in_flight[0] + in_flight[1] <= EXIT_DELAY / T + 1)
  else $error("cdc: in-flight block count out of range");

  // swap requests are never lost and each swap is acknowledged once
  a_swap_taken :
  assert property (@(posedge clk) disable iff (!rst_n) request_age < T)
  else $error("cdc: swap request not taken within a block");

  a_swap_toggles :
  assert property (@(posedge clk) disable iff (!rst_n) swap_now |=> active_bank != $past(
      active_bank
  ))
  else $error("cdc: swap did not toggle the active bank");

  a_swap_at_boundary :
  assert property (@(posedge clk) disable iff (!rst_n) swap_now |-> block_last)
  else $error("cdc: swap away from a block boundary");

  a_ack_timing :
  assert property (@(posedge clk) disable iff (!rst_n) cdc_swap_ack == ack_line[ACK_DELAY-1])
  else $error("cdc: swap acknowledge not %0d cycles after the swap", ACK_DELAY);

  // no output from a bank that may hold power-up contents
  a_valid_after_swap :
  assert property (@(posedge clk) disable iff (!rst_n) cdc_valid |-> loaded_age >= 0)
  else $error("cdc: cdc_valid before the first swap since reset");

  a_valid_first_block :
  assert property (@(posedge clk) disable iff (!rst_n) cdc_valid |-> loaded_age > OUT_DELAY)
  else $error("cdc: cdc_valid from a block fed before the first swap since reset");

  // generator protocol
  a_no_write_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding && !cdc_swap_ack |-> !cdg_wr_en)
  else $error("cdc: bank write between swap request and acknowledge");

  a_no_request_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding && !cdc_swap_ack |-> !cdg_swap_req)
  else $error("cdc: swap request before the previous acknowledge");

  // each output word carries the tag its block was fed with, LAT - K cycles before
  localparam OUT_TAG_DELAY = OUT_DELAY + 1;
  reg [OUT_TAG_DELAY-1:0] out_tag_line;
  integer out_age;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_tag_line <= '0;
      out_age <= 0;
    end else begin
      out_tag_line <= {out_tag_line[OUT_TAG_DELAY-2:0], active_bank};
      if (out_age < OUT_TAG_DELAY) out_age <= out_age + 1;
    end
  end

  a_out_bank :
  assert property (@(posedge clk) disable iff (!rst_n) out_age == OUT_TAG_DELAY |-> cdc_bank == out_tag_line[OUT_TAG_DELAY-1])
  else $error("cdc: output word carries bank %0d, its block was fed with %0d", cdc_bank, out_tag_line[OUT_TAG_DELAY-1]);

  c_swap_same_cycle_boundary :
  cover property (@(posedge clk) disable iff (!rst_n) cdg_swap_req && block_last);

endmodule

bind sbr_cdc sbr_cdc_chk #(
    .P(P),
    .READ_DELAY(READ_DELAY),
    .ACK_DELAY(ACK_DELAY),
    .OUT_DELAY(OUT_DELAY)
) u_sbr_cdc_chk (
    .clk(clk),
    .rst_n(rst_n),
    .feed_phase(feed_phase),
    .block_last(block_last),
    .active_bank(active_bank),
    .swap_now(swap_now),
    .read_bank(read_bank),
    .cdg_wr_en(cdg_wr_en),
    .cdg_swap_req(cdg_swap_req),
    .cdc_swap_ack(cdc_swap_ack),
    .cdc_valid(cdc_valid),
    .cdc_bank(cdc_bank)
);
