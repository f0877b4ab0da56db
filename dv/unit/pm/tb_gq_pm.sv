module tb_gq_pm #(
    parameter int    N_CAV     = 8,
    parameter string UPSET     = "",   // flop upset case run alone: init or wb_addr
    parameter string TEST_NAME = "pm"  // name on the PASS line
);

  // Helpers take int arguments and use the low bits.
  /* verilator lint_off WIDTHTRUNC */
  /* verilator lint_off WIDTHEXPAND */
  /* verilator lint_off BLKSEQ */  // the memory model keeps its queues in blocking variables
  /* verilator lint_off UNUSEDSIGNAL */  // integer indices are wider than the arrays they select

  localparam logic [7:0] CAV_MASK = 8'((1 << N_CAV) - 1);
  localparam int SLOTS = 512;
  localparam int WORDS = 3;
  localparam int BURST = 16;
  localparam int HDR_BEATS = 16;
  localparam int REC_BEATS = 12;
  localparam int BEATS = HDR_BEATS + SLOTS * REC_BEATS;
  localparam int BURSTS = BEATS / BURST;
  localparam int MAX_OUT = 4;
  localparam int INIT_CYCLES = 600;
  localparam int DRAIN_LIMIT = 400000;
  localparam int WATCHDOG_CYCLES = 3000000;

  // CLOCK AND WATCHDOG
  logic   clk;
  /* verilator lint_off SYNCASYNCNET */  // the bound checkers also use it in disable iff
  logic   rst_n;
  /* verilator lint_on SYNCASYNCNET */
  longint cycle;

  // Reset is asserted before the first edge so that every flop sees it.
  initial begin
    clk   = 1'b0;
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= WATCHDOG_CYCLES) $fatal(1, "watchdog expired after %0d cycles", cycle);
  end

  // DUT
  logic         dec_vld;
  logic [  2:0] dec_cav;
  logic [  7:0] dec_score;
  logic         feat_vld;
  logic [  2:0] feat_cav;
  logic [ 63:0] feat_data;
  logic         eval_done;
  logic [  7:0] eval_valid;
  logic [ 15:0] eval_latency;
  logic         armed;
  logic         active_bank;
  logic [  7:0] vt_trip;
  logic [  7:0] bs_level;
  logic [ 63:0] tm_stamp;
  logic [ 15:0] tm_offset;
  logic [  7:0] trip_rise;
  logic [159:0] trip_rec;
  logic         cfg_capture;
  logic         cfg_unfreeze;
  logic [  8:0] cfg_post;
  logic         start;
  logic [ 63:0] dest_addr;
  logic         pm_rd_req;
  logic [  8:0] pm_rd_addr;
  logic [  1:0] pm_rd_word;
  logic         pm_rd_vld;
  logic [255:0] pm_rd_data;
  logic         pm_rd_uncorr;
  logic         pm_frozen;
  logic [  8:0] pm_oldest;
  logic [255:0] pm_header;
  logic [ 31:0] pm_status;
  logic         pm_corr;
  logic         pm_uncorr;
  logic [  3:0] pm_missed;
  logic         pm_freeze_event;
  logic         pm_init_done;
  logic         dma_busy;
  logic [ 31:0] dma_status;
  logic         dma_done_event;
  logic         dma_err_event;
  logic [  3:0] awid;
  logic [ 63:0] awaddr;
  logic [  7:0] awlen;
  logic [  2:0] awsize;
  logic [  1:0] awburst;
  logic [  3:0] awcache;
  logic [  2:0] awprot;
  logic         awvalid;
  logic         awready;
  logic [ 63:0] wdata;
  logic [  7:0] wstrb;
  logic         wlast;
  logic         wvalid;
  logic         wready;
  logic [  1:0] bresp;
  logic         bvalid;
  logic         bready;

  gq_pm #(
      .N_CAV(N_CAV)
  ) u_pm (
      .clk            (clk),
      .rst_n          (rst_n),
      .dec_vld        (dec_vld),
      .dec_cav        (dec_cav),
      .dec_score      (dec_score),
      .feat_vld       (feat_vld),
      .feat_cav       (feat_cav),
      .feat_data      (feat_data),
      .eval_done      (eval_done),
      .eval_valid     (eval_valid),
      .eval_latency   (eval_latency),
      .armed          (armed),
      .active_bank    (active_bank),
      .vt_trip        (vt_trip),
      .bs_level       (bs_level),
      .tm_stamp       (tm_stamp),
      .tm_offset      (tm_offset),
      .trip_rise      (trip_rise),
      .trip_rec       (trip_rec),
      .cfg_capture    (cfg_capture),
      .cfg_unfreeze   (cfg_unfreeze),
      .cfg_post       (cfg_post),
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

  gq_dma u_dma (
      .clk           (clk),
      .rst_n         (rst_n),
      .start         (start),
      .dest_addr     (dest_addr),
      .frozen        (pm_frozen),
      .oldest        (pm_oldest),
      .header        (pm_header),
      .dma_rd_req    (pm_rd_req),
      .dma_rd_addr   (pm_rd_addr),
      .dma_rd_word   (pm_rd_word),
      .rd_vld        (pm_rd_vld),
      .rd_data       (pm_rd_data),
      .rd_uncorr     (pm_rd_uncorr),
      .m_axi_awid    (awid),
      .m_axi_awaddr  (awaddr),
      .m_axi_awlen   (awlen),
      .m_axi_awsize  (awsize),
      .m_axi_awburst (awburst),
      .m_axi_awcache (awcache),
      .m_axi_awprot  (awprot),
      .m_axi_awvalid (awvalid),
      .m_axi_awready (awready),
      .m_axi_wdata   (wdata),
      .m_axi_wstrb   (wstrb),
      .m_axi_wlast   (wlast),
      .m_axi_wvalid  (wvalid),
      .m_axi_wready  (wready),
      .m_axi_bid     (4'd0),
      .m_axi_bresp   (bresp),
      .m_axi_bvalid  (bvalid),
      .m_axi_bready  (bready),
      .dma_busy      (dma_busy),
      .dma_status    (dma_status),
      .dma_done_event(dma_done_event),
      .dma_err_event (dma_err_event)
  );

  // REGISTER VIEW
  // The register unit forms the sticky DMA bits and the interrupt, so
  // DMA_STATUS is read here as software reads it, in every cycle.
  /* verilator lint_off UNUSEDPARAM */
  `include "gq_defs.vh"
  `include "gq_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam logic [10:0] IRQ_DMA_MASK = 11'((1 << GQ_IRQ_DMA_DONE) | (1 << GQ_IRQ_DMA_ERR));
  localparam logic [31:0] DMA_STICKY_MASK = 32'hE;

  logic        rg_wr_en;
  logic [11:0] rg_wr_addr;
  logic [31:0] rg_wr_data;
  logic [31:0] dma_status_read;
  logic        irq;

  gq_regs_cnt #(
      .N_CAV(N_CAV)
  ) u_regs_cnt (
      .clk            (clk),
      .rst_n          (rst_n),
      .rg_wr_en       (rg_wr_en),
      .rg_wr_addr     (rg_wr_addr),
      .rg_wr_data     (rg_wr_data),
      .rg_rd_addr     (GQ_R_DMA_STATUS),
      .rg_irq_enable  (IRQ_DMA_MASK),
      .rg_dma_refused (start && !pm_frozen),
      .armed          (1'b0),
      .arm_status     ('0),
      .arm_swap_take  (1'b0),
      .arm_disarm     (1'b0),
      .flt_gap        ('0),
      .flt_order      ('0),
      .flt_stale      ('0),
      .flt_frame      (1'b0),
      .drop           (1'b0),
      .sat_vld        (1'b0),
      .sat_cav        ('0),
      .sat_cnt        ('0),
      .trip_state     ('0),
      .trip_rise      ('0),
      .trip_fifo_count('0),
      .trip_fifo_ovf  (1'b0),
      .eval_done      (1'b0),
      .deadline_miss  (1'b0),
      .ws_corr        (1'b0),
      .ws_uncorr      (1'b0),
      .hs_corr        (1'b0),
      .hs_uncorr      (1'b0),
      .sched_err      (1'b0),
      .pm_corr        (pm_corr),
      .pm_uncorr      (pm_uncorr),
      .pm_missed      (pm_missed),
      .pm_status      (pm_status),
      .pm_freeze_event(pm_freeze_event),
      .dma_status     (dma_status),
      .dma_done_event (dma_done_event),
      .dma_err_event  (dma_err_event),
      .rg_cnt_rd_data (dma_status_read),
      .irq            (irq)
  );

  task automatic write_reg(logic [11:0] addr, logic [31:0] data);
    @(negedge clk);
    rg_wr_en   = 1'b1;
    rg_wr_addr = addr;
    rg_wr_data = data;
    @(negedge clk);
    rg_wr_en = 1'b0;
  endtask

  // Every drain starts with DONE, ERROR and their interrupts clear, so the
  // monitor below sees the edge at which they set.
  task automatic clear_outcome();
    write_reg(GQ_R_DMA_STATUS, DMA_STICKY_MASK);
    write_reg(GQ_R_IRQ_STATUS, 32'(IRQ_DMA_MASK));
  endtask

  // REFERENCE MODEL
  // Records and capture state are rebuilt here from the stimulus, following
  // the Post-mortem section of the specification.
  logic [255:0] ref_word     [SLOTS] [WORDS];
  bit           ref_flag     [SLOTS] [WORDS];
  logic [ 63:0] ref_feat     [N_CAV];
  logic [  7:0] ref_score    [N_CAV];
  int           ref_ptr;
  bit           ref_frozen;
  bit           ref_count;
  int           ref_left;
  int           ref_oldest;
  int           ref_post;
  logic [159:0] ref_trip;
  int           exp_missed;
  int           exp_freezes;
  int           seen_missed;
  int           seen_freezes;
  int           seen_corr;
  int           seen_uncorr;
  int           evals;

  always @(posedge clk) begin
    if (rst_n) begin
      seen_missed <= seen_missed + int'(pm_missed);
      if (pm_freeze_event) seen_freezes <= seen_freezes + 1;
      if (pm_corr) seen_corr <= seen_corr + 1;
      if (pm_uncorr) seen_uncorr <= seen_uncorr + 1;
    end
  end

  // INIT PASS
  // The pass writes each of the SLOTS slots once through a single port, so it
  // cannot end sooner, and it must end within the 1,024 cycles allowed.
  // An upset case counts the cycles in which init done is low again instead.
  localparam int INIT_BOUND = 1024;
  int since_reset;
  bit init_seen;
  int init_passes;
  longint upset_cycle;
  int init_low;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_reset <= 0;
      init_seen   <= 0;
    end else begin
      since_reset <= since_reset + 1;
      if (pm_init_done && since_reset < SLOTS)
        $fatal(1, "init done %0d cycles after reset, before every slot was written", since_reset);
      if (upset_cycle >= 0) init_low <= init_low + int'(!pm_init_done);
      else if (!pm_init_done && since_reset >= INIT_BOUND)
        $fatal(1, "init pass still running %0d cycles after reset", since_reset);
      else if (init_seen && !pm_init_done) $fatal(1, "init done fell without a reset");
      if (pm_init_done && !init_seen) init_passes <= init_passes + 1;
      init_seen <= pm_init_done;
    end
  end

  always @(posedge clk) begin
    if (!rst_n && pm_init_done !== 1'b0) $fatal(1, "init done is %b in reset", pm_init_done);
  end

  function automatic logic [255:0] build_word(int word);
    logic [255:0] value;
    value = '0;
    if (word == 0) begin
      value[63:0]    = tm_stamp;
      value[79:64]   = tm_offset;
      value[80]      = armed;
      value[81]      = active_bank;
      value[95:88]   = vt_trip & CAV_MASK;
      value[103:96]  = eval_valid & CAV_MASK;
      value[111:104] = bs_level & CAV_MASK;
      value[127:112] = eval_latency;
      for (int c = 0; c < N_CAV; c++) value[128+8*c+:8] = ref_score[c];
    end else begin
      for (int c = 0; c < 4; c++) begin
        if (4 * (word - 1) + c < N_CAV) value[64*c+:64] = ref_feat[4*(word-1)+c];
      end
    end
    return value;
  endfunction

  // One cycle of the capture rules. The inputs are those driven for the
  // next edge, and a record ending in the cycle of a trip is not after it.
  task automatic model_cycle(bit ev, bit trip, bit unfreeze);
    bit was_frozen;
    bit was_count;
    was_frozen = ref_frozen;
    was_count  = ref_count;
    if (trip && (was_frozen || was_count || dma_busy)) exp_missed += $countones(trip_rise);
    if (ev && !was_frozen) begin
      for (int w = 0; w < WORDS; w++) begin
        ref_word[ref_ptr][w] = build_word(w);
        ref_flag[ref_ptr][w] = 1'b0;
      end
      ref_ptr = (ref_ptr + 1) % SLOTS;
      if (was_count) begin
        ref_left--;
        if (ref_left == 0) begin
          ref_count  = 1'b0;
          ref_frozen = 1'b1;
          ref_oldest = ref_ptr;
          exp_freezes++;
        end
      end
    end
    if (trip && cfg_capture && !was_frozen && !was_count) begin
      ref_trip = trip_rec;
      ref_post = cfg_post;
      ref_left = cfg_post;
      if (cfg_post == 0) begin
        ref_frozen = 1'b1;
        ref_oldest = ref_ptr;
        exp_freezes++;
      end else begin
        ref_count = 1'b1;
      end
    end
    if (unfreeze && was_frozen && !dma_busy) ref_frozen = 1'b0;
  endtask

  // STIMULUS
  task automatic idle(int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic random_trip_rec();
    trip_rec = {$urandom, $urandom, $urandom, $urandom, $urandom};
  endtask

  // Features, then decisions, then the end pulse. A trip can share the
  // cycle of the end pulse.
  task automatic run_eval(bit trip_too = 1'b0);
    eval_inputs();
    idle($urandom_range(0, 4));
    eval_end(trip_too);
  endtask

  task automatic eval_inputs();
    for (int c = 0; c < N_CAV; c++) begin
      @(negedge clk);
      feat_vld    = 1'b1;
      feat_cav    = c;
      feat_data   = {$urandom, $urandom};
      ref_feat[c] = feat_data;
    end
    @(negedge clk);
    feat_vld = 1'b0;
    for (int c = 0; c < N_CAV; c++) begin
      @(negedge clk);
      dec_vld      = 1'b1;
      dec_cav      = c;
      dec_score    = $urandom;
      ref_score[c] = dec_score;
    end
    @(negedge clk);
    dec_vld = 1'b0;
  endtask

  // The end pulse is driven from the next negedge, so the record is written
  // two edges after the call.
  task automatic eval_end(bit trip_too);
    @(negedge clk);
    eval_done    = 1'b1;
    eval_valid   = $urandom;
    eval_latency = $urandom;
    armed        = $urandom;
    active_bank  = $urandom;
    vt_trip      = $urandom;
    bs_level     = $urandom;
    tm_stamp     = {$urandom, $urandom};
    tm_offset    = $urandom;
    if (trip_too) begin
      trip_rise = random_rise();
      random_trip_rec();
    end
    model_cycle(1'b1, trip_too, 1'b0);
    @(negedge clk);
    eval_done = 1'b0;
    trip_rise = '0;
    tm_stamp  = {$urandom, $urandom};
    tm_offset = $urandom;
    armed     = $urandom;
    vt_trip   = $urandom;
    evals++;
    idle($urandom_range(1, 6));
  endtask

  // Several latches can rise together, and each record of a missed capture counts.
  function automatic logic [7:0] random_rise();
    logic [7:0] rise;
    rise = $urandom_range(0, 3) == 0 ? 8'($urandom) : 8'(1 << $urandom_range(0, N_CAV - 1));
    rise = rise & 8'(CAV_MASK);
    return rise == 0 ? 8'(1 << (N_CAV - 1)) : rise;
  endfunction

  task automatic pulse_trip();
    @(negedge clk);
    trip_rise = random_rise();
    random_trip_rec();
    model_cycle(1'b0, 1'b1, 1'b0);
    @(negedge clk);
    trip_rise = '0;
  endtask

  task automatic pulse_unfreeze();
    @(negedge clk);
    cfg_unfreeze = 1'b1;
    model_cycle(1'b0, 1'b0, 1'b1);
    @(negedge clk);
    cfg_unfreeze = 1'b0;
  endtask

  task automatic check_state(string where);
    @(negedge clk);
    if (pm_frozen !== ref_frozen || pm_status[0] !== ref_frozen || pm_status[1] !== ref_count ||
        pm_status[24:16] !== 9'(ref_ptr) || pm_status[2] !== dma_busy)
      $fatal(
          1,
          "%s: status %h, expected frozen %0d counting %0d slot %0d",
          where,
          pm_status,
          ref_frozen,
          ref_count,
          ref_ptr
      );
    if (ref_frozen && pm_oldest !== 9'(ref_oldest))
      $fatal(1, "%s: oldest %0d, expected %0d", where, pm_oldest, ref_oldest);
    if (seen_missed != exp_missed)
      $fatal(1, "%s: %0d missed captures, expected %0d", where, seen_missed, exp_missed);
    if (seen_freezes != exp_freezes)
      $fatal(1, "%s: %0d freeze events, expected %0d", where, seen_freezes, exp_freezes);
  endtask

  // AXI MEMORY MODEL
  // Readies and response delays follow the mode: 0 always ready, 1 random
  // with long stalls of hundreds of cycles. An error response is given to
  // burst err_burst of a drain when it is not negative.
  int            axi_mode;
  int            err_burst;
  int            err_code;
  logic   [63:0] mem             [longint];
  longint        aw_queue        [$];
  logic   [63:0] w_queue         [$];
  int            b_queue         [$];
  longint        b_due           [$];
  int            stall           [2];
  int            drain_aws;
  int            drain_bursts;
  int            drain_beats;
  int            outstanding;
  int            aws_after_error;
  bit            error_sent;
  longint        first_addr;

  function automatic bit next_ready(int channel);
    if (axi_mode == 0) return 1'b1;
    if (stall[channel] > 0) begin
      stall[channel]--;
      return 1'b0;
    end
    if ($urandom_range(0, 299) == 0) begin
      stall[channel] = $urandom_range(100, 500);
      return 1'b0;
    end
    return $urandom_range(0, 9) < 6;
  endfunction

  always @(negedge clk) begin
    if (!rst_n) begin
      awready = 1'b0;
      wready  = 1'b0;
    end else begin
      awready = next_ready(0);
      wready  = next_ready(1);
    end
  end

  // Handshake hold checks use the values seen at the previous edge.
  logic        aw_held;
  logic [63:0] aw_held_addr;
  logic        w_held;
  logic [63:0] w_held_data;
  logic        w_held_last;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_held <= 1'b0;
      w_held  <= 1'b0;
    end else begin
      if (aw_held && (!awvalid || awaddr !== aw_held_addr))
        $fatal(
            1, "AW changed while waiting: valid %0d addr %h, held %h", awvalid, awaddr, aw_held_addr
        );
      if (w_held && (!wvalid || wdata !== w_held_data || wlast !== w_held_last))
        $fatal(
            1,
            "W changed while waiting: valid %0d data %h last %0d, held %h %0d",
            wvalid,
            wdata,
            wlast,
            w_held_data,
            w_held_last
        );
      aw_held      <= awvalid && !awready;
      aw_held_addr <= awaddr;
      w_held       <= wvalid && !wready;
      w_held_data  <= wdata;
      w_held_last  <= wlast;

      if (awvalid && awready) begin
        if (awlen != 15 || awsize != 3 || awburst != 1 || awid != 0 || awcache != 0 || awprot != 0)
          $fatal(
              1,
              "burst %0d: len %0d size %0d burst %0d id %0d cache %0d prot %0d",
              drain_aws,
              awlen,
              awsize,
              awburst,
              awid,
              awcache,
              awprot
          );
        if (awaddr[6:0] != 0 || awaddr[11:0] > 12'hF80)
          $fatal(1, "burst %0d at %h is unaligned or crosses 4 KB", drain_aws, awaddr);
        if (awaddr != first_addr + 128 * drain_aws)
          $fatal(
              1, "burst %0d at %h, expected %h", drain_aws, awaddr, first_addr + 128 * drain_aws
          );
        if (error_sent) aws_after_error++;
        aw_queue.push_back(awaddr);
        drain_aws++;
        outstanding++;
        if (outstanding > MAX_OUT) $fatal(1, "%0d bursts outstanding", outstanding);
      end
      if (wvalid && wready) begin
        if (wstrb != 8'hFF) $fatal(1, "beat %0d strobes %h", drain_beats, wstrb);
        if (wlast != (drain_beats % BURST == BURST - 1))
          $fatal(1, "beat %0d of the drain: WLAST %0d", drain_beats, wlast);
        w_queue.push_back(wdata);
        drain_beats++;
      end
      if (bvalid && bready) begin
        b_queue.pop_front();
        b_due.pop_front();
        outstanding--;
      end

      // A burst lands once its address and all its beats are in.
      if (aw_queue.size() > 0 && w_queue.size() >= BURST) begin
        longint address;
        address = aw_queue.pop_front();
        for (int i = 0; i < BURST; i++) begin
          mem[address+8*i] = w_queue.pop_front();
        end
        b_queue.push_back(drain_bursts == err_burst ? err_code : $urandom_range(0, 1));
        b_due.push_back(cycle + (axi_mode == 0 ? 0 : ($urandom_range(0, 39) == 0 ? $urandom_range(
                        100, 400) : $urandom_range(0, 12))));
        drain_bursts++;
      end
    end
  end

  // Responses are presented in order once due and held until taken.
  always @(posedge clk) begin
    if (rst_n && bvalid && bready && bresp[1]) error_sent <= 1'b1;
  end

  always @(negedge clk) begin
    if (!rst_n) begin
      bvalid = 1'b0;
      bresp  = 2'd0;
    end else begin
      if (b_queue.size() > 0 && b_due[0] <= cycle) begin
        bvalid = 1'b1;
        bresp  = b_queue[0];
      end else begin
        bvalid = 1'b0;
        bresp  = 2'd0;
      end
    end
  end

  // DMA STATUS MONITOR
  // DMA_STATUS is read in every cycle, as it stands for a read in that cycle.
  // Busy falls only once every response has arrived, and at that edge DONE
  // sets, or ERROR with the code of the error response. DONE and ERROR set at
  // no other edge. IRQ_STATUS sets at the same edge, so irq rises in the
  // following cycle. PM_STATUS.DRAINING reads as busy. Bits 5:4 take the code
  // of an error response at the edge that takes it, a start taken at an edge
  // clears them, and nothing else changes them.
  logic [31:0] mon_word_prev;
  logic        mon_irq_prev;
  bit          mon_valid;
  bit          mon_fell;
  int          mon_falls;
  int          mon_irq_rises;
  int          mon_code_changes;
  bit          mon_error_edge;
  logic [ 1:0] mon_error_code;
  bit          mon_start_edge;

  always @(posedge clk) begin
    mon_error_edge <= rst_n && bvalid && bready && bresp[1];
    mon_error_code <= bresp;
    mon_start_edge <= rst_n && start && pm_frozen && !dma_status_read[GQ_DMA_ST_BUSY];
  end

  always @(negedge clk) begin
    logic [31:0] word;
    bit busy;
    bit was_busy;
    bit done_rose;
    bit error_rose;
    logic [1:0] code;
    word = dma_status_read;
    if (!rst_n) begin
      mon_valid = 1'b0;
      mon_fell  = 1'b0;
    end else begin
      busy = word[GQ_DMA_ST_BUSY];
      if (pm_status[GQ_PM_ST_DRAINING] !== busy)
        $fatal(1, "PM_STATUS %h while DMA_STATUS reads %h", pm_status, word);
      if (mon_valid) begin
        was_busy = mon_word_prev[GQ_DMA_ST_BUSY];
        done_rose = word[GQ_DMA_ST_DONE] && !mon_word_prev[GQ_DMA_ST_DONE];
        error_rose = word[GQ_DMA_ST_ERROR] && !mon_word_prev[GQ_DMA_ST_ERROR];

        // response code
        code = mon_word_prev[GQ_DMA_ST_BRESP_LSB+:2];
        if (mon_start_edge) code = 2'd0;
        if (mon_error_edge) code = mon_error_code;
        if (word[GQ_DMA_ST_BRESP_LSB+:2] !== code)
          $fatal(
              1, "DMA_STATUS %h after %h, response code expected %0d", word, mon_word_prev, code
          );
        if (code != mon_word_prev[GQ_DMA_ST_BRESP_LSB+:2]) mon_code_changes++;

        // outcome at the falling edge of busy
        if (was_busy && !busy) begin
          if (outstanding != 0 || aw_queue.size() != 0 || w_queue.size() != 0)
            $fatal(
                1,
                "DMA_STATUS %h with %0d responses outstanding, %0d addresses and %0d beats unmatched"
                    ,
                word,
                outstanding,
                aw_queue.size(),
                w_queue.size()
            );
          if (error_sent) begin
            if (!word[GQ_DMA_ST_ERROR] || done_rose || word[GQ_DMA_ST_BRESP_LSB+:2] != 2'(err_code))
              $fatal(
                  1,
                  "DMA_STATUS %h after %h as busy fell, expected ERROR with response %0d",
                  word,
                  mon_word_prev,
                  err_code
              );
          end else begin
            if (!word[GQ_DMA_ST_DONE] || error_rose || word[GQ_DMA_ST_BRESP_LSB+:2] != 2'd0)
              $fatal(1, "DMA_STATUS %h after %h as busy fell, expected DONE", word, mon_word_prev);
            if (drain_bursts != BURSTS)
              $fatal(1, "busy fell after %0d of %0d bursts", drain_bursts, BURSTS);
          end
          mon_falls++;
        end else if (done_rose || error_rose) begin
          $fatal(1, "DMA_STATUS %h after %h, an outcome set while busy held", word, mon_word_prev);
        end

        // interrupt one cycle after the outcome
        if (irq && !mon_irq_prev) begin
          if (!mon_fell) $fatal(1, "irq rose, but busy did not fall in the previous cycle");
          mon_irq_rises++;
        end else if (mon_fell && !irq) begin
          $fatal(1, "irq low in the cycle after busy fell");
        end
        mon_fell = was_busy && !busy;
      end
      mon_word_prev = word;
      mon_irq_prev  = irq;
      mon_valid     = 1'b1;
    end
  end

  // EXPECTED DRAIN IMAGE
  function automatic logic [63:0] expected_beat(int beat);
    int record;
    int index;
    int slot;
    logic [63:0] value;
    if (beat == 0) return {16'(ref_oldest), 16'd512, 8'(N_CAV), 8'd1, 16'h5147};
    if (beat == 1) return ref_trip[63:0];
    if (beat == 2) return ref_trip[127:64];
    if (beat == 3) return {32'(ref_post), ref_trip[159:128]};
    if (beat < HDR_BEATS) return 64'd0;
    record = (beat - HDR_BEATS) / REC_BEATS;
    index  = (beat - HDR_BEATS) % REC_BEATS;
    slot   = (ref_oldest + record) % SLOTS;
    value  = ref_word[slot][index/4][64*(index%4)+:64];
    if (index == 3) value[63:61] = {ref_flag[slot][0], ref_flag[slot][1], ref_flag[slot][2]};
    return value;
  endfunction

  task automatic check_image(longint base, int bursts, string where);
    for (int beat = 0; beat < bursts * BURST; beat++) begin
      logic [63:0] seen;
      logic [63:0] expected;
      expected = expected_beat(beat);
      if (!mem.exists(base + 8 * beat))
        $fatal(1, "%s: beat %0d at %h was never written", where, beat, base + 8 * beat);
      seen = mem[base+8*beat];
      if (seen !== expected)
        $fatal(
            1,
            "%s: beat %0d (record %0d, oldest %0d) is %h, expected %h",
            where,
            beat,
            (beat - HDR_BEATS) / REC_BEATS,
            ref_oldest,
            seen,
            expected
        );
    end
  endtask

  task automatic model_start(longint base, int mode, int error_at, int code);
    axi_mode        = mode;
    err_burst       = error_at;
    err_code        = code;
    drain_aws       = 0;
    drain_bursts    = 0;
    drain_beats     = 0;
    aws_after_error = 0;
    error_sent      = 1'b0;
    first_addr      = base;
  endtask

  // Returns the cycles from start to the completion event.
  task automatic drain(longint base, int mode, int error_at, int code, output int cycles,
                       output bit errored);
    longint t0;
    clear_outcome();
    model_start(base, mode, error_at, code);
    @(negedge clk);
    start     = 1'b1;
    dest_addr = base | 64'($urandom_range(0, 127));
    t0        = cycle;
    @(negedge clk);
    start     = 1'b0;
    dest_addr = {$urandom, $urandom};
    if (!dma_busy) $fatal(1, "drain to %h did not start while frozen", base);
    errored = 1'b0;
    while (1) begin
      @(posedge clk);
      if (dma_done_event) break;
      if (dma_err_event) begin
        errored = 1'b1;
        break;
      end
      if (cycle - t0 > DRAIN_LIMIT) $fatal(1, "drain to %h did not finish", base);
    end
    cycles = int'(cycle - t0);
    @(negedge clk);
    if (dma_busy) $fatal(1, "busy after the completion event");
    if (outstanding != 0 || aw_queue.size() != 0 || w_queue.size() != 0)
      $fatal(
          1,
          "drain ended with %0d outstanding, %0d addresses and %0d beats unmatched",
          outstanding,
          aw_queue.size(),
          w_queue.size()
      );
  endtask

  // END OF DRAIN
  // A start or an unfreeze is placed offset cycles after the first cycle that
  // follows the handshake of the last response. It must be ignored if
  // DMA_STATUS reads busy in its cycle, and take effect if it reads idle
  // while frozen.
  localparam int ACT_START = 0;
  localparam int ACT_UNFREEZE = 1;
  localparam int END_LIMIT = 20000;
  int end_runs;

  task automatic end_of_drain(int offset, int action, int error_at, output bit read_busy);
    longint base;
    longint next_base;
    int bursts;
    longint t0;
    base      = 64'h0000_0010_0000_0000 + 64'h20_0000 * end_runs;
    next_base = base + 64'h10_0000;
    end_runs++;
    clear_outcome();
    model_start(base, 0, error_at, 2);
    @(negedge clk);
    start     = 1'b1;
    dest_addr = base;
    t0        = cycle;
    @(negedge clk);
    start = 1'b0;
    while (!(outstanding == 0 && aw_queue.size() == 0 && w_queue.size() == 0 &&
             (error_sent || drain_bursts == BURSTS))) begin
      @(negedge clk);
      if (cycle - t0 > END_LIMIT) $fatal(1, "drain to %h did not finish", base);
    end
    repeat (offset) @(negedge clk);
    read_busy = dma_status_read[GQ_DMA_ST_BUSY];
    bursts = error_sent ? drain_aws : BURSTS;
    if (error_at >= 0 && !error_sent) $fatal(1, "no error response in the drain to %h", base);
    if (action == ACT_START) begin
      start     = 1'b1;
      dest_addr = next_base;
    end else begin
      cfg_unfreeze = 1'b1;
    end
    @(negedge clk);
    start        = 1'b0;
    cfg_unfreeze = 1'b0;

    // The memory model is restarted one cycle late, because the monitor reads
    // the old drain's outcome in the cycle of the start. No address can be
    // taken that early.
    if (action == ACT_START && !read_busy) model_start(next_base, 0, -1, 0);
    check_image(base, bursts, "end of drain");

    if (action == ACT_START && read_busy) begin
      idle(40);
      if (drain_aws != bursts || dma_status_read[GQ_DMA_ST_BUSY])
        $fatal(1, "start %0d cycles after the last response began a drain while busy", offset);
    end else if (action == ACT_START) begin
      if (!dma_status_read[GQ_DMA_ST_BUSY])
        $fatal(1, "start %0d cycles after the last response, while idle, began no drain", offset);
      clear_outcome();
      while (dma_status_read[GQ_DMA_ST_BUSY]) begin
        @(negedge clk);
        if (cycle - t0 > 2 * END_LIMIT) $fatal(1, "drain to %h did not finish", next_base);
      end
      check_image(next_base, BURSTS, "drain started at the end of another");
    end else if (read_busy) begin
      if (!pm_frozen) $fatal(1, "unfreeze %0d cycles after the last response, while busy", offset);
    end else begin
      if (pm_frozen)
        $fatal(1, "unfreeze %0d cycles after the last response left the freeze", offset);
      ref_frozen = 1'b0;
      pulse_trip();
      check_state("frozen again after an unfreeze");
    end
  endtask

  // Every kind of placement must meet both a busy and an idle read.
  task automatic end_of_drain_sweep(int action, int error_at, string what);
    bit read_busy;
    int busy_reads;
    string pattern;
    busy_reads = 0;
    pattern = "";
    for (int offset = 0; offset < 4; offset++) begin
      end_of_drain(offset, action, error_at, read_busy);
      busy_reads += int'(read_busy);
      pattern = {pattern, read_busy ? "B" : "-"};
    end
    if (busy_reads == 0 || busy_reads == 4)
      $fatal(1, "%s: busy reads %s at offsets 0 to 3 never change", what, pattern);
    $display("%s: DMA_STATUS reads %s at offsets 0 to 3 after the last response (B busy)", what,
             pattern);
  endtask

  // ECC FAULTS
  task automatic flip(int slot, int word, int bitpos);
    case (word)
      0: u_pm.g_word[0].u_mem.u_ram.tb_flip(slot, bitpos);
      1: u_pm.g_word[1].u_mem.u_ram.tb_flip(slot, bitpos);
      default: u_pm.g_word[2].u_mem.u_ram.tb_flip(slot, bitpos);
    endcase
  endtask

  // SCRUB RACE
  // A corrected word is overwritten by a record 1 to 5 cycles after its
  // scrub read. The drained record must be the new one.
  task automatic scrub_race(int delay);
    int slot;
    slot = ref_ptr;
    flip(slot, 0, $urandom_range(0, 255));
    do
      @(negedge clk);
    while (!(u_pm.g_word[0].u_mem.pm_sc_go && u_pm.g_word[0].u_mem.u_scrub.sc_ptr_q == 9'(slot)));
    repeat (delay) @(negedge clk);
    eval_done = 1'b1;
    tm_stamp  = {$urandom, $urandom};
    model_cycle(1'b1, 1'b0, 1'b0);
    @(negedge clk);
    eval_done = 1'b0;
    evals++;
    idle(20);
  endtask

  // CAPTURE AND DRAIN UPSETS
  // One copy of the voted freeze and count register is upset while a capture
  // is absent, counting, frozen or drained, or a memory returns a read while
  // no drain runs, which an upset of its read pipe does. The capture state,
  // the events and every drained beat must follow the reference.
  task automatic flip_capture(int bitpos);  // 1 frozen, 0 counting
    case (bitpos)
      1: u_pm.u_capture.u_copy_b.tb_upset(1);
      default: u_pm.u_capture.u_copy_c.tb_upset(0);
    endcase
  endtask

  // The return carries the scrub word that the decoder holds. The checker's
  // count of reads in flight is told of it.
  task automatic stray_return();
    do
      @(negedge clk);
    while (!(u_pm.g_word[1].u_mem.pm_dec_vld === 1'b1 && u_pm.g_word[1].u_mem.pm_op_s2 === 1'b0 &&
             !dma_busy));
    u_pm.g_word[1].u_mem.pm_op_s2 = 1'b1;
    u_pm.u_pm_chk.in_flight = u_pm.u_pm_chk.in_flight + 1;
    @(negedge clk);
  endtask

  task automatic drain_checked(longint base, string where);
    int cycles;
    bit errored;
    drain(base, 1, -1, 0, cycles, errored);
    if (errored) $fatal(1, "%s: error event with no error response", where);
    check_image(base, BURSTS, where);
  endtask

  task automatic upset_capture();
    for (int e = 0; e < SLOTS + 8; e++) run_eval();
    cfg_capture = 1'b1;
    if (UPSET == "count") begin
      @(negedge clk);
      flip_capture(0);
      for (int e = 0; e < 20; e++) run_eval();
      check_state("count flag set with no trip");
      cfg_post = 9'd30;
      pulse_trip();
      for (int e = 0; e < 10; e++) run_eval();
      @(negedge clk);
      flip_capture(0);
      for (int e = 0; e < 30; e++) run_eval();
      check_state("count flag cleared in a count");
    end else begin
      if (UPSET == "frozen") begin
        @(negedge clk);
        flip_capture(1);
      end
      for (int e = 0; e < 20; e++) run_eval();
      check_state("freeze flag set with no trip");
      cfg_post = 9'd25;
      pulse_trip();
      for (int e = 0; e < 30; e++) run_eval();
      check_state("capture frozen");
    end
    if (!ref_frozen) $fatal(1, "reference did not freeze after the post count");

    if (UPSET == "stray") begin
      drain_checked(64'h0000_000B_0000_0000, "drain before the stray returns");
      for (int n = 0; n < 3; n++) begin
        stray_return();
        idle($urandom_range(1, 40));
      end
      drain_checked(64'h0000_000C_0000_0000, "drain after stray returns");
    end else begin
      // cleared while frozen, then while drained
      @(negedge clk);
      flip_capture(1);
      for (int e = 0; e < 10; e++) run_eval();
      check_state("freeze flag cleared while frozen");
      fork
        drain_checked(64'h0000_000D_0000_0000, "drain with the freeze flag upset");
        begin
          @(negedge clk iff dma_busy === 1'b1);
          idle(300);
          flip_capture(1);
          for (int e = 0; e < 10; e++) run_eval();
        end
      join
    end
    check_state("after the drain");
  endtask

  // FLOP UPSET
  // Every slot holds a record, a capture is frozen, and the init flag of the
  // memory of record word 0 is set by a deposit. The drain must then give
  // every record word as captured, or with its flag set.
  task automatic upset_init();
    longint base;
    int cycles;
    bit errored;
    int changed;
    int zeros;
    int records;
    int first_record;

    for (int e = 0; e < SLOTS + 8; e++) run_eval();
    cfg_capture = 1'b1;
    cfg_post = 9'd37;
    pulse_trip();
    for (int e = 0; e < 40; e++) run_eval();
    check_state("capture before the upset");
    if (!ref_frozen) $fatal(1, "reference did not freeze after the post count");

    @(negedge clk);
    u_pm.g_word[0].u_mem.u_init.u_copy_a.tb_upset(0);
    upset_cycle = cycle;
    idle(2 * SLOTS);
    base = 64'h0000_000A_0000_0000;
    drain(base, 0, -1, 0, cycles, errored);
    if (errored) $fatal(1, "error event with no error response");
    $display("init done low for %0d cycles after the upset, drain took %0d cycles", init_low,
             cycles);

    changed = 0;
    zeros = 0;
    records = 0;
    first_record = -1;
    for (int record = 0; record < SLOTS; record++) begin
      // The word flags sit in bits 63:61 of beat 3 of the record.
      bit hit = 1'b0;
      logic [2:0] flags;
      int flag_beat = HDR_BEATS + record * REC_BEATS + 3;
      flags = mem[base+8*flag_beat][63:61];
      for (int index = 0; index < REC_BEATS; index++) begin
        int beat = HDR_BEATS + record * REC_BEATS + index;
        logic [63:0] care = index == 3 ? 64'h1FFF_FFFF_FFFF_FFFF : '1;
        if (!mem.exists(base + 8 * beat)) $fatal(1, "beat %0d was never written", beat);
        if (((mem[base+8*beat] ^ expected_beat(beat)) & care) != 0 && !flags[2-index/4]) begin
          changed++;
          zeros += int'((mem[base+8*beat] & care) == 0);
          hit = 1'b1;
        end
      end
      records += int'(hit);
      if (hit && first_record < 0) first_record = record;
    end
    if (seen_uncorr != 0) $display("%0d uncorrectable events", seen_uncorr);
    if (changed != 0)
      $fatal(
          1,
          "upset at %0d: %0d of %0d records, %0d changed beats (%0d zero) unflagged, first %0d",
          upset_cycle,
          records,
          SLOTS,
          changed,
          zeros,
          first_record
      );
    $display("every record drained as captured or flagged");
  endtask

  // GUARD UPSET
  // A scrub read of the memory of record word 0 is planted in the third
  // cycle before a record write, so the corrected word waits behind the
  // write, and the top bit of the held address is upset. The write-backs
  // after it and every word of the three memories are compared with the
  // reference records, and so is the drained image.
`define GQ_PM_MEM0 u_pm.g_word[0].u_mem

  localparam int K = 256;
  localparam int CODE_W = 266;
  localparam int OBSERVE_CYCLES = 8;
  localparam int REPAIR_LIMIT = 4 * SLOTS;

  `include "tb_ref_code.svh"

  function automatic logic [CODE_W-1:0] stored(int word, int slot);
    case (word)
      0: return u_pm.g_word[0].u_mem.u_ram.g_array.mem[slot];
      1: return u_pm.g_word[1].u_mem.u_ram.g_array.mem[slot];
      default: return u_pm.g_word[2].u_mem.u_ram.g_array.mem[slot];
    endcase
  endfunction

  // Every word must match its record, and only the planted one may still
  // hold one flipped bit.
  function automatic int memory_check(int planted, string where);
    int distance;
    int pending = 0;
    for (int word = 0; word < WORDS; word++) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        distance = $countones(stored(word, slot) ^ ref_code(ref_word[slot][word], K));
        if (distance != 0 && !(word == 0 && slot == planted && distance == 1))
          $fatal(1, "%s: slot %0d word %0d is %0d bits from its record, planted slot %0d", where,
                 slot, word, distance, planted);
        pending += distance;
      end
    end
    return pending;
  endfunction

  // Write-backs while watched must carry their record as a clean code word.
  bit wb_watch;
  int wb_planted;
  int wb_seen[$];

  always @(posedge clk) begin
    if (wb_watch && `GQ_PM_MEM0.pm_wb_go) begin
      automatic int address = int'(`GQ_PM_MEM0.pm_ram_addr);
      automatic int distance =
          $countones(`GQ_PM_MEM0.pm_ram_wdata ^ ref_code(ref_word[address][0], K));
      if (distance != 0)
        $fatal(1, "write-back of slot %0d is %0d bits from its record, planted slot %0d", address,
               distance, wb_planted);
      wb_seen.push_back(address);
    end
  end

  // One episode upsets the address while the write-back waits, the other in
  // the free cycle after the record write, in which it would be written.
  task automatic wb_addr_episode(bit at_write);
    int planted = -1;
    int pending;
    int waited = 0;
    int corr_before;
    string writebacks = "";

    eval_inputs();
    corr_before = seen_corr;
    while (planted < 0) begin
      @(negedge clk);
      if (`GQ_PM_MEM0.pm_sc_go && int'(`GQ_PM_MEM0.u_scrub.sc_ptr_q) != ref_ptr &&
          (int'(`GQ_PM_MEM0.u_scrub.sc_ptr_q) ^ 256) != ref_ptr)
        planted = int'(`GQ_PM_MEM0.u_scrub.sc_ptr_q);
    end
    flip(planted, 0, 77);
    wb_planted = planted;
    wb_seen.delete();
    @(negedge clk);
    fork
      eval_end(1'b0);
      begin
        repeat (2) @(negedge clk);
        if (!(`GQ_PM_MEM0.u_scrub.sc_wb_q && int'(`GQ_PM_MEM0.u_scrub.sc_wb_addr_q) == planted &&
              `GQ_PM_MEM0.op_wr))
          $fatal(1, "the write-back of slot %0d does not wait for the record write", planted);
        if (at_write) @(negedge clk);
        if (at_write && !(`GQ_PM_MEM0.pm_free && `GQ_PM_MEM0.u_scrub.sc_wb_q))
          $fatal(1, "the write-back of slot %0d was not held to the free cycle", planted);
        `GQ_PM_MEM0.u_scrub.sc_wb_addr_q[8] = ~`GQ_PM_MEM0.u_scrub.sc_wb_addr_q[8];
        upset_cycle = cycle;
        wb_watch = 1'b1;
        repeat (OBSERVE_CYCLES) @(negedge clk);
        wb_watch = 1'b0;
        foreach (wb_seen[i]) writebacks = {writebacks, $sformatf(" %0d", wb_seen[i])};
      end
    join

    pending = memory_check(planted, "after the upset");
    while (memory_check(planted, "repair") != 0) begin
      @(negedge clk);
      if (++waited > REPAIR_LIMIT) $fatal(1, "slot %0d not repaired in %0d cycles", planted, waited);
    end
    $display("%s: write-backs after the upset:%s, planted slot %0d %s, clean %0d cycles later",
             at_write ? "at the write" : "while waiting", writebacks == "" ? " none" : writebacks,
             planted, pending != 0 ? "held one flipped bit" : "was clean", waited);
    $display("%0d corrections counted, every word of the three memories matches its record",
             seen_corr - corr_before);
  endtask

  task automatic upset_wb_addr();
    longint base;
    int cycles;
    bit errored;

    for (int e = 0; e < SLOTS + 8; e++) run_eval();
    wb_addr_episode(1'b0);
    wb_addr_episode(1'b1);

    cfg_capture = 1'b1;
    cfg_post = 9'd37;
    pulse_trip();
    for (int e = 0; e < 40; e++) run_eval();
    check_state("capture after the upset");
    base = 64'h0000_000B_0000_0000;
    drain(base, 0, -1, 0, cycles, errored);
    if (errored) $fatal(1, "error event with no error response");
    check_image(base, BURSTS, "drain after the upset");
    if (memory_check(-1, "after the drain") != 0) $fatal(1, "a word still holds a flipped bit");
    if (seen_uncorr != 0) $fatal(1, "%0d uncorrectable events", seen_uncorr);
    $display("drain after the upset gave every record as captured");
  endtask
`undef GQ_PM_MEM0

  // SEQUENCE
  initial begin
    int cycles;
    bit errored;
    int slot;
    int word;
    int bit_a;
    int bit_b;
    int corr_before;
    int uncorr_before;
    int accepted;

    void'($urandom(32'h5047_0001));
    wb_watch = 1'b0;
    cycle = 0;
    init_passes = 0;
    upset_cycle = -1;
    init_low = 0;
    {dec_vld, feat_vld, eval_done, trip_rise, cfg_capture, cfg_unfreeze, start} = '0;
    {dec_cav, dec_score, feat_cav, feat_data, eval_valid, eval_latency} = '0;
    {armed, active_bank, vt_trip, bs_level, tm_stamp, tm_offset, trip_rec} = '0;
    cfg_post = 9'd64;
    dest_addr = '0;
    ref_ptr = 0;
    ref_frozen = 0;
    ref_count = 0;
    ref_left = 0;
    ref_oldest = 0;
    ref_post = 0;
    ref_trip = '0;
    exp_missed = 0;
    exp_freezes = 0;
    seen_missed = 0;
    seen_freezes = 0;
    seen_corr = 0;
    seen_uncorr = 0;
    evals = 0;
    end_runs = 0;
    mon_falls = 0;
    mon_irq_rises = 0;
    mon_code_changes = 0;
    {rg_wr_en, rg_wr_addr, rg_wr_data} = '0;
    outstanding = 0;
    stall = '{0, 0};
    for (int s = 0; s < SLOTS; s++) begin
      for (int w = 0; w < WORDS; w++) begin
        ref_word[s][w] = '0;
        ref_flag[s][w] = 1'b0;
      end
    end
    for (int c = 0; c < N_CAV; c++) begin
      ref_feat[c]  = '0;
      ref_score[c] = '0;
    end
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // A drain start while not frozen does nothing.
    @(negedge clk);
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
    @(negedge clk);
    if (dma_busy) $fatal(1, "drain started while not frozen");
    idle(INIT_CYCLES);
    check_state("after init");

    if (UPSET == "frozen" || UPSET == "count" || UPSET == "stray" || UPSET == "init" ||
        UPSET == "wb_addr") begin
      if (UPSET == "init") upset_init();
      else if (UPSET == "wb_addr") upset_wb_addr();
      else upset_capture();
      $display("PASS %s", TEST_NAME);
      $finish;
    end else if (UPSET != "") begin
      $fatal(1, "no upset case %s", UPSET);
    end

    // Wrap the buffer with capture off. Trips are neither captured nor missed.
    for (int e = 0; e < 560; e++) begin
      run_eval();
      if (e % 97 == 5) pulse_trip();
    end
    check_state("after wrap");

    // Capture with a post count. Trips while counting are missed, and so are
    // trips once frozen. Records after the freeze are dropped.
    cfg_capture = 1'b1;
    cfg_post = 9'd37;
    pulse_trip();
    check_state("capture started");
    for (int e = 0; e < 60; e++) begin
      run_eval();
      if (e == 10 || e == 50) pulse_trip();
    end
    check_state("after capture");
    if (!ref_frozen) $fatal(1, "reference did not freeze after the post count");

    // One corrected and one uncorrectable word in the frozen buffer.
    slot = (ref_oldest + 7) % SLOTS;
    bit_a = $urandom_range(0, 255);
    corr_before = seen_corr;
    flip(slot, 1, bit_a);
    slot = (ref_oldest + 300) % SLOTS;
    word = 2;
    bit_a = $urandom_range(0, 127);
    bit_b = bit_a + 1 + $urandom_range(0, 100);
    uncorr_before = seen_uncorr;
    flip(slot, word, bit_a);
    flip(slot, word, bit_b);
    ref_word[slot][word][bit_a] = ~ref_word[slot][word][bit_a];
    ref_word[slot][word][bit_b] = ~ref_word[slot][word][bit_b];
    ref_flag[slot][word] = 1'b1;
    slot = (ref_oldest + 511) % SLOTS;
    flip(slot, 0, 250);
    flip(slot, 0, 3);
    ref_word[slot][0][250] = ~ref_word[slot][0][250];
    ref_word[slot][0][3] = ~ref_word[slot][0][3];
    ref_flag[slot][0] = 1'b1;
    idle(1500);
    if (seen_corr == corr_before) $fatal(1, "no corrected event after a single-bit flip");
    if (seen_uncorr == uncorr_before) $fatal(1, "no uncorrectable event after a double-bit flip");

    // Drain with the memory always ready, which gives the throughput.
    drain(64'h0000_0001_0000_0000, 0, -1, 0, cycles, errored);
    if (errored) $fatal(1, "error event with no error response");
    if (drain_bursts != BURSTS) $fatal(1, "%0d bursts, expected %0d", drain_bursts, BURSTS);
    check_image(64'h0000_0001_0000_0000, BURSTS, "ready drain");
    $display("drain of %0d beats took %0d cycles with the memory always ready", BEATS, cycles);

    // Drain under long backpressure, with trips, an unfreeze and a second
    // start while it runs.
    fork
      drain(64'h0000_0002_0000_0F00, 1, -1, 0, cycles, errored);
      begin
        idle(300);
        pulse_trip();
        pulse_unfreeze();
        @(negedge clk);
        start = 1'b1;
        @(negedge clk);
        start = 1'b0;
        run_eval();
        run_eval();
        pulse_trip();
      end
    join
    if (errored) $fatal(1, "error event with no error response");
    if (drain_bursts != BURSTS) $fatal(1, "%0d bursts, expected %0d", drain_bursts, BURSTS);
    check_image(64'h0000_0002_0000_0F00, BURSTS, "backpressure drain");
    $display("drain under backpressure took %0d cycles", cycles);
    check_state("after backpressure drain");

    // An error response stops the drain. Bursts already started complete.
    drain(64'h0000_0003_0000_0000, 1, 40, 2, cycles, errored);
    if (!errored) $fatal(1, "no error event after SLVERR on burst 40");
    if (dma_status[5:4] != 2'd2 || dma_status[0])
      $fatal(1, "status %h after SLVERR, expected response 2 and idle", dma_status);
    if (drain_aws >= BURSTS || aws_after_error > 1)
      $fatal(1, "%0d bursts addressed, %0d after the error response", drain_aws, aws_after_error);
    accepted = drain_aws;
    check_image(64'h0000_0003_0000_0000, accepted, "error drain");

    drain(64'h0000_0004_0000_0000, 1, 0, 3, cycles, errored);
    if (!errored || dma_status[5:4] != 2'd3)
      $fatal(1, "status %h after DECERR on the first burst", dma_status);
    check_image(64'h0000_0004_0000_0000, drain_aws, "decode error drain");

    // A clean drain after the errors clears the response code.
    drain(64'h0000_0005_0000_0000, 0, -1, 0, cycles, errored);
    if (errored || dma_status[5:4] != 2'd0) $fatal(1, "status %h after a clean drain", dma_status);
    check_image(64'h0000_0005_0000_0000, BURSTS, "drain after errors");

    // Unfreeze, write more records, then capture with a post count of 0,
    // with the trip in the cycle of a record.
    pulse_unfreeze();
    check_state("unfrozen");
    for (int e = 0; e < 40; e++) run_eval();
    for (int delay = 0; delay < 6; delay++) scrub_race(delay);
    for (int e = 0; e < 4; e++) run_eval();
    cfg_post = 9'd0;
    run_eval(1'b1);
    check_state("post 0 capture");
    if (!ref_frozen) $fatal(1, "post 0 did not freeze");
    for (int e = 0; e < 5; e++) run_eval();
    pulse_trip();
    check_state("frozen after post 0");
    drain(64'h0000_0006_0000_0000, 1, -1, 0, cycles, errored);
    if (errored) $fatal(1, "error event with no error response");
    check_image(64'h0000_0006_0000_0000, BURSTS, "post 0 drain");

    // Trip in the cycle of the record that starts the count.
    pulse_unfreeze();
    cfg_post = 9'd3;
    for (int e = 0; e < 10; e++) run_eval(e == 2);
    check_state("post 3 capture");
    drain(64'h0000_0007_0000_0000, 0, -1, 0, cycles, errored);
    check_image(64'h0000_0007_0000_0000, BURSTS, "post 3 drain");

    // Starts and unfreezes across the end of a drain. PM_POST of 0 freezes
    // again at once after an unfreeze.
    cfg_post = 9'd0;
    end_of_drain_sweep(ACT_START, -1, "start after an OKAY drain");
    end_of_drain_sweep(ACT_UNFREEZE, -1, "unfreeze after an OKAY drain");
    end_of_drain_sweep(ACT_START, 5, "start after a SLVERR drain");
    check_state("after the end of drain sweep");

    // Capture off again: no count and no freeze.
    pulse_unfreeze();
    cfg_capture = 1'b0;
    pulse_trip();
    for (int e = 0; e < 5; e++) run_eval();
    check_state("capture off");

    // Reset in the middle of a drain under backpressure. Outputs are quiet
    // in reset, and afterwards the init pass leaves every slot zero with
    // valid check bits. A capture during the pass is drained once it ends.
    pulse_unfreeze();
    cfg_capture = 1'b1;
    cfg_post = 9'd0;
    pulse_trip();
    model_start(64'h0000_0008_0000_0000, 1, -1, 0);
    @(negedge clk);
    start = 1'b1;
    dest_addr = 64'h0000_0008_0000_0000;
    @(negedge clk);
    start = 1'b0;
    idle(3000);
    if (!dma_busy) $fatal(1, "drain ended before the reset under traffic");
    rst_n = 1'b0;
    @(negedge clk);
    if (awvalid || wvalid || bready || dma_busy || pm_frozen || pm_status != 0 || pm_rd_vld ||
        dma_status != 0)
      $fatal(
          1,
          "outputs in reset: aw %0d w %0d b %0d busy %0d frozen %0d status %h %h",
          awvalid,
          wvalid,
          bready,
          dma_busy,
          pm_frozen,
          pm_status,
          dma_status
      );
    idle(3);
    aw_queue.delete();
    w_queue.delete();
    b_queue.delete();
    b_due.delete();
    outstanding = 0;
    ref_ptr = 0;
    ref_frozen = 0;
    ref_count = 0;
    for (int s = 0; s < SLOTS; s++) begin
      for (int w = 0; w < WORDS; w++) begin
        ref_word[s][w] = '0;
        ref_flag[s][w] = 1'b0;
      end
    end
    rst_n = 1'b1;
    check_state("first cycle after reset");
    pulse_trip();
    check_state("capture during the init pass");
    drain(64'h0000_0009_0000_0000, 1, -1, 0, cycles, errored);
    if (errored) $fatal(1, "error event with no error response");
    check_image(64'h0000_0009_0000_0000, BURSTS, "drain after reset");

    if (init_passes != 2) $fatal(1, "%0d init passes ended, expected 2", init_passes);
    if (mon_irq_rises != mon_falls || mon_falls < 20)
      $fatal(1, "busy fell %0d times and irq rose %0d times", mon_falls, mon_irq_rises);
    if (mon_code_changes < 4)
      $fatal(1, "DMA_STATUS bits 5:4 changed only %0d times", mon_code_changes);
    $display("DMA_STATUS read in every cycle across %0d drain ends, bits 5:4 changed %0d times",
             mon_falls, mon_code_changes);
    $display("%0d evaluations, %0d missed captures, %0d freezes, %0d corrected, %0d uncorrectable",
             evals, seen_missed, seen_freezes, seen_corr, seen_uncorr);
    $display("PASS %s", TEST_NAME);
    $finish;
  end

endmodule
