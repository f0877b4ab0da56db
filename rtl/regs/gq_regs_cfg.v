// Triplicated configuration registers with protected-write detection.
module gq_regs_cfg (
    clk,
    rst_n,
    rg_wr_en,
    rg_wr_addr,
    rg_wr_data,
    rg_rd_addr,
    rg_setup,
    rg_setup_addr,
    rg_setup_data,
    rg_bank_load,
    bank_rdata,
    wk_reg_idx,
    rg_cav_en,
    rg_policy,
    rg_stale_limit,
    rg_skew_limit,
    rg_deadline,
    rg_digest,
    rg_trip_hi,
    rg_trip_lo,
    rg_persist,
    rg_norm_off,
    rg_norm_scl,
    rg_norm_shf,
    rg_cal_kf,
    rg_cal_kr,
    rg_cal_ku,
    rg_phi_ref,
    rg_bs_pd,
    rg_bs_d,
    rg_bs_pr,
    rg_irq_enable,
    rg_bank_sel,
    rg_bank_row,
    rg_bank_half,
    rg_bank_wdata,
    rg_pm_capture,
    rg_pm_post,
    rg_dma_addr,
    rg_cfg_prot,
    rg_cfg_touch,
    rg_cfg_rd_data,
    rg_wk_reg_data
);

  parameter N_CAV = 8;
  parameter N_CH = 32;
  parameter N_LAYERS = 6;

  /* verilator lint_off UNUSEDPARAM */  // shared constants, most are not used here
  `include "gq_defs.vh"
  `include "gq_derived.vh"
  `include "gq_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam AW = GQ_APB_ADDR_W;
  localparam DW = 32;
  localparam WORD_BYTES = DW / 8;
  localparam WORD_LSB = $clog2(WORD_BYTES);
  localparam NF = N_CAV * GQ_N_FEAT;
  localparam SCL_REG_W = GQ_SCL_W + GQ_FSHIFT_W;
  localparam BANK_WORDS = GQ_WORD_W / DW;
  localparam DMA_LO_LSB = $clog2(GQ_DMA_BURST * GQ_AXIS_W / 8);  // burst alignment
  localparam DMA_LO_W = DW - DMA_LO_LSB;
  localparam DMA_HI_W = GQ_DMA_ADDR_W - DW;
  localparam BANK_ADDR_W = GQ_BANK_ADDR_ROW_LSB + GQ_ROW_ADDR_W;  // half and row

  // calibration layout
  localparam NORM_FEAT_STRIDE = 2 * WORD_BYTES;
  localparam NORM_CAV_STRIDE = GQ_N_FEAT * NORM_FEAT_STRIDE;
  localparam integer CAL_WORDS = 4;
  localparam integer CAL_GAINS = 3;  // KF KR KU, then PHI_REF
  localparam integer BS_WORDS = 3;
  localparam CAL_CAV_STRIDE = CAL_WORDS * WORD_BYTES;
  localparam PAD_W = DW - AW;
  localparam NORM_LAST = {{PAD_W{1'b0}}, GQ_R_NORM0} + N_CAV * NORM_CAV_STRIDE - WORD_BYTES;
  localparam CAL_LAST = {{PAD_W{1'b0}}, GQ_R_CAL0} + N_CAV * CAL_CAV_STRIDE - WORD_BYTES;
  localparam BS_LAST = {{PAD_W{1'b0}}, GQ_R_BS0} + N_CAV * CAL_CAV_STRIDE - WORD_BYTES;
  localparam [AW-1:0] NORM_END = NORM_LAST[AW-1:0];
  localparam [AW-1:0] CAL_END = CAL_LAST[AW-1:0];
  localparam [AW-1:0] BS_END = BS_LAST[AW-1:0];
  localparam [CRC_REG_W-1:0] NREG = CRC_NREG[CRC_REG_W-1:0];

  // digest word order
  localparam DIG_NORM = 0;
  localparam DIG_CAL = DIG_NORM + 2 * NF;
  localparam DIG_BS = DIG_CAL + CAL_WORDS * N_CAV;
  localparam DIG_TRIP_HI = DIG_BS + BS_WORDS * N_CAV;
  localparam DIG_TRIP_LO = DIG_TRIP_HI + 1;
  localparam DIG_PERSIST = DIG_TRIP_LO + 1;

  // reset values that have no shared constant
  localparam [DW-1:0] BS_RST = {1'b0, {(DW - 1) {1'b1}}};  // largest s32
  localparam [GQ_SCORE_W-1:0] TRIP_RST = {1'b0, {(GQ_SCORE_W - 1) {1'b1}}};  // largest s8
  localparam [GQ_PERSIST_W-1:0] PERSIST_RST = 4;
  localparam [SCL_REG_W-1:0] SCL_RST = 1;

  input wire clk;
  input wire rst_n;
  input wire rg_wr_en;
  input wire [AW-1:0] rg_wr_addr;
  input wire [DW-1:0] rg_wr_data;
  input wire [AW-1:0] rg_rd_addr;
  input wire rg_setup;
  input wire [AW-1:0] rg_setup_addr;
  input wire [DW-1:0] rg_setup_data;
  input wire rg_bank_load;
  input wire [GQ_WORD_W-1:0] bank_rdata;
  input wire [CRC_REG_W-1:0] wk_reg_idx;
  output wire [N_CAV-1:0] rg_cav_en;
  output wire rg_policy;
  output wire [GQ_LIMIT_W-1:0] rg_stale_limit;
  output wire [GQ_LIMIT_W-1:0] rg_skew_limit;
  output wire [GQ_LIMIT_W-1:0] rg_deadline;
  output wire [DW-1:0] rg_digest;
  output wire [GQ_SCORE_W-1:0] rg_trip_hi;
  output wire [GQ_SCORE_W-1:0] rg_trip_lo;
  output wire [GQ_PERSIST_W-1:0] rg_persist;
  output wire [NF*GQ_RAW_W-1:0] rg_norm_off;
  output wire [NF*GQ_SCL_W-1:0] rg_norm_scl;
  output wire [NF*GQ_FSHIFT_W-1:0] rg_norm_shf;
  output wire [N_CAV*GQ_CAL_W-1:0] rg_cal_kf;
  output wire [N_CAV*GQ_CAL_W-1:0] rg_cal_kr;
  output wire [N_CAV*GQ_CAL_W-1:0] rg_cal_ku;
  output wire [N_CAV*GQ_ANGLE_W-1:0] rg_phi_ref;
  output wire [N_CAV*DW-1:0] rg_bs_pd;
  output wire [N_CAV*DW-1:0] rg_bs_d;
  output wire [N_CAV*DW-1:0] rg_bs_pr;
  output wire [GQ_IRQ_W-1:0] rg_irq_enable;
  output wire rg_bank_sel;
  output wire [GQ_ROW_ADDR_W-1:0] rg_bank_row;
  output wire rg_bank_half;
  output wire [GQ_WORD_W-1:0] rg_bank_wdata;
  output wire rg_pm_capture;
  output wire [GQ_PM_ADDR_W-1:0] rg_pm_post;
  output wire [GQ_DMA_ADDR_W-1:0] rg_dma_addr;
  output wire rg_cfg_prot;
  output wire [N_CAV-1:0] rg_cfg_touch;
  output reg [DW-1:0] rg_cfg_rd_data;
  output reg [DW-1:0] rg_wk_reg_data;

  // WRITE STROBES
  function automatic [AW-1:0] word_at;
    input [AW-1:0] base;
    input [AW-1:0] index;
    begin
      word_at = base + (index << WORD_LSB);
    end
  endfunction

  function automatic wr_hit;
    input [AW-1:0] addr;
    begin
      wr_hit = rg_wr_en && rg_wr_addr == addr;
    end
  endfunction

  // CONTROL REGISTERS
  wire [         DW-1:0] rg_scratch;
  wire [         DW-1:0] rg_digest_rb;
  wire [BANK_ADDR_W-1:0] rg_bank_word;
  wire [   DMA_LO_W-1:0] rg_dma_lo;
  wire [   DMA_HI_W-1:0] rg_dma_hi;

  gq_tmr_reg #(
      .W  (DW),
      .RST({DW{1'b0}})
  ) u_scratch (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (wr_hit(GQ_R_SCRATCH)),
      .d    (rg_wr_data),
      .q    (rg_scratch)
  );

  gq_tmr_reg #(
      .W  (N_CAV),
      .RST({N_CAV{1'b0}})
  ) u_cav_en (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (wr_hit(GQ_R_CAV_EN)),
      .d    (rg_wr_data[N_CAV-1:0]),
      .q    (rg_cav_en)
  );

  gq_tmr_reg #(
      .W  (1),
      .RST(1'b0)
  ) u_policy (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (wr_hit(GQ_R_POLICY)),
      .d    (rg_wr_data[0]),
      .q    (rg_policy)
  );

  gq_tmr_reg #(
      .W  (GQ_LIMIT_W),
      .RST(GQ_STALE_RST)
  ) u_stale_limit (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (wr_hit(GQ_R_STALE_LIMIT)),
      .d    (rg_wr_data[GQ_LIMIT_W-1:0]),
      .q    (rg_stale_limit)
  );

  gq_tmr_reg #(
      .W  (GQ_LIMIT_W),
      .RST(GQ_SKEW_RST)
  ) u_skew_limit (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (wr_hit(GQ_R_SKEW_LIMIT)),
      .d    (rg_wr_data[GQ_LIMIT_W-1:0]),
      .q    (rg_skew_limit)
  );

  gq_tmr_reg #(
      .W  (GQ_LIMIT_W),
      .RST(GQ_DEADLINE_RST)
  ) u_deadline (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (wr_hit(GQ_R_DEADLINE)),
      .d    (rg_wr_data[GQ_LIMIT_W-1:0]),
      .q    (rg_deadline)
  );

  gq_tmr_reg #(
      .W  (DW),
      .RST({DW{1'b0}})
  ) u_digest (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (wr_hit(GQ_R_DIGEST)),
      .d    (rg_wr_data),
      .q    (rg_digest_rb)
  );

  assign rg_digest = rg_digest_rb;

  gq_tmr_reg #(
      .W  (GQ_SCORE_W),
      .RST(TRIP_RST)
  ) u_trip_hi (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (wr_hit(GQ_R_TRIP_HI)),
      .d    (rg_wr_data[GQ_SCORE_W-1:0]),
      .q    (rg_trip_hi)
  );

  gq_tmr_reg #(
      .W  (GQ_SCORE_W),
      .RST(TRIP_RST)
  ) u_trip_lo (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (wr_hit(GQ_R_TRIP_LO)),
      .d    (rg_wr_data[GQ_SCORE_W-1:0]),
      .q    (rg_trip_lo)
  );

  gq_tmr_reg #(
      .W  (GQ_PERSIST_W),
      .RST(PERSIST_RST)
  ) u_persist (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (wr_hit(GQ_R_PERSIST)),
      .d    (rg_wr_data[GQ_PERSIST_W-1:0]),
      .q    (rg_persist)
  );

  gq_tmr_reg #(
      .W  (GQ_IRQ_W),
      .RST({GQ_IRQ_W{1'b0}})
  ) u_irq_enable (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (wr_hit(GQ_R_IRQ_ENABLE)),
      .d    (rg_wr_data[GQ_IRQ_W-1:0]),
      .q    (rg_irq_enable)
  );

  // BANK PORT ADDRESS AND DATA
  gq_tmr_reg #(
      .W  (BANK_ADDR_W),
      .RST({BANK_ADDR_W{1'b0}})
  ) u_bank_word (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (wr_hit(GQ_R_BANK_ADDR)),
      .d    (rg_wr_data[BANK_ADDR_W-1:0]),
      .q    (rg_bank_word)
  );

  gq_tmr_reg #(
      .W  (1),
      .RST(1'b0)
  ) u_bank_sel (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (wr_hit(GQ_R_BANK_ADDR)),
      .d    (rg_wr_data[GQ_BANK_ADDR_BANK]),
      .q    (rg_bank_sel)
  );

  assign rg_bank_half = rg_bank_word[GQ_BANK_ADDR_HALF];
  assign rg_bank_row  = rg_bank_word[GQ_BANK_ADDR_ROW_LSB+:GQ_ROW_ADDR_W];

  // BANK_DATA WRITE COPY AND LOAD
  // A write data copy for these offsets and a load flop per byte keep one flop
  // from driving every data word, because synthesis does not buffer it.
  localparam BANK_DATA_HI = GQ_R_BANK_DATA0 + BANK_WORDS * WORD_BYTES;
  localparam BYTES = DW / 8;
  localparam LOAD_COPIES = BANK_WORDS * BYTES;

  wire                   bank_data_setup;
  reg  [         DW-1:0] rg_bdata_wdata_q;
  reg  [LOAD_COPIES-1:0] rg_bank_load_q;

  assign bank_data_setup = rg_setup && rg_setup_addr >= GQ_R_BANK_DATA0 &&
      {{PAD_W{1'b0}}, rg_setup_addr} < BANK_DATA_HI;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_bdata_wdata_q <= {DW{1'b0}};
      rg_bank_load_q   <= {LOAD_COPIES{1'b0}};
    end else begin
      if (bank_data_setup) rg_bdata_wdata_q <= rg_setup_data;
      // a cycle late, but before any later access can complete
      rg_bank_load_q <= {LOAD_COPIES{rg_bank_load}};
    end
  end

  genvar k;
  genvar b;
  generate
    for (k = 0; k < BANK_WORDS; k = k + 1) begin : g_bank_data
      localparam [AW-1:0] ADDR = GQ_R_BANK_DATA0 + k * WORD_BYTES;

      wire [DW-1:0] data_d;

      for (b = 0; b < BYTES; b = b + 1) begin : g_byte
        assign data_d[b*8+:8] = rg_bank_load_q[k*BYTES+b] ? bank_rdata[k*DW+b*8+:8] :
            rg_bdata_wdata_q[b*8+:8];
      end

      gq_tmr_reg #(
          .W  (DW),
          .RST({DW{1'b0}})
      ) u_data (
          .clk  (clk),
          .rst_n(rst_n),
          .we   (wr_hit(ADDR) || rg_bank_load_q[k*BYTES]),
          .d    (data_d),
          .q    (rg_bank_wdata[k*DW+:DW])
      );
    end
  endgenerate

  // POST-MORTEM AND DMA
  gq_tmr_reg #(
      .W  (1),
      .RST(1'b0)
  ) u_pm_capture (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (wr_hit(GQ_R_PM_CTRL)),
      .d    (rg_wr_data[GQ_PM_CTRL_CAPTURE]),
      .q    (rg_pm_capture)
  );

  gq_tmr_reg #(
      .W  (GQ_PM_ADDR_W),
      .RST(GQ_PM_POST_RST)
  ) u_pm_post (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (wr_hit(GQ_R_PM_POST)),
      .d    (rg_wr_data[GQ_PM_ADDR_W-1:0]),
      .q    (rg_pm_post)
  );

  gq_tmr_reg #(
      .W  (DMA_LO_W),
      .RST({DMA_LO_W{1'b0}})
  ) u_dma_lo (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (wr_hit(GQ_R_DMA_ADDR_LO)),
      .d    (rg_wr_data[DW-1:DMA_LO_LSB]),
      .q    (rg_dma_lo)
  );

  gq_tmr_reg #(
      .W  (DMA_HI_W),
      .RST({DMA_HI_W{1'b0}})
  ) u_dma_hi (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (wr_hit(GQ_R_DMA_ADDR_HI)),
      .d    (rg_wr_data[DMA_HI_W-1:0]),
      .q    (rg_dma_hi)
  );

  assign rg_dma_addr = {rg_dma_hi, rg_dma_lo, {DMA_LO_LSB{1'b0}}};

  // CALIBRATION
  // Each word is also listed in digest order with its address, for the walk
  // port and the APB read.
  wire [CRC_NREG*DW-1:0] rg_dig_word;
  wire [CRC_NREG*AW-1:0] rg_dig_addr;
  wire [      N_CAV-1:0] rg_norm_hit;
  wire [      N_CAV-1:0] rg_cal_hit;

  genvar c;
  genvar j;
  generate
    for (c = 0; c < N_CAV; c = c + 1) begin : g_cav
      localparam [AW-1:0] NORM_LO = GQ_R_NORM0 + c * NORM_CAV_STRIDE;
      localparam [AW-1:0] NORM_HI = NORM_LO + NORM_CAV_STRIDE;
      localparam CAL_BASE = {{PAD_W{1'b0}}, GQ_R_CAL0} + c * CAL_CAV_STRIDE;
      localparam [AW-1:0] CAL_ADDR = CAL_BASE[AW-1:0];
      localparam CAL_TOP = CAL_BASE + CAL_CAV_STRIDE;
      localparam [AW-1:0] CAL_HI = CAL_TOP[AW-1:0];
      localparam BS_BASE = {{PAD_W{1'b0}}, GQ_R_BS0} + c * CAL_CAV_STRIDE;
      localparam [AW-1:0] BS_ADDR = BS_BASE[AW-1:0];
      localparam BS_TOP = BS_BASE + BS_WORDS * WORD_BYTES;
      localparam [AW-1:0] BS_HI = BS_TOP[AW-1:0];

      // write data copy
      // Each cavity has its own copy of the write data, because one shared flop
      // would drive about 600 loads that synthesis does not buffer across the
      // register hierarchy.
      wire cav_setup;
      reg [DW-1:0] rg_cav_wdata_q;

      assign cav_setup = rg_setup && ((rg_setup_addr >= NORM_LO && rg_setup_addr < NORM_HI) ||
                                      (rg_setup_addr >= CAL_ADDR && rg_setup_addr < CAL_HI) ||
                                      (rg_setup_addr >= BS_ADDR && rg_setup_addr < BS_HI));

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) rg_cav_wdata_q <= {DW{1'b0}};
        else if (cav_setup) rg_cav_wdata_q <= rg_setup_data;
      end

      // normalization
      for (j = 0; j < GQ_N_FEAT; j = j + 1) begin : g_feat
        localparam F = c * GQ_N_FEAT + j;
        localparam [AW-1:0] OFF_ADDR = GQ_R_NORM0 + c * NORM_CAV_STRIDE + j * NORM_FEAT_STRIDE;
        localparam [AW-1:0] SCL_ADDR = OFF_ADDR + WORD_BYTES;
        localparam OFF_IDX = DIG_NORM + 2 * F;
        localparam SCL_IDX = OFF_IDX + 1;

        wire [SCL_REG_W-1:0] scl_q;

        gq_tmr_reg #(
            .W  (GQ_RAW_W),
            .RST({GQ_RAW_W{1'b0}})
        ) u_off (
            .clk  (clk),
            .rst_n(rst_n),
            .we   (wr_hit(OFF_ADDR)),
            .d    (rg_cav_wdata_q[GQ_RAW_W-1:0]),
            .q    (rg_norm_off[F*GQ_RAW_W+:GQ_RAW_W])
        );

        gq_tmr_reg #(
            .W  (SCL_REG_W),
            .RST(SCL_RST)
        ) u_scl (
            .clk  (clk),
            .rst_n(rst_n),
            .we   (wr_hit(SCL_ADDR)),
            .d    (rg_cav_wdata_q[SCL_REG_W-1:0]),
            .q    (scl_q)
        );

        assign rg_norm_scl[F*GQ_SCL_W+:GQ_SCL_W]       = scl_q[GQ_SCL_W-1:0];
        assign rg_norm_shf[F*GQ_FSHIFT_W+:GQ_FSHIFT_W] = scl_q[GQ_SCL_W+:GQ_FSHIFT_W];

        assign rg_dig_word[OFF_IDX*DW+:DW]             = rg_norm_off[F*GQ_RAW_W+:GQ_RAW_W];
        assign rg_dig_word[SCL_IDX*DW+:DW]             = {{(DW - SCL_REG_W) {1'b0}}, scl_q};
        assign rg_dig_addr[OFF_IDX*AW+:AW]             = OFF_ADDR;
        assign rg_dig_addr[SCL_IDX*AW+:AW]             = SCL_ADDR;
      end

      // front-end calibration
      localparam PHI_BASE = CAL_BASE + CAL_GAINS * WORD_BYTES;
      localparam [AW-1:0] PHI_ADDR = PHI_BASE[AW-1:0];
      localparam CAL_IDX = DIG_CAL + c * CAL_WORDS;

      wire [GQ_CAL_W*CAL_GAINS-1:0] cal_q;

      for (k = 0; k < CAL_GAINS; k = k + 1) begin : g_cal
        localparam [AW-1:0] ADDR = CAL_ADDR + k * WORD_BYTES;

        gq_tmr_reg #(
            .W  (GQ_CAL_W),
            .RST({GQ_CAL_W{1'b0}})
        ) u_cal (
            .clk  (clk),
            .rst_n(rst_n),
            .we   (wr_hit(ADDR)),
            .d    (rg_cav_wdata_q[GQ_CAL_W-1:0]),
            .q    (cal_q[k*GQ_CAL_W+:GQ_CAL_W])
        );

        assign rg_dig_word[(CAL_IDX+k)*DW+:DW] = cal_q[k*GQ_CAL_W+:GQ_CAL_W];
        assign rg_dig_addr[(CAL_IDX+k)*AW+:AW] = ADDR;
      end

      gq_tmr_reg #(
          .W  (GQ_ANGLE_W),
          .RST({GQ_ANGLE_W{1'b0}})
      ) u_phi_ref (
          .clk  (clk),
          .rst_n(rst_n),
          .we   (wr_hit(PHI_ADDR)),
          .d    (rg_cav_wdata_q[GQ_ANGLE_W-1:0]),
          .q    (rg_phi_ref[c*GQ_ANGLE_W+:GQ_ANGLE_W])
      );

      assign rg_dig_word[(CAL_IDX+CAL_GAINS)*DW+:DW] = {
        {(DW - GQ_ANGLE_W) {1'b0}}, rg_phi_ref[c*GQ_ANGLE_W+:GQ_ANGLE_W]
      };
      assign rg_dig_addr[(CAL_IDX+CAL_GAINS)*AW+:AW] = PHI_ADDR;

      assign rg_cal_kf[c*GQ_CAL_W+:GQ_CAL_W] = cal_q[0*GQ_CAL_W+:GQ_CAL_W];
      assign rg_cal_kr[c*GQ_CAL_W+:GQ_CAL_W] = cal_q[1*GQ_CAL_W+:GQ_CAL_W];
      assign rg_cal_ku[c*GQ_CAL_W+:GQ_CAL_W] = cal_q[2*GQ_CAL_W+:GQ_CAL_W];

      // backstop thresholds
      localparam BS_IDX = DIG_BS + c * BS_WORDS;

      wire [DW*BS_WORDS-1:0] bs_q;

      for (k = 0; k < BS_WORDS; k = k + 1) begin : g_bs
        localparam [AW-1:0] ADDR = BS_ADDR + k * WORD_BYTES;

        gq_tmr_reg #(
            .W  (DW),
            .RST(BS_RST)
        ) u_bs (
            .clk  (clk),
            .rst_n(rst_n),
            .we   (wr_hit(ADDR)),
            .d    (rg_cav_wdata_q),
            .q    (bs_q[k*DW+:DW])
        );

        assign rg_dig_word[(BS_IDX+k)*DW+:DW] = bs_q[k*DW+:DW];
        assign rg_dig_addr[(BS_IDX+k)*AW+:AW] = ADDR;
      end

      assign rg_bs_pd[c*DW+:DW] = bs_q[0*DW+:DW];
      assign rg_bs_d[c*DW+:DW] = bs_q[1*DW+:DW];
      assign rg_bs_pr[c*DW+:DW] = bs_q[2*DW+:DW];

      // refill restart on normalization and calibration writes
      assign rg_norm_hit[c] = rg_wr_addr >= NORM_LO && rg_wr_addr < NORM_HI;
      assign rg_cal_hit[c] = rg_wr_addr >= CAL_ADDR && rg_wr_addr < CAL_HI;
    end
  endgenerate

  assign rg_dig_word[DIG_TRIP_HI*DW+:DW] = {{(DW - GQ_SCORE_W) {1'b0}}, rg_trip_hi};
  assign rg_dig_word[DIG_TRIP_LO*DW+:DW] = {{(DW - GQ_SCORE_W) {1'b0}}, rg_trip_lo};
  assign rg_dig_word[DIG_PERSIST*DW+:DW] = {{(DW - GQ_PERSIST_W) {1'b0}}, rg_persist};
  assign rg_dig_addr[DIG_TRIP_HI*AW+:AW] = GQ_R_TRIP_HI;
  assign rg_dig_addr[DIG_TRIP_LO*AW+:AW] = GQ_R_TRIP_LO;
  assign rg_dig_addr[DIG_PERSIST*AW+:AW] = GQ_R_PERSIST;

  // PROTECTED WRITES
  // Only valid offsets reach this point, so a range check is enough for the
  // calibration block.
  reg rg_prot_addr;

  always @* begin
    case (rg_wr_addr)
      GQ_R_CAV_EN, GQ_R_POLICY, GQ_R_STALE_LIMIT, GQ_R_SKEW_LIMIT, GQ_R_DEADLINE, GQ_R_DIGEST,
          GQ_R_TRIP_HI, GQ_R_TRIP_LO, GQ_R_PERSIST:
      rg_prot_addr = 1'b1;
      default:
      rg_prot_addr = (rg_wr_addr >= GQ_R_NORM0 && rg_wr_addr <= NORM_END) ||
          (rg_wr_addr >= GQ_R_CAL0 && rg_wr_addr <= CAL_END) ||
          (rg_wr_addr >= GQ_R_BS0 && rg_wr_addr <= BS_END);
    endcase
  end

  assign rg_cfg_prot  = rg_wr_en && rg_prot_addr;
  assign rg_cfg_touch = {N_CAV{rg_wr_en}} & (rg_norm_hit | rg_cal_hit);

  // DIGEST WALK PORT
  // The index comes from a flop in the weight store and the word returns a cycle later.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rg_wk_reg_data <= {DW{1'b0}};
    else if (wk_reg_idx < NREG) rg_wk_reg_data <= rg_dig_word[wk_reg_idx*DW+:DW];
    else rg_wk_reg_data <= {DW{1'b0}};
  end

  // READ BACK
  // Search the indexed groups outside the case, so that every variable is
  // assigned on every path.
  reg     [DW-1:0] rg_cfg_rd_table;
  integer          i;

  always @* begin
    rg_cfg_rd_table = {DW{1'b0}};
    for (i = 0; i < BANK_WORDS; i = i + 1) begin
      if (rg_rd_addr == word_at(GQ_R_BANK_DATA0, i[AW-1:0]))
        rg_cfg_rd_table = rg_bank_wdata[i*DW+:DW];
    end
    for (i = 0; i < CRC_NREG; i = i + 1) begin
      if (rg_rd_addr == rg_dig_addr[i*AW+:AW]) rg_cfg_rd_table = rg_dig_word[i*DW+:DW];
    end
  end

  always @* begin
    rg_cfg_rd_data = {DW{1'b0}};
    case (rg_rd_addr)
      GQ_R_SCRATCH:     rg_cfg_rd_data = rg_scratch;
      GQ_R_CAV_EN:      rg_cfg_rd_data[N_CAV-1:0] = rg_cav_en;
      GQ_R_POLICY:      rg_cfg_rd_data[0] = rg_policy;
      GQ_R_STALE_LIMIT: rg_cfg_rd_data[GQ_LIMIT_W-1:0] = rg_stale_limit;
      GQ_R_SKEW_LIMIT:  rg_cfg_rd_data[GQ_LIMIT_W-1:0] = rg_skew_limit;
      GQ_R_DEADLINE:    rg_cfg_rd_data[GQ_LIMIT_W-1:0] = rg_deadline;
      GQ_R_DIGEST:      rg_cfg_rd_data = rg_digest_rb;
      GQ_R_IRQ_ENABLE:  rg_cfg_rd_data[GQ_IRQ_W-1:0] = rg_irq_enable;
      GQ_R_BANK_ADDR: begin
        rg_cfg_rd_data[BANK_ADDR_W-1:0]   = rg_bank_word;
        rg_cfg_rd_data[GQ_BANK_ADDR_BANK] = rg_bank_sel;
      end
      GQ_R_PM_CTRL:     rg_cfg_rd_data[GQ_PM_CTRL_CAPTURE] = rg_pm_capture;
      GQ_R_PM_POST:     rg_cfg_rd_data[GQ_PM_ADDR_W-1:0] = rg_pm_post;
      GQ_R_DMA_ADDR_LO: rg_cfg_rd_data[DW-1:DMA_LO_LSB] = rg_dma_lo;
      GQ_R_DMA_ADDR_HI: rg_cfg_rd_data[DMA_HI_W-1:0] = rg_dma_hi;
      default:          rg_cfg_rd_data = rg_cfg_rd_table;
    endcase
  end

endmodule
