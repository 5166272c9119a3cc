module sbr_dmap_chk #(
    parameter P = 8
) (
    input clk,
    input rst_n,

    // lane words three cycles after the lane inputs
    input [(P+1)*12-1:0] xi_d2,
    input [(P+1)*12-1:0] xq_d2,
    input [(P+1)*12-1:0] yi_d2,
    input [(P+1)*12-1:0] yq_d2,
    input [(P+1)*48-1:0] lane_slot,
    input [P:0] used_d5,
    input qam_d5,

    // buffer
    input [3:0] complete,

    // port
    input [P*48-1:0] m_axis_tdata,
    input m_axis_tvalid,
    input m_axis_tlast,
    input [9:0] m_axis_tuser
);

  localparam W = P + 1;
  localparam BEATS_PER_FRAME = (3906 + P - 1) / P;
  localparam LAST_COUNT = (3905 % P) + 1;

  int unsigned age;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) age <= 0;
    else if (age < 8) age <= age + 1;
  end

  // symbols aligned with the lane words
  reg [W*12-1:0] xi_d3;
  reg [W*12-1:0] xq_d3;
  reg [W*12-1:0] yi_d3;
  reg [W*12-1:0] yq_d3;
  reg [W*12-1:0] xi_d4;
  reg [W*12-1:0] xq_d4;
  reg [W*12-1:0] yi_d4;
  reg [W*12-1:0] yq_d4;
  reg [W*12-1:0] xi_d5;
  reg [W*12-1:0] xq_d5;
  reg [W*12-1:0] yi_d5;
  reg [W*12-1:0] yq_d5;

  always @(posedge clk) begin
    {xi_d3, xq_d3, yi_d3, yq_d3} <= {xi_d2, xq_d2, yi_d2, yq_d2};
    {xi_d4, xq_d4, yi_d4, yq_d4} <= {xi_d3, xq_d3, yi_d3, yq_d3};
    {xi_d5, xq_d5, yi_d5, yq_d5} <= {xi_d4, xq_d4, yi_d4, yq_d4};
  end

  function automatic bit llr_ok(input bit [5:0] llr, input bit hard_one);
    if (llr == 6'd0) return 0;
    return llr[5] == hard_one;
  endfunction

  function automatic bit outer(input bit [11:0] v);
    int s;
    s = int'($signed(v));
    return s > 324 || s < -324;
  endfunction

  // every used llr has the sign of the hard decision and is non-zero
  bit lane_error;
  int lane_bad;

  always @* begin
    bit [47:0] w;
    bit [11:0] comp[4];
    lane_error = 0;
    lane_bad   = -1;
    for (int m = 0; m < W; m++) begin
      w = lane_slot[48*m+:48];
      comp[0] = xi_d5[12*m+:12];
      comp[1] = xq_d5[12*m+:12];
      comp[2] = yi_d5[12*m+:12];
      comp[3] = yq_d5[12*m+:12];
      if (!used_d5[m]) begin
        if (w != 0) begin
          lane_error = 1;
          lane_bad   = m;
        end
      end else begin
        for (int p = 0; p < 2; p++) begin
          for (int c = 0; c < 2; c++) begin
            if (!llr_ok(w[24*p+6*c+:6], comp[2*p+c][11])) begin
              lane_error = 1;
              lane_bad   = m;
            end
            if (qam_d5 && !llr_ok(w[24*p+12+6*c+:6], !outer(comp[2*p+c]))) begin
              lane_error = 1;
              lane_bad   = m;
            end
            if (!qam_d5 && w[24*p+12+6*c+:6] != 0) begin
              lane_error = 1;
              lane_bad   = m;
            end
          end
        end
      end
    end
  end

  a_llr_sign :
  assert property (@(posedge clk) disable iff (!rst_n) age >= 5 |-> !lane_error)
  else $error("lane %0d: llr sign, zero or unused field", lane_bad);

  // the buffer keeps room for the two beats being filled
  a_buffer_room :
  assert property (@(posedge clk) disable iff (!rst_n) complete <= 4'd6);

  // port: slot count, empty slots, frame length
  int beat_in_frame;
  bit in_frame;
  bit port_error;
  int count;

  always @* begin
    count = int'(m_axis_tuser[9:2]);
    port_error = 0;
    if (m_axis_tvalid) begin
      if (count != P && count != LAST_COUNT) port_error = 1;
      if (m_axis_tlast != (count == LAST_COUNT)) port_error = 1;
      for (int s = 0; s < P; s++) begin
        if (s >= count && m_axis_tdata[48*s+:48] != 0) port_error = 1;
        for (int k = 0; k < 8; k++) begin
          if (s < count && (m_axis_tuser[1] || k % 4 < 2) && m_axis_tdata[48*s+6*k+:6] == 0)
            port_error = 1;
          if (s < count && !m_axis_tuser[1] && k % 4 >= 2 && m_axis_tdata[48*s+6*k+:6] != 0)
            port_error = 1;
        end
      end
    end
  end

  a_port_fields :
  assert property (@(posedge clk) disable iff (!rst_n) !port_error);

  a_first_starts :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && m_axis_tuser[0] |-> !in_frame || beat_in_frame == 0);

  a_frame_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && m_axis_tlast |-> in_frame && beat_in_frame == BEATS_PER_FRAME - 1);

  a_middle_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && !m_axis_tuser[0] && in_frame |-> beat_in_frame > 0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_in_frame <= 0;
      in_frame <= 0;
    end else if (m_axis_tvalid) begin
      if (m_axis_tlast) begin
        in_frame <= 0;
        beat_in_frame <= 0;
      end else if (m_axis_tuser[0]) begin
        in_frame <= 1;
        beat_in_frame <= 1;
      end else if (in_frame) begin
        beat_in_frame <= beat_in_frame + 1;
      end
    end
  end

endmodule

bind sbr_dmap sbr_dmap_chk #(
    .P(P)
) u_sbr_dmap_chk (
    .clk(clk),
    .rst_n(rst_n),
    .xi_d2(xi_d2),
    .xq_d2(xq_d2),
    .yi_d2(yi_d2),
    .yq_d2(yq_d2),
    .lane_slot(lane_slot),
    .used_d5(used_d5),
    .qam_d5(qam_pipe[2]),
    .complete(u_pack.complete),
    .m_axis_tdata(m_axis_tdata),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tlast(m_axis_tlast),
    .m_axis_tuser(m_axis_tuser)
);
