class gq_tests_review extends gq_tests_cover;

  function new(gq_env env);
    super.new(env);
  endfunction

  virtual task run(string name);
    case (name)
      "fault_refill": fault_refill();
      "swap_edge_event": swap_edge_event();
      "parity_stall": parity_stall();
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
    if (env.stream.frame_fault_at != wanted)
      gq_log::error($sformatf(
                    "%s: framing fault accepted in cycle %0d, wanted %0d",
                    what,
                    env.stream.frame_fault_at,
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

  // A lone beat 0 of the last cavity in the driver's order, accepted in the wanted cycle. The
  // cavity's sample follows it, and it is delayed by 16 to 182 cycles, so that the samples of
  // the other cavities keep their instant and those of the next one are at most 18 cycles late.
  function bit place_frame_fault(longint wanted);
    int c = env.stream.cavity_order[n_cav-1];
    int k = env.stream.next_k + 1;
    while (env.stream.target(k + 1, c) <= wanted - 16) k++;
    if (env.stream.target(k, c) > wanted - 16) begin
      gq_log::error($sformatf("no sample instant before cycle %0d for a framing fault", wanted));
      return 0;
    end
    env.stream.delay_at[8*k+c] = int'(wanted - env.stream.target(k, c));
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
    if (env.stream.frame_fault_at != wanted)
      gq_log::error(
          $sformatf(
          "framing fault accepted in cycle %0d, wanted %0d", env.stream.frame_fault_at, wanted));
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
    int key, key_before;
    longint done, not_ended, ended, accepted, presented, limit;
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
    key_before = 8 * (first + 22) + env.stream.cavity_order[n_cav-1];
    env.stream.burst_from = first;
    env.stream.burst_to = first + 40;
    env.stream.jump_at[first+16] = 24;
    env.stream.accepted_at[key] = -1;
    env.stream.accepted_at[key_before] = -1;

    // END OF THE EVALUATION OF W
    not_ended = vif.cycle;
    ended = -1;
    limit = vif.cycle + 4 * env.TICK;
    while (ended < 0 && vif.cycle < limit) begin
      env.apb.read_unchecked(gq_regs::EVAL_COUNT, value, done);
      if (value > index) ended = done;
      else not_ended = done;
    end
    while (env.stream.accepted_at[key] < 0 && vif.cycle < limit) @(negedge vif.clk);
    accepted  = env.stream.accepted_at[key];

    // At the full rate the beat is presented in the cycle after the sample before it.
    presented = env.stream.accepted_at[key_before] + 1;
    gq_log::info($sformatf(
                 "evaluation of W ended between %0d and %0d, closing beat 0 of W + 5 presented in %0d, its sample accepted in %0d"
                     ,
                 not_ended,
                 ended,
                 presented,
                 accepted
                 ));
    if (ended < 0 || accepted < 0) gq_log::error("the burst did not reach window W + 5");
    else if (presented > not_ended)
      gq_log::error($sformatf(
                    "closing beat 0 of W + 5 presented in %0d, after the evaluation of W was last seen running (%0d), so the test cannot decide"
                        ,
                    presented,
                    not_ended
                    ));
    else if (accepted <= not_ended)
      gq_log::error($sformatf(
                    "closing beat 0 of W + 5 accepted in %0d, while the evaluation of W still ran in %0d"
                        ,
                    accepted,
                    not_ended
                    ));
    if (env.stream.ready_waits == waits_before) gq_log::error("s_axis_tready never held a beat");
    if (env.stream.ready_waits_other != 0)
      gq_log::error($sformatf(
                    "s_axis_tready was low for %0d cycles on beats other than a closing beat 0",
                    env.stream.ready_waits_other
                    ));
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
endclass
