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
    input block_rde,
    input block_qam,
    // slots 0 to P/8 - 1, each X error re, im, Y error re, im
    input [(P/8)*64-1:0] errors,
    // latest separation verdict of the outputs, and a new one that replaces it
    input separated,
    input deep,
    input verdict_new,
    input verdict_separated,

    output reg [15:0] err_power,
    output reg converged,

    // period verdict, valid in the cycle of period_end
    output period_end,
    output period_good,
    output period_bad,
    output period_dd,
    output period_kick
);

  localparam NS = P / 8;
  localparam NQ = 4 * NS;
  localparam CW = 16;
  localparam QW = 12;
  localparam SQW = 2 * QW;
  localparam GROUP = 8;
  localparam NG = (NQ + GROUP - 1) / GROUP;
  localparam GSW = SQW + $clog2((NQ < GROUP) ? NQ : GROUP);
  localparam PW = SQW + 2 + $clog2(NS);
  localparam SUMW = 29;
  localparam PERIOD_LOG2 = 10 - $clog2(NS);
  localparam POWER_SHIFT = 5;
  localparam [16:0] LIMIT_QPSK = 17'd20480;
  localparam [16:0] LIMIT_QAM = 17'd12288;
  localparam STABLE_NEEDED = 3;
  localparam [1:0] TYPE_NONE = 2'd0;
  localparam [1:0] TYPE_CMA = 2'd1;
  localparam [1:0] TYPE_RDE = 2'd2;
  localparam [1:0] TYPE_DD = 2'd3;
  localparam [1:0] PERIODS_FULL = 2'd3;

  // a block of another error type than the previous used one restarts the period
  wire [1:0] block_type = block_dd ? TYPE_DD : (block_rde ? TYPE_RDE : TYPE_CMA);
  reg [1:0] last_type;
  wire restart = (last_type != TYPE_NONE) && (block_type != last_type);

  // squares of the errors scaled by 1/16
  reg valid_q1;
  reg restart_q1;
  reg dd_q1;
  reg qam_q1;
  reg [SQW-1:0] sq_q1[0:NQ-1];

  integer i;
  always @(posedge clk) begin
    restart_q1 <= restart;
    dd_q1 <= block_dd;
    qam_q1 <= block_qam;
    for (i = 0; i < NQ; i = i + 1) begin
      sq_q1[i] <= $signed(errors[CW*i+4+:QW]) * $signed(errors[CW*i+4+:QW]);
    end
  end

  // groups of up to eight squares
  reg valid_q2;
  reg restart_q2;
  reg dd_q2;
  reg qam_q2;
  reg [GSW-1:0] group_q2[0:NG-1];
  reg [GSW-1:0] group_sum[0:NG-1];
  integer g;
  integer k;

  always @(*) begin
    for (g = 0; g < NG; g = g + 1) begin
      group_sum[g] = {GSW{1'b0}};
      for (k = GROUP * g; k < GROUP * (g + 1) && k < NQ; k = k + 1) begin
        group_sum[g] = group_sum[g] + {{(GSW - SQW) {1'b0}}, sq_q1[k]};
      end
    end
  end

  always @(posedge clk) begin
    restart_q2 <= restart_q1;
    dd_q2 <= dd_q1;
    qam_q2 <= qam_q1;
    for (g = 0; g < NG; g = g + 1) begin
      group_q2[g] <= group_sum[g];
    end
  end

  // block power, one stage later where the groups are added
  wire power_valid;
  wire power_restart;
  wire power_dd;
  wire power_qam;
  wire [PW-1:0] power;

  generate
    if (NG == 1) begin : g_one_group
      assign power_valid = valid_q2;
      assign power_restart = restart_q2;
      assign power_dd = dd_q2;
      assign power_qam = qam_q2;
      assign power = {{(PW - GSW) {1'b0}}, group_q2[0]};
    end else begin : g_groups
      reg valid_q3;
      reg restart_q3;
      reg dd_q3;
      reg qam_q3;
      reg [PW-1:0] power_q3;
      reg [PW-1:0] total;
      integer n;

      always @(*) begin
        total = {PW{1'b0}};
        for (n = 0; n < NG; n = n + 1) begin
          total = total + {{(PW - GSW) {1'b0}}, group_q2[n]};
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          valid_q3 <= 1'b0;
        end else begin
          valid_q3 <= valid_q2 & ~init;
        end
      end

      always @(posedge clk) begin
        restart_q3 <= restart_q2;
        dd_q3 <= dd_q2;
        qam_q3 <= qam_q2;
        power_q3 <= total;
      end

      assign power_valid = valid_q3;
      assign power_restart = restart_q3;
      assign power_dd = dd_q3;
      assign power_qam = qam_q3;
      assign power = power_q3;
    end
  endgenerate

  // period accumulation
  reg [SUMW-1:0] acc;
  reg [PERIOD_LOG2-1:0] count;
  reg done_a;
  reg [SUMW-1:0] total_a;
  reg all_dd_a;
  reg qam_a;
  wire period_restart = power_valid & power_restart;
  wire [SUMW-1:0] contribution = {{(SUMW - PW + 6) {1'b0}}, power[PW-1:6]};
  wire [SUMW-1:0] acc_next = acc + contribution;
  wire [5:0] unused_power = power[5:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q1 <= 1'b0;
      valid_q2 <= 1'b0;
      last_type <= TYPE_NONE;
      acc <= {SUMW{1'b0}};
      count <= {PERIOD_LOG2{1'b0}};
      done_a <= 1'b0;
      total_a <= {SUMW{1'b0}};
      all_dd_a <= 1'b0;
      qam_a <= 1'b0;
    end else if (init) begin
      valid_q1 <= 1'b0;
      valid_q2 <= 1'b0;
      last_type <= TYPE_NONE;
      acc <= {SUMW{1'b0}};
      count <= {PERIOD_LOG2{1'b0}};
      done_a <= 1'b0;
    end else begin
      valid_q1 <= block_valid;
      valid_q2 <= valid_q1;
      if (block_valid) begin
        last_type <= block_type;
      end
      done_a <= power_valid && ~power_restart && (count == {PERIOD_LOG2{1'b1}});

      // every period holds blocks of one error type, so the closing block gives its type
      if (period_restart) begin
        count <= {{(PERIOD_LOG2 - 1) {1'b0}}, 1'b1};
        acc   <= contribution;
      end else if (power_valid) begin
        count <= count + 1'b1;
        if (count == {PERIOD_LOG2{1'b1}}) begin
          total_a <= acc_next;
          acc <= {SUMW{1'b0}};
          all_dd_a <= power_dd;
          qam_a <= power_qam;
        end else begin
          acc <= acc_next;
        end
      end
    end
  end

  // period result
  wire [SUMW-1:0] mean = total_a >> POWER_SHIFT;
  wire mean_over = |mean[SUMW-1:16];
  reg done_b;
  reg [1:0] periods;
  reg have_prev_b;
  reg rise_test_b;
  reg all_dd_b;
  reg all_dd_c;
  reg qam_b;
  reg [16:0] now_b;
  reg [16:0] prev_b;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_power <= 16'd0;
      done_b <= 1'b0;
      periods <= 2'd0;
      have_prev_b <= 1'b0;
      rise_test_b <= 1'b0;
      now_b <= 17'd0;
      prev_b <= 17'd0;
    end else if (init) begin
      done_b  <= 1'b0;
      periods <= 2'd0;
    end else begin
      done_b <= done_a;
      if (done_a) begin
        err_power <= mean_over ? 16'hffff : mean[15:0];
        now_b <= {1'b0, mean_over ? 16'hffff : mean[15:0]};
        prev_b <= {1'b0, err_power};
        have_prev_b <= periods != 2'd0;
        rise_test_b <= periods == PERIODS_FULL;
      end

      // periods since the start of the sequence, the first without b and three without a rise
      if (period_restart) begin
        periods <= 2'd0;
      end else if (done_a && periods != PERIODS_FULL) begin
        periods <= periods + 1'b1;
      end
    end
  end

  // distance from the previous period
  reg done_c;
  reg have_prev_c;
  reg rise_test_c;
  reg [16:0] deviation_c;
  reg [16:0] tolerance_c;
  reg [17:0] rise_limit_c;
  reg [17:0] now_c;
  reg under_c;
  reg over_c;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_c <= 1'b0;
    end else if (init) begin
      done_c <= 1'b0;
    end else begin
      done_c <= done_b;
    end
  end

  always @(posedge clk) begin
    qam_b <= qam_a;
    all_dd_b <= all_dd_a;
    all_dd_c <= all_dd_b;
    have_prev_c <= have_prev_b;
    rise_test_c <= rise_test_b;
    now_c <= {1'b0, now_b};
    deviation_c <= (now_b > prev_b) ? now_b - prev_b : prev_b - now_b;
    tolerance_c <= {2'd0, prev_b[16:2]};
    rise_limit_c <= {1'b0, prev_b} + {2'd0, prev_b[16:1]};
    under_c <= now_b <= (qam_b ? LIMIT_QAM : LIMIT_QPSK);
    over_c <= now_b > {1'b0, div_thresh};
  end

  // convergence flag, raised only on outputs judged separated; a blind plateau on outputs
  // that stay close to an even mixture kicks the taps instead
  wire stable = have_prev_c && (deviation_c <= tolerance_c) && under_c;
  wire rise = rise_test_c && (now_c > rise_limit_c);
  reg [1:0] stable_count;
  wire plateau = stable && (stable_count >= STABLE_NEEDED - 1);
  wire set_flag = plateau && separated;

  // a new verdict that is not separated clears the flag, also over a set in the same cycle,
  // so a period judged then is not good
  wire unseparated = verdict_new & ~verdict_separated;
  wire converged_next = ~rise & ~unseparated & (set_flag | converged);

  assign period_end  = done_c;
  assign period_good = converged_next & ~over_c;
  assign period_bad  = over_c;
  assign period_dd   = all_dd_c;
  assign period_kick = plateau & deep & ~converged & ~all_dd_c;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stable_count <= 2'd0;
      converged <= 1'b0;
    end else if (init) begin
      stable_count <= 2'd0;
      converged <= 1'b0;
    end else begin
      if (done_c) begin
        if (stable) begin
          if (set_flag) begin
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
      if (unseparated) begin
        converged <= 1'b0;
      end
    end
  end

endmodule
