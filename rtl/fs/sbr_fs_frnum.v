`include "sbr_defs.vh"

module sbr_fs_frnum #(
    parameter P = 8
) (
    input clk,
    input rst_n,

    // registered input beats
    input in_valid,
    input [`SBR_IDXW-1:0] in_index,
    input [(P+1)*`SBR_YW-1:0] in_xi,
    input [(P+1)*`SBR_YW-1:0] in_xq,
    input [(P+1)*`SBR_YW-1:0] in_yi,
    input [(P+1)*`SBR_YW-1:0] in_yq,

    // tracker states
    input [11:0] pos_x,
    input seq_x,
    input conj_x,
    input [1:0] quad_x,
    input seq_y,
    input conj_y,
    input [1:0] quad_y,

    // read result, one-cycle event
    output reg read_done,
    output reg read_stable,
    output reg read_crc_ok,
    output reg [`SBR_FRW-1:0] read_frame,
    output reg [`SBR_IDXW-1:0] read_start
);

  `include "sbr_params.vh"

  // known sequence generator, output n of the register at bit n
  function [255:0] fs_prbs;
    input [14:0] seed;
    integer n;
    reg [14:0] state;
    reg fb;
    begin
      state   = seed;
      fs_prbs = 256'd0;
      for (n = 0; n < 256; n = n + 1) begin
        fb = state[14] ^ state[13];
        state = {state[13:0], fb};
        fs_prbs[n] = fb;
      end
    end
  endfunction

  // every other output, starting at first
  function [127:0] fs_bits_of;
    input [255:0] outputs;
    input first;
    integer n;
    begin
      fs_bits_of = 128'd0;
      for (n = 0; n < 128; n = n + 1) fs_bits_of[n] = outputs[2*n+first];
    end
  endfunction

  localparam W = P + 1;
  localparam YW = `SBR_YW;
  localparam VW = YW + 1;
  localparam NPIL = FRNUM_PILOTS;
  localparam [11:0] FIRST = 12'd64;
  localparam [11:0] LAST = 12'd800;

  // frame-number pilots, bit set means the component is -1
  localparam [255:0] PILOT_X_RAW = fs_prbs(SEED_PILOT_X);
  localparam [255:0] PILOT_Y_RAW = fs_prbs(SEED_PILOT_Y);
  localparam [127:0] PX_B0_ALL = fs_bits_of(PILOT_X_RAW, 1'b0);
  localparam [127:0] PX_B1_ALL = fs_bits_of(PILOT_X_RAW, 1'b1);
  localparam [127:0] PY_B0_ALL = fs_bits_of(PILOT_Y_RAW, 1'b0);
  localparam [127:0] PY_B1_ALL = fs_bits_of(PILOT_Y_RAW, 1'b1);
  localparam [31:0] PX_B0 = PX_B0_ALL[31:0];
  localparam [31:0] PX_B1 = PX_B1_ALL[31:0];
  localparam [31:0] PY_B0 = PY_B0_ALL[31:0];
  localparam [31:0] PY_B1 = PY_B1_ALL[31:0];

  function [7:0] crc8;
    input [15:0] value;
    integer n;
    reg fb;
    begin
      crc8 = 8'd0;
      for (n = 15; n >= 0; n = n - 1) begin
        fb   = crc8[7] ^ value[n];
        crc8 = {crc8[6:0], 1'b0} ^ (fb ? 8'h07 : 8'h00);
      end
    end
  endfunction

  // re(j^-k * r * (c ? t : conj t)) with t = a + jb
  function signed [VW-1:0] pilot_metric;
    input signed [YW-1:0] ri;
    input signed [YW-1:0] rq;
    input a_neg;
    input b_neg;
    input conj;
    input [1:0] quad;
    reg signed [VW-1:0] ri_ext;
    reg signed [VW-1:0] rq_ext;
    reg signed [VW-1:0] ai;
    reg signed [VW-1:0] bq;
    reg signed [VW-1:0] aq;
    reg signed [VW-1:0] bi;
    reg signed [VW-1:0] re;
    reg signed [VW-1:0] im;
    begin
      ri_ext = {ri[YW-1], ri};
      rq_ext = {rq[YW-1], rq};
      ai = a_neg ? -ri_ext : ri_ext;
      aq = a_neg ? -rq_ext : rq_ext;
      bi = b_neg ? -ri_ext : ri_ext;
      bq = b_neg ? -rq_ext : rq_ext;
      re = conj ? ai - bq : ai + bq;
      im = conj ? aq + bi : aq - bi;
      case (quad)
        2'd0: pilot_metric = re;
        2'd1: pilot_metric = im;
        2'd2: pilot_metric = -re;
        default: pilot_metric = -im;
      endcase
    end
  endfunction

  // positions and pilot numbers
  reg valid_r2;
  reg [`SBR_IDXW-1:0] index_r2;
  reg [11:0] pos0_r2;
  reg [11:0] pos_r2;
  reg [W-1:0] pilot_r2;
  reg [5*W-1:0] number_r2;
  reg has_first_r2;
  reg has_last_r2;
  reg [W*YW-1:0] xi_r2;
  reg [W*YW-1:0] xq_r2;
  reg [W*YW-1:0] yi_r2;
  reg [W*YW-1:0] yq_r2;
  reg seq_x_r2;
  reg conj_x_r2;
  reg [1:0] quad_x_r2;
  reg seq_y_r2;
  reg conj_y_r2;
  reg [1:0] quad_y_r2;
  wire [11:0] pos0 = in_index[11:0] - pos_x;
  reg [11:0] lane_pos;
  reg [4:0] lane_slot;
  reg [W-1:0] pilot_next;
  reg [5*W-1:0] number_next;
  reg has_first_next;
  reg has_last_next;
  integer m;

  always @* begin
    has_first_next = 1'b0;
    has_last_next  = 1'b0;
    for (m = 0; m < W; m = m + 1) begin
      lane_pos = pos0 + m[11:0];
      lane_slot = lane_pos[9:5] - 5'd2;
      pilot_next[m] = lane_pos >= FIRST && lane_pos <= LAST && lane_pos[4:0] == 5'd0;
      number_next[5*m+:5] = lane_slot;
      if (lane_pos == FIRST) has_first_next = 1'b1;
      if (lane_pos == LAST) has_last_next = 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_r2 <= 1'b0;
    else valid_r2 <= in_valid;
  end

  always @(posedge clk) begin
    index_r2 <= in_index;
    pos0_r2 <= pos0;
    pos_r2 <= pos_x;
    xi_r2 <= in_xi;
    xq_r2 <= in_xq;
    yi_r2 <= in_yi;
    yq_r2 <= in_yq;
    seq_x_r2 <= seq_x;
    conj_x_r2 <= conj_x;
    quad_x_r2 <= quad_x;
    seq_y_r2 <= seq_y;
    conj_y_r2 <= conj_y;
    quad_y_r2 <= quad_y;
    pilot_r2 <= pilot_next;
    number_r2 <= number_next;
    has_first_r2 <= has_first_next;
    has_last_r2 <= has_last_next;
  end

  // per-polarization pilot metrics
  reg valid_r3;
  reg [`SBR_IDXW-1:0] start_r3;
  reg [11:0] pos_r3;
  reg [W-1:0] pilot_r3;
  reg [5*W-1:0] number_r3;
  reg has_first_r3;
  reg has_last_r3;
  reg [W*VW-1:0] vx_r3;
  reg [W*VW-1:0] vy_r3;
  reg [4:0] number;
  reg ax_neg;
  reg bx_neg;
  reg ay_neg;
  reg by_neg;
  reg [W*VW-1:0] vx_next;
  reg [W*VW-1:0] vy_next;

  always @* begin
    for (m = 0; m < W; m = m + 1) begin
      number = number_r2[5*m+:5];
      ax_neg = seq_x_r2 ? PY_B0[number] : PX_B0[number];
      bx_neg = seq_x_r2 ? PY_B1[number] : PX_B1[number];
      ay_neg = seq_y_r2 ? PY_B0[number] : PX_B0[number];
      by_neg = seq_y_r2 ? PY_B1[number] : PX_B1[number];
      vx_next[VW*m+:VW] =
          pilot_metric(xi_r2[YW*m+:YW], xq_r2[YW*m+:YW], ax_neg, bx_neg, conj_x_r2, quad_x_r2);
      vy_next[VW*m+:VW] =
          pilot_metric(yi_r2[YW*m+:YW], yq_r2[YW*m+:YW], ay_neg, by_neg, conj_y_r2, quad_y_r2);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_r3 <= 1'b0;
    else valid_r3 <= valid_r2;
  end

  always @(posedge clk) begin
    start_r3 <= index_r2 - {20'd0, pos0_r2};
    pos_r3 <= pos_r2;
    pilot_r3 <= pilot_r2;
    number_r3 <= number_r2;
    has_first_r3 <= has_first_r2;
    has_last_r3 <= has_last_r2;
    vx_r3 <= vx_next;
    vy_r3 <= vy_next;
  end

  // combined bit decisions
  reg valid_r4;
  reg [`SBR_IDXW-1:0] start_r4;
  reg [11:0] pos_r4;
  reg [W-1:0] pilot_r4;
  reg [5*W-1:0] number_r4;
  reg has_first_r4;
  reg has_last_r4;
  reg [W-1:0] bit_r4;
  reg signed [VW:0] vsum;
  reg [W-1:0] bit_next;

  always @* begin
    for (m = 0; m < W; m = m + 1) begin
      vsum = $signed({vx_r3[VW*m+VW-1], vx_r3[VW*m+:VW]}) +
          $signed({vy_r3[VW*m+VW-1], vy_r3[VW*m+:VW]});
      bit_next[m] = vsum[VW];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_r4 <= 1'b0;
    else valid_r4 <= valid_r3;
  end

  always @(posedge clk) begin
    start_r4 <= start_r3;
    pos_r4 <= pos_r3;
    pilot_r4 <= pilot_r3;
    number_r4 <= number_r3;
    has_first_r4 <= has_first_r3;
    has_last_r4 <= has_last_r3;
    bit_r4 <= bit_next;
  end

  // codeword
  reg [NPIL-1:0] codeword;
  reg first_seen;
  reg [11:0] first_pos;
  reg last_r5;
  reg last_stable_r5;
  reg [`SBR_IDXW-1:0] start_r5;
  integer i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      codeword <= {NPIL{1'b0}};
      first_seen <= 1'b0;
      first_pos <= 12'd0;
      last_r5 <= 1'b0;
      last_stable_r5 <= 1'b0;
      start_r5 <= {`SBR_IDXW{1'b0}};
    end else begin
      last_r5 <= 1'b0;
      if (valid_r4) begin
        for (m = 0; m < W; m = m + 1) begin
          for (i = 0; i < NPIL; i = i + 1) begin
            if (pilot_r4[m] && number_r4[5*m+:5] == i[4:0]) codeword[i] <= bit_r4[m];
          end
        end
        if (has_last_r4) begin
          last_r5 <= 1'b1;
          last_stable_r5 <= first_seen && first_pos == pos_r4;
          start_r5 <= start_r4;
          first_seen <= 1'b0;
        end
        if (has_first_r4) begin
          first_seen <= 1'b1;
          first_pos  <= pos_r4;
        end
      end
    end
  end

  // check code
  wire [15:0] frame_bits;
  wire [ 7:0] crc_bits;

  genvar b;
  generate
    for (b = 0; b < 16; b = b + 1) begin : g_frame_bits
      assign frame_bits[b] = codeword[15-b];
    end
    for (b = 0; b < 8; b = b + 1) begin : g_crc_bits
      assign crc_bits[b] = codeword[23-b];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_done   <= 1'b0;
      read_stable <= 1'b0;
      read_crc_ok <= 1'b0;
      read_frame  <= {`SBR_FRW{1'b0}};
      read_start  <= {`SBR_IDXW{1'b0}};
    end else begin
      read_done <= last_r5;
      if (last_r5) begin
        read_stable <= last_stable_r5;
        read_crc_ok <= crc8(frame_bits) == crc_bits;
        read_frame  <= frame_bits;
        read_start  <= start_r5;
      end
    end
  end

endmodule
