// Post-mortem tick record buffer with freeze-on-trip capture.
module gq_pm (
    clk,
    rst_n,
    dec_vld,
    dec_cav,
    dec_score,
    feat_vld,
    feat_cav,
    feat_data,
    eval_done,
    eval_valid,
    eval_latency,
    armed,
    active_bank,
    vt_trip,
    bs_level,
    tm_stamp,
    tm_offset,
    trip_rise,
    trip_rec,
    cfg_capture,
    cfg_unfreeze,
    cfg_post,
    dma_busy,
    rd_req,
    rd_addr,
    rd_word,
    pm_rd_vld,
    pm_rd_data,
    pm_rd_uncorr,
    pm_frozen,
    pm_oldest,
    pm_header,
    pm_status,
    pm_corr,
    pm_uncorr,
    pm_missed,
    pm_freeze_event,
    pm_init_done
);

  parameter N_CAV = 8;

  /* verilator lint_off UNUSEDPARAM */  // shared constants, most are not used here
  `include "gq_defs.vh"
  `include "gq_regmap.vh"
  `include "gq_secded.vh"
  /* verilator lint_on UNUSEDPARAM */

  `include "gq_cav.vh"
  localparam MISS_W = $clog2(N_CAV + 1);
  localparam K = GQ_WORD_W;
  localparam CODE_W = K + gq_secded_r(K);
  localparam ADDR_W = GQ_PM_ADDR_W;
  localparam REC_W = 5 * 32;
  localparam BEAT_W = 64;
  localparam HDR_W = 4 * BEAT_W;
  localparam WORD_SEL_W = 2;
  localparam CAV_PER_WORD = K / GQ_FEAT_W;

  // record word 0 fields
  localparam REC_TS_LSB = 0;
  localparam REC_OFS_LSB = 64;
  localparam REC_ARMED = 80;
  localparam REC_BANK = 81;
  localparam REC_TRIP_LSB = 88;
  localparam REC_VALID_LSB = 96;
  localparam REC_BS_LSB = 104;
  localparam REC_LAT_LSB = 112;
  localparam REC_SCORE_LSB = 128;

  // header beat 0 fields
  localparam HDR_VERSION_LSB = 16;
  localparam HDR_NCAV_LSB = 24;
  localparam HDR_DEPTH_LSB = 32;
  localparam HDR_OLDEST_LSB = 48;
  localparam HDR_FIELD_W = 16;
  localparam [HDR_FIELD_W-1:0] HDR_DEPTH = GQ_PM_DEPTH;
  localparam [7:0] HDR_NCAV = N_CAV[7:0];

  // drain read queue
  localparam RDQ_DEPTH = 4;
  localparam RDQ_PTR_W = 2;
  localparam RDQ_CNT_W = RDQ_PTR_W + 1;
  localparam RDQ_ENTRY_W = ADDR_W + WORD_SEL_W;

  input wire clk;
  input wire rst_n;
  input wire dec_vld;
  input wire [CAV_W-1:0] dec_cav;
  input wire [GQ_SCORE_W-1:0] dec_score;
  input wire feat_vld;
  input wire [CAV_W-1:0] feat_cav;
  input wire [GQ_FEAT_W-1:0] feat_data;
  input wire eval_done;
  input wire [N_CAV-1:0] eval_valid;
  input wire [GQ_OFS_W-1:0] eval_latency;
  input wire armed;
  input wire active_bank;
  input wire [N_CAV-1:0] vt_trip;
  input wire [N_CAV-1:0] bs_level;
  input wire [GQ_TS_W-1:0] tm_stamp;
  input wire [GQ_OFS_W-1:0] tm_offset;
  input wire [N_CAV-1:0] trip_rise;
  input wire [REC_W-1:0] trip_rec;
  input wire cfg_capture;
  input wire cfg_unfreeze;
  input wire [ADDR_W-1:0] cfg_post;
  input wire dma_busy;
  input wire rd_req;
  input wire [ADDR_W-1:0] rd_addr;
  input wire [WORD_SEL_W-1:0] rd_word;
  output wire pm_rd_vld;
  output wire [K-1:0] pm_rd_data;
  output wire pm_rd_uncorr;
  output wire pm_frozen;
  output wire [ADDR_W-1:0] pm_oldest;
  output wire [HDR_W-1:0] pm_header;
  output wire [31:0] pm_status;
  output wire pm_corr;
  output wire pm_uncorr;
  output wire [MISS_W-1:0] pm_missed;
  output wire pm_freeze_event;
  output wire pm_init_done;

  // LATEST SCORES AND FEATURES
  // A decision or feature set in the cycle of eval_done is forwarded into
  // the record.
  reg  [N_CAV*GQ_SCORE_W-1:0] pm_score_q;
  reg  [ N_CAV*GQ_FEAT_W-1:0] pm_feat_q;
  wire [N_CAV*GQ_SCORE_W-1:0] pm_score_now;
  wire [ N_CAV*GQ_FEAT_W-1:0] pm_feat_now;

  genvar cav;
  generate
    for (cav = 0; cav < N_CAV; cav = cav + 1) begin : g_cav
      localparam [CAV_W-1:0] CAV_ID = cav;
      wire pm_score_hit;
      wire pm_feat_hit;

      assign pm_score_hit = dec_vld && dec_cav == CAV_ID;
      assign pm_feat_hit = feat_vld && feat_cav == CAV_ID;

      assign pm_score_now[cav*GQ_SCORE_W+:GQ_SCORE_W] = pm_score_hit ? dec_score :
          pm_score_q[cav*GQ_SCORE_W+:GQ_SCORE_W];
      assign pm_feat_now[cav*GQ_FEAT_W+:GQ_FEAT_W] = pm_feat_hit ? feat_data :
          pm_feat_q[cav*GQ_FEAT_W+:GQ_FEAT_W];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pm_score_q <= {N_CAV * GQ_SCORE_W{1'b0}};
      pm_feat_q  <= {N_CAV * GQ_FEAT_W{1'b0}};
    end else begin
      pm_score_q <= pm_score_now;
      pm_feat_q  <= pm_feat_now;
    end
  end

  // TRIPS OF THIS CYCLE
  // The lowest cavity's record starts the capture. Every trip that finds the
  // buffer frozen, counting or draining is a missed capture.
  wire trip_event;
  reg [MISS_W-1:0] trip_total;
  integer k;

  always @(*) begin
    trip_total = {MISS_W{1'b0}};
    for (k = 0; k < N_CAV; k = k + 1) begin
      trip_total = trip_total + {{(MISS_W - 1) {1'b0}}, trip_rise[k]};
    end
  end

  assign trip_event = |trip_rise;

  // CAPTURE CONTROL
  // The freeze and count flags are voted. One upset of the freeze flag would
  // let records overwrite a frozen capture, or freeze the buffer with no
  // event, and one of the count flag would start or lose a capture.
  wire              pm_frozen_q;
  wire              pm_count_q;
  reg               pm_frozen_d;
  reg               pm_count_d;
  reg  [ADDR_W-1:0] pm_left_q;
  reg  [ADDR_W-1:0] pm_ptr_q;
  reg  [ADDR_W-1:0] pm_oldest_q;
  reg  [ADDR_W-1:0] pm_post_q;
  reg  [ REC_W-1:0] pm_trip_q;
  reg  [MISS_W-1:0] pm_missed_q;
  reg               pm_freeze_q;
  wire              pm_take;
  wire              pm_arm;
  wire              pm_post_zero;
  wire              pm_last;
  wire              pm_freeze;
  wire [ADDR_W-1:0] pm_ptr_next;

  assign pm_take      = eval_done && !pm_frozen_q;
  assign pm_arm       = trip_event && cfg_capture && !pm_frozen_q && !pm_count_q;
  assign pm_post_zero = cfg_post == {ADDR_W{1'b0}};
  assign pm_last      = pm_count_q && pm_take && pm_left_q == {{(ADDR_W - 1) {1'b0}}, 1'b1};
  assign pm_freeze    = pm_last || (pm_arm && pm_post_zero);
  assign pm_ptr_next  = pm_ptr_q + {{(ADDR_W - 1) {1'b0}}, pm_take};

  always @(*) begin
    pm_frozen_d = pm_frozen_q;
    pm_count_d  = pm_count_q;
    if (pm_arm) pm_count_d = !pm_post_zero;
    else if (pm_last) pm_count_d = 1'b0;
    if (pm_freeze) pm_frozen_d = 1'b1;
    else if (cfg_unfreeze && !dma_busy) pm_frozen_d = 1'b0;
  end

  gq_tmr_reg #(
      .W  (2),
      .RST(2'b00)
  ) u_capture (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (1'b1),
      .d    ({pm_frozen_d, pm_count_d}),
      .q    ({pm_frozen_q, pm_count_q})
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pm_left_q   <= {ADDR_W{1'b0}};
      pm_ptr_q    <= {ADDR_W{1'b0}};
      pm_oldest_q <= {ADDR_W{1'b0}};
      pm_post_q   <= {ADDR_W{1'b0}};
      pm_trip_q   <= {REC_W{1'b0}};
      pm_missed_q <= {MISS_W{1'b0}};
      pm_freeze_q <= 1'b0;
    end else begin
      pm_ptr_q    <= pm_ptr_next;
      pm_missed_q <= (pm_frozen_q || pm_count_q || dma_busy) ? trip_total : {MISS_W{1'b0}};
      pm_freeze_q <= pm_freeze;

      // A record ending in the cycle of the trip is not counted as after it.
      if (pm_arm) begin
        pm_trip_q <= trip_rec;
        pm_post_q <= cfg_post;
        pm_left_q <= cfg_post;
      end else if (pm_count_q && pm_take) begin
        pm_left_q <= pm_left_q - 1'b1;
      end

      if (pm_freeze) pm_oldest_q <= pm_ptr_next;
    end
  end

  assign pm_frozen       = pm_frozen_q;
  assign pm_oldest       = pm_oldest_q;
  assign pm_missed       = pm_missed_q;
  assign pm_freeze_event = pm_freeze_q;

  // STATUS
  reg [31:0] pm_status_w;

  always @* begin
    pm_status_w                            = 32'd0;
    pm_status_w[GQ_PM_ST_FROZEN]           = pm_frozen_q;
    pm_status_w[GQ_PM_ST_POST]             = pm_count_q;
    pm_status_w[GQ_PM_ST_DRAINING]         = dma_busy;
    pm_status_w[GQ_PM_ST_WPTR_LSB+:ADDR_W] = pm_ptr_q;
  end

  assign pm_status = pm_status_w;

  // HEADER
  reg [BEAT_W-1:0] pm_hdr_beat0;

  always @* begin
    pm_hdr_beat0                             = {BEAT_W{1'b0}};
    pm_hdr_beat0[0+:HDR_FIELD_W]             = GQ_DMA_MAGIC;
    pm_hdr_beat0[HDR_VERSION_LSB+:8]         = GQ_VERSION;
    pm_hdr_beat0[HDR_NCAV_LSB+:8]            = HDR_NCAV;
    pm_hdr_beat0[HDR_DEPTH_LSB+:HDR_FIELD_W] = HDR_DEPTH;
    pm_hdr_beat0[HDR_OLDEST_LSB+:ADDR_W]     = pm_oldest_q;
  end

  assign pm_header = {{(32 - ADDR_W) {1'b0}}, pm_post_q, pm_trip_q, pm_hdr_beat0};

  // RECORD ASSEMBLY
  reg     [K-1:0] pm_word0;
  reg     [K-1:0] pm_word1;
  reg     [K-1:0] pm_word2;
  integer         slot;

  always @* begin
    pm_word0                                  = {K{1'b0}};
    pm_word0[REC_TS_LSB+:GQ_TS_W]             = tm_stamp;
    pm_word0[REC_OFS_LSB+:GQ_OFS_W]           = tm_offset;
    pm_word0[REC_ARMED]                       = armed;
    pm_word0[REC_BANK]                        = active_bank;
    pm_word0[REC_TRIP_LSB+:N_CAV]             = vt_trip;
    pm_word0[REC_VALID_LSB+:N_CAV]            = eval_valid;
    pm_word0[REC_BS_LSB+:N_CAV]               = bs_level;
    pm_word0[REC_LAT_LSB+:GQ_OFS_W]           = eval_latency;
    pm_word0[REC_SCORE_LSB+:N_CAV*GQ_SCORE_W] = pm_score_now;

    pm_word1                                  = {K{1'b0}};
    pm_word2                                  = {K{1'b0}};
    for (slot = 0; slot < N_CAV; slot = slot + 1) begin
      if (slot < CAV_PER_WORD) begin
        pm_word1[slot*GQ_FEAT_W+:GQ_FEAT_W] = pm_feat_now[slot*GQ_FEAT_W+:GQ_FEAT_W];
      end else begin
        pm_word2[(slot-CAV_PER_WORD)*GQ_FEAT_W+:GQ_FEAT_W] = pm_feat_now[slot*GQ_FEAT_W+:GQ_FEAT_W];
      end
    end
  end

  // RECORD ENCODE
  wire [CODE_W-1:0] pm_code0;
  wire [CODE_W-1:0] pm_code1;
  wire [CODE_W-1:0] pm_code2;

  gq_secded_enc #(
      .K(K)
  ) u_enc0 (
      .data(pm_word0),
      .code(pm_code0)
  );

  gq_secded_enc #(
      .K(K)
  ) u_enc1 (
      .data(pm_word1),
      .code(pm_code1)
  );

  gq_secded_enc #(
      .K(K)
  ) u_enc2 (
      .data(pm_word2),
      .code(pm_code2)
  );

  reg              pm_wr_s1;
  reg [ADDR_W-1:0] pm_wr_addr_s1;
  reg [CODE_W-1:0] pm_code0_s1;
  reg [CODE_W-1:0] pm_code1_s1;
  reg [CODE_W-1:0] pm_code2_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pm_wr_s1      <= 1'b0;
      pm_wr_addr_s1 <= {ADDR_W{1'b0}};
    end else begin
      pm_wr_s1      <= pm_take;
      pm_wr_addr_s1 <= pm_ptr_q;
    end
  end

  always @(posedge clk) begin
    if (pm_take) begin
      pm_code0_s1 <= pm_code0;
      pm_code1_s1 <= pm_code1;
      pm_code2_s1 <= pm_code2;
    end
  end

  // DRAIN READ QUEUE
  // The drain keeps at most RDQ_DEPTH reads in flight, so the queue never
  // overflows. Reads wait behind record writes and the init pass.
  reg  [RDQ_ENTRY_W-1:0] pm_rdq_mem   [0:RDQ_DEPTH-1];
  reg  [  RDQ_PTR_W-1:0] pm_rdq_wr_q;
  reg  [  RDQ_PTR_W-1:0] pm_rdq_rd_q;
  reg  [  RDQ_CNT_W-1:0] pm_rdq_cnt_q;
  wire                   pm_rdq_go;
  wire [     ADDR_W-1:0] pm_rdq_addr;
  wire [ WORD_SEL_W-1:0] pm_rdq_word;

  assign {pm_rdq_word, pm_rdq_addr} = pm_rdq_mem[pm_rdq_rd_q];
  assign pm_rdq_go = pm_rdq_cnt_q != {RDQ_CNT_W{1'b0}} && !pm_wr_s1 && pm_init_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pm_rdq_wr_q  <= {RDQ_PTR_W{1'b0}};
      pm_rdq_rd_q  <= {RDQ_PTR_W{1'b0}};
      pm_rdq_cnt_q <= {RDQ_CNT_W{1'b0}};
    end else begin
      if (rd_req) pm_rdq_wr_q <= pm_rdq_wr_q + 1'b1;
      if (pm_rdq_go) pm_rdq_rd_q <= pm_rdq_rd_q + 1'b1;
      pm_rdq_cnt_q <= pm_rdq_cnt_q + {{(RDQ_CNT_W - 1) {1'b0}}, rd_req} -
          {{(RDQ_CNT_W - 1) {1'b0}}, pm_rdq_go};
    end
  end

  always @(posedge clk) begin
    if (rd_req) pm_rdq_mem[pm_rdq_wr_q] <= {rd_word, rd_addr};
  end

  // MEMORIES
  wire [  GQ_PM_WORDS-1:0] pm_mem_rd_vld;
  wire [  GQ_PM_WORDS-1:0] pm_mem_rd_uncorr;
  wire [  GQ_PM_WORDS-1:0] pm_mem_corr;
  wire [  GQ_PM_WORDS-1:0] pm_mem_uncorr;
  wire [  GQ_PM_WORDS-1:0] pm_mem_init_done;
  wire [GQ_PM_WORDS*K-1:0] pm_mem_rd_data;
  wire [       ADDR_W-1:0] pm_op_addr;

  assign pm_op_addr = pm_wr_s1 ? pm_wr_addr_s1 : pm_rdq_addr;

  genvar word;
  generate
    for (word = 0; word < GQ_PM_WORDS; word = word + 1) begin : g_word
      localparam [WORD_SEL_W-1:0] WORD_ID = word;
      wire [CODE_W-1:0] pm_op_code;

      if (word == 0) begin : g_code0
        assign pm_op_code = pm_code0_s1;
      end else if (word == 1) begin : g_code1
        assign pm_op_code = pm_code1_s1;
      end else begin : g_code2
        assign pm_op_code = pm_code2_s1;
      end

      gq_pm_mem u_mem (
          .clk             (clk),
          .rst_n           (rst_n),
          .op_rd           (pm_rdq_go && pm_rdq_word == WORD_ID),
          .op_wr           (pm_wr_s1),
          .op_addr         (pm_op_addr),
          .op_code         (pm_op_code),
          .pm_mem_rd_vld   (pm_mem_rd_vld[word]),
          .pm_mem_rd_data  (pm_mem_rd_data[word*K+:K]),
          .pm_mem_rd_uncorr(pm_mem_rd_uncorr[word]),
          .pm_mem_corr     (pm_mem_corr[word]),
          .pm_mem_uncorr   (pm_mem_uncorr[word]),
          .pm_mem_init_done(pm_mem_init_done[word])
      );
    end
  endgenerate

  // DRAIN READ RETURN
  // At most one memory returns a drain read in a cycle, and the others
  // drive zero data.
  reg     [K-1:0] pm_rd_merge;
  integer         merge;

  always @* begin
    pm_rd_merge = {K{1'b0}};
    for (merge = 0; merge < GQ_PM_WORDS; merge = merge + 1) begin
      pm_rd_merge = pm_rd_merge | pm_mem_rd_data[merge*K+:K];
    end
  end

  assign pm_init_done = &pm_mem_init_done;
  assign pm_rd_vld    = |pm_mem_rd_vld;
  assign pm_rd_uncorr = |pm_mem_rd_uncorr;
  assign pm_rd_data   = pm_rd_merge;
  assign pm_corr      = |pm_mem_corr;
  assign pm_uncorr    = |pm_mem_uncorr;

endmodule
