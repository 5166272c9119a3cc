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
    input [P/32:0] est_valid_x,
    input [P/32:0] est_valid_y,
    input [(P/32+1)*6-1:0] est_n_x,
    input [(P/32+1)*6-1:0] est_n_y,

    // history, entry {valid, n, Qu} per slot
    output [8*9-1:0] hist_x_flat,
    output [8*9-1:0] hist_y_flat,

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

  function [PHW-1:0] theta;
    input [5:0] n;
    begin
      theta = {2'b00, n, 8'd0} - THETA_OFFSET;
    end
  endfunction

  integer i;
  integer k;


  reg [1:0] qu_x;
  reg [1:0] qu_y;
  reg [5:0] prev_n_x;
  reg [5:0] prev_n_y;
  reg have_x;
  reg have_y;
  reg [8:0] hist_x[0:7];
  reg [8:0] hist_y[0:7];
  reg [4:0] good_run;
  reg [3:0] bad_run;
  reg lock;

  reg [1:0] qu_x_c;
  reg [1:0] qu_y_c;
  reg [5:0] prev_n_x_c;
  reg [5:0] prev_n_y_c;
  reg have_x_c;
  reg have_y_c;
  reg [4:0] good_run_c;
  reg [3:0] bad_run_c;
  reg lock_c;
  reg [E*9-1:0] entry_x_c;
  reg [E*9-1:0] entry_y_c;
  reg report_c;
  reg [PHW-1:0] report_x_c;
  reg [PHW-1:0] report_y_c;
  reg [6:0] step_x;
  reg [6:0] step_y;
  reg [1:0] turn_x;
  reg [1:0] turn_y;
  reg judged;
  reg good;
  reg [2:0] slot_e;
  reg [5:0] n_x;
  reg [5:0] n_y;

  always @(*) begin
    qu_x_c = qu_x;
    qu_y_c = qu_y;
    prev_n_x_c = prev_n_x;
    prev_n_y_c = prev_n_y;
    have_x_c = have_x;
    have_y_c = have_y;
    good_run_c = good_run;
    bad_run_c = bad_run;
    lock_c = lock;
    entry_x_c = {E * 9{1'b0}};
    entry_y_c = {E * 9{1'b0}};
    report_c = 1'b0;
    report_x_c = {PHW{1'b0}};
    report_y_c = {PHW{1'b0}};
    judged = 1'b0;
    good = 1'b0;
    for (k = 0; k < E; k = k + 1) begin
      slot_e = slot[k*3+:3];
      n_x = est_n_x[k*6+:6];
      n_y = est_n_y[k*6+:6];
      step_x = {1'b0, n_x} - {1'b0, prev_n_x_c};
      step_y = {1'b0, n_y} - {1'b0, prev_n_y_c};
      turn_x = 2'd0;
      turn_y = 2'd0;
      if (done[k] && enable) begin
        judged = est_valid_x[k] && est_valid_y[k] && have_x_c && have_y_c;
        if (est_valid_x[k]) begin
          if (have_x_c && !step_x[6] && step_x > 7'd32) begin
            turn_x = 2'd3;
          end else if (have_x_c && step_x[6] && step_x < 7'd96) begin
            turn_x = 2'd1;
          end
          qu_x_c = qu_x_c + turn_x;
          prev_n_x_c = n_x;
          have_x_c = 1'b1;
          entry_x_c[k*9+:9] = {1'b1, n_x, qu_x_c};
        end
        if (est_valid_y[k]) begin
          if (have_y_c && !step_y[6] && step_y > 7'd32) begin
            turn_y = 2'd3;
          end else if (have_y_c && step_y[6] && step_y < 7'd96) begin
            turn_y = 2'd1;
          end
          qu_y_c = qu_y_c + turn_y;
          prev_n_y_c = n_y;
          have_y_c = 1'b1;
          entry_y_c[k*9+:9] = {1'b1, n_y, qu_y_c};
        end

        // lock on the step after unwrapping
        step_x = step_x + ((turn_x != 2'd0) ? 7'd64 : 7'd0);
        step_y = step_y + ((turn_y != 2'd0) ? 7'd64 : 7'd0);
        good = (step_x[6] ? (-step_x <= {1'b0, GOOD_STEP}) : (step_x <= {1'b0, GOOD_STEP})) &&
            (step_y[6] ? (-step_y <= {1'b0, GOOD_STEP}) : (step_y <= {1'b0, GOOD_STEP}));
        if (judged && good) begin
          bad_run_c = 4'd0;
          if (good_run_c != LOCK_GOOD) begin
            good_run_c = good_run_c + 5'd1;
          end
          if (good_run_c == LOCK_GOOD) begin
            lock_c = 1'b1;
          end
        end else if (judged) begin
          good_run_c = 5'd0;
          if (bad_run_c != LOCK_BAD) begin
            bad_run_c = bad_run_c + 4'd1;
          end
          if (bad_run_c == LOCK_BAD) begin
            lock_c = 1'b0;
          end
        end

        // one report per 32 * 2^REPORT_LOG2 symbols
        if (est_valid_x[k] && est_valid_y[k] &&
            (slot_e & ((3'd1 << REPORT_LOG2) - 3'd1)) == 3'd0) begin
          report_c = 1'b1;
          report_x_c = theta(n_x) + {qu_x_c, 14'd0};
          report_y_c = theta(n_y) + {qu_y_c, 14'd0};
        end
      end
    end
    if (!enable) begin
      qu_x_c = 2'd0;
      qu_y_c = 2'd0;
      have_x_c = 1'b0;
      have_y_c = 1'b0;
      good_run_c = 5'd0;
      bad_run_c = 4'd0;
      lock_c = 1'b0;
    end
  end

  reg report_q;
  reg [PHW-1:0] report_x_q;
  reg [PHW-1:0] report_y_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qu_x <= 2'd0;
      qu_y <= 2'd0;
      prev_n_x <= 6'd0;
      prev_n_y <= 6'd0;
      have_x <= 1'b0;
      have_y <= 1'b0;
      good_run <= 5'd0;
      bad_run <= 4'd0;
      lock <= 1'b0;
      report_q <= 1'b0;
      report_x_q <= {PHW{1'b0}};
      report_y_q <= {PHW{1'b0}};
      for (i = 0; i < 8; i = i + 1) begin
        hist_x[i] <= 9'd0;
        hist_y[i] <= 9'd0;
      end
    end else begin
      qu_x <= qu_x_c;
      qu_y <= qu_y_c;
      prev_n_x <= prev_n_x_c;
      prev_n_y <= prev_n_y_c;
      have_x <= have_x_c;
      have_y <= have_y_c;
      good_run <= good_run_c;
      bad_run <= bad_run_c;
      lock <= lock_c;
      report_q <= report_c;
      report_x_q <= report_x_c;
      report_y_q <= report_y_c;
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

  assign report_valid = report_q;
  assign report_x = report_x_q;
  assign report_y = report_y_q;
  assign lock_out = lock;

endmodule
