module sbr_cpr_gather #(
    parameter P = 8,
    parameter DW = 40
) (
    input clk,
    input rst_n,

    input in_valid,
    input [4:0] in_offset,
    input [(P+1)*DW-1:0] in_data,

    // windows finished by this beat, combinational
    output [(P/32+1)*32*DW-1:0] out_data,
    output [P/32:0] out_done,
    output [P/32:0] out_full
);

  localparam W = P + 1;
  localparam E = P / 32 + 1;
  localparam WIN = 32;

  // open window
  reg [DW-1:0] open_slot[0:WIN-1];
  reg open_full;

  // window assembly and tail selection
  // every slot is an and-or select over the 32 offsets, each with a constant lane, because an
  // index computed from the offset makes synthesis build a shifter across the whole beat
  reg [E*WIN*DW-1:0] data_c;
  reg [E-1:0] done_c;
  reg [E-1:0] full_c;
  reg [WIN*DW-1:0] tail_c;
  reg [WIN-1:0] tail_we;
  reg [WIN-1:0] offset_hot;
  reg last_closes;
  reg last_opens;
  integer offset_int;
  integer last_int;
  integer e;
  integer o;
  integer k;
  integer lane;

  always @(*) begin
    offset_int = {27'd0, in_offset};
    last_int = (offset_int + W - 1) / WIN;
    last_closes = ((offset_int + W - 1) % WIN) == WIN - 1;
    last_opens = (last_int != 0) || (offset_int == 0);
    for (k = 0; k < WIN; k = k + 1) begin
      offset_hot[k] = (in_offset == k[4:0]);
    end
    for (e = 0; e < E; e = e + 1) begin
      done_c[e] = in_valid && (WIN * e + WIN - 1 <= offset_int + W - 1);
      full_c[e] = (e > 0) || (offset_int == 0) || open_full;
      for (o = 0; o < WIN; o = o + 1) begin
        data_c[(e*WIN+o)*DW+:DW] = {DW{1'b0}};
        for (k = 0; k < WIN; k = k + 1) begin
          lane = WIN * e + o - k;
          if (lane < 0) begin
            data_c[(e*WIN+o)*DW+:DW] = data_c[(e*WIN+o)*DW+:DW] | ({DW{offset_hot[k]}} & open_slot[o]);
          end else if (lane < W) begin
            data_c[(e*WIN+o)*DW+:DW] = data_c[(e*WIN+o)*DW+:DW] | ({DW{offset_hot[k]}} & in_data[lane*DW+:DW]);
          end
        end
      end
    end
    for (o = 0; o < WIN; o = o + 1) begin
      tail_we[o] = 1'b0;
      tail_c[o*DW+:DW] = {DW{1'b0}};
      for (k = 0; k < WIN; k = k + 1) begin
        lane = WIN * ((k + W - 1) / WIN) + o - k;
        if ((lane >= 0) && (lane < W)) begin
          tail_we[o] = tail_we[o] | (in_valid & offset_hot[k]);
          tail_c[o*DW+:DW] = tail_c[o*DW+:DW] | ({DW{offset_hot[k]}} & in_data[lane*DW+:DW]);
        end
      end
    end
  end

  // keep the unfinished tail of the beat
  genvar s;
  generate
    for (s = 0; s < WIN; s = s + 1) begin : g_slot
      always @(posedge clk) begin
        if (tail_we[s]) begin
          open_slot[s] <= tail_c[s*DW+:DW];
        end
      end
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_full <= 1'b0;
    end else if (in_valid) begin
      open_full <= !last_closes && (last_opens || open_full);
    end
  end

  assign out_data = data_c;
  assign out_done = done_c;
  assign out_full = full_c;

endmodule
