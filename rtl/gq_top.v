// Greenlet-QDS quench predictor top level.
module gq_top #(
    parameter N_CAV    = 8,
    parameter N_CH     = 32,
    parameter N_LAYERS = 6
) (
    input wire clk,
    input wire rst_n,

    // LLRF stream
    input  wire        s_axis_tvalid,
    output wire        s_axis_tready,
    input  wire [63:0] s_axis_tdata,
    input  wire        s_axis_tlast,

    // configuration
    input  wire        psel,
    input  wire        penable,
    input  wire        pwrite,
    input  wire [11:0] paddr,
    input  wire [31:0] pwdata,
    input  wire [ 3:0] pstrb,
    input  wire [ 2:0] pprot,
    output wire [31:0] prdata,
    output wire        pready,
    output wire        pslverr,

    // post-mortem write master
    output wire [ 3:0] m_axi_awid,
    output wire [63:0] m_axi_awaddr,
    output wire [ 7:0] m_axi_awlen,
    output wire [ 2:0] m_axi_awsize,
    output wire [ 1:0] m_axi_awburst,
    output wire [ 3:0] m_axi_awcache,
    output wire [ 2:0] m_axi_awprot,
    output wire        m_axi_awvalid,
    input  wire        m_axi_awready,
    output wire [63:0] m_axi_wdata,
    output wire [ 7:0] m_axi_wstrb,
    output wire        m_axi_wlast,
    output wire        m_axi_wvalid,
    input  wire        m_axi_wready,
    input  wire [ 3:0] m_axi_bid,
    input  wire [ 1:0] m_axi_bresp,
    input  wire        m_axi_bvalid,
    output wire        m_axi_bready,

    // machine timing
    input wire [63:0] tm_time,
    input wire        tm_tick,

    // interlock outputs
    output wire [N_CAV-1:0] permit0,
    output wire [N_CAV-1:0] permit1,
    output wire [N_CAV-1:0] permit2,
    output wire [      2:0] permit_sum,
    output wire             irq
);

  /* verilator lint_off UNUSEDPARAM */  // shared constants, most are not used here
  `include "gq_defs.vh"
  `include "gq_derived.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam NF = N_CAV * GQ_N_FEAT;

  // RESET
  wire                        rst_sync_n;
  wire                        rst_port_n;

  // REGISTER OUTPUTS
  wire [           N_CAV-1:0] rg_cav_en;
  wire                        rg_policy;
  wire [      GQ_LIMIT_W-1:0] rg_stale_limit;
  wire [      GQ_LIMIT_W-1:0] rg_skew_limit;
  wire [      GQ_LIMIT_W-1:0] rg_deadline;
  wire [                31:0] rg_digest;
  wire [      GQ_SCORE_W-1:0] rg_trip_hi;
  wire [      GQ_SCORE_W-1:0] rg_trip_lo;
  wire [    GQ_PERSIST_W-1:0] rg_persist;
  wire [     NF*GQ_RAW_W-1:0] rg_norm_off;
  wire [     NF*GQ_SCL_W-1:0] rg_norm_scl;
  wire [  NF*GQ_FSHIFT_W-1:0] rg_norm_shf;
  wire [  N_CAV*GQ_CAL_W-1:0] rg_cal_kf;
  wire [  N_CAV*GQ_CAL_W-1:0] rg_cal_kr;
  wire [  N_CAV*GQ_CAL_W-1:0] rg_cal_ku;
  wire [N_CAV*GQ_ANGLE_W-1:0] rg_phi_ref;
  wire [        N_CAV*32-1:0] rg_bs_pd;
  wire [        N_CAV*32-1:0] rg_bs_d;
  wire [        N_CAV*32-1:0] rg_bs_pr;
  wire [           N_CAV-1:0] rg_touch;
  wire                        rg_prot_wr;
  wire                        rg_swap_req;
  wire                        rg_swap_bank;
  wire [      GQ_CAUSE_W-1:0] rg_cause_clr;
  wire                        rg_clear_vld;
  wire [           N_CAV-1:0] rg_clear_mask;
  wire                        rg_trip_pop;
  wire                        rg_max_lat_clr;
  wire                        rg_bank_req;
  wire                        rg_bank_we;
  wire                        rg_bank_sel;
  wire [   GQ_ROW_ADDR_W-1:0] rg_bank_row;
  wire                        rg_bank_half;
  wire [       GQ_WORD_W-1:0] rg_bank_wdata;
  wire                        rg_bank_wr;
  wire                        rg_bank_wr_bank;
  wire                        rg_bank_wr_busy;
  wire [                31:0] rg_wk_reg_data;
  wire                        rg_pm_capture;
  wire                        rg_pm_unfreeze;
  wire [    GQ_PM_ADDR_W-1:0] rg_pm_post;
  wire [   GQ_DMA_ADDR_W-1:0] rg_dma_addr;
  wire                        rg_dma_start;

  // INGEST
  wire                        ing_smp_vld;
  wire [           CAV_W-1:0] ing_smp_cav;
  wire [        GQ_SEQ_W-1:0] ing_smp_seq;
  wire [        GQ_SMP_W-1:0] ing_smp_data;
  wire                        ing_smp_disc;
  wire                        ing_smp_inwin;
  wire                        ing_smp_first;
  wire                        ing_smp_last;
  wire                        ing_trig;
  wire                        ing_trig_slot;
  wire [           N_CAV-1:0] ing_trig_valid;
  wire                        ing_recover;
  wire [           N_CAV-1:0] ing_flt_gap;
  wire [           N_CAV-1:0] ing_flt_order;
  wire [           N_CAV-1:0] ing_flt_stale;
  wire                        ing_flt_frame;
  wire                        ing_drop;
  wire [           N_CAV-1:0] ing_flt_cav;

  assign ing_flt_cav = ing_flt_gap | ing_flt_order | ing_flt_stale;

  // FEATURES AND BACKSTOP
  wire                             fe_smp_vld;
  wire [                CAV_W-1:0] fe_smp_cav;
  wire [             GQ_PWR_W-1:0] fe_smp_pd;
  wire [               GQ_D_W-1:0] fe_smp_d;
  wire [             GQ_PWR_W-1:0] fe_smp_pr;
  wire [            GQ_FEAT_W-1:0] fe_rd_feat;
  wire                             fe_sat_vld;
  wire [                CAV_W-1:0] fe_sat_cav;
  wire [                      3:0] fe_sat_cnt;
  wire [                N_CAV-1:0] bs_hit;
  wire [                N_CAV-1:0] bs_level;

  // NETWORK ENGINE
  wire                             net_feat_rd;
  wire                             net_feat_slot;
  wire [                CAV_W-1:0] net_feat_cav;
  wire                             net_feat_release;
  wire                             net_dec_vld;
  wire [                CAV_W-1:0] net_dec_cav;
  wire [           GQ_SCORE_W-1:0] net_dec_score;
  wire                             net_eval_done;
  wire [                N_CAV-1:0] net_eval_valid;
  wire [             GQ_OFS_W-1:0] net_eval_latency;
  wire                             net_boundary;
  wire [       N_CAV*REFILL_W-1:0] net_refill_cnt;
  wire [                N_CAV-1:0] net_refill_full;
  wire                             net_deadline_miss;
  wire [             GQ_OFS_W-1:0] net_max_latency;
  wire                             net_ws_corr;
  wire                             net_ws_uncorr;
  wire                             net_hs_corr;
  wire                             net_hs_uncorr;
  wire                             net_sched_fail;
  wire                             net_sched_err;
  wire                             net_init_done;
  wire                             net_feat_vld;
  wire [                CAV_W-1:0] net_feat_use_cav;
  wire [            GQ_FEAT_W-1:0] net_feat_use;
  wire                             net_bank_ack;
  wire                             net_bank_err;
  wire [            GQ_WORD_W-1:0] net_bank_rdata;
  wire                             net_wk_done;
  wire [                     31:0] net_wk_crc;
  wire [            CRC_REG_W-1:0] net_wk_reg_idx;

  // ARM MONITOR
  wire                             arm_armed;
  wire                             arm_active_bank;
  wire                             arm_bank_change;
  wire                             arm_wk_start;
  wire                             arm_wk_bank;
  wire [           GQ_CAUSE_W-1:0] arm_cause;
  wire [                     31:0] arm_status;
  wire [                     31:0] arm_crc_result;
  wire                             arm_swap_take;
  wire                             arm_disarm;

  // DECISION COPIES AND VOTE
  wire [   N_CAV*GQ_PERSIST_W-1:0] dc0_cnt;
  wire [   N_CAV*GQ_PERSIST_W-1:0] dc1_cnt;
  wire [   N_CAV*GQ_PERSIST_W-1:0] dc2_cnt;
  wire [                N_CAV-1:0] dc0_trip;
  wire [                N_CAV-1:0] dc1_trip;
  wire [                N_CAV-1:0] dc2_trip;
  wire [N_CAV*GQ_TRIP_CAUSE_W-1:0] dc0_cause;
  wire [N_CAV*GQ_TRIP_CAUSE_W-1:0] dc1_cause;
  wire [N_CAV*GQ_TRIP_CAUSE_W-1:0] dc2_cause;
  wire [   N_CAV*GQ_PERSIST_W-1:0] vt_cnt;
  wire [                N_CAV-1:0] vt_trip;
  wire [N_CAV*GQ_TRIP_CAUSE_W-1:0] vt_cause;
  wire [           GQ_PHASE_W-1:0] pmt0_phase;
  wire [           GQ_PHASE_W-1:0] pmt1_phase;
  wire [           GQ_PHASE_W-1:0] pmt2_phase;
  wire [           GQ_PHASE_W-1:0] vt_phase;

  // TIMEBASE AND TRIP RECORDS
  wire [              GQ_TS_W-1:0] tm_stamp;
  wire [             GQ_OFS_W-1:0] tm_offset;
  wire [                N_CAV-1:0] tf_trip_rise;
  wire [      GQ_TRIP_COUNT_W-1:0] tf_count;
  wire                             tf_overflow;
  wire [        GQ_TRIP_REC_W-1:0] tf_rec;
  wire [        GQ_TRIP_REC_W-1:0] tf_push_rec;
  wire [     N_CAV*GQ_SCORE_W-1:0] tf_last_score;

  // POST-MORTEM
  wire                             pm_rd_req;
  wire [         GQ_PM_ADDR_W-1:0] pm_rd_addr;
  wire [                      1:0] pm_rd_word;
  wire                             pm_rd_vld;
  wire [            GQ_WORD_W-1:0] pm_rd_data;
  wire                             pm_rd_uncorr;
  wire                             pm_frozen;
  wire [                     31:0] pm_status;
  wire [         GQ_PM_ADDR_W-1:0] pm_oldest;
  wire [                 4*64-1:0] pm_header;
  wire                             pm_corr;
  wire                             pm_uncorr;
  wire [      $clog2(N_CAV+1)-1:0] pm_missed;
  wire                             pm_freeze_event;
  wire                             pm_init_done;
  wire                             dma_busy;
  wire                             dma_done_event;
  wire                             dma_err_event;
  wire [                     31:0] dma_status;

  // RESET SYNCHRONIZER
  gq_reset_sync u_reset_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n),
      .rst_port_n(rst_port_n)
  );

  // REGISTERS
  gq_regs #(
      .N_CAV   (N_CAV),
      .N_CH    (N_CH),
      .N_LAYERS(N_LAYERS)
  ) u_regs (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .psel           (psel),
      .penable        (penable),
      .pwrite         (pwrite),
      .paddr          (paddr),
      .pwdata         (pwdata),
      .pstrb          (pstrb),
      .pprot          (pprot),
      .prdata         (prdata),
      .pready         (pready),
      .pslverr        (pslverr),
      .irq            (irq),
      .rg_cav_en      (rg_cav_en),
      .rg_policy      (rg_policy),
      .rg_stale_limit (rg_stale_limit),
      .rg_skew_limit  (rg_skew_limit),
      .rg_deadline    (rg_deadline),
      .rg_digest      (rg_digest),
      .rg_trip_hi     (rg_trip_hi),
      .rg_trip_lo     (rg_trip_lo),
      .rg_persist     (rg_persist),
      .rg_norm_off    (rg_norm_off),
      .rg_norm_scl    (rg_norm_scl),
      .rg_norm_shf    (rg_norm_shf),
      .rg_cal_kf      (rg_cal_kf),
      .rg_cal_kr      (rg_cal_kr),
      .rg_cal_ku      (rg_cal_ku),
      .rg_phi_ref     (rg_phi_ref),
      .rg_bs_pd       (rg_bs_pd),
      .rg_bs_d        (rg_bs_d),
      .rg_bs_pr       (rg_bs_pr),
      .rg_touch       (rg_touch),
      .rg_prot_wr     (rg_prot_wr),
      .rg_swap_req    (rg_swap_req),
      .rg_swap_bank   (rg_swap_bank),
      .rg_cause_clr   (rg_cause_clr),
      .rg_clear_vld   (rg_clear_vld),
      .rg_clear_mask  (rg_clear_mask),
      .rg_trip_pop    (rg_trip_pop),
      .rg_max_lat_clr (rg_max_lat_clr),
      .rg_bank_req    (rg_bank_req),
      .rg_bank_we     (rg_bank_we),
      .rg_bank_sel    (rg_bank_sel),
      .rg_bank_row    (rg_bank_row),
      .rg_bank_half   (rg_bank_half),
      .rg_bank_wdata  (rg_bank_wdata),
      .rg_bank_wr     (rg_bank_wr),
      .rg_bank_wr_bank(rg_bank_wr_bank),
      .rg_bank_wr_busy(rg_bank_wr_busy),
      .bank_ack       (net_bank_ack),
      .bank_err       (net_bank_err),
      .bank_rdata     (net_bank_rdata),
      .wk_reg_idx     (net_wk_reg_idx),
      .rg_wk_reg_data (rg_wk_reg_data),
      .rg_pm_capture  (rg_pm_capture),
      .rg_pm_unfreeze (rg_pm_unfreeze),
      .rg_pm_post     (rg_pm_post),
      .rg_dma_addr    (rg_dma_addr),
      .rg_dma_start   (rg_dma_start),
      .init_done      (net_init_done),
      .pm_init_done   (pm_init_done),
      .armed          (arm_armed),
      .arm_status     (arm_status),
      .arm_crc_result (arm_crc_result),
      .arm_cause      (arm_cause),
      .arm_swap_take  (arm_swap_take),
      .arm_disarm     (arm_disarm),
      .flt_gap        (ing_flt_gap),
      .flt_order      (ing_flt_order),
      .flt_stale      (ing_flt_stale),
      .flt_frame      (ing_flt_frame),
      .drop           (ing_drop),
      .sat_vld        (fe_sat_vld),
      .sat_cav        (fe_sat_cav),
      .sat_cnt        (fe_sat_cnt),
      .trip_state     (vt_trip),
      .trip_rise      (tf_trip_rise),
      .trip_fifo_count(tf_count),
      .trip_fifo_ovf  (tf_overflow),
      .trip_rec       (tf_rec),
      .last_score     (tf_last_score),
      .refill_cnt     (net_refill_cnt),
      .eval_done      (net_eval_done),
      .deadline_miss  (net_deadline_miss),
      .max_latency    (net_max_latency),
      .ws_corr        (net_ws_corr),
      .ws_uncorr      (net_ws_uncorr),
      .hs_corr        (net_hs_corr),
      .hs_uncorr      (net_hs_uncorr),
      .sched_err      (net_sched_err),
      .pm_corr        (pm_corr),
      .pm_uncorr      (pm_uncorr),
      .pm_missed      (pm_missed),
      .pm_status      (pm_status),
      .pm_freeze_event(pm_freeze_event),
      .dma_status     (dma_status),
      .dma_done_event (dma_done_event),
      .dma_err_event  (dma_err_event)
  );

  // INGEST
  gq_ingest #(
      .N_CAV(N_CAV)
  ) u_ingest (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .rst_port_n     (rst_port_n),
      .s_axis_tvalid  (s_axis_tvalid),
      .s_axis_tready  (s_axis_tready),
      .s_axis_tdata   (s_axis_tdata),
      .s_axis_tlast   (s_axis_tlast),
      .cfg_cav_en     (rg_cav_en),
      .cfg_stale_limit(rg_stale_limit),
      .cfg_skew_limit (rg_skew_limit),
      .cfg_touch      (rg_touch),
      .feat_release   (net_feat_release),
      .ing_smp_vld    (ing_smp_vld),
      .ing_smp_cav    (ing_smp_cav),
      .ing_smp_seq    (ing_smp_seq),
      .ing_smp_data   (ing_smp_data),
      .ing_smp_disc   (ing_smp_disc),
      .ing_smp_inwin  (ing_smp_inwin),
      .ing_smp_first  (ing_smp_first),
      .ing_smp_last   (ing_smp_last),
      .ing_trig       (ing_trig),
      .ing_trig_slot  (ing_trig_slot),
      .ing_trig_valid (ing_trig_valid),
      .ing_recover    (ing_recover),
      .ing_flt_gap    (ing_flt_gap),
      .ing_flt_order  (ing_flt_order),
      .ing_flt_stale  (ing_flt_stale),
      .ing_flt_frame  (ing_flt_frame),
      .ing_drop       (ing_drop)
  );

  // FEATURE FRONT END
  gq_feature #(
      .N_CAV(N_CAV)
  ) u_feature (
      .clk         (clk),
      .rst_n       (rst_sync_n),
      .smp_vld     (ing_smp_vld),
      .smp_cav     (ing_smp_cav),
      .smp_seq     (ing_smp_seq),
      .smp_data    (ing_smp_data),
      .smp_disc    (ing_smp_disc),
      .smp_inwin   (ing_smp_inwin),
      .smp_first   (ing_smp_first),
      .smp_last    (ing_smp_last),
      .cfg_norm_off(rg_norm_off),
      .cfg_norm_scl(rg_norm_scl),
      .cfg_norm_shf(rg_norm_shf),
      .cfg_cal_kf  (rg_cal_kf),
      .cfg_cal_kr  (rg_cal_kr),
      .cfg_cal_ku  (rg_cal_ku),
      .cfg_phi_ref (rg_phi_ref),
      .cfg_touch   (rg_touch),
      .rd_en       (net_feat_rd),
      .rd_slot     (net_feat_slot),
      .rd_cav      (net_feat_cav),
      .fe_rd_feat  (fe_rd_feat),
      .fe_smp_vld  (fe_smp_vld),
      .fe_smp_cav  (fe_smp_cav),
      .fe_smp_pd   (fe_smp_pd),
      .fe_smp_d    (fe_smp_d),
      .fe_smp_pr   (fe_smp_pr),
      .fe_sat_vld  (fe_sat_vld),
      .fe_sat_cav  (fe_sat_cav),
      .fe_sat_cnt  (fe_sat_cnt)
  );

  // CLASSICAL BACKSTOP
  gq_backstop #(
      .N_CAV(N_CAV)
  ) u_backstop (
      .clk       (clk),
      .rst_n     (rst_sync_n),
      .smp_vld   (fe_smp_vld),
      .smp_cav   (fe_smp_cav),
      .smp_pd    (fe_smp_pd),
      .smp_d     (fe_smp_d),
      .smp_pr    (fe_smp_pr),
      .cfg_cav_en(rg_cav_en),
      .cfg_bs_pd (rg_bs_pd),
      .cfg_bs_d  (rg_bs_d),
      .cfg_bs_pr (rg_bs_pr),
      .bs_hit    (bs_hit),
      .bs_level  (bs_level)
  );

  // NETWORK ENGINE
  gq_net #(
      .N_CAV   (N_CAV),
      .N_CH    (N_CH),
      .N_LAYERS(N_LAYERS)
  ) u_net (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .trig             (ing_trig),
      .trig_slot        (ing_trig_slot),
      .trig_valid       (ing_trig_valid),
      .flt_cav          (ing_flt_cav),
      .net_trig_recover (ing_recover),
      .net_feat_rd      (net_feat_rd),
      .net_feat_slot    (net_feat_slot),
      .net_feat_cav     (net_feat_cav),
      .feat_data        (fe_rd_feat),
      .net_feat_release (net_feat_release),
      .cfg_cav_en       (rg_cav_en),
      .cfg_touch        (rg_touch),
      .cfg_deadline     (rg_deadline),
      .max_lat_clr      (rg_max_lat_clr),
      .active_bank      (arm_active_bank),
      .bank_change      (arm_bank_change),
      .bank_req         (rg_bank_req),
      .bank_we          (rg_bank_we),
      .bank_sel         (rg_bank_sel),
      .bank_row         (rg_bank_row),
      .bank_half        (rg_bank_half),
      .bank_wdata       (rg_bank_wdata),
      .net_bank_ack     (net_bank_ack),
      .net_bank_err     (net_bank_err),
      .net_bank_rdata   (net_bank_rdata),
      .wk_start         (arm_wk_start),
      .wk_bank          (arm_wk_bank),
      .net_wk_done      (net_wk_done),
      .net_wk_crc       (net_wk_crc),
      .net_wk_reg_idx   (net_wk_reg_idx),
      .wk_reg_data      (rg_wk_reg_data),
      .net_dec_vld      (net_dec_vld),
      .net_dec_cav      (net_dec_cav),
      .net_dec_score    (net_dec_score),
      .net_eval_done    (net_eval_done),
      .net_eval_valid   (net_eval_valid),
      .net_eval_latency (net_eval_latency),
      .net_boundary     (net_boundary),
      .net_refill_cnt   (net_refill_cnt),
      .net_refill_full  (net_refill_full),
      .net_deadline_miss(net_deadline_miss),
      .net_max_latency  (net_max_latency),
      .net_ws_corr      (net_ws_corr),
      .net_ws_uncorr    (net_ws_uncorr),
      .net_hs_corr      (net_hs_corr),
      .net_hs_uncorr    (net_hs_uncorr),
      .net_sched_fail   (net_sched_fail),
      .net_sched_err    (net_sched_err),
      .net_init_done    (net_init_done),
      .net_feat_vld     (net_feat_vld),
      .net_feat_use_cav (net_feat_use_cav),
      .net_feat_use     (net_feat_use)
  );

  // ARM MONITOR
  gq_arm #(
      .N_CAV(N_CAV)
  ) u_arm (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .swap_req       (rg_swap_req),
      .swap_bank      (rg_swap_bank),
      .prot_wr        (rg_prot_wr),
      .bank_wr        (rg_bank_wr),
      .bank_wr_bank   (rg_bank_wr_bank),
      .bank_wr_busy   (rg_bank_wr_busy),
      .digest         (rg_digest),
      .cause_clr      (rg_cause_clr),
      .cfg_cav_en     (rg_cav_en),
      .refill_full    (net_refill_full),
      .boundary       (net_boundary),
      .wk_done        (net_wk_done),
      .wk_crc         (net_wk_crc),
      .ev_uncorr      (net_ws_uncorr | net_hs_uncorr | pm_uncorr | net_sched_fail),
      .ev_deadline    (net_deadline_miss),
      .ev_stream      ((|ing_flt_gap) | (|ing_flt_order) | (|ing_flt_stale) | ing_flt_frame),
      .arm_armed      (arm_armed),
      .arm_active_bank(arm_active_bank),
      .arm_bank_change(arm_bank_change),
      .arm_wk_start   (arm_wk_start),
      .arm_wk_bank    (arm_wk_bank),
      .arm_cause      (arm_cause),
      .arm_status     (arm_status),
      .arm_crc_result (arm_crc_result),
      .arm_swap_take  (arm_swap_take),
      .arm_disarm     (arm_disarm)
  );

  // DECISION, THREE COPIES
  (* keep_hierarchy *)
  gq_decide #(
      .N_CAV(N_CAV)
  ) u_decide0 (
      .clk        (clk),
      .rst_n      (rst_sync_n),
      .dec_vld    (net_dec_vld),
      .dec_cav    (net_dec_cav),
      .dec_score  (net_dec_score),
      .bs_hit     (bs_hit),
      .bs_level   (bs_level),
      .armed      (arm_armed),
      .cfg_policy (rg_policy),
      .cfg_cav_en (rg_cav_en),
      .cfg_trip_hi(rg_trip_hi),
      .cfg_trip_lo(rg_trip_lo),
      .cfg_persist(rg_persist),
      .clear_vld  (rg_clear_vld),
      .clear_mask (rg_clear_mask),
      .vt_cnt     (vt_cnt),
      .vt_trip    (vt_trip),
      .vt_cause   (vt_cause),
      .dc_cnt     (dc0_cnt),
      .dc_trip    (dc0_trip),
      .dc_cause   (dc0_cause)
  );

  (* keep_hierarchy *)
  gq_decide #(
      .N_CAV(N_CAV)
  ) u_decide1 (
      .clk        (clk),
      .rst_n      (rst_sync_n),
      .dec_vld    (net_dec_vld),
      .dec_cav    (net_dec_cav),
      .dec_score  (net_dec_score),
      .bs_hit     (bs_hit),
      .bs_level   (bs_level),
      .armed      (arm_armed),
      .cfg_policy (rg_policy),
      .cfg_cav_en (rg_cav_en),
      .cfg_trip_hi(rg_trip_hi),
      .cfg_trip_lo(rg_trip_lo),
      .cfg_persist(rg_persist),
      .clear_vld  (rg_clear_vld),
      .clear_mask (rg_clear_mask),
      .vt_cnt     (vt_cnt),
      .vt_trip    (vt_trip),
      .vt_cause   (vt_cause),
      .dc_cnt     (dc1_cnt),
      .dc_trip    (dc1_trip),
      .dc_cause   (dc1_cause)
  );

  (* keep_hierarchy *)
  gq_decide #(
      .N_CAV(N_CAV)
  ) u_decide2 (
      .clk        (clk),
      .rst_n      (rst_sync_n),
      .dec_vld    (net_dec_vld),
      .dec_cav    (net_dec_cav),
      .dec_score  (net_dec_score),
      .bs_hit     (bs_hit),
      .bs_level   (bs_level),
      .armed      (arm_armed),
      .cfg_policy (rg_policy),
      .cfg_cav_en (rg_cav_en),
      .cfg_trip_hi(rg_trip_hi),
      .cfg_trip_lo(rg_trip_lo),
      .cfg_persist(rg_persist),
      .clear_vld  (rg_clear_vld),
      .clear_mask (rg_clear_mask),
      .vt_cnt     (vt_cnt),
      .vt_trip    (vt_trip),
      .vt_cause   (vt_cause),
      .dc_cnt     (dc2_cnt),
      .dc_trip    (dc2_trip),
      .dc_cause   (dc2_cause)
  );

  // VOTER
  gq_vote #(
      .N_CAV(N_CAV)
  ) u_vote (
      .cnt0    (dc0_cnt),
      .cnt1    (dc1_cnt),
      .cnt2    (dc2_cnt),
      .trip0   (dc0_trip),
      .trip1   (dc1_trip),
      .trip2   (dc2_trip),
      .cause0  (dc0_cause),
      .cause1  (dc1_cause),
      .cause2  (dc2_cause),
      .phase0  (pmt0_phase),
      .phase1  (pmt1_phase),
      .phase2  (pmt2_phase),
      .vt_cnt  (vt_cnt),
      .vt_trip (vt_trip),
      .vt_cause(vt_cause),
      .vt_phase(vt_phase)
  );

  // PERMIT OUTPUT COPIES
  (* keep_hierarchy *)
  gq_permit #(
      .N_CAV(N_CAV)
  ) u_permit0 (
      .clk       (clk),
      .rst_n     (rst_sync_n),
      .vt_trip   (vt_trip),
      .vt_phase  (vt_phase),
      .cfg_cav_en(rg_cav_en),
      .pmt_phase (pmt0_phase),
      .pmt_cav   (permit0),
      .pmt_sum   (permit_sum[0])
  );

  (* keep_hierarchy *)
  gq_permit #(
      .N_CAV(N_CAV)
  ) u_permit1 (
      .clk       (clk),
      .rst_n     (rst_sync_n),
      .vt_trip   (vt_trip),
      .vt_phase  (vt_phase),
      .cfg_cav_en(rg_cav_en),
      .pmt_phase (pmt1_phase),
      .pmt_cav   (permit1),
      .pmt_sum   (permit_sum[1])
  );

  (* keep_hierarchy *)
  gq_permit #(
      .N_CAV(N_CAV)
  ) u_permit2 (
      .clk       (clk),
      .rst_n     (rst_sync_n),
      .vt_trip   (vt_trip),
      .vt_phase  (vt_phase),
      .cfg_cav_en(rg_cav_en),
      .pmt_phase (pmt2_phase),
      .pmt_cav   (permit2),
      .pmt_sum   (permit_sum[2])
  );

  // TIMEBASE
  gq_timebase u_timebase (
      .clk      (clk),
      .rst_n    (rst_sync_n),
      .tm_time  (tm_time),
      .tm_tick  (tm_tick),
      .tm_stamp (tm_stamp),
      .tm_offset(tm_offset)
  );

  // TRIP RECORDS
  gq_trip_fifo #(
      .N_CAV(N_CAV)
  ) u_trip_fifo (
      .clk          (clk),
      .rst_n        (rst_sync_n),
      .vt_trip      (vt_trip),
      .vt_cause     (vt_cause),
      .dec_vld      (net_dec_vld),
      .dec_cav      (net_dec_cav),
      .dec_score    (net_dec_score),
      .armed        (arm_armed),
      .digest       (rg_digest),
      .tm_stamp     (tm_stamp),
      .tm_offset    (tm_offset),
      .pop          (rg_trip_pop),
      .tf_trip_rise (tf_trip_rise),
      .tf_count     (tf_count),
      .tf_overflow  (tf_overflow),
      .tf_rec       (tf_rec),
      .tf_push_rec  (tf_push_rec),
      .tf_last_score(tf_last_score)
  );

  // POST-MORTEM CAPTURE
  gq_pm #(
      .N_CAV(N_CAV)
  ) u_pm (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .dec_vld        (net_dec_vld),
      .dec_cav        (net_dec_cav),
      .dec_score      (net_dec_score),
      .feat_vld       (net_feat_vld),
      .feat_cav       (net_feat_use_cav),
      .feat_data      (net_feat_use),
      .eval_done      (net_eval_done),
      .eval_valid     (net_eval_valid),
      .eval_latency   (net_eval_latency),
      .armed          (arm_armed),
      .active_bank    (arm_active_bank),
      .vt_trip        (vt_trip),
      .bs_level       (bs_level),
      .tm_stamp       (tm_stamp),
      .tm_offset      (tm_offset),
      .trip_rise      (tf_trip_rise),
      .trip_rec       (tf_push_rec),
      .cfg_capture    (rg_pm_capture),
      .cfg_unfreeze   (rg_pm_unfreeze),
      .cfg_post       (rg_pm_post),
      .dma_busy       (dma_busy),
      .rd_req         (pm_rd_req),
      .rd_addr        (pm_rd_addr),
      .rd_word        (pm_rd_word),
      .pm_rd_vld      (pm_rd_vld),
      .pm_rd_data     (pm_rd_data),
      .pm_rd_uncorr   (pm_rd_uncorr),
      .pm_frozen      (pm_frozen),
      .pm_oldest      (pm_oldest),
      .pm_header      (pm_header),
      .pm_status      (pm_status),
      .pm_corr        (pm_corr),
      .pm_uncorr      (pm_uncorr),
      .pm_missed      (pm_missed),
      .pm_freeze_event(pm_freeze_event),
      .pm_init_done   (pm_init_done)
  );

  // POST-MORTEM DRAIN
  gq_dma u_dma (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .start         (rg_dma_start),
      .dest_addr     (rg_dma_addr),
      .frozen        (pm_frozen),
      .oldest        (pm_oldest),
      .header        (pm_header),
      .dma_rd_req    (pm_rd_req),
      .dma_rd_addr   (pm_rd_addr),
      .dma_rd_word   (pm_rd_word),
      .rd_vld        (pm_rd_vld),
      .rd_data       (pm_rd_data),
      .rd_uncorr     (pm_rd_uncorr),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awcache (m_axi_awcache),
      .m_axi_awprot  (m_axi_awprot),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_bid     (m_axi_bid),
      .m_axi_bresp   (m_axi_bresp),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (m_axi_bready),
      .dma_busy      (dma_busy),
      .dma_status    (dma_status),
      .dma_done_event(dma_done_event),
      .dma_err_event (dma_err_event)
  );

endmodule
