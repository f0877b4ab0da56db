class gq_tests_windows extends gq_tests_dbe_bank_loading;
  localparam int OUTAGE = 3000;  // close of W to its return, past the completion limit
  localparam int BURST_WINDOWS = 6;
  localparam int BURST_PAUSE = 300;
  localparam int BURST_DEADLINE = 8000;
  localparam int BURST_SKEW_LIMIT = 4000;  // completion limit 5332, past the queued evaluations
  localparam int WINDOW_BEATS = 16;  // two beats for each of eight samples
  localparam int FIND_WAIT = 8;  // cycles after a close to find its evaluation in the model

  function new(gq_env env);
    super.new(env);
  endfunction

  virtual task run(string name);
    case (name)
      "outage_same_window": outage_same_window();
      "burst_one_cavity": burst_one_cavity();
      default: super.run(name);
    endcase
  endtask

  // Cavity 0 alone is enabled and sent.
  task bring_up_cavity0(gq_record rec);
    env.stream.cavity_order = '{0};
    bring_up(rec, 1);
    env.write(gq_regs::PM_CTRL, gq_regs::field("PM_CTRL_CAPTURE"));
    env.write(gq_regs::PM_POST, 0);
    env.wait_evals(4);
  endtask

  // The evaluation whose trigger reference is the acceptance of the closing sample whose beat 1
  // was transferred at the port in the cycle, or -1.
  function int evaluation_of_close(longint port_cycle, output longint accepted);
    longint head;
    accepted = port_cycle < 0 ? -1 : gqm_slice_exit(port_cycle, head);
    return accepted < 0 ? -1 : evaluation_at(accepted);
  endfunction

  // OUTAGE AND RETURN TO THE LAST TRIGGERED WINDOW
  // Cavity 0 closes window W, which triggers, and its source then stays away for OUTAGE cycles.
  // The cavity faults stale on its completion timer, so no enabled cavity is synchronized and
  // the block forgets W. The source comes back with sample 0 of W, under the same sequence
  // numbers. The cavity synchronizes on it, and its close opens W again, which triggers a
  // second time with a valid window and no order fault.
  task outage_same_window();
    gq_record rec = env.load_record(record_name("steady"));
    longint unsigned base = 64'h0000_0013_0000_0000;
    int k, first_key, second_key, first_eval, second_eval, valid, stale_before, capture_trip;
    int w_seq, after;
    longint first_close, second_close, limit;
    string what = "return to W after the outage";
    if (rec == null) return;
    bring_up_cavity0(rec);

    // FIRST TRIGGER OF W
    k = window_start_after(env.stream.next_k + 8);
    first_key = 8 * (k + 7);
    second_key = 8 * (k + 15);
    w_seq = env.stream.sequence_of(k + 7);
    env.stream.accepted_at[first_key] = -1;
    env.stream.accepted_at[second_key] = -1;
    env.stream.stop_k = k + 8;
    limit = vif.cycle + 4 * env.TICK;
    while (env.stream.next_k < k + 8 && vif.cycle < limit) @(negedge vif.clk);
    env.wait_cycles(FIND_WAIT);
    first_eval = evaluation_of_close(env.stream.accepted_at[first_key], first_close);
    if (first_eval < 0) begin
      gq_log::error($sformatf("no evaluation of W (closing number 0x%04x) in the model", w_seq));
      return;
    end
    void'(reference_of(first_eval, valid));
    gq_log::info($sformatf(
                 "W closed by number 0x%04x in cycle %0d, evaluation %0d, valid 0x%02x",
                 w_seq,
                 first_close,
                 first_eval,
                 valid
                 ));
    if (valid != 1) gq_log::error($sformatf("W has valid windows 0x%02x in the model", valid));

    // OUTAGE
    stale_before = model_value(gq_regs::FAULT_STALE);
    while (vif.cycle < first_close + OUTAGE - 200) @(negedge vif.clk);
    expect_register(gq_regs::FAULT_STALE, -1, stale_before + 1, "outage");
    expect_model(gq_regs::FAULT_STALE, "outage");
    expect_register(gq_regs::fault_cause(0), -1, gq_regs::field("FAULT_CAUSE_STALE"), "outage");
    expect_model(gq_regs::fault_cause(0), "outage");
    expect_register(gq_regs::FAULT_ORDER, -1, 0, "outage");
    while (vif.cycle < first_close + OUTAGE - 20) @(negedge vif.clk);

    // SECOND TRIGGER OF W
    env.stream.jump_at[k+8] = -8;
    env.stream.start(vif.cycle + 20);
    limit = vif.cycle + 4 * env.TICK;
    while (env.stream.next_k <= k + 15 && vif.cycle < limit) @(negedge vif.clk);
    env.wait_cycles(FIND_WAIT);
    if (env.stream.sequence_of(k + 15) != w_seq)
      gq_log::error(
          $sformatf(
          "the return closed number 0x%04x, W is 0x%04x", env.stream.sequence_of(k + 15), w_seq));
    second_eval = evaluation_of_close(env.stream.accepted_at[second_key], second_close);
    gq_log::info($sformatf(
                 "%s: W closed again in cycle %0d, %0d cycles after the first close, evaluation %0d"
                     ,
                 what,
                 second_close,
                 second_close - first_close,
                 second_eval
                 ));
    if (second_eval < 0) begin
      gq_log::error({what, ": no second trigger of W in the model"});
      return;
    end
    void'(reference_of(second_eval, valid));
    if (second_eval != first_eval + 1 || valid != 1)
      gq_log::error($sformatf(
                    "%s: evaluation %0d with valid windows 0x%02x, the first of W was %0d",
                    what,
                    second_eval,
                    valid,
                    first_eval
                    ));

    // FAULTS, EVALUATIONS AND REFILL
    env.wait_evals(second_eval + 3);
    wait_after_decisions();
    after = env.sb.evals_seen - second_eval;
    expect_register(gq_regs::FAULT_STALE, -1, stale_before + 1, what);
    expect_register(gq_regs::FAULT_ORDER, -1, 0, what);
    expect_register(gq_regs::FAULT_GAP, -1, 0, what);
    expect_register(gq_regs::fault_cav(0), -1, 1, what);
    expect_model(gq_regs::FAULT_ORDER, what);
    expect_model(gq_regs::fault_cav(0), what);
    expect_model(gq_regs::fault_cause(0), what);
    expect_model(gq_regs::DISARM_CAUSE, what);
    expect_eval_count(what);
    expect_refill(0, after, $sformatf("%s, %0d evaluations since W", what, after));

    // TICK RECORDS OF BOTH EVALUATIONS OF W
    capture_trip = env.sb.trips_seen;
    force_backstop_trip(0);
    wait_frozen(4);
    env.memory.expect_drain(base);
    env.write(gq_regs::DMA_ADDR_LO, int'(base[31:0]));
    env.write(gq_regs::DMA_ADDR_HI, int'(base[63:32]));
    env.write(gq_regs::DMA_CTRL, gq_regs::field("DMA_CTRL_START"));
    wait_dma(gq_regs::field("DMA_STATUS_DONE"), 100000);
    check_drain(base, capture_trip, 0);
    env.finish();
  endtask

  // ONE CAVITY AT THE FULL AXI RATE
  // No other cavity is sent, so nothing comes between the windows of cavity 0. After
  // BURST_PAUSE idle cycles its source sends BURST_WINDOWS windows back to back, with the two
  // beats of every sample in consecutive cycles and each sample 0 right after the close before.
  // The first two closing samples are accepted WINDOW_BEATS cycles apart with both window
  // buffers free, so two windows of the cavity are in the feature front end at once. Later
  // closing beats 0 wait for the buffer of their parity. DEADLINE is raised for the burst, so
  // the queued evaluations raise no miss, and the scores of the burst are read back from the
  // post-mortem buffer. The source then waits until the block has worked off the queue,
  // because the driver leaves out samples that a long wait at the port made late, which would
  // be a gap. SKEW_LIMIT is raised until the first window after the wait, so that the
  // completion timer does not run out meanwhile.
  task burst_one_cavity();
    gq_record rec = env.load_record(record_name("steady"));
    longint unsigned base = 64'h0000_0014_0000_0000;
    longint closes[BURST_WINDOWS];
    int first, evals_before, value, valid, capture_trip;
    longint limit, done;
    if (rec == null) return;
    bring_up_cavity0(rec);
    env.write(gq_regs::DEADLINE, BURST_DEADLINE);
    env.write(gq_regs::SKEW_LIMIT, BURST_SKEW_LIMIT);
    wait_after_decisions();
    scores_off();
    evals_before = env.sb.evals_seen;

    // BURST
    first = window_start_after(env.stream.next_k + 1);
    for (int w = 0; w < BURST_WINDOWS; w++) env.stream.accepted_at[8*(first+8*w+7)] = -1;
    env.stream.stall_at[first] = BURST_PAUSE;
    env.stream.burst_from = first;
    env.stream.burst_to = first + 8 * BURST_WINDOWS;
    env.stream.stop_k = env.stream.burst_to;
    limit = vif.cycle + longint'(BURST_WINDOWS + 8) * env.TICK;
    while (env.stream.next_k < env.stream.burst_to && vif.cycle < limit) @(negedge vif.clk);

    // QUEUE WORKED OFF
    env.wait_evals(evals_before + BURST_WINDOWS);
    limit = vif.cycle + 16 * env.TICK;
    do
      env.apb.read_unchecked(gq_regs::EVAL_COUNT, value, done);
    while (value < gqm_eval_count() && vif.cycle < limit);
    env.apb.read_unchecked(gq_regs::MAX_LATENCY, value, done);
    gq_log::info($sformatf("MAX_LATENCY %0d after the burst", value & 'hFFFF));
    env.write(gq_regs::DEADLINE, 784);
    env.write(gq_regs::MAX_LATENCY, 0);
    env.stream.start(vif.cycle + 20);
    env.wait_evals(env.sb.evals_seen + 1);
    wait_after_decisions();
    env.write(gq_regs::SKEW_LIMIT, 192);
    scores_on();

    // ONE VALID EVALUATION PER WINDOW, AT ITS CLOSE
    for (int w = 0; w < BURST_WINDOWS; w++) begin
      int e = evaluation_of_close(env.stream.accepted_at[8*(first+8*w+7)], closes[w]);
      valid = 0;
      if (e >= 0) void'(reference_of(e, valid));
      gq_log::info($sformatf(
                   "burst window %0d closed in cycle %0d, %0d cycles after the one before, evaluation %0d, valid 0x%02x"
                       ,
                   w,
                   closes[w],
                   w > 0 ? closes[w] - closes[w-1] : 0,
                   e,
                   valid
                   ));
      if (e < evals_before || valid != 1)
        gq_log::error($sformatf("burst window %0d has no valid evaluation at its close", w));
    end
    if (closes[1] - closes[0] != WINDOW_BEATS)
      gq_log::error($sformatf(
                    "the first two closing samples were accepted %0d cycles apart, not %0d",
                    closes[1] - closes[0],
                    WINDOW_BEATS
                    ));
    if (env.sb.stall_cycles == 0) gq_log::error("s_axis_tready never held a beat");
    expect_no_faults("after the burst");
    expect_eval_count("after the burst");
    expect_refill(0, -1, "after the burst");

    // TICK RECORDS OF THE BURST
    env.wait_evals(env.sb.evals_seen + 3);
    capture_trip = env.sb.trips_seen;
    force_backstop_trip(0);
    wait_frozen(4);
    env.memory.expect_drain(base);
    env.write(gq_regs::DMA_ADDR_LO, int'(base[31:0]));
    env.write(gq_regs::DMA_ADDR_HI, int'(base[63:32]));
    env.write(gq_regs::DMA_CTRL, gq_regs::field("DMA_CTRL_START"));
    wait_dma(gq_regs::field("DMA_STATUS_DONE"), 100000);
    check_drain(base, capture_trip, 0);
    expect_no_faults("at the end");
    env.finish();
  endtask
endclass
