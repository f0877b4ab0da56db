class gq_tests_seu_port extends gq_tests_seu_mem;
  localparam int PORT_WAIT = 6;  // access cycles a flip waits for its flag
  localparam int READS = 32;  // bank words read back over the port
  localparam int TARGETS = 8;

  // FLIP TARGETS
  // Port unit, bit and the bit of the same unit that marks the moment the flip matters: the
  // error flag at an acknowledge, the direction while a command runs, every other flag while
  // it is set. The read stages exist only in read commands.
  int target_unit[TARGETS] = '{
      gq_upset::PORT_ISSUED,
      gq_upset::PORT_COMMAND,
      gq_upset::PORT_COMMAND,
      gq_upset::PORT_PEND,
      gq_upset::PORT_ANSWER,
      gq_upset::PORT_ANSWER,
      gq_upset::PORT_ANSWER,
      gq_upset::PORT_ANSWER
  };
  int target_bit[TARGETS] = '{0, 1, 0, 0, 3, 2, 1, 0};
  int target_when[TARGETS] = '{0, 1, 1, 0, 3, 3, 1, 0};
  string target_name[TARGETS] = '{
      "issued",
      "command",
      "direction",
      "request pending",
      "acknowledge",
      "error",
      "read stage 1",
      "read stage 2"
  };

  // RESULTS
  int target_flips[TARGETS];
  int target_hits[TARGETS];  // flips at the moment named above
  int capture_flips[2];
  int capture_hits[2];  // flips with the flag set
  bit port_running;
  bit capture_running;

  function new(gq_env env);
    super.new(env);
  endfunction

  virtual task run(string name);
    case (name)
      "seu_port": seu_port();
      default: super.run(name);
    endcase
  endtask

  function bit copy_bit(logic [511:0] copies, int bitpos);
    return copies[256+bitpos];
  endfunction

  task upset_copy(int which, int bitpos);
    up.upset(gq_upset::KIND_TMR, up.port_unit(which), 0, bitpos, 1 << $urandom_range(2, 0));
  endtask

  // BANK COMMAND UPSETS
  // Every bank command gets one flip, of the next target in turn for its direction, placed in
  // the first of its access cycles where the target's moment holds, or in the last one.
  function bit in_bank_command();
    return vif.psel === 1'b1 && vif.penable === 1'b1 &&
        (int'(vif.paddr) & 'hFFC) == gq_regs::BANK_CMD;
  endfunction

  task flip_in_command(int target);
    logic [511:0] copies;
    bit hit = 0;
    for (int d = 0; d < PORT_WAIT && !hit; d++) begin
      up.peek(gq_upset::KIND_TMR, up.port_unit(target_unit[target]), 0, 0, copies);
      hit = copy_bit(copies, target_when[target]);
      if (!hit && d < PORT_WAIT - 1) @(negedge vif.clk);
    end
    upset_copy(target_unit[target], target_bit[target]);
    target_flips[target]++;
    if (hit) target_hits[target]++;
  endtask

  task run_port_upsets();
    int write_turn = 0;
    int read_turn = 0;
    while (port_running) begin
      @(negedge vif.clk);
      if (!in_bank_command()) continue;
      if ((vif.pwdata & gq_regs::field("BANK_CMD_READ")) != 0)
        flip_in_command(read_turn++ % TARGETS);
      else flip_in_command(write_turn++ % (TARGETS - 2));
      while (in_bank_command()) @(negedge vif.clk);
    end
  endtask

  // CAPTURE UPSETS
  task run_capture_upsets();
    logic [511:0] copies;
    while (capture_running) begin
      int bitpos = $urandom_range(1, 0);
      env.wait_cycles($urandom_range(300, 20));
      up.peek(gq_upset::KIND_TMR, up.port_unit(gq_upset::PORT_CAPTURE), 0, 0, copies);
      upset_copy(gq_upset::PORT_CAPTURE, bitpos);
      capture_flips[bitpos]++;
      if (copy_bit(copies, bitpos)) capture_hits[bitpos]++;
    end
  endtask

  // Every decision trips once armed, so the first armed evaluation trips every cavity. The
  // trips are popped and left latched, and the next ones need a clear, a protected write and
  // another arming swap.
  task arm_with_trips(string what);
    int trips = env.sb.trips_by_cause[0];
    longint limit;
    bit armed;
    env.arm(armed);
    expect_armed(1, what);
    limit = vif.cycle + 5 * env.TICK;
    while (env.sb.trips_by_cause[0] < trips + n_cav && vif.cycle < limit) @(negedge vif.clk);
    env.wait_cycles(900);
    if (env.sb.trips_by_cause[0] != trips + n_cav)
      gq_log::error($sformatf(
                    "%s: model gives %0d network trips, expected %0d",
                    what,
                    env.sb.trips_by_cause[0] - trips,
                    n_cav
                    ));
    pop_all_trips(n_cav, gq_regs::field("TRIP_CAUSE_NET"));
  endtask

  // BANK PORT AND CAPTURE UPSETS
  // The block runs armed on the stream while bank 0 is loaded and read back over the port,
  // with one flag upset in every command. The swaps to bank 0 must then arm as the model says.
  // A network trip is captured and drained under backpressure while the freeze and count flags
  // are upset.
  task seu_port();
    gq_record rec = env.load_record(record_name("steady"));
    longint unsigned base = 64'h0000_0066_0000_0000;
    int rows = gqm_image_rows();
    int offsets[$];
    int values[$];
    int capture_trip;
    int digest;
    int value;
    bit armed;
    if (rec == null) return;
    all_trip_levels(offsets, values, 2);
    bring_up_with(rec, all_cav, offsets, values);
    env.wait_refill(all_cav);
    arm_with_trips("arming on bank 1");

    // BANK 0 OVER THE PORT
    port_running = 1;
    fork
      run_port_upsets();
    join_none
    env.load_bank(0, env.image);
    for (int n = 0; n < READS; n++)
      env.read_bank_word(0, $urandom_range(rows - 1, 0), $urandom_range(1, 0));
    expect_armed(1, "after the commands to bank 0");

    // SWAPS TO IT
    // A bank change never arms, and after the refill a swap to the same bank arms only with
    // the digest of what the port wrote.
    env.write_digest(0, digest);
    env.write(gq_regs::DISARM_CAUSE, 'h3F);
    env.swap(0, armed);
    expect_armed(0, "bank-changing swap to bank 0");
    env.read(gq_regs::CRC_RESULT, value);
    env.wait_refill(all_cav);
    env.write(gq_regs::DIGEST, digest ^ 'h100);
    env.arm(armed);
    expect_armed(0, "swap to bank 0 with a wrong digest");
    env.write_digest(0, digest);
    env.arm(armed);
    expect_armed(1, "swap to bank 0 loaded over the port");
    port_running = 0;
    env.wait_cycles(20);

    // CAPTURE AND DRAIN
    env.write(gq_regs::PM_CTRL, gq_regs::field("PM_CTRL_CAPTURE"));
    env.write(gq_regs::PM_POST, 16);
    capture_running = 1;
    fork
      run_capture_upsets();
    join_none
    env.wait_evals(env.sb.evals_seen + 4);
    env.write(gq_regs::TRIP_HI, 'h80);
    env.clear_trips(all_cav);
    capture_trip = env.sb.trips_seen;
    arm_with_trips("arming for the capture");
    drain_running = 1;
    drain_under_backpressure(base, capture_trip, 16);
    capture_running = 0;
    env.wait_cycles(400);
    env.write(gq_regs::PM_CTRL, gq_regs::field("PM_CTRL_CAPTURE") | gq_regs::field(
              "PM_CTRL_UNFREEZE"));
    expect_armed(1, "after the drain");

    // COUNTS
    foreach (target_flips[t]) begin
      gq_log::info($sformatf(
                   "bank port %s: %0d flips, %0d at its moment",
                   target_name[t],
                   target_flips[t],
                   target_hits[t]
                   ));
      if (target_hits[t] == 0)
        gq_log::error($sformatf("no flip of the bank port %s at its moment", target_name[t]));
    end
    gq_log::info($sformatf(
                 "capture flags: frozen %0d flips (%0d set), counting %0d flips (%0d set)",
                 capture_flips[1],
                 capture_hits[1],
                 capture_flips[0],
                 capture_hits[0]
                 ));
    if (capture_hits[1] == 0 || capture_hits[0] == 0)
      gq_log::error("the freeze or count flag was never upset while set");
    env.finish();
  endtask
endclass
