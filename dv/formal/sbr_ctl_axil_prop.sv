`include "sbr_defs.vh"

module sbr_ctl_axil_prop (
    input clk,
    input rst_n,
    input [`SBR_AXIL_AW-1:0] s_axil_awaddr,
    input s_axil_awvalid,
    input [`SBR_AXIL_DW-1:0] s_axil_wdata,
    input [`SBR_AXIL_DW/8-1:0] s_axil_wstrb,
    input s_axil_wvalid,
    input s_axil_bready,
    input [`SBR_AXIL_AW-1:0] s_axil_araddr,
    input s_axil_arvalid,
    input s_axil_rready,
    input reg_wr_err,
    input [`SBR_AXIL_DW-1:0] reg_rd_data,
    input reg_rd_err
);

  localparam WORDW = `SBR_AXIL_AW - 2;
  localparam RESPONSE_MAX = 3;

  wire s_axil_awready;
  wire s_axil_wready;
  wire [1:0] s_axil_bresp;
  wire s_axil_bvalid;
  wire s_axil_arready;
  wire [`SBR_AXIL_DW-1:0] s_axil_rdata;
  wire [1:0] s_axil_rresp;
  wire s_axil_rvalid;
  wire reg_wr_en;
  wire [WORDW-1:0] reg_wr_addr;
  wire [`SBR_AXIL_DW-1:0] reg_wr_data;
  wire [`SBR_AXIL_DW/8-1:0] reg_wr_strb;
  wire [WORDW-1:0] reg_rd_addr;

  sbr_ctl_axil u_axil (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .reg_wr_en     (reg_wr_en),
      .reg_wr_addr   (reg_wr_addr),
      .reg_wr_data   (reg_wr_data),
      .reg_wr_strb   (reg_wr_strb),
      .reg_wr_err    (reg_wr_err),
      .reg_rd_addr   (reg_rd_addr),
      .reg_rd_data   (reg_rd_data),
      .reg_rd_err    (reg_rd_err)
  );

  // one reset at the start
  reg first = 1'b1;

  always @(posedge clk) begin
    first <= 1'b0;
  end

  // master rules: valid held until ready, response ready after a bounded stall
  reg aw_wait;
  reg w_wait;
  reg ar_wait;
  reg [1:0] b_stall;
  reg [1:0] r_stall;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_wait <= 1'b0;
      w_wait <= 1'b0;
      ar_wait <= 1'b0;
      b_stall <= 2'd0;
      r_stall <= 2'd0;
    end else begin
      aw_wait <= s_axil_awvalid && !s_axil_awready;
      w_wait <= s_axil_wvalid && !s_axil_wready;
      ar_wait <= s_axil_arvalid && !s_axil_arready;
      b_stall <= (s_axil_bvalid && !s_axil_bready) ? b_stall + 2'd1 : 2'd0;
      r_stall <= (s_axil_rvalid && !s_axil_rready) ? r_stall + 2'd1 : 2'd0;
    end
  end

  always @* begin
    assume (first ? !rst_n : rst_n);
    if (aw_wait) assume (s_axil_awvalid);
    if (w_wait) assume (s_axil_wvalid);
    if (ar_wait) assume (s_axil_arvalid);
    if (b_stall == 2'd2) assume (s_axil_bready);
    if (r_stall == 2'd2) assume (s_axil_rready);
  end

  // requests taken and answers given
  wire aw_take = s_axil_awvalid && s_axil_awready;
  wire w_take = s_axil_wvalid && s_axil_wready;
  wire ar_take = s_axil_arvalid && s_axil_arready;
  wire b_give = s_axil_bvalid && s_axil_bready;
  wire r_give = s_axil_rvalid && s_axil_rready;
  reg [2:0] aw_open;
  reg [2:0] w_open;
  reg [2:0] ar_open;
  reg [2:0] executed;
  reg [3:0] write_age;
  reg [3:0] read_age;
  reg b_due;
  reg r_due;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_open <= 3'd0;
      w_open <= 3'd0;
      ar_open <= 3'd0;
      executed <= 3'd0;
      write_age <= 4'd0;
      read_age <= 4'd0;
      b_due <= 1'b0;
      r_due <= 1'b0;
    end else begin
      aw_open <= aw_open + aw_take - b_give;
      w_open <= w_open + w_take - b_give;
      ar_open <= ar_open + ar_take - r_give;
      executed <= executed + reg_wr_en - b_give;
      write_age <= (aw_open != 3'd0 && w_open != 3'd0 && !b_give) ? write_age + 4'd1 : 4'd0;
      read_age <= (ar_open != 3'd0 && !r_give) ? read_age + 4'd1 : 4'd0;
      b_due <= aw_open != 3'd0 && w_open != 3'd0 && !s_axil_bvalid;
      r_due <= ar_open != 3'd0 && !s_axil_rvalid;
    end
  end

  always @* begin
    if (rst_n && !first) begin
      assert (aw_open <= 3'd2 && w_open <= 3'd2 && ar_open <= 3'd2);
      assert (!s_axil_bvalid || (aw_open != 3'd0 && w_open != 3'd0));
      assert (!s_axil_rvalid || ar_open != 3'd0);
      assert (executed <= 3'd1);
      assert (!reg_wr_en || executed == 3'd0);
      assert (!s_axil_bvalid || executed == 3'd1);
      assert (!b_due || s_axil_bvalid);
      assert (!r_due || s_axil_rvalid);
      assert (write_age <= RESPONSE_MAX);
      assert (read_age <= RESPONSE_MAX);
      assert (!s_axil_bvalid || s_axil_bresp == 2'b00 || s_axil_bresp == 2'b10);
      assert (!s_axil_rvalid || s_axil_rresp == 2'b00 || s_axil_rresp == 2'b10);
    end
  end

  always @* begin
    if (rst_n && !first) begin
      cover (b_give && write_age == 4'd1);
      cover (r_give && s_axil_rresp == 2'b10);
    end
  end

endmodule
