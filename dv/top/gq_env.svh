class gq_env;
  virtual gq_tb_if   vif;
  int                n_cav;
  int                n_ch;
  int                n_layers;
  int                rf;
  int                all_cav;
  string             build_name;
  string             cases_dir;
  string             records_dir;

  gq_scoreboard      sb;
  gq_apb_master      apb;
  gq_stream_driver   stream;
  gq_timing_receiver timing;
  gq_axi_memory      memory;
  gq_permit_monitor  permits;
  gq_ready_monitor   ready;
  gq_image           image;
  int                active_bank;

  localparam int TICK = 1332;

  // UNCORRECTABLE ERROR WATCH
  bit ecc_watching;
  bit ecc_polling;  // the counter is read instead of irq while a swap is pending
  bit ecc_poll_running;
  int ecc_class;
  int ecc_mask;
  int ecc_count;  // the class counter as the block should show it
  int ecc_flags;  // flags reported to the model in this watch
  longint ecc_edges[$];  // the edge of each, by the cycle it ends
  longint ecc_shown[$];  // the cycle in which each showed

  function new(virtual gq_tb_if vif, int n_cav, int n_ch, int n_layers);
    this.vif = vif;
    this.n_cav = n_cav;
    this.n_ch = n_ch;
    this.n_layers = n_layers;
    rf = (1 << (n_layers + 1)) - 1;
    all_cav = (1 << n_cav) - 1;
    if (n_cav == 8 && n_ch == 32 && n_layers == 6) build_name = "default";
    else if (n_cav == 1 && n_ch == 16 && n_layers == 4) build_name = "small";
    else if (n_cav == 8 && n_ch == 32 && n_layers == 8) build_name = "large";
    else if (n_cav == 3 && n_ch == 16 && n_layers == 8) build_name = "c3_16_8";
    else if (n_cav == 5 && n_ch == 32 && n_layers == 5) build_name = "c5_32_5";
    else if (n_cav == 2 && n_ch == 16 && n_layers == 7) build_name = "c2_16_7";
    else if (n_cav == 8 && n_ch == 16 && n_layers == 6) build_name = "c8_16_6";
    else if (n_cav == 4 && n_ch == 32 && n_layers == 4) build_name = "c4_32_4";
    else if (n_cav == 6 && n_ch == 16 && n_layers == 5) build_name = "c6_16_5";
    else if (n_cav == 7 && n_ch == 32 && n_layers == 7) build_name = "c7_32_7";
    else build_name = "";
    cases_dir   = "dv/tests/cases";
    records_dir = "build/top/records";
    void'($value$plusargs("cases=%s", cases_dir));
    void'($value$plusargs("records=%s", records_dir));

    sb = new(vif, n_cav, n_ch, n_layers);
    apb = new(vif, sb);
    sb.apb = apb;
    stream = new(vif, sb, n_cav);
    timing = new(vif, sb);
    memory = new(vif);
    permits = new(vif, sb, n_cav);
    sb.monitor = permits;
    ready = new(vif, sb);
    sb.ready = ready;
  endfunction

  task start();
    vif.s_axis_tvalid <= 0;
    vif.s_axis_tlast  <= 0;
    vif.s_axis_tdata  <= 0;
    apb.idle();
    vif.paddr  <= 0;
    vif.pwdata <= 0;
    vif.pprot  <= 0;
    fork
      sb.run();
      sb.run_port();
      sb.run_score_checks();
      stream.run();
      timing.run();
      memory.run();
    join_none
  endtask

  function bit load_image();
    if (build_name == "") begin
      gq_log::error($sformatf("no weight set for the build %0d/%0d/%0d", n_cav, n_ch, n_layers));
      return 0;
    end
    image = new({"weights_", build_name});
    return image.load(cases_dir);
  endfunction

  function gq_record load_record(string name);
    gq_record rec = new(name);
    if (!rec.load(records_dir)) return null;
    return rec;
  endfunction

  // RESET
  // The release goes high after a rising edge, so the block leaves reset three edges later.
  // With traffic set, an APB read of ID and a stream packet start in the first cycle after
  // reset, and both must be accepted at its closing edge.
  task reset(int hold = 4, bit traffic = 0, bit write_first = 0);
    longint release_cycle;
    longint first;
    @(posedge vif.clk);
    vif.rst_n <= 0;
    vif.first_cycle = 64'h4000_0000_0000_0000;
    sb.enter_reset();
    stream.hold = traffic;
    apb.lock.get(1);
    repeat (hold) @(posedge vif.clk);
    vif.rst_n <= 1;
    @(negedge vif.clk);
    release_cycle = vif.cycle;
    first = release_cycle + 3;
    vif.first_cycle = first;
    sb.reset_model(first);
    active_bank = 0;
    if (traffic) begin
      fork
        if (write_first) first_cycle_write(first, 'hC0DE_0001);
        else first_cycle_read(first);
        first_cycle_packet(first);
      join
    end
    apb.lock.put(1);
    stream.hold = 0;
    while (!vif.active()) @(negedge vif.clk);
    gq_log::info($sformatf("reset released, first cycle after reset %0d", first));
  endtask

  // The setup phase is the first cycle after reset, and the access completes in the next
  // cycle with no wait state.
  task first_cycle_read(longint first);
    int waits = 0;
    repeat (3) @(posedge vif.clk);
    vif.psel <= 1;
    vif.penable <= 0;
    vif.pwrite <= 0;
    vif.paddr <= 12'(gq_regs::ID);
    vif.pstrb <= 0;
    @(negedge vif.clk);
    if (vif.cycle != first)
      gq_log::error($sformatf("APB setup in cycle %0d, not %0d", vif.cycle, first));
    @(posedge vif.clk);
    vif.penable <= 1;
    forever begin
      @(negedge vif.clk);
      if (vif.pready === 1'b1 || waits > 100) break;
      waits++;
    end
    if (waits != 0)
      gq_log::error($sformatf(
                    "APB access set up in the first cycle after reset took %0d wait states", waits
                    ));
    sb.post_read(gq_regs::ID, vif.prdata, vif.pslverr, vif.cycle);
    @(posedge vif.clk);
    apb.idle();
  endtask

  task first_cycle_write(longint first, int value);
    int waits = 0;
    repeat (3) @(posedge vif.clk);
    vif.psel <= 1;
    vif.penable <= 0;
    vif.pwrite <= 1;
    vif.paddr <= 12'(gq_regs::SCRATCH);
    vif.pwdata <= value;
    vif.pstrb <= 4'hF;
    @(negedge vif.clk);
    if (vif.cycle != first)
      gq_log::error($sformatf("APB setup in cycle %0d, not %0d", vif.cycle, first));
    @(posedge vif.clk);
    vif.penable <= 1;
    forever begin
      @(negedge vif.clk);
      if (vif.pready === 1'b1 || waits > 100) break;
      waits++;
    end
    if (waits != 0)
      gq_log::error($sformatf(
                    "APB write set up in the first cycle after reset took %0d wait states", waits));
    sb.post_write(gq_regs::SCRATCH, value, 4'hF, vif.pslverr, vif.cycle);
    @(posedge vif.clk);
    apb.idle();
  endtask

  task first_cycle_packet(longint first);
    longint accepted;
    repeat (2) @(negedge vif.clk);
    stream.send_packet_now(0, 0, accepted);
    if (accepted != first)
      gq_log::error(
          $sformatf(
          "stream beat of the first cycle after reset (%0d) accepted in %0d", first, accepted));
  endtask

  // REGISTER ACCESS
  // Writes that change how samples are taken land after the decisions of the latest
  // evaluation and at least 56 cycles after the latest sample, with the stream paused. The
  // interface specification does not order such a write against a sample in the block's
  // pipeline, and the model takes every decision at the trigger.
  task write(int addr, int data);
    if (stream.running && vif.active() && changes_samples(addr)) begin
      forever begin
        while (vif.cycle <= sb.last_ref_cycle + sb.deadline + 16) @(negedge vif.clk);
        stream.pause = 1;
        while (vif.cycle < stream.last_sample + 56) @(negedge vif.clk);
        if (vif.cycle > sb.last_ref_cycle + sb.deadline + 16) break;
        stream.pause = 0;
      end
    end
    apb.write(addr, data);
    stream.pause = 0;
  endtask

  function bit changes_samples(int addr);
    return addr == gq_regs::CAV_EN || (addr >= gq_regs::norm_off(0, 0) && addr < gq_regs::bs_pd(0));
  endfunction

  task read(int addr, output int data);
    apb.read_value(addr, data);
  endtask

  // Waits until the model has not changed the register for its settle time, then reads it.
  task read_settled(int addr, output int data);
    while (sb.settle_until.exists(
        addr & 'hFFC
    ) && vif.cycle <= sb.settle_until[addr&'hFFC] + 2)
      @(negedge vif.clk);
    apb.read_value(addr, data);
  endtask

  task wait_cycles(int n);
    repeat (n) @(negedge vif.clk);
  endtask

  task wait_init();
    int value;
    repeat (200) begin
      read(gq_regs::STATUS, value);
      if ((value & gq_regs::field("STATUS_INIT_DONE")) != 0) return;
      wait_cycles(20);
    end
    gq_log::error("STATUS.INIT_DONE never rose");
  endtask

  // CONFIGURATION
  task write_regs_file();
    foreach (image.reg_offset[k]) write(image.reg_offset[k], image.reg_value[k]);
  endtask

  task write_calibration(gq_record rec);
    if (!rec.have_calib) return;
    for (int c = 0; c < n_cav && c < rec.cavities; c++) begin
      write(gq_regs::cal_kf(c), rec.cal_kf(c));
      write(gq_regs::cal_kr(c), rec.cal_kr(c));
      write(gq_regs::cal_ku(c), rec.cal_ku(c));
      write(gq_regs::phi_ref(c), rec.cal_phi(c));
    end
  endtask

  task load_bank(int bank, gq_image source);
    int keys[$];
    int previous[8];
    bit first = 1;
    foreach (source.words[key]) keys.push_back(key);
    foreach (keys[n]) begin
      int key = keys[n];
      write(gq_regs::BANK_ADDR, gq_regs::bank_addr_value(bank, key / 2, key % 2));
      for (int k = 0; k < 8; k++)
      if (first || source.words[key][k] != previous[k])
        write(gq_regs::bank_data(k), source.words[key][k]);
      write(gq_regs::BANK_CMD, gq_regs::field("BANK_CMD_WRITE"));
      previous = source.words[key];
      first = 0;
    end
    gq_log::info($sformatf("bank %0d loaded with %s (%0d words)", bank, source.name, keys.size()));
  endtask

  task read_bank_word(int bank, int row, int half);
    int value;
    write(gq_regs::BANK_ADDR, gq_regs::bank_addr_value(bank, row, half));
    write(gq_regs::BANK_CMD, gq_regs::field("BANK_CMD_READ"));
    for (int k = 0; k < 8; k++) read(gq_regs::bank_data(k), value);
    read(gq_regs::BANK_STATUS, value);
  endtask

  // DIGEST must cover what the model holds, so the writes before it are flushed first.
  task write_digest(int bank, output int digest);
    wait_cycles(3);
    digest = gqm_digest(bank);
    write(gq_regs::DIGEST, digest);
  endtask

  // Steady configuration of the build's weight set, with the record's calibration.
  task configure(gq_record rec, int enable_mask);
    write(gq_regs::IRQ_ENABLE, gq_regs::field("IRQ_SWAP"));
    write_regs_file();
    if (rec != null) write_calibration(rec);
    write(gq_regs::CAV_EN, enable_mask);
  endtask

  // SWAPS AND ARMING
  task swap(int bank, output bit armed);
    int seen = sb.swaps_seen;
    int value;
    longint deadline;
    if (ecc_watching && !ecc_polling) poll_uncorrectable();
    write(gq_regs::SWAP, bank);
    deadline = vif.cycle + 40 * TICK;
    while (sb.swaps_seen == seen && vif.cycle < deadline) @(negedge vif.clk);
    armed = 0;
    if (sb.swaps_seen == seen) begin
      gq_log::error($sformatf("swap to bank %0d did not take effect within 40 ticks", bank));
      return;
    end
    write(gq_regs::IRQ_STATUS, gq_regs::field("IRQ_SWAP"));
    active_bank = bank;
    armed = sb.last_swap_armed;
    wait_cycles(2);
    read(gq_regs::ARM_STATUS, value);
    read(gq_regs::STATUS, value);
    read(gq_regs::DISARM_CAUSE, value);
  endtask

  task arm(output bit armed);
    write(gq_regs::DISARM_CAUSE, 'h3F);
    swap(active_bank, armed);
  endtask

  task clear_trips(int mask);
    write(gq_regs::CLEAR_KEY, gq_regs::field("CLEAR_KEY_VALUE"));
    write(gq_regs::CLEAR_MASK, mask);
  endtask

  // UNCORRECTABLE ERRORS
  // The specification does not place the failing read, so the edge of a flag is taken as the
  // one that ends the second cycle before irq rises. Reads return the new counter in the cycle
  // after the edge, and irq follows IRQ_STATUS one cycle later. A block that delayed the counter
  // and irq alike would pass. irq is sampled just after the clock edge, before the scoreboard
  // takes the events of the cycle before.
  function longint uncorrectable_edge(longint irq_cycle);
    return irq_cycle - 2;
  endfunction

  function int uncorr_counter(int memory_class);
    string names[3] = '{"ECC_UNCORR_WBANK", "ECC_UNCORR_HIST", "ECC_UNCORR_PM"};
    return gq_regs::offset(names[memory_class]);
  endfunction

  function void report_uncorrectable(longint edge_cycle, longint shown);
    sb.post_uncorrectable(edge_cycle, ecc_class, ecc_mask);
    ecc_flags++;
    ecc_count++;
    ecc_edges.push_back(edge_cycle);
    ecc_shown.push_back(shown);
    gq_log::debug($sformatf(
                  "uncorrectable error of memory class %0d at the edge ending cycle %0d, shown in %0d"
                      ,
                  ecc_class,
                  edge_cycle,
                  shown
                  ));
  endfunction

  // Starts the watch of one memory class before a planting, or names the cavities whose ring
  // data the next flags hit.
  task watch_uncorrectable(int memory_class, int cav_mask);
    if (ecc_watching) begin
      if (memory_class != ecc_class)
        gq_log::error($sformatf(
                      "memory class %0d planted while class %0d is watched", memory_class, ecc_class
                      ));
      ecc_mask = cav_mask;
      return;
    end
    ecc_class = memory_class;
    ecc_mask  = cav_mask;
    ecc_flags = 0;
    ecc_edges.delete();
    ecc_shown.delete();
    write(gq_regs::IRQ_STATUS, gq_regs::field("IRQ_ECC_UNCORR") | gq_regs::field("IRQ_DISARM"));
    write(gq_regs::IRQ_ENABLE, gq_regs::field("IRQ_SWAP") | gq_regs::field("IRQ_ECC_UNCORR"));
    read(uncorr_counter(memory_class), ecc_count);
    ecc_watching = 1;
    ecc_polling  = 0;
    fork
      watch_irq();
    join_none
  endtask

  // Every planted word must have been rewritten by now. The flags up to the last read still
  // go to the model.
  task stop_uncorrectable();
    int value;
    if (!ecc_watching) return;
    if (!ecc_polling) poll_uncorrectable();
    ecc_watching = 0;
    while (ecc_poll_running) @(negedge vif.clk);
    poll_once();
    write(gq_regs::IRQ_STATUS, gq_regs::field("IRQ_ECC_UNCORR") | gq_regs::field("IRQ_DISARM"));
    ecc_polling = 0;
    read(uncorr_counter(ecc_class), value);
    gq_log::info($sformatf(
                 "memory class %0d: %0d uncorrectable flags reported to the model, counter %0d",
                 ecc_class,
                 ecc_flags,
                 value
                 ));
  endtask

  task watch_irq();
    bit high_before = 1;
    int allowed = gq_regs::field("IRQ_SWAP") | gq_regs::field("IRQ_ECC_UNCORR");
    while (ecc_watching) begin
      @(posedge vif.clk);
      #1;
      if (vif.irq === 1'b1 && !high_before && !ecc_polling) begin
        if (sb.swap_pending || sb.irq_enable != allowed) begin
          gq_log::error($sformatf(
                        "irq rose in cycle %0d with a swap pending or IRQ_ENABLE 0x%03x, so no uncorrectable error can be placed"
                            ,
                        vif.cycle,
                        sb.irq_enable
                        ));
        end else begin
          report_uncorrectable(uncorrectable_edge(vif.cycle), vif.cycle);
          fork
            clear_uncorrectable();
          join_none
        end
      end
      high_before = vif.irq === 1'b1;
    end
  endtask

  // A flag at the edge that completes the W1C keeps the bit set, so irq is still high two
  // cycles after that edge, and the flag is reported at it.
  task clear_uncorrectable();
    int rdata;
    bit error, aborted;
    longint done;
    forever begin
      apb.transfer(1, gq_regs::IRQ_STATUS, gq_regs::field("IRQ_ECC_UNCORR"), 4'hF, rdata, error,
                   done, aborted);
      if (aborted) return;
      #1;
      while (vif.cycle < done + 2) begin
        @(posedge vif.clk);
        #1;
      end
      if (!ecc_watching || ecc_polling || vif.irq !== 1'b1) return;
      report_uncorrectable(done, vif.cycle);
    end
  endtask

  // While a swap is pending, irq is left to the swap so that no rise is mistaken for it, and the
  // counter is read over and over instead. Up to the cycle after the IRQ_ENABLE write, irq still
  // shows the flags before the write's edge, and the reads take the flags from that edge on. A
  // read shows only that a flag came since the read before, so the latest edge it allows is
  // taken. The reads go on until the watch ends.
  task poll_uncorrectable();
    int rdata;
    bit error, aborted;
    longint done;
    apb.transfer(1, gq_regs::IRQ_ENABLE, gq_regs::field("IRQ_SWAP"), 4'hF, rdata, error, done,
                 aborted);
    #2;
    while (vif.cycle < done + 1) begin
      @(posedge vif.clk);
      #2;
    end
    ecc_polling = 1;
    ecc_poll_running = 1;
    fork
      begin
        while (ecc_watching) begin
          poll_once();
          @(negedge vif.clk);
        end
        ecc_poll_running = 0;
      end
    join_none
  endtask

  task poll_once();
    int value;
    bit error;
    longint done;
    apb.read(uncorr_counter(ecc_class), value, error, done);
    if (value == ecc_count) return;
    if (value != ecc_count + 1) begin
      gq_log::error($sformatf(
                    "memory class %0d counter went from %0d to %0d between two reads, so the edges cannot be placed"
                        ,
                    ecc_class,
                    ecc_count,
                    value
                    ));
      ecc_count = value - 1;
    end
    report_uncorrectable(done - 1, done);
  endtask

  // WAITING ON THE MODEL
  task wait_evals(int count, int ticks_limit = 0);
    longint deadline = vif.cycle +
        longint'(ticks_limit > 0 ? ticks_limit : count - sb.evals_seen + 4) * TICK;
    while (sb.evals_seen < count && vif.cycle < deadline) @(negedge vif.clk);
    if (sb.evals_seen < count)
      gq_log::error($sformatf("only %0d of %0d evaluations arrived", sb.evals_seen, count));
  endtask

  function bit refill_complete(int mask);
    for (int c = 0; c < n_cav; c++) if (mask[c] && gqm_refill(c) != rf) return 0;
    return 1;
  endfunction

  task wait_refill(int mask);
    longint deadline = vif.cycle + longint'(rf + 8) * TICK;
    while (!refill_complete(mask) && vif.cycle < deadline) @(negedge vif.clk);
    if (!refill_complete(mask)) gq_log::error("refill did not complete");
  endtask

  task wait_model_trips(int count, int ticks_limit);
    longint deadline = vif.cycle + longint'(ticks_limit) * TICK;
    while (sb.trips_seen < count && vif.cycle < deadline) @(negedge vif.clk);
  endtask

  // Reads the oldest trip record, checks it against the model and pops it. The model is asked
  // once the scoreboard has taken the cycle of the read, so that it is not advanced ahead of
  // events still to be reported for the cycles before.
  task pop_trip(output int rec[5]);
    int value, expected, mask;
    longint done;
    bit error;
    read_settled(gq_regs::TRIP_FIFO_STAT, value);
    for (int n = 0; n < 5; n++) apb.read(gq_regs::trip_rec(n), rec[n], error, done);
    @(negedge vif.clk);
    #1;
    void'(gqm_apb_read(gq_regs::trip_rec(4), done, expected, mask));
    check_offset(rec, expected);
    write(gq_regs::TRIP_POP, 0);
  endtask

  // The block may set a latch later than the model's event, by at most the latency bound. The
  // trip cycle of a backstop hit is exact.
  function void check_offset(int rec[5], int expected);
    int cause = (rec[0] >> 4) & 7;
    int bound = cause[0] ? sb.deadline + 8 : cause[2] ? 16 : 0;
    int offset = rec[4] & 'hFFFF;
    int model_offset = expected & 'hFFFF;
    if (offset < model_offset || offset > model_offset + bound) begin
      if (offset < model_offset && offset < bound) return;  // a tick fell in between
      gq_log::error($sformatf(
                    "trip record cycle offset %0d, model event at offset %0d, bound %0d",
                    offset,
                    model_offset,
                    bound
                    ));
    end
  endfunction

  // STREAM CONTROL
  task stop_stream_at_window();
    int k = stream.next_k + 1;
    while ((stream.seq_base + k) % 8 != 0) k++;
    stream.stop_k = k;
    while (stream.next_k < k && stream.running) @(negedge vif.clk);
    stream.running = 0;
  endtask

  task start_traffic(gq_record rec, int first_tick_offset = 200);
    stream.set_record(rec);
    stream.start(vif.cycle + 20);
    timing.start(vif.cycle + first_tick_offset);
  endtask

  // END OF TEST
  // The stream stops at a window boundary, every evaluation is checked, every trip record
  // left in the FIFO is read and popped, and the registers are swept once the model has
  // settled.
  task finish();
    int value;
    longint limit;
    stop_stream_at_window();
    limit = vif.cycle + sb.deadline + 200;
    while ((sb.check_index.size() > 0) && vif.cycle < limit) @(negedge vif.clk);
    if (sb.check_index.size() > 0)
      gq_log::error($sformatf("%0d evaluations left unchecked", sb.check_index.size()));
    while (sb.fifo_trips.size() > 0) begin
      int rec[5];
      pop_trip(rec);
      wait_cycles(2);
    end
    sweep();
    read(gq_regs::MAX_LATENCY, value);
    gq_log::info($sformatf("MAX_LATENCY %0d, DEADLINE %0d", value & 'hFFFF, sb.deadline));
    if ((value & 'hFFFF) > sb.deadline)
      gq_log::error($sformatf("MAX_LATENCY %0d exceeds DEADLINE %0d", value & 'hFFFF, sb.deadline));
  endtask

  task sweep();
    int value;
    int addrs[$] = {
      gq_regs::ID,
      gq_regs::BUILD,
      gq_regs::SCRATCH,
      gq_regs::STATUS,
      gq_regs::CAV_EN,
      gq_regs::POLICY,
      gq_regs::STALE_LIMIT,
      gq_regs::SKEW_LIMIT,
      gq_regs::DEADLINE,
      gq_regs::DIGEST,
      gq_regs::ARM_STATUS,
      gq_regs::DISARM_CAUSE,
      gq_regs::TRIP_HI,
      gq_regs::TRIP_LO,
      gq_regs::PERSIST,
      gq_regs::TRIP_STATUS,
      gq_regs::TRIP_FIFO_STAT,
      gq_regs::IRQ_STATUS,
      gq_regs::IRQ_ENABLE,
      gq_regs::IRQ_RAW,
      gq_regs::MODULE_FAULT,
      gq_regs::BANK_ADDR,
      gq_regs::BANK_STATUS,
      gq_regs::PM_CTRL,
      gq_regs::PM_POST
    };
    foreach (gq_regs::counters[k]) addrs.push_back(gq_regs::counters[k]);
    for (int n = 0; n < 5; n++) addrs.push_back(gq_regs::trip_rec(n));
    for (int c = 0; c < n_cav; c++) begin
      addrs.push_back(gq_regs::fault_cav(c));
      addrs.push_back(gq_regs::sat_cav(c));
      addrs.push_back(gq_regs::fault_cause(c));
      addrs.push_back(gq_regs::refill(c));
      addrs.push_back(gq_regs::score(c));
    end
    foreach (addrs[k]) read_settled(addrs[k], value);
  endtask
endclass
