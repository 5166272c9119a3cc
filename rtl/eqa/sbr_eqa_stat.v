`include "sbr_defs.vh"

// error power over periods of used blocks and the convergence flag
module sbr_eqa_stat #(
    parameter P = 8
) (
    input clk,
    input rst_n,

    input init,
    input [15:0] div_thresh,
    input block_valid,
    input block_dd,
    // slots 0 to P/8 - 1, each X error re, im, Y error re, im
    input [(P/8)*64-1:0] errors,

    output reg [15:0] err_power,
    output reg converged,

    // period verdict, valid in the cycle of period_end
    output period_end,
    output period_good,
    output period_bad,
    output period_dd
);

  localparam NS = P / 8;
  localparam NQ = 4 * NS;
  localparam CW = 16;
  localparam QW = 12;
  localparam SQW = 2 * QW;
  localparam PW = SQW + 2 + $clog2(NS);
  localparam SUMW = 29;
  localparam PERIOD_LOG2 = 10 - $clog2(NS);
  localparam POWER_SHIFT = 5;
  localparam [16:0] CONV_LIMIT = 17'd16384;
  localparam STABLE_NEEDED = 3;

  // squares of the errors scaled by 1/16
  reg valid_q1;
  reg dd_q1;
  reg [SQW-1:0] sq_q1[0:NQ-1];

  integer i;
  always @(posedge clk) begin
    dd_q1 <= block_dd;
    for (i = 0; i < NQ; i = i + 1) begin
      sq_q1[i] <= $signed(errors[CW*i+4+:QW]) * $signed(errors[CW*i+4+:QW]);
    end
  end

  // sum over the slots
  reg valid_q2;
  reg dd_q2;
  reg [PW-1:0] power_q2;
  reg [PW-1:0] partial[0:NQ-1];
  integer k;
  integer stride;

  // balanced tree, partial[0] ends up with the sum
  always @(*) begin
    for (k = 0; k < NQ; k = k + 1) begin
      partial[k] = {{(PW - SQW) {1'b0}}, sq_q1[k]};
    end
    for (stride = 1; stride < NQ; stride = stride * 2) begin
      for (k = 0; k + stride < NQ; k = k + 2 * stride) begin
        partial[k] = partial[k] + partial[k+stride];
      end
    end
  end

  always @(posedge clk) begin
    dd_q2 <= dd_q1;
    power_q2 <= partial[0];
  end

  // period accumulation
  reg [SUMW-1:0] acc;
  reg [PERIOD_LOG2-1:0] count;
  reg done_q3;
  reg [SUMW-1:0] total_q3;
  reg all_dd;
  reg all_dd_q3;
  reg last_dd;
  wire dd_start = dd_q2 & ~last_dd;
  wire [SUMW-1:0] contribution = {{(SUMW - PW + 6) {1'b0}}, power_q2[PW-1:6]};
  wire [SUMW-1:0] acc_next = acc + contribution;
  wire [5:0] unused_power = power_q2[5:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q1 <= 1'b0;
      valid_q2 <= 1'b0;
      acc <= {SUMW{1'b0}};
      count <= {PERIOD_LOG2{1'b0}};
      done_q3 <= 1'b0;
      total_q3 <= {SUMW{1'b0}};
      all_dd <= 1'b1;
      all_dd_q3 <= 1'b0;
      last_dd <= 1'b1;
    end else if (init) begin
      valid_q1 <= 1'b0;
      valid_q2 <= 1'b0;
      acc <= {SUMW{1'b0}};
      count <= {PERIOD_LOG2{1'b0}};
      done_q3 <= 1'b0;
      all_dd <= 1'b1;
      last_dd <= 1'b1;
    end else begin
      valid_q1 <= block_valid;
      valid_q2 <= valid_q1;
      done_q3  <= valid_q2 && ~dd_start && (count == {PERIOD_LOG2{1'b1}});
      if (valid_q2) begin
        last_dd <= dd_q2;
      end

      // the first decision-directed block after blind ones opens a new period, so that the
      // gain comes from a full period of DD errors as early as possible
      if (valid_q2 && dd_start) begin
        count <= {{(PERIOD_LOG2 - 1) {1'b0}}, 1'b1};
        acc <= contribution;
        all_dd <= 1'b1;
      end else if (valid_q2) begin
        count <= count + 1'b1;
        if (count == {PERIOD_LOG2{1'b1}}) begin
          total_q3 <= acc_next;
          acc <= {SUMW{1'b0}};
          all_dd_q3 <= all_dd & dd_q2;
          all_dd <= 1'b1;
        end else begin
          acc <= acc_next;
          all_dd <= all_dd & dd_q2;
        end
      end
    end
  end

  // period result
  wire [SUMW-1:0] mean = total_q3 >> POWER_SHIFT;
  wire mean_over = |mean[SUMW-1:16];
  reg done_q4;
  reg have_prev;
  reg have_prev_q4;
  reg all_dd_q4;
  reg all_dd_q5;
  reg [16:0] now_q4;
  reg [16:0] prev_q4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_power <= 16'd0;
      done_q4 <= 1'b0;
      have_prev <= 1'b0;
      have_prev_q4 <= 1'b0;
      now_q4 <= 17'd0;
      prev_q4 <= 17'd0;
    end else if (init) begin
      done_q4   <= 1'b0;
      have_prev <= 1'b0;
    end else begin
      done_q4 <= done_q3;
      if (done_q3) begin
        err_power <= mean_over ? 16'hffff : mean[15:0];
        now_q4 <= {1'b0, mean_over ? 16'hffff : mean[15:0]};
        prev_q4 <= {1'b0, err_power};
        have_prev_q4 <= have_prev;
        have_prev <= 1'b1;
      end
    end
  end

  // distance from the previous period
  reg done_q5;
  reg have_prev_q5;
  reg [16:0] now_q5;
  reg [16:0] deviation_q5;
  reg [16:0] tolerance_q5;
  reg [17:0] rise_limit_q5;
  reg over_q5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q5 <= 1'b0;
    end else if (init) begin
      done_q5 <= 1'b0;
    end else begin
      done_q5 <= done_q4;
    end
  end

  always @(posedge clk) begin
    all_dd_q4 <= all_dd_q3;
    all_dd_q5 <= all_dd_q4;
    have_prev_q5 <= have_prev_q4;
    now_q5 <= now_q4;
    deviation_q5 <= (now_q4 > prev_q4) ? now_q4 - prev_q4 : prev_q4 - now_q4;
    tolerance_q5 <= {3'd0, prev_q4[16:3]};
    rise_limit_q5 <= {1'b0, prev_q4} + {2'd0, prev_q4[16:1]};
    over_q5 <= now_q4 > {1'b0, div_thresh};
  end

  // convergence flag
  wire stable = have_prev_q5 && (deviation_q5 <= tolerance_q5) && (now_q5 <= CONV_LIMIT);
  wire rise = have_prev_q5 && ({1'b0, now_q5} > rise_limit_q5);
  reg [1:0] stable_count;
  wire set_flag = stable && (stable_count == STABLE_NEEDED - 1);
  wire converged_next = ~rise & (set_flag | converged);

  assign period_end  = done_q5;
  assign period_good = converged_next & ~over_q5;
  assign period_bad  = over_q5;
  assign period_dd   = all_dd_q5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stable_count <= 2'd0;
      converged <= 1'b0;
    end else if (init) begin
      stable_count <= 2'd0;
      converged <= 1'b0;
    end else if (done_q5) begin
      if (stable) begin
        if (stable_count == STABLE_NEEDED - 1) begin
          converged <= 1'b1;
        end
        if (stable_count != STABLE_NEEDED) begin
          stable_count <= stable_count + 1'b1;
        end
      end else begin
        stable_count <= 2'd0;
      end
      if (rise) begin
        converged <= 1'b0;
      end
    end
  end

endmodule
