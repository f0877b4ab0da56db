`define GQ_UP_MEM(cond, path) \
  always @(bus.requests) begin \
    if (bus.requests > 0 && (cond)) begin \
      if (bus.op == 0) begin \
        path.tb_flip(bus.address, bus.bit0); \
        if (bus.bit1 >= 0) path.tb_flip(bus.address, bus.bit1); \
      end \
      bus.word = 512'(path.g_array.mem[bus.address]); \
      bus.hits++; \
    end \
  end

`define GQ_UP_VOTED(cond, path) \
  always @(bus.requests) begin \
    if (bus.requests > 0 && (cond)) begin \
      if (bus.op == 0 && bus.copies[0]) path.u_copy_a.tb_upset(bus.bit0); \
      if (bus.op == 0 && bus.copies[1]) path.u_copy_b.tb_upset(bus.bit0); \
      if (bus.op == 0 && bus.copies[2]) path.u_copy_c.tb_upset(bus.bit0); \
      bus.word = {256'd0, \
                  128'(path.u_copy_c.state_q) ^ 128'(path.u_copy_a.state_q), \
                  128'(path.u_copy_b.state_q) ^ 128'(path.u_copy_a.state_q)}; \
      bus.word[383:256] = 128'(path.u_copy_a.state_q); \
      bus.hits++; \
    end \
  end

`define GQ_UP_TMR(number, path) \
  initial bus.tmr_width[number] = $bits(path.u_copy_a.state_q); \
  `GQ_UP_VOTED(bus.kind == KIND_TMR && bus.unit == (number), path)

`define GQ_UP_FLIP(target, position) \
  target[(position) % $bits(target)] = ~target[(position) % $bits(target)]

`define GQ_UP_TOGGLE(target) target = ~target

`define GQ_UP_ONE(target) \
  if (bus.op == 0) `GQ_UP_FLIP(target, bus.bit0); \
  bus.word = bus.op == 2 ? 512'($bits(target)) : 512'(target); \
  bus.hits++

`define GQ_UP_ONE_BIT(target) \
  if (bus.op == 0) `GQ_UP_TOGGLE(target); \
  bus.word = bus.op == 2 ? 512'(1) : 512'(target); \
  bus.hits++

// A class in a package cannot name the module hierarchy, so the classes post their requests
// on the interface and this module makes the hierarchical references.
module gq_upset_agent #(
    parameter int N_CAV    = 8,
    parameter int N_LAYERS = 6
) (
    gq_upset_if bus
);
  localparam int KIND_WBANK = 0;
  localparam int KIND_HIST = 1;
  localparam int KIND_PM = 2;
  localparam int KIND_TMR = 3;
  localparam int KIND_PERMIT = 5;
  localparam int HS_PORT_WORDS = 1024;  // largest ring behind one RAM port
  localparam int TMR_FIXED = 28;
  localparam int TMR_PER_CAV = 23;

  // RAM ports of the rings of layers 1 up to, but not including, the layer given
  function automatic int ring_units(int layer);
    int count = 0;
    for (int l = 1; l < layer; l++) count += (N_CAV << (l + 1)) > HS_PORT_WORDS ? 2 : 1;
    return count;
  endfunction

  // The layer-0 ring sits in flops until it moves into slot memories behind the RAM wrapper,
  // which also brings more voted registers.
`ifdef GQ_UPSET_RING0_FLOPS
  localparam int FIRST_RING = 1;
  localparam int TMR_EXTRA = 0;
`else
  localparam int FIRST_RING = 0;
  localparam int TMR_EXTRA = 5 + N_CAV;
