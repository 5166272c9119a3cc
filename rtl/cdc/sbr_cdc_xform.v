`include "sbr_defs.vh"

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

  localparam T = 64 / P;
  localparam L = 4 * P;
  localparam STAGES = 8;
  localparam MUL_LATENCY = 5;
  localparam TW_FRAC = 14;
  localparam PHASE_WRAP = 256 * T;

  function integer stage_dist;
    input integer s;
    begin
      stage_dist = (INVERSE != 0) ? (1 << s) : (1 << (STAGES - 1 - s));
    end
  endfunction

  function integer stage_latency;
    input integer s;
    begin
      if (stage_dist(s) >= L) begin
        stage_latency = stage_dist(s) / L + MUL_LATENCY;
      end else begin
        stage_latency = MUL_LATENCY;
      end
    end
  endfunction

  function integer stage_phase0;
    input integer s;
    integer k;
    integer sum;
    begin
      sum = 0;
      for (k = 0; k < s; k = k + 1) begin
        sum = sum + stage_latency(k);
      end
      stage_phase0 = (PHASE_WRAP + PHASE0 - sum % T) % T;
    end
  endfunction

  wire [2*DW*L-1:0] stage_bus[0:STAGES-1];

  assign stage_bus[0] = x;

  genvar s;
  genvar l;
  generate
    for (s = 0; s < STAGES; s = s + 1) begin : g_stage
      localparam integer DIST = stage_dist(s);
      localparam integer LAST = (s == STAGES - 1) ? 1 : 0;
      localparam integer OW = (LAST != 0) ? OUTW : DW;
      localparam integer SHIFT = (INVERSE == 0) ? TW_FRAC + 1 : ((LAST != 0) ? TW_FRAC + FRAC : TW_FRAC);
      localparam integer PH0 = stage_phase0(s);

      wire [2*OW*L-1:0] stage_out;

      if (DIST >= L) begin : g_sdf
        for (l = 0; l < L; l = l + 1) begin : g_lane
          wire signed [OW-1:0] lane_re;
          wire signed [OW-1:0] lane_im;

          sbr_cdc_sdf #(
              .P(P),
              .INVERSE(INVERSE),
              .STAGE(s),
              .LANE(l),
              .DELAY(DIST / L),
              .PHASE0(PH0),
              .DW(DW),
              .OW(OW),
              .SHIFT(SHIFT)
          ) u_sdf (
              .clk  (clk),
              .rst_n(rst_n),
              .x_re (stage_bus[s][2*DW*l+:DW]),
              .x_im (stage_bus[s][2*DW*l+DW+:DW]),
              .y_re (lane_re),
              .y_im (lane_im)
          );

          assign stage_out[2*OW*l+:OW] = lane_re;
          assign stage_out[2*OW*l+OW+:OW] = lane_im;
        end
      end else begin : g_par
        sbr_cdc_par #(
            .P(P),
            .INVERSE(INVERSE),
            .STAGE(s),
            .DIST(DIST),
            .PHASE0(PH0),
            .DW(DW),
            .OW(OW),
            .SHIFT(SHIFT)
        ) u_par (
            .clk(clk),
            .rst_n(rst_n),
            .x(stage_bus[s]),
            .y(stage_out)
        );
      end

      if (LAST != 0) begin : g_out
        assign y = stage_out;
      end else begin : g_next
        assign stage_bus[s+1] = stage_out;
      end
    end
  endgenerate

endmodule
