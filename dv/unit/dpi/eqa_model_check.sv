`timescale 1ns / 1ps

module eqa_model_check #(
    parameter P = 8,
    parameter NTAPS = 15
) (
    input logic clk,
    input logic rst_n,
    input logic tr_valid,
    input logic [31:0] tr_index,
    input logic [2*(P+1)*10-1:0] tr_xi,
    input logic [2*(P+1)*10-1:0] tr_xq,
    input logic [2*(P+1)*10-1:0] tr_yi,
    input logic [2*(P+1)*10-1:0] tr_yq,
    input logic eq_valid,
    input logic [31:0] eq_index,
    input logic [(P+1)*12-1:0] eq_xi,
    input logic [(P+1)*12-1:0] eq_xq,
    input logic [(P+1)*12-1:0] eq_yi,
    input logic [(P+1)*12-1:0] eq_yq,
    input logic cpr_fb_valid,
    input logic [31:0] cpr_fb_index,
    input logic [(P+1)*12-1:0] cpr_fb_xi,
    input logic [(P+1)*12-1:0] cpr_fb_xq,
    input logic [(P+1)*12-1:0] cpr_fb_yi,
    input logic [(P+1)*12-1:0] cpr_fb_yq,
    input logic cdc_swap_ack,
    input logic [1:0] seq_eqa_mode,
    input logic seq_eqa_init,
    input logic seq_eqa_track,
    input logic [15:0] ctl_eqa_div_thresh,
    input logic grid_valid,
    input logic [31:0] grid_start,
    input logic [15:0] grid_frame,
    input logic cmt_valid,
    input logic cmt_now,
    input logic [15:0] cmt_frame,
    input logic [5:0] cmt_ntaps,
    input logic [3:0] cmt_mu,
    input logic [3:0] cmt_mu_track,
    input logic cmt_mod,
    input logic fs_align_req,
    input logic [3:0] fs_align_skew,
    input logic [15:0] ctl_cd_target = 16'd0,
    input logic eqa_cmt_ack,
    input logic [4*NTAPS*20-1:0] eqa_taps,
    input logic eqa_taps_load,
    input logic [15:0] eqa_sts_err_power,
    input logic eqa_sts_converged,
    input logic [15:0] eqa_sts_rollback_count,
    input logic [15:0] eqa_sts_sing_count,
    input logic eqa_evt_diverge,
    input logic eqa_evt_sing,
    input logic eqa_align_ack,
    input logic [31:0] eqa_align_index
);

  localparam W = P + 1;

  import "DPI-C" function int eqa_dpi_new(input int p, input int ntaps);
  import "DPI-C" function void eqa_dpi_reset(input int h);
  import "DPI-C" function void eqa_dpi_present(input int h, input int init);
  import "DPI-C" function int eqa_dpi_taps_load(input int h);
  import "DPI-C" function int eqa_dpi_tap(input int h, input int filter, input int tap, input int part);
  import "DPI-C" function int eqa_dpi_commit_ack(input int h);
  import "DPI-C" function int eqa_dpi_err_power(input int h);
  import "DPI-C" function int eqa_dpi_converged(input int h);
  import "DPI-C" function int eqa_dpi_rollback_count(input int h);
  import "DPI-C" function int eqa_dpi_diverge(input int h);
  import "DPI-C" function int eqa_dpi_sing_count(input int h);
  import "DPI-C" function int eqa_dpi_sing(input int h);
  import "DPI-C" function int eqa_dpi_align_ack(input int h);
  import "DPI-C" function int eqa_dpi_align_index(input int h);
  import "DPI-C" function void eqa_dpi_tr(input int h, input int valid, input int index);
  import "DPI-C" function void eqa_dpi_tr_sample(input int h, input int lane, input int k, input int value);
  import "DPI-C" function void eqa_dpi_beat(input int h, input int feedback, input int valid, input int index);
  import "DPI-C" function void eqa_dpi_beat_symbol(input int h, input int feedback, input int lane, input int m,
                                                   input int value);
  import "DPI-C" function void eqa_dpi_grid(input int h, input int valid, input int start, input int frame);
  import "DPI-C" function void eqa_dpi_commit(input int h, input int valid, input int now, input int frame,
                                              input int ntaps, input int mu, input int mu_track, input int mod);
  import "DPI-C" function void eqa_dpi_clock(input int h, input int mode, input int init, input int track,
                                             input int swap_ack, input int div_thresh, input int align_req,
                                             input int align_skew, input int cd_target);

  int handle;
  longint cycle = 0;
  longint loads_checked = 0;

  task automatic fail(input string what, input int expected, input int seen);
    $display("MISMATCH %m cycle %0d: %s expected %0d seen %0d", cycle, what, expected, seen);
    $fatal(1, "TEST FAILED");
  endtask

  task automatic check_outputs();
    eqa_dpi_present(handle, int'(seq_eqa_init));
    if (int'(eqa_evt_diverge) != eqa_dpi_diverge(handle)) fail("eqa_evt_diverge", eqa_dpi_diverge(handle), eqa_evt_diverge);
    if (int'(eqa_evt_sing) != eqa_dpi_sing(handle)) fail("eqa_evt_sing", eqa_dpi_sing(handle), eqa_evt_sing);
    if (int'(eqa_taps_load) != eqa_dpi_taps_load(handle)) fail("eqa_taps_load", eqa_dpi_taps_load(handle), eqa_taps_load);
    if (eqa_taps_load) begin
      for (int f = 0; f < 4; f++)
        for (int t = 0; t < NTAPS; t++)
          for (int part = 0; part < 2; part++) begin
            int seen;
            seen = int'($signed(eqa_taps[10*(2*(f*NTAPS+t)+part)+:10]));
            if (seen != eqa_dpi_tap(handle, f, t, part))
              fail($sformatf("filter %0d tap %0d part %0d", f, t, part), eqa_dpi_tap(handle, f, t, part), seen);
          end
      loads_checked++;
    end
    if (int'(eqa_cmt_ack) != eqa_dpi_commit_ack(handle)) fail("eqa_cmt_ack", eqa_dpi_commit_ack(handle), eqa_cmt_ack);
    if (int'(eqa_sts_err_power) != eqa_dpi_err_power(handle))
      fail("eqa_sts_err_power", eqa_dpi_err_power(handle), eqa_sts_err_power);
    if (int'(eqa_sts_converged) != eqa_dpi_converged(handle))
      fail("eqa_sts_converged", eqa_dpi_converged(handle), eqa_sts_converged);
    if (int'(eqa_sts_rollback_count) != eqa_dpi_rollback_count(handle))
      fail("eqa_sts_rollback_count", eqa_dpi_rollback_count(handle), eqa_sts_rollback_count);
    if (int'(eqa_sts_sing_count) != eqa_dpi_sing_count(handle))
      fail("eqa_sts_sing_count", eqa_dpi_sing_count(handle), eqa_sts_sing_count);
    if (int'(eqa_align_ack) != eqa_dpi_align_ack(handle)) fail("eqa_align_ack", eqa_dpi_align_ack(handle), eqa_align_ack);
    if (eqa_align_ack && eqa_align_index != 32'(eqa_dpi_align_index(handle)))
      fail("eqa_align_index", eqa_dpi_align_index(handle), eqa_align_index);
  endtask

  task automatic clock_model();
    eqa_dpi_tr(handle, int'(tr_valid), int'(tr_index));
    if (tr_valid)
      for (int k = 0; k < 2 * W; k++) begin
        eqa_dpi_tr_sample(handle, 0, k, int'($signed(tr_xi[10*k+:10])));
        eqa_dpi_tr_sample(handle, 1, k, int'($signed(tr_xq[10*k+:10])));
        eqa_dpi_tr_sample(handle, 2, k, int'($signed(tr_yi[10*k+:10])));
        eqa_dpi_tr_sample(handle, 3, k, int'($signed(tr_yq[10*k+:10])));
      end
    eqa_dpi_beat(handle, 0, int'(eq_valid), int'(eq_index));
    if (eq_valid)
      for (int m = 0; m < W; m++) begin
        eqa_dpi_beat_symbol(handle, 0, 0, m, int'($signed(eq_xi[12*m+:12])));
        eqa_dpi_beat_symbol(handle, 0, 1, m, int'($signed(eq_xq[12*m+:12])));
        eqa_dpi_beat_symbol(handle, 0, 2, m, int'($signed(eq_yi[12*m+:12])));
        eqa_dpi_beat_symbol(handle, 0, 3, m, int'($signed(eq_yq[12*m+:12])));
      end
    eqa_dpi_beat(handle, 1, int'(cpr_fb_valid), int'(cpr_fb_index));
    if (cpr_fb_valid)
      for (int m = 0; m < W; m++) begin
        eqa_dpi_beat_symbol(handle, 1, 0, m, int'($signed(cpr_fb_xi[12*m+:12])));
        eqa_dpi_beat_symbol(handle, 1, 1, m, int'($signed(cpr_fb_xq[12*m+:12])));
        eqa_dpi_beat_symbol(handle, 1, 2, m, int'($signed(cpr_fb_yi[12*m+:12])));
        eqa_dpi_beat_symbol(handle, 1, 3, m, int'($signed(cpr_fb_yq[12*m+:12])));
      end
    eqa_dpi_grid(handle, int'(grid_valid), int'(grid_start), int'(grid_frame));
    eqa_dpi_commit(handle, int'(cmt_valid), int'(cmt_now), int'(cmt_frame), int'(cmt_ntaps), int'(cmt_mu),
                   int'(cmt_mu_track), int'(cmt_mod));
    eqa_dpi_clock(handle, int'(seq_eqa_mode), int'(seq_eqa_init), int'(seq_eqa_track), int'(cdc_swap_ack),
                  int'(ctl_eqa_div_thresh), int'(fs_align_req), int'(fs_align_skew), int'($signed(ctl_cd_target)));
  endtask

  initial handle = eqa_dpi_new(P, NTAPS);

  // the model is held in reset for every edge that finds the design in reset
  always @(posedge clk) begin
    if (!rst_n) begin
      eqa_dpi_reset(handle);
      cycle = 0;
    end else begin
      check_outputs();
      clock_model();
      cycle++;
    end
  end

endmodule
