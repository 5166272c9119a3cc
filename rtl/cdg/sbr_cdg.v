`include "sbr_defs.vh"

module sbr_cdg #(
    parameter P = 8
) (
    input clk,
    input rst_n,

    // configuration
    input [`SBR_CD_W-1:0] ctl_cd_target,
    input [`SBR_CD_W-1:0] ctl_cd_step_max,
    input [15:0] ctl_cd_step_gap,
    input [`SBR_CD_W-1:0] ctl_scan_start,
    input [`SBR_CD_W-1:0] ctl_scan_stop,
    input [`SBR_CD_W-1:0] ctl_scan_step,
    input [15:0] ctl_scan_dwell,
    input seq_cd_load,
    input seq_scan_go,

    // scan metric
    input tr_tone_valid,
    input [`SBR_TONE_W-1:0] tr_tone_mag,

    // bank handshake
    input cdc_active_bank,
    input cdc_swap_ack,
    output cdg_wr_en,
    output [7:0] cdg_wr_addr,
    output [`SBR_CW-1:0] cdg_wr_re,
    output [`SBR_CW-1:0] cdg_wr_im,
    output cdg_swap_req,

    // status
    output [`SBR_CD_W-1:0] cdg_sts_cd_current,
    output cdg_sts_busy,
    output cdg_sts_scan_busy,
    output cdg_sts_scan_done,
    output [`SBR_CD_W-1:0] cdg_sts_scan_best
);

  localparam DW = `SBR_CD_W;
  localparam PHW = 32;
  localparam CQW = 27;
  localparam PRODW = DW + CQW;
  localparam GW = PRODW - 16;
  localparam [8:0] LAST_BIN = 9'd255;
  localparam MW = 32;
  localparam GAPW = 16;
  localparam [CQW-1:0] CQ = 27'd64964331;
  localparam HALFW = 13;
  localparam PARTW = DW + HALFW + 1;
  localparam signed [HALFW:0] CQ_HI = {1'b0, CQ[2*HALFW-1:HALFW]};
  localparam signed [HALFW:0] CQ_LO = {1'b0, CQ[HALFW-1:0]};
  localparam signed [PRODW-1:0] ROUND_G = 2 ** 15;
  localparam signed [DW:0] WIDE_ZERO = 0;

  // band edge in bins, and the fill counts where the slope stops following k'
  localparam EDGE = 88;
  localparam [8:0] RAMP_FIRST = 9'd127 - EDGE;
  localparam [8:0] RAMP_LAST = 9'd127 + EDGE;

  // the window waits until a whole tone sub-block is made from compensator blocks of the new
  // bank, so the settle time is the first new-bank output word plus the reach of one sub-block
  localparam CDC_BLOCK = 64 / P;
  localparam CDC_LATENCY = (P == 8) ? 108 : (P == 16) ? 97 : (P == 32) ? 91 : 89;
  localparam CDC_FEED_PHASE = (P == 8) ? 5 : (P == 16) ? 3 : 2;
  localparam CDC_ACK_DELAY = CDC_BLOCK + 40;
  localparam CDC_FIRST_WORD = CDC_LATENCY - CDC_FEED_PHASE + 1 - CDC_ACK_DELAY;
  localparam TR_STEP_OFFSET = (P > 32) ? 16 : 15;
  localparam TR_SUBBLOCK = 8 * ((P < 64) ? 64 / P : 1);
  localparam SETTLE = CDC_FIRST_WORD + TR_STEP_OFFSET + 3 + TR_SUBBLOCK;
  localparam SETTLEW = $clog2(SETTLE);
  localparam SETTLE_LOAD = SETTLE - 1;

  // states
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_PLAN = 3'd1;
  localparam [2:0] ST_PREP = 3'd2;
  localparam [2:0] ST_FILL = 3'd3;
  localparam [2:0] ST_WAIT = 3'd4;
  localparam [2:0] ST_ACK = 3'd5;
  localparam [2:0] ST_DWELL = 3'd6;

  reg [2:0] state;
  reg [8:0] count;
  reg signed [DW-1:0] current;
  reg signed [DW-1:0] target;
  reg signed [DW-1:0] next;
  reg [GAPW-1:0] since_ack;

  // scan registers
  reg scanning;
  reg scan_final;
  reg scan_first;
  reg scan_done;
  reg window_open;
  reg [SETTLEW-1:0] settle_left;
  reg signed [DW-1:0] scan_cand;
  reg signed [DW-1:0] scan_stop;
  reg signed [DW-1:0] scan_step;
  reg [15:0] scan_dwell;
  reg [15:0] dwell_left;
  reg [MW-1:0] metric;
  reg [MW-1:0] best_metric;
  reg signed [DW-1:0] best;

  // step toward the target
  wire signed [DW:0] diff = $signed({target[DW-1], target}) - $signed({current[DW-1], current});
  wire signed [DW:0] step_max = $signed({ctl_cd_step_max[DW-1], ctl_cd_step_max});
  wire step_limited = step_max > WIDE_ZERO;
  wire signed [DW-1:0] step_up = current + $signed(ctl_cd_step_max);
  wire signed [DW-1:0] step_down = current - $signed(ctl_cd_step_max);
  wire signed [DW-1:0] step_next = (step_limited && diff > step_max) ? step_up :
      (step_limited && diff < -step_max) ? step_down : target;
  wire signed [DW-1:0] plan_value = !scanning ? step_next : scan_final ? best : scan_cand;

  // next scan candidate
  wire signed [DW:0] cand_wide = $signed({scan_cand[DW-1], scan_cand});
  wire signed [DW:0] scan_step_wide = $signed({scan_step[DW-1], scan_step});
  wire signed [DW:0] cand_next = cand_wide + scan_step_wide;
  wire signed [DW:0] stop_wide = $signed({scan_stop[DW-1], scan_stop});
  wire past_stop = scan_step[DW-1] ? cand_next < stop_wide : cand_next > stop_wide;
  wire scan_last = scan_step_wide == WIDE_ZERO || past_stop;
  wire better = scan_first || metric > best_metric;
  wire window_settled = window_open && settle_left == {SETTLEW{1'b0}};
  wire window_count = window_settled && dwell_left != 16'd0;
  wire window_judge = window_settled && dwell_left == 16'd0;

  // target in effect when a load arrives with the final acknowledge
  wire signed [DW-1:0] target_now = (seq_cd_load && !scanning) ? $signed(ctl_cd_target) : target;

  wire [MW:0] metric_sum = {1'b0, metric} + {{(MW + 1 - `SBR_TONE_W) {1'b0}}, tr_tone_mag};

  // phase generator registers
  reg signed [PARTW-1:0] part_hi;
  reg signed [PARTW-1:0] part_lo;
  reg signed [GW-1:0] g;
  reg [PHW-1:0] phase;
  reg [PHW-1:0] delta;
  reg [PHW-1:0] g2;
  wire signed [PRODW-1:0] part_hi_wide = $signed({part_hi, {HALFW{1'b0}}});
  wire signed [PRODW-1:0] part_lo_wide = $signed({{(PRODW - PARTW) {part_lo[PARTW-1]}}, part_lo});
  wire signed [PRODW-1:0] g_round = part_hi_wide + part_lo_wide + ROUND_G;
  wire [PHW-1:0] g_wide = {{(PHW - GW) {g[GW-1]}}, g};

  // the phase turns linear outside the band edge, so the slope step drops to g and then to zero
  wire ramp_inside = count > RAMP_FIRST && count < RAMP_LAST;
  wire ramp_edge = count == RAMP_FIRST || count == RAMP_LAST;
  wire [PHW-1:0] slope_step = ramp_inside ? g2 : ramp_edge ? g_wide : {PHW{1'b0}};

  wire unused_g_round = &{1'b0, g_round[15:0]};
  wire unused_active_bank = cdc_active_bank;

  reg swap_req_q;
  reg fill_active;
  reg [7:0] fill_addr;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      count <= 9'd0;
      current <= {DW{1'b0}};
      target <= {DW{1'b0}};
      next <= {DW{1'b0}};
      since_ack <= {GAPW{1'b1}};
      swap_req_q <= 1'b0;
      fill_active <= 1'b0;
      fill_addr <= 8'd0;
      part_hi <= {PARTW{1'b0}};
      part_lo <= {PARTW{1'b0}};
      g <= {GW{1'b0}};
      phase <= {PHW{1'b0}};
      delta <= {PHW{1'b0}};
      g2 <= {PHW{1'b0}};
      scanning <= 1'b0;
      scan_final <= 1'b0;
      scan_first <= 1'b0;
      scan_done <= 1'b0;
      window_open <= 1'b0;
      settle_left <= {SETTLEW{1'b0}};
      scan_cand <= {DW{1'b0}};
      scan_stop <= {DW{1'b0}};
      scan_step <= {DW{1'b0}};
      scan_dwell <= 16'd0;
      dwell_left <= 16'd0;
      metric <= {MW{1'b0}};
      best_metric <= {MW{1'b0}};
      best <= {DW{1'b0}};
    end else begin
      swap_req_q  <= 1'b0;
      fill_active <= 1'b0;

      // cycles since the last acknowledge
      if (cdc_swap_ack) begin
        since_ack <= {{(GAPW - 1) {1'b0}}, 1'b1};
      end else if (since_ack != {GAPW{1'b1}}) begin
        since_ack <= since_ack + 1'b1;
      end

      if (seq_cd_load && !scanning) begin
        target <= $signed(ctl_cd_target);
      end

      // settle, then the metric window, while the next candidate is filled
      if (window_open && !window_settled) begin
        settle_left <= settle_left - 1'b1;
      end

      if (window_count) begin
        dwell_left <= dwell_left - 1'b1;
        if (tr_tone_valid) begin
          metric <= metric_sum[MW] ? {MW{1'b1}} : metric_sum[MW-1:0];
        end
      end

      if (window_judge) begin
        window_open <= 1'b0;
        scan_first  <= 1'b0;
        if (better) begin
          best <= current;
          best_metric <= metric;
        end
      end

      case (state)
        ST_IDLE: begin
          if (seq_cd_load) begin
            state <= ST_PLAN;
          end else if (seq_scan_go) begin
            state <= ST_PLAN;
            scanning <= 1'b1;
            scan_final <= 1'b0;
            scan_first <= 1'b1;
            scan_done <= 1'b0;
            scan_cand <= $signed(ctl_scan_start);
            scan_stop <= $signed(ctl_scan_stop);
            scan_step <= $signed(ctl_scan_step);
            scan_dwell <= ctl_scan_dwell;
          end
        end

        ST_PLAN: begin
          next  <= plan_value;
          state <= ST_PREP;
          count <= 9'd0;
        end

        // product, rounding, recurrence start
        ST_PREP: begin
          part_hi <= next * CQ_HI;
          part_lo <= next * CQ_LO;
          g <= $signed(g_round[PRODW-1:16]);
          // k' = -128 lies on the line, at 14784*g with a slope of -176*g
          phase <= (g_wide << 14) - (g_wide << 10) - (g_wide << 9) - (g_wide << 6);
          delta <= {PHW{1'b0}} - (g_wide << 7) - (g_wide << 5) - (g_wide << 4);
          g2 <= g_wide << 1;
          count <= count + 1'b1;
          if (count == 9'd2) begin
            state <= ST_FILL;
            count <= 9'd0;
          end
        end

        ST_FILL: begin
          fill_active <= 1'b1;
          fill_addr <= count[7:0] + 8'd128;
          phase <= phase + delta;
          delta <= delta + slope_step;
          count <= count + 1'b1;
          if (count == LAST_BIN) begin
            state <= ST_WAIT;
            count <= 9'd0;
          end
        end

        // table latency, then the gap
        ST_WAIT: begin
          count <= 9'd1;
          if (count != 9'd0 && !window_open && since_ack >= ctl_cd_step_gap) begin
            swap_req_q <= 1'b1;
            state <= ST_ACK;
          end
        end

        ST_ACK: begin
          if (cdc_swap_ack) begin
            current <= next;
            if (scanning && scan_final) begin
              scanning <= 1'b0;
              scan_done <= 1'b1;
              state <= ST_IDLE;
            end else if (scanning) begin
              window_open <= 1'b1;
              settle_left <= SETTLE_LOAD[SETTLEW-1:0];
              dwell_left <= scan_dwell;
              metric <= {MW{1'b0}};
              if (scan_last) begin
                scan_final <= 1'b1;
                state <= ST_DWELL;
              end else begin
                scan_cand <= $signed(cand_next[DW-1:0]);
                state <= ST_PLAN;
              end
            end else if (next == target_now) begin
              state <= ST_IDLE;
            end else begin
              state <= ST_PLAN;
            end
          end
        end

        // the best candidate is known once the last window is judged
        ST_DWELL: begin
          if (window_judge) begin
            state <= ST_PLAN;
          end
        end

        default: begin
          state <= ST_IDLE;
        end
      endcase
    end
  end

  // coefficient table
  wire signed [11:0] table_cos;
  wire signed [11:0] table_sin;

  sbr_sincos u_sincos (
      .clk    (clk),
      .phase  (phase[PHW-1-:`SBR_PHW]),
      .cos_out(table_cos),
      .sin_out(table_sin)
  );

  // align the write with the table output
  reg wr_en_q;
  reg [7:0] wr_addr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_en_q   <= 1'b0;
      wr_addr_q <= 8'd0;
    end else begin
      wr_en_q   <= fill_active;
      wr_addr_q <= fill_addr;
    end
  end

  assign cdg_wr_en = wr_en_q;
  assign cdg_wr_addr = wr_addr_q;
  assign cdg_wr_re = $unsigned(table_cos);
  assign cdg_wr_im = $unsigned(table_sin);
  assign cdg_swap_req = swap_req_q;
  assign cdg_sts_cd_current = $unsigned(current);
  assign cdg_sts_busy = state != ST_IDLE;
  assign cdg_sts_scan_busy = scanning;
  assign cdg_sts_scan_done = scan_done;
  assign cdg_sts_scan_best = $unsigned(best);

endmodule
