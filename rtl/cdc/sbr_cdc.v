`include "sbr_defs.vh"

module sbr_cdc #(
    parameter P = 8
) (
    input clk,
    input rst_n,

    // input stream
    input fe_valid,
    input [2*P*`SBR_SW-1:0] fe_xi,
    input [2*P*`SBR_SW-1:0] fe_xq,
    input [2*P*`SBR_SW-1:0] fe_yi,
    input [2*P*`SBR_SW-1:0] fe_yq,

    // coefficient bank write and swap
    input cdg_wr_en,
    input [7:0] cdg_wr_addr,
    input [`SBR_CW-1:0] cdg_wr_re,
    input [`SBR_CW-1:0] cdg_wr_im,
    input cdg_swap_req,
    output cdc_active_bank,
    output cdc_swap_ack,

    // output stream
    output cdc_valid,
    output [2*P*`SBR_SW-1:0] cdc_xi,
    output [2*P*`SBR_SW-1:0] cdc_xq,
    output [2*P*`SBR_SW-1:0] cdc_yi,
    output [2*P*`SBR_SW-1:0] cdc_yq,
    output cdc_bank
);

  localparam SW = `SBR_SW;
  localparam T = 64 / P;
  localparam L = 4 * P;
  localparam WORD = 2 * P;
  localparam PHW = (T > 1) ? $clog2(T) : 1;
  localparam DW = 18;
  localparam FRAC = 6;
  localparam MUL_LATENCY = 5;
  localparam PHASE_WRAP = 256 * T;

  // feed lead over the block start, and transform latency
  localparam LEAD = (32 + P - 1) / P + 1;
  localparam XFORM_LATENCY = T - 1 + 8 * MUL_LATENCY;

  function integer emit_offset;
    input integer words;
    integer u;
    integer lag;
    begin
      emit_offset = 0;
      for (u = 0; u < words; u = u + 1) begin
        lag = (64 + WORD * u) / L - u;
        if (lag > emit_offset) begin
          emit_offset = lag;
        end
      end
    end
  endfunction

  localparam EMIT = emit_offset(T);

  // phases at cycle 0
  localparam FEED_PHASE0 = (PHASE_WRAP - LEAD) % T;
  localparam FFT_PHASE0 = (PHASE_WRAP - LEAD - 1) % T;
  localparam READ_PHASE0 = (PHASE_WRAP - LEAD - XFORM_LATENCY) % T;
  localparam IFFT_PHASE0 = (PHASE_WRAP - LEAD - 1 - XFORM_LATENCY - MUL_LATENCY) % T;
  localparam UNLOAD_PHASE0 = (PHASE_WRAP - LEAD - 1 - 2 * XFORM_LATENCY - MUL_LATENCY) % T;

  // delays from the feed cycle
  localparam READ_DELAY = XFORM_LATENCY;
  localparam OUT_DELAY = 1 + 2 * XFORM_LATENCY + MUL_LATENCY + EMIT;
  localparam ACK_DELAY = T + 8 * MUL_LATENCY;
  localparam RUN_NEED = LEAD + T - 1 + (T + 1) / 2;
  localparam RUNW = $clog2(RUN_NEED + 1);
  localparam LAST_PHASE = T - 1;

  // feed phase
  wire [PHW-1:0] feed_phase;
  wire [PHW-1:0] read_phase;

  // At P = 64 the phases are constant. A register written only in its reset branch is read by
  // read_slang as undefined, and synthesis then removed the bank swap and the valid logic.
  generate
    if (T > 1) begin : g_phase
      reg [PHW-1:0] feed_count;
      reg [PHW-1:0] read_count;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          feed_count <= FEED_PHASE0[PHW-1:0];
          read_count <= READ_PHASE0[PHW-1:0];
        end else begin
          feed_count <= feed_count + 1'b1;
          read_count <= read_count + 1'b1;
        end
      end

      assign feed_phase = feed_count;
      assign read_phase = read_count;
    end else begin : g_single
      assign feed_phase = {PHW{1'b0}};
      assign read_phase = {PHW{1'b0}};
    end
  endgenerate

  wire block_last = (feed_phase == LAST_PHASE[PHW-1:0]);

  // bank swap at the block boundary
  reg active_bank;
  reg bank_loaded;
  reg swap_pending;
  reg [ACK_DELAY-1:0] ack_line;

  wire swap_now = block_last && (swap_pending || cdg_swap_req);

  // the banks have no reset, so blocks fed before the first swap are marked invalid
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_bank <= 1'b0;
      bank_loaded <= 1'b0;
      swap_pending <= 1'b0;
      ack_line <= {ACK_DELAY{1'b0}};
    end else begin
      if (swap_now) begin
        active_bank  <= ~active_bank;
        bank_loaded  <= 1'b1;
        swap_pending <= 1'b0;
      end else if (cdg_swap_req) begin
        swap_pending <= 1'b1;
      end
      ack_line <= {ack_line[ACK_DELAY-2:0], swap_now};
    end
  end

  assign cdc_active_bank = active_bank;
  assign cdc_swap_ack = ack_line[ACK_DELAY-1];

  // input run length and block valid
  reg [RUNW-1:0] run;
  reg block_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run <= {RUNW{1'b0}};
      block_valid <= 1'b0;
    end else begin
      if (!fe_valid) begin
        run <= {RUNW{1'b0}};
      end else if (run != RUN_NEED[RUNW-1:0]) begin
        run <= run + 1'b1;
      end
      if (block_last) begin
        block_valid <= bank_loaded && (run == RUN_NEED[RUNW-1:0]);
      end
    end
  end

  // bank tag and valid travel with the block
  reg [OUT_DELAY-1:0] tag_line;
  reg [OUT_DELAY-T-1:0] valid_line;
  reg out_valid;
  reg out_bank;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_line   <= {OUT_DELAY{1'b0}};
      valid_line <= {(OUT_DELAY - T) {1'b0}};
      out_valid  <= 1'b0;
      out_bank   <= 1'b0;
    end else begin
      tag_line   <= {tag_line[OUT_DELAY-2:0], active_bank};
      valid_line <= {valid_line[OUT_DELAY-T-2:0], block_valid};
      out_valid  <= valid_line[OUT_DELAY-T-1];
      out_bank   <= tag_line[OUT_DELAY-1];
    end
  end

  wire read_bank = tag_line[READ_DELAY-1];

  assign cdc_valid = out_valid;
  assign cdc_bank  = out_bank;

  // coefficient banks
  wire [2*`SBR_CW*L-1:0] coef;

  sbr_cdc_bank #(
      .P(P)
  ) u_bank (
      .clk(clk),
      .active_bank(active_bank),
      .wr_en(cdg_wr_en),
      .wr_addr(cdg_wr_addr),
      .wr_re(cdg_wr_re),
      .wr_im(cdg_wr_im),
      .read_bank(read_bank),
      .read_phase(read_phase),
      .coef(coef)
  );

  // polarization paths
  wire [2*P*SW-1:0] lane_in_i [0:1];
  wire [2*P*SW-1:0] lane_in_q [0:1];
  wire [2*P*SW-1:0] lane_out_i[0:1];
  wire [2*P*SW-1:0] lane_out_q[0:1];

  assign lane_in_i[0] = fe_xi;
  assign lane_in_q[0] = fe_xq;
  assign lane_in_i[1] = fe_yi;
  assign lane_in_q[1] = fe_yq;

  genvar pol;
  generate
    for (pol = 0; pol < 2; pol = pol + 1) begin : g_pol
      wire [2*DW*L-1:0] time_in;
      wire [2*DW*L-1:0] spectrum;
      wire [2*DW*L-1:0] weighted;
      wire [2*SW*L-1:0] time_out;

      sbr_cdc_feed #(
          .P(P),
          .DW(DW),
          .FRAC(FRAC)
      ) u_feed (
          .clk(clk),
          .in_i(lane_in_i[pol]),
          .in_q(lane_in_q[pol]),
          .phase(feed_phase),
          .x(time_in)
      );

      sbr_cdc_xform #(
          .P(P),
          .INVERSE(0),
          .PHASE0(FFT_PHASE0),
          .DW(DW),
          .FRAC(FRAC),
          .OUTW(DW)
      ) u_fft (
          .clk(clk),
          .rst_n(rst_n),
          .x(time_in),
          .y(spectrum)
      );

      sbr_cdc_binmul #(
          .P (P),
          .DW(DW)
      ) u_binmul (
          .clk(clk),
          .x(spectrum),
          .coef(coef),
          .y(weighted)
      );

      sbr_cdc_xform #(
          .P(P),
          .INVERSE(1),
          .PHASE0(IFFT_PHASE0),
          .DW(DW),
          .FRAC(FRAC),
          .OUTW(SW)
      ) u_ifft (
          .clk(clk),
          .rst_n(rst_n),
          .x(weighted),
          .y(time_out)
      );

      sbr_cdc_unload #(
          .P(P),
          .PHASE0(UNLOAD_PHASE0),
          .EMIT(EMIT)
      ) u_unload (
          .clk(clk),
          .rst_n(rst_n),
          .y(time_out),
          .out_i(lane_out_i[pol]),
          .out_q(lane_out_q[pol])
      );
    end
  endgenerate

  assign cdc_xi = lane_out_i[0];
  assign cdc_xq = lane_out_q[0];
  assign cdc_yi = lane_out_i[1];
  assign cdc_yq = lane_out_q[1];

endmodule
