`include "sbr_defs.vh"

module sbr_cpr_derot (
    input clk,

    // history entry, quadrant correction and symbol, cycle 13
    input [8:0] entry,
    input [1:0] qc_cur,
    input [`SBR_YW-1:0] in_i,
    input [`SBR_YW-1:0] in_q,
    input [`SBR_PHW-1:0] in_phase,
    input mod_s16,
    input mod_s18,

    // derotated symbol, cycle 18
    output [`SBR_YW-1:0] rot_i,
    output [`SBR_YW-1:0] rot_q,

    // symbol and decision reference, registered in cycle 19
    output [`SBR_YW-1:0] out_i,
    output [`SBR_YW-1:0] out_q,
    output [`SBR_YW-1:0] fb_i,
    output [`SBR_YW-1:0] fb_q
);

  localparam YW = `SBR_YW;
  localparam PHW = `SBR_PHW;
  localparam KW = 13;
  localparam LPW = 22;
  localparam [15:0] THETA_OFFSET = 16'd8064;
  localparam signed [LPW:0] FB_ROUND = 1024;

  // derotation constants for theta(n), amplitude 2047
  function [23:0] rot_const;
    input [5:0] n;
    reg [4:0] idx;
    reg [11:0] c;
    reg [11:0] s;
    begin
      idx = n[5] ? n[4:0] : ~n[4:0];
      case (idx)
        5'd0: begin c = 12'd2047; s = 12'd25; end
        5'd1: begin c = 12'd2046; s = 12'd75; end
        5'd2: begin c = 12'd2043; s = 12'd126; end
        5'd3: begin c = 12'd2039; s = 12'd176; end
        5'd4: begin c = 12'd2035; s = 12'd226; end
        5'd5: begin c = 12'd2028; s = 12'd275; end
        5'd6: begin c = 12'd2021; s = 12'd325; end
        5'd7: begin c = 12'd2012; s = 12'd375; end
        5'd8: begin c = 12'd2003; s = 12'd424; end
        5'd9: begin c = 12'd1992; s = 12'd473; end
        5'd10: begin c = 12'd1979; s = 12'd522; end
        5'd11: begin c = 12'd1966; s = 12'd570; end
        5'd12: begin c = 12'd1951; s = 12'd618; end
        5'd13: begin c = 12'd1936; s = 12'd666; end
        5'd14: begin c = 12'd1919; s = 12'd713; end
        5'd15: begin c = 12'd1901; s = 12'd760; end
        5'd16: begin c = 12'd1881; s = 12'd807; end
        5'd17: begin c = 12'd1861; s = 12'd852; end
        5'd18: begin c = 12'd1840; s = 12'd898; end
        5'd19: begin c = 12'd1817; s = 12'd943; end
        5'd20: begin c = 12'd1793; s = 12'd987; end
        5'd21: begin c = 12'd1769; s = 12'd1031; end
        5'd22: begin c = 12'd1743; s = 12'd1074; end
        5'd23: begin c = 12'd1716; s = 12'd1116; end
        5'd24: begin c = 12'd1688; s = 12'd1158; end
        5'd25: begin c = 12'd1659; s = 12'd1199; end
        5'd26: begin c = 12'd1629; s = 12'd1239; end
        5'd27: begin c = 12'd1598; s = 12'd1279; end
        5'd28: begin c = 12'd1566; s = 12'd1318; end
        5'd29: begin c = 12'd1533; s = 12'd1356; end
        5'd30: begin c = 12'd1500; s = 12'd1393; end
        default: begin c = 12'd1465; s = 12'd1430; end
      endcase
      rot_const = {c, n[5] ? s : -s};
    end
  endfunction

  function [PHW-1:0] theta;
    input [5:0] n;
    begin
      theta = {2'b00, n, 8'd0} - THETA_OFFSET;
    end
  endfunction

  wire [1:0] quad = entry[1:0] + qc_cur;
  wire [23:0] k_const = rot_const(entry[7:2]);
  wire signed [KW-1:0] k_cos = {k_const[23], k_const[23:12]};
  wire signed [KW-1:0] k_sin = {k_const[11], k_const[11:0]};
  reg signed [KW-1:0] rot_c;
  reg signed [KW-1:0] rot_s;
  wire [PHW-1:0] total = entry[8] ? theta(entry[7:2]) + {quad, 14'd0} : {PHW{1'b0}};
  wire signed [YW-1:0] v_i;
  wire signed [YW-1:0] v_q;

  // quadrant applied exactly
  always @(*) begin
    if (!entry[8]) begin
      rot_c = 13'sd2047;
      rot_s = 13'sd0;
    end else begin
      case (quad)
        2'd0: begin
          rot_c = k_cos;
          rot_s = k_sin;
        end
        2'd1: begin
          rot_c = -k_sin;
          rot_s = k_cos;
        end
        2'd2: begin
          rot_c = -k_cos;
          rot_s = -k_sin;
        end
        default: begin
          rot_c = k_sin;
          rot_s = -k_cos;
        end
      endcase
    end
  end

  sbr_cmul #(
      .AW(YW),
      .BW(KW),
      .OW(YW),
      .SHIFT(11)
  ) u_rot (
      .clk(clk),
      .a_re(in_i),
      .a_im(in_q),
      .b_re(rot_c),
      .b_im(-rot_s),
      .p_re(v_i),
      .p_im(v_q)
  );

  // back-rotation factor, ready one cycle before the decision
  reg [PHW-1:0] back_phase_s14;
  wire signed [YW-1:0] back_cos;
  wire signed [YW-1:0] back_sin;
  reg signed [LPW-1:0] low_c_s17;
  reg signed [LPW-1:0] low_s_s17;
  reg signed [LPW-1:0] high_c_s17;
  reg signed [LPW-1:0] high_s_s17;
  reg signed [LPW-1:0] low_c_s18;
  reg signed [LPW-1:0] low_s_s18;
  reg signed [LPW-1:0] high_c_s18;
  reg signed [LPW-1:0] high_s_s18;
  wire signed [10:0] level_low = mod_s16 ? 11'sd162 : 11'sd362;

  always @(posedge clk) begin
    back_phase_s14 <= total + in_phase;
  end

  sbr_sincos u_back (
      .clk(clk),
      .phase(back_phase_s14),
      .cos_out(back_cos),
      .sin_out(back_sin)
  );

  always @(posedge clk) begin
    low_c_s17 <= back_cos * level_low;
    low_s_s17 <= back_sin * level_low;
    high_c_s17 <= back_cos * 11'sd486;
    high_s_s17 <= back_sin * 11'sd486;
    low_c_s18 <= low_c_s17;
    low_s_s18 <= low_s_s17;
    high_c_s18 <= high_c_s17;
    high_s_s18 <= high_s_s17;
  end

  // decision and rotation back
  wire neg_i = v_i[YW-1];
  wire neg_q = v_q[YW-1];
  wire [YW-1:0] mag_i = neg_i ? -v_i : v_i;
  wire [YW-1:0] mag_q = neg_q ? -v_q : v_q;
  wire big_i = mod_s18 && (mag_i >= 12'd324);
  wire big_q = mod_s18 && (mag_q >= 12'd324);
  wire signed [LPW:0] ic = {big_i ? high_c_s18[LPW-1] : low_c_s18[LPW-1], big_i ? high_c_s18 : low_c_s18};
  wire signed [LPW:0] is = {big_i ? high_s_s18[LPW-1] : low_s_s18[LPW-1], big_i ? high_s_s18 : low_s_s18};
  wire signed [LPW:0] qc = {big_q ? high_c_s18[LPW-1] : low_c_s18[LPW-1], big_q ? high_c_s18 : low_c_s18};
  wire signed [LPW:0] qs = {big_q ? high_s_s18[LPW-1] : low_s_s18[LPW-1], big_q ? high_s_s18 : low_s_s18};
  wire signed [LPW:0] fb_i_full = (neg_i ? -ic : ic) - (neg_q ? -qs : qs) + FB_ROUND;
  wire signed [LPW:0] fb_q_full = (neg_i ? -is : is) + (neg_q ? -qc : qc) + FB_ROUND;
  wire signed [LPW:0] fb_i_shift = fb_i_full >>> 11;
  wire signed [LPW:0] fb_q_shift = fb_q_full >>> 11;
  wire unused_fb = &{1'b0, fb_i_shift[LPW:YW], fb_q_shift[LPW:YW]};

  reg [YW-1:0] out_i_q;
  reg [YW-1:0] out_q_q;
  reg [YW-1:0] fb_i_q;
  reg [YW-1:0] fb_q_q;

  always @(posedge clk) begin
    out_i_q <= v_i;
    out_q_q <= v_q;
    fb_i_q <= fb_i_shift[YW-1:0];
    fb_q_q <= fb_q_shift[YW-1:0];
  end

  assign rot_i = v_i;
  assign rot_q = v_q;
  assign out_i = out_i_q;
  assign out_q = out_q_q;
  assign fb_i = fb_i_q;
  assign fb_q = fb_q_q;

endmodule
