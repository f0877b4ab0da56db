module tb_gq_regs;

  parameter int N_CAV = 8;
  parameter int N_CH = 32;
  parameter int N_LAYERS = 6;
  parameter string TEST_NAME = "regs";  // name on the PASS line
  parameter string UPSET = "";  // bank command upset case run alone: issued, command

  /* verilator lint_off UNUSEDPARAM */  // shared widths, the testbench uses a few
  `include "gq_defs.vh"
  `include "gq_derived.vh"
  /* verilator lint_on UNUSEDPARAM */

  `include "gq_model.svh"

  // Reference helpers return more fields than each caller needs.
  /* verilator lint_off UNUSEDSIGNAL */

  localparam int WATCHDOG_CYCLES = 400000;
  localparam int NF = N_CAV * 8;
  localparam int NREG = 23 * N_CAV + 3;  // digest registers
  localparam logic [31:0] KEY = 32'hC1EA_5AFE;

  // OFFSETS, AS IN THE SPECIFICATION
  localparam int A_ID = 'h000, A_BUILD = 'h004, A_SCRATCH = 'h008, A_STATUS = 'h00C;
  localparam int A_CAV_EN = 'h010, A_POLICY = 'h014, A_STALE = 'h018, A_SKEW = 'h01C;
  localparam int A_DEADLINE = 'h020, A_DIGEST = 'h024, A_SWAP = 'h028, A_ARM_STATUS = 'h02C;
  localparam int A_CRC = 'h030, A_DISARM = 'h034, A_TRIP_HI = 'h038, A_TRIP_LO = 'h03C;
  localparam int A_PERSIST = 'h040, A_TRIP_STATUS = 'h044, A_KEY = 'h048, A_MASK = 'h04C;
  localparam int A_FIFO_STAT = 'h050, A_POP = 'h054, A_REC0 = 'h058, A_MAX_LAT = 'h06C;
  localparam int A_IRQ_STATUS = 'h070, A_IRQ_ENABLE = 'h074, A_IRQ_RAW = 'h078;
  localparam int A_MODULE_FAULT = 'h07C, A_BANK_ADDR = 'h080, A_BANK_CMD = 'h084;
  localparam int A_BANK_STATUS = 'h088, A_BANK_DATA0 = 'h0A0, A_PM_CTRL = 'h100;
  localparam int A_PM_POST = 'h104, A_PM_STATUS = 'h108, A_DMA_LO = 'h110, A_DMA_HI = 'h114;
  localparam int A_DMA_CTRL = 'h118, A_DMA_STATUS = 'h11C, A_CNT0 = 'h180, A_CNT_LAST = 'h1BC;
  localparam int A_FAULT_CAV0 = 'h1C0, A_SAT_CAV0 = 'h1E0, A_FAULT_CAUSE0 = 'h200;
  localparam int A_REFILL0 = 'h220, A_SCORE0 = 'h240, A_NORM0 = 'h400, A_CAL0 = 'h800;
  localparam int A_BS0 = 'h880;

  typedef enum {
    K_UNUSED,
    K_RW,
    K_RO,
    K_WO,
    K_W1C,
    K_WC,
    K_CMD
  } kind_t;

  // DUT SIGNALS
  logic                       clk;
  /* verilator lint_off SYNCASYNCNET */  // the reference samples the reset synchronously
  logic                       rst_n;
  /* verilator lint_on SYNCASYNCNET */
  logic                       psel;
  logic                       penable;
  logic                       pwrite;
  logic [               11:0] paddr;
  logic [               31:0] pwdata;
  logic [                3:0] pstrb;
  logic [                2:0] pprot;
  logic [               31:0] prdata;
  logic                       pready;
  logic                       pslverr;
  logic                       irq;
  logic [          N_CAV-1:0] rg_cav_en;
  logic                       rg_policy;
  logic [               15:0] rg_stale_limit;
  logic [               15:0] rg_skew_limit;
  logic [               15:0] rg_deadline;
  logic [               31:0] rg_digest;
  logic [                7:0] rg_trip_hi;
  logic [                7:0] rg_trip_lo;
  logic [                7:0] rg_persist;
  logic [          NF*32-1:0] rg_norm_off;
  logic [          NF*16-1:0] rg_norm_scl;
  logic [           NF*6-1:0] rg_norm_shf;
  logic [       N_CAV*32-1:0] rg_cal_kf;
  logic [       N_CAV*32-1:0] rg_cal_kr;
  logic [       N_CAV*32-1:0] rg_cal_ku;
  logic [       N_CAV*16-1:0] rg_phi_ref;
  logic [       N_CAV*32-1:0] rg_bs_pd;
  logic [       N_CAV*32-1:0] rg_bs_d;
  logic [       N_CAV*32-1:0] rg_bs_pr;
  logic [          N_CAV-1:0] rg_touch;
  logic                       rg_prot_wr;
  logic                       rg_swap_req;
  logic                       rg_swap_bank;
  logic [                5:0] rg_cause_clr;
  logic                       rg_clear_vld;
  logic [          N_CAV-1:0] rg_clear_mask;
  logic                       rg_trip_pop;
  logic                       rg_max_lat_clr;
  logic                       rg_bank_req;
  logic                       rg_bank_we;
  logic                       rg_bank_sel;
  logic [                8:0] rg_bank_row;
  logic                       rg_bank_half;
  logic [              255:0] rg_bank_wdata;
  logic                       rg_bank_wr;
  logic                       rg_bank_wr_bank;
  logic                       rg_bank_wr_busy;
  logic                       bank_ack;
  logic                       bank_err;
  logic [              255:0] bank_rdata;
  logic [      CRC_REG_W-1:0] wk_reg_idx;
  logic [               31:0] rg_wk_reg_data;
  logic                       rg_pm_capture;
  logic                       rg_pm_unfreeze;
  logic [                8:0] rg_pm_post;
  logic [               63:0] rg_dma_addr;
  logic                       rg_dma_start;
  logic                       init_done;
  logic                       pm_init_done;
  logic                       armed;
  logic [               31:0] arm_status;
  logic [               31:0] arm_crc_result;
  logic [                5:0] arm_cause;
  logic                       arm_swap_take;
  logic                       arm_disarm;
  logic [          N_CAV-1:0] flt_gap;
  logic [          N_CAV-1:0] flt_order;
  logic [          N_CAV-1:0] flt_stale;
  logic                       flt_frame;
  logic                       drop;
  logic                       sat_vld;
  logic [          CAV_W-1:0] sat_cav;
  logic [                3:0] sat_cnt;
  logic [          N_CAV-1:0] trip_state;
  logic [          N_CAV-1:0] trip_rise;
  logic [                4:0] trip_fifo_count;
  logic                       trip_fifo_ovf;
  logic [              159:0] trip_rec;
  logic [        N_CAV*8-1:0] last_score;
  logic [ N_CAV*REFILL_W-1:0] refill_cnt;
  logic                       eval_done;
  logic                       deadline_miss;
  logic [               15:0] max_latency;
  logic                       ws_corr;
  logic                       ws_uncorr;
  logic                       hs_corr;
  logic                       hs_uncorr;
  logic                       sched_err;
  logic                       pm_corr;
  logic                       pm_uncorr;
  logic [$clog2(N_CAV+1)-1:0] pm_missed;
  logic [               31:0] pm_status;
  logic                       pm_freeze_event;
  logic [               31:0] dma_status;
  logic                       dma_done_event;
  logic                       dma_err_event;

  gq_regs #(
      .N_CAV   (N_CAV),
      .N_CH    (N_CH),
      .N_LAYERS(N_LAYERS)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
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
      .bank_ack       (bank_ack),
      .bank_err       (bank_err),
      .bank_rdata     (bank_rdata),
      .wk_reg_idx     (wk_reg_idx),
      .rg_wk_reg_data (rg_wk_reg_data),
      .rg_pm_capture  (rg_pm_capture),
      .rg_pm_unfreeze (rg_pm_unfreeze),
      .rg_pm_post     (rg_pm_post),
      .rg_dma_addr    (rg_dma_addr),
      .rg_dma_start   (rg_dma_start),
      .init_done      (init_done),
      .pm_init_done   (pm_init_done),
      .armed          (armed),
      .arm_status     (arm_status),
      .arm_crc_result (arm_crc_result),
      .arm_cause      (arm_cause),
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
      .trip_rec       (trip_rec),
      .last_score     (last_score),
      .refill_cnt     (refill_cnt),
      .eval_done      (eval_done),
      .deadline_miss  (deadline_miss),
      .max_latency    (max_latency),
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
      .dma_err_event  (dma_err_event)
  );

  // CLOCK AND WATCHDOG
  longint cyc;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  initial cyc = 0;
  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (cyc >= longint'(WATCHDOG_CYCLES)) $fatal(1, "watchdog expired after %0d cycles", cyc);
  end

  // REGISTER MAP FROM THE SPECIFICATION
  function automatic bit cav_slot(int addr, int base, output int cav);
    cav = (addr - base) / 4;
    return addr >= base && addr < base + 32 && cav < N_CAV;
  endfunction

  function automatic bit cal_slot(int addr, output int cav, output int word, output int group);
    group = -1;
    cav   = 0;
    word  = 0;
    if (addr >= A_NORM0 && addr < A_NORM0 + 64 * 8) begin
      cav   = (addr - A_NORM0) / 64;
      word  = (addr - A_NORM0) % 64 / 4;
      group = 0;
    end else if (addr >= A_CAL0 && addr < A_CAL0 + 16 * 8) begin
      cav   = (addr - A_CAL0) / 16;
      word  = (addr - A_CAL0) % 16 / 4;
      group = 1;
    end else if (addr >= A_BS0 && addr < A_BS0 + 16 * 8) begin
      cav   = (addr - A_BS0) / 16;
      word  = (addr - A_BS0) % 16 / 4;
      group = word < 3 ? 2 : -1;
    end
    return group >= 0 && cav < N_CAV;
  endfunction

  // kind, field mask and reset value of an RW register, protection and
  // the cavity whose refill a write restarts
  function automatic kind_t reg_kind(int addr, output logic [31:0] mask, output logic [31:0] rst,
                                     output bit prot, output int touch);
    int cav, word, group;
    mask  = '1;
    rst   = '0;
    prot  = 1'b0;
    touch = -1;
    if (addr >= A_NORM0) begin
      if (!cal_slot(addr, cav, word, group)) return K_UNUSED;
      prot = 1'b1;
      case (group)
        0: begin
          touch = cav;
          if (word % 2 == 1) begin
            mask = 32'h003F_FFFF;
            rst  = 32'h1;
          end
        end
        1: begin
          touch = cav;
          mask  = word == 3 ? 32'hFFFF : 32'hFFFF_FFFF;
        end
        default: rst = 32'h7FFF_FFFF;
      endcase
      return K_RW;
    end
    if (addr >= A_CNT0 && addr <= A_CNT_LAST) return K_WC;
    if (cav_slot(addr, A_FAULT_CAV0, cav) || cav_slot(addr, A_SAT_CAV0, cav)) return K_WC;
    if (cav_slot(addr, A_FAULT_CAUSE0, cav)) return K_W1C;
    if (cav_slot(addr, A_REFILL0, cav) || cav_slot(addr, A_SCORE0, cav)) return K_RO;
    if (addr >= A_REC0 && addr < A_REC0 + 20) return K_RO;
    if (addr >= A_BANK_DATA0 && addr < A_BANK_DATA0 + 32) return K_RW;
    case (addr)
      A_ID, A_BUILD, A_STATUS, A_ARM_STATUS, A_CRC, A_TRIP_STATUS, A_IRQ_RAW, A_BANK_STATUS,
          A_PM_STATUS:
      return K_RO;
      A_SWAP, A_KEY, A_MASK, A_POP, A_DMA_CTRL: return K_WO;
      A_DISARM, A_FIFO_STAT, A_IRQ_STATUS, A_MODULE_FAULT, A_DMA_STATUS: return K_W1C;
      A_MAX_LAT: return K_WC;
      A_BANK_CMD: return K_CMD;
      A_SCRATCH: return K_RW;
      A_CAV_EN: begin
        mask = (32'h1 << N_CAV) - 1;
        prot = 1'b1;
        return K_RW;
      end
      A_POLICY: begin
        mask = 32'h1;
        prot = 1'b1;
        return K_RW;
      end
      A_STALE, A_SKEW, A_DEADLINE: begin
        mask = 32'hFFFF;
        rst  = addr == A_STALE ? 400 : addr == A_SKEW ? 192 : 784;
        prot = 1'b1;
        return K_RW;
      end
      A_DIGEST: begin
        prot = 1'b1;
        return K_RW;
      end
      A_TRIP_HI, A_TRIP_LO, A_PERSIST: begin
        mask = 32'hFF;
        rst  = addr == A_PERSIST ? 4 : 32'h7F;
        prot = 1'b1;
        return K_RW;
      end
      A_IRQ_ENABLE: begin
        mask = 32'h7FF;
        return K_RW;
      end
      A_BANK_ADDR: begin
        mask = 32'h0001_03FF;
        return K_RW;
      end
      A_PM_CTRL: begin
        mask = 32'h1;
        return K_RW;
      end
      A_PM_POST: begin
        mask = 32'h1FF;
        rst  = 64;
        return K_RW;
      end
      A_DMA_LO: begin
        mask = 32'hFFFF_FF80;
        return K_RW;
      end
      A_DMA_HI: return K_RW;
      default: return K_UNUSED;
    endcase
  endfunction

  function automatic kind_t kind_of(int addr);
    logic [31:0] mask, rst;
    bit prot;
    int touch;
    return reg_kind(addr, mask, rst, prot, touch);
  endfunction

  // address of digest word i
  function automatic int digest_addr(int i);
    if (i < 16 * N_CAV) return A_NORM0 + 64 * (i / 16) + 8 * (i % 16 / 2) + 4 * (i % 2);
    i -= 16 * N_CAV;
    if (i < 4 * N_CAV) return A_CAL0 + 16 * (i / 4) + 4 * (i % 4);
    i -= 4 * N_CAV;
    if (i < 3 * N_CAV) return A_BS0 + 16 * (i / 3) + 4 * (i % 3);
    i -= 3 * N_CAV;
    return i == 0 ? A_TRIP_HI : i == 1 ? A_TRIP_LO : A_PERSIST;
  endfunction

  // REFERENCE STATE
  logic   [ 31:0] ref_cfg                                                           [int];
  logic   [ 31:0] ref_cnt                                                           [int];
  logic   [  2:0] ref_fault_cause                                                   [N_CAV];
  logic           ref_frame;
  logic           ref_ovf;
  logic   [  2:0] ref_dma;  // DONE ERROR REFUSED
  logic   [ 10:0] ref_irq;
  logic           ref_bank_status;
  logic           ref_load_pend;  // bank read data lands one edge after the command
  logic   [255:0] ref_load_data;
  bit             ref_clear_open;
  longint         ref_key_cyc;
  logic           irq_expect;
  logic   [ 31:0] wk_expect;
  bit             wk_expect_vld;
  int             bank_active;  // bank the responder refuses
  logic   [255:0] bank_mem                                                          [int];
  int             bank_reqs;

  // BANK WRITE BUSY
  bit             ref_setup_seen;
  int             busy_cycles;

  function automatic void ref_reset();
    logic [31:0] mask, rst;
    bit prot;
    int touch;
    ref_setup_seen = 0;
    ref_cfg.delete();
    ref_cnt.delete();
    for (int a = 0; a < 4096; a += 4) begin
      kind_t k = reg_kind(a, mask, rst, prot, touch);
      if (k == K_RW) ref_cfg[a] = rst;
      if (k == K_WC && a != A_MAX_LAT) ref_cnt[a] = 0;
    end
    for (int c = 0; c < N_CAV; c++) ref_fault_cause[c] = '0;
    ref_frame       = 1'b0;
    ref_ovf         = 1'b0;
    ref_dma         = '0;
    ref_irq         = '0;
    ref_bank_status = 1'b0;
    ref_load_pend   = 1'b0;
    ref_clear_open  = 1'b0;
    irq_expect      = 1'b0;
    wk_expect_vld   = 1'b0;
  endfunction

  function automatic void cnt_add(int addr, int amount);
    longint sum = longint'(ref_cnt[addr]) + longint'(amount);
    ref_cnt[addr] = sum > 64'hFFFF_FFFF ? 32'hFFFF_FFFF : 32'(sum);
  endfunction

  function automatic int popcount(logic [N_CAV-1:0] bits);
    int n = 0;
    for (int c = 0; c < N_CAV; c++) n += int'(bits[c]);
    return n;
  endfunction

  function automatic logic [31:0] ref_read(int addr);
    int cav;
    logic [31:0] v = '0;
    kind_t k = kind_of(addr);
    if (k == K_RW) return ref_cfg[addr];
    if (k == K_WC && addr != A_MAX_LAT) return ref_cnt[addr];
    if (cav_slot(addr, A_FAULT_CAUSE0, cav)) return 32'(ref_fault_cause[cav]);
    if (cav_slot(addr, A_REFILL0, cav)) return 32'(refill_cnt[cav*REFILL_W+:REFILL_W]);
    if (cav_slot(addr, A_SCORE0, cav)) return 32'(last_score[cav*8+:8]);
    if (addr >= A_REC0 && addr < A_REC0 + 20) return trip_rec[(addr-A_REC0)*8+:32];
    case (addr)
      A_ID: v = 32'h4751_4453;
      A_BUILD: v = 32'(N_CAV) | 32'(N_CH) << 8 | 32'(N_LAYERS) << 16 | 32'h1 << 24;
      A_STATUS: v = {28'b0, dma_status[0], pm_status[0], armed, init_done && pm_init_done};
      A_ARM_STATUS: v = arm_status;
      A_CRC: v = arm_crc_result;
      A_DISARM: v = 32'(arm_cause);
      A_TRIP_STATUS: v = 32'(trip_state);
      A_FIFO_STAT: v = 32'(trip_fifo_count) | 32'(ref_ovf) << 8;
      A_MAX_LAT: v = 32'(max_latency);
      A_IRQ_STATUS: v = 32'(ref_irq);
      A_IRQ_RAW: begin
        v[0]  = |trip_state;
        v[1]  = ref_frame || ref_fault_any();
        v[5]  = !armed;
        v[6]  = arm_status[2];
        v[7]  = pm_status[0];
        v[8]  = ref_dma[0];
        v[9]  = ref_dma[1];
        v[10] = ref_ovf;
      end
      A_MODULE_FAULT: v = 32'(ref_frame);
      A_BANK_STATUS: v = 32'(ref_bank_status);
      A_PM_STATUS: v = pm_status;
      A_DMA_STATUS: v = {26'b0, dma_status[5:4], ref_dma, dma_status[0]};
      default: v = '0;
    endcase
    return v;
  endfunction

  function automatic bit ref_fault_any();
    for (int c = 0; c < N_CAV; c++) if (ref_fault_cause[c] != 0) return 1'b1;
    return 1'b0;
  endfunction

  // expected pslverr of a transfer, bank answers aside
  function automatic bit ref_error(bit write, int addr, logic [3:0] strb, logic [31:0] data);
    kind_t k = kind_of(addr);
    if (k == K_UNUSED) return 1'b1;
    if (write && strb != 4'hF) return 1'b1;
    if (write && k == K_CMD && data[0] == data[1]) return 1'b1;
    return 1'b0;
  endfunction

  // CYCLE REFERENCE
  // Runs at every edge on the values seen it: checks every pulse and the
  // irq and walk outputs, then applies the cycle's write and events.
  always @(posedge clk) ref_cycle();

  task automatic ref_cycle();
    bit done, wr_ok, exp_prot, exp_swap, exp_pop, exp_lat, exp_unfreeze, exp_start, exp_clear;
    bit exp_bank_wr, is_cmd, exp_busy;
    logic [N_CAV-1:0] exp_touch, exp_mask;
    logic [5:0] exp_cause;
    logic [31:0] mask, rst;
    bit prot;
    int touch, addr, cav;
    logic [31:0] data;

    if (!rst_n) begin
      ref_reset();
    end else begin
      addr   = int'(paddr) & 'hFFC;
      data   = pwdata;
      done   = psel && penable && pready;
      wr_ok  = done && pwrite && !ref_error(1'b1, addr, pstrb, data);
      is_cmd = wr_ok && kind_of(addr) == K_CMD;
      if (is_cmd) wr_ok = 1'b0;

      // expected pulses of this cycle
      exp_prot  = 1'b0;
      exp_touch = '0;
      if (wr_ok) begin
        void'(reg_kind(addr, mask, rst, prot, touch));
        exp_prot = prot;
        if (touch >= 0) exp_touch[touch] = 1'b1;
      end
      if (is_cmd && !bank_ack) $fatal(1, "cycle %0d: BANK_CMD completed without an answer", cyc);
      exp_prot     = exp_prot || (is_cmd && bank_err && data[0]);
      exp_bank_wr  = is_cmd && !bank_err && data[0];
      exp_swap     = wr_ok && addr == A_SWAP;
      exp_cause    = wr_ok && addr == A_DISARM ? data[5:0] : '0;
      exp_pop      = wr_ok && addr == A_POP;
      exp_lat      = wr_ok && addr == A_MAX_LAT;
      exp_unfreeze = wr_ok && addr == A_PM_CTRL && data[1];
      exp_start    = wr_ok && addr == A_DMA_CTRL && data[0];
      exp_clear    = wr_ok && addr == A_MASK && ref_clear_open && cyc - ref_key_cyc <= 64;
      exp_mask     = exp_clear ? data[N_CAV-1:0] : '0;

      if (rg_prot_wr !== exp_prot || rg_touch !== exp_touch)
        $fatal(
            1,
            "cycle %0d addr %h write %b: prot/touch %b/%b, expected %b/%b",
            cyc,
            addr,
            pwrite,
            rg_prot_wr,
            rg_touch,
            exp_prot,
            exp_touch
        );
      if (rg_swap_req !== exp_swap || (exp_swap && rg_swap_bank !== data[0]))
        $fatal(
            1,
            "cycle %0d: swap %b/%b, expected %b/%b",
            cyc,
            rg_swap_req,
            rg_swap_bank,
            exp_swap,
            data[0]
        );
      if (rg_cause_clr !== exp_cause)
        $fatal(1, "cycle %0d: cause_clr %h, expected %h", cyc, rg_cause_clr, exp_cause);
      if (rg_trip_pop !== exp_pop || rg_max_lat_clr !== exp_lat)
        $fatal(
            1,
            "cycle %0d: pop/max_lat_clr %b/%b, expected %b/%b",
            cyc,
            rg_trip_pop,
            rg_max_lat_clr,
            exp_pop,
            exp_lat
        );
      if (rg_pm_unfreeze !== exp_unfreeze || rg_dma_start !== exp_start)
        $fatal(
            1,
            "cycle %0d: unfreeze/start %b/%b, expected %b/%b",
            cyc,
            rg_pm_unfreeze,
            rg_dma_start,
            exp_unfreeze,
            exp_start
        );
      if (rg_clear_vld !== exp_clear || rg_clear_mask !== exp_mask)
        $fatal(
            1,
            "cycle %0d: clear %b mask %h, expected %b %h",
            cyc,
            rg_clear_vld,
            rg_clear_mask,
            exp_clear,
            exp_mask
        );
      if (rg_bank_wr !== exp_bank_wr || (exp_bank_wr && rg_bank_wr_bank !== rg_bank_sel))
        $fatal(1, "cycle %0d: bank_wr %b, expected %b", cyc, rg_bank_wr, exp_bank_wr);

      // A write command is busy in every cycle of its access phase, which holds a swap.
      exp_busy = ref_setup_seen && psel && penable && pwrite && kind_of(addr) == K_CMD &&
          !ref_error(1'b1, addr, pstrb, data) && data[0];
      if (rg_bank_wr_busy !== exp_busy ||
          (exp_busy && rg_bank_wr_bank !== ref_cfg[A_BANK_ADDR][16]))
        $fatal(1, "cycle %0d: bank write busy %b, expected %b", cyc, rg_bank_wr_busy, exp_busy);
      if (exp_busy) busy_cycles++;
      if (done) ref_setup_seen = 0;
      else if (psel && !penable) ref_setup_seen = 1;
      if (irq !== irq_expect) $fatal(1, "cycle %0d: irq %b, expected %b", cyc, irq, irq_expect);
      if (wk_expect_vld && rg_wk_reg_data !== wk_expect)
        $fatal(1, "cycle %0d: walk data %h, expected %h", cyc, rg_wk_reg_data, wk_expect);
      check_outputs();

      // values the outputs must show after this edge
      irq_expect = |(ref_irq & ref_cfg[A_IRQ_ENABLE][10:0]);
      wk_expect_vld = int'(wk_reg_idx) < NREG;
      if (wk_expect_vld) wk_expect = ref_cfg[digest_addr(int'(wk_reg_idx))];

      if (ref_load_pend) begin
        for (int k = 0; k < 8; k++) ref_cfg[A_BANK_DATA0+4*k] = ref_load_data[32*k+:32];
        ref_load_pend = 1'b0;
      end

      // write of this cycle, then events, so an event beats its clear
      if (wr_ok) begin
        case (reg_kind(
            addr, mask, rst, prot, touch
        ))
          K_RW: ref_cfg[addr] = data & mask;
          K_WC: if (addr != A_MAX_LAT) ref_cnt[addr] = 0;
          K_W1C: begin
            if (cav_slot(addr, A_FAULT_CAUSE0, cav)) ref_fault_cause[cav] &= ~data[2:0];
            if (addr == A_FIFO_STAT && data[8]) ref_ovf = 1'b0;
            if (addr == A_IRQ_STATUS) ref_irq &= ~data[10:0];
            if (addr == A_MODULE_FAULT && data[0]) ref_frame = 1'b0;
            if (addr == A_DMA_STATUS) ref_dma &= ~data[3:1];
          end
          default: ;
        endcase
        if (addr == A_KEY) begin
          ref_clear_open = data == KEY;
          ref_key_cyc = cyc;
        end
        if (addr == A_MASK) ref_clear_open = 1'b0;
        if (exp_start && !pm_status[0]) begin
          ref_dma[2] = 1'b1;
        end
      end
      if (done && pwrite && kind_of(addr) == K_CMD && pstrb == 4'hF && data[0] == data[1])
        ref_bank_status = 1'b1;
      if (is_cmd) begin
        ref_bank_status = bank_err;
        if (!bank_err && data[1]) begin
          ref_load_pend = 1'b1;
          ref_load_data = bank_rdata;
        end
      end
      ref_events();
    end
  endtask

  function automatic void ref_events();
    logic [N_CAV-1:0] any = flt_gap | flt_order | flt_stale;
    cnt_add(A_CNT0 + 'h00, int'(ws_corr));
    cnt_add(A_CNT0 + 'h04, int'(ws_uncorr));
    cnt_add(A_CNT0 + 'h08, int'(hs_corr));
    cnt_add(A_CNT0 + 'h0C, int'(hs_uncorr));
    cnt_add(A_CNT0 + 'h10, int'(pm_corr));
    cnt_add(A_CNT0 + 'h14, int'(pm_uncorr));
    cnt_add(A_CNT0 + 'h18, popcount(trip_rise));
    cnt_add(A_CNT0 + 'h1C, int'(deadline_miss));
    cnt_add(A_CNT0 + 'h20, popcount(flt_gap));
    cnt_add(A_CNT0 + 'h24, popcount(flt_order));
    cnt_add(A_CNT0 + 'h28, popcount(flt_stale));
    cnt_add(A_CNT0 + 'h2C, int'(flt_frame));
    cnt_add(A_CNT0 + 'h30, int'(pm_missed));
    cnt_add(A_CNT0 + 'h34, int'(drop));
    cnt_add(A_CNT0 + 'h38, int'(eval_done));
    cnt_add(A_CNT0 + 'h3C, int'(sched_err));
    for (int c = 0; c < N_CAV; c++) begin
      cnt_add(A_FAULT_CAV0 + 4 * c, int'(any[c]));
      if (sat_vld && int'(sat_cav) == c) cnt_add(A_SAT_CAV0 + 4 * c, int'(sat_cnt));
      ref_fault_cause[c] |= {flt_stale[c], flt_order[c], flt_gap[c]};
    end
    if (flt_frame) ref_frame = 1'b1;
    if (trip_fifo_ovf) ref_ovf = 1'b1;
    if (dma_done_event) ref_dma[0] = 1'b1;
    if (dma_err_event) ref_dma[1] = 1'b1;
    ref_irq |= {
      trip_fifo_ovf,
      dma_err_event,
      dma_done_event,
      pm_freeze_event,
      arm_swap_take,
      arm_disarm,
      deadline_miss,
      ws_uncorr || hs_uncorr || pm_uncorr || sched_err,
      ws_corr || hs_corr || pm_corr,
      (|any) || flt_frame,
      |trip_rise
    };
  endfunction

  // configuration outputs against the reference
  task automatic check_outputs();
    logic [31:0] scl;
    bit bad;
    bad = rg_cav_en !== ref_cfg[A_CAV_EN][N_CAV-1:0] || rg_policy !== ref_cfg[A_POLICY][0];
    bad |= rg_stale_limit !== ref_cfg[A_STALE][15:0] || rg_skew_limit !== ref_cfg[A_SKEW][15:0];
    bad |= rg_deadline !== ref_cfg[A_DEADLINE][15:0] || rg_digest !== ref_cfg[A_DIGEST];
    bad |= rg_trip_hi !== ref_cfg[A_TRIP_HI][7:0] || rg_trip_lo !== ref_cfg[A_TRIP_LO][7:0];
    bad |= rg_persist !== ref_cfg[A_PERSIST][7:0] || rg_pm_capture !== ref_cfg[A_PM_CTRL][0];
    bad |= rg_pm_post !== ref_cfg[A_PM_POST][8:0];
    bad |= rg_dma_addr !== {ref_cfg[A_DMA_HI], ref_cfg[A_DMA_LO]};
    bad |= rg_bank_sel !== ref_cfg[A_BANK_ADDR][16] || rg_bank_row !== ref_cfg[A_BANK_ADDR][9:1];
    bad |= rg_bank_half !== ref_cfg[A_BANK_ADDR][0];
    if (bad) $fatal(1, "cycle %0d: a control output differs from the written value", cyc);
    for (int k = 0; k < 8; k++)
      if (rg_bank_wdata[32*k+:32] !== ref_cfg[A_BANK_DATA0+4*k])
        $fatal(
            1,
            "cycle %0d: rg_bank_wdata word %0d is %h, expected %h",
            cyc,
            k,
            rg_bank_wdata[32*k+:32],
            ref_cfg[A_BANK_DATA0+4*k]
        );
    for (int c = 0; c < N_CAV; c++) begin
      for (int j = 0; j < 8; j++) begin
        scl = ref_cfg[A_NORM0+64*c+8*j+4];
        if (rg_norm_off[(c*8+j)*32+:32] !== ref_cfg[A_NORM0+64*c+8*j] ||
            rg_norm_scl[(c*8+j)*16+:16] !== scl[15:0] || rg_norm_shf[(c*8+j)*6+:6] !== scl[21:16])
          $fatal(1, "cycle %0d: normalization output of cavity %0d feature %0d", cyc, c, j);
      end
      bad = rg_cal_kf[c*32+:32] !== ref_cfg[A_CAL0+16*c];
      bad |= rg_cal_kr[c*32+:32] !== ref_cfg[A_CAL0+16*c+4];
      bad |= rg_cal_ku[c*32+:32] !== ref_cfg[A_CAL0+16*c+8];
      bad |= rg_phi_ref[c*16+:16] !== ref_cfg[A_CAL0+16*c+12][15:0];
      bad |= rg_bs_pd[c*32+:32] !== ref_cfg[A_BS0+16*c];
      bad |= rg_bs_d[c*32+:32] !== ref_cfg[A_BS0+16*c+4];
      bad |= rg_bs_pr[c*32+:32] !== ref_cfg[A_BS0+16*c+8];
      if (bad) $fatal(1, "cycle %0d: calibration output of cavity %0d", cyc, c);
    end
  endtask

  // BANK RESPONDER
  int           bank_key;
  bit           bank_we;
  logic [255:0] bank_data;
  int           bank_wait_min;

  // The request is sampled at the falling edge, where it is settled. Read
  // data holds from the acknowledge until the next request, as the weight
  // store's does.
  initial begin
    bank_ack      = 1'b0;
    bank_err      = 1'b0;
    bank_rdata    = '0;
    bank_reqs     = 0;
    bank_wait_min = 1;
    forever begin
      @(negedge clk);
      if (rst_n && rg_bank_req === 1'b1) begin
        bank_rdata = {8{$urandom()}};
        bank_key = int'({rg_bank_sel, rg_bank_row, rg_bank_half});
        bank_we = rg_bank_we;
        bank_data = rg_bank_wdata;
        bank_reqs++;
        repeat ($urandom_range(bank_wait_min, 12)) @(negedge clk);
        bank_ack = 1'b1;
        bank_err = (bank_key >> 10) == bank_active;
        if (!bank_err) begin
          if (bank_we) bank_mem[bank_key] = bank_data;
          else bank_rdata = bank_mem.exists(bank_key) ? bank_mem[bank_key] : '0;
        end
        @(negedge clk);
        bank_ack = 1'b0;
        bank_err = 1'b0;
      end
    end
  end

  // APB MASTER
  // Transfers start at a falling edge. A transfer started at the edge where
  // the previous one ends follows it back to back. The response is sampled
  // just after the falling edge, once the bank responder has driven it.
  int waits;

  task automatic apb(bit write, int addr, logic [31:0] wdata, logic [3:0] strb,
                     output logic [31:0] rdata, output bit err, output longint done_cyc);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = 12'(addr) | 12'($urandom_range(0, 3));
    pwdata  = wdata;
    pstrb   = strb;
    pprot   = 3'($urandom());
    @(negedge clk);
    penable = 1'b1;
    waits   = 0;
    #1;
    while (pready !== 1'b1) begin
      @(negedge clk);
      #1;
      waits++;
      if (waits > 100) $fatal(1, "APB transfer to %h never completes", addr);
    end
    rdata    = prdata;
    err      = pslverr;
    done_cyc = cyc;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = 12'($urandom());
    pwdata  = $urandom();
    pstrb   = 4'($urandom());
  endtask

  // read with the expected value taken in the completing cycle
  task automatic rd(int addr, output logic [31:0] data);
    bit err;
    longint done;
    logic [31:0] expected;
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = 12'(addr) | 12'($urandom_range(0, 3));
    pstrb   = 4'($urandom());
    pprot   = 3'($urandom());
    @(negedge clk);
    penable = 1'b1;
    #1;
    if (pready !== 1'b1) $fatal(1, "read of %h waits", addr);
    expected = ref_error(1'b0, addr, 4'h0, 0) ? '0 : ref_read(addr);
    data = prdata;
    err = pslverr;
    done = cyc;
    if (err !== ref_error(1'b0, addr, 4'h0, 0))
      $fatal(1, "read %h: pslverr %b, expected %b", addr, err, !err);
    if (data !== expected)
      $fatal(1, "read %h in cycle %0d: data %h, expected %h", addr, done, data, expected);
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    paddr   = 12'($urandom());
  endtask

  task automatic wr(int addr, logic [31:0] data, logic [3:0] strb = 4'hF);
    logic [31:0] rdata;
    bit err, exp_err;
    longint done;
    int reqs = bank_reqs;
    exp_err = ref_error(1'b1, addr, strb, data);
    apb(1'b1, addr, data, strb, rdata, err, done);
    if (kind_of(addr) == K_CMD && !exp_err) begin
      if (bank_reqs != reqs + 1) $fatal(1, "BANK_CMD %h made %0d requests", data, bank_reqs - reqs);
      exp_err = int'(ref_cfg[A_BANK_ADDR][16]) == bank_active;
      if (waits == 0) $fatal(1, "BANK_CMD completed with no wait state");
    end else begin
      if (bank_reqs != reqs) $fatal(1, "write %h to %h made a bank request", data, addr);
      if (waits != 0) $fatal(1, "write to %h took %0d wait states", addr, waits);
    end
    if (err !== exp_err)
      $fatal(
          1, "write %h to %h strobe %h: pslverr %b, expected %b", data, addr, strb, err, exp_err
      );
  endtask

  // ONE-CYCLE EVENTS
  task automatic clear_events();
    ws_corr = 0;
    ws_uncorr = 0;
    hs_corr = 0;
    hs_uncorr = 0;
    sched_err = 0;
    pm_corr = 0;
    pm_uncorr = 0;
    trip_rise = '0;
    deadline_miss = 0;
    flt_gap = '0;
    flt_order = '0;
    flt_stale = '0;
    flt_frame = 0;
    pm_missed = 0;
    drop = 0;
    eval_done = 0;
    sat_vld = 0;
    sat_cav = '0;
    sat_cnt = '0;
    arm_disarm = 0;
    arm_swap_take = 0;
    pm_freeze_event = 0;
    dma_done_event = 0;
    dma_err_event = 0;
    trip_fifo_ovf = 0;
  endtask

  task automatic random_events(int density);
    ws_corr = $urandom_range(0, 99) < density;
    ws_uncorr = $urandom_range(0, 99) < density;
    hs_corr = $urandom_range(0, 99) < density;
    hs_uncorr = $urandom_range(0, 99) < density;
    sched_err = $urandom_range(0, 99) < density;
    pm_corr = $urandom_range(0, 99) < density;
    pm_uncorr = $urandom_range(0, 99) < density;
    trip_rise = $urandom_range(0, 99) < density ? N_CAV'($urandom()) : '0;
    deadline_miss = $urandom_range(0, 99) < density;
    flt_gap = $urandom_range(0, 99) < density ? N_CAV'($urandom()) : '0;
    flt_order = $urandom_range(0, 99) < density ? N_CAV'($urandom()) : '0;
    flt_stale = $urandom_range(0, 99) < density ? N_CAV'($urandom()) : '0;
    flt_frame = $urandom_range(0, 99) < density;
    pm_missed = $urandom_range(0, 99) < density ? $bits(pm_missed)'($urandom_range(1, N_CAV)) : 0;
    drop = $urandom_range(0, 99) < density;
    eval_done = $urandom_range(0, 99) < density;
    sat_vld = $urandom_range(0, 99) < density;
    sat_cav = CAV_W'($urandom_range(0, N_CAV - 1));
    sat_cnt = 4'($urandom_range(1, 8));
    arm_disarm = $urandom_range(0, 99) < density;
    arm_swap_take = $urandom_range(0, 99) < density;
    pm_freeze_event = $urandom_range(0, 99) < density;
    dma_done_event = $urandom_range(0, 99) < density;
    dma_err_event = $urandom_range(0, 99) < density;
    trip_fifo_ovf = $urandom_range(0, 99) < density;
  endtask

  task automatic random_status();
    init_done = 1'($urandom());
    pm_init_done = 1'($urandom());
    armed = 1'($urandom());
    arm_status = $urandom();
    arm_crc_result = $urandom();
    arm_cause = 6'($urandom());
    trip_state = N_CAV'($urandom());
    trip_fifo_count = 5'($urandom_range(0, 16));
    trip_rec = {5{$urandom()}};
    for (int k = 0; k < 5; k++) trip_rec[32*k+:32] = $urandom();
    last_score = '0;
    for (int c = 0; c < N_CAV; c++) last_score[8*c+:8] = 8'($urandom());
    for (int c = 0; c < N_CAV; c++) refill_cnt[REFILL_W*c+:REFILL_W] = REFILL_W'($urandom());
    max_latency = 16'($urandom());
    pm_status   = $urandom();
    dma_status  = $urandom();
  endtask

  // values the block shows right after reset
  task automatic reset_status();
    init_done = 1'b0;
    pm_init_done = 1'b0;
    armed = 1'b0;
    arm_status = '0;
    arm_crc_result = '0;
    arm_cause = 6'h1;
    trip_state = '1;
    trip_fifo_count = '0;
    trip_rec = '0;
    last_score = '0;
    refill_cnt = '0;
    max_latency = '0;
    pm_status = '0;
    dma_status = '0;
  endtask

  // MODEL CROSS-CHECK
  longint model_origin;

  function automatic bit model_owned(int addr);
    kind_t k = kind_of(addr);
    return k == K_RW || k == K_WO || k == K_UNUSED;
  endfunction

  task automatic model_read_check(int addr, logic [31:0] seen, bit seen_err, longint done);
    int data, mask, err;
    err = gqm_apb_read(addr, done - model_origin, data, mask);
    if (err != int'(seen_err))
      $fatal(1, "read %h: pslverr %b, model says %0d", addr, seen_err, err);
    if (model_owned(addr) && ((seen ^ data) & mask) != 0)
      $fatal(1, "read %h: data %h, model says %h under mask %h", addr, seen, data, mask);
  endtask

  // TEST SECTIONS
  logic [31:0] value;
  bit err;
  longint done;

  task automatic sweep_reset_values();
    for (int a = 0; a < 4096; a += 4) begin
      apb(1'b0, a, 0, 4'h0, value, err, done);
      if (err !== ref_error(1'b0, a, 0, 0)) $fatal(1, "reset read %h: pslverr %b", a, err);
      model_read_check(a, value, err, done);
    end
    for (int a = 0; a < 4096; a += 4) if (kind_of(a) != K_UNUSED) rd(a, value);
  endtask

  task automatic sweep_writes();
    int data;
    int perr;
    for (int a = 0; a < 4096; a += 4) begin
      data = int'($urandom());
      if (kind_of(a) == K_CMD) continue;
      apb(1'b1, a, data, 4'hF, value, err, done);
      if (err !== ref_error(1'b1, a, 4'hF, data)) $fatal(1, "write %h: pslverr %b", a, err);
      if (a != A_SWAP) begin
        perr = gqm_apb_write(a, data, done - model_origin);
        if (perr != int'(err)) $fatal(1, "write %h: pslverr %b, model says %0d", a, err, perr);
      end
      if ($urandom_range(0, 3) == 0) @(negedge clk);
    end
    for (int a = 0; a < 4096; a += 4) begin
      apb(1'b0, a, 0, 4'h0, value, err, done);
      model_read_check(a, value, err, done);
    end
    for (int a = 0; a < 4096; a += 4) if (kind_of(a) != K_UNUSED) rd(a, value);
  endtask

  task automatic sweep_bad_strobes();
    for (int a = 0; a < 4096; a += 4) begin
      if (kind_of(a) == K_UNUSED) continue;
      wr(a, $urandom(), 4'($urandom_range(0, 14)));
      rd(a, value);
    end
  endtask

  task automatic test_tmr();
    logic [31:0] seen;
    wr(A_SCRATCH, 32'h1234_5678);
    wr(A_CAV_EN, '1);
    wr(A_DIGEST, 32'hCAFE_F00D);
    wr(A_NORM0 + 64 * (N_CAV - 1) + 8 * 7, 32'h8765_4321);
    wr(A_BS0 + 16 * (N_CAV - 1) + 8, 32'h0BAD_CAFE);
    for (int n = 0; n < 20; n++) begin
      int b = $urandom_range(0, 31);
      @(negedge clk);
      case (n % 5)
        0: dut.u_cfg.u_scratch.u_copy_a.tb_upset(b);
        1: dut.u_cfg.u_cav_en.u_copy_b.tb_upset(b % N_CAV);
        2: dut.u_cfg.u_digest.u_copy_c.tb_upset(b);
        3: dut.u_cfg.g_cav[N_CAV-1].g_feat[7].u_off.u_copy_b.tb_upset(b);
        default: dut.u_cfg.g_cav[N_CAV-1].g_bs[2].u_bs.u_copy_a.tb_upset(b);
      endcase
      // the cycle reference checks every output in this cycle and the next
      rd(A_SCRATCH, seen);
      rd(A_CAV_EN, seen);
      rd(A_DIGEST, seen);
      rd(A_NORM0 + 64 * (N_CAV - 1) + 8 * 7, seen);
      rd(A_BS0 + 16 * (N_CAV - 1) + 8, seen);
    end
    if (dut.u_cfg.u_scratch.u_copy_a.state_q !== 32'h1234_5678 ||
        dut.u_cfg.u_digest.u_copy_c.state_q !== 32'hCAFE_F00D)
      $fatal(1, "an upset copy was not repaired");
  endtask

  task automatic test_counters();
    // saturation, with a clear and an increment meeting
    for (int slot = 0; slot < 16 + 2 * N_CAV; slot++) begin
      int addr = slot < 16 ? A_CNT0 + 4 * slot :
          slot < 16 + N_CAV ? A_FAULT_CAV0 + 4 * (slot - 16) : A_SAT_CAV0 + 4 * (slot - 16 - N_CAV);
      @(negedge clk);
      dut.u_cnt.tb_preset(slot, 32'hFFFF_FFFD);
      ref_cnt[addr] = 32'hFFFF_FFFD;
      for (int n = 0; n < 4; n++) begin
        @(negedge clk);
        random_events(100);
        trip_rise[0] = 1'b1;
        flt_gap = '1;
        flt_order[0] = 1'b1;
        flt_stale[0] = 1'b1;
        if (slot >= 16 + N_CAV) sat_cav = CAV_W'(slot - 16 - N_CAV);
        @(negedge clk);
        clear_events();
      end
      rd(addr, value);
      if (value !== 32'hFFFF_FFFF) $fatal(1, "counter %h did not saturate: %h", addr, value);
    end
  endtask

  // a write completing in the same cycle as a burst of events
  task automatic race_write(int addr, logic [31:0] data);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = 12'(addr);
    pwdata  = data;
    pstrb   = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    random_events(100);
    trip_rise = '1;
    flt_gap   = '1;
    flt_order = '1;
    flt_stale = '1;
    if (addr >= A_SAT_CAV0 && addr < A_SAT_CAV0 + 32) sat_cav = CAV_W'((addr - A_SAT_CAV0) / 4);
    #1;
    if (pready !== 1'b1) $fatal(1, "race write to %h waits", addr);
    @(negedge clk);
    clear_events();
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
  endtask

  task automatic test_races();
    int addrs[$];
    for (int a = A_CNT0; a <= A_CNT_LAST; a += 4) addrs.push_back(a);
    for (int c = 0; c < N_CAV; c++) begin
      addrs.push_back(A_FAULT_CAV0 + 4 * c);
      addrs.push_back(A_SAT_CAV0 + 4 * c);
      addrs.push_back(A_FAULT_CAUSE0 + 4 * c);
    end
    addrs.push_back(A_IRQ_STATUS);
    addrs.push_back(A_MODULE_FAULT);
    addrs.push_back(A_FIFO_STAT);
    addrs.push_back(A_DMA_STATUS);
    foreach (addrs[i]) begin
      for (int n = 0; n < 3; n++) begin
        @(negedge clk);
        random_events(100);
        @(negedge clk);
        clear_events();
      end
      race_write(addrs[i], '1);
      rd(addrs[i], value);
      if (value == 0 && addrs[i] != A_DMA_STATUS)
        $fatal(1, "event in the clear cycle of %h was lost", addrs[i]);
      wr(addrs[i], '1);
      rd(addrs[i], value);
    end
  endtask

  task automatic test_clear_window();
    int gaps[$] = '{0, 1, 30, 62, 63, 64, 100};
    foreach (gaps[i]) begin
      wr(A_KEY, KEY);
      repeat (gaps[i]) @(negedge clk);
      wr(A_MASK, 32'(N_CAV'($urandom())) | 32'h1);
    end
    // wrong key closes an open window
    wr(A_KEY, KEY);
    wr(A_KEY, KEY ^ 32'h1);
    wr(A_MASK, '1);
    // a mask write closes the window
    wr(A_KEY, KEY);
    wr(A_MASK, '1);
    wr(A_MASK, '1);
    // a mask write with no key
    wr(A_MASK, '1);
    // the key with a bad strobe opens nothing
    wr(A_KEY, KEY, 4'h7);
    wr(A_MASK, '1);
  endtask

  int clear_pulses;
  always @(posedge clk) if (rst_n && rg_clear_vld) clear_pulses <= clear_pulses + 1;

  task automatic test_bank();
    logic [31:0] data[8];
    for (int n = 0; n < 40; n++) begin
      int sel = $urandom_range(0, 1);
      int row = $urandom_range(0, 511);
      int half = $urandom_range(0, 1);
      bank_active = $urandom_range(0, 1);
      wr(A_BANK_ADDR, 32'(sel) << 16 | 32'(row) << 1 | 32'(half));
      for (int k = 0; k < 8; k++) begin
        data[k] = $urandom();
        wr(A_BANK_DATA0 + 4 * k, data[k]);
      end
      wr(A_BANK_CMD, 32'h1);
      rd(A_BANK_STATUS, value);
      for (int k = 0; k < 8; k++) wr(A_BANK_DATA0 + 4 * k, $urandom());
      wr(A_BANK_CMD, 32'h2);
      rd(A_BANK_STATUS, value);
      for (int k = 0; k < 8; k++) begin
        rd(A_BANK_DATA0 + 4 * k, value);
        if (sel != bank_active && value !== data[k])
          $fatal(1, "bank read back word %0d is %h, expected %h", k, value, data[k]);
      end
      // refused locally, no request
      wr(A_BANK_CMD, 32'h3);
      rd(A_BANK_STATUS, value);
      wr(A_BANK_CMD, 32'h0);
      wr(A_BANK_CMD, 32'h1, 4'h3);
      rd(A_BANK_STATUS, value);
    end
  endtask

  // STATUS.INIT_DONE needs the post-mortem pass as well as the others
  task automatic test_init_done();
    for (int n = 0; n < 4; n++) begin
      init_done = 1'(n);
      pm_init_done = 1'(n >> 1);
      @(negedge clk);
      rd(A_STATUS, value);
      if (value[0] !== (n == 3)) $fatal(1, "INIT_DONE %b with passes %b", value[0], 2'(n));
    end
  endtask

  task automatic test_traffic(int transfers);
    int pool[$];
    for (int a = 0; a < 4096; a += 4) if (kind_of(a) != K_UNUSED) pool.push_back(a);
    for (int a = 0; a < 64; a++) pool.push_back($urandom_range(0, 1023) * 4);
    for (int n = 0; n < transfers; n++) begin
      int a = pool[$urandom_range(0, pool.size()-1)];
      if (n % 50 == 0) random_status();
      if ($urandom_range(0, 1) == 1) begin
        if (kind_of(a) == K_CMD) bank_active = $urandom_range(0, 1);
        wr(a, $urandom_range(0, 3) == 0 ? KEY : $urandom());
      end else rd(a, value);
      if ($urandom_range(0, 2) == 0) begin
        @(negedge clk);
        random_events(3);
        wk_reg_idx = CRC_REG_W'($urandom_range(0, NREG + 3));
        @(negedge clk);
        clear_events();
      end
    end
  endtask

  task automatic test_walk_port();
    for (int i = 0; i < NREG; i++) wr(digest_addr(i), $urandom());
    for (int i = 0; i < 4 * NREG; i++) begin
      @(negedge clk);
      wk_reg_idx = CRC_REG_W'(i < NREG ? i : $urandom_range(0, NREG - 1));
    end
    @(negedge clk);
    @(negedge clk);
  endtask

  task automatic test_irq();
    for (int n = 0; n < 30; n++) begin
      wr(A_IRQ_ENABLE, $urandom());
      @(negedge clk);
      random_events(20);
      @(negedge clk);
      clear_events();
      rd(A_IRQ_STATUS, value);
      rd(A_IRQ_RAW, value);
      wr(A_IRQ_STATUS, $urandom());
      @(negedge clk);
      @(negedge clk);
    end
  endtask

  // reset in the middle of a transfer, then an access in the first cycle
  task automatic test_reset_mid_transfer();
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = 12'(A_SCRATCH);
    pwdata  = 32'hDEAD_BEEF;
    pstrb   = 4'hF;
    #2 rst_n = 1'b0;
    #1;
    if (pready !== 1'b0 || pslverr !== 1'b0 || prdata !== '0)
      $fatal(1, "APB outputs not quiet in reset: %b %b %h", pready, pslverr, prdata);
    @(negedge clk);
    psel = 1'b0;
    reset_status();
    clear_events();
    repeat (3) @(negedge clk);
    if (pready !== 1'b0 || pslverr !== 1'b0 || prdata !== '0) $fatal(1, "APB outputs in reset");
    rst_n = 1'b1;
    model_origin = cyc;
    gqm_reset(N_CAV, N_CH, N_LAYERS, 0);
    rd(A_SCRATCH, value);
    if (value !== 0) $fatal(1, "SCRATCH kept %h over reset", value);
    rd(A_DISARM, value);

    // an access phase held over the end of reset completes after one wait
    wr(A_SCRATCH, 32'h0BAD_F00D);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b1;
    paddr   = 12'(A_SCRATCH);
    pwdata  = 32'h1357_9BDF;
    pstrb   = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    rst_n   = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    model_origin = cyc;
    gqm_reset(N_CAV, N_CH, N_LAYERS, 0);
    #1;
    if (pready !== 1'b0) $fatal(1, "access held over reset completed with no decode");
    @(negedge clk);
    #1;
    if (pready !== 1'b1 || pslverr !== 1'b0) $fatal(1, "access held over reset does not complete");
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    rd(A_SCRATCH, value);
    if (value !== 32'h1357_9BDF) $fatal(1, "write held over reset gave SCRATCH %h", value);
  endtask

  // BANK COMMAND UPSETS
  // One copy of a voted bank command register is upset where a single flop
  // would hang the port or drop the bank write pulse. The answer comes at
  // least four cycles after the request, so that a flip in the wait lands
  // ahead of it. Besides the cycle reference and the checks of wr(), every
  // command must raise its request in exactly one cycle.
  int req_cycles;

  always @(posedge clk) if (rst_n && rg_bank_req === 1'b1) req_cycles <= req_cycles + 1;

  task automatic flip_issued();
    dut.u_bank.u_issued.u_copy_b.tb_upset(0);
  endtask

  task automatic flip_command();
    dut.u_cmd.u_copy_a.tb_upset(1);
  endtask

  task automatic flip_direction();
    dut.u_cmd.u_copy_c.tb_upset(0);
  endtask

  // A BANK_CMD to the inactive bank, with flip_at 1 to 3 choosing the flip
  // made at the falling edge after the request, and 0 none.
  task automatic command_with_flip(logic [31:0] command, int flip_at);
    int cycles_before = req_cycles;
    bank_active = 1;
    wr(A_BANK_ADDR, 32'($urandom_range(0, 511)) << 1 | 32'($urandom_range(0, 1)));
    for (int k = 0; k < 8; k++) wr(A_BANK_DATA0 + 4 * k, $urandom());
    fork
      wr(A_BANK_CMD, command);
      if (flip_at != 0) begin
        @(posedge clk iff rg_bank_req === 1'b1);
        @(negedge clk);
        if (bank_ack !== 1'b0) $fatal(1, "the answer came before the flip");
        case (flip_at)
          1: flip_issued();
          2: flip_command();
          default: flip_direction();
        endcase
      end
    join
    if (req_cycles != cycles_before + 1)
      $fatal(
          1, "BANK_CMD %h raised its request in %0d cycles", command, req_cycles - cycles_before
      );
  endtask

  task automatic upset_bank_command();
    bank_wait_min = 4;
    for (int n = 0; n < 4; n++) begin
      if (UPSET == "issued") begin
        // set between commands, then cleared while one waits
        @(negedge clk);
        flip_issued();
        command_with_flip(32'h1 << (n % 2), 0);
        command_with_flip(32'h1 << (n % 2), 1);
      end else begin
        command_with_flip(32'h2, 2 + n % 2);
        command_with_flip(32'h1, 2);
        command_with_flip(32'h1, 3);

        // the valid flag set between transfers after a write command
        $assertoff;
        @(negedge clk);
        dut.rg_vld_q = 1'b1;
        repeat (4) @(negedge clk);
        $asserton;
      end
      rd(A_BANK_STATUS, value);
    end
    if (req_cycles != bank_reqs)
      $fatal(1, "%0d request cycles for %0d requests", req_cycles, bank_reqs);
  endtask

  // STIMULUS
  initial begin
    void'($urandom(32'h5eed_0042));
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    wk_reg_idx = '0;
    bank_active = 0;
    clear_pulses = 0;
    reset_status();
    clear_events();
    repeat (4) @(negedge clk);
    if (pready !== 1'b0 || pslverr !== 1'b0 || prdata !== '0) $fatal(1, "APB outputs in reset");

    // first access in the first cycle after reset
    rst_n = 1'b1;
    model_origin = cyc;
    gqm_reset(N_CAV, N_CH, N_LAYERS, 0);
    rd(A_ID, value);

    if (UPSET == "issued" || UPSET == "command") begin
      upset_bank_command();
      $display("PASS %s", TEST_NAME);
      $finish;
    end else if (UPSET != "") begin
      $fatal(1, "no upset case %s", UPSET);
    end

    sweep_reset_values();
    $display("reset values and errors of every offset checked");
    sweep_writes();
    $display("write sweep of every offset checked");
    sweep_bad_strobes();
    test_clear_window();
    // four inside the window by spacing, one before the mask write that follows it
    if (clear_pulses != 5) $fatal(1, "%0d authorized clears, expected 5", clear_pulses);
    test_walk_port();
    test_tmr();
    test_bank();
    test_counters();
    test_races();
    test_irq();
    test_init_done();
    random_status();
    test_traffic(6000);
    test_reset_mid_transfer();
    test_traffic(1000);

    if (busy_cycles == 0) $fatal(1, "no bank write command was seen busy");
    $display("PASS %s", TEST_NAME);
    $finish;
  end
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
