// APB register file with the authorized clear.
module gq_regs (
    clk,
    rst_n,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    pstrb,
    pprot,
    prdata,
    pready,
    pslverr,
    irq,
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
    rg_touch,
    rg_prot_wr,
    rg_swap_req,
    rg_swap_bank,
    rg_cause_clr,
    rg_clear_vld,
    rg_clear_mask,
    rg_trip_pop,
    rg_max_lat_clr,
    rg_bank_req,
    rg_bank_we,
    rg_bank_sel,
    rg_bank_row,
    rg_bank_half,
    rg_bank_wdata,
    rg_bank_wr,
    rg_bank_wr_bank,
    rg_bank_wr_busy,
    bank_ack,
    bank_err,
    bank_rdata,
    wk_reg_idx,
    rg_wk_reg_data,
    rg_pm_capture,
    rg_pm_unfreeze,
    rg_pm_post,
    rg_dma_addr,
    rg_dma_start,
    init_done,
    pm_init_done,
    armed,
    arm_status,
    arm_crc_result,
    arm_cause,
    arm_swap_take,
    arm_disarm,
    flt_gap,
    flt_order,
    flt_stale,
    flt_frame,
    drop,
    sat_vld,
    sat_cav,
    sat_cnt,
    trip_state,
    trip_rise,
    trip_fifo_count,
    trip_fifo_ovf,
    trip_rec,
    last_score,
    refill_cnt,
    eval_done,
    deadline_miss,
    max_latency,
    ws_corr,
    ws_uncorr,
    hs_corr,
    hs_uncorr,
    sched_err,
    pm_corr,
    pm_uncorr,
    pm_missed,
    pm_status,
    pm_freeze_event,
    dma_status,
    dma_done_event,
    dma_err_event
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
  localparam STRB_W = DW / 8;
  localparam WORD_BYTES = DW / 8;
  localparam WORD_LSB = $clog2(WORD_BYTES);
  localparam NF = N_CAV * GQ_N_FEAT;
  localparam BANK_WORDS = GQ_WORD_W / DW;
  localparam SAT_CNT_W = $clog2(GQ_N_FEAT + 1);
  localparam FIFO_COUNT_W = $clog2(GQ_TRIP_FIFO_DEPTH + 1);
  localparam MISS_W = $clog2(N_CAV + 1);
  localparam PAD_W = DW - AW;
  localparam integer TRIP_REC_WORDS =
      ({{PAD_W{1'b0}}, GQ_R_TRIP_REC4} - {{PAD_W{1'b0}}, GQ_R_TRIP_REC0}) / WORD_BYTES + 1;
  localparam CLEAR_W = $clog2(GQ_CLEAR_WINDOW + 1);
  localparam [CLEAR_W-1:0] CLEAR_OPEN = GQ_CLEAR_WINDOW;

  // fields without a shared name
  localparam BUILD_CAV_LSB = 0;
  localparam BUILD_CAV_W = 4;
  localparam BUILD_CH_LSB = 8;
  localparam BUILD_CH_W = 6;
  localparam BUILD_LAYERS_LSB = 16;
  localparam BUILD_LAYERS_W = 4;
  localparam BUILD_VERSION_LSB = 24;
  localparam [BUILD_CAV_W-1:0] BUILD_CAV = N_CAV[BUILD_CAV_W-1:0];
  localparam [BUILD_CH_W-1:0] BUILD_CH = N_CH[BUILD_CH_W-1:0];
  localparam [BUILD_LAYERS_W-1:0] BUILD_LAYERS = N_LAYERS[BUILD_LAYERS_W-1:0];
  localparam STATUS_PM_FROZEN = 2;
  localparam STATUS_DMA_BUSY = 3;
  localparam SWAP_BANK = 0;
  localparam DMA_CTRL_START = 0;
  localparam BANK_STATUS_REFUSED = 0;

  // per-cavity and calibration ranges
  localparam CAL_WORDS = 4;
  localparam BS_WORDS = 3;
  localparam CAL_CAV_STRIDE = CAL_WORDS * WORD_BYTES;
  localparam BS_SLOT_W = $clog2(CAL_CAV_STRIDE);
  localparam SLOT_W = BS_SLOT_W - WORD_LSB;
  localparam CAV_SPAN = N_CAV * WORD_BYTES;
  localparam BANK_SPAN = BANK_WORDS * WORD_BYTES;
  localparam NORM_SPAN = N_CAV * GQ_N_FEAT * 2 * WORD_BYTES;
  localparam CAL_SPAN = N_CAV * CAL_CAV_STRIDE;
  localparam [AW:0] CAV_BYTES = CAV_SPAN[AW:0];
  localparam [AW:0] BANK_BYTES = BANK_SPAN[AW:0];
  localparam [AW:0] NORM_BYTES = NORM_SPAN[AW:0];
  localparam [AW:0] CAL_BYTES = CAL_SPAN[AW:0];
  localparam [SLOT_W-1:0] BS_SLOTS = BS_WORDS[SLOT_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire psel;
  input wire penable;
  input wire pwrite;
  /* verilator lint_off UNUSEDSIGNAL */  // byte lanes of the address are ignored
  input wire [AW-1:0] paddr;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [DW-1:0] pwdata;
  input wire [STRB_W-1:0] pstrb;
  /* verilator lint_off UNUSEDSIGNAL */  // protection attributes are ignored
  input wire [2:0] pprot;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire [DW-1:0] prdata;
  output wire pready;
  output wire pslverr;
  output wire irq;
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
  output wire [N_CAV-1:0] rg_touch;
  output wire rg_prot_wr;
  output wire rg_swap_req;
  output wire rg_swap_bank;
  output wire [GQ_CAUSE_W-1:0] rg_cause_clr;
  output wire rg_clear_vld;
  output wire [N_CAV-1:0] rg_clear_mask;
  output wire rg_trip_pop;
  output wire rg_max_lat_clr;
  output wire rg_bank_req;
  output wire rg_bank_we;
  output wire rg_bank_sel;
  output wire [GQ_ROW_ADDR_W-1:0] rg_bank_row;
  output wire rg_bank_half;
  output wire [GQ_WORD_W-1:0] rg_bank_wdata;
  output wire rg_bank_wr;
  output wire rg_bank_wr_bank;
  output wire rg_bank_wr_busy;
  input wire bank_ack;
  input wire bank_err;
  input wire [GQ_WORD_W-1:0] bank_rdata;
  input wire [CRC_REG_W-1:0] wk_reg_idx;
  output wire [DW-1:0] rg_wk_reg_data;
  output wire rg_pm_capture;
  output wire rg_pm_unfreeze;
  output wire [GQ_PM_ADDR_W-1:0] rg_pm_post;
  output wire [GQ_DMA_ADDR_W-1:0] rg_dma_addr;
  output wire rg_dma_start;
  input wire init_done;
  input wire pm_init_done;
  input wire armed;
  input wire [DW-1:0] arm_status;
  input wire [DW-1:0] arm_crc_result;
  input wire [GQ_CAUSE_W-1:0] arm_cause;
  input wire arm_swap_take;
  input wire arm_disarm;
  input wire [N_CAV-1:0] flt_gap;
  input wire [N_CAV-1:0] flt_order;
  input wire [N_CAV-1:0] flt_stale;
  input wire flt_frame;
  input wire drop;
  input wire sat_vld;
  input wire [CAV_W-1:0] sat_cav;
  input wire [SAT_CNT_W-1:0] sat_cnt;
  input wire [N_CAV-1:0] trip_state;
  input wire [N_CAV-1:0] trip_rise;
  input wire [FIFO_COUNT_W-1:0] trip_fifo_count;
  input wire trip_fifo_ovf;
  input wire [TRIP_REC_WORDS*DW-1:0] trip_rec;
  input wire [N_CAV*GQ_SCORE_W-1:0] last_score;
  input wire [N_CAV*REFILL_W-1:0] refill_cnt;
  input wire eval_done;
  input wire deadline_miss;
  input wire [GQ_OFS_W-1:0] max_latency;
  input wire ws_corr;
  input wire ws_uncorr;
  input wire hs_corr;
  input wire hs_uncorr;
  input wire sched_err;
  input wire pm_corr;
  input wire pm_uncorr;
  input wire [MISS_W-1:0] pm_missed;
  input wire [DW-1:0] pm_status;
  input wire pm_freeze_event;
  input wire [DW-1:0] dma_status;
  input wire dma_done_event;
  input wire dma_err_event;

  // OFFSET DECODE
  function automatic in_range;
    input [AW-1:0] addr;
    input [AW-1:0] base;
    input [AW:0] bytes;
    begin
      in_range = {1'b0, addr} >= {1'b0, base} && {1'b0, addr} < {1'b0, base} + bytes;
    end
  endfunction

  function automatic [AW-1:0] word_at;
    input [AW-1:0] base;
    input [AW-1:0] index;
    begin
      word_at = base + (index << WORD_LSB);
    end
  endfunction

  function automatic addr_valid;
    input [AW-1:0] addr;
    reg fixed;
    reg bank;
    reg counters;
    reg per_cav;
    reg calibration;
    begin
      fixed = addr <= GQ_R_MODULE_FAULT || addr == GQ_R_PM_CTRL || addr == GQ_R_PM_POST ||
          addr == GQ_R_PM_STATUS || addr == GQ_R_DMA_ADDR_LO || addr == GQ_R_DMA_ADDR_HI ||
          addr == GQ_R_DMA_CTRL || addr == GQ_R_DMA_STATUS;
      bank = addr == GQ_R_BANK_ADDR || addr == GQ_R_BANK_CMD || addr == GQ_R_BANK_STATUS ||
          in_range(addr, GQ_R_BANK_DATA0, BANK_BYTES);
      counters = (addr >= GQ_R_ECC_CORR_WBANK && addr <= GQ_R_SCHED_ERR) ||
          in_range(addr, GQ_R_FAULT_CAV0, CAV_BYTES) || in_range(addr, GQ_R_SAT_CAV0, CAV_BYTES);
      per_cav = in_range(addr, GQ_R_FAULT_CAUSE0, CAV_BYTES) ||
          in_range(addr, GQ_R_REFILL0, CAV_BYTES) || in_range(addr, GQ_R_SCORE0, CAV_BYTES);
      calibration = in_range(addr, GQ_R_NORM0, NORM_BYTES) || in_range(addr, GQ_R_CAL0, CAL_BYTES)
          || (in_range(addr, GQ_R_BS0, CAL_BYTES) && addr[BS_SLOT_W-1:WORD_LSB] < BS_SLOTS);
      addr_valid = fixed || bank || counters || per_cav || calibration;
    end
  endfunction

  // SETUP PHASE
  // Decode in the setup cycle and hold for the access phase, so pready, pslverr
  // and prdata do not depend on the APB inputs. An access phase with no decode
  // (reset released mid-transfer) gets one wait state.
  wire          rg_setup;
  wire [AW-1:0] rg_word_addr;
  wire          rg_cmd_write;
  wire          rg_cmd_read;
  wire          rg_strb_err;
  wire          rg_is_cmd;
  wire          rg_addr_ok;

  reg           rg_vld_q;
  reg           rg_write_q;
  reg           rg_err_q;
  wire          rg_cmd;
  reg           rg_cmd_bad_q;
  wire          rg_cmd_we;  // bank command direction, kept off the data register
  reg  [AW-1:0] rg_addr_q;
  reg  [DW-1:0] rg_wdata_q;

  assign rg_setup     = psel && !rg_vld_q;
  assign rg_word_addr = {paddr[AW-1:WORD_LSB], {WORD_LSB{1'b0}}};
  assign rg_cmd_write = pwdata[GQ_BANK_CMD_WRITE];
  assign rg_cmd_read  = pwdata[GQ_BANK_CMD_READ];
  assign rg_strb_err  = pwrite && pstrb != {STRB_W{1'b1}};
  assign rg_is_cmd    = pwrite && rg_word_addr == GQ_R_BANK_CMD && !rg_strb_err;
  assign rg_addr_ok   = addr_valid(rg_word_addr);

  // ACCESS PHASE
  wire rg_done;
  wire rg_bank_done;
  wire rg_wr_en;

  assign pready   = rg_vld_q && (!rg_cmd || rg_bank_done);
  assign rg_done  = pready && psel && penable;
  assign rg_wr_en = rg_done && rg_write_q && !rg_err_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_vld_q     <= 1'b0;
      rg_write_q   <= 1'b0;
      rg_err_q     <= 1'b0;
      rg_cmd_bad_q <= 1'b0;
      rg_addr_q    <= {AW{1'b0}};
      rg_wdata_q   <= {DW{1'b0}};
    end else begin
      rg_vld_q <= psel && !rg_done;
      if (rg_setup) begin
        rg_write_q <= pwrite;
        rg_err_q <= !rg_addr_ok || rg_strb_err || (rg_is_cmd && rg_cmd_write == rg_cmd_read);
        rg_cmd_bad_q <= rg_is_cmd && rg_cmd_write == rg_cmd_read;
        rg_addr_q <= rg_word_addr;
        rg_wdata_q <= pwdata;
      end
    end
  end

  // BANK COMMAND FLAGS
  // The command flag and its direction are voted, because one upset of either
  // could end a command before its answer or take a bank write for a read,
  // and the write would then restart no digest walk. The flag is also cleared
  // when the access completes, so that an upset of the valid flag between
  // transfers cannot issue the last command again.
  wire [1:0] rg_cmd_d;

  assign rg_cmd_d = rg_setup ?
      {rg_is_cmd && rg_cmd_write != rg_cmd_read, rg_cmd_write} : {1'b0, rg_cmd_we};

  gq_tmr_reg #(
      .W  (2),
      .RST(2'b00)
  ) u_cmd (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (rg_setup || rg_done),
      .d    (rg_cmd_d),
      .q    ({rg_cmd, rg_cmd_we})
  );

  // WRITE PULSES
  function automatic wr_hit;
    input [AW-1:0] addr;
    begin
      wr_hit = rg_wr_en && rg_addr_q == addr;
    end
  endfunction

  wire rg_cfg_prot;
  wire rg_bank_prot;

  assign rg_prot_wr     = rg_cfg_prot || rg_bank_prot;
  assign rg_swap_req    = wr_hit(GQ_R_SWAP);
  assign rg_swap_bank   = rg_wdata_q[SWAP_BANK];
  assign rg_cause_clr   = {GQ_CAUSE_W{wr_hit(GQ_R_DISARM_CAUSE)}} & rg_wdata_q[GQ_CAUSE_W-1:0];
  assign rg_trip_pop    = wr_hit(GQ_R_TRIP_POP);
  assign rg_max_lat_clr = wr_hit(GQ_R_MAX_LATENCY);
  assign rg_pm_unfreeze = wr_hit(GQ_R_PM_CTRL) && rg_wdata_q[GQ_PM_CTRL_UNFREEZE];
  assign rg_dma_start   = wr_hit(GQ_R_DMA_CTRL) && rg_wdata_q[DMA_CTRL_START];

  // AUTHORIZED CLEAR
  // A mask write in the 64th cycle after the key is still inside the window.
  // The count is voted, because one flipped bit could open a window without a key.
  wire [CLEAR_W-1:0] rg_clear_win_q;
  reg  [CLEAR_W-1:0] rg_clear_win_d;
  wire               rg_key_wr;
  wire               rg_mask_wr;

  assign rg_key_wr     = wr_hit(GQ_R_CLEAR_KEY);
  assign rg_mask_wr    = wr_hit(GQ_R_CLEAR_MASK);
  assign rg_clear_vld  = rg_mask_wr && rg_clear_win_q != {CLEAR_W{1'b0}};
  assign rg_clear_mask = {N_CAV{rg_clear_vld}} & rg_wdata_q[N_CAV-1:0];

  always @(*) begin
    rg_clear_win_d = rg_clear_win_q;
    if (rg_key_wr) rg_clear_win_d = (rg_wdata_q == GQ_CLEAR_KEY) ? CLEAR_OPEN : {CLEAR_W{1'b0}};
    else if (rg_mask_wr) rg_clear_win_d = {CLEAR_W{1'b0}};
    else if (rg_clear_win_q != {CLEAR_W{1'b0}}) rg_clear_win_d = rg_clear_win_q - 1'b1;
  end

  gq_tmr_reg #(
      .W  (CLEAR_W),
      .RST({CLEAR_W{1'b0}})
  ) u_clear_win (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (1'b1),
      .d    (rg_clear_win_d),
      .q    (rg_clear_win_q)
  );

  // CONFIGURATION
  wire [GQ_IRQ_W-1:0] rg_irq_enable;
  wire [      DW-1:0] rg_cfg_rd_data;
  wire                rg_bank_load;

  gq_regs_cfg #(
      .N_CAV   (N_CAV),
      .N_CH    (N_CH),
      .N_LAYERS(N_LAYERS)
  ) u_cfg (
      .clk           (clk),
      .rst_n         (rst_n),
      .rg_wr_en      (rg_wr_en),
      .rg_wr_addr    (rg_addr_q),
      .rg_wr_data    (rg_wdata_q),
      .rg_rd_addr    (rg_addr_q),
      .rg_setup      (rg_setup),
      .rg_setup_addr (rg_word_addr),
      .rg_setup_data (pwdata),
      .rg_bank_load  (rg_bank_load),
      .bank_rdata    (bank_rdata),
      .wk_reg_idx    (wk_reg_idx),
      .rg_cav_en     (rg_cav_en),
      .rg_policy     (rg_policy),
      .rg_stale_limit(rg_stale_limit),
      .rg_skew_limit (rg_skew_limit),
      .rg_deadline   (rg_deadline),
      .rg_digest     (rg_digest),
      .rg_trip_hi    (rg_trip_hi),
      .rg_trip_lo    (rg_trip_lo),
      .rg_persist    (rg_persist),
      .rg_norm_off   (rg_norm_off),
      .rg_norm_scl   (rg_norm_scl),
      .rg_norm_shf   (rg_norm_shf),
      .rg_cal_kf     (rg_cal_kf),
      .rg_cal_kr     (rg_cal_kr),
      .rg_cal_ku     (rg_cal_ku),
      .rg_phi_ref    (rg_phi_ref),
      .rg_bs_pd      (rg_bs_pd),
      .rg_bs_d       (rg_bs_d),
      .rg_bs_pr      (rg_bs_pr),
      .rg_irq_enable (rg_irq_enable),
      .rg_bank_sel   (rg_bank_sel),
      .rg_bank_row   (rg_bank_row),
      .rg_bank_half  (rg_bank_half),
      .rg_bank_wdata (rg_bank_wdata),
      .rg_pm_capture (rg_pm_capture),
      .rg_pm_post    (rg_pm_post),
      .rg_dma_addr   (rg_dma_addr),
      .rg_cfg_prot   (rg_cfg_prot),
      .rg_cfg_touch  (rg_touch),
      .rg_cfg_rd_data(rg_cfg_rd_data),
      .rg_wk_reg_data(rg_wk_reg_data)
  );

  // BANK PORT
  wire rg_bank_refused;
  wire rg_bank_status;

  gq_regs_bank u_bank (
      .clk            (clk),
      .rst_n          (rst_n),
      .rg_cmd_vld     (rg_vld_q && rg_cmd),
      .rg_cmd_we      (rg_cmd_we),
      .rg_cmd_bad     (rg_done && rg_cmd_bad_q),
      .rg_bank_sel    (rg_bank_sel),
      .bank_ack       (bank_ack),
      .bank_err       (bank_err),
      .rg_bank_req    (rg_bank_req),
      .rg_bank_we     (rg_bank_we),
      .rg_bank_done   (rg_bank_done),
      .rg_bank_refused(rg_bank_refused),
      .rg_bank_load   (rg_bank_load),
      .rg_bank_wr     (rg_bank_wr),
      .rg_bank_wr_bank(rg_bank_wr_bank),
      .rg_bank_wr_busy(rg_bank_wr_busy),
      .rg_bank_prot   (rg_bank_prot),
      .rg_bank_status (rg_bank_status)
  );

  // COUNTERS AND INTERRUPTS
  wire [DW-1:0] rg_cnt_rd_data;

  gq_regs_cnt #(
      .N_CAV   (N_CAV),
      .N_CH    (N_CH),
      .N_LAYERS(N_LAYERS)
  ) u_cnt (
      .clk            (clk),
      .rst_n          (rst_n),
      .rg_wr_en       (rg_wr_en),
      .rg_wr_addr     (rg_addr_q),
      .rg_wr_data     (rg_wdata_q),
      .rg_rd_addr     (rg_addr_q),
      .rg_irq_enable  (rg_irq_enable),
      .rg_dma_refused (rg_dma_start && !pm_status[GQ_PM_ST_FROZEN]),
      .armed          (armed),
      .arm_status     (arm_status),
      .arm_swap_take  (arm_swap_take),
      .arm_disarm     (arm_disarm),
      .flt_gap        (flt_gap),
      .flt_order      (flt_order),
      .flt_stale      (flt_stale),
      .flt_frame      (flt_frame),
      .drop           (drop),
      .sat_vld        (sat_vld),
      .sat_cav        (sat_cav),
      .sat_cnt        (sat_cnt),
      .trip_state     (trip_state),
      .trip_rise      (trip_rise),
      .trip_fifo_count(trip_fifo_count),
      .trip_fifo_ovf  (trip_fifo_ovf),
      .eval_done      (eval_done),
      .deadline_miss  (deadline_miss),
      .ws_corr        (ws_corr),
      .ws_uncorr      (ws_uncorr),
      .hs_corr        (hs_corr),
      .hs_uncorr      (hs_uncorr),
      .sched_err      (sched_err),
      .pm_corr        (pm_corr),
      .pm_uncorr      (pm_uncorr),
      .pm_missed      (pm_missed),
      .pm_status      (pm_status),
      .pm_freeze_event(pm_freeze_event),
      .dma_status     (dma_status),
      .dma_done_event (dma_done_event),
      .dma_err_event  (dma_err_event),
      .rg_cnt_rd_data (rg_cnt_rd_data),
      .irq            (irq)
  );

  // STATUS READ
  reg     [DW-1:0] rg_sts_rd_data;
  reg     [DW-1:0] rg_sts_rd_table;
  integer          c;

  always @* begin
    rg_sts_rd_table = {DW{1'b0}};
    for (c = 0; c < TRIP_REC_WORDS; c = c + 1) begin
      if (rg_addr_q == word_at(GQ_R_TRIP_REC0, c[AW-1:0])) rg_sts_rd_table = trip_rec[c*DW+:DW];
    end
    for (c = 0; c < N_CAV; c = c + 1) begin
      if (rg_addr_q == word_at(GQ_R_REFILL0, c[AW-1:0]))
        rg_sts_rd_table[REFILL_W-1:0] = refill_cnt[c*REFILL_W+:REFILL_W];
      if (rg_addr_q == word_at(GQ_R_SCORE0, c[AW-1:0]))
        rg_sts_rd_table[GQ_SCORE_W-1:0] = last_score[c*GQ_SCORE_W+:GQ_SCORE_W];
    end
  end

  always @* begin
    rg_sts_rd_data = {DW{1'b0}};
    case (rg_addr_q)
      GQ_R_ID: rg_sts_rd_data = GQ_ID;
      GQ_R_BUILD: begin
        rg_sts_rd_data[BUILD_CAV_LSB+:BUILD_CAV_W] = BUILD_CAV;
        rg_sts_rd_data[BUILD_CH_LSB+:BUILD_CH_W] = BUILD_CH;
        rg_sts_rd_data[BUILD_LAYERS_LSB+:BUILD_LAYERS_W] = BUILD_LAYERS;
        rg_sts_rd_data[BUILD_VERSION_LSB+:8] = GQ_VERSION;
      end
      GQ_R_STATUS: begin
        rg_sts_rd_data[GQ_STATUS_INIT_DONE] = init_done && pm_init_done;
        rg_sts_rd_data[GQ_STATUS_ARMED] = armed;
        rg_sts_rd_data[STATUS_PM_FROZEN] = pm_status[GQ_PM_ST_FROZEN];
        rg_sts_rd_data[STATUS_DMA_BUSY] = dma_status[GQ_DMA_ST_BUSY];
      end
      GQ_R_ARM_STATUS: rg_sts_rd_data = arm_status;
      GQ_R_CRC_RESULT: rg_sts_rd_data = arm_crc_result;
      GQ_R_DISARM_CAUSE: rg_sts_rd_data[GQ_CAUSE_W-1:0] = arm_cause;
      GQ_R_TRIP_STATUS: rg_sts_rd_data[N_CAV-1:0] = trip_state;
      GQ_R_MAX_LATENCY: rg_sts_rd_data[GQ_OFS_W-1:0] = max_latency;
      GQ_R_BANK_STATUS: rg_sts_rd_data[BANK_STATUS_REFUSED] = rg_bank_status;
      GQ_R_PM_STATUS: rg_sts_rd_data = pm_status;
      default: rg_sts_rd_data = rg_sts_rd_table;
    endcase
  end

  // READ DATA AND RESPONSE
  // The groups answer disjoint offsets, so their read data are ORed.
  wire rg_rd_vld;

  assign rg_rd_vld = rg_vld_q && !rg_write_q && !rg_err_q;
  assign prdata    = {DW{rg_rd_vld}} & (rg_sts_rd_data | rg_cfg_rd_data | rg_cnt_rd_data);
  assign pslverr   = pready && (rg_err_q || rg_bank_refused);

endmodule
