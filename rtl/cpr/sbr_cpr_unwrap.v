`include "sbr_defs.vh"

module sbr_cpr_unwrap #(
    parameter P = 8
) (
    input clk,
    input rst_n,

    input enable,

    // windows finished by one beat, in index order, with their estimates
    input [P/32:0] done,
    input [(P/32+1)*3-1:0] slot,
    input [P/32:0] est_valid,
    input [(P/32+1)*6-1:0] est_n,
    input [(P/32+1)*6-1:0] est_n_y,
    input [(P/32+1)*2-1:0] est_quad_y,
    input [(P/32+1)*3-1:0] est_coarse_x,
    input [(P/32+1)*3-1:0] est_coarse_y,

    // history, entry {valid, n, Qu} per slot
    output [8*9-1:0] hist_x_flat,
    output [8*9-1:0] hist_y_flat,

    // offset of Y for the next windows, in coarse steps, 32 per turn
    output [4:0] offset,

    output report_valid,
    output [`SBR_PHW-1:0] report_x,
    output [`SBR_PHW-1:0] report_y,
    output lock_out
);

  localparam E = P / 32 + 1;
  localparam PHW = `SBR_PHW;
  localparam REPORT_LOG2 = (P >= 64) ? 2 : ((P >= 32) ? 1 : 0);
  localparam [5:0] GOOD_STEP = 6'd8;
  localparam [4:0] LOCK_GOOD = 5'd16;
  localparam [3:0] LOCK_BAD = 4'd8;
  localparam [15:0] THETA_OFFSET = 16'd8064;
  localparam AW = 10;
  localparam [AW-1:0] ROUND_HALF = 10'd32;

  function [PHW-1:0] theta;
    input [5:0] n;
    begin
      theta = {2'b00, n, 8'd0} - THETA_OFFSET;
    end
  endfunction

  integer i;
  integer k;

  reg [1:0] qu;
  reg [5:0] prev_n;
  reg have;
  reg [8:0] hist_x[0:7];
  reg [8:0] hist_y[0:7];
  reg [4:0] good_run;
  reg [3:0] bad_run;
  reg lock;
  reg [4:0] offset_q;
  reg [AW-1:0] offset_acc;
  reg [5:0] offset_count;

  reg [1:0] qu_c;
  reg [5:0] prev_n_c;
  reg have_c;
  reg [4:0] good_run_c;
  reg [3:0] bad_run_c;
  reg lock_c;
  reg [4:0] offset_c;
  reg [AW-1:0] offset_acc_c;
  reg [5:0] offset_count_c;
  reg [AW-1:0] offset_mean;
  reg [2:0] residual;
  reg [E*9-1:0] entry_x_c;
  reg [E*9-1:0] entry_y_c;
  reg report_c;
  reg [PHW-1:0] report_c_phase;
  reg [6:0] step;
  reg [1:0] turn;
  reg active;
  reg judged;
  reg good;
  reg [2:0] slot_e;
  reg [5:0] n_e;
  reg [1:0] good_new;
  reg [1:0] bad_new;
  reg good_cleared;
  reg bad_cleared;
  reg [1:0] ordinal;
  reg [4:0] head_sum;
  reg [4:0] tail_sum;
  reg close;

  always @(*) begin
    qu_c = qu;
    prev_n_c = prev_n;
    have_c = have;
    lock_c = lock;
    entry_x_c = {E * 9{1'b0}};
    entry_y_c = {E * 9{1'b0}};
    report_c = 1'b0;
    report_c_phase = {PHW{1'b0}};
    judged = 1'b0;
    good = 1'b0;
    step = 7'd0;
    turn = 2'd0;
    good_new = 2'd0;
    bad_new = 2'd0;
    good_cleared = 1'b0;
    bad_cleared = 1'b0;
    ordinal = 2'd0;
    head_sum = 5'd0;
    tail_sum = 5'd0;
    close = 1'b0;
    for (k = 0; k < E; k = k + 1) begin
      slot_e = slot[k*3+:3];
      n_e = est_n[k*6+:6];
      active = done[k] && est_valid[k];
      step = {1'b0, n_e} - {1'b0, prev_n_c};
      turn = 2'd0;
      residual = est_coarse_y[k*3+:3] - est_coarse_x[k*3+:3] - offset_q[2:0];
      if (active) begin
        judged = have_c;
        if (have_c && !step[6] && step > 7'd32) begin
          turn = 2'd3;
        end else if (have_c && step[6] && step < 7'd96) begin
          turn = 2'd1;
        end
        qu_c = qu_c + turn;
        prev_n_c = n_e;
        have_c = 1'b1;
        entry_x_c[k*9+:9] = {1'b1, n_e, qu_c};
        entry_y_c[k*9+:9] = {1'b1, est_n_y[k*6+:6], qu_c + est_quad_y[k*2+:2]};

        // lock on the step after unwrapping
        step = step + ((turn != 2'd0) ? 7'd64 : 7'd0);
        good = step[6] ? (-step <= {1'b0, GOOD_STEP}) : (step <= {1'b0, GOOD_STEP});
        if (judged && good) begin
          good_new = good_new + 2'd1;
          bad_new = 2'd0;
          bad_cleared = 1'b1;
          if (!good_cleared && good_run >= LOCK_GOOD - {3'd0, good_new}) begin
            lock_c = 1'b1;
          end
        end else if (judged) begin
          bad_new = bad_new + 2'd1;
          good_new = 2'd0;
          good_cleared = 1'b1;
          if (!bad_cleared && bad_run >= LOCK_BAD - {2'd0, bad_new}) begin
            lock_c = 1'b0;
          end
        end

        // residuals up to the 64th window and after it
        if (close) begin
          tail_sum = tail_sum + {{2{residual[2]}}, residual};
        end else begin
          head_sum = head_sum + {{2{residual[2]}}, residual};
        end
        if (offset_count == 6'd63 - {4'd0, ordinal}) begin
          close = 1'b1;
        end
        ordinal = ordinal + 2'd1;

        // one report per 32 * 2^REPORT_LOG2 symbols
        if ((slot_e & ((3'd1 << REPORT_LOG2) - 3'd1)) == 3'd0) begin
          report_c = 1'b1;
          report_c_phase = theta(n_e) + {qu_c, 14'd0};
        end
      end
    end

    // run lengths after the last window
    if (good_cleared) begin
      good_run_c = {3'd0, good_new};
    end else if (good_run >= LOCK_GOOD - {3'd0, good_new}) begin
      good_run_c = LOCK_GOOD;
    end else begin
      good_run_c = good_run + {3'd0, good_new};
    end
    if (bad_cleared) begin
      bad_run_c = {2'd0, bad_new};
    end else if (bad_run >= LOCK_BAD - {2'd0, bad_new}) begin
      bad_run_c = LOCK_BAD;
    end else begin
      bad_run_c = bad_run + {2'd0, bad_new};
    end

    // Y offset moves by the rounded mean residual of every 64 windows
    offset_mean = offset_acc + ROUND_HALF + {{(AW - 5) {head_sum[4]}}, head_sum};
    offset_count_c = offset_count + {4'd0, ordinal};
    if (close) begin
      offset_c = offset_q + {{2{offset_mean[8]}}, offset_mean[8:6]};
      offset_acc_c = {{(AW - 5) {tail_sum[4]}}, tail_sum};
    end else begin
      offset_c = offset_q;
      offset_acc_c = offset_acc + {{(AW - 5) {head_sum[4]}}, head_sum};
    end

    // the enable gates the results only, so that it arrives late
    entry_x_c = entry_x_c & {E * 9{enable}};
    entry_y_c = entry_y_c & {E * 9{enable}};
    report_c = report_c && enable;
    report_c_phase = report_c_phase & {PHW{enable}};
    if (!enable) begin
      qu_c = 2'd0;
      prev_n_c = prev_n;
      have_c = 1'b0;
      good_run_c = 5'd0;
      bad_run_c = 4'd0;
      lock_c = 1'b0;
      offset_c = 5'd0;
      offset_acc_c = {AW{1'b0}};
      offset_count_c = 6'd0;
    end
  end

  wire unused_mean = &{1'b0, offset_mean[AW-1], offset_mean[5:0]};

  reg report_q;
  reg [PHW-1:0] report_phase_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qu <= 2'd0;
      prev_n <= 6'd0;
      have <= 1'b0;
      good_run <= 5'd0;
      bad_run <= 4'd0;
      lock <= 1'b0;
      offset_q <= 5'd0;
      offset_acc <= {AW{1'b0}};
      offset_count <= 6'd0;
      report_q <= 1'b0;
      report_phase_q <= {PHW{1'b0}};
      for (i = 0; i < 8; i = i + 1) begin
        hist_x[i] <= 9'd0;
        hist_y[i] <= 9'd0;
      end
    end else begin
      qu <= qu_c;
      prev_n <= prev_n_c;
      have <= have_c;
      good_run <= good_run_c;
      bad_run <= bad_run_c;
      lock <= lock_c;
      offset_q <= offset_c;
      offset_acc <= offset_acc_c;
      offset_count <= offset_count_c;
      report_q <= report_c;
      report_phase_q <= report_c_phase;
      for (k = 0; k < E; k = k + 1) begin
        if (done[k]) begin
          hist_x[slot[k*3+:3]] <= entry_x_c[k*9+:9];
          hist_y[slot[k*3+:3]] <= entry_y_c[k*9+:9];
        end
      end
    end
  end

  genvar g;
  generate
    for (g = 0; g < 8; g = g + 1) begin : g_hist
      assign hist_x_flat[g*9+:9] = hist_x[g];
      assign hist_y_flat[g*9+:9] = hist_y[g];
    end
  endgenerate

  assign offset = offset_q;
  assign report_valid = report_q;
  assign report_x = report_phase_q;
  assign report_y = report_phase_q;
  assign lock_out = lock;

endmodule
