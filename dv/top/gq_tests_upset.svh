`include "gq_upset.svh"

class gq_tests_upset extends gq_tests_ctrl;
  gq_upset up;

  // SINGLE-BIT ERROR ACCOUNTING, per memory class
  int      flips_planted   [3];
  int      flips_counted   [3];
  int      corrections     [3];
  int      most_per_flip   [3];
  int      longest_find    [3];
  int      classes_running;
  bit      drain_running;

  localparam int FIND_LIMIT = 20 * 1332;  // cycles for a single-bit error to be found and fixed
  localparam int COUNT_LAG = 3;  // cycles from a rewrite to the count of the read before it
  localparam int QUIET_MARGIN = 100;

  function new(gq_env env);
    super.new(env);
    up = new(env);
  endfunction

  virtual task run(string name);
    case (name)
      "seu_sram": seu_sram();
      "seu_voted": seu_voted();
      "seu_layer0": seu_layer0();
      "seu_bank": seu_bank();
      "dbe_deep_history": dbe_deep_history();
      "dbe_bank": dbe_bank();
      "dbe_postmortem": dbe_postmortem();
      "deadline_lost_decision": deadline_lost_decision();
      "seu_tags": seu_tags();
      default: super.run(name);
    endcase
  endtask

  // SCHEDULE POSITION
  // Between the decisions of one evaluation and the trigger of the next, no ring is read or
  // written.
  task wait_between_evaluations();
    forever begin
      longint last = env.sb.last_ref_cycle;
      if (vif.cycle > last + env.sb.deadline + 20 && vif.cycle < last + env.TICK - QUIET_MARGIN)
        break;
      @(negedge vif.clk);
    end
  endtask

  // Close before the next trigger, so that its reads come within one tick of the planting.
  task wait_before_trigger(int margin);
    while (vif.cycle < env.sb.last_ref_cycle + env.TICK - margin ||
           vif.cycle > env.sb.last_ref_cycle + env.TICK - QUIET_MARGIN / 2)
      @(negedge vif.clk);
  endtask

  // Waits until the planted word no longer holds the planted value.
  task wait_rewritten(int kind, int unit, int index, int address, logic [511:0] planted, int ticks);
    logic [511:0] seen;
    longint limit = vif.cycle + longint'(ticks) * env.TICK;
    do begin
      env.wait_cycles(64);
      up.peek(kind, unit, index, address, seen);
    end while (seen == planted && vif.cycle < limit);
    if (seen == planted)
      gq_log::error($sformatf(
                    "word %0d of memory %0d/%0d/%0d not rewritten within %0d ticks",
                    address,
                    kind,
                    unit,
                    index,
                    ticks
                    ));
  endtask

  task expect_counter_at_least(int addr, int wanted, string what);
    int value;
    env.read(addr, value);
    gq_log::info($sformatf("%s reads %0d", what, value));
    if (value < wanted)
      gq_log::error($sformatf("%s reads %0d, at least %0d expected", what, value, wanted));
  endtask

  // Scores of these cavities are unknown to the model, in the evaluation checks and in reads
  // of SCORE alike.
  function void skip_scores(int mask);
    env.sb.score_skip = mask;
    for (int c = 0; c < n_cav; c++) begin
      if (mask[c]) env.sb.read_free[gq_regs::score(c)] = 1;
      else env.sb.read_free.delete(gq_regs::score(c));
    end
  endfunction

  function void free_ecc_reads();
    for (int m = 0; m < 3; m++) env.sb.read_free[up.corr_counter(m)] = 1;
  endfunction

  // SINGLE-BIT ERRORS IN ONE MEMORY CLASS
  // One error of the class is outstanding at a time, and every word is hit at most once, so
  // no word ever holds two. An error is planted between evaluations, away from the next
  // post-mortem slots, so the word must be read or scrubbed before it is rewritten and the
  // counter must rise. The flip is done once the word no longer holds the flipped value.
  task seu_class(int memory_class, int count);
    int kinds[$];
    int unit_list[$];
    int indexes[$];
    int counter = up.corr_counter(memory_class);
    int last_after = -1;
    up.memories(memory_class, kinds, unit_list, indexes);
    for (int n = 0; n < count; n++) begin
      int m = $urandom_range(kinds.size() - 1, 0);
      int kind = kinds[m];
      int unit = unit_list[m];
      int index = indexes[m];
      int depth = up.depth_of(kind, unit, index);
      int address, bitpos, count_before, now, next_slot, status;
      logic [511:0] original, flipped, seen;
      longint planted;

      if (memory_class == gq_upset::MEM_PM) begin
        env.read(gq_regs::PM_STATUS, status);
        next_slot = gq_regs::get("PM_STATUS_NEXT_SLOT", status);
      end
      do begin
        address = $urandom_range(depth - 1, 0);
      end while (up.used.exists(
          up.key(kind, unit, index, address)
      ) || (memory_class == gq_upset::MEM_PM && (address - next_slot + depth) % depth < 8));
      bitpos = $urandom_range(up.width_of(kind, unit) - 1, 0);
      env.read(counter, count_before);
      if (last_after >= 0 && count_before != last_after)
        gq_log::error($sformatf(
                      "memory class %0d: corrected-error counter moved from %0d to %0d with no error planted"
                          ,
                      memory_class,
                      last_after,
                      count_before
                      ));
      if (memory_class == gq_upset::MEM_HIST) wait_between_evaluations();
      else @(negedge vif.clk);
      up.peek(kind, unit, index, address, original);
      up.flip(kind, unit, index, address, bitpos);
      up.used[up.key(kind, unit, index, address)] = 1;
      up.peek(kind, unit, index, address, flipped);
      planted = vif.cycle;
      flips_planted[memory_class]++;
      if (flipped == original) gq_log::error("a planted flip left the word unchanged");

      do begin
        env.wait_cycles(32);
        up.peek(kind, unit, index, address, seen);
      end while (seen == flipped && vif.cycle < planted + FIND_LIMIT);

      // The word was read before it was rewritten, and the count of that read may land up to
      // three cycles after the rewrite.
      env.wait_cycles(COUNT_LAG);
      env.read(counter, now);

      if (seen == flipped) begin
        gq_log::error($sformatf(
                      "single-bit error in memory %0d/%0d/%0d word %0d bit %0d neither fixed nor rewritten within %0d cycles (counter %0d to %0d)"
                          ,
                      kind,
                      unit,
                      index,
                      address,
                      bitpos,
                      FIND_LIMIT,
                      count_before,
                      now
                      ));
      end else if (now == count_before) begin
        gq_log::error($sformatf(
                      "single-bit error in memory %0d/%0d/%0d word %0d bit %0d left the word uncounted"
                          ,
                      kind,
                      unit,
                      index,
                      address,
                      bitpos
                      ));
      end else begin
        flips_counted[memory_class]++;
        corrections[memory_class] += now - count_before;
        if (now - count_before > most_per_flip[memory_class])
          most_per_flip[memory_class] = now - count_before;
      end
      if (vif.cycle - planted > longest_find[memory_class])
        longest_find[memory_class] = int'(vif.cycle - planted);
      last_after = now;

      // A word that no longer holds the flip may be hit again, because only one error is
      // outstanding at a time. The layer-0 slot memories of small builds have two words.
      if (seen != flipped) up.used.delete(up.key(kind, unit, index, address));
      env.wait_cycles($urandom_range(200, 10));
    end
    classes_running--;
  endtask

  task run_background_upset_apb();
    int value;
    int quiet = gq_regs::field(
        "IRQ_STREAM"
    ) | gq_regs::field(
        "IRQ_ECC_UNCORR"
    ) | gq_regs::field(
        "IRQ_DEADLINE"
    ) | gq_regs::field(
        "IRQ_DMA_ERR"
    ) | gq_regs::field(
        "IRQ_FIFO_OVF"
    );
    while (background_apb) begin
      env.write(gq_regs::SCRATCH, $urandom());
      env.read(gq_regs::SCRATCH, value);
      env.write(gq_regs::IRQ_ENABLE, gq_regs::field("IRQ_SWAP") | ($urandom() & quiet));
      env.read(gq_regs::IRQ_ENABLE, value);
      env.wait_cycles($urandom_range(60, 1));
    end
    env.write(gq_regs::IRQ_ENABLE, gq_regs::field("IRQ_SWAP"));
  endtask

  task drain_under_backpressure(longint unsigned base, int capture_trip, int post);
    wait_frozen(post + 24);
    env.memory.aw_ready_percent = 50;
    env.memory.w_ready_percent = 60;
    env.memory.b_delay_max = 300;
    env.memory.stall_per_mille = 4;
    env.memory.stall_min = 150;
    env.memory.stall_max = 700;
    env.memory.exokay_percent = 20;
    env.memory.expect_drain(base);
    env.write(gq_regs::DMA_ADDR_LO, int'(base[31:0]));
    env.write(gq_regs::DMA_ADDR_HI, int'(base[63:32]));
    env.write(gq_regs::DMA_CTRL, gq_regs::field("DMA_CTRL_START"));
    wait_dma(gq_regs::field("DMA_STATUS_DONE"), 900000);
    if (env.memory.bursts != 385 || env.memory.beats != 6160 || env.memory.responses != 385)
      gq_log::error($sformatf(
                    "drain wrote %0d bursts and %0d beats with %0d responses",
                    env.memory.bursts,
                    env.memory.beats,
                    env.memory.responses
                    ));
    check_drain(base, capture_trip, post);
    gq_log::info($sformatf(
                 "drain under backpressure: %0d bursts, longest stalls AW %0d W %0d, longest B wait %0d"
                     ,
                 env.memory.bursts,
                 env.memory.longest_aw_stall,
                 env.memory.longest_w_stall,
                 env.memory.longest_b_wait
                 ));
    drain_running = 0;
  endtask

  // SINGLE-BIT ERRORS IN EVERY MEMORY UNDER LOAD
  // Streaming, scrubbing, background APB writes, a drain under backpressure and rounds of
  // network trips run while the errors are planted. Every decision trips once armed, and a
  // protected write and a clear end each round.
  task seu_sram();
    gq_record rec = env.load_record(record_name("steady"));
    longint unsigned base = 64'h0000_0033_0000_0000;
    int counts[3] = '{60, 120, 60};
    int rounds = 3;
    int offsets[$];
    int values[$];
    int capture_trip;
    int value;
    longint limit;
    bit armed;
    if (rec == null) return;
    all_trip_levels(offsets, values);
    bring_up_with(rec, all_cav, offsets, values);
    env.write(gq_regs::PM_CTRL, gq_regs::field("PM_CTRL_CAPTURE"));
    env.write(gq_regs::PM_POST, 16);
    for (int m = 0; m < 3; m++) env.write(up.corr_counter(m), 0);

    classes_running = 3;
    for (int m = 0; m < 3; m++) begin
      fork
        automatic int memory_class = m;
        seu_class(memory_class, counts[memory_class]);
      join_none
    end
    background_apb = 1;
    fork
      run_background_upset_apb();
    join_none
    env.wait_refill(all_cav);

    // TRIP ROUNDS
    capture_trip = env.sb.trips_seen;
    for (int r = 0; r < rounds; r++) begin
      int trips = env.sb.trips_by_cause[0];
      env.arm(armed);
      expect_armed(1, $sformatf("arming for round %0d", r));
      limit = vif.cycle + 4 * env.TICK;
      while (env.sb.trips_by_cause[0] < trips + n_cav && vif.cycle < limit) @(negedge vif.clk);
      env.wait_cycles(900);
      if (env.sb.trips_by_cause[0] != trips + n_cav)
        gq_log::error($sformatf(
                      "round %0d: model gives %0d network trips, expected %0d",
                      r,
                      env.sb.trips_by_cause[0] - trips,
                      n_cav
                      ));
      if (r == 0) begin
        drain_running = 1;
        fork
          drain_under_backpressure(base, capture_trip, 16);
        join_none
      end
      pop_all_trips(n_cav, gq_regs::field("TRIP_CAUSE_NET"));
      env.write(gq_regs::TRIP_HI, 'h80);
      env.clear_trips(all_cav);
      env.wait_evals(env.sb.evals_seen + 2);
    end

    // END OF THE ERRORS
    limit = vif.cycle + 600 * env.TICK;
    while ((classes_running > 0 || drain_running) && vif.cycle < limit) @(negedge vif.clk);
    if (classes_running > 0 || drain_running)
      gq_log::error("single-bit errors or the drain did not finish within 600 ticks");
    background_apb = 0;
    env.wait_cycles(200);
    for (int m = 0; m < 3; m++) begin
      env.read(up.uncorr_counter(m), value);
      if (value != 0)
        gq_log::error($sformatf("memory class %0d: %0d uncorrectable errors", m, value));
      env.read(up.corr_counter(m), value);
      gq_log::info($sformatf(
                   "ECC class %0d: %0d single-bit errors planted, %0d counted, counter %0d (sum of rises %0d, most for one error %0d), longest until fixed %0d cycles"
                       ,
                   m,
                   flips_planted[m],
                   flips_counted[m],
                   value,
                   corrections[m],
                   most_per_flip[m],
                   longest_find[m]
                   ));
      if (flips_planted[m] != counts[m]) gq_log::error("not every planned error was planted");
    end
    gq_log::info($sformatf("%0d upset requests waited for another in progress", up.turns_waited));
    expect_register(gq_regs::DISARM_CAUSE, gq_regs::field("CAUSE_ECC"), 0, "ECC disarm cause");
    env.finish();
    expect_at_least("network drops measured", env.permits.net_drops, rounds * n_cav);
  endtask

  // SINGLE-BIT ERRORS IN THE WEIGHT BANKS
  // The weight bank class of seu_sram on its own, with arming swaps, network trips and clears
  // while the errors are planted, and no drain.
  task seu_bank();
    gq_record rec = env.load_record(record_name("steady"));
    int count = 60;
    int rounds = 3;
    int offsets[$];
    int values[$];
    int value;
    longint limit;
    bit armed;
    if (rec == null) return;
    all_trip_levels(offsets, values);
    bring_up_with(rec, all_cav, offsets, values);
    env.write(up.corr_counter(gq_upset::MEM_WBANK), 0);

    classes_running = 1;
    fork
      seu_class(gq_upset::MEM_WBANK, count);
    join_none
    env.wait_refill(all_cav);

    // TRIP ROUNDS
    for (int r = 0; r < rounds; r++) begin
      int trips = env.sb.trips_by_cause[0];
      env.arm(armed);
      expect_armed(1, $sformatf("arming for round %0d", r));
      limit = vif.cycle + 4 * env.TICK;
      while (env.sb.trips_by_cause[0] < trips + n_cav && vif.cycle < limit) @(negedge vif.clk);
      env.wait_cycles(900);
      if (env.sb.trips_by_cause[0] != trips + n_cav)
        gq_log::error($sformatf(
                      "round %0d: model gives %0d network trips, expected %0d",
                      r,
                      env.sb.trips_by_cause[0] - trips,
                      n_cav
                      ));
      expect_armed(1, $sformatf("after the trips of round %0d", r));
      pop_all_trips(n_cav, gq_regs::field("TRIP_CAUSE_NET"));
      env.write(gq_regs::TRIP_HI, 'h80);
      env.clear_trips(all_cav);
      env.wait_evals(env.sb.evals_seen + 2);
    end

    // END OF THE ERRORS
    limit = vif.cycle + 600 * env.TICK;
    while (classes_running > 0 && vif.cycle < limit) @(negedge vif.clk);
    if (classes_running > 0) gq_log::error("single-bit errors did not finish within 600 ticks");
    env.wait_cycles(200);
    env.read(up.uncorr_counter(gq_upset::MEM_WBANK), value);
    if (value != 0) gq_log::error($sformatf("%0d uncorrectable weight bank errors", value));
    env.read(up.corr_counter(gq_upset::MEM_WBANK), value);
    gq_log::info($sformatf(
                 "weight banks: %0d single-bit errors planted, %0d counted, counter %0d (most for one error %0d), longest until fixed %0d cycles"
                     ,
                 flips_planted[gq_upset::MEM_WBANK],
                 flips_counted[gq_upset::MEM_WBANK],
                 value,
                 most_per_flip[gq_upset::MEM_WBANK],
                 longest_find[gq_upset::MEM_WBANK]
                 ));
    if (flips_planted[gq_upset::MEM_WBANK] != count)
      gq_log::error("not every planned error was planted");
    expect_register(gq_regs::DISARM_CAUSE, gq_regs::field("CAUSE_ECC"), 0, "ECC disarm cause");
    env.finish();
    expect_at_least("network drops measured", env.permits.net_drops, rounds * n_cav);
  endtask

  // LAYER-0 HISTORY
  // Single-bit errors in the layer-0 ring, planted between evaluations, with every score
  // compared. While the ring is held in flops each error goes to the flop bits, otherwise to
  // the ring's RAM words.
  task seu_layer0();
    gq_record rec = env.load_record(record_name("steady"));
    int planted = 0;
    if (rec == null) return;
    bring_up(rec, all_cav);
    env.wait_evals(8);
    for (int n = 0; n < 40; n++) begin
      wait_between_evaluations();
      if (up.vif.ring0_bits > 0) begin
        up.flip(gq_upset::KIND_RING0, 0, 0, 0, $urandom_range(up.vif.ring0_bits - 1, 0));
      end else begin
        int slot = $urandom_range(1, 0);
        int depth = up.depth_of(gq_upset::KIND_HIST, 0, slot);
        int address;
        do
        address = $urandom_range(depth - 1, 0);
        while (up.used.exists(
            up.key(gq_upset::KIND_HIST, 0, slot, address)
        ));
        up.used[up.key(gq_upset::KIND_HIST, 0, slot, address)] = 1;
        up.flip(gq_upset::KIND_HIST, 0, slot, address, $urandom_range(
                up.width_of(gq_upset::KIND_HIST, 0) - 1, 0));
      end
      planted++;
      env.wait_evals(env.sb.evals_seen + 1);

      // Every layer-0 word is read, and the older slot rewritten, at each evaluation, and the
      // scrubber passes its few words many times a tick, so no flip outlives one evaluation.
      up.used.delete();
    end
    gq_log::info($sformatf(
                 "%0d single-bit errors planted in the layer-0 ring (%s)",
                 planted,
                 up.vif.ring0_bits > 0 ? "flops" : "RAM"
                 ));
    env.finish();
  endtask

  // SINGLE COPIES OF VOTED STATE
  // A pin flop is upset just after the edge, so that the monitor sees the copy differ for one
  // cycle. The other state is upset between edges.
  bit voted_running;
  bit swap_running;
  int voted_upsets[3];
  int sequencer_upsets;
  int release_upsets;
  int ingest_upsets;
  int walk_upsets[4];  // walk bank, walk done, previous bank, walk start
  int walk_upsets_in_swap[4];
  string walk_names[4] = '{"walk bank", "walk done", "previous bank", "walk start"};
  int walk_turn;
  int voted_missed;

  task plant_voted_single();
    int choice = $urandom_range(99, 0);
    int copy = 1 << $urandom_range(2, 0);
    if (choice < 50) begin
      int number = $urandom_range(up.vif.tmr_count - 1, 0);
      int walk_unit;
      logic [511:0] copies;

      // One draw in eight goes to the four walk and bank-change units in turn, and every draw
      // while an arming swap runs, because a uniform draw over all units can leave one of them
      // without an upset during a swap.
      if (swap_running || $urandom_range(7, 0) == 0) number = up.vif.tmr_walk + walk_turn++ % 4;
      else if ($urandom_range(15, 0) == 0) number = up.vif.tmr_release;
      walk_unit = number - up.vif.tmr_walk;

      @(negedge vif.clk);
      up.upset(gq_upset::KIND_TMR, number, 0, $urandom_range(up.vif.tmr_width[number] - 1, 0),
               copy);
      up.peek(gq_upset::KIND_TMR, number, 0, 0, copies);
      if (copies[255:0] == 0) voted_missed++;
      voted_upsets[0]++;
      if (number >= up.vif.tmr_ingest) ingest_upsets++;
      else if (number >= up.vif.tmr_sequencer) sequencer_upsets++;
      if (number == up.vif.tmr_release) release_upsets++;
      if (walk_unit >= 0 && walk_unit < 4) begin
        walk_upsets[walk_unit]++;
        if (swap_running) walk_upsets_in_swap[walk_unit]++;
      end
    end else if (choice < 80 && up.vif.decide_hooks) begin
      @(negedge vif.clk);
      up.upset(gq_upset::KIND_DECIDE, $urandom_range(2, 0), $urandom_range(n_cav - 1, 0),
               $urandom_range(7, 0), copy);
      voted_upsets[1]++;
    end else begin
      int unit = $urandom_range(2, 0);
      @(posedge vif.clk);
      #1;
      if (unit != 0) env.permits.copy_free_until = vif.cycle + 1;
      up.upset(gq_upset::KIND_PERMIT, unit, $urandom_range(n_cav - 1, 0), $urandom_range(2, 0),
               copy);
      voted_upsets[2]++;
    end
  endtask

  task run_voted_upsets();
    while (voted_running) begin
      plant_voted_single();
      env.wait_cycles($urandom_range(200, 5));
    end
  endtask

  task seu_voted();
    gq_record rec = env.load_record(record_name("steady"));
    int offsets[$];
    int values[$];
    int c = 2 % n_cav;
    int value;
    bit armed;
    if (rec == null) return;
    all_trip_levels(offsets, values, 2);
    bring_up_with(rec, all_cav, offsets, values);
    voted_running = 1;
    fork
      run_voted_upsets();
    join_none
    env.wait_refill(all_cav);

    // TRIPS, CLEARS, SWAPS AND DISARMS UNDER UPSETS
    for (int r = 0; r < 2; r++) begin
      int trips = env.sb.trips_by_cause[0];
      longint limit;
      swap_running = 1;
      env.arm(armed);
      swap_running = 0;
      expect_armed(1, $sformatf("arming for round %0d", r));
      limit = vif.cycle + 5 * env.TICK;
      while (env.sb.trips_by_cause[0] < trips + n_cav && vif.cycle < limit) @(negedge vif.clk);
      env.wait_cycles(900);
      if (env.sb.trips_by_cause[0] != trips + n_cav)
        gq_log::error($sformatf(
                      "round %0d: model gives %0d network trips, expected %0d",
                      r,
                      env.sb.trips_by_cause[0] - trips,
                      n_cav
                      ));
      pop_all_trips(n_cav, gq_regs::field("TRIP_CAUSE_NET"));
      env.write(gq_regs::TRIP_HI, 'h80);
      env.clear_trips(all_cav);
      env.wait_evals(env.sb.evals_seen + 2);
    end
    force_backstop_trip(c);
    env.wait_cycles(300);
    env.clear_trips(1 << c);
    pop_all_trips(1, gq_regs::field("TRIP_CAUSE_BACKSTOP"));
    env.write(gq_regs::TRIP_HI, 'h7F);
    env.write(gq_regs::TRIP_LO, 'h7F);
    env.write_digest(env.active_bank, value);
    swap_running = 1;
    env.arm(armed);
    swap_running = 0;
    expect_armed(1, "arming with levels that never trip");
    env.wait_evals(env.sb.evals_seen + 3);
    voted_running = 0;
    env.wait_cycles(250);
    gq_log::info($sformatf(
                 "single-copy upsets: %0d voted registers (%0d in the sequencer, %0d of them of the buffer release, %0d in the ingest), %0d decision copies, %0d permit copies"
                     ,
                 voted_upsets[0],
                 sequencer_upsets,
                 release_upsets,
                 ingest_upsets,
                 voted_upsets[1],
                 voted_upsets[2]
                 ));
    gq_log::info($sformatf(
                 "single-copy upsets: walk bank %0d, walk done %0d, previous bank %0d, walk start %0d"
                     ,
                 walk_upsets[0],
                 walk_upsets[1],
                 walk_upsets[2],
                 walk_upsets[3]
                 ));
    gq_log::info($sformatf(
                 "of these during arming swaps: %0d, %0d, %0d, %0d",
                 walk_upsets_in_swap[0],
                 walk_upsets_in_swap[1],
                 walk_upsets_in_swap[2],
                 walk_upsets_in_swap[3]
                 ));
    if (ingest_upsets == 0) gq_log::error("no upset of a voted ingest register");
    foreach (walk_upsets[k])
      if (walk_upsets_in_swap[k] == 0)
        gq_log::error($sformatf("no upset of the %s during an arming swap", walk_names[k]));
    if (voted_missed != 0)
      gq_log::error($sformatf("%0d voted register upsets left every copy equal", voted_missed));
    if (release_upsets == 0) gq_log::error("no upset of the window-buffer release");
    env.finish();
    expect_armed(1, "armed before the control");
    voted_control(c);
  endtask

  // Two copies of one cavity's trip latch, then of the armed flag, then of the first deadline
  // timer's valid bit. The model is stopped, and the pins and registers are checked here against
  // the rules for a set latch, a clear flag and a timer that runs with no trigger. Assertions are
  // turned off first, because the arm checker rightly flags an armed flag that falls with no
  // disarm event.
  task voted_control(int c);
    int value, pins_high, misses;
    logic [511:0] copies;
    $assertoff;
    env.sb.enter_reset();
    env.permits.paused = 1;
    refill_control();

    if (up.vif.decide_hooks) begin
      @(negedge vif.clk);
      up.upset(gq_upset::KIND_DECIDE, 1, c, 0, 3'b011);
      env.wait_cycles(4);
      pins_high = 0;
      repeat (16) begin
        @(negedge vif.clk);
        if (vif.permit0[c] || vif.permit1[c] || vif.permit2[c]) pins_high++;
      end
      env.apb.read_value(gq_regs::TRIP_STATUS, value);
      if (!value[c] || pins_high != 0)
        gq_log::error($sformatf(
                      "two upset copies of the trip latch of cavity %0d: TRIP_STATUS 0x%02x, permit high in %0d of 16 cycles"
                          ,
                      c,
                      value,
                      pins_high
                      ));
      else
        gq_log::info(
            $sformatf(
            "control: two trip latch copies of cavity %0d set the latch and drop its permit", c));
    end else
      gq_log::info("control of the trip latch left out, the build has no decision copy deposits");

    env.apb.read_value(gq_regs::STATUS, value);
    if ((value & gq_regs::field("STATUS_ARMED")) == 0)
      gq_log::error("the block is not armed before the control of the armed flag");
    @(negedge vif.clk);
    up.upset(gq_upset::KIND_TMR, 0, 0, 0, 3'b011);
    env.wait_cycles(4);
    env.apb.read_value(gq_regs::STATUS, value);
    if ((value & gq_regs::field("STATUS_ARMED")) != 0)
      gq_log::error($sformatf("two upset copies of the armed flag: STATUS 0x%08x still armed", value
                    ));
    else gq_log::info("control: two armed flag copies clear the armed state");
    up.peek(gq_upset::KIND_TMR, 0, 0, 0, copies);
    if (copies[255:0] != 0) gq_log::error("armed flag copies disagree after the control");

    trigger_control();

    // The stream was stopped at the end of the test and every evaluation has ended, so no timer
    // runs and no trigger comes. A late bit is set only with a miss, so while DEADLINE_MISS reads
    // 0 every late bit is clear, and a timer made valid now is late within DEADLINE cycles. The
    // third bit from the top of the unit is the first timer's valid bit.
    env.apb.read_value(gq_regs::DEADLINE_MISS, misses);
    if (misses != 0)
      gq_log::error($sformatf("DEADLINE_MISS reads %0d before the control of the timers", misses));
    @(negedge vif.clk);
    up.upset(gq_upset::KIND_TMR, up.vif.tmr_deadline, 0, up.vif.tmr_width[up.vif.tmr_deadline] - 3,
             3'b011);
    env.wait_cycles(env.sb.deadline + 16);
    env.apb.read_value(gq_regs::DEADLINE_MISS, value);
    if (value == misses)
      gq_log::error(
          $sformatf(
          "two upset copies of a deadline timer's valid bit: DEADLINE_MISS still %0d", value));
    else
      gq_log::info(
          $sformatf(
          "control: two copies of a deadline timer's valid bit raise %0d miss", value - misses));
  endtask

  // Two copies of the ingest's trigger pulse add one evaluation of the last window's slot and
  // mask, with the stream stopped. It runs like any other, so it ends once and on time.
  task trigger_control();
    int unit = up.vif.tmr_ingest + 5;
    int evals, misses, value;

    // The last evaluations of the stream may still run, so the count must first settle.
    value = -1;
    do begin
      evals = value;
      env.wait_cycles(2 * env.sb.deadline);
      env.apb.read_value(gq_regs::EVAL_COUNT, value);
    end while (value != evals);
    env.apb.read_value(gq_regs::DEADLINE_MISS, misses);
    @(negedge vif.clk);
    up.upset(gq_upset::KIND_TMR, unit, 0, up.vif.tmr_width[unit] - 1, 3'b011);
    env.wait_cycles(2 * env.sb.deadline);
    env.apb.read_value(gq_regs::EVAL_COUNT, value);
    if (value != evals + 1)
      gq_log::error($sformatf(
                    "two upset copies of the ingest's trigger pulse: EVAL_COUNT %0d, expected %0d",
                    value,
                    evals + 1
                    ));
    else gq_log::info("control: two copies of the ingest's trigger pulse add one evaluation");
    env.apb.read_value(gq_regs::DEADLINE_MISS, value);
    if (value != misses)
      gq_log::error(
          $sformatf(
          "the evaluation added by the trigger control raised %0d deadline misses", value - misses
          ));
  endtask

  // Two copies of the previous bank make the active bank look changed for one cycle, so every
  // refill count restarts and the active bank stays. The stale fault that follows the end of the
  // stream also restarts the counts, so this comes first and the fault counters must not move.
  task refill_control();
    int status_before, status_after, value, full, cleared, faults_before, faults_after;
    env.apb.read_value(gq_regs::ARM_STATUS, status_before);
    full = 0;
    faults_before = 0;
    for (int k = 0; k < n_cav; k++) begin
      env.apb.read_value(gq_regs::refill(k), value);
      if (value == env.rf) full++;
      env.apb.read_value(gq_regs::fault_cav(k), value);
      faults_before += value;
    end
    if (full != n_cav)
      gq_log::error($sformatf(
                    "%0d of %0d refill counts read %0d before the control of the previous bank",
                    full,
                    n_cav,
                    env.rf
                    ));

    @(negedge vif.clk);
    up.upset(gq_upset::KIND_TMR, up.vif.tmr_walk + 2, 0, 0, 3'b011);
    env.wait_cycles(4);

    cleared = 0;
    faults_after = 0;
    for (int k = 0; k < n_cav; k++) begin
      env.apb.read_value(gq_regs::refill(k), value);
      if (value == 0) cleared++;
      env.apb.read_value(gq_regs::fault_cav(k), value);
      faults_after += value;
    end
    env.apb.read_value(gq_regs::ARM_STATUS, status_after);
    if (faults_after != faults_before)
      gq_log::error($sformatf(
                    "FAULT_CAV counts rose from %0d to %0d during the control of the previous bank",
                    faults_before,
                    faults_after
                    ));
    else if (cleared != n_cav)
      gq_log::error($sformatf(
                    "two upset copies of the previous bank: %0d of %0d refill counts restarted",
                    cleared,
                    n_cav
                    ));
    else if (((status_after ^ status_before) & gq_regs::field("ARM_BANK")) != 0)
      gq_log::error($sformatf(
                    "two upset copies of the previous bank moved the active bank: ARM_STATUS 0x%08x then 0x%08x"
                        ,
                    status_before,
                    status_after
                    ));
    else
      gq_log::info($sformatf(
                   "control: two previous bank copies restart all %0d refill counts", n_cav));
  endtask

  // DOUBLE-BIT ERRORS IN THE DEEPEST RING
  // Evaluation t reads slot t mod 2d as x[t-2d] and slot (t-d) mod 2d as x[t-d], then writes
  // x[t] into slot t mod 2d, so the slot written by evaluation t-1 is not read for d-1 ticks.
  task dbe_deep_history();
    gq_record rec = env.load_record(record_name("steady"));
    string names[3] = '{
        "about to be read as x[t-2d]",
        "about to be read as x[t-d]",
        "reached only by the scrubber"
    };
    int layer = env.n_layers - 1;
    int d = 1 << layer;
    int slots = 2 * d;
    int offsets[$];
    int values[$];
    int armed_at, net_before;
    bit armed;
    if (rec == null) return;
    all_trip_levels(offsets, values, 3);
    bring_up_with(rec, all_cav, offsets, values);
    free_ecc_reads();
    env.wait_refill(all_cav);
    env.arm(armed);
    expect_armed(1, "arming after the refill");
    armed_at   = env.sb.evals_seen;
    net_before = env.sb.trips_by_cause[0];

    for (int k = 0; k < 3; k++) begin
      int c = (k + 1) % n_cav;
      int t, slot, port, address, latency, limit, b0, b1, value;
      logic [511:0] planted;
      env.watch_uncorrectable(gq_upset::MEM_HIST, 1 << c);
      if (k < 2) wait_before_trigger(300);
      else wait_between_evaluations();
      t = env.sb.evals_seen;
      slot = k == 0 ? t % slots : k == 1 ? (t - d + slots) % slots : (t - 1 + slots) % slots;
      port = up.ring_port(layer, c);
      address = up.ring_address(layer, c, slot);
      limit = k < 2 ? 2 * env.TICK : (d - 2) * env.TICK;
      if (k == 0 && t - armed_at > 1)
        gq_log::error("the first error comes too late to show that the persistence count stops");
      b0 = $urandom_range(up.width_of(gq_upset::KIND_HIST, layer) - 1, 0);
      do b1 = $urandom_range(up.width_of(gq_upset::KIND_HIST, layer) - 1, 0); while (b1 == b0);
      skip_scores(env.sb.score_skip | (1 << c));
      up.plant_double(gq_upset::KIND_HIST, layer, port, address, b0, b1, gq_upset::MEM_HIST, 1 << c,
                      limit, latency, planted);
      gq_log::info($sformatf(
                   "DBE deepest ring, word %s: cavity %0d slot %0d, evaluation %0d, flag shown %0d cycles after planting"
                       ,
                   names[k],
                   c,
                   slot,
                   t,
                   latency
                   ));
      if (k < 2 && latency > env.TICK)
        gq_log::error(
            $sformatf(
            "double-bit error flagged %0d cycles after planting, more than one tick", latency));
      if (k == 2 && env.sb.evals_seen >= t - 1 + d)
        gq_log::error("the scrubber did not reach the word before its first read");
      env.wait_cycles(16);
      expect_armed(0, "after a double-bit error");
      expect_register(gq_regs::DISARM_CAUSE, gq_regs::field("CAUSE_ECC"), gq_regs::field("CAUSE_ECC"
                      ), "ECC disarm cause");
      expect_counter_at_least(up.uncorr_counter(gq_upset::MEM_HIST), k + 1, "ECC_UNCORR_HIST");
      env.read(gq_regs::refill(c), value);
      if (value > 2)
        gq_log::error($sformatf("REFILL of cavity %0d is %0d after the error", c, value));
      wait_rewritten(gq_upset::KIND_HIST, layer, port, address, planted, slots + 4);
      env.wait_evals(env.sb.evals_seen + 1);
      env.stop_uncorrectable();
      skip_scores(env.sb.score_skip & ~(1 << c));
      env.write(gq_regs::DISARM_CAUSE, gq_regs::field("CAUSE_ECC"));
    end
    if (env.sb.trips_by_cause[0] != net_before || env.permits.net_drops != 0)
      gq_log::error("a network trip followed the double-bit error");

    // RE-ARMING
    env.arm(armed);
    expect_armed(0, "same-bank swap before the owner's refill");
    expect_register(gq_regs::ARM_STATUS, gq_regs::field("ARM_LAST_REFILL"), 0,
                    "refill check of the swap");
    env.wait_refill(all_cav);
    env.arm(armed);
    expect_armed(1, "same-bank swap after the full refill");
    env.wait_evals(env.sb.evals_seen + 2);
    env.finish();
  endtask

  // DOUBLE-BIT ERRORS IN THE WEIGHT BANKS
  task dbe_bank();
    gq_record rec = env.load_record(record_name("steady"));
    int rows;
    int offsets[$];
    int values[$];
    int row, half, b0, b1, latency, digest, flags, net_before;
    logic [511:0] planted;
    int data[8];
    longint start, found;
    bit armed;
    if (rec == null) return;
    all_trip_levels(offsets, values, 3);
    bring_up_with(rec, all_cav, offsets, values);
    free_ecc_reads();
    rows = gqm_image_rows();

    // INACTIVE BANK, SCRUBBER
    row  = $urandom_range(rows - 1, 0);
    half = $urandom_range(1, 0);
    b0   = $urandom_range(up.vif.bank_width - 1, 0);
    do b1 = $urandom_range(up.vif.bank_width - 1, 0); while (b1 == b0);
    up.plant_double(gq_upset::KIND_WBANK, 0, half, row, b0, b1, gq_upset::MEM_WBANK, 0,
                    20 * env.TICK, latency, planted);
    gq_log::info($sformatf(
                 "DBE inactive bank row %0d word %0d found by the scrubber %0d cycles after planting"
                     ,
                 row,
                 half,
                 latency
                 ));
    env.wait_cycles(16);
    expect_register(gq_regs::DISARM_CAUSE, gq_regs::field("CAUSE_ECC"), gq_regs::field("CAUSE_ECC"),
                    "ECC disarm cause");
    expect_counter_at_least(up.uncorr_counter(gq_upset::MEM_WBANK), 1, "ECC_UNCORR_WBANK");
    env.load_bank(0, env.image);
    env.wait_cycles(3 * env.TICK);
    env.stop_uncorrectable();

    // INACTIVE BANK, DIGEST WALK
    // Both bits are data bits, so the digest over the data as read differs from DIGEST. The
    // model gets the word as the walk reads it. The flags come while the swap is pending, and
    // the environment finds them by reading the counter.
    env.write_digest(0, digest);
    row  = $urandom_range(rows - 1, 0);
    half = $urandom_range(1, 0);
    b0   = $urandom_range(gq_upset::DATA_BITS - 1, 0);
    do b1 = $urandom_range(gq_upset::DATA_BITS - 1, 0); while (b1 == b0);
    env.watch_uncorrectable(gq_upset::MEM_WBANK, 0);
    flags = env.ecc_flags;
    @(negedge vif.clk);
    up.flip(gq_upset::KIND_WBANK, 0, half, row, b0, b1);
    planted = up.vif.word;
    for (int k = 0; k < 8; k++) data[k] = int'(planted[32*k+:32]);
    if (gqm_bank_write(0, row, half, data) != 0)
      gq_log::error("the model refused the planted word");
    start = vif.cycle;
    env.swap(0, armed);
    found = env.ecc_flags > flags ? env.ecc_edges[flags] : -1;
    if (found < 0) gq_log::error("the double-bit error met by the digest walk was not counted");
    else begin
      gq_log::info($sformatf(
                   "DBE target bank row %0d word %0d counted %0d cycles after planting, swap took effect at %0d"
                       ,
                   row,
                   half,
                   found - start,
                   env.sb.last_swap_cycle - start
                   ));
      if (found > env.sb.last_swap_cycle + 16)
        gq_log::error("the double-bit error was flagged only after the walk had finished");
    end
    env.wait_cycles(16);
    expect_register(gq_regs::ARM_STATUS, gq_regs::field("ARM_LAST_DIGEST"), 0,
                    "digest over the data as read");
    expect_register(gq_regs::DISARM_CAUSE, gq_regs::field("CAUSE_ECC") | gq_regs::field("CAUSE_SWAP"
                    ), gq_regs::field("CAUSE_ECC") | gq_regs::field("CAUSE_SWAP"),
                    "ECC and swap causes");
    env.wait_evals(env.sb.evals_seen + 4);

    // REPAIR
    env.swap(1, armed);
    env.write(gq_regs::BANK_ADDR, gq_regs::bank_addr_value(0, row, half));
    for (int k = 0; k < 8; k++) env.write(gq_regs::bank_data(k), env.image.words[2*row+half][k]);
    env.write(gq_regs::BANK_CMD, gq_regs::field("BANK_CMD_WRITE"));
    env.wait_cycles(3 * env.TICK);
    env.write(gq_regs::IRQ_STATUS, 'h7FF);
    env.write(gq_regs::DISARM_CAUSE, 'h3F);
    env.stop_uncorrectable();

    // ACTIVE BANK, LAYER LOAD
    env.wait_refill(all_cav);
    env.arm(armed);
    expect_armed(1, "arming after the refill");
    net_before = env.sb.trips_by_cause[0];
    env.watch_uncorrectable(gq_upset::MEM_WBANK, 0);
    wait_before_trigger(300);
    row  = $urandom_range(rows - 1, 0);
    half = $urandom_range(1, 0);
    b0   = $urandom_range(up.vif.bank_width - 1, 0);
    do b1 = $urandom_range(up.vif.bank_width - 1, 0); while (b1 == b0);
    skip_scores(all_cav);
    up.plant_double(gq_upset::KIND_WBANK, 1, half, row, b0, b1, gq_upset::MEM_WBANK, 0,
                    2 * env.TICK, latency, planted);
    gq_log::info(
        $sformatf(
        "DBE active bank row %0d word %0d flagged %0d cycles after planting", row, half, latency));
    if (latency > env.TICK)
      gq_log::error(
          $sformatf(
          "double-bit error flagged %0d cycles after planting, more than one tick", latency));
    env.wait_cycles(16);
    expect_armed(0, "after a double-bit error in the active bank");
    expect_register(gq_regs::DISARM_CAUSE, gq_regs::field("CAUSE_ECC"), gq_regs::field("CAUSE_ECC"),
                    "ECC disarm cause");
    env.wait_evals(env.sb.evals_seen + 4);
    env.wait_cycles(900);
    if (env.sb.trips_by_cause[0] != net_before || env.permits.net_drops != 0)
      gq_log::error("a network trip followed the double-bit error");
    env.finish();
    env.stop_uncorrectable();
  endtask

  // DOUBLE-BIT ERRORS IN THE POST-MORTEM MEMORIES
  // One word of each memory, in slots the capture does not reach before the freeze. The
  // planted bits lie in fields the model gives exactly (scores in word 0, features in words 1
  // and 2), so the drained records show the data as read.
  task dbe_postmortem();
    gq_record rec = env.load_record(record_name("steady"));
    longint unsigned base = 64'h0000_0044_0000_0000;
    int slot[3];
    int bit_a[3];
    int bit_b[3];
    int status, next_slot, latency, capture_trip;
    logic [511:0] planted;
    if (rec == null) return;
    bring_up(rec, all_cav);
    free_ecc_reads();
    env.write(gq_regs::PM_CTRL, gq_regs::field("PM_CTRL_CAPTURE"));
    env.write(gq_regs::PM_POST, 8);
    env.wait_evals(6);
    env.watch_uncorrectable(gq_upset::MEM_PM, 0);
    env.read(gq_regs::PM_STATUS, status);
    next_slot = gq_regs::get("PM_STATUS_NEXT_SLOT", status);
    for (int w = 0; w < 3; w++) begin
      slot[w]  = (next_slot + 100 + 60 * w) % 512;
      bit_a[w] = w == 0 ? $urandom_range(191, 128) : $urandom_range(255, 0);
      do
      bit_b[w] = w == 0 ? $urandom_range(191, 128) : $urandom_range(255, 0);
      while (bit_b[w] == bit_a[w]);
    end
    up.plant_double(gq_upset::KIND_PM, 0, 0, slot[0], bit_a[0], bit_b[0], gq_upset::MEM_PM, 0,
                    20 * env.TICK, latency, planted);
    gq_log::info($sformatf(
                 "DBE post-mortem word 0 slot %0d found by the scrubber %0d cycles after planting",
                 slot[0],
                 latency
                 ));
    for (int w = 1; w < 3; w++) begin
      @(negedge vif.clk);
      up.flip(gq_upset::KIND_PM, w, 0, slot[w], bit_a[w], bit_b[w]);
    end
    env.wait_cycles(2 * env.TICK);
    expect_register(gq_regs::DISARM_CAUSE, gq_regs::field("CAUSE_ECC"), gq_regs::field("CAUSE_ECC"),
                    "ECC disarm cause");
    expect_counter_at_least(up.uncorr_counter(gq_upset::MEM_PM), 3, "ECC_UNCORR_PM");

    // DRAIN
    capture_trip = env.sb.trips_seen;
    force_backstop_trip(1 % n_cav);
    wait_frozen(16);
    env.memory.expect_drain(base);
    env.write(gq_regs::DMA_ADDR_LO, int'(base[31:0]));
    env.write(gq_regs::DMA_ADDR_HI, int'(base[63:32]));
    env.write(gq_regs::DMA_CTRL, gq_regs::field("DMA_CTRL_START"));
    wait_dma(gq_regs::field("DMA_STATUS_DONE"), 200000);
    check_planted_records(base, slot, bit_a, bit_b);
    env.finish();
    env.stop_uncorrectable();
  endtask

  // Every drained record against the model, with the planted bits flipped and the
  // uncorrectable flags (beat 3 bits 63 to 61) set in the planted slots and clear elsewhere.
  function void check_planted_records(longint unsigned base, int slot[3], int bit_a[3],
                                      int bit_b[3]);
    longint unsigned header = env.memory.read64(base);
    int oldest = int'(header[63:48]);
    int written = env.sb.evals_seen - ((env.sb.evals_seen - oldest) % 512 + 512) % 512;
    int mismatches = 0;
    int flagged = 0;
    for (int r = 0; r < 512; r++) begin
      int index = written - 512 + r;
      int here = (oldest + r) % 512;
      int words[24];
      int mask[24];
      longint unsigned record_base = base + 128 + 96 * r;
      if (index < 0) begin
        for (int k = 0; k < 24; k++) begin
          words[k] = 0;
          mask[k]  = -1;
        end
      end else void'(gqm_tick_record(index, words, mask));
      mask[7] |= 32'hE000_0000;
      for (int w = 0; w < 3; w++) begin
        if (slot[w] != here) continue;
        words[8*w+bit_a[w]/32] ^= 1 << (bit_a[w] % 32);
        words[8*w+bit_b[w]/32] ^= 1 << (bit_b[w] % 32);
        mask[8*w+bit_a[w]/32] |= 1 << (bit_a[w] % 32);
        mask[8*w+bit_b[w]/32] |= 1 << (bit_b[w] % 32);
        words[7] |= 32'h8000_0000 >> w;
        flagged++;
      end
      if (slot[0] != here) words[7] &= ~32'h8000_0000;
      if (slot[1] != here) words[7] &= ~32'h4000_0000;
      if (slot[2] != here) words[7] &= ~32'h2000_0000;
      for (int b = 0; b < 12; b++) begin
        longint unsigned beat = env.memory.read64(record_base + 8 * b);
        longint unsigned expected = {32'(words[2*b+1]), 32'(words[2*b])};
        longint unsigned exact = {32'(mask[2*b+1]), 32'(mask[2*b])};
        if (!env.memory.present(record_base + 8 * b) || ((beat ^ expected) & exact) != 0) begin
          mismatches++;
          if (mismatches <= 8)
            gq_log::error($sformatf(
                          "drained record %0d (slot %0d) beat %0d: %016x, expected %016x under %016x"
                              ,
                          r,
                          here,
                          b,
                          beat,
                          expected,
                          exact
                          ));
        end
      end
    end
    gq_log::info($sformatf(
                 "drained records checked, %0d planted words expected flagged, %0d beats differ",
                 flagged,
                 mismatches
                 ));
    if (flagged != 3) gq_log::error("a planted slot was not among the drained records");
  endfunction
  // WITHHELD DECISIONS
  // One decision of an evaluation is kept from the decision path, and the model is told
  // beforehand. For the last cavity the block is armed with levels at which every decision
  // trips, so that cavity must stay untripped while the others trip. The tag check may see the
  // missing strobe and disarm at once, before the later cavities decide, which the model cannot
  // place, so the second cavity is withheld while disarmed and checked by its SCORE. Each must
  // raise exactly one miss for its evaluation and none in the seven after.
  localparam int AFTER_LATE = 7;

  task deadline_lost_decision();
    gq_record rec = env.load_record(record_name("steady"));
    longint unsigned base = 64'h0000_0041_0000_0000;
    int cavs[2] = '{n_cav - 1, 2 % n_cav};
    int post = AFTER_LATE + 5;
    int offsets[$];
    int values[$];
    int capture_trip;
    if (rec == null) return;
    all_trip_levels(offsets, values);
    bring_up_with(rec, all_cav, offsets, values);
    env.write(gq_regs::PM_POST, post);
    env.wait_refill(all_cav);
    withheld_evaluation(cavs[0], 1);

    // A backstop trip just before the second withheld evaluation starts the capture, which
    // freezes after the evaluations that follow it.
    env.clear_trips(all_cav);
    capture_trip = env.sb.trips_seen;
    env.write(gq_regs::PM_CTRL, gq_regs::field("PM_CTRL_CAPTURE"));
    force_backstop_trip(0);
    withheld_evaluation(cavs[1], 0);
    wait_frozen(post + 24);
    env.memory.expect_drain(base);
    env.write(gq_regs::DMA_ADDR_LO, int'(base[31:0]));
    env.write(gq_regs::DMA_ADDR_HI, int'(base[63:32]));
    env.write(gq_regs::DMA_CTRL, gq_regs::field("DMA_CTRL_START"));
    wait_dma(gq_regs::field("DMA_STATUS_DONE"), 900000);
    check_drain(base, capture_trip, post);
    env.finish();
    queue_control();
  endtask

  task withheld_evaluation(int cav, bit armed_case);
    longint ref_cycle;
    longint features[8];
    int scores[8];
    int previous[8];
    int decided[8];
    int index, valid, flags, value, misses, strobes, withheld, schedule_errors;
    longint limit;
    bit armed;

    if (armed_case) begin
      env.clear_trips(all_cav);
      env.arm(armed);
      if (!armed) gq_log::error($sformatf("not armed before withholding cavity %0d", cav));
    end else begin
      env.write(gq_regs::DISARM_CAUSE, 'h3F);
      wait_between_evaluations();
    end

    // BETWEEN EVALUATIONS
    // The swap took effect at the boundary after the latest evaluation, so the next strobe of
    // the cavity belongs to the next evaluation. The agent tells the bound checkers of the
    // strobe it withholds. The tag check may see the missing strobe against the head's and
    // raise a schedule error, which names no cavity and goes to the model as it is seen.
    index = gqm_eval_count();
    if (index > 0) void'(gqm_eval_decided(index - 1, previous));
    env.read(gq_regs::DEADLINE_MISS, misses);
    env.write(gq_regs::IRQ_ENABLE, gq_regs::field("IRQ_SWAP") | gq_regs::field("IRQ_ECC_UNCORR"));
    strobes = up.vif.withheld_count;
    schedule_errors = 0;
    gqm_withhold(index, cav);
    up.withhold(cav);
    limit = vif.cycle + 3 * env.TICK;
    ref_cycle = limit;
    while (vif.cycle < ref_cycle + env.sb.deadline + 16 && vif.cycle < limit) begin
      @(negedge vif.clk);
      if (gqm_eval_count() > index)
        void'(gqm_eval_get(index, ref_cycle, valid, features, scores, flags));
      if (vif.irq === 1'b1) begin
        env.sb.post_schedule_error(vif.cycle, -1);
        schedule_errors++;
        env.write(gq_regs::IRQ_STATUS, gq_regs::field("IRQ_ECC_UNCORR"));
        env.wait_cycles(2);  // irq follows IRQ_STATUS a cycle later
      end
    end
    env.write(gq_regs::IRQ_ENABLE, gq_regs::field("IRQ_SWAP"));
    if (gqm_eval_count() <= index) gq_log::error($sformatf("evaluation %0d never came", index));
    withheld = gqm_eval_decided(index, decided);
    if (schedule_errors > 0)
      gq_log::info($sformatf(
                   "withholding cavity %0d raised %0d schedule error", cav, schedule_errors));

    // THE HOOK
    if (up.vif.withheld_count != strobes + 1)
      gq_log::error($sformatf("no decision strobe of cavity %0d was withheld", cav));
    else if (up.vif.withheld_cycle <= ref_cycle ||
             up.vif.withheld_cycle > ref_cycle + env.sb.deadline)
      gq_log::error($sformatf(
                    "cavity %0d withheld in cycle %0d, outside evaluation %0d (reference %0d)",
                    cav,
                    up.vif.withheld_cycle,
                    index,
                    ref_cycle
                    ));
    else
      gq_log::info($sformatf(
                   "decision of cavity %0d withheld in cycle %0d, latency %0d of evaluation %0d",
                   cav,
                   up.vif.withheld_cycle,
                   up.vif.withheld_cycle - ref_cycle,
                   index
                   ));
    if (withheld != (1 << cav)) gq_log::error($sformatf("model withheld 0x%02x", withheld));

    // DECISION COPIES
    // Armed, every other cavity tripped on its decision, and the withheld one must not have.
    env.read(gq_regs::TRIP_STATUS, value);
    if (armed_case && (value & all_cav) != (all_cav & ~(1 << cav)))
      gq_log::error($sformatf(
                    "TRIP_STATUS 0x%02x after withholding cavity %0d, expected 0x%02x",
                    value,
                    cav,
                    all_cav & ~(1 << cav)
                    ));
    env.read(gq_regs::score(cav), value);
    if (index > 0 && value[7:0] != previous[cav][7:0])
      gq_log::error($sformatf(
                    "SCORE of cavity %0d reads 0x%02x after its withheld decision, 0x%02x before",
                    cav,
                    value,
                    previous[cav] & 'hFF
                    ));
    if (index > 0 && scores[cav][7:0] == previous[cav][7:0])
      gq_log::info($sformatf(
                   "cavity %0d scored 0x%02x again, so SCORE cannot show the decision was kept out",
                   cav,
                   scores[cav] & 'hFF
                   ));

    // ONE MISS, NONE AFTER
    expect_register(gq_regs::DEADLINE_MISS, -1, misses + 1, "one miss for the withheld decision");
    expect_register(gq_regs::DISARM_CAUSE, gq_regs::field("CAUSE_DEADLINE"), gq_regs::field(
                    "CAUSE_DEADLINE"), "disarm cause of the miss");
    env.wait_evals(index + 2);
    void'(gqm_eval_get(index + 1, ref_cycle, valid, features, scores, flags));
    while (vif.cycle < ref_cycle + env.sb.deadline + 16) @(negedge vif.clk);
    env.wait_evals(index + 1 + AFTER_LATE);
    void'(gqm_eval_get(index + AFTER_LATE, ref_cycle, valid, features, scores, flags));
    while (vif.cycle < ref_cycle + env.sb.deadline + 16) @(negedge vif.clk);
    expect_register(gq_regs::DEADLINE_MISS, -1, misses + 1, $sformatf(
                    "misses in the %0d evaluations after the withheld one", AFTER_LATE));
  endtask

  // TRIGGER QUEUE CONTROL
  // Two copies of the valid bit of the queue's head entry (the top bit of the unit) are upset
  // while a trigger waits in it, so the trigger is lost. The model is stopped and the stream
  // restarted, and the block must raise one miss for the lost trigger and none in the
  // evaluations after it.
  task queue_control();
    int unit = up.vif.tmr_sequencer;
    int valid_bit = up.vif.tmr_width[unit] - 1;
    int misses, value, evals_before, evals_after;
    logic [511:0] word;
    logic [127:0] held;
    longint limit;

    env.sb.enter_reset();
    env.permits.paused = 1;
    env.stream.start(vif.cycle + 20);
    env.wait_cycles(3 * env.TICK);

    // Position 7 of a window is its closing instant, and position 0 comes after it. The head's
    // age counts in every cycle, so only its valid bit tells that a trigger arrived.
    while ((env.stream.seq_base + env.stream.next_k) % 8 != 7) @(negedge vif.clk);
    env.apb.read_value(gq_regs::DEADLINE_MISS, misses);
    env.apb.read_value(gq_regs::EVAL_COUNT, evals_before);
    while ((env.stream.seq_base + env.stream.next_k) % 8 != 0) @(negedge vif.clk);
    limit = vif.cycle + 100;
    do begin
      @(negedge vif.clk);
      up.peek(gq_upset::KIND_TMR, unit, 0, 0, word);
      held = word[383:256];
    end while (!held[valid_bit] && vif.cycle < limit);
    if (!held[valid_bit]) begin
      gq_log::error($sformatf("no trigger waiting by 100 cycles, queue head 0x%0h", held));
      return;
    end
    up.upset(gq_upset::KIND_TMR, unit, 0, valid_bit, 3'b011);
    gq_log::info($sformatf("control: head 0x%0h, two valid copies upset at %0d", held, vif.cycle));

    env.wait_cycles(env.sb.deadline + 100);
    env.apb.read_value(gq_regs::DEADLINE_MISS, value);
    if (value != misses + 1)
      gq_log::error($sformatf(
                    "lost trigger: DEADLINE_MISS rose by %0d, one miss expected", value - misses));
    env.wait_cycles(AFTER_LATE * env.TICK);
    env.apb.read_value(gq_regs::DEADLINE_MISS, value);
    env.apb.read_value(gq_regs::EVAL_COUNT, evals_after);
    if (evals_after - evals_before < AFTER_LATE)
      gq_log::error($sformatf(
                    "%0d evaluations ended after the lost trigger", evals_after - evals_before));
    if (value != misses + 1)
      gq_log::error($sformatf(
                    "lost trigger: %0d misses in all, one expected, after %0d evaluations",
                    value - misses,
                    evals_after - evals_before
                    ));
    else
      gq_log::info($sformatf(
                   "control: the lost trigger raised one miss, none in the %0d evaluations after",
                   evals_after - evals_before
                   ));
  endtask

  // TAG AND VALID UPSETS
  // One control flop of a MAC pass is flipped at a time, in the MAC array, the requantizer and
  // the head in turn, once the flop carries a pass, and every fourth flip goes to one copy of
  // the voted window events or feed control of the history feed instead. A pass flip must raise
  // exactly one schedule error (SCHED_ERR, IRQ_STATUS.ECC_UNCORR, DISARM_CAUSE.ECC) and restart
  // the refill count of at most one cavity, and a feed flip nothing. Every cavity must still get
  // exactly one decision per evaluation. A pass flip may change the data of its pass, except in
  // the head's cavity flops, so the scores of the cavity it hits are left out from then on.
  localparam int TAG_FLIPS = 24;
  localparam int STAGE_FEED = 0;
  localparam int STAGE_HEAD = 3;

  int tag_errors_seen;
  int tag_units[4] = '{6, 8, 5, 8};  // feed group and copy, then the checkers' unit numbers

  task seu_tags();
    gq_record rec = env.load_record(record_name("steady"));
    int sched_err = gq_reg("SCHED_ERR", 0);
    int skipped = 0;
    bit armed;
    if (rec == null) return;
    if (sched_err < 0) begin
      gq_log::error("seu_tags: SCHED_ERR is not in the register header");
      return;
    end
    if (!up.vif.tag_hooks) begin
      gq_log::error("seu_tags: no hooks for the pipeline flops in this build");
      return;
    end
    bring_up(rec, all_cav);
    env.wait_refill(all_cav);
    env.write(gq_regs::IRQ_ENABLE, gq_regs::field("IRQ_SWAP") | gq_regs::field("IRQ_ECC_UNCORR"));
    env.arm(armed);
    if (!armed) gq_log::error("seu_tags: not armed before the first flip");
    for (int n = 0; n < TAG_FLIPS; n++) begin
      int stage = n % 4 == 3 ? STAGE_FEED : 1 + n % 4;
      tag_flip(stage, $urandom_range(tag_units[stage] - 1, 0), $urandom_range(7, 0), sched_err,
               skipped);
    end
    env.write(gq_regs::IRQ_ENABLE, gq_regs::field("IRQ_SWAP"));
    gq_log::info($sformatf(
                 "%0d flips, %0d schedule errors, scores of cavities 0x%02x left out",
                 TAG_FLIPS,
                 tag_errors_seen,
                 skipped
                 ));
    env.finish();
  endtask

  task tag_flip(int stage, int unit, int bitpos, int sched_err, ref int skipped);
    string names[4] = '{"feed", "MAC array", "requantizer", "head"};
    string what = $sformatf("%s unit %0d bit %0d", names[stage], unit, bitpos);
    bit expect_error = stage != STAGE_FEED;
    bit data_kept = stage == STAGE_FEED || (stage == STAGE_HEAD && (unit == 5 || unit == 7));
    longint ref_cycle, flagged, limit, done;
    longint features[8];
    int scores[8];
    int counts[8];
    int refill[8];
    int index, valid, flags, value, errors_before, evals, flips, cav, restarted;
    logic [511:0] word;
    bit was_armed = gqm_armed() != 0;

    env.write(gq_regs::DISARM_CAUSE, 'h3F);
    env.write(gq_regs::IRQ_STATUS, gq_regs::field("IRQ_ECC_UNCORR") | gq_regs::field("IRQ_DISARM"));
    wait_between_evaluations();
    env.read(sched_err, errors_before);
    index = gqm_eval_count();
    foreach (counts[c]) counts[c] = up.vif.decisions[c];
    for (int c = 0; c < n_cav; c++) refill[c] = gqm_refill(c);

    // FLIP
    // A pass flip waits for the next pass, so it is requested at a random point of the
    // evaluation to reach every cavity and layer.
    if (expect_error) begin
      int offset = $urandom_range(520, 20);
      env.wait_evals(index + 1);
      void'(gqm_eval_get(index, ref_cycle, valid, features, scores, flags));
      while (vif.cycle < ref_cycle + offset) @(negedge vif.clk);
    end
    flips = up.vif.tag_flips;
    up.request(0, gq_upset::KIND_TAG, stage, unit, 0, bitpos, -1, 0, word);
    limit = vif.cycle + 2 * env.TICK;
    while (up.vif.tag_flips == flips && vif.cycle < limit) @(negedge vif.clk);
    if (up.vif.tag_flips == flips) begin
      gq_log::error($sformatf("%s: no pass came for the flip", what));
      return;
    end
    flagged = -1;
    limit   = up.vif.tag_cycle + 2 * env.TICK;
    while (vif.cycle < limit) begin
      @(negedge vif.clk);
      if (vif.irq === 1'b1) begin
        flagged = vif.cycle;
        break;
      end
    end

    // SCHEDULE ERROR
    // The cavity the failing check names is found from the refill counts, which the model
    // otherwise predicts exactly, and the error goes to the model once it is known. The model
    // has not seen the restart when these reads complete, so the scoreboard leaves them out.
    if (flagged >= 0) begin
      cav = -1;
      restarted = 0;
      for (int c = 0; c < n_cav; c++) begin
        env.apb.read_unchecked(gq_regs::refill(c), value, done);
        if (value < refill[c] || (value == 0 && refill[c] == 0)) begin
          cav = c;
          restarted++;
        end
      end
      if (restarted > 1)
        gq_log::error($sformatf(
                      "%s: %0d refill counts restarted, at most one expected", what, restarted));
      env.sb.post_schedule_error(vif.cycle, restarted == 1 ? cav : -1);
      tag_errors_seen++;
      if (!data_kept && restarted == 1) begin
        skipped |= 1 << cav;
        skip_scores(skipped);
      end
      env.write(gq_regs::IRQ_STATUS, gq_regs::field("IRQ_ECC_UNCORR"));
      gq_log::info($sformatf(
                   "%s flipped at %0d, interrupt %0d cycles later, cavity %0d named",
                   what,
                   up.vif.tag_cycle,
                   flagged - up.vif.tag_cycle,
                   restarted == 1 ? cav : -1
                   ));
    end
    if (expect_error && flagged < 0)
      gq_log::error($sformatf("%s flipped at %0d raised no interrupt", what, up.vif.tag_cycle));
    if (!expect_error && flagged >= 0)
      gq_log::error($sformatf(
                    "%s: one copy flipped at %0d raised an interrupt", what, up.vif.tag_cycle));

    // OUTCOME
    evals = gqm_eval_count();
    if (evals > index) begin
      void'(gqm_eval_get(evals - 1, ref_cycle, valid, features, scores, flags));
      while (vif.cycle < ref_cycle + env.sb.deadline + 16) @(negedge vif.clk);
    end
    env.wait_evals(gqm_eval_count() + 2);
    wait_between_evaluations();
    evals = gqm_eval_count() - index;
    env.read(sched_err, value);
    value -= errors_before;
    if (value != int'(expect_error))
      gq_log::error($sformatf(
                    "%s: SCHED_ERR rose by %0d, %0d expected", what, value, int'(expect_error)));
    if (expect_error) begin
      value = gq_regs::field("CAUSE_ECC");
      expect_register(gq_regs::DISARM_CAUSE, value, value, {what, ", disarm cause"});
      if (was_armed) expect_armed(0, {what, ", armed flag"});
    end
    for (int c = 0; c < n_cav; c++)
      if (up.vif.decisions[c] - counts[c] != evals)
        gq_log::error($sformatf(
                      "%s: cavity %0d got %0d decisions in %0d evaluations",
                      what,
                      c,
                      up.vif.decisions[c] - counts[c],
                      evals
                      ));
  endtask

endclass
