class gq_tests_cover extends gq_tests_upset;

  function new(gq_env env);
    super.new(env);
  endfunction

  virtual task run(string name);
    case (name)
      "seu_postmortem": seu_postmortem();
      "reset_mid_packet": reset_mid_packet();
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

  // RESET IN THE MIDDLE OF A PACKET
  // Reset falls just after the edge that takes beat 0 of a sample, so beat 1 is on the bus in
  // the first cycle of reset. The block must refuse it, take the packet sent in the first cycle
  // after reset as a new one, raise no framing fault and run on against the model.
  task reset_mid_packet();
    gq_record rec = env.load_record(record_name("steady"));
    int holds[$] = '{2, 7, 4};
    if (rec == null) return;
    bring_up(rec, all_cav);
    env.wait_evals(3);
    foreach (holds[n]) begin
      longint limit = vif.cycle + 4 * env.TICK;
      int digest;
      bit armed;
      do
      @(negedge vif.clk);
      while (!(vif.s_axis_tvalid === 1'b1 && vif.s_axis_tready === 1'b1 &&
               vif.s_axis_tlast === 1'b0) && vif.cycle < limit);
      if (vif.cycle >= limit) begin
        gq_log::error("no beat 0 on the bus within four ticks");
        return;
      end
      fork
        begin
          @(posedge vif.clk);
          @(negedge vif.clk);
          if (vif.rst_n !== 1'b0 || vif.s_axis_tvalid !== 1'b1 || vif.s_axis_tlast !== 1'b1)
            gq_log::error($sformatf(
                          "reset %0d: beat 1 not on the bus in the first cycle of reset", n));
          if (vif.s_axis_tready !== 1'b0)
            gq_log::error($sformatf("reset %0d: s_axis_tready high in reset", n));
        end
      join_none
      env.reset(holds[n], 1);

      // RECOVERY
      env.wait_init();
      env.configure(rec, all_cav);
      env.load_bank(1, env.image);
      env.write_digest(1, digest);
      env.swap(1, armed);
      env.clear_trips(all_cav);
      env.wait_evals(env.sb.evals_seen + 4);
      expect_register(gq_regs::FAULT_FRAME, -1, 0, $sformatf("reset %0d: FAULT_FRAME", n));
      expect_register(gq_regs::MODULE_FAULT, -1, 0, $sformatf("reset %0d: MODULE_FAULT", n));
    end
    env.finish();
  endtask
endclass
