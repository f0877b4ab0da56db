class gq_tests_reenable extends gq_tests_breaks;
  localparam int OUTAGE_WINDOWS = 3;
  localparam int WRITE_GAP = 60;  // cycles from the last close of an instant to a CAV_EN write
  localparam int ARMED_WINDOWS = 8;

  function new(gq_env env);
    super.new(env);
  endfunction

  virtual task run(string name);
    case (name)
      "cav_reenable": cav_reenable();
      default: super.run(name);
    endcase
  endtask

  // CAVITY DISABLED AND ENABLED AGAIN
  // An armed block has one cavity disabled for a few windows while its source keeps streaming,
  // then enabled between evaluations. Twice more the cavity is disabled after the trigger of a
  // window W that it completed, and enabled again while the evaluation of W runs, once before
  // and once after its sample 0 of W + 1. The block then refills, arms with a same-bank swap
  // and runs armed to the end.
  task cav_reenable();
    gq_record rec = env.load_record(record_name("steady"));
    int c = 3 % n_cav;
    bit armed;
    if (rec == null) return;
    if (n_cav < 2) begin
      gq_log::error("cav_reenable needs two cavities");
      return;
    end
    bring_up(rec, all_cav);
    env.wait_refill(all_cav);
    env.arm(armed);
    expect_armed(1, "arming before the disable");

    long_outage(c);
    enable_in_evaluation(c, 0);
    enable_in_evaluation(c, 1);

    // REFILL AND RE-ARM
    env.wait_refill(all_cav);
    wait_after_decisions();
    for (int n = 0; n < n_cav; n++) expect_refill(n, rf, "before re-arming");
    env.arm(armed);
    expect_armed(1, "re-arming with a same-bank swap");
    expect_arm_state("re-arming with a same-bank swap");
    env.wait_evals(env.sb.evals_seen + ARMED_WINDOWS);
    wait_after_decisions();
    expect_armed(1, "armed run");
    expect_model(gq_regs::TRIP_STATUS, "armed run");
    env.finish();
    expect_at_least("evaluations checked", env.sb.evals_checked, 2 * rf);
  endtask

  // OUTAGE OF SEVERAL WINDOWS
  // The disable is a protected write, so it clears the armed flag and sets DISARM_CAUSE.PROT and
  // IRQ_STATUS.DISARM at its edge. It restarts no count. The cavity's samples are then dropped
  // with no fault and counted in DROPPED, so its window of every evaluation from the next one on
  // is incomplete and each of them leaves the count at 0. The enable lands after the decisions
  // of the latest evaluation and after the cavity's sample 0 of the window in progress. It
  // restarts the count, the cavity waits for the next sample 0, and the count reads 0, 1, 2
  // after the next three evaluations.
  task long_outage(int c);
    int other = (c + 1) % n_cav;
    int dropped_before, dropped, index;
    string what;

    // DISABLE
    wait_after_decisions();
    env.write(gq_regs::IRQ_STATUS, 'h7FF);
    env.read(gq_regs::DROPPED, dropped_before);
    index = env.sb.evals_seen;
    env.write(gq_regs::CAV_EN, all_cav & ~(1 << c));
    what = $sformatf("disable of cavity %0d", c);
    expect_armed(0, what);
    expect_register(gq_regs::DISARM_CAUSE, 'h3F, gq_regs::field("CAUSE_PROT"), what);
    expect_register(gq_regs::IRQ_STATUS, gq_regs::field("IRQ_DISARM"), gq_regs::field("IRQ_DISARM"),
                    what);
    expect_refill(c, rf, what);

    // STREAMING WHILE DISABLED
    env.wait_evals(index + OUTAGE_WINDOWS);
    wait_after_decisions();
    what = $sformatf("%0d windows with cavity %0d disabled", OUTAGE_WINDOWS, c);
    for (int e = index; e < index + OUTAGE_WINDOWS; e++) begin
      int valid;
      void'(reference_of(e, valid));
      if (valid[c]) gq_log::error($sformatf("%s: model window of evaluation %0d valid", what, e));
    end
    expect_refill(c, 0, what);
    expect_refill(other, rf, what);
    env.read(gq_regs::DROPPED, dropped);
    gq_log::info($sformatf("%s: DROPPED %0d to %0d", what, dropped_before, dropped));
    if (dropped - dropped_before < 8 * (OUTAGE_WINDOWS - 1))
      gq_log::error($sformatf("%s: DROPPED rose by %0d", what, dropped - dropped_before));
    expect_register(gq_regs::fault_cav(c), -1, 0, what);
    expect_register(gq_regs::fault_cause(c), -1, 0, what);
    expect_register(gq_regs::DISARM_CAUSE, gq_regs::field("CAUSE_STREAM"), 0, what);
    expect_model(gq_regs::TRIP_STATUS, what);

    // ENABLE BETWEEN EVALUATIONS
    env.write(gq_regs::DISARM_CAUSE, 'h3F);
    env.write(gq_regs::IRQ_STATUS, 'h7FF);
    wait_after_decisions();
    index = env.sb.evals_seen;
    env.write(gq_regs::CAV_EN, all_cav);
    what = $sformatf("enable of cavity %0d between evaluations", c);
    expect_register(gq_regs::DISARM_CAUSE, 'h3F, gq_regs::field("CAUSE_PROT"), what);
    expect_model(gq_regs::IRQ_STATUS, what);
    expect_refill(c, 0, what);
    for (int n = 0; n < 3; n++) begin
      env.wait_evals(index + n + 1);
      wait_after_decisions();
      expect_refill(c, n, $sformatf("%s, evaluation %0d after it", what, n + 1));
    end
  endtask

  // ENABLE WHILE AN EVALUATION RUNS
  // The disable completes WRITE_GAP cycles after the last close of window W, so W has triggered
  // with the cavity's window complete and valid. The enable completes while the evaluation of
  // W runs, either before the cavity's sample 0 of W + 1 or WRITE_GAP cycles after the last
  // close of that instant.
  //
  // The Refill section restarts the count at the edge of the enable and increases it at the
  // end of every evaluation whose window was valid. Unlike a fault or a NORM or CAL write, an
  // enable is not a break, so the evaluation of W, which ends after the edge, counts. REFILL
  // therefore reads 0 right after the enable and 1 after W. With the enable before sample 0 the
  // cavity synchronizes on that sample, W + 1 is valid, and the count reads 2 and 3 after W + 1
  // and W + 2. With the enable after it W + 1 is incomplete, and the count reads 0 and 1.
  task enable_in_evaluation(int c, bit before_sample0);
    int last = env.stream.cavity_order[n_cav-1];
    int wanted[3];
    int k, key, index, valid, value, count;
    longint closed, disable_at, enable_at, ref_w, disabled, enabled, done, ended, limit;
    string what;

    if (before_sample0) begin
      what   = "enable before sample 0 of W + 1";
      wanted = '{1, 2, 3};
    end else begin
      what   = "enable after sample 0 of W + 1";
      wanted = '{1, 0, 1};
    end
    wait_after_decisions();
    env.write(gq_regs::DISARM_CAUSE, 'h3F);
    env.write(gq_regs::IRQ_STATUS, 'h7FF);
    k = window_start_after(env.stream.next_k + 1) + 7;
    key = 8 * k + last;
    env.stream.accepted_at[key] = -1;
    closed = accepted_cycle(k, last);
    disable_at = closed + WRITE_GAP;
    enable_at = before_sample0 ? disable_at + 40 : accepted_cycle(k + 1, last) + WRITE_GAP;
    if (before_sample0 && enable_at + 20 > accepted_cycle(k + 1, c))
      gq_log::error($sformatf("%s: no room before sample 0 of W + 1", what));

    // DISABLE AND ENABLE
    while (vif.cycle < disable_at - 40) @(negedge vif.clk);
    write_at(gq_regs::CAV_EN, all_cav & ~(1 << c), disable_at, disabled);
    write_at(gq_regs::CAV_EN, all_cav, enable_at, enabled);
    env.apb.read_unchecked(gq_regs::EVAL_COUNT, count, done);
    env.apb.read_unchecked(gq_regs::refill(c), value, done);

    limit = vif.cycle + 2 * env.TICK;
    ref_w = env.stream.accepted_at[key];
    if (ref_w >= 0) ref_w += port_delay();
    while ((env.sb.evals_seen == 0 || reference_cycle(
        env.sb.evals_seen - 1
    ) < ref_w) && vif.cycle < limit)
      @(negedge vif.clk);
    index = evaluation_at(ref_w);
    void'(reference_of(index, valid));
    gq_log::info($sformatf(
                 "%s: W triggered in %0d, disable in %0d, enable in %0d, EVAL_COUNT %0d, REFILL[%0d] %0d after it"
                     ,
                 what,
                 ref_w,
                 disabled,
                 enabled,
                 count,
                 c,
                 value
                 ));
    if (ref_w < 0 || index < 0) begin
      gq_log::error($sformatf("%s: window W not triggered as sent", what));
      return;
    end
    if (disabled <= ref_w || disabled != disable_at || enabled != enable_at)
      gq_log::error($sformatf("%s: the writes missed their cycles", what));
    if (!valid[c])
      gq_log::error($sformatf("%s: model window of cavity %0d in W not valid", what, c));
    if (count != index)
      gq_log::error($sformatf(
                    "%s: EVAL_COUNT %0d after the enable, so the evaluation of W (%0d) was not running"
                        ,
                    what,
                    count,
                    index
                    ));
    expect_value(c, value, gqm_refill(c), 0, {what, ", right after it"});
    expect_register(gq_regs::DISARM_CAUSE, 'h3F, gq_regs::field("CAUSE_PROT"), what);

    // REFILL AT THE END OF W
    // REFILL reads with a zero mask within DEADLINE of a restart, so this read is held against
    // the rule as well as the model's count.
    end_after(index, ref_w + 2 * env.TICK, ended);
    env.apb.read_unchecked(gq_regs::refill(c), value, done);
    gq_log::info($sformatf(
                 "%s: evaluation of W ended in %0d (latency %0d), REFILL[%0d] %0d in %0d",
                 what,
                 ended,
                 ended - ref_w,
                 c,
                 value,
                 done
                 ));
    if (ended < 0) gq_log::error($sformatf("%s: the evaluation of W did not end", what));
    expect_value(c, value, gqm_refill(c), wanted[0], {what, ", end of W"});

    // LATER EVALUATIONS
    for (int n = 1; n < 3; n++) begin
      env.wait_evals(index + n + 1);
      void'(reference_of(index + n, valid));
      if (valid[c] != (before_sample0 || n > 1))
        gq_log::error($sformatf(
                      "%s: model window of cavity %0d in W + %0d valid %0d", what, c, n, valid[c]));
      wait_after_decisions();
      expect_refill(c, wanted[n], $sformatf("%s, end of W + %0d", what, n));
    end
    expect_register(gq_regs::fault_cav(c), -1, 0, what);
  endtask

  function void expect_value(int c, int value, int model, int wanted, string what);
    if (value != wanted || model != wanted)
      gq_log::error($sformatf(
                    "%s: REFILL[%0d] %0d, model %0d, expected %0d", what, c, value, model, wanted));
  endfunction
endclass
