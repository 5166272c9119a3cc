`include "sbr_defs.vh"

module sbr_ctl_axil #(
    parameter WORDW = `SBR_AXIL_AW - 2
) (
    input clk,
    input rst_n,

    // axi4-lite slave
    input [`SBR_AXIL_AW-1:0] s_axil_awaddr,
    input s_axil_awvalid,
    output s_axil_awready,
    input [`SBR_AXIL_DW-1:0] s_axil_wdata,
    input [`SBR_AXIL_DW/8-1:0] s_axil_wstrb,
    input s_axil_wvalid,
    output s_axil_wready,
    output [1:0] s_axil_bresp,
    output s_axil_bvalid,
    input s_axil_bready,
    input [`SBR_AXIL_AW-1:0] s_axil_araddr,
    input s_axil_arvalid,
    output s_axil_arready,
    output [`SBR_AXIL_DW-1:0] s_axil_rdata,
    output [1:0] s_axil_rresp,
    output s_axil_rvalid,
    input s_axil_rready,

    // register access
    output reg_wr_en,
    output [WORDW-1:0] reg_wr_addr,
    output [`SBR_AXIL_DW-1:0] reg_wr_data,
    output [`SBR_AXIL_DW/8-1:0] reg_wr_strb,
    input reg_wr_err,
    output [WORDW-1:0] reg_rd_addr,
    input [`SBR_AXIL_DW-1:0] reg_rd_data,
    input reg_rd_err
);

  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_SLVERR = 2'b10;

  reg run_q;
  reg aw_full_q;
  reg [WORDW-1:0] aw_addr_q;
  reg w_full_q;
  reg [`SBR_AXIL_DW-1:0] w_data_q;
  reg [`SBR_AXIL_DW/8-1:0] w_strb_q;
  reg b_valid_q;
  reg [1:0] b_resp_q;
  reg ar_full_q;
  reg [WORDW-1:0] ar_addr_q;
  reg r_valid_q;
  reg [`SBR_AXIL_DW-1:0] r_data_q;
  reg [1:0] r_resp_q;

  wire unused_low = ^{s_axil_awaddr[1:0], s_axil_araddr[1:0]};
  wire aw_take = s_axil_awvalid & s_axil_awready;
  wire w_take = s_axil_wvalid & s_axil_wready;
  wire ar_take = s_axil_arvalid & s_axil_arready;
  wire wr_exec = aw_full_q & w_full_q & ~b_valid_q;
  wire rd_exec = ar_full_q & ~r_valid_q;

  assign s_axil_awready = run_q & ~aw_full_q;
  assign s_axil_wready = run_q & ~w_full_q;
  assign s_axil_arready = run_q & ~ar_full_q;
  assign s_axil_bvalid = b_valid_q;
  assign s_axil_bresp = b_resp_q;
  assign s_axil_rvalid = r_valid_q;
  assign s_axil_rdata = r_data_q;
  assign s_axil_rresp = r_resp_q;

  assign reg_wr_en = wr_exec;
  assign reg_wr_addr = aw_addr_q;
  assign reg_wr_data = w_data_q;
  assign reg_wr_strb = w_strb_q;
  assign reg_rd_addr = ar_addr_q;

  // port opens one cycle after reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  // write path
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_full_q <= 1'b0;
      aw_addr_q <= {WORDW{1'b0}};
      w_full_q  <= 1'b0;
      w_data_q  <= {`SBR_AXIL_DW{1'b0}};
      w_strb_q  <= {(`SBR_AXIL_DW / 8) {1'b0}};
      b_valid_q <= 1'b0;
      b_resp_q  <= RESP_OKAY;
    end else begin
      if (aw_take) begin
        aw_full_q <= 1'b1;
        aw_addr_q <= s_axil_awaddr[`SBR_AXIL_AW-1:2];
      end else if (wr_exec) begin
        aw_full_q <= 1'b0;
      end

      if (w_take) begin
        w_full_q <= 1'b1;
        w_data_q <= s_axil_wdata;
        w_strb_q <= s_axil_wstrb;
      end else if (wr_exec) begin
        w_full_q <= 1'b0;
      end

      if (wr_exec) begin
        b_valid_q <= 1'b1;
        b_resp_q  <= reg_wr_err ? RESP_SLVERR : RESP_OKAY;
      end else if (s_axil_bready) begin
        b_valid_q <= 1'b0;
      end
    end
  end

  // read path
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_full_q <= 1'b0;
      ar_addr_q <= {WORDW{1'b0}};
      r_valid_q <= 1'b0;
      r_data_q  <= {`SBR_AXIL_DW{1'b0}};
      r_resp_q  <= RESP_OKAY;
    end else begin
      if (ar_take) begin
        ar_full_q <= 1'b1;
        ar_addr_q <= s_axil_araddr[`SBR_AXIL_AW-1:2];
      end else if (rd_exec) begin
        ar_full_q <= 1'b0;
      end

      if (rd_exec) begin
        r_valid_q <= 1'b1;
        r_data_q  <= reg_rd_err ? {`SBR_AXIL_DW{1'b0}} : reg_rd_data;
        r_resp_q  <= reg_rd_err ? RESP_SLVERR : RESP_OKAY;
      end else if (s_axil_rready) begin
        r_valid_q <= 1'b0;
      end
    end
  end

endmodule