`endif
  localparam int TMR_BASE_EXTRA = TMR_FIXED + TMR_PER_CAV * N_CAV;

  // Memory control and bank port units come ahead of the walk, so that the units after them
  // keep their places relative to tmr_walk. The post-mortem memories come first, then the
  // history ring of every layer from 1 on, one unit per RAM port, the layer-0 ring, the weight
  // banks and the walk state. The last TMR_PORT units are the bank port and the post-mortem
  // capture, as gq_upset numbers them.
  localparam int TMR_MEM_BASE = TMR_BASE_EXTRA + TMR_EXTRA;
  localparam int TMR_PM_INIT = 3;
  localparam int TMR_RING_BASE = TMR_MEM_BASE + TMR_PM_INIT;
  localparam int TMR_RINGS = ring_units(N_LAYERS) + (FIRST_RING == 0 ? 1 : 0);
  localparam int TMR_WSTORE_BASE = TMR_RING_BASE + TMR_RINGS;
  localparam int TMR_WSTORE = 3;  // init flag of each weight bank, then the walk state
  localparam int TMR_PORT_BASE = TMR_WSTORE_BASE + TMR_WSTORE;
  localparam int TMR_PORT = 5;
  localparam int TMR_WALK_BASE = TMR_PORT_BASE + TMR_PORT;
  localparam int TMR_WALK = 4;
  localparam int TMR_SEQ_BASE = TMR_WALK_BASE + TMR_WALK;
  localparam int TMR_SEQ = 12;
  localparam int TMR_INGEST_BASE = TMR_SEQ_BASE + TMR_SEQ;
  localparam int TMR_INGEST = 7;  // shared ingest units, then one per cavity

  // WEIGHT BANKS
  initial begin
    bus.bank_depth = $size(tb_top.dut.u_net.u_wstore.g_bank[0].u_bank.g_half[0].u_ram.g_array.mem);
    bus.bank_width =
        $bits(tb_top.dut.u_net.u_wstore.g_bank[0].u_bank.g_half[0].u_ram.g_array.mem[0]);
  end

  genvar bank, half;
  for (bank = 0; bank < 2; bank++) begin : g_bank
    for (half = 0; half < 2; half++) begin : g_half
      `GQ_UP_MEM(bus.kind == KIND_WBANK && bus.unit == bank && bus.index == half,
                 tb_top.dut.u_net.u_wstore.g_bank[bank].u_bank.g_half[half].u_ram)
    end
  end

  // MEMORY CONTROL FLAGS
  // Unit 0 is the voted init flag of weight bank index and unit 1 its scrub write-back flag.
  localparam int KIND_MEMCTL = 10;

  for (bank = 0; bank < 2; bank++) begin : g_bank_ctl
    `GQ_UP_VOTED(bus.kind == KIND_MEMCTL && bus.unit == 0 && bus.index == bank,
                 tb_top.dut.u_net.u_wstore.g_bank[bank].u_bank.u_init)

    always @(bus.requests) begin
      if (bus.requests > 0 && bus.kind == KIND_MEMCTL && bus.unit == 1 && bus.index == bank) begin
        `GQ_UP_ONE_BIT(tb_top.dut.u_net.u_wstore.g_bank[bank].u_bank.ws_sc_wb_q);
      end
    end
  end

  // POST-MORTEM MEMORIES
  initial begin
    bus.pm_depth = $size(tb_top.dut.u_pm.g_word[0].u_mem.u_ram.g_array.mem);
    bus.pm_width = $bits(tb_top.dut.u_pm.g_word[0].u_mem.u_ram.g_array.mem[0]);
  end

  genvar word;
  for (word = 0; word < 3; word++) begin : g_pm
    `GQ_UP_MEM(bus.kind == KIND_PM && bus.unit == word, tb_top.dut.u_pm.g_word[word].u_mem.u_ram)
  end

  // HISTORY RINGS
  // Layer l keeps 2^(l+1) slots per cavity, and a ring larger than one port is split by
  // cavity into two RAMs. The layer-0 ring in memory keeps one RAM per slot, addressed by
  // cavity, and its index is the slot.
  initial begin
    bus.hist_first = FIRST_RING;
    for (int l = 0; l < 8; l++) begin
      int slots;
      int words;
      slots = 2 << l;
      words = N_CAV * slots;
      bus.hist_ports[l] = (l < FIRST_RING || l >= N_LAYERS) ? 0 : words > HS_PORT_WORDS ? 2 : 1;
      bus.hist_base[l][0] = 0;
      bus.hist_base[l][1] = HS_PORT_WORDS / slots;
      bus.hist_depth[l][0] = bus.hist_ports[l] == 2 ? HS_PORT_WORDS : words;
      bus.hist_depth[l][1] = bus.hist_ports[l] == 2 ? words - HS_PORT_WORDS : 0;
    end
  end

  genvar layer, port;
  for (layer = 1; layer < N_LAYERS; layer++) begin : g_layer
    // verilog_format: off  // the path does not fit on one line
    initial
      bus.hist_width[layer] = $bits(
          tb_top.dut.u_net.u_hist.g_layer[layer].g_ring.g_port[0].g_mem.u_ring.u_ram.g_array.mem[0]
      );
    // verilog_format: on

    for (port = 0; port < ((N_CAV << (layer + 1)) > HS_PORT_WORDS ? 2 : 1); port++) begin : g_port
      `GQ_UP_MEM(bus.kind == KIND_HIST && bus.unit == layer && bus.index == port,
                 tb_top.dut.u_net.u_hist.g_layer[layer].g_ring.g_port[port].g_mem.u_ring.u_ram)
    end
  end

`ifdef GQ_UPSET_RING0_FLOPS
  localparam int KIND_RING0 = 6;

  initial bus.ring0_bits = $bits(tb_top.dut.u_net.u_hist.hs_ring0_q);

  always @(bus.requests) begin
    if (bus.requests > 0 && bus.kind == KIND_RING0) begin
      if (bus.op == 0) `GQ_UP_FLIP(tb_top.dut.u_net.u_hist.hs_ring0_q, bus.bit0);
      bus.hits++;
    end
  end
