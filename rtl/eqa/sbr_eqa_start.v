`include "sbr_defs.vh"

module sbr_eqa_start #(
    parameter NTAPS = 31
) (
    input [`SBR_CD_W-1:0] cd,
    input signed [2:0] level,

    output [5:0] select,
    output [NTAPS*2*`SBR_TAPW-1:0] taps
);

  `include "sbr_eqa_cd_tables.vh"

  localparam TAPW = `SBR_TAPW;
  localparam CENTER = (NTAPS - 1) / 2;
  localparam [11:0] LAST_ROW = 12'd31;

  // table row: |cd| to the nearest 32 ps/nm, clamped at 992
  wire negative = cd[`SBR_CD_W-1];
  wire [`SBR_CD_W:0] extended = {negative, cd};
  wire [`SBR_CD_W:0] magnitude = negative ? {(`SBR_CD_W + 1) {1'b0}} - extended : extended;
  wire [`SBR_CD_W:0] rounded = magnitude + 17'd16;
  wire [4:0] row = (rounded[`SBR_CD_W:5] > LAST_ROW) ? 5'd31 : rounded[9:5];
  wire [4:0] unused_rounded = rounded[4:0];
  wire unused_level = level[2];

  assign select = {negative, row};

  // rows scaled for the level shift n (-1 .. 2, so bits 1:0 select it), with the conjugate
  // part for a negative setting
  genvar t;
  generate
    for (t = 0; t < NTAPS; t = t + 1) begin : g_tap
      localparam integer OFFSET = (t > CENTER) ? t - CENTER : CENTER - t;
      localparam [3:0] DISTANCE = OFFSET[3:0];
      wire [3*TAPW-1:0] entry = cd_start({level[1:0], row}, DISTANCE);

      assign taps[2*TAPW*t+:TAPW] = entry[TAPW-1:0];
      assign taps[2*TAPW*t+TAPW+:TAPW] = negative ? entry[2*TAPW+:TAPW] : entry[TAPW+:TAPW];
    end
  endgenerate

endmodule
