  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // equalizer and adaptation in a closed loop
  logic tr_valid = 1'b0;
  logic [31:0] tr_index = 32'd0;
  logic [NS*10-1:0] tr_xi = '0, tr_xq = '0, tr_yi = '0, tr_yq = '0;
  logic [1:0] mode = 2'd0;
  logic init = 1'b0;
  logic track = 1'b0;
  logic swap_ack = 1'b0;
  logic cmt_now = 1'b0;
  logic [5:0] cmt_ntaps = 6'(NTAPS);
  logic [3:0] cmt_mu = 4'd8;
  logic [3:0] cmt_mu_track = 4'd10;
  logic cmt_mod = 1'b0;
  logic [15:0] div_thresh = 16'h4000;
  logic align_req = 1'b0;
  logic [3:0] align_skew = 4'd0;
  wire align_ack;
  wire [31:0] align_index;
  wire [TAPSW-1:0] taps;
  wire taps_load;
  wire eq_valid;
  wire [31:0] eq_index;
  wire [W*12-1:0] eq_xi, eq_xq, eq_yi, eq_yq;
  wire [7:0] eq_tapset;
  wire eq_cmt_ack, eqa_cmt_ack;
  wire [15:0] err_power;
  wire converged;
  wire [15:0] rollback_count, sing_count;
  wire evt_diverge, evt_sing;

  sbr_eq #(
      .P(P),
      .NTAPS(NTAPS)
  ) u_eq (
      .clk(clk),
      .rst_n(rst_n),
      .tr_valid(tr_valid),
      .tr_index(tr_index),
      .tr_xi(tr_xi),
      .tr_xq(tr_xq),
      .tr_yi(tr_yi),
      .tr_yq(tr_yq),
      .eqa_taps(taps),
      .eqa_taps_load(taps_load),
      .grid_valid(1'b0),
      .grid_start(32'd0),
      .grid_frame(16'd0),
      .cmt_valid(1'b0),
      .cmt_now(cmt_now),
      .cmt_frame(16'd0),
      .cmt_ntaps(cmt_ntaps),
      .eq_cmt_ack(eq_cmt_ack),
      .eq_valid(eq_valid),
      .eq_index(eq_index),
      .eq_xi(eq_xi),
      .eq_xq(eq_xq),
      .eq_yi(eq_yi),
      .eq_yq(eq_yq),
      .eq_tapset(eq_tapset)
  );

  sbr_eqa #(
      .P(P),
      .NTAPS(NTAPS)
  ) u_eqa (
      .clk(clk),
      .rst_n(rst_n),
      .tr_valid(tr_valid),
      .tr_index(tr_index),
      .tr_xi(tr_xi),
      .tr_xq(tr_xq),
      .tr_yi(tr_yi),
      .tr_yq(tr_yq),
      .eq_valid(eq_valid),
      .eq_index(eq_index),
      .eq_xi(eq_xi),
      .eq_xq(eq_xq),
      .eq_yi(eq_yi),
      .eq_yq(eq_yq),
      .cpr_fb_valid(1'b0),
      .cpr_fb_index(32'd0),
      .cpr_fb_xi('0),
      .cpr_fb_xq('0),
      .cpr_fb_yi('0),
      .cpr_fb_yq('0),
      .cdc_swap_ack(swap_ack),
      .seq_eqa_mode(mode),
      .seq_eqa_init(init),
      .seq_eqa_track(track),
      .ctl_eqa_div_thresh(div_thresh),
      .grid_valid(1'b0),
      .grid_start(32'd0),
      .grid_frame(16'd0),
      .cmt_valid(1'b0),
      .cmt_now(cmt_now),
      .cmt_frame(16'd0),
      .cmt_ntaps(cmt_ntaps),
      .cmt_mu(cmt_mu),
      .cmt_mu_track(cmt_mu_track),
      .cmt_mod(cmt_mod),
      .eqa_cmt_ack(eqa_cmt_ack),
      .eqa_taps(taps),
      .eqa_taps_load(taps_load),
      .eqa_sts_err_power(err_power),
      .eqa_sts_converged(converged),
      .eqa_sts_rollback_count(rollback_count),
      .eqa_sts_sing_count(sing_count),
      .eqa_evt_diverge(evt_diverge),
      .eqa_evt_sing(evt_sing),
      .fs_align_req(align_req),
      .fs_align_skew(align_skew),
      .eqa_align_ack(align_ack),
      .eqa_align_index(align_index)
  );

  eqa_model_check #(
      .P(P),
      .NTAPS(NTAPS)
  ) u_loop_check (
      .clk(clk),
      .rst_n(rst_n),
      .tr_valid(tr_valid),
      .tr_index(tr_index),
      .tr_xi(tr_xi),
      .tr_xq(tr_xq),
      .tr_yi(tr_yi),
      .tr_yq(tr_yq),
      .eq_valid(eq_valid),
      .eq_index(eq_index),
      .eq_xi(eq_xi),
      .eq_xq(eq_xq),
      .eq_yi(eq_yi),
      .eq_yq(eq_yq),
      .cpr_fb_valid(1'b0),
      .cpr_fb_index(32'd0),
      .cpr_fb_xi('0),
      .cpr_fb_xq('0),
      .cpr_fb_yi('0),
      .cpr_fb_yq('0),
      .cdc_swap_ack(swap_ack),
      .seq_eqa_mode(mode),
      .seq_eqa_init(init),
      .seq_eqa_track(track),
      .ctl_eqa_div_thresh(div_thresh),
      .grid_valid(1'b0),
      .grid_start(32'd0),
      .grid_frame(16'd0),
      .cmt_valid(1'b0),
      .cmt_now(cmt_now),
      .cmt_frame(16'd0),
      .cmt_ntaps(cmt_ntaps),
      .cmt_mu(cmt_mu),
      .cmt_mu_track(cmt_mu_track),
      .cmt_mod(cmt_mod),
      .fs_align_req(align_req),
      .fs_align_skew(align_skew),
      .eqa_cmt_ack(eqa_cmt_ack),
      .eqa_taps(taps),
      .eqa_taps_load(taps_load),
      .eqa_sts_err_power(err_power),
      .eqa_sts_converged(converged),
      .eqa_sts_rollback_count(rollback_count),
      .eqa_sts_sing_count(sing_count),
      .eqa_evt_diverge(evt_diverge),
      .eqa_evt_sing(evt_sing),
      .eqa_align_ack(align_ack),
      .eqa_align_index(align_index)
  );
