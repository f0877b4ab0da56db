// Network engine that turns feature words into per-cavity scores.
module gq_net (
    clk,
    rst_n,
    trig,
    trig_slot,
    trig_valid,
    flt_cav,
    net_trig_recover,
    net_feat_rd,
    net_feat_slot,
    net_feat_cav,
    feat_data,
    net_feat_release,
    cfg_cav_en,
    cfg_touch,
    cfg_deadline,
    max_lat_clr,
    active_bank,
    bank_change,
    bank_req,
    bank_we,
    bank_sel,
    bank_row,
    bank_half,
    bank_wdata,
    net_bank_ack,
    net_bank_err,
    net_bank_rdata,
    wk_start,
    wk_bank,
    net_wk_done,
    net_wk_crc,
    net_wk_reg_idx,
    wk_reg_data,
    net_dec_vld,
    net_dec_cav,
    net_dec_score,
    net_eval_done,
    net_eval_valid,
    net_eval_latency,
    net_boundary,
    net_refill_cnt,
    net_refill_full,
    net_deadline_miss,
    net_max_latency,
    net_sched_fail,
    net_sched_err,
    net_ws_corr,
    net_ws_uncorr,
    net_hs_corr,
    net_hs_uncorr,
    net_init_done,
    net_feat_vld,
    net_feat_use_cav,
    net_feat_use
);

  parameter N_CAV = 8;
  parameter N_CH = 32;
  parameter N_LAYERS = 6;

  /* verilator lint_off UNUSEDPARAM */  // shared constants, most are not used here
  `include "gq_defs.vh"
  `include "gq_derived.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam TAG_W = GQ_LAYER_W + CAV_W;
  localparam GRP_W = 2;
  localparam IDX_W = 7;
  localparam RQ_W = GQ_RQ_LANES * GQ_ACT_W;

  input wire clk;
  input wire rst_n;
  input wire trig;
  input wire trig_slot;
  input wire [N_CAV-1:0] trig_valid;
  input wire [N_CAV-1:0] flt_cav;
  input wire net_trig_recover;
  output wire net_feat_rd;
  output wire net_feat_slot;
  output wire [CAV_W-1:0] net_feat_cav;
  input wire [GQ_FEAT_W-1:0] feat_data;
  output wire net_feat_release;
  input wire [N_CAV-1:0] cfg_cav_en;
  input wire [N_CAV-1:0] cfg_touch;
  input wire [GQ_LIMIT_W-1:0] cfg_deadline;
  input wire max_lat_clr;
  input wire active_bank;
  input wire bank_change;
  input wire bank_req;
  input wire bank_we;
  input wire bank_sel;
  input wire [GQ_ROW_ADDR_W-1:0] bank_row;
  input wire bank_half;
  input wire [GQ_WORD_W-1:0] bank_wdata;
  output wire net_bank_ack;
  output wire net_bank_err;
  output wire [GQ_WORD_W-1:0] net_bank_rdata;
  input wire wk_start;
  input wire wk_bank;
  output wire net_wk_done;
  output wire [31:0] net_wk_crc;
  output wire [CRC_REG_W-1:0] net_wk_reg_idx;
  input wire [31:0] wk_reg_data;
  output wire net_dec_vld;
  output wire [CAV_W-1:0] net_dec_cav;
  output wire [GQ_SCORE_W-1:0] net_dec_score;
  output wire net_eval_done;
  output wire [N_CAV-1:0] net_eval_valid;
  output wire [GQ_LATENCY_W-1:0] net_eval_latency;
  output wire net_boundary;
  output wire [N_CAV*REFILL_W-1:0] net_refill_cnt;
  output wire [N_CAV-1:0] net_refill_full;
  output wire net_deadline_miss;
  output wire [GQ_LATENCY_W-1:0] net_max_latency;
  output wire net_sched_fail;
  output wire net_sched_err;
  output wire net_ws_corr;
  output wire net_ws_uncorr;
  output wire net_hs_corr;
  output wire net_hs_uncorr;
  output wire net_init_done;
  output wire net_feat_vld;
  output wire [CAV_W-1:0] net_feat_use_cav;
  output wire [GQ_FEAT_W-1:0] net_feat_use;

  // WEIGHT STORE TO REGISTER SET
  wire                        sq_ld_start;
  wire [      GQ_LAYER_W-1:0] sq_ld_layer;
  wire                        sq_wt_flip;
  wire                        ws_ld_busy;
  wire                        ws_row_vld;
  wire [      GQ_LAYER_W-1:0] ws_row_layer;
  wire [           IDX_W-1:0] ws_row_idx;
  wire [        GQ_ROW_W-1:0] ws_row_data;
  wire                        ws_init_done;

  // REGISTER SET OUTPUTS
  wire [      GQ_SLICE_W-1:0] wr_slice;
  wire [   N_CH*GQ_ACC_W-1:0] wr_bias;
  wire [  N_CH*GQ_MULT_W-1:0] wr_mult;
  wire [N_CH*GQ_QSHIFT_W-1:0] wr_shift;
  wire [   N_CH*GQ_ACT_W-1:0] wr_hw;
  wire [        GQ_ACC_W-1:0] wr_hbias;
  wire [       GQ_MULT_W-1:0] wr_hmult;
  wire [     GQ_QSHIFT_W-1:0] wr_hshift;

  // MAC FEED AND RESULTS
  wire                        hs_mac_vld;
  wire                        hs_mac_first;
  wire                        hs_mac_last;
  wire [           TAG_W-1:0] hs_mac_tag;
  wire [      LANE_VEC_W-1:0] hs_mac_act;
  wire                        mc_vld;
  wire [           TAG_W-1:0] mc_tag;
  wire [   N_CH*GQ_ACC_W-1:0] mc_acc;
  wire                        rq_csel;
  wire                        rq_vld;
  wire [           TAG_W-1:0] rq_tag;
  wire [           GRP_W-1:0] rq_grp;
  wire                        rq_last;
  wire [            RQ_W-1:0] rq_data;
  wire                        hd_vld;
  wire [           CAV_W-1:0] hd_cav;
  wire [      GQ_SCORE_W-1:0] hd_score;

  // OUTPUT SCHEDULE
  wire                        os_vld;
  wire [           TAG_W-1:0] os_tag;
  wire [           GRP_W-1:0] os_grp;
  wire                        os_last;
  wire [           N_CAV-1:0] os_restart;

  // SCHEDULE TO HISTORY
  wire                        sq_win;
  wire [      GQ_LAYER_W-1:0] sq_win_layer;
  wire [           CAV_W-1:0] sq_win_cav;
  wire                        sq_slot;
  wire [           N_CAV-1:0] sq_valid;
  wire                        sq_end;
  wire [           N_CAV-1:0] sq_skip;
  wire                        sq_flush;
  wire                        hs_init_done;

  // REFILL RESTARTS
  // A NORM or CAL write marks the evaluations already triggered in the same way
  // as a stream fault, so one that ends after the write restarts the refill.
  wire [           N_CAV-1:0] rf_break;
  wire [           N_CAV-1:0] rf_restart;

  assign rf_break   = flt_cav | cfg_touch;
  assign rf_restart = rf_break | ({N_CAV{sq_end}} & sq_skip) | os_restart;

  // WEIGHT STORE
  gq_wstore #(
      .N_CAV   (N_CAV),
      .N_CH    (N_CH),
      .N_LAYERS(N_LAYERS)
  ) u_wstore (
      .clk          (clk),
      .rst_n        (rst_n),
      .active_bank  (active_bank),
      .bank_req     (bank_req),
      .bank_we      (bank_we),
      .bank_sel     (bank_sel),
      .bank_row     (bank_row),
      .bank_half    (bank_half),
      .bank_wdata   (bank_wdata),
      .ws_bank_ack  (net_bank_ack),
      .ws_bank_err  (net_bank_err),
      .ws_bank_rdata(net_bank_rdata),
      .ld_start     (sq_ld_start),
      .ld_layer     (sq_ld_layer),
      .ws_ld_busy   (ws_ld_busy),
      .ws_row_vld   (ws_row_vld),
      .ws_row_layer (ws_row_layer),
      .ws_row_idx   (ws_row_idx),
      .ws_row_data  (ws_row_data),
      .wk_start     (wk_start),
      .wk_bank      (wk_bank),
      .ws_wk_done   (net_wk_done),
      .ws_wk_crc    (net_wk_crc),
      .ws_wk_reg_idx(net_wk_reg_idx),
      .wk_reg_data  (wk_reg_data),
      .ws_corr      (net_ws_corr),
      .ws_uncorr    (net_ws_uncorr),
      .ws_init_done (ws_init_done)
  );

  // WEIGHT REGISTER SET
  gq_wregs #(
      .N_CAV   (N_CAV),
      .N_CH    (N_CH),
      .N_LAYERS(N_LAYERS)
  ) u_wregs (
      .clk      (clk),
      .rst_n    (rst_n),
      .row_vld  (ws_row_vld),
      .row_layer(ws_row_layer),
      .row_idx  (ws_row_idx),
      .row_data (ws_row_data),
      .wt_flip  (sq_wt_flip),
      .wt_rot   (hs_mac_vld),
      .rq_csel  (rq_csel),
      .wr_slice (wr_slice),
      .wr_bias  (wr_bias),
      .wr_mult  (wr_mult),
      .wr_shift (wr_shift),
      .wr_hw    (wr_hw),
      .wr_hbias (wr_hbias),
      .wr_hmult (wr_hmult),
      .wr_hshift(wr_hshift)
  );

  // MAC ARRAY
  gq_mac_array #(
      .N_CAV   (N_CAV),
      .N_CH    (N_CH),
      .N_LAYERS(N_LAYERS)
  ) u_mac (
      .clk      (clk),
      .rst_n    (rst_n),
      .mac_vld  (hs_mac_vld),
      .mac_first(hs_mac_first),
      .mac_last (hs_mac_last),
      .mac_tag  (hs_mac_tag),
      .mac_act  (hs_mac_act),
      .mac_wt   (wr_slice),
      .mc_vld   (mc_vld),
      .mc_tag   (mc_tag),
      .mc_acc   (mc_acc)
  );

  // REQUANTIZER
  gq_requant #(
      .N_CAV   (N_CAV),
      .N_CH    (N_CH),
      .N_LAYERS(N_LAYERS)
  ) u_requant (
      .clk    (clk),
      .rst_n  (rst_n),
      .acc_vld(mc_vld),
      .acc_tag(mc_tag),
      .acc    (mc_acc),
      .rq_csel(rq_csel),
      .bias   (wr_bias),
      .mult   (wr_mult),
      .shift  (wr_shift),
      .rq_vld (rq_vld),
      .rq_tag (rq_tag),
      .rq_grp (rq_grp),
      .rq_last(rq_last),
      .rq_data(rq_data)
  );

  // OUTPUT SCHEDULE AND TAG CHECK
  // The requantizer tags and the head strobe are only compared with the voted
  // schedule, which drives the head and the activation buffers.
  gq_outsched #(
      .N_CAV   (N_CAV),
      .N_CH    (N_CH),
      .N_LAYERS(N_LAYERS)
  ) u_outsched (
      .clk         (clk),
      .rst_n       (rst_n),
      .sq_win      (sq_win),
      .sq_win_layer(sq_win_layer),
      .sq_win_cav  (sq_win_cav),
      .sq_end      (sq_end),
      .sq_dec_vld  (net_dec_vld),
      .sq_dec_cav  (net_dec_cav),
      .rq_vld      (rq_vld),
      .rq_tag      (rq_tag),
      .rq_grp      (rq_grp),
      .rq_last     (rq_last),
      .hd_vld      (hd_vld),
      .hd_cav      (hd_cav),
      .os_vld      (os_vld),
      .os_tag      (os_tag),
      .os_grp      (os_grp),
      .os_last     (os_last),
      .os_fail     (net_sched_fail),
      .os_err      (net_sched_err),
      .os_restart  (os_restart)
  );

  // SCORE HEAD
  gq_head #(
      .N_CAV   (N_CAV),
      .N_CH    (N_CH),
      .N_LAYERS(N_LAYERS)
  ) u_head (
      .clk     (clk),
      .rst_n   (rst_n),
      .rq_vld  (os_vld),
      .rq_tag  (os_tag),
      .rq_grp  (os_grp),
      .rq_last (os_last),
      .rq_data (rq_data),
      .hw      (wr_hw),
      .hbias   (wr_hbias),
      .hmult   (wr_hmult),
      .hshift  (wr_hshift),
      .hd_vld  (hd_vld),
      .hd_cav  (hd_cav),
      .hd_score(hd_score)
  );

  // HISTORY RINGS
  gq_hist #(
      .N_CAV   (N_CAV),
      .N_CH    (N_CH),
      .N_LAYERS(N_LAYERS)
  ) u_hist (
      .clk            (clk),
      .rst_n          (rst_n),
      .sq_win         (sq_win),
      .sq_win_layer   (sq_win_layer),
      .sq_win_cav     (sq_win_cav),
      .sq_slot        (sq_slot),
      .sq_valid       (sq_valid),
      .sq_end         (sq_end),
      .sq_flush       (sq_flush),
      .hs_feat_rd     (net_feat_rd),
      .hs_feat_slot   (net_feat_slot),
      .hs_feat_cav    (net_feat_cav),
      .feat_data      (feat_data),
      .hs_feat_release(net_feat_release),
      .hs_feat_vld    (net_feat_vld),
      .hs_feat_use_cav(net_feat_use_cav),
      .hs_feat_use    (net_feat_use),
      .rq_vld         (os_vld),
      .rq_tag         (os_tag),
      .rq_grp         (os_grp),
      .rq_data        (rq_data),
      .hs_mac_vld     (hs_mac_vld),
      .hs_mac_first   (hs_mac_first),
      .hs_mac_last    (hs_mac_last),
      .hs_mac_tag     (hs_mac_tag),
      .hs_mac_act     (hs_mac_act),
      .cfg_cav_en     (cfg_cav_en),
      .cfg_touch      (rf_restart),
      .bank_change    (bank_change),
      .hs_refill_cnt  (net_refill_cnt),
      .hs_refill_full (net_refill_full),
      .hs_corr        (net_hs_corr),
      .hs_uncorr      (net_hs_uncorr),
      .hs_init_done   (hs_init_done)
  );

  // SEQUENCER
  gq_seq #(
      .N_CAV   (N_CAV),
      .N_CH    (N_CH),
      .N_LAYERS(N_LAYERS)
  ) u_seq (
      .clk             (clk),
      .rst_n           (rst_n),
      .trig            (trig),
      .trig_slot       (trig_slot),
      .trig_valid      (trig_valid),
      .flt_cav         (rf_break),
      .trig_recover    (net_trig_recover),
      .hs_init_done    (hs_init_done),
      .ws_init_done    (ws_init_done),
      .sq_init_done    (net_init_done),
      .sq_win          (sq_win),
      .sq_win_layer    (sq_win_layer),
      .sq_win_cav      (sq_win_cav),
      .sq_slot         (sq_slot),
      .sq_valid        (sq_valid),
      .sq_end          (sq_end),
      .sq_skip         (sq_skip),
      .sq_flush        (sq_flush),
      .ws_ld_busy      (ws_ld_busy),
      .sq_ld_start     (sq_ld_start),
      .sq_ld_layer     (sq_ld_layer),
      .sq_wt_flip      (sq_wt_flip),
      .hd_score        (hd_score),
      .cfg_deadline    (cfg_deadline),
      .max_lat_clr     (max_lat_clr),
      .sq_dec_vld      (net_dec_vld),
      .sq_dec_cav      (net_dec_cav),
      .sq_dec_score    (net_dec_score),
      .sq_eval_done    (net_eval_done),
      .sq_eval_valid   (net_eval_valid),
      .sq_eval_latency (net_eval_latency),
      .sq_boundary     (net_boundary),
      .sq_deadline_miss(net_deadline_miss),
      .sq_max_latency  (net_max_latency)
  );

endmodule
