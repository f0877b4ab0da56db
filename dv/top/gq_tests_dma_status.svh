class gq_tests_dma_status extends gq_tests_stall_partial;
  localparam longint unsigned EDGE_BASE = 64'h0000_0031_0000_0000;
  localparam int EDGE_POST = 2;
  localparam int EDGE_PATTERN = 4;  // reads in one turn of the register pattern
  localparam int EDGE_PHASES = 2 * EDGE_PATTERN;
  localparam int EDGE_TAIL = 40;  // reads after the first that shows the outcome
  localparam int EDGE_MARGIN = 24;  // cycles each side of the finish read in every register
  localparam int EDGE_ERROR_BURST = 150;
  localparam int EDGE_ERROR_CODE = 3;  // DECERR

  // ONE DRAIN
  longint edge_cycle         [$];
  int     edge_addr          [$];
  int     edge_value         [$];
  longint edge_responses     [$];
  int     edge_codes         [$];
  bit     edge_irq[longint];
  bit     edge_watch;

  // RUNS OF ONE OUTCOME, BY OFFSET FROM THE LAST RESPONSE
  int     dma_at[longint];
  int     status_at[longint];
  int     pm_at[longint];
  int     irq_at[longint];
  int     merge_conflicts;
  longint error_offset;
  bit     error_seen;

  function new(gq_env env);
    super.new(env);
  endfunction

  virtual task run(string name);
    case (name)
      "dma_status_edge": dma_status_edge();
      default: super.run(name);
    endcase
  endtask

  // DMA_STATUS ACROSS THE END OF A DRAIN
  // An access completes in the cycle after its setup phase, so back-to-back reads sample every
  // second cycle. Each outcome is therefore drained EDGE_PHASES times from one freeze, the
  // reads starting one cycle later each time, and the samples are merged by their offset from
  // the last write response seen at the ports. With the pattern DMA_STATUS, STATUS, DMA_STATUS,
  // PM_STATUS every register is read in every cycle of the window, provided the finish keeps
  // its offset from that response in every run. The test checks that it does.
  task dma_status_edge();
    gq_record rec = env.load_record(record_name("steady"));
    int capture_trip;
    if (rec == null) return;
    bring_up(rec, all_cav);
    env.write(gq_regs::PM_CTRL, gq_regs::field("PM_CTRL_CAPTURE"));
    env.write(gq_regs::PM_POST, EDGE_POST);
    env.wait_evals(4);
    capture_trip = env.sb.trips_seen;
    force_backstop_trip(0);
    wait_frozen(4);
    env.write(gq_regs::IRQ_ENABLE, gq_regs::field("IRQ_DMA_DONE") | gq_regs::field("IRQ_DMA_ERR"));

    // The reads hold the APB port for a whole drain, which leaves no room for the scoreboard's
    // SCORE reads, so the evaluations of the drains go unread.
    scores_off();

    // ALWAYS READY, OKAY
    env.memory.aw_ready_percent = 100;
    env.memory.w_ready_percent = 100;
    env.memory.b_delay_max = 0;
    env.memory.stall_per_mille = 0;
    env.memory.exokay_percent = 0;
    env.memory.error_burst = -1;
    clear_merge();
    for (int phase = 0; phase < EDGE_PHASES; phase++) begin
      longint unsigned base = EDGE_BASE + 64'(phase) * 64'h10_0000;
      edge_drain(base, phase, 0, 0);
      if (env.memory.bursts != 385 || env.memory.beats != 6160 || env.memory.responses != 385)
        gq_log::error($sformatf(
                      "clean drain, phase %0d: %0d bursts, %0d beats, %0d responses",
                      phase,
                      env.memory.bursts,
                      env.memory.beats,
                      env.memory.responses
                      ));
      check_drain(base, capture_trip, EDGE_POST);
    end
    check_merged("clean drain", gq_regs::field("DMA_STATUS_DONE"));

    // DECERR ON ONE BURST
    env.memory.error_burst = EDGE_ERROR_BURST;
    env.memory.error_code  = EDGE_ERROR_CODE;
    clear_merge();
    for (int phase = 0; phase < EDGE_PHASES; phase++) begin
      longint unsigned base = EDGE_BASE + 64'(EDGE_PHASES + phase) * 64'h10_0000;
      edge_drain(base, phase, 1, EDGE_ERROR_CODE);
      if (env.memory.responses != env.memory.bursts || env.memory.bursts <= EDGE_ERROR_BURST ||
          env.memory.bursts >= 385)
        gq_log::error($sformatf(
                      "drain with DECERR, phase %0d: %0d bursts, %0d responses",
                      phase,
                      env.memory.bursts,
                      env.memory.responses
                      ));
    end
    check_merged("drain with DECERR", gq_regs::field("DMA_STATUS_ERROR"));
    env.memory.error_burst = -1;
    scores_on();

    env.write(gq_regs::IRQ_ENABLE, 0);
    env.write(gq_regs::IRQ_STATUS, gq_regs::field("IRQ_DMA_DONE") | gq_regs::field("IRQ_DMA_ERR"));
    env.write(gq_regs::DMA_STATUS, 'hE);
    env.finish();
  endtask

  function void clear_merge();
    dma_at.delete();
    status_at.delete();
    pm_at.delete();
    irq_at.delete();
    merge_conflicts = 0;
    error_seen = 0;
  endfunction

  // One drain with back-to-back reads from the cycle after the START write completes, plus
  // phase idle cycles, until EDGE_TAIL reads after the first that shows DONE or ERROR.
  task edge_drain(longint unsigned base, int phase, bit error_run, int code);
    int pattern[EDGE_PATTERN] = '{
        gq_regs::DMA_STATUS,
        gq_regs::STATUS,
        gq_regs::DMA_STATUS,
        gq_regs::PM_STATUS
    };
    int outcome = gq_regs::field("DMA_STATUS_DONE") | gq_regs::field("DMA_STATUS_ERROR");
    gq_apb_step start, step, previous;
    int tail = -1;
    int count = 0;
    longint limit;
    longint last_response;
    string what = $sformatf("clean drain, phase %0d", phase);

    if (error_run) what = $sformatf("drain with DECERR, phase %0d", phase);

    env.write(gq_regs::DMA_STATUS, 'hE);
    env.write(gq_regs::IRQ_STATUS, gq_regs::field("IRQ_DMA_DONE") | gq_regs::field("IRQ_DMA_ERR"));
    env.memory.expect_drain(base);
    env.write(gq_regs::DMA_ADDR_LO, int'(base[31:0]));
    env.write(gq_regs::DMA_ADDR_HI, int'(base[63:32]));
    edge_cycle.delete();
    edge_addr.delete();
    edge_value.delete();
    edge_responses.delete();
    edge_codes.delete();
    edge_irq.delete();

    // START AND READS
    env.apb.lock.get(1);
    start = new(1, gq_regs::DMA_CTRL, gq_regs::field("DMA_CTRL_START"), 0, 0);
    drive_step(start);
    edge_watch = 1;
    fork
      watch_drain_ports();
    join_none
    if (phase > 0) begin
      @(posedge vif.clk);
      env.apb.idle();
      repeat (phase - 1) @(posedge vif.clk);
    end
    previous = start;
    limit = start.done + 200000;
    while (start.completed && tail != 0 && vif.cycle < limit) begin
      step = new(0, pattern[count%EDGE_PATTERN], 0, 0, 0);
      drive_step(step);
      if (!step.completed) break;
      if (step.setup != previous.done + 1 + (count == 0 ? phase : 0))
        gq_log::error($sformatf(
                      "%s: read %0d set up in cycle %0d, previous completion in %0d",
                      what,
                      count,
                      step.setup,
                      previous.done
                      ));
      edge_cycle.push_back(step.done);
      edge_addr.push_back(step.addr);
      edge_value.push_back(step.rdata);
      if (tail > 0) tail--;
      else if (tail < 0 && step.addr == gq_regs::DMA_STATUS && (step.rdata & outcome) != 0)
        tail = EDGE_TAIL;
      previous = step;
      count++;
    end
    @(posedge vif.clk);
    env.apb.idle();
    env.apb.lock.put(1);
    edge_watch = 0;
    @(negedge vif.clk);
    if (!start.completed || !previous.completed) begin
      gq_log::error($sformatf("%s: APB access without pready, run stopped", what));
      return;
    end
    if (tail != 0) gq_log::error($sformatf("%s: no DONE or ERROR read by cycle %0d", what, limit));

    // LAST RESPONSE AT THE PORTS
    if (edge_responses.size() == 0 || edge_responses.size() != env.memory.responses) begin
      gq_log::error($sformatf(
                    "%s: %0d responses at the ports, %0d in the memory model",
                    what,
                    edge_responses.size(),
                    env.memory.responses
                    ));
      return;
    end
    last_response = edge_responses[$];
    gq_log::info($sformatf(
                 "%s: START in cycle %0d, last response in %0d, %0d reads to cycle %0d",
                 what,
                 start.done,
                 last_response,
                 count,
                 previous.done
                 ));
    check_run(what, error_run, code, last_response);
    merge_run(what, last_response);

    // WHICH INTERRUPT
    begin
      int value;
      int wanted = error_run ? gq_regs::field("IRQ_DMA_ERR") : gq_regs::field("IRQ_DMA_DONE");
      int both = gq_regs::field("IRQ_DMA_DONE") | gq_regs::field("IRQ_DMA_ERR");
      env.read(gq_regs::IRQ_STATUS, value);
      if ((value & both) != wanted)
        gq_log::error(
            $sformatf(
            "%s: IRQ_STATUS 0x%03x after the drain, expected DMA bits 0x%03x", what, value, wanted
            ));
    end
  endtask

  // The response is taken at the edge that ends a cycle with BVALID and BREADY both 1.
  task watch_drain_ports();
    while (edge_watch) begin
      @(negedge vif.clk);
      if (vif.m_axi_bvalid === 1'b1 && vif.m_axi_bready === 1'b1) begin
        edge_responses.push_back(vif.cycle);
        edge_codes.push_back(int'(vif.m_axi_bresp));
      end
      edge_irq[vif.cycle] = vif.irq === 1'b1;
    end
  endtask

  // Code of the latest error response taken before the cycle, or 0
  function int code_before(longint cycle);
    int latest = 0;
    foreach (edge_responses[k])
    if (edge_responses[k] < cycle && edge_codes[k] >= 2) latest = edge_codes[k];
    return latest;
  endfunction

  // RULES OF ONE RUN
  // Bits 5:4 take the code of an error response at the edge that takes it, and the START of
  // the run has cleared them, so they are checked in every read apart from the outcome bits.
  function void check_run(string what, bit error_run, int code, longint last_response);
    int outcome = error_run ? gq_regs::field(
        "DMA_STATUS_ERROR"
    ) : gq_regs::field(
        "DMA_STATUS_DONE"
    );
    int busy = gq_regs::field("DMA_STATUS_BUSY");
    int running_mask = 'hF;
    int finished_value = outcome | code << 4;
    bit finished = 0;
    int frozen = gq_regs::field("PM_STATUS_FROZEN") | gq_regs::field("PM_STATUS_COUNTING");
    foreach (edge_cycle[k]) begin
      longint cycle = edge_cycle[k];
      longint offset = cycle - last_response;
      int value = edge_value[k];
      string at = $sformatf("%s: cycle %0d (%0d from the last response)", what, cycle, offset);
      if (edge_addr[k] == gq_regs::DMA_STATUS) begin
        int response = code_before(cycle);
        if ((value >> 4 & 3) != response)
          gq_log::error($sformatf(
                        "%s: DMA_STATUS 0x%02x, bits 5:4 expected %0d", at, value, response));
        if ((value & 'h7) == 0) begin
          gq_log::error($sformatf(
                        "%s: DMA_STATUS 0x%02x reads neither busy nor DONE nor ERROR", at, value));
        end else if (!finished && (value & outcome) == 0) begin
          if ((value & running_mask) != busy)
            gq_log::error($sformatf(
                          "%s: DMA_STATUS 0x%02x before the outcome, expected 0x%02x under 0x%02x",
                          at,
                          value,
                          busy,
                          running_mask
                          ));
        end else begin
          if (!finished && offset <= 0)
            gq_log::error($sformatf("%s: outcome read before the last response was taken", at));
          finished = 1;
          if ((value & 'h3F) != finished_value)
            gq_log::error($sformatf(
                          "%s: DMA_STATUS 0x%02x after the outcome, expected 0x%02x",
                          at,
                          value,
                          finished_value
                          ));
        end
      end else if (edge_addr[k] == gq_regs::STATUS) begin
        if ((value & gq_regs::field("STATUS_PM_FROZEN")) == 0)
          gq_log::error($sformatf("%s: STATUS 0x%08x, PM frozen bit clear", at, value));
      end else if ((value & frozen) != gq_regs::field("PM_STATUS_FROZEN")) begin
        gq_log::error($sformatf("%s: PM_STATUS 0x%08x, expected frozen and not counting", at, value
                      ));
      end
    end
  endfunction

  function void merge_run(string what, longint last_response);
    foreach (edge_responses[k]) begin
      if (edge_codes[k] >= 2) begin
        longint offset = edge_responses[k] - last_response;
        if (error_seen && offset != error_offset)
          gq_log::error($sformatf(
                        "%s: error response at offset %0d, at %0d in an earlier run",
                        what,
                        offset,
                        error_offset
                        ));
        error_offset = offset;
        error_seen   = 1;
        break;
      end
    end
    foreach (edge_cycle[k]) begin
      longint offset = edge_cycle[k] - last_response;
      int value = edge_value[k];
      if (edge_addr[k] == gq_regs::DMA_STATUS) merge_value(dma_at, offset, value & 'h3F, what);
      else if (edge_addr[k] == gq_regs::STATUS) merge_value(status_at, offset, value & 'hF, what);
      else merge_value(pm_at, offset, value & 'h7, what);
    end
    foreach (edge_irq[cycle])
    merge_value(irq_at, cycle - last_response, int'(edge_irq[cycle]), what);
  endfunction

  function void merge_value(ref int values[longint], input longint offset, input int value,
                            input string what);
    if (values.exists(offset) && values[offset] != value) begin
      merge_conflicts++;
      if (merge_conflicts <= 8)
        gq_log::error($sformatf(
                      "%s: 0x%02x at offset %0d from the last response, 0x%02x in an earlier run",
                      what,
                      value,
                      offset,
                      values[offset]
                      ));
    end
    values[offset] = value;
  endfunction

  // RULES OVER THE MERGED RUNS
  // The outcome is first visible at offset finish. Busy must read 1 up to the cycle before and
  // 0 from it on, in DMA_STATUS, STATUS bit 3 and PM_STATUS bit 2 alike. IRQ_STATUS sets at the
  // same edge as the outcome, and with only the DMA events enabled irq rises one cycle later.
  function void check_merged(string what, int outcome);
    longint finish = 0;
    longint last_busy = 0;
    bit finished = 0;
    bit busy_seen = 0;
    int missing_dma = 0, missing_status = 0, missing_pm = 0;
    int wrong_status = 0, wrong_pm = 0, wrong_irq = 0;
    longint irq_rise = 0;
    foreach (dma_at[offset]) begin
      if ((dma_at[offset] & outcome) != 0 && (!finished || offset < finish)) begin
        finish   = offset;
        finished = 1;
      end
      if ((dma_at[offset] & 1) != 0 && (!busy_seen || offset > last_busy)) begin
        last_busy = offset;
        busy_seen = 1;
      end
    end
    if (!finished) begin
      gq_log::error($sformatf("%s: no run read the outcome", what));
      return;
    end
    gq_log::info($sformatf(
                 "%s: outcome first read %0d cycles after the last response, busy last read at %0d",
                 what,
                 finish,
                 last_busy
                 ));
    if (!busy_seen) gq_log::error($sformatf("%s: no run read busy", what));
    else if (last_busy >= finish)
      gq_log::error($sformatf(
                    "%s: busy read at offset %0d and the outcome at %0d, so the finish moved between runs"
                        ,
                    what,
                    last_busy,
                    finish
                    ));
    else if (last_busy != finish - 1)
      gq_log::error(
          $sformatf(
          "%s: busy last read at offset %0d, the outcome first at %0d", what, last_busy, finish));

    // EVERY CYCLE OF THE WINDOW
    for (longint offset = -EDGE_MARGIN; offset <= finish + EDGE_MARGIN; offset++) begin
      if (!dma_at.exists(offset)) missing_dma++;
      if (!status_at.exists(offset)) missing_status++;
      if (!pm_at.exists(offset)) missing_pm++;
    end
    if (missing_dma + missing_status + missing_pm != 0)
      gq_log::error($sformatf(
                    "%s: cycles from %0d to %0d not read in DMA_STATUS %0d, STATUS %0d, PM_STATUS %0d"
                        ,
                    what,
                    -EDGE_MARGIN,
                    finish + EDGE_MARGIN,
                    missing_dma,
                    missing_status,
                    missing_pm
                    ));

    // The cycle of the error response and the one after it are read in DMA_STATUS.
    if (error_seen)
      gq_log::info($sformatf("%s: error response taken at offset %0d", what, error_offset));
    if (error_seen && !(dma_at.exists(error_offset) && dma_at.exists(error_offset + 1)))
      gq_log::error($sformatf(
                    "%s: DMA_STATUS not read at offsets %0d and %0d around the error response",
                    what,
                    error_offset,
                    error_offset + 1
                    ));

    // STATUS AND PM_STATUS AGAINST BUSY
    foreach (status_at[offset]) begin
      bit busy = offset < finish;
      if (status_at[offset][3] != busy) begin
        wrong_status++;
        if (wrong_status <= 8)
          gq_log::error($sformatf(
                        "%s: STATUS 0x%0x at offset %0d, DMA busy bit expected %0d",
                        what,
                        status_at[offset],
                        offset,
                        busy
                        ));
      end
    end
    foreach (pm_at[offset]) begin
      bit busy = offset < finish;
      if (pm_at[offset][2] != busy) begin
        wrong_pm++;
        if (wrong_pm <= 8)
          gq_log::error($sformatf(
                        "%s: PM_STATUS 0x%0x at offset %0d, draining bit expected %0d",
                        what,
                        pm_at[offset],
                        offset,
                        busy
                        ));
      end
    end
    foreach (irq_at[offset]) begin
      bit raised = offset > finish;
      if (irq_at[offset] != 0 && irq_at.exists(offset - 1) && irq_at[offset-1] == 0)
        irq_rise = offset;
      if (irq_at[offset] != int'(raised)) begin
        wrong_irq++;
        if (wrong_irq <= 8)
          gq_log::error(
              $sformatf(
              "%s: irq %0d at offset %0d, expected %0d", what, irq_at[offset], offset, raised));
      end
    end
    gq_log::info($sformatf("%s: irq rose at offset %0d", what, irq_rise));
    if (wrong_status + wrong_pm > 16)
      gq_log::error($sformatf(
                    "%s: %0d STATUS and %0d PM_STATUS reads in all disagree with busy",
                    what,
                    wrong_status,
                    wrong_pm
                    ));
  endfunction
endclass
