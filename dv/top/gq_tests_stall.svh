class gq_tests_stall extends gq_tests_seu_single;
  // SKEW_LIMIT that puts the skew declaration of an open window 20 cycles before the bound
  // cycle of a stall starting one cycle after the window opened, and one beyond the bound
  localparam int STUCK_SKEW = 4076;
  localparam int LONG_SKEW = 8000;
  localparam int RELEASE_WAIT = 400;  // cycles after the trigger to find the release
  localparam int STOP_AFTER_BOUND = 100;  // cycles the controller stays away after the bound cycle
  localparam int STALL_LIMIT = 4096;  // GQ_STALL_LIMIT

  int stalls_seen;
  bit staller_enabled;  // the staller is an enabled cavity whose own close of W is renumbered

  function new(gq_env env);
    super.new(env);
  endfunction

  virtual task run(string name);
    case (name)
      "stall_stuck": stall_stuck();
      default: super.run(name);
    endcase
  endtask

  // STALL THAT DOES NOT END
  // Two copies of the history unit's release are upset in the cycle of V's release, so V's
  // buffer stays held. At the closing instant of W = V + 1 a disabled cavity, the staller,
  // follows the first cavity with a closing beat 0 numbered for V + 2. It waits at the slice
  // output, the other cavities' closes of W wait behind it, and W stays open. No evaluation
  // runs to release anything, so only the stall bound ends the stall. In the first stall
  // SKEW_LIMIT lies beyond the bound and the block is armed: it must disarm at the bound,
  // drop W without a trigger, resume the stream and arm again after the refill. In the second
  // the skew declaration of the others triggers W 20 cycles before the bound. Releases free the
  // buffers in trigger order, so W's evaluation would free V's buffer, but it takes its
  // features after the bound, so it releases nothing and must use zeros.
  // Between the two, the controller stops after the staller's beat 0, so that beat waits alone
  // in the slice with s_axis_tready at 1. The bound counts its stall cycles all the same.
  // With fewer than three cavities no disabled cavity is left to stall while another keeps W
  // open, so the last cavity in the driver's order stalls with its own close of W, renumbered
  // for V + 2. With one cavity W then never opens, and no skew declaration can trigger it, so
  // that build runs the first two stalls only.
  task stall_stuck();
    gq_record rec = env.load_record(record_name("steady"));
    int staller, enabled, stalls;
    bit armed;
    if (rec == null) return;
    staller_enabled = n_cav < 3;
    staller = env.stream.cavity_order[staller_position()];
    enabled = enabled_of(staller);
    stalls = n_cav > 1 ? 3 : 2;
    bring_up(rec, enabled);
    env.write(gq_regs::SKEW_LIMIT, LONG_SKEW);
    env.wait_refill(enabled);
    env.arm(armed);
    expect_armed(1, "arming before the first stall");

    stuck_stall(staller, 0, 0, "stall that only the bound ends");
    rearm(enabled, "the bound");

    stuck_stall(staller, 0, 1, "stall behind a lone beat 0");
    rearm(enabled, "the bound behind a lone beat");

    if (n_cav > 1) begin
      env.write(gq_regs::SKEW_LIMIT, STUCK_SKEW);
      stuck_stall(staller, 1, 0, "stall with a skew trigger before the bound");
    end else gq_log::info("one cavity: no skew declaration can trigger W, so no third stall");
    env.wait_evals(env.sb.evals_seen + 4);
    if (stalls_seen != stalls)
      gq_log::error($sformatf("%0d of %0d stalls reached the bound", stalls_seen, stalls));
    env.finish();
  endtask

  // A swap before the refill is refused and one after it arms, each as the model gives it.
  task rearm(int enabled, string after);
    bit armed;
    env.wait_evals(env.sb.evals_seen + 4);
    wait_after_decisions();
    env.arm(armed);
    expect_armed(gqm_armed() != 0, {"swap before the refill after ", after});
    if (gqm_armed() != 0) gq_log::error({"the model armed before the refill after ", after});
    env.wait_refill(enabled);
    wait_after_decisions();
    env.arm(armed);
    expect_armed(gqm_armed() != 0, {"arming after the refill that followed ", after});
    if (gqm_armed() == 0)
      gq_log::error({"the model did not arm after the refill that followed ", after});
  endtask

  // Cavities in the driver's order, the staller at the place given. The order changes just
  // after the driver has moved to a new instant, while it waits for the first cavity, which
  // stays first, so no sample is left out or sent twice.
  task place_staller(int staller, int position);
    int order[$];
    int k = env.stream.next_k;
    while (env.stream.next_k == k) @(negedge vif.clk);
    foreach (env.stream.cavity_order[n])
      if (env.stream.cavity_order[n] != staller) order.push_back(env.stream.cavity_order[n]);
    if (position < order.size()) order.insert(position, staller);
    else order.push_back(staller);
    env.stream.cavity_order = order;
  endtask

  // Two copies of the release register are upset in the cycle in which its voted value is 1
  // after the trigger of the evaluation, so the ingest never sees that release.
  // The release is unit 11 of the sequencer's group in the upset agent, one bit wide.
  task suppress_release(int index);
    int unit = up.vif.tmr_sequencer + 11;
    logic [511:0] word;
    logic [127:0] copy_a, voted;
    longint ref_cycle, limit;
    int valid;
    ref_cycle = reference_of(index, valid);
    if (unit >= up.vif.tmr_count || up.vif.tmr_width[unit] != 1) begin
      gq_log::error($sformatf("upset agent unit %0d is not the one-bit release register", unit));
      return;
    end
    gqm_hold_release(index);
    limit = ref_cycle + RELEASE_WAIT;
    forever begin
      up.peek(gq_upset::KIND_TMR, unit, 0, 0, word);
      copy_a = word[383:256];
      voted  = copy_a ^ (word[127:0] & word[255:128]);
      if (voted[0] || vif.cycle > limit) break;
      @(negedge vif.clk);
    end
    if (!voted[0]) begin
      gq_log::error(
          $sformatf(
          "no release of evaluation %0d (reference %0d) by cycle %0d", index, ref_cycle, limit));
      return;
    end
    up.upset(gq_upset::KIND_TMR, unit, 0, 0, 3'b011);
    gq_log::info($sformatf(
                 "release of evaluation %0d (reference %0d) suppressed in cycle %0d, latency %0d",
                 index,
                 ref_cycle,
                 vif.cycle,
                 vif.cycle - ref_cycle
                 ));
  endtask

  task stuck_stall(int staller, bit skew, bit lone, string what);
    int k0 = window_start_after(env.stream.next_k + 16) + 7;
    int k1 = k0 + 8;
    int index_v, index_w, valid, flags, evals_in_stall;
    int scores[8];
    int stale_before, counts_before[8];
    int values[$];
    int addrs[$];
    longint cycles[$];
    longint features[8];
    longint due, recovery, ref_w, limit, taken, head;
    int ready_low;

    place_staller(staller, staller_position());
    env.stream.seq_at[8*k1+staller] = env.stream.sequence_of(k1 + 8);
    // An enabled staller is the last beat of its instant, so the driver would next present the
    // sample 0 of W + 1, which would resynchronize the cavity just after the recovery, and the
    // late samples it then leaves out would be a gap. The controller stays away past the bound
    // instead.
    if (lone) env.stream.stop_after_beat0_at[8*k1+staller] = 1;
    else if (staller_enabled) env.stream.stall_at[k1+1] = STALL_LIMIT + 200;
    stale_before = model_value(gq_regs::FAULT_STALE);
    for (int c = 0; c < n_cav; c++) counts_before[c] = model_value(gq_regs::fault_cav(c));

    // RELEASE OF V
    while (env.stream.next_k < k0 - 4) @(negedge vif.clk);
    index_v = env.sb.evals_seen;
    env.wait_evals(index_v + 1);
    suppress_release(index_v);

    // BOUND CYCLE
    limit = vif.cycle + 3 * env.TICK;
    while (gqm_bound_due() < 0 && vif.cycle < limit) @(negedge vif.clk);
    due = gqm_bound_due();
    if (due < 0) begin
      gq_log::error({what, ": the stall did not start"});
      return;
    end
    evals_in_stall = gqm_eval_count();
    gq_log::info($sformatf("%s: stalled by cycle %0d, bound cycle due %0d", what, vif.cycle - 1, due
                 ));
    if (skew) begin
      while (vif.cycle < due - 16) @(negedge vif.clk);
      env.write(gq_regs::DISARM_CAUSE, 'h3F);
      addrs  = '{gq_regs::FAULT_STALE, gq_regs::DISARM_CAUSE};
      cycles = '{due + 1, due + 3};
    end else if (lone) begin
      // the other side of the edge from the first stall's reads
      addrs  = '{gq_regs::STATUS, gq_regs::FAULT_STALE, gq_regs::STATUS, gq_regs::DISARM_CAUSE};
      cycles = '{due - 1, due + 1, due + 3, due + 5};
    end else begin
      addrs  = '{gq_regs::STATUS, gq_regs::FAULT_STALE};
      cycles = '{due + 1, due + 3};
    end
    ready_low = 0;
    while (vif.cycle < cycles[0] - 8) begin
      @(negedge vif.clk);
      if (vif.s_axis_tready !== 1'b1) ready_low++;
    end
    reads_at(addrs, cycles, values);
    while (vif.cycle < due + 6) @(negedge vif.clk);
    recovery = gqm_recovery_cycle();
    if (recovery != due)
      gq_log::error($sformatf("%s: model recovery in cycle %0d, due %0d", what, recovery, due));
    else stalls_seen++;
    foreach (values[n])
      gq_log::info($sformatf(
                   "%s: read of 0x%03x in %0d gave 0x%0h", what, addrs[n], cycles[n], values[n]));

    // LONE BEAT 0 TAKEN, CONTROLLER BACK
    // The ready monitor holds s_axis_tready against the model in every cycle, so the count of
    // low cycles is only logged.
    if (lone) begin
      taken = gqm_slice_exit(env.stream.stopped_at, head);
      gq_log::info($sformatf(
                   "%s: beat 0 transferred in %0d, at the output from %0d, taken in %0d, s_axis_tready 0 in %0d cycles before the bound"
                       ,
                   what,
                   env.stream.stopped_at,
                   head,
                   taken,
                   ready_low
                   ));
      if (!env.stream.pause || taken != due + 1)
        gq_log::error(
            $sformatf(
            "%s: not a lone stall (paused %0d, beat 0 taken in %0d)", what, env.stream.pause, taken
            ));
      while (vif.cycle < due + STOP_AFTER_BOUND) @(negedge vif.clk);
      env.stream.pause = 0;
    end

    // W DROPPED OR FLUSHED
    if (!skew && gqm_eval_count() != evals_in_stall)
      gq_log::error($sformatf(
                    "%s: %0d evaluations in the model during the stall",
                    what,
                    gqm_eval_count() - evals_in_stall
                    ));
    if (skew) begin
      index_w = evaluation_from(due - 64);
      ref_w   = reference_of(index_w, valid);
      void'(gqm_eval_get(index_w, ref_w, valid, features, scores, flags));
      gq_log::info($sformatf(
                   "%s: W triggered in %0d, %0d cycles before the bound, valid 0x%02x",
                   what,
                   ref_w,
                   due - ref_w,
                   valid
                   ));
      if (due - ref_w != 20)
        gq_log::error($sformatf(
                      "%s: W triggered %0d cycles before the bound, not 20", what, due - ref_w));
      if (index_w < 0 || ref_w > due || valid != 0 || features[env.stream.cavity_order[0]] != 0)
        gq_log::error($sformatf(
                      "%s: model evaluation %0d of W at %0d, valid 0x%02x, features %016x",
                      what,
                      index_w,
                      ref_w,
                      valid,
                      features[env.stream.cavity_order[0]]
                      ));
    end

    // RESUMED STREAM
    index_w = env.sb.evals_seen;
    env.wait_evals(index_w + 3);
    void'(gqm_eval_get(env.sb.evals_seen - 1, ref_w, valid, features, scores, flags));
    if (valid != enabled_of(staller))
      gq_log::error($sformatf(
                    "%s: evaluation %0d after the recovery has valid windows 0x%02x",
                    what,
                    env.sb.evals_seen - 1,
                    valid
                    ));
    wait_after_decisions();
    gq_log::info($sformatf(
                 "%s: FAULT_STALE %0d to %0d in the model",
                 what,
                 stale_before,
                 model_value(
                     gq_regs::FAULT_STALE
                 )
                 ));
    expect_model(gq_regs::FAULT_STALE, what);
    expect_model(gq_regs::IRQ_STATUS, what);
    expect_model(gq_regs::DISARM_CAUSE, what);
    expect_model(gq_regs::DROPPED, what);
    expect_model(gq_regs::STATUS, what);
    for (int c = 0; c < n_cav; c++) begin
      string cavity = $sformatf("%s, cavity %0d", what, c);
      int enabled = enabled_of(staller);
      if (enabled[c] && model_value(gq_regs::fault_cav(c)) == counts_before[c])
        gq_log::error({cavity, ": no stale fault in the model"});
      expect_model(gq_regs::fault_cav(c), cavity);
      expect_model(gq_regs::fault_cause(c), cavity);
    end
    expect_register(gq_regs::DISARM_CAUSE, gq_regs::field("CAUSE_STREAM"), gq_regs::field(
                    "CAUSE_STREAM"), what);
    env.write(gq_regs::IRQ_STATUS, 'h7FF);
    for (int c = 0; c < n_cav; c++) env.write(gq_regs::fault_cause(c), 7);
  endtask

  function int staller_position();
    return staller_enabled ? n_cav - 1 : 1;
  endfunction

  function int enabled_of(int staller);
    return staller_enabled ? all_cav : all_cav & ~(1 << staller);
  endfunction
endclass
