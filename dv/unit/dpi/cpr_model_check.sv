`timescale 1ns / 1ps
`include "sbr_defs.vh"

module cpr_model_check #(
    parameter P = 8
) (
    input logic clk,
    input logic rst_n,
    input logic foe_valid,
    input logic [31:0] foe_index,
    input logic [(P+1)*`SBR_YW-1:0] foe_xi,
    input logic [(P+1)*`SBR_YW-1:0] foe_xq,
    input logic [(P+1)*`SBR_YW-1:0] foe_yi,
    input logic [(P+1)*`SBR_YW-1:0] foe_yq,
    input logic [(P+1)*`SBR_PHW-1:0] foe_phase,
    input logic grid_valid,
    input logic grid_load,
    input logic [31:0] grid_start,
    input logic [15:0] grid_frame,
    input logic grid_swap,
    input logic grid_conj,
    input logic [1:0] grid_quad_x,
    input logic [1:0] grid_quad_y,
    input logic cmt_valid,
    input logic cmt_now,
    input logic [15:0] cmt_frame,
    input logic cmt_mod,
    input logic seq_cpr_en,
    input logic [2:0] ctl_cpr_slip_n,
    input logic cpr_cmt_ack,
    input logic cpr_valid,
    input logic [31:0] cpr_index,
    input logic [(P+1)*`SBR_YW-1:0] cpr_xi,
    input logic [(P+1)*`SBR_YW-1:0] cpr_xq,
    input logic [(P+1)*`SBR_YW-1:0] cpr_yi,
    input logic [(P+1)*`SBR_YW-1:0] cpr_yq,
    input logic cpr_fb_valid,
    input logic [31:0] cpr_fb_index,
    input logic [(P+1)*`SBR_YW-1:0] cpr_fb_xi,
    input logic [(P+1)*`SBR_YW-1:0] cpr_fb_xq,
    input logic [(P+1)*`SBR_YW-1:0] cpr_fb_yi,
    input logic [(P+1)*`SBR_YW-1:0] cpr_fb_yq,
    input logic cpr_phase_valid,
    input logic [`SBR_PHW-1:0] cpr_phase_x,
    input logic [`SBR_PHW-1:0] cpr_phase_y,
    input logic cpr_sts_lock,
    input logic [15:0] cpr_sts_slip_count,
    input logic cpr_evt_slip
);

  localparam W = P + 1;
  localparam YW = `SBR_YW;
  localparam PHW = `SBR_PHW;

  import "DPI-C" function void cpr_dpi_new(input int p);
  import "DPI-C" function void cpr_dpi_reset();
  import "DPI-C" function void cpr_dpi_present();
  import "DPI-C" function int cpr_dpi_valid(input int feedback);
  import "DPI-C" function int cpr_dpi_index(input int feedback);
  import "DPI-C" function int cpr_dpi_symbol(input int feedback, input int lane, input int m);
  import "DPI-C" function int cpr_dpi_phase_valid();
  import "DPI-C" function int cpr_dpi_phase(input int pol);
  import "DPI-C" function int cpr_dpi_lock();
  import "DPI-C" function int cpr_dpi_slip_count();
  import "DPI-C" function int cpr_dpi_slip_event();
  import "DPI-C" function int cpr_dpi_commit_ack();
  import "DPI-C" function void cpr_dpi_input(input int lane, input int m, input int value);
  import "DPI-C" function void cpr_dpi_input_phase(input int m, input int value);
  import "DPI-C" function void cpr_dpi_grid(input int valid, input int load, input int start, input int frame,
                                            input int swap, input int conj, input int quad_x, input int quad_y);
  import "DPI-C" function void cpr_dpi_commit(input int valid, input int now, input int frame, input int mod);
  import "DPI-C" function void cpr_dpi_clock(input int valid, input int index, input int enable, input int slip_n);

  longint cycle = 0;
  int errors = 0;
  int beats_checked = 0;
  int reports_checked = 0;

  function automatic int lane(input [W*YW-1:0] bus, int m);
    return int'($signed(bus[m*YW+:YW]));
  endfunction

  // mismatches are counted, so that a run shows the first few of them
  task automatic fail(string what);
    $display("MISMATCH %m cycle %0d: %s", cycle, what);
    errors++;
    if (errors > 10) $fatal(1, "too many mismatches");
  endtask

  task automatic check_beat(input string name, input int feedback, input logic valid, input logic [31:0] index,
                            input logic [W*YW-1:0] xi, input logic [W*YW-1:0] xq, input logic [W*YW-1:0] yi,
                            input logic [W*YW-1:0] yq);
    int seen[4];
    if (valid !== 1'(cpr_dpi_valid(feedback))) begin
      fail($sformatf("%s valid expected %0d seen %0d", name, cpr_dpi_valid(feedback), valid));
      return;
    end
    if (!valid) return;
    if (index != 32'(cpr_dpi_index(feedback)))
      fail($sformatf("%s index expected %0d seen %0d", name, cpr_dpi_index(feedback), index));
    for (int m = 0; m < W; m++) begin
      seen[0] = lane(xi, m);
      seen[1] = lane(xq, m);
      seen[2] = lane(yi, m);
      seen[3] = lane(yq, m);
      for (int l = 0; l < 4; l++)
        if (seen[l] != cpr_dpi_symbol(feedback, l, m))
          fail($sformatf("%s index %0d lane %0d component %0d expected %0d seen %0d", name, index, m, l,
                         cpr_dpi_symbol(feedback, l, m), seen[l]));
    end
  endtask

  task automatic check_outputs();
    cpr_dpi_present();
    if (cpr_sts_lock !== 1'(cpr_dpi_lock())) fail($sformatf("lock expected %0d seen %0d", cpr_dpi_lock(), cpr_sts_lock));
    if (cpr_sts_slip_count != 16'(cpr_dpi_slip_count()))
      fail($sformatf("slip count expected %0d seen %0d", cpr_dpi_slip_count(), cpr_sts_slip_count));
    if (cpr_evt_slip !== 1'(cpr_dpi_slip_event()))
      fail($sformatf("slip event expected %0d seen %0d", cpr_dpi_slip_event(), cpr_evt_slip));
    if (cpr_cmt_ack !== 1'(cpr_dpi_commit_ack()))
      fail($sformatf("commit ack expected %0d seen %0d", cpr_dpi_commit_ack(), cpr_cmt_ack));
    if (cpr_phase_valid !== 1'(cpr_dpi_phase_valid())) begin
      fail($sformatf("phase report valid expected %0d seen %0d", cpr_dpi_phase_valid(), cpr_phase_valid));
    end else if (cpr_phase_valid) begin
      reports_checked++;
      if (cpr_phase_x != 16'(cpr_dpi_phase(0)) || cpr_phase_y != 16'(cpr_dpi_phase(1)))
        fail($sformatf("phase report expected (%0d,%0d) seen (%0d,%0d)", cpr_dpi_phase(0), cpr_dpi_phase(1),
                       cpr_phase_x, cpr_phase_y));
    end
    check_beat("decision beat", 1, cpr_fb_valid, cpr_fb_index, cpr_fb_xi, cpr_fb_xq, cpr_fb_yi, cpr_fb_yq);
    check_beat("output beat", 0, cpr_valid, cpr_index, cpr_xi, cpr_xq, cpr_yi, cpr_yq);
    if (cpr_valid) beats_checked++;
  endtask

  task automatic clock_model();
    if (foe_valid)
      for (int m = 0; m < W; m++) begin
        cpr_dpi_input(0, m, lane(foe_xi, m));
        cpr_dpi_input(1, m, lane(foe_xq, m));
        cpr_dpi_input(2, m, lane(foe_yi, m));
        cpr_dpi_input(3, m, lane(foe_yq, m));
        cpr_dpi_input_phase(m, int'(foe_phase[m*PHW+:PHW]));
      end
    cpr_dpi_grid(int'(grid_valid), int'(grid_load), int'(grid_start), int'(grid_frame), int'(grid_swap),
                 int'(grid_conj), int'(grid_quad_x), int'(grid_quad_y));
    cpr_dpi_commit(int'(cmt_valid), int'(cmt_now), int'(cmt_frame), int'(cmt_mod));
    cpr_dpi_clock(int'(foe_valid), int'(foe_index), int'(seq_cpr_en), int'(ctl_cpr_slip_n));
  endtask

  initial cpr_dpi_new(P);

  // the model is held in reset for every edge that finds the design in reset
  always @(posedge clk) begin
    if (!rst_n) begin
      cpr_dpi_reset();
      cycle = 0;
    end else begin
      check_outputs();
      clock_model();
      cycle++;
    end
  end

endmodule