`else
  initial begin
    bus.ring0_bits = 0;
    bus.hist_ports[0] = 2;
    bus.hist_width[0] =
        $bits(tb_top.dut.u_net.u_hist.g_layer[0].g_ring0.u_ring.g_slot[0].u_ram.g_array.mem[0]);
    bus.hist_depth[0][0] =
        $size(tb_top.dut.u_net.u_hist.g_layer[0].g_ring0.u_ring.g_slot[0].u_ram.g_array.mem);
    bus.hist_depth[0][1] =
        $size(tb_top.dut.u_net.u_hist.g_layer[0].g_ring0.u_ring.g_slot[1].u_ram.g_array.mem);
  end

  genvar slot;
  for (slot = 0; slot < 2; slot++) begin : g_ring0
    `GQ_UP_MEM(bus.kind == KIND_HIST && bus.unit == 0 && bus.index == slot,
               tb_top.dut.u_net.u_hist.g_layer[0].g_ring0.u_ring.g_slot[slot].u_ram)
  end
`endif

  // VOTED REGISTERS
  initial bus.tmr_count = TMR_INGEST_BASE + TMR_INGEST + N_CAV;

  `GQ_UP_TMR(0, tb_top.dut.u_arm.u_armed)
  `GQ_UP_TMR(1, tb_top.dut.u_arm.u_active_bank)
  `GQ_UP_TMR(2, tb_top.dut.u_arm.u_control)
  `GQ_UP_TMR(3, tb_top.dut.u_regs.u_cfg.u_scratch)
  `GQ_UP_TMR(4, tb_top.dut.u_regs.u_cfg.u_cav_en)
  `GQ_UP_TMR(5, tb_top.dut.u_regs.u_cfg.u_policy)
  `GQ_UP_TMR(6, tb_top.dut.u_regs.u_cfg.u_stale_limit)
  `GQ_UP_TMR(7, tb_top.dut.u_regs.u_cfg.u_skew_limit)
  `GQ_UP_TMR(8, tb_top.dut.u_regs.u_cfg.u_deadline)
  `GQ_UP_TMR(9, tb_top.dut.u_regs.u_cfg.u_digest)
  `GQ_UP_TMR(10, tb_top.dut.u_regs.u_cfg.u_trip_hi)
  `GQ_UP_TMR(11, tb_top.dut.u_regs.u_cfg.u_trip_lo)
  `GQ_UP_TMR(12, tb_top.dut.u_regs.u_cfg.u_persist)
  `GQ_UP_TMR(13, tb_top.dut.u_regs.u_cfg.u_irq_enable)
  `GQ_UP_TMR(14, tb_top.dut.u_regs.u_cfg.u_bank_word)
  `GQ_UP_TMR(15, tb_top.dut.u_regs.u_cfg.u_bank_sel)
  `GQ_UP_TMR(16, tb_top.dut.u_regs.u_cfg.u_pm_capture)
  `GQ_UP_TMR(17, tb_top.dut.u_regs.u_cfg.u_pm_post)
  `GQ_UP_TMR(18, tb_top.dut.u_regs.u_cfg.u_dma_lo)
  `GQ_UP_TMR(19, tb_top.dut.u_regs.u_cfg.u_dma_hi)

  genvar k, c, j;
  for (k = 0; k < 8; k++) begin : g_bank_data
    `GQ_UP_TMR(20 + k, tb_top.dut.u_regs.u_cfg.g_bank_data[k].u_data)
  end

  for (c = 0; c < N_CAV; c++) begin : g_cav
    for (j = 0; j < 8; j++) begin : g_feat
      `GQ_UP_TMR(TMR_FIXED + TMR_PER_CAV * c + j, tb_top.dut.u_regs.u_cfg.g_cav[c].g_feat[j].u_off)
      `GQ_UP_TMR(TMR_FIXED + TMR_PER_CAV * c + 8 + j,
                 tb_top.dut.u_regs.u_cfg.g_cav[c].g_feat[j].u_scl)
    end
    for (j = 0; j < 3; j++) begin : g_cal
      `GQ_UP_TMR(TMR_FIXED + TMR_PER_CAV * c + 16 + j,
                 tb_top.dut.u_regs.u_cfg.g_cav[c].g_cal[j].u_cal)
    end
    `GQ_UP_TMR(TMR_FIXED + TMR_PER_CAV * c + 19, tb_top.dut.u_regs.u_cfg.g_cav[c].u_phi_ref)
    for (j = 0; j < 3; j++) begin : g_bs
      `GQ_UP_TMR(TMR_FIXED + TMR_PER_CAV * c + 20 + j,
                 tb_top.dut.u_regs.u_cfg.g_cav[c].g_bs[j].u_bs)
    end
  end

  // CHECKER WINDOWS
  // The bound checkers of an upset copy skip the two edges after a deposit, because no logic
  // property holds while the copy carries the flipped value.
  longint window_until;

  task automatic open_windows(bit [2:0] copies, bit permit);
    window_until = tb_top.tb.cycle + 2;
    if (copies[0] && !permit) tb_top.dut.u_decide0.u_decide_chk.upset_active = 1'b1;
    if (copies[1] && !permit) tb_top.dut.u_decide1.u_decide_chk.upset_active = 1'b1;
    if (copies[2] && !permit) tb_top.dut.u_decide2.u_decide_chk.upset_active = 1'b1;
    if (copies[0] && permit) tb_top.dut.u_permit0.u_permit_chk.upset_active = 1'b1;
    if (copies[1] && permit) tb_top.dut.u_permit1.u_permit_chk.upset_active = 1'b1;
    if (copies[2] && permit) tb_top.dut.u_permit2.u_permit_chk.upset_active = 1'b1;
  endtask

  always @(negedge tb_top.clk) begin
    if (tb_top.tb.cycle > window_until) begin
      tb_top.dut.u_decide0.u_decide_chk.upset_active = 1'b0;
      tb_top.dut.u_decide1.u_decide_chk.upset_active = 1'b0;
      tb_top.dut.u_decide2.u_decide_chk.upset_active = 1'b0;
      tb_top.dut.u_permit0.u_permit_chk.upset_active = 1'b0;
      tb_top.dut.u_permit1.u_permit_chk.upset_active = 1'b0;
      tb_top.dut.u_permit2.u_permit_chk.upset_active = 1'b0;
    end
  end

`ifndef GQ_UPSET_RING0_FLOPS
  `GQ_UP_TMR(TMR_BASE_EXTRA, tb_top.dut.u_arm.u_cause)
  `GQ_UP_TMR(TMR_BASE_EXTRA + 1, tb_top.dut.u_arm.u_crc_result)
  `GQ_UP_TMR(TMR_BASE_EXTRA + 2, tb_top.dut.u_arm.u_outcome)
  `GQ_UP_TMR(TMR_BASE_EXTRA + 3, tb_top.dut.u_net.u_hist.u_refill.u_enable)
  `GQ_UP_TMR(TMR_BASE_EXTRA + 4, tb_top.dut.u_regs.u_clear_win)

  for (c = 0; c < N_CAV; c++) begin : g_refill
    `GQ_UP_TMR(TMR_BASE_EXTRA + 5 + c, tb_top.dut.u_net.u_hist.u_refill.g_cav[c].u_count)
  end
