class gq_tests_review extends gq_tests_cover;
  int     lag_closes;  // closes of the lagging cavity since it synchronized
  bit     lag_synced;
  longint lag_seen;
  longint release_after;  // beat taken after the holder's trigger reference, -1 until seen

  function new(gq_env env);
    super.new(env);
  endfunction

  virtual task run(string name);
    case (name)
      "fault_refill": fault_refill();
      "swap_edge_event": swap_edge_event();
      "parity_stall": parity_stall();
      "order_lag": order_lag();
      "cav_en_release": cav_en_release();
      "stall_skew": stall_skew();
      "stall_edges": stall_edges();
      "stall_misframe": stall_misframe();
      default: super.run(name);
    endcase
  endtask

  // STREAM FAULTS OF AN ARMED BLOCK
  // The last cavity in the driver's order repeats sample 0 of a window while the evaluation of
  // the window before runs, and the first cavity repeats its closing sample before the others
  // close. Both faults restart the cavity's count, the first one keeps the count of the running
  // evaluation at 0, and the second one makes the completed window invalid. The block must not
  // arm again before RF evaluations with valid windows of both cavities.
  task fault_refill();
    gq_record rec = env.load_record(record_name("steady"));
    int first = env.stream.cavity_order[0];
    int last = env.stream.cavity_order[n_cav-1];
    int resync;
    bit armed;
    if (rec == null) return;
    bring_up(rec, all_cav);
    env.wait_refill(all_cav);
    env.arm(armed);
    expect_armed(1, "arming before the faults");

    // FAULT DURING AN EVALUATION
    begin
      int k = window_start_after(env.stream.next_k + 8);
      longint fault;
      env.stream.repeat_at[8*k+last]   = 1;
      env.stream.accepted_at[8*k+last] = -1;
      while (env.stream.next_k <= k) @(negedge vif.clk);
      fault = env.stream.accepted_at[8*k+last];
      while (vif.cycle < fault + env.sb.deadline + 16) @(negedge vif.clk);
      refill_now(last, 0, "after a fault during the evaluation");
    end
    expect_armed(0, "after the first fault");
    expect_register(gq_regs::DISARM_CAUSE, gq_regs::field("CAUSE_STREAM"), gq_regs::field(
                    "CAUSE_STREAM"), "stream cause");

    // FAULT AFTER A COMPLETED WINDOW
    begin
      int k = window_start_after(env.stream.next_k + 8) + 7;
      int index;
      longint fault;
      longint ref_cycle;
      longint features[8];
      int scores[8];
      int valid, flags;
      env.stream.repeat_at[8*k+first]   = 1;
      env.stream.accepted_at[8*k+first] = -1;
      while (env.stream.next_k <= k) @(negedge vif.clk);
      fault = env.stream.accepted_at[8*k+first];
      env.wait_evals(env.sb.evals_seen + 1);
      index = env.sb.evals_seen - 1;
      while (index > 0) begin
        void'(gqm_eval_get(index - 1, ref_cycle, valid, features, scores, flags));
        if (ref_cycle < fault) break;
        index--;
      end
      void'(gqm_eval_get(index, ref_cycle, valid, features, scores, flags));
      gq_log::info($sformatf(
                   "fault of cavity %0d at %0d, trigger reference %0d, valid 0x%02x",
                   first,
                   fault,
                   ref_cycle,
                   valid
                   ));
      if (ref_cycle < fault || valid[first] || features[first] != 0)
        gq_log::error($sformatf(
                      "evaluation at %0d after the fault at %0d: valid 0x%02x, features %016x",
                      ref_cycle,
                      fault,
                      valid,
                      features[first]
                      ));
      // The cavity synchronizes again on sample 0 of the next window, so every later
      // evaluation counts.
      resync = index + 1;
      wait_after_decisions();
      refill_now(first, env.sb.evals_seen - resync, "after a fault in a completed window");
    end

    // RESYNCHRONIZATION
    env.wait_evals(resync + 4);
    wait_after_decisions();
    refill_now(first, -1, "four evaluations after the fault");
    if (gqm_refill(first) == 0 || gqm_refill(first) >= rf)
      gq_log::error($sformatf("model refill %0d four evaluations after the fault", gqm_refill(first)
                    ));
    env.arm(armed);
    expect_armed(0, "swap before the refill");
    expect_register(gq_regs::ARM_STATUS, gq_regs::field("ARM_LAST_REFILL") | gq_regs::field(
                    "ARM_LAST_ARMED"), 0, "outcome of the swap before the refill");
    env.wait_refill(all_cav);
    if (env.sb.evals_seen - resync < rf)
      gq_log::error($sformatf(
                    "refill complete %0d evaluations after the faults", env.sb.evals_seen - resync
                    ));
    wait_after_decisions();
    refill_now(first, rf, "refill complete");
    refill_now(last, rf, "refill complete");
    env.arm(armed);
    expect_armed(1, "arming after the refill");
    env.finish();
  endtask

  // Reads REFILL where no trigger is near and holds it against the model, and against the
  // wanted count unless that is -1.
  task refill_now(int c, int wanted, string what);
    int value;
    env.read(gq_regs::refill(c), value);
    if (value != gqm_refill(c) || (wanted >= 0 && value != wanted))
      gq_log::error(
          $sformatf(
          "%s: REFILL[%0d] %0d, model %0d, expected %0d", what, c, value, gqm_refill(c), wanted));
  endtask

  // DISARM EVENTS AT A SWAP'S EDGE
  // With the stream paused at a window boundary no evaluation runs, so a requested swap waits
  // with its walk finished, and its boundary is the end of the first evaluation after the
  // stream resumes. The first swap measures the distance of that boundary from the trigger
  // reference. Each later one gets a framing fault whose disarm edge is one edge before, at or
  // one edge after the swap's. SKEW_LIMIT at its largest keeps the pauses from faulting stale,
  // and framing faults restart no refill count.
  task swap_edge_event();
    gq_record rec = env.load_record(record_name("steady"));
    int offsets[3] = '{1, 0, -1};
    longint distance = 0;
    if (rec == null) return;
    bring_up(rec, all_cav);
    env.write(gq_regs::SKEW_LIMIT, 'hFFFF);
    env.wait_refill(all_cav);
    paused_swap(0, 0, distance);
    expect_armed(1, "swap with no event");
    frame_fault_edge();
    foreach (offsets[n]) paused_swap(1, offsets[n], distance);
    env.finish();
  endtask

  task paused_swap(bit place, int offset, inout longint distance);
    longint ref_cycle, swap_cycle, wanted, limit;
    longint features[8];
    int scores[8];
    int valid, flags;
    int index, value, expected, mask;
    longint done;
    int seen = env.sb.swaps_seen;
    int ready = gq_regs::field("ARM_READY");
    int outcome = gq_regs::field(
        "ARM_LAST_CAUSE"
    ) | gq_regs::field(
        "ARM_LAST_ARMED"
    ) | gq_regs::field(
        "ARM_ARMED"
    );
    int wanted_outcome;
    string what = place ? $sformatf(
        "framing fault %0d edges after the swap's edge", offset
    ) : "swap with no event";

    wait_after_decisions();
    env.stop_stream_at_window();
    env.write(gq_regs::IRQ_STATUS, 'h7FF);
    env.write(gq_regs::DISARM_CAUSE, 'h3F);
    env.write(gq_regs::MODULE_FAULT, 1);
    env.write(gq_regs::SWAP, env.active_bank);
    limit = vif.cycle + 20 * env.TICK;
    do
      env.apb.read_unchecked(gq_regs::ARM_STATUS, value, done);
    while ((value & ready) == 0 && vif.cycle < limit);
    if ((value & ready) == 0) begin
      gq_log::error({what, ": the walk did not finish with the stream paused"});
      return;
    end

    index = env.sb.evals_seen;
    env.stream.start(vif.cycle + 20);
    limit = vif.cycle + 4 * env.TICK;
    while (env.sb.evals_seen == index && vif.cycle < limit) @(negedge vif.clk);
    if (env.sb.evals_seen == index) begin
      gq_log::error({what, ": no trigger after the stream resumed"});
      return;
    end
    void'(gqm_eval_get(index, ref_cycle, valid, features, scores, flags));

    // The fault's cycle is two before the swap cycle the model is given for an offset of 0,
    // whose edge ends the cycle before it. A read completing in that cycle must still show
    // the swap count from before.
    if (place) begin
      int swaps = value >> 16 & 'hFF;
      wanted = ref_cycle + distance - 2 + offset;
      if (!place_frame_fault(wanted)) return;
      read_at(gq_regs::ARM_STATUS, ref_cycle + distance - 1, value, done);
      if ((value >> 16 & 'hFF) != swaps)
        gq_log::error($sformatf(
                      "%s: swap count %0d in the cycle before the predicted swap, %0d before",
                      what,
                      value >> 16 & 'hFF,
                      swaps
                      ));
    end

    limit = vif.cycle + 4 * env.TICK;
    while (env.sb.swaps_seen == seen && vif.cycle < limit) @(negedge vif.clk);
    if (env.sb.swaps_seen == seen) begin
      gq_log::error({what, ": the swap did not take effect"});
      return;
    end
    swap_cycle = env.sb.last_swap_cycle;
    env.write(gq_regs::IRQ_STATUS, gq_regs::field("IRQ_SWAP"));
    gq_log::info($sformatf("%s: trigger reference %0d, swap %0d", what, ref_cycle, swap_cycle));
    if (!place) begin
      distance = swap_cycle - ref_cycle;
      return;
    end
    if (swap_cycle != ref_cycle + distance)
      gq_log::error($sformatf(
                    "%s: swap %0d cycles after the trigger reference, before %0d",
                    what,
                    swap_cycle - ref_cycle,
                    distance
                    ));
    if (env.stream.frame_fault_at + 1 != wanted)
      gq_log::error($sformatf(
                    "%s: framing fault accepted in cycle %0d, wanted %0d",
                    what,
                    env.stream.frame_fault_at + 1,
                    wanted
                    ));

    // Event before the swap's edge: the cause is pending. At it: the flag stays clear and never
    // rose. After it: the swap arms and the event clears the flag at the next edge.
    wanted_outcome = offset < 0 ? 0 : offset == 0 ? gq_regs::field("ARM_LAST_CAUSE") :
        gq_regs::field("ARM_LAST_CAUSE") | gq_regs::field("ARM_LAST_ARMED");
    env.wait_cycles(4);
    void'(gqm_apb_read(gq_regs::ARM_STATUS, vif.cycle, expected, mask));
    if ((expected & outcome) != wanted_outcome)
      gq_log::error($sformatf(
                    "%s: model ARM_STATUS 0x%08x, the rule gives 0x%08x under 0x%08x",
                    what,
                    expected,
                    wanted_outcome,
                    outcome
                    ));
    void'(gqm_apb_read(gq_regs::IRQ_STATUS, vif.cycle, expected, mask));
    if (((expected & gq_regs::field("IRQ_DISARM")) != 0) != (offset > 0))
      gq_log::error($sformatf("%s: model IRQ_STATUS 0x%08x", what, expected));
    expect_register(gq_regs::ARM_STATUS, outcome, wanted_outcome, what);
    expect_register(gq_regs::DISARM_CAUSE, gq_regs::field("CAUSE_STREAM"), gq_regs::field(
                    "CAUSE_STREAM"), what);
    expect_register(gq_regs::IRQ_STATUS, gq_regs::field("IRQ_DISARM"), offset > 0 ? gq_regs::field(
                    "IRQ_DISARM") : 0, {what, ", disarm interrupt"});
    expect_armed(0, what);
    expect_model(gq_regs::ARM_STATUS, what);
    expect_model(gq_regs::IRQ_STATUS, what);
  endtask

  // Cycles from the transfer of a beat at the port to its acceptance at the input slice's
  // output, as the model has it for the latest sample.
  function int port_delay();
    longint head;
    longint taken = gqm_slice_exit(env.stream.last_sample, head);
    return taken < 0 ? 1 : int'(taken - env.stream.last_sample);
  endfunction

  // A lone beat 0 of the last cavity in the driver's order, accepted in the wanted cycle, so it
  // is presented at the port a cycle earlier and taken from the input slice in that cycle. The
  // driver's frame_fault_at is the port cycle. The cavity's sample follows it, and it is delayed
  // by 15 to 181 cycles, so that the samples of the other cavities keep their instant and those
  // of the next one are at most 18 cycles late.
  function bit place_frame_fault(longint wanted);
    int c = env.stream.cavity_order[n_cav-1];
    int k = env.stream.next_k + 1;
    while (env.stream.target(k + 1, c) <= wanted - 16) k++;
    if (env.stream.target(k, c) > wanted - 16) begin
      gq_log::error($sformatf("no sample instant before cycle %0d for a framing fault", wanted));
      return 0;
    end
    env.stream.delay_at[8*k+c] = int'(wanted - 1 - env.stream.target(k, c));
    env.stream.lone_beat0_at[8*k+c] = 1;
    return 1;
  endfunction

  // The armed flag reads 0 from the second cycle after a framing fault.
  task frame_fault_edge();
    longint wanted;
    longint done;
    int value;
    wait_after_decisions();
    wanted = vif.cycle + 300;
    if (!place_frame_fault(wanted)) return;
    read_at(gq_regs::STATUS, wanted + 2, value, done);
    if (env.stream.frame_fault_at + 1 != wanted)
      gq_log::error(
          $sformatf(
          "framing fault accepted in cycle %0d, wanted %0d", env.stream.frame_fault_at + 1, wanted
          ));
    if ((value & gq_regs::field("STATUS_ARMED")) != 0)
      gq_log::error("armed flag set in the second cycle after a framing fault");
  endtask

  // PARITY OF THE WINDOW BUFFERS
  // Windows go out at the full AXI rate, and the sequence skips three windows after the
  // second, so the third window W + 5 has the parity of W + 1. The buffer of W + 1 is held
  // until its evaluation reads the features, which starts after the boundary that follows the
  // evaluation of W. The closing beat 0 of W + 5 must therefore wait past the end of that
  // evaluation, although W + 3 was never held. Its cavities fault at the jump, and the beat
  // waits whatever their synchronization. DEADLINE is raised for the burst, so the queued
  // evaluations raise no miss.
  task parity_stall();
    gq_record rec = env.load_record(record_name("steady"));
    int c = env.stream.cavity_order[0];
    int first, index, count, value;
    int waits_before;
    int key;
    longint done, not_ended, ended, accepted, presented, limit;
    longint beat0_presented, beat0_taken;
    if (rec == null) return;
    bring_up(rec, all_cav);
    env.wait_evals(4);
    env.write(gq_regs::DEADLINE, STALL_DEADLINE);
    wait_after_decisions();
    env.apb.read_unchecked(gq_regs::EVAL_COUNT, count, done);
    index = env.sb.evals_seen;
    if (count != index)
      gq_log::error($sformatf("EVAL_COUNT %0d before the burst, model %0d", count, index));
    scores_off();
    waits_before = env.stream.ready_waits;
    first = window_start_after(env.stream.next_k + 1);
    key = 8 * (first + 23) + c;
    env.stream.burst_from = first;
    env.stream.burst_to = first + 40;
    env.stream.jump_at[first+16] = 24;
    env.stream.accepted_at[key] = -1;
    env.stream.presented_at[key] = -1;
    env.stream.taken_at[key] = -1;

    // END OF THE EVALUATION OF W
    // The closing beat 0 of W + 5 waits at the slice output, so its acceptance and the first
    // cycle it stood there come from the model, which finds them from s_axis_tready.
    not_ended = vif.cycle;
    ended = -1;
    limit = vif.cycle + 4 * env.TICK;
    fork
      while (ended < 0 && vif.cycle < limit) begin
        env.apb.read_unchecked(gq_regs::EVAL_COUNT, value, done);
        if (value > index) ended = done;
        else not_ended = done;
      end
      slice_wait(key, limit, beat0_presented, beat0_taken);
    join
    accepted  = beat0_taken;
    presented = beat0_presented;
    gq_log::info($sformatf(
                 "evaluation of W ended between %0d and %0d, closing beat 0 of W + 5 at the slice output from %0d, taken in %0d"
                     ,
                 not_ended,
                 ended,
                 presented,
                 accepted
                 ));
    if (ended < 0 || accepted < 0) gq_log::error("the burst did not reach window W + 5");
    else if (presented > not_ended)
      gq_log::error($sformatf(
                    "closing beat 0 of W + 5 reached the slice output in %0d, after the evaluation of W was last seen running (%0d), so the test cannot decide"
                        ,
                    presented,
                    not_ended
                    ));
    else if (accepted <= not_ended)
      gq_log::error($sformatf(
                    "closing beat 0 of W + 5 taken in %0d, while the evaluation of W still ran in %0d"
                        ,
                    accepted,
                    not_ended
                    ));
    if (env.stream.ready_waits == waits_before) gq_log::error("s_axis_tready never held a beat");
    while (env.stream.next_k < first + 48) @(negedge vif.clk);
    env.wait_evals(env.sb.evals_seen + 2);
    wait_after_decisions();
    env.write(gq_regs::DEADLINE, 784);
    env.write(gq_regs::MAX_LATENCY, 0);
    wait_after_decisions();
    scores_on();
    env.wait_evals(env.sb.evals_seen + 3);
    env.finish();
  endtask

  // READS IN CHOSEN CYCLES
  // Each read completes in its own cycle and is held against the model with no settle time.
  // Two reads may complete two cycles apart, the shortest APB transfer.
  task reads_at(int addrs[$], longint cycles[$], output int values[$]);
    values.delete();
    env.apb.lock.get(1);
    @(negedge vif.clk);
    foreach (addrs[n]) begin
      longint done;
      if (vif.cycle > cycles[n] - 2)
        gq_log::error($sformatf(
                      "read of 0x%03x wanted in cycle %0d, set up from cycle %0d",
                      addrs[n],
                      cycles[n],
                      vif.cycle
                      ));
      while (vif.cycle < cycles[n] - 2) @(negedge vif.clk);
      @(posedge vif.clk);
      vif.psel <= 1;
      vif.penable <= 0;
      vif.pwrite <= 0;
      vif.paddr <= 12'(addrs[n]);
      vif.pstrb <= 0;
      @(posedge vif.clk);
      vif.penable <= 1;
      @(negedge vif.clk);
      if (vif.pready !== 1'b1)
        gq_log::error($sformatf("read of 0x%03x took a wait state", addrs[n]));
      done = vif.cycle;
      values.push_back(vif.prdata);
      env.sb.strict_read[done] = 1;
      env.sb.post_read(addrs[n], vif.prdata, vif.pslverr, done);
      if (n + 1 == addrs.size() || cycles[n+1] > done + 2) begin
        @(posedge vif.clk);
        env.apb.idle();
        @(negedge vif.clk);
      end
    end
    env.apb.lock.put(1);
  endtask

  function longint reference_of(int index, output int valid);
    longint ref_cycle;
    longint features[8];
    int scores[8];
    int flags;
    valid = 0;
    if (gqm_eval_get(index, ref_cycle, valid, features, scores, flags) < 0) return -1;
    return ref_cycle;
  endfunction

  // The first evaluation whose trigger reference is at or after the cycle, or -1.
  function int evaluation_from(longint cycle);
    int found = -1;
    for (int e = env.sb.evals_seen - 1; e >= 0; e--) begin
      int valid;
      if (reference_of(e, valid) < cycle) break;
      found = e;
    end
    return found;
  endfunction

  function int model_value(int addr);
    int value, mask;
    void'(gqm_apb_read(addr, vif.cycle, value, mask));
    return value;
  endfunction

  // Every fault counter and cause against the model, and the counts the test expects.
  task expect_stream_counts(int order, int stale, int frame, int faulted, int faults, int cause,
                            string what);
    int counters[4] = '{
        gq_regs::FAULT_GAP,
        gq_regs::FAULT_ORDER,
        gq_regs::FAULT_STALE,
        gq_regs::FAULT_FRAME
    };
    int wanted[4];
    wanted = '{0, order, stale, frame};
    foreach (counters[n]) begin
      expect_register(counters[n], -1, wanted[n], what);
      expect_model(counters[n], what);
    end
    for (int c = 0; c < n_cav; c++) begin
      string cavity = $sformatf("%s, cavity %0d", what, c);
      expect_register(gq_regs::fault_cav(c), -1, c == faulted ? faults : 0, cavity);
      expect_model(gq_regs::fault_cav(c), cavity);
      expect_register(gq_regs::fault_cause(c), -1, c == faulted ? cause : 0, cavity);
      expect_model(gq_regs::fault_cause(c), cavity);
    end
    expect_model(gq_regs::DISARM_CAUSE, what);
    expect_model(gq_regs::MODULE_FAULT, what);
    expect_model(gq_regs::DROPPED, what);
    expect_register(gq_regs::DISARM_CAUSE, gq_regs::field("CAUSE_STREAM"), gq_regs::field(
                    "CAUSE_STREAM"), what);
  endtask

  // EVAL_COUNT where no trigger is near, against the model.
  task expect_eval_count(string what);
    int value;
    wait_after_decisions();
    env.read(gq_regs::EVAL_COUNT, value);
    if (value != gqm_eval_count())
      gq_log::error($sformatf("%s: EVAL_COUNT %0d, model %0d", what, value, gqm_eval_count()));
  endtask

  // LAGGING SOURCE
  // The source of the last cavity in the driver's order runs two windows behind the others,
  // with its own numbers continuous from the sample 0 it synchronizes on. Each of its closing
  // samples comes after the others have triggered the current window, so no window is open
  // and the window it closes has triggered already. Every such close is an order fault, and
  // the cavity synchronizes again on its next sample 0. After four windows the source misses
  // one window while the cavity waits, so it runs three windows behind. No other cavity may
  // fault, and every evaluation meanwhile has the lagging cavity invalid.
  task order_lag();
    gq_record rec = env.load_record(record_name("steady"));
    int lagging = env.stream.cavity_order[n_cav-1];
    int others = all_cav & ~(1 << lagging);
    int first_eval, k;
    if (rec == null) return;
    if (n_cav < 2) begin
      gq_log::error("order_lag needs two cavities");
      return;
    end
    bring_up(rec, all_cav);
    env.wait_evals(4);

    // TWO WINDOWS BEHIND
    env.write(gq_regs::CAV_EN, others);
    env.stream.lag[lagging] = 16;
    env.write(gq_regs::CAV_EN, all_cav);
    env.write(gq_regs::DISARM_CAUSE, 'h3F);
    env.write(gq_regs::IRQ_STATUS, 'h7FF);
    first_eval = env.sb.evals_seen;
    lag_closes = 0;
    lag_synced = 0;
    lag_seen = env.stream.last_accept[lagging];
    k = window_start_after(env.stream.next_k + 32);
    env.stream.dead_from[lagging] = k;
    env.stream.dead_to[lagging] = k + 8;
    follow_lag(lagging, k + 2);
    gq_log::info($sformatf("cavity %0d two windows behind: %0d closes", lagging, lag_closes));
    if (lag_closes < 3) gq_log::error("fewer than three closes two windows behind");

    // THREE WINDOWS BEHIND
    // The cavity closed a window at instant k - 1 and waits. Its source misses the eight
    // samples from instant k on and resumes with the next number it holds.
    env.stream.lag[lagging] = 24;
    follow_lag(lagging, k + 8 + 32 + 2);
    gq_log::info($sformatf("cavity %0d three windows behind: %0d closes in all", lagging, lag_closes
                 ));

    // The source falls silent after a close, so no timer of the waiting cavity runs.
    k = window_start_after(env.stream.next_k + 1);
    env.stream.dead_from[lagging] = k;
    env.stream.dead_to[lagging] = 1 << 30;
    follow_lag(lagging, k + 2);

    // Outcome first as a note of its own, because score mismatches can fill the error log.
    wait_after_decisions();
    begin
      int order, stale, cause, count, faults[8];
      env.read(gq_regs::FAULT_ORDER, order);
      env.read(gq_regs::FAULT_STALE, stale);
      env.read(gq_regs::fault_cause(lagging), cause);
      env.read(gq_regs::EVAL_COUNT, count);
      for (int c = 0; c < n_cav; c++) env.read(gq_regs::fault_cav(c), faults[c]);
      gq_log::info($sformatf(
                   "lagging cavity %0d closed %0d times: FAULT_ORDER %0d (model %0d), FAULT_STALE %0d, FAULT_CAUSE 0x%0x, FAULT_CAV %p, EVAL_COUNT %0d (model %0d)"
                       ,
                   lagging,
                   lag_closes,
                   order,
                   model_value(
                       gq_regs::FAULT_ORDER
                   ),
                   stale,
                   cause,
                   faults,
                   count,
                   gqm_eval_count()
                   ));
    end
    expect_stream_counts(lag_closes, 0, 0, lagging, lag_closes, gq_regs::field("FAULT_CAUSE_ORDER"),
                         "lagging source");
    expect_register(gq_regs::IRQ_STATUS, gq_regs::field("IRQ_STREAM"), gq_regs::field("IRQ_STREAM"),
                    "stream interrupt");
    expect_eval_count("lagging source");
    for (int e = first_eval; e < env.sb.evals_seen; e++) begin
      int valid;
      longint ref_cycle = reference_of(e, valid);
      if ((valid & (1 << lagging)) != 0 || (valid & others) != others)
        gq_log::error($sformatf(
                      "evaluation %0d at %0d: valid windows 0x%02x, expected 0x%02x",
                      e,
                      ref_cycle,
                      valid,
                      others
                      ));
    end
    env.finish();
  endtask

  // Waits for the driver to reach an instant and counts the lagging cavity's closes on the
  // way. Its samples are at least a sample period apart.
  task follow_lag(int c, int until_k);
    longint limit = vif.cycle + longint'(until_k - env.stream.next_k + 16) * 167;
    while (env.stream.next_k < until_k && vif.cycle < limit) begin
      @(negedge vif.clk);
      if (env.stream.last_accept[c] == lag_seen) continue;
      lag_seen = env.stream.last_accept[c];
      if ((env.stream.last_seq[c] & 7) == 7 && lag_synced) lag_closes++;
      if ((env.stream.last_seq[c] & 7) == 0) lag_synced = 1;
    end
    if (env.stream.next_k < until_k) gq_log::error("the stream did not reach its instant");
  endtask

  // TIMING OF AN EVALUATION
  // Latency of the plain evaluation after the next trigger, from MAX_LATENCY cleared after the
  // decisions of the one before.
  task plain_latency(output int latency);
    longint done;
    wait_after_decisions();
    env.write(gq_regs::MAX_LATENCY, 0);
    env.wait_evals(env.sb.evals_seen + 1);
    wait_after_decisions();
    env.apb.read_unchecked(gq_regs::MAX_LATENCY, latency, done);
    latency &= 'hFFFF;
  endtask

  // The tick records are frozen by a backstop trip of cavity 0 and drained. Each one gives the
  // cycle its evaluation ended, from its timestamp and cycle offset, and its largest decision
  // latency. The network is idle at every trigger here, so every evaluation from index from on
  // must end the same number of cycles after the model's trigger reference, with the same
  // latency. A block that took another reference cycle for the special evaluations would
  // end them earlier or later by the difference.
  task check_reference_timing(longint unsigned base, int from, int special[$], string what);
    int capture_trip = env.sb.trips_seen;
    longint unsigned header;
    int oldest, written;
    int plain_end = -1;
    int plain_latency = -1;
    int plain_count = 0;
    int special_seen = 0;
    bit uniform = 1;
    force_backstop_trip(0);
    wait_frozen(4);
    env.memory.expect_drain(base);
    env.write(gq_regs::DMA_ADDR_LO, int'(base[31:0]));
    env.write(gq_regs::DMA_ADDR_HI, int'(base[63:32]));
    env.write(gq_regs::DMA_CTRL, gq_regs::field("DMA_CTRL_START"));
    wait_dma(gq_regs::field("DMA_STATUS_DONE"), 100000);
    check_drain(base, capture_trip, 0);
    header  = env.memory.read64(base);
    oldest  = int'(header[63:48]);
    written = env.sb.evals_seen - ((env.sb.evals_seen - oldest) % 512 + 512) % 512;
    for (int pass = 0; pass < 2; pass++) begin
      for (int e = from; e < written; e++) begin
        int r = e - (written - 512);
        longint unsigned stamp, fields;
        longint tick = -1;
        longint ref_cycle;
        int valid, offset, latency, end_distance;
        bit is_special = 0;
        foreach (special[n]) if (special[n] == e) is_special = 1;
        if (r < 0 || (pass == 0) == is_special) continue;
        stamp  = env.memory.read64(base + 128 + 96 * r);
        fields = env.memory.read64(base + 128 + 96 * r + 8);
        foreach (env.sb.tick_times[t])
        if (env.sb.tick_times[t] == stamp) tick = env.sb.tick_cycles[t];
        ref_cycle = reference_of(e, valid);
        offset = int'(fields[15:0]);
        latency = int'(fields[63:48]);
        if (tick < 0 || offset == 'hFFFF) begin
          gq_log::error($sformatf(
                        "%s: tick record of evaluation %0d has timestamp %016x offset %0d",
                        what,
                        e,
                        stamp,
                        offset
                        ));
          continue;
        end
        end_distance = int'(tick + offset - ref_cycle);
        gq_log::info($sformatf(
                     "%s: evaluation %0d (%s) reference %0d, ended %0d cycles after it, latency %0d"
                         ,
                     what,
                     e,
                     is_special ? "special" : "plain",
                     ref_cycle,
                     end_distance,
                     latency
                     ));
        if (pass == 0) begin
          if (plain_count > 0 && (end_distance != plain_end || latency != plain_latency))
            uniform = 0;
          plain_end = end_distance;
          plain_latency = latency;
          plain_count++;
        end else begin
          special_seen++;
          if (end_distance != plain_end || latency != plain_latency)
            gq_log::error($sformatf(
                          "%s: evaluation %0d ended %0d cycles after the model's reference with latency %0d, plain evaluations %0d and %0d"
                              ,
                          what,
                          e,
                          end_distance,
                          latency,
                          plain_end,
                          plain_latency
                          ));
        end
      end
    end
    if (!uniform || plain_count < 4)
      gq_log::error($sformatf(
                    "%s: %0d plain evaluations%s, so the reference cycle cannot be decided",
                    what,
                    plain_count,
                    uniform ? "" : " with differing timing"
                    ));
    if (special_seen != special.size())
      gq_log::error($sformatf(
                    "%s: %0d of %0d special evaluations drained", what, special_seen, special.size()
                    ));
  endtask

  // CAV_EN RELEASE
  // The last cavity in the driver's order closes its window 120 cycles late, and a CAV_EN
  // write that disables it completes while the others have closed. The trigger reference is
  // the cycle after the write. MAX_LATENCY of the released evaluation must equal that of a
  // plain one, and the drained tick records must show it ending as long after that reference
  // as the plain evaluations after theirs. The write disarms the block, so no network trip
  // can follow from the released decisions.
  task cav_en_release();
    gq_record rec = env.load_record(record_name("steady"));
    longint unsigned base = 64'h0000_0007_0000_0000;
    int late = env.stream.cavity_order[n_cav-1];
    int offsets[2] = '{70, 110};
    int special[$];
    int first, latency, value;
    longint done;
    if (rec == null) return;
    if (n_cav < 2) begin
      gq_log::error("cav_en_release needs two cavities");
      return;
    end
    bring_up(rec, all_cav);
    env.write(gq_regs::PM_CTRL, gq_regs::field("PM_CTRL_CAPTURE"));
    env.write(gq_regs::PM_POST, 0);
    env.wait_evals(4);
    first = env.sb.evals_seen;
    plain_latency(latency);
    gq_log::info($sformatf("plain evaluation latency %0d", latency));
    for (int n = 0; n < 2; n++) begin
      int check;
      plain_latency(check);
      if (check != latency)
        gq_log::error($sformatf("plain evaluation latencies %0d and %0d", latency, check));
    end

    foreach (offsets[n]) begin
      int k = window_start_after(env.stream.next_k + 8) + 7;
      int last_on_time = env.stream.cavity_order[n_cav-2];
      int index, valid;
      longint target, wanted, ref_cycle;
      string what = $sformatf("release %0d cycles after the instant", offsets[n]);
      wait_after_decisions();
      env.write(gq_regs::MAX_LATENCY, 0);
      env.stream.delay_at[8*k+late] = 120;
      env.stream.accepted_at[8*k+last_on_time] = -1;
      target = env.stream.target(k, late);
      wanted = target + offsets[n];

      // The write holds the APB port from its setup on, so it starts shortly before.
      while (vif.cycle < wanted - 40) @(negedge vif.clk);
      write_at(gq_regs::CAV_EN, all_cav & ~(1 << late), wanted, done);
      if (env.stream.accepted_at[8*k+last_on_time] < 0 ||
          env.stream.accepted_at[8*k+last_on_time] + 56 > done)
        gq_log::error($sformatf(
                      "%s: last on-time close in cycle %0d, write completed in %0d",
                      what,
                      env.stream.accepted_at[8*k+last_on_time],
                      done
                      ));
      while (evaluation_from(done) < 0 && vif.cycle < done + 4 * env.TICK) @(negedge vif.clk);
      index = evaluation_from(done);
      ref_cycle = reference_of(index, valid);
      gq_log::info($sformatf(
                   "%s: write completed in %0d, model reference %0d, valid 0x%02x",
                   what,
                   done,
                   ref_cycle,
                   valid
                   ));
      if (ref_cycle != done + 1)
        gq_log::error(
            $sformatf(
            "%s: model trigger reference %0d, the write completed in %0d", what, ref_cycle, done));
      if (valid != (all_cav & ~(1 << late)))
        gq_log::error($sformatf("%s: valid windows 0x%02x", what, valid));
      special.push_back(index);
      wait_after_decisions();
      env.apb.read_unchecked(gq_regs::MAX_LATENCY, value, done);
      if ((value & 'hFFFF) != latency)
        gq_log::error($sformatf(
                      "%s: MAX_LATENCY %0d, plain evaluations %0d", what, value & 'hFFFF, latency));
      env.write(gq_regs::CAV_EN, all_cav);
      env.wait_evals(env.sb.evals_seen + 2);
    end
    env.wait_evals(env.sb.evals_seen + 2);
    wait_after_decisions();
    check_reference_timing(base, first, special, "CAV_EN release");
    env.finish();
  endtask

  // STALLS
  // The staller is a disabled cavity whose closing beat 0 carries the number of window V + 2
  // while V holds the buffer of that parity, so it waits whatever its enable. It is dropped
  // once accepted. The beat is presented after the closes of the cavities before it in the
  // driver's order.
  task stall_setup(int position, output int staller);
    gq_record rec = env.load_record(record_name("steady"));
    staller = env.stream.cavity_order[position];
    if (rec == null) return;
    bring_up(rec, all_cav & ~(1 << staller));
    env.write(gq_regs::PM_CTRL, gq_regs::field("PM_CTRL_CAPTURE"));
    env.write(gq_regs::PM_POST, 0);
    env.wait_evals(4);
  endtask

  // Port waits of the scoreboard and the driver since the marks, against one beat's wait at the
  // slice output. The beat behind it is transferred next and the one after that is presented
  // at once, so that one waits at the port exactly as long. With nothing presented behind the
  // packet, nothing waits at the port.
  function void expect_one_wait(int sb_mark, int waits_mark, longint presented, longint taken,
                                string what, bit followed = 1);
    int waited = followed ? int'(taken - presented) : 0;
    if (env.sb.stall_cycles - sb_mark != waited || env.stream.ready_waits - waits_mark != waited)
      gq_log::error($sformatf(
                    "%s: the beat waited %0d cycles, %0d stall cycles seen, %0d waits in the driver"
                        ,
                    what,
                    waited,
                    env.sb.stall_cycles - sb_mark,
                    env.stream.ready_waits - waits_mark
                    ));
  endfunction

  // The first cycle a beat 0 of the driver stood at the slice output and the cycle it left, as
  // the model finds them from s_axis_tready, or -1 by the limit.
  task slice_wait(int key, longint limit, output longint at_output, output longint left);
    at_output = -1;
    left = -1;
    while (env.stream.taken_at[key] < 0 && vif.cycle < limit) @(negedge vif.clk);
    if (env.stream.taken_at[key] < 0) return;
    forever begin
      left = gqm_slice_exit(env.stream.taken_at[key], at_output);
      if (left >= 0 || vif.cycle >= limit) break;
      @(negedge vif.clk);
    end
  endtask

  // A skew declaration of the late cavity, which follows the staller in the driver's order, so
  // its close of V can only come after the stall. The skew timer alone ends the stall. With
  // place of -1000 the staller follows the others at once, otherwise its beat stands at the slice output
  // place cycles after the cycle of the declaration. Reads complete in the chosen cycles
  // around the declaration.
  task skew_in_stall(int staller, int late, int place, int addr0, int offset0, int addr1,
                     int offset1, ref int specials[$], input string what);
    int k = window_start_after(env.stream.next_k + 8) + 7;
    int first = env.stream.cavity_order[0];
    int key = 8 * k + staller;
    int enabled = all_cav & ~(1 << staller);
    int sb_mark, waits_mark, stale_before, index, valid;
    int values[$];
    int addrs[$];
    longint cycles[$];
    longint t0, declared, presented, taken, ref_cycle, limit;

    wait_after_decisions();
    env.write(gq_regs::DISARM_CAUSE, 'h3F);
    env.write(gq_regs::IRQ_STATUS, 'h7FF);
    env.write(gq_regs::fault_cause(late), 7);
    stale_before = model_value(gq_regs::FAULT_STALE);
    env.stream.seq_at[key] = env.stream.sequence_of(k + 16);
    env.stream.presented_at[key] = -1;
    env.stream.taken_at[key] = -1;
    env.stream.accepted_at[8*k+first] = -1;

    // The first close is accepted in the cycle after its beat 1 is transferred, and a beat
    // presented at the port in cycle n stands at the slice output in n + 1.
    declared = predicted_accept(k, first) + 1 + 192;
    if (place != -1000)
      env.stream.delay_at[key] = int'(declared + place - 1 - env.stream.target(k, staller));
    sb_mark = env.sb.stall_cycles;
    waits_mark = env.stream.ready_waits;
    env.sb.stale_cycles.delete();

    limit = vif.cycle + 4 * env.TICK;
    while (env.stream.accepted_at[8*k+first] < 0 && vif.cycle < limit) @(negedge vif.clk);
    t0 = env.stream.accepted_at[8*k+first];
    if (t0 != predicted_accept(k, first)) begin
      gq_log::error(
          $sformatf(
          "%s: first close of V in cycle %0d, predicted %0d", what, t0, predicted_accept(k, first)
          ));
      return;
    end
    addrs.push_back(addr0);
    addrs.push_back(addr1);
    cycles.push_back(declared + offset0);
    cycles.push_back(declared + offset1);
    reads_at(addrs, cycles, values);
    slice_wait(key, limit, presented, taken);
    while (evaluation_from(t0) < 0 && vif.cycle <= limit) @(negedge vif.clk);
    if (taken < 0 || evaluation_from(t0) < 0) begin
      gq_log::error($sformatf("%s: the staller's beat or the trigger did not come", what));
      return;
    end
    index = evaluation_from(t0);
    ref_cycle = reference_of(index, valid);
    specials.push_back(index);
    gq_log::info($sformatf(
                 "%s: first close %0d, declaration %0d, beat presented %0d, taken %0d, model reference %0d"
                     ,
                 what,
                 t0,
                 declared,
                 presented,
                 taken,
                 ref_cycle
                 ));

    // Declaration against the model, the stall against the rule.
    if (env.sb.stale_cycles.size() != 1 || env.sb.stale_cycles[0] != declared)
      gq_log::error(
          $sformatf(
          "%s: model stale declarations %p, predicted %0d", what, env.sb.stale_cycles, declared));
    if (ref_cycle != declared || valid != (enabled & ~(1 << late)))
      gq_log::error($sformatf("%s: model reference %0d valid 0x%02x", what, ref_cycle, valid));
    if (place != -1000 && presented != declared + place)
      gq_log::error($sformatf(
                    "%s: beat presented in %0d, wanted %0d", what, presented, declared + place));
    if (taken <= declared)
      gq_log::error($sformatf(
                    "%s: the beat was taken in %0d while V still held its buffer", what, taken));
    if (release_after < 0) release_after = taken - declared;
    else if (taken - declared != release_after)
      gq_log::error($sformatf(
                    "%s: beat released %0d cycles after the trigger, earlier %0d",
                    what,
                    taken - declared,
                    release_after
                    ));
    expect_one_wait(sb_mark, waits_mark, presented, taken, what);

    wait_after_decisions();
    expect_register(gq_regs::FAULT_STALE, -1, stale_before + 1, what);
    expect_register(gq_regs::fault_cause(late), -1, gq_regs::field("FAULT_CAUSE_STALE"), what);
    expect_model(gq_regs::fault_cav(late), what);
    expect_model(gq_regs::DISARM_CAUSE, what);
    expect_register(gq_regs::DISARM_CAUSE, gq_regs::field("CAUSE_STREAM"), gq_regs::field(
                    "CAUSE_STREAM"), what);
  endtask

  // SKEW DECLARATION DURING A STALL
  // First the staller's beat follows the on-time closes at once and waits about 180 cycles
  // before the declaration. Then it is presented one cycle before, in, and one cycle after the
  // cycle of the declaration, so the declaration falls in the second cycle of the stall, in
  // its first, and in the cycle before it. The skew timer counts through the stall, so the
  // declaration is SKEW_LIMIT cycles after the first close every time. The drained tick
  // records show the trigger taken in the cycle of the declaration. DISARM_CAUSE is read in
  // the cycle after it and the one after that, around the edge of the event. The counters,
  // FAULT_CAUSE and IRQ_STATUS are read in the cycle of the declaration and two cycles later,
  // because the specification does not fix which of the two edges after it they change at.
  task stall_skew();
    longint unsigned base = 64'h0000_0008_0000_0000;
    int staller, late, first;
    int specials[$];
    int places[3] = '{-1, 0, 1};
    int stale = gq_regs::FAULT_STALE;
    int cause = gq_regs::DISARM_CAUSE;
    if (n_cav < 3) begin
      gq_log::error("stall_skew needs three cavities");
      return;
    end
    stall_setup(n_cav - 2, staller);
    late = env.stream.cavity_order[n_cav-1];
    first = env.sb.evals_seen;
    release_after = -1;
    env.sb.watch_stale = 1;
    env.sb.stale_primed = 0;
    skew_in_stall(staller, late, -1000, stale, 0, cause, 2, specials, "in the stall, FAULT_STALE");
    skew_in_stall(staller, late, -1000, gq_regs::fault_cav(late), 0, stale, 2, specials,
                  "in the stall, FAULT_CAV");
    skew_in_stall(staller, late, -1000, cause, 1, gq_regs::fault_cause(late), 3, specials,
                  "in the stall, DISARM_CAUSE");
    foreach (places[n])
      skew_in_stall(staller, late, places[n], stale, 0, cause, 2, specials, $sformatf(
                    "stall from %0d, FAULT_STALE", places[n]));
    skew_in_stall(staller, late, -1, gq_regs::fault_cav(late), 0, gq_regs::fault_cav(late), 2,
                  specials, "stall from -1, FAULT_CAV");
    skew_in_stall(staller, late, 0, gq_regs::fault_cause(late), 0, gq_regs::fault_cause(late), 2,
                  specials, "stall from 0, FAULT_CAUSE");
    skew_in_stall(staller, late, 1, gq_regs::IRQ_STATUS, 0, gq_regs::IRQ_STATUS, 2, specials,
                  "stall from 1, IRQ_STATUS");
    skew_in_stall(staller, late, 1, cause, 1, stale, 3, specials, "stall from 1, DISARM_CAUSE");
    env.sb.watch_stale = 0;
    expect_stream_counts(0, specials.size(), 0, late, specials.size(), gq_regs::field(
                         "FAULT_CAUSE_STALE"), "after the skew declarations");
    env.wait_evals(env.sb.evals_seen + 2);
    wait_after_decisions();
    check_reference_timing(base, first, specials, "skew declarations");
    env.finish();
  endtask

  // SKEW DECLARATION AT THE EDGES OF A STALL
  // After a pause that lets the network finish, windows V - 2, V - 1 and V go out at the full
  // AXI rate. V - 1 waits for the evaluation of V - 2, so it holds the odd buffer when the staller's closing beat 0, numbered for V + 1,
  // is presented after the on-time closes of V. The beat waits until the network reads V - 1.
  // The late cavity follows the staller. A first burst with SKEW_LIMIT at 2,000 measures the
  // stall. The next bursts set SKEW_LIMIT so that the late cavity is declared stale in the
  // last cycle of the stall and in the cycle the beat is taken. DEADLINE is raised for the
  // bursts, so that the queued evaluations raise no miss.
  task stall_edges();
    int staller, late;
    int last_stall = -1;
    int edges[2] = '{1, 0};
    if (n_cav < 3) begin
      gq_log::error("stall_edges needs three cavities");
      return;
    end
    stall_setup(n_cav - 2, staller);
    late = env.stream.cavity_order[n_cav-1];
    env.sb.watch_stale = 1;
    env.sb.stale_primed = 0;
    edge_burst(staller, late, CATCHUP_SKEW_LIMIT, -1, last_stall, "measuring burst");
    foreach (edges[n])
      edge_burst(staller, late, -1, edges[n], last_stall, $sformatf(
                 "declaration %0d cycles before the beat is taken", edges[n]));
    env.sb.watch_stale = 0;
    wait_after_decisions();
    env.write(gq_regs::SKEW_LIMIT, 192);
    expect_stream_counts(0, 2, 0, late, 2, gq_regs::field("FAULT_CAUSE_STALE"), "after the bursts");
    env.wait_evals(env.sb.evals_seen + 3);
    env.finish();
  endtask

  // With skew of -1 the limit is set from the measured stall so that the declaration falls
  // before_taken cycles before the beat is taken. distance is the beat's acceptance after the
  // first close of V, measured by the first burst.
  task edge_burst(int staller, int late, int skew, int before_taken, inout int distance,
                  input string what);
    int first_window = window_start_after(env.stream.next_k + 8);
    int k = first_window + 23;
    int first = env.stream.cavity_order[0];
    int key = 8 * k + staller;
    int sb_mark, waits_mark, stale_before, index, limit_value;
    int values[$];
    int addrs[$];
    longint cycles[$];
    longint t0, declared, presented, taken, limit;

    wait_after_decisions();
    if (skew < 0) begin
      if (distance < 0) return;
      limit_value = distance - before_taken;
    end else limit_value = skew;
    env.write(gq_regs::SKEW_LIMIT, limit_value);
    env.write(gq_regs::DEADLINE, STALL_DEADLINE);
    env.write(gq_regs::DISARM_CAUSE, 'h3F);
    env.write(gq_regs::fault_cause(late), 7);
    wait_after_decisions();
    scores_off();
    stale_before = model_value(gq_regs::FAULT_STALE);
    env.stream.seq_at[key] = env.stream.sequence_of(k + 8);
    env.stream.presented_at[key] = -1;
    env.stream.taken_at[key] = -1;
    env.stream.accepted_at[8*k+first] = -1;
    env.stream.stall_at[first_window] = 700;
    env.stream.burst_from = first_window;
    env.stream.burst_to = first_window + 24;
    index = env.sb.evals_seen;
    sb_mark = env.sb.stall_cycles;
    waits_mark = env.stream.ready_waits;
    env.sb.stale_cycles.delete();

    // The first close of V is accepted in the cycle after its beat 1 is transferred.
    limit = vif.cycle + 8 * env.TICK;
    while (env.stream.accepted_at[8*k+first] < 0 && vif.cycle < limit) @(negedge vif.clk);
    t0 = env.stream.accepted_at[8*k+first];
    if (t0 >= 0) t0++;
    declared = t0 + limit_value;
    if (t0 < 0) begin
      gq_log::error({what, ": V was not closed"});
      return;
    end
    if (skew < 0) begin
      addrs.push_back(before_taken > 0 ? gq_regs::FAULT_STALE : gq_regs::DISARM_CAUSE);
      addrs.push_back(before_taken > 0 ? gq_regs::DISARM_CAUSE : gq_regs::FAULT_STALE);
      cycles.push_back(declared + 1 - before_taken);
      cycles.push_back(declared + 3 - before_taken);
      reads_at(addrs, cycles, values);
    end
    slice_wait(key, limit, presented, taken);
    gq_log::info($sformatf(
                 "%s: SKEW_LIMIT %0d, first close of V %0d, beat at the slice output %0d, taken %0d (%0d after the first close)"
                     ,
                 what,
                 limit_value,
                 t0,
                 presented,
                 taken,
                 taken - t0
                 ));
    if (presented < 0 || taken <= presented) begin
      gq_log::error({what, ": the staller's beat did not wait"});
      return;
    end
    expect_one_wait(sb_mark, waits_mark, presented, taken, what);
    while (env.stream.next_k < first_window + 32) @(negedge vif.clk);

    if (skew >= 0) begin
      if (env.sb.stale_cycles.size() != 0)
        gq_log::error($sformatf("%s: model stale declarations %p", what, env.sb.stale_cycles));
      if (taken - t0 < 200)
        gq_log::error($sformatf(
                      "%s: the stall ends %0d cycles after the first close, too early for the test",
                      what,
                      taken - t0
                      ));
      distance = int'(taken - t0);
    end else begin
      longint ref_cycle;
      int valid;
      if (presented > declared || (before_taken > 0) != (declared < taken))
        gq_log::error($sformatf(
                      "%s: declaration in %0d, beat presented %0d and taken %0d",
                      what,
                      declared,
                      presented,
                      taken
                      ));
      if (taken - t0 != distance)
        gq_log::error($sformatf(
                      "%s: beat taken %0d cycles after the first close, the measuring burst %0d, so the edge was missed"
                          ,
                      what,
                      taken - t0,
                      distance
                      ));
      if (env.sb.stale_cycles.size() != 1 || env.sb.stale_cycles[0] != declared)
        gq_log::error(
            $sformatf(
            "%s: model stale declarations %p, predicted %0d", what, env.sb.stale_cycles, declared));
      for (int e = index; e < env.sb.evals_seen; e++) begin
        ref_cycle = reference_of(e, valid);
        if (ref_cycle >= t0 && ref_cycle != declared)
          gq_log::error($sformatf("%s: evaluation %0d of V has reference %0d", what, e, ref_cycle));
        if (ref_cycle >= t0) break;
      end
    end

    // Queued evaluations are worked off before scores are read again.
    limit = vif.cycle + 16 * env.TICK;
    do begin
      int count;
      longint done;
      env.apb.read_unchecked(gq_regs::EVAL_COUNT, count, done);
      if (count >= gqm_eval_count()) break;
    end while (vif.cycle < limit);
    wait_after_decisions();
    env.write(gq_regs::DEADLINE, 784);
    env.write(gq_regs::MAX_LATENCY, 0);
    wait_after_decisions();
    scores_on();
    expect_register(gq_regs::FAULT_STALE, -1, stale_before + (skew < 0), what);
    expect_model(gq_regs::FAULT_STALE, what);
    expect_model(gq_regs::DISARM_CAUSE, what);
    expect_eval_count(what);
  endtask

  // MISFRAMED CLOSING BEATS THAT WAIT
  // The staller is last in the driver's order, so V triggers on the last on-time close and
  // holds its buffer until the network reads it. Beats numbered for V + 2 with seq[2:0] = 7
  // follow at once: a well-formed sample of the disabled staller, which sets the release
  // cycle, then a beat 0 with TLAST set, a packet with a cavity index past the build, and a
  // packet whose beat 1 lacks TLAST, each twice. Every one is taken as beat 0 and must wait
  // exactly as long as the well-formed one, and the misframed ones raise their framing fault
  // when accepted. FAULT_FRAME is read in the cycle of the fault and three cycles later, and
  // DISARM_CAUSE on either side of the edge of the event.
  task stall_misframe();
    int staller;
    int frames = 0;
    if (n_cav < 2) begin
      gq_log::error("stall_misframe needs two cavities");
      return;
    end
    stall_setup(n_cav - 1, staller);
    release_after = -1;
    for (int kind = 0; kind < 4; kind++)
      for (int rep = 0; rep < (kind == 0 ? 1 : 2); rep++) begin
        misframed_wait(staller, kind, rep, frames);
      end
    expect_register(gq_regs::MODULE_FAULT, -1, gq_regs::field("MODULE_FAULT_FRAME"),
                    "module fault");
    expect_register(gq_regs::IRQ_STATUS, gq_regs::field("IRQ_STREAM"), gq_regs::field("IRQ_STREAM"),
                    "stream interrupt");
    expect_stream_counts(0, 0, frames, -1, 0, 0, "after the misframed beats");
    env.finish();
  endtask

  task misframed_wait(int staller, int kind, int rep, inout int frames);
    string names[4] = '{
        "well-formed",
        "beat 0 with TLAST",
        "cavity index past the build",
        "beat 1 without TLAST"
    };
    string what = $sformatf("%s, read %0d", names[kind], rep);
    int k = window_start_after(env.stream.next_k + 8) + 7;
    int last_on_time = env.stream.cavity_order[n_cav-2];
    int key = 8 * k + staller;
    int enabled = all_cav & ~(1 << staller);
    int sb_mark, waits_mark, frame_before, index, valid;
    int values[$];
    longint cycles[$];
    longint ref_cycle, presented, taken, fault, limit;

    wait_after_decisions();
    env.write(gq_regs::DISARM_CAUSE, 'h3F);
    frame_before = model_value(gq_regs::FAULT_FRAME);
    env.stream.seq_at[key] = env.stream.sequence_of(k + 16);
    env.stream.presented_at[key] = -1;
    env.stream.taken_at[key] = -1;
    env.stream.accepted_at[8*k+last_on_time] = -1;
    if (kind == 1) env.stream.lone_beat0_at[key] = 1;
    if (kind == 2) env.stream.bad_index_at[key] = 1;
    if (kind == 3) env.stream.open_beat1_at[key] = 1;
    sb_mark = env.sb.stall_cycles;
    waits_mark = env.stream.ready_waits;
    index = -1;

    // A lone beat 0 and a cavity index past the build fault on beat 0, a beat 1 without TLAST on
    // beat 1. The last on-time close is accepted in the cycle after its beat 1 is transferred.
    limit = vif.cycle + 4 * env.TICK;
    while (env.stream.accepted_at[8*k+last_on_time] < 0 && vif.cycle < limit) @(negedge vif.clk);
    ref_cycle = env.stream.accepted_at[8*k+last_on_time] + 1;
    if (kind > 0 && release_after > 0) begin
      int addrs[$];
      fault = ref_cycle + release_after + (kind == 3 ? 1 : 0);
      addrs.push_back(rep == 0 ? gq_regs::FAULT_FRAME : gq_regs::DISARM_CAUSE);
      addrs.push_back(rep == 0 ? gq_regs::DISARM_CAUSE : gq_regs::FAULT_FRAME);
      cycles.push_back(fault + rep);
      cycles.push_back(fault + rep + 2);
      reads_at(addrs, cycles, values);
      if (values[rep] != frame_before + rep || ((values[1-rep] & gq_regs::field(
              "CAUSE_STREAM"
          )) != 0) != (rep == 0))
        gq_log::error($sformatf(
                      "%s: FAULT_FRAME %0d and DISARM_CAUSE 0x%02x around the fault in %0d, FAULT_FRAME %0d before"
                          ,
                      what,
                      values[rep],
                      values[1-rep],
                      fault,
                      frame_before
                      ));
    end
    slice_wait(key, limit, presented, taken);
    while (evaluation_from(ref_cycle) < 0 && vif.cycle < limit) @(negedge vif.clk);
    if (taken < 0 || evaluation_from(ref_cycle) < 0) begin
      gq_log::error({what, ": the staller's beat was not taken"});
      return;
    end
    index = evaluation_from(ref_cycle);
    gq_log::info($sformatf(
                 "%s: V triggered in %0d (model %0d), beat at the slice output %0d, taken %0d",
                 what,
                 ref_cycle,
                 reference_of(
                     index, valid
                 ),
                 presented,
                 taken
                 ));
    if (reference_of(index, valid) != ref_cycle || valid != enabled)
      gq_log::error($sformatf(
                    "%s: model reference %0d valid 0x%02x, last close %0d",
                    what,
                    reference_of(
                        index, valid
                    ),
                    valid,
                    ref_cycle
                    ));
    if (presented != ref_cycle + 1 || taken <= ref_cycle + 1) begin
      gq_log::error($sformatf(
                    "%s: beat presented in %0d and taken in %0d, after the trigger in %0d",
                    what,
                    presented,
                    taken,
                    ref_cycle
                    ));
      return;
    end
    if (kind == 0) release_after = taken - ref_cycle;
    else if (taken - ref_cycle != release_after)
      gq_log::error($sformatf(
                    "%s: taken %0d cycles after the trigger, the well-formed beat %0d",
                    what,
                    taken - ref_cycle,
                    release_after
                    ));
    expect_one_wait(sb_mark, waits_mark, presented, taken, what, kind > 0);
    if (kind > 0) frames++;
    wait_after_decisions();
    expect_register(gq_regs::FAULT_FRAME, -1, frames, what);
    expect_model(gq_regs::FAULT_FRAME, what);
    expect_model(gq_regs::DISARM_CAUSE, what);
    expect_model(gq_regs::DROPPED, what);
  endtask
endclass
