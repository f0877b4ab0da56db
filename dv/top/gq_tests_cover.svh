class gq_tests_cover extends gq_tests_upset;

  function new(gq_env env);
    super.new(env);
  endfunction

  virtual task run(string name);
    case (name)
      "seu_postmortem": seu_postmortem();
      default: super.run(name);
    endcase
  endtask

  // SINGLE-BIT ERRORS IN THE POST-MORTEM MEMORIES
  // Errors go in while tick records are written, while the buffer is frozen and while it
  // drains under backpressure, one outstanding at a time. Each must be counted by the time its
  // word is fixed, and the drain must match the model bit for bit.
  task seu_postmortem();
    gq_record rec = env.load_record(record_name("steady"));
    longint unsigned base = 64'h0000_0055_0000_0000;
    int flips = 45;
    int capture_trip;
    int value;
    longint limit;
    if (rec == null) return;
    bring_up(rec, all_cav);
    env.write(gq_regs::PM_CTRL, gq_regs::field("PM_CTRL_CAPTURE"));
    env.write(gq_regs::PM_POST, 16);
    env.write(up.corr_counter(gq_upset::MEM_PM), 0);
    env.wait_evals(4);

    // ERRORS, CAPTURE AND DRAIN
    classes_running = 1;
    fork
      seu_class(gq_upset::MEM_PM, flips);
    join_none
    env.wait_evals(env.sb.evals_seen + 12);
    capture_trip = env.sb.trips_seen;
    force_backstop_trip(2 % n_cav);
    drain_running = 1;
    drain_under_backpressure(base, capture_trip, 16);
    limit = vif.cycle + 200 * env.TICK;
    while (classes_running > 0 && vif.cycle < limit) @(negedge vif.clk);
    if (classes_running > 0) gq_log::error("single-bit errors did not finish within 200 ticks");

    // COUNTS
    env.wait_cycles(200);
    env.read(up.uncorr_counter(gq_upset::MEM_PM), value);
    if (value != 0) gq_log::error($sformatf("ECC_UNCORR_PM reads %0d", value));
    env.read(up.corr_counter(gq_upset::MEM_PM), value);
    gq_log::info($sformatf(
                 "post-mortem: %0d single-bit errors planted, %0d counted, ECC_CORR_PM %0d, longest until fixed %0d cycles"
                     ,
                 flips_planted[gq_upset::MEM_PM],
                 flips_counted[gq_upset::MEM_PM],
                 value,
                 longest_find[gq_upset::MEM_PM]
                 ));
    if (flips_planted[gq_upset::MEM_PM] != flips)
      gq_log::error("not every planned error was planted");
    if (value < flips) gq_log::error($sformatf("ECC_CORR_PM %0d below %0d errors", value, flips));
    expect_register(gq_regs::DISARM_CAUSE, gq_regs::field("CAUSE_ECC"), 0, "ECC disarm cause");
    env.finish();
  endtask
endclass