`endif

  // MEMORY INIT FLAGS
  for (word = 0; word < 3; word++) begin : g_pm_init
    `GQ_UP_TMR(TMR_MEM_BASE + word, tb_top.dut.u_pm.g_word[word].u_mem.u_init)
  end

  for (layer = 1; layer < N_LAYERS; layer++) begin : g_ring_init
    for (port = 0; port < ((N_CAV << (layer + 1)) > HS_PORT_WORDS ? 2 : 1); port++) begin : g_port
      `GQ_UP_TMR(TMR_RING_BASE + ring_units(layer) + port,
                 tb_top.dut.u_net.u_hist.g_layer[layer].g_ring.g_port[port].g_mem.u_ring.u_init)
    end
  end

`ifndef GQ_UPSET_RING0_FLOPS
  `GQ_UP_TMR(TMR_RING_BASE + ring_units(N_LAYERS),
                 tb_top.dut.u_net.u_hist.g_layer[0].g_ring0.u_ring.u_init)
`endif

  for (bank = 0; bank < 2; bank++) begin : g_bank_init
    `GQ_UP_TMR(TMR_WSTORE_BASE + bank, tb_top.dut.u_net.u_wstore.g_bank[bank].u_bank.u_init)
  end

  `GQ_UP_TMR(TMR_WSTORE_BASE + 2, tb_top.dut.u_net.u_wstore.u_walk.u_state)

  // BANK PORT AND POST-MORTEM CAPTURE
  `GQ_UP_TMR(TMR_PORT_BASE, tb_top.dut.u_regs.u_bank.u_issued)
  `GQ_UP_TMR(TMR_PORT_BASE + 1, tb_top.dut.u_regs.u_cmd)
  `GQ_UP_TMR(TMR_PORT_BASE + 2, tb_top.dut.u_net.u_wstore.u_hs_pend)
  `GQ_UP_TMR(TMR_PORT_BASE + 3, tb_top.dut.u_net.u_wstore.u_hs_answer)
  `GQ_UP_TMR(TMR_PORT_BASE + 4, tb_top.dut.u_pm.u_capture)

  // DIGEST WALK AND BANK CHANGE
  initial bus.tmr_walk = TMR_WALK_BASE;

  `GQ_UP_TMR(TMR_WALK_BASE, tb_top.dut.u_net.u_wstore.u_walk.u_bank)
  `GQ_UP_TMR(TMR_WALK_BASE + 1, tb_top.dut.u_net.u_wstore.u_walk.u_done)
  `GQ_UP_TMR(TMR_WALK_BASE + 2, tb_top.dut.u_arm.u_prev_bank)
  `GQ_UP_TMR(TMR_WALK_BASE + 3, tb_top.dut.u_arm.u_wk_start)

  // SEQUENCER
  initial begin
    bus.tmr_sequencer = TMR_SEQ_BASE;
    bus.tmr_deadline  = TMR_SEQ_BASE + 5;
    bus.tmr_release   = TMR_SEQ_BASE + 11;
  end

  // QUEUE HEAD
  // Written out in full, because two upset copies of its valid bit lose the waiting trigger,
  // and the sequencer's checkers are told so in that cycle.
  initial bus.tmr_width[TMR_SEQ_BASE] = $bits(tb_top.dut.u_net.u_seq.u_queue0.u_copy_a.state_q);

  function automatic bit head_valid();
    logic [127:0] copy_a, copy_b, copy_c, voted;
    copy_a = 128'(tb_top.dut.u_net.u_seq.u_queue0.u_copy_a.state_q);
    copy_b = 128'(tb_top.dut.u_net.u_seq.u_queue0.u_copy_b.state_q);
    copy_c = 128'(tb_top.dut.u_net.u_seq.u_queue0.u_copy_c.state_q);
    voted  = (copy_a & copy_b) | (copy_a & copy_c) | (copy_b & copy_c);
    return voted[bus.tmr_width[TMR_SEQ_BASE]-1];
  endfunction

  task automatic upset_queue_head();
    bit held;
    held = head_valid();
    if (bus.op == 0 && bus.copies[0]) tb_top.dut.u_net.u_seq.u_queue0.u_copy_a.tb_upset(bus.bit0);
    if (bus.op == 0 && bus.copies[1]) tb_top.dut.u_net.u_seq.u_queue0.u_copy_b.tb_upset(bus.bit0);
    if (bus.op == 0 && bus.copies[2]) tb_top.dut.u_net.u_seq.u_queue0.u_copy_c.tb_upset(bus.bit0);
    if (held && !head_valid()) tb_top.dut.u_net.u_seq_chk.tb_trigger_lost();
    bus.word = {
      256'd0,
      128'(tb_top.dut.u_net.u_seq.u_queue0.u_copy_c.state_q) ^
          128'(tb_top.dut.u_net.u_seq.u_queue0.u_copy_a.state_q),
      128'(tb_top.dut.u_net.u_seq.u_queue0.u_copy_b.state_q) ^
          128'(tb_top.dut.u_net.u_seq.u_queue0.u_copy_a.state_q)
    };
    bus.word[383:256] = 128'(tb_top.dut.u_net.u_seq.u_queue0.u_copy_a.state_q);
    bus.hits++;
  endtask

  always @(bus.requests) begin
    if (bus.requests > 0 && bus.kind == KIND_TMR && bus.unit == TMR_SEQ_BASE) upset_queue_head();
  end

  `GQ_UP_TMR(TMR_SEQ_BASE + 1, tb_top.dut.u_net.u_seq.u_queue1)
  `GQ_UP_TMR(TMR_SEQ_BASE + 2, tb_top.dut.u_net.u_seq.u_sched)
  `GQ_UP_TMR(TMR_SEQ_BASE + 3, tb_top.dut.u_net.u_seq.u_eval)
  `GQ_UP_TMR(TMR_SEQ_BASE + 4, tb_top.dut.u_net.u_seq.u_events)
  `GQ_UP_TMR(TMR_SEQ_BASE + 5, tb_top.dut.u_net.u_seq.u_deadline.u_timers)
  `GQ_UP_TMR(TMR_SEQ_BASE + 6, tb_top.dut.u_net.u_seq.u_dec)
  `GQ_UP_TMR(TMR_SEQ_BASE + 7, tb_top.dut.u_net.u_outsched.u_sched)
  `GQ_UP_TMR(TMR_SEQ_BASE + 8, tb_top.dut.u_net.u_hist.u_events)
  `GQ_UP_TMR(TMR_SEQ_BASE + 9, tb_top.dut.u_net.u_hist.u_feed)
  `GQ_UP_TMR(TMR_SEQ_BASE + 10, tb_top.dut.u_net.u_hist.u_count)
  `GQ_UP_TMR(TMR_SEQ_BASE + 11, tb_top.dut.u_net.u_hist.u_release)

  // INGEST
  // Unit 5 is the trigger output, whose top bit is the trigger pulse.
  initial bus.tmr_ingest = TMR_INGEST_BASE;

  `GQ_UP_TMR(TMR_INGEST_BASE, tb_top.dut.u_ingest.u_slice)
  `GQ_UP_TMR(TMR_INGEST_BASE + 1, tb_top.dut.u_ingest.u_tags)
  `GQ_UP_TMR(TMR_INGEST_BASE + 2, tb_top.dut.u_ingest.u_frame)
  `GQ_UP_TMR(TMR_INGEST_BASE + 3, tb_top.dut.u_ingest.u_buffers)
  `GQ_UP_TMR(TMR_INGEST_BASE + 4, tb_top.dut.u_ingest.u_window)
  `GQ_UP_TMR(TMR_INGEST_BASE + 5, tb_top.dut.u_ingest.u_trigger)
  `GQ_UP_TMR(TMR_INGEST_BASE + 6, tb_top.dut.u_ingest.u_sample)

  // DECISION COPIES
  // Unit 0 is the persistence count, 1 the trip latch and 2 the trip cause. The flops are
  // reached through tasks of the bound checker of each copy. A direct deposit here is not used,
  // because Verilator 5.052 leaves a dangling reference, and then faults, when this module is
  // specialized by a parameter and names a flop inside a generate block of a copy that is not.
  initial bus.decide_hooks = 1'b1;

  localparam int KIND_DECIDE = 4;

  for (c = 0; c < N_CAV; c++) begin : g_decide
    always @(bus.requests) begin
      logic [11:0] state0;
      logic [11:0] state1;
      logic [11:0] state2;
      if (bus.requests > 0 && bus.kind == KIND_DECIDE && bus.index == c) begin
        if (bus.op == 0) begin
          open_windows(bus.copies[2:0], 1'b0);
          if (bus.copies[0])
            tb_top.dut.u_decide0.u_decide_chk.g_hook[c].tb_upset(bus.unit, bus.bit0);
          if (bus.copies[1])
            tb_top.dut.u_decide1.u_decide_chk.g_hook[c].tb_upset(bus.unit, bus.bit0);
          if (bus.copies[2])
            tb_top.dut.u_decide2.u_decide_chk.g_hook[c].tb_upset(bus.unit, bus.bit0);
        end
        state0 = tb_top.dut.u_decide0.u_decide_chk.g_hook[c].tb_state();
        state1 = tb_top.dut.u_decide1.u_decide_chk.g_hook[c].tb_state();
        state2 = tb_top.dut.u_decide2.u_decide_chk.g_hook[c].tb_state();
        bus.word = {
          456'd0,
          state2[11:4],
          state1[11:4],
          state0[11:4],
          8'(state2[3:1]),
          8'(state1[3:1]),
          8'(state0[3:1]),
          5'd0,
          state2[0],
          state1[0],
          state0[0]
        };
        bus.hits++;
      end
    end
  end

  // WITHHELD DECISIONS
  // The strobe is seen at the falling edge and forced low until the next falling edge, so the
  // edge that ends its cycle samples 0 everywhere the port reaches. The checkers that follow
  // the strobe are told of it before that edge.
  localparam int KIND_WITHHOLD = 7;

  task automatic withhold_decision(input int cav);
    @(negedge tb_top.clk);
    while (!(tb_top.dut.u_net.u_seq.sq_dec_vld === 1'b1 &&
             int'(tb_top.dut.u_net.u_seq.sq_dec_cav) == cav))
      @(negedge tb_top.clk);
    force tb_top.dut.u_net.u_seq.sq_dec_vld = 1'b0;
    tb_top.dut.u_net.u_seq_chk.tb_withhold(cav);
    tb_top.dut.u_net.u_outsched.u_outsched_chk.tb_withhold(cav);
    bus.withheld_cycle = tb_top.tb.cycle;
    @(negedge tb_top.clk);
    release tb_top.dut.u_net.u_seq.sq_dec_vld;
    bus.withheld_count++;
  endtask

  always @(bus.requests) begin
    if (bus.requests > 0 && bus.kind == KIND_WITHHOLD) begin
      fork
        withhold_decision(bus.index);
      join_none
      bus.hits++;
    end
  end

  // DECISION COUNT
  // Strobes at the sequencer's output ports, per cavity, as the edge that ends their cycle
  // samples them.
  always @(posedge tb_top.clk)
    if (tb_top.dut.u_net.u_seq.sq_dec_vld === 1'b1)
      bus.decisions[int'(tb_top.dut.u_net.u_seq.sq_dec_cav)]++;

  // PIPELINE TAGS
  // Stage 0 is the history feed, whose window events (group 0) and feed control (group 1) are
  // voted, so one copy is flipped. Stages 1 to 3 are the MAC array, the requantizer and the
  // head, whose checkers flip one control flop (their unit) once it carries a pass. The flip
  // runs apart from the request, and tag_flips counts the flips done.
  localparam int KIND_TAG = 8;

  initial bus.tag_hooks = 1'b1;

  task automatic flip_tag(input int stage, input int unit, input int bitpos);
    case (stage)
      0: tb_top.dut.u_net.u_hist.u_feed_chk.tb_upset(unit % 2, unit / 2, bitpos);
      1: begin
        tb_top.dut.u_net.u_requant.u_requant_chk.tb_quiet(2 * 1332);
        tb_top.dut.u_net.u_head.u_head_chk.tb_quiet(2 * 1332);
        tb_top.dut.u_net.u_mac.u_mac_chk.tb_upset(unit, bitpos, 1'b1);
      end
      2: begin
        tb_top.dut.u_net.u_head.u_head_chk.tb_quiet(2 * 1332);
        tb_top.dut.u_net.u_requant.u_requant_chk.tb_upset(unit, bitpos, 1'b1);
      end
      default: tb_top.dut.u_net.u_head.u_head_chk.tb_upset(unit, bitpos, 1'b1);
    endcase
    if (stage > 0) begin
      tb_top.dut.u_net.u_seq_chk.tb_upset();
      tb_top.dut.u_net.u_outsched.u_outsched_chk.tb_upset();
    end
    bus.tag_cycle = tb_top.tb.cycle;
    bus.tag_flips++;
  endtask

  always @(bus.requests) begin
    if (bus.requests > 0 && bus.kind == KIND_TAG) begin
      fork
        flip_tag(bus.unit, bus.index, bus.bit0);
      join_none
      bus.hits++;
    end
  end

  // PERMIT COPIES
  // Unit 0 is the phase counter, 1 the pin flop of cavity index and 2 the summary pin flop.
  always @(bus.requests) begin
    if (bus.requests > 0 && bus.kind == KIND_PERMIT) begin
      if (bus.op == 0) begin
        open_windows(bus.copies[2:0], 1'b1);
        case (bus.unit)
          0: begin
            if (bus.copies[0]) `GQ_UP_FLIP(tb_top.dut.u_permit0.pmt_phase_q, bus.bit0);
            if (bus.copies[1]) `GQ_UP_FLIP(tb_top.dut.u_permit1.pmt_phase_q, bus.bit0);
            if (bus.copies[2]) `GQ_UP_FLIP(tb_top.dut.u_permit2.pmt_phase_q, bus.bit0);
          end
          1: begin
            if (bus.copies[0]) `GQ_UP_FLIP(tb_top.dut.u_permit0.pmt_cav, bus.index);
            if (bus.copies[1]) `GQ_UP_FLIP(tb_top.dut.u_permit1.pmt_cav, bus.index);
            if (bus.copies[2]) `GQ_UP_FLIP(tb_top.dut.u_permit2.pmt_cav, bus.index);
          end
          default: begin
            if (bus.copies[0]) `GQ_UP_TOGGLE(tb_top.dut.u_permit0.pmt_sum);
            if (bus.copies[1]) `GQ_UP_TOGGLE(tb_top.dut.u_permit1.pmt_sum);
            if (bus.copies[2]) `GQ_UP_TOGGLE(tb_top.dut.u_permit2.pmt_sum);
          end
        endcase
      end
      bus.word = {
        488'd0,
        8'(tb_top.dut.u_permit2.pmt_phase_q),
        8'(tb_top.dut.u_permit1.pmt_phase_q),
        8'(tb_top.dut.u_permit0.pmt_phase_q)
      };
      bus.hits++;
    end
  end

  // SINGLE FLOPS
  // Flops held once: unit 0 is a counter slot (index), 1 a sticky status register (index 0
  // fault causes, 1 framing, 2 FIFO overflow, 3 DMA status, 4 interrupt status), 2 the swap
  // count, 3 an APB request register (index 0 address, 1 write data, 2 valid, 3 write), 4 the
  // sequencer's latency counter, 5 a backstop compare flop (index 0 valid, 1 over, 2 cavity),
  // 6 the digest walk's CRC accumulator, and 7 the ingest's beat and sample data and event
  // pulses (index 14 is the beat-0 probe data). Op 0 flips bit0, op 1 reads the flop and op 2
  // its width into word, and for the ingest op 3 whether it holds a live value.
  localparam int KIND_SINGLE = 9;

  task automatic single_counter();
    int position = 32 * bus.index + bus.bit0 % 32;
    if (bus.op == 0) `GQ_UP_FLIP(tb_top.dut.u_regs.u_cnt.rg_cnt_q, position);
    if (bus.op == 2) bus.word = 512'(32);
    else bus.word = 512'(tb_top.dut.u_regs.u_cnt.rg_cnt_q[32*bus.index+:32]);
    bus.hits++;
  endtask

  task automatic single_sticky();
    case (bus.index)
      0: begin
        `GQ_UP_ONE(tb_top.dut.u_regs.u_cnt.rg_fault_cause_q);
      end
      1: begin
        `GQ_UP_ONE_BIT(tb_top.dut.u_regs.u_cnt.rg_frame_q);
      end
      2: begin
        `GQ_UP_ONE_BIT(tb_top.dut.u_regs.u_cnt.rg_fifo_ovf_q);
      end
      3: begin
        `GQ_UP_ONE(tb_top.dut.u_regs.u_cnt.rg_dma_sticky_q);
      end
      4: begin
        `GQ_UP_ONE(tb_top.dut.u_regs.u_cnt.rg_irq_status_q);
      end
      default: ;
    endcase
  endtask

  task automatic single_apb();
    case (bus.index)
      0: begin
        `GQ_UP_ONE(tb_top.dut.u_regs.rg_addr_q);
      end
      1: begin
        `GQ_UP_ONE(tb_top.dut.u_regs.rg_wdata_q);
      end
      2: begin
        `GQ_UP_ONE_BIT(tb_top.dut.u_regs.rg_vld_q);
      end
      3: begin
        `GQ_UP_ONE_BIT(tb_top.dut.u_regs.rg_write_q);
      end
      default: ;
    endcase
  endtask

  task automatic single_backstop();
    case (bus.index)
      0: begin
        `GQ_UP_ONE_BIT(tb_top.dut.u_backstop.bs_vld_s1);
      end
      1: begin
        `GQ_UP_ONE_BIT(tb_top.dut.u_backstop.bs_over_s1);
      end
      2: begin
        `GQ_UP_ONE(tb_top.dut.u_backstop.bs_cav_s1);
      end
      default: ;
    endcase
  endtask

  // Op 3 asks whether the flop holds a value that is still to be used: a beat in the slice,
  // beat 0 waiting for its beat 1, or a sample on its way out. The pulses are always live.
  function automatic bit ingest_live(int index);
    case (index)
      0: return tb_top.dut.u_ingest.ing_head_valid_q;
      1: return tb_top.dut.u_ingest.ing_skid_valid_q;
      2, 14: return tb_top.dut.u_ingest.ing_state_q == 2'd1;
      3, 4, 5, 6, 7, 8: return tb_top.dut.u_ingest.ing_smp_vld;
      default: return 1'b1;
    endcase
  endfunction

  task automatic single_ingest();
    if (bus.op == 3) begin
      bus.word = 512'(ingest_live(bus.index));
      bus.hits++;
      return;
    end
    case (bus.index)
      0: begin
        `GQ_UP_ONE(tb_top.dut.u_ingest.ing_head_word_q);
      end
      1: begin
        `GQ_UP_ONE(tb_top.dut.u_ingest.ing_skid_word_q);
      end
      2: begin
        `GQ_UP_ONE(tb_top.dut.u_ingest.ing_b0_seq_q);
      end
      3: begin
        `GQ_UP_ONE(tb_top.dut.u_ingest.ing_smp_seq);
      end
      4: begin
        `GQ_UP_ONE(tb_top.dut.u_ingest.ing_smp_data);
      end
      5: begin
        `GQ_UP_ONE_BIT(tb_top.dut.u_ingest.ing_smp_disc);
      end
      6: begin
        `GQ_UP_ONE_BIT(tb_top.dut.u_ingest.ing_smp_inwin);
      end
      7: begin
        `GQ_UP_ONE_BIT(tb_top.dut.u_ingest.ing_smp_first);
      end
      8: begin
        `GQ_UP_ONE_BIT(tb_top.dut.u_ingest.ing_smp_last);
      end
      9: begin
        `GQ_UP_ONE(tb_top.dut.u_ingest.ing_flt_gap);
      end
      10: begin
        `GQ_UP_ONE(tb_top.dut.u_ingest.ing_flt_order);
      end
      11: begin
        `GQ_UP_ONE(tb_top.dut.u_ingest.ing_flt_stale);
      end
      12: begin
        `GQ_UP_ONE_BIT(tb_top.dut.u_ingest.ing_flt_frame);
      end
      13: begin
        `GQ_UP_ONE_BIT(tb_top.dut.u_ingest.ing_drop);
      end
      14: begin
        `GQ_UP_ONE(tb_top.dut.u_ingest.ing_b0_probe_q);
      end
      default: ;
    endcase
  endtask

  always @(bus.requests) begin
    if (bus.requests > 0 && bus.kind == KIND_SINGLE) begin
      case (bus.unit)
        0: single_counter();
        1: single_sticky();
        2: begin
          `GQ_UP_ONE(tb_top.dut.u_arm.arm_swaps_q);
        end
        3: single_apb();
        4: begin
          `GQ_UP_ONE(tb_top.dut.u_net.u_seq.sq_latency_q);
        end
        5: single_backstop();
        6: begin
          `GQ_UP_ONE(tb_top.dut.u_net.u_wstore.u_walk.ws_crc_q);
        end
        7: single_ingest();
        default: ;
      endcase
    end
  end

  // The per-cavity ingest registers sit in generate blocks of the ingest, which a module
  // specialized by N_LAYERS alone may not name (see the decision copies), so a module with
  // the ingest's own parameter reaches them.
  gq_upset_ingest #(
      .N_CAV(N_CAV),
      .BASE (TMR_INGEST_BASE + TMR_INGEST)
  ) u_ingest_hooks (
      .bus(bus)
  );
endmodule

// The ingest hooks need a module of their own, for the reason given where it is placed.
/* verilator lint_off DECLFILENAME */
module gq_upset_ingest #(
    parameter int N_CAV = 8,
    parameter int BASE  = 0
) (
    gq_upset_if bus
);
  localparam int KIND_TMR = 3;

  genvar c;
  for (c = 0; c < N_CAV; c++) begin : g_cav
    `GQ_UP_TMR(BASE + c, tb_top.dut.u_ingest.g_cav[c].u_cavity)
  end
endmodule
/* verilator lint_on DECLFILENAME */

`undef GQ_UP_MEM
`undef GQ_UP_TMR
`undef GQ_UP_VOTED
`undef GQ_UP_FLIP
`undef GQ_UP_TOGGLE
`undef GQ_UP_ONE
`undef GQ_UP_ONE_BIT
