module sbr_tr_cordic #(
    parameter IW = 14,
    parameter STAGES = 4
) (
    input clk,
    input rst_n,

    input in_valid,
    input signed [IW-1:0] in_x,
    input signed [IW-1:0] in_y,

    output out_valid,
    output signed [15:0] out_angle,
    output [IW+1:0] out_mag
);

  localparam XW = IW + 2;
  localparam ZW = 16;

  function signed [ZW-1:0] atan_step;
    input integer i;
    begin
      case (i)
        0: atan_step = 16'sd8192;
        1: atan_step = 16'sd4836;
        2: atan_step = 16'sd2555;
        3: atan_step = 16'sd1297;
        4: atan_step = 16'sd651;
        5: atan_step = 16'sd326;
        6: atan_step = 16'sd163;
        default: atan_step = 16'sd81;
      endcase
    end
  endfunction

  // fold the left half plane
  wire signed [XW-1:0] x_ext = {{2{in_x[IW-1]}}, in_x};
  wire signed [XW-1:0] y_ext = {{2{in_y[IW-1]}}, in_y};

  reg signed  [XW-1:0] x_s0;
  reg signed  [XW-1:0] y_s0;
  reg signed  [ZW-1:0] z_s0;

  always @(posedge clk) begin
    if (in_x[IW-1]) begin
      x_s0 <= -x_ext;
      y_s0 <= -y_ext;
      z_s0 <= 16'sh8000;
    end else begin
      x_s0 <= x_ext;
      y_s0 <= y_ext;
      z_s0 <= 16'sd0;
    end
  end

  // two micro-rotations per stage
  wire signed [XW-1:0] x_pipe[0:STAGES];
  wire signed [XW-1:0] y_pipe[0:STAGES];
  wire signed [ZW-1:0] z_pipe[0:STAGES];

  assign x_pipe[0] = x_s0;
  assign y_pipe[0] = y_s0;
  assign z_pipe[0] = z_s0;

  genvar s;
  generate
    for (s = 0; s < STAGES; s = s + 1) begin : g_stage
      wire signed [XW-1:0] xa = x_pipe[s];
      wire signed [XW-1:0] ya = y_pipe[s];
      wire signed [ZW-1:0] za = z_pipe[s];
      wire signed [XW-1:0] xb = ya[XW-1] ? xa - (ya >>> (2 * s)) : xa + (ya >>> (2 * s));
      wire signed [XW-1:0] yb = ya[XW-1] ? ya + (xa >>> (2 * s)) : ya - (xa >>> (2 * s));
      wire signed [ZW-1:0] zb = ya[XW-1] ? za - atan_step(2 * s) : za + atan_step(2 * s);
      wire signed [XW-1:0] xc = yb[XW-1] ? xb - (yb >>> (2 * s + 1)) : xb + (yb >>> (2 * s + 1));
      wire signed [XW-1:0] yc = yb[XW-1] ? yb + (xb >>> (2 * s + 1)) : yb - (xb >>> (2 * s + 1));
      wire signed [ZW-1:0] zc = yb[XW-1] ? zb - atan_step(2 * s + 1) : zb + atan_step(2 * s + 1);

      reg signed  [XW-1:0] x_r;
      reg signed  [XW-1:0] y_r;
      reg signed  [ZW-1:0] z_r;

      always @(posedge clk) begin
        x_r <= xc;
        y_r <= yc;
        z_r <= zc;
      end

      assign x_pipe[s+1] = x_r;
      assign y_pipe[s+1] = y_r;
      assign z_pipe[s+1] = z_r;
    end
  endgenerate

  reg [STAGES:0] valid_pipe;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe <= {(STAGES + 1) {1'b0}};
    end else begin
      valid_pipe <= {valid_pipe[STAGES-1:0], in_valid};
    end
  end

  assign out_valid = valid_pipe[STAGES];
  assign out_angle = z_pipe[STAGES];
  assign out_mag   = x_pipe[STAGES];

endmodule
