class gq_tests_ctrl extends gq_tests_feature;
  int key;
  int digest_value;
  gq_apb_step run_steps[$];
  bit port_watch;
  longint port_setups[$];
  longint port_completions[$];

  localparam int STALL_STALE_LIMIT = 240;  // above the 166-cycle sample period
  localparam int STALL_WINDOWS = 6;
  localparam int STALL_DEADLINE = 8000;
  localparam int CATCHUP_SKEW_LIMIT = 2000;  // completion limit 3332, past a two-window pause

  function new(gq_env env);
    super.new(env);
    digest_value = 'h5A00_0000;
  endfunction

  virtual task run(string name);
    key = gq_regs::field("CLEAR_KEY_VALUE");
    case (name)
      "trip_retrip": trip_retrip();
      "clear_auth": clear_auth();
      "policy_trip": policy_trip();
      "disarm_causes": disarm_causes();
      "deadline_miss": deadline_miss();
      "skew_release": skew_release();
      "stream_overrun": stream_overrun();
      "burst_catchup": burst_catchup();
      "trip_fifo": trip_fifo();
      "trip_fifo_full": trip_fifo_full();
      "stale_stall": stale_stall();
      "pm_errors": pm_errors();
      "regs_access": regs_access();
      "stale_midtick": stale_midtick();
      default: super.run(name);
    endcase
  endtask

  // TIMED ACCESS
  // These writes drive the port themselves and hold the master's lock from before the wanted
  // cycle, so no other agent can delay them.
  task drive_write(int addr, int data, output longint done);
    @(posedge vif.clk);
    vif.psel <= 1;
    vif.penable <= 0;
    vif.pwrite <= 1;
    vif.paddr <= 12'(addr);
    vif.pwdata <= data;
    vif.pstrb <= 4'hF;
    @(posedge vif.clk);
    vif.penable <= 1;
    @(negedge vif.clk);
    if (vif.pready !== 1'b1) gq_log::error($sformatf("write to 0x%03x took a wait state", addr));
    done = vif.cycle;
    env.sb.post_write(addr, data, 4'hF, vif.pslverr, vif.cycle);
  endtask

  // A transfer takes a setup and an access cycle, so it starts at the falling edge two cycles
  // before the wanted one.
  task write_at(int addr, int data, longint wanted, output longint done);
    env.apb.lock.get(1);
    @(negedge vif.clk);
    if (vif.cycle > wanted - 2)
      gq_log::error(
          $sformatf(
          "write to 0x%03x wanted in cycle %0d, asked for in cycle %0d", addr, wanted, vif.cycle));
    while (vif.cycle < wanted - 2) @(negedge vif.clk);
    drive_write(addr, data, done);
    @(posedge vif.clk);
    env.apb.idle();
    env.apb.lock.put(1);
  endtask

  // A read completing in the wanted cycle, which the scoreboard holds against the model with
  // no settle time.
  task read_at(int addr, longint wanted, output int value, output longint done);
    env.apb.lock.get(1);
    @(negedge vif.clk);
    if (vif.cycle > wanted - 2)
      gq_log::error(
          $sformatf(
          "read of 0x%03x wanted in cycle %0d, asked for in cycle %0d", addr, wanted, vif.cycle));
    while (vif.cycle < wanted - 2) @(negedge vif.clk);
    @(posedge vif.clk);
    vif.psel <= 1;
    vif.penable <= 0;
    vif.pwrite <= 0;
    vif.paddr <= 12'(addr);
    vif.pstrb <= 0;
    @(posedge vif.clk);
    vif.penable <= 1;
    @(negedge vif.clk);
    if (vif.pready !== 1'b1) gq_log::error($sformatf("read of 0x%03x took a wait state", addr));
    done = vif.cycle;
    value = vif.prdata;
    env.sb.strict_read[done] = 1;
    env.sb.post_read(addr, value, vif.pslverr, done);
    @(posedge vif.clk);
    env.apb.idle();
    env.apb.lock.put(1);
  endtask

  // Two writes, the second completing gap cycles after the first. A gap of 2 is back to back,
  // which the shared master never issues because it idles a cycle between transfers.
  task write_pair(int addr1, int data1, int addr2, int data2, int gap, output longint first,
                  output longint second);
    env.apb.lock.get(1);
    drive_write(addr1, data1, first);
    repeat (gap - 2) begin
      @(posedge vif.clk);
      env.apb.idle();
    end
    drive_write(addr2, data2, second);
    @(posedge vif.clk);
    env.apb.idle();
    env.apb.lock.put(1);
  endtask

  // Writes with the given distances from each one to the next, the first one after a gap of 0.
  task write_sequence(int addrs[$], int datas[$], int gaps[$], output longint dones[$]);
    env.apb.lock.get(1);
    dones.delete();
    foreach (addrs[n]) begin
      longint done;
      if (n > 0)
        repeat (gaps[n] - 2) begin
          @(posedge vif.clk);
          env.apb.idle();
        end
      drive_write(addrs[n], datas[n], done);
      dones.push_back(done);
    end
    @(posedge vif.clk);
    env.apb.idle();
    env.apb.lock.put(1);
  endtask

  task write_now(int addr, int data, output longint done);
    int rdata;
    bit error, aborted;
    env.apb.transfer(1, addr, data, 4'hF, rdata, error, done, aborted);
  endtask

  task write_strobe(int addr, int data, bit [3:0] strb, output bit error);
    int rdata;
    bit aborted;
    longint done;
    env.apb.transfer(1, addr, data, strb, rdata, error, done, aborted);
  endtask

  task read_error(int addr, output int data, output bit error);
    longint done;
    env.apb.read(addr, data, error, done);
  endtask

  // RECORDS
  // Pops the oldest record and holds its cavity, cause, armed flag and digest against the
  // model's record. env.pop_trip has the scoreboard compare every word as well.
  task pop_expect(string what);
    int rec[5];
    int expected[5];
    longint cycle;
    env.wait_cycles(2);
    if (env.sb.fifo_trips.size() == 0) begin
      gq_log::error($sformatf("%s: the model holds no record to pop", what));
      return;
    end
    void'(gqm_trip_get(env.sb.fifo_trips[0], expected, cycle));
    env.pop_trip(rec);
    if ((rec[0] & 'h1FF) != (expected[0] & 'h1FF) || rec[1] != expected[1])
      gq_log::error($sformatf(
                    "%s: record 0x%08x digest 0x%08x, model 0x%08x digest 0x%08x",
                    what,
                    rec[0],
                    rec[1],
                    expected[0],
                    expected[1]
                    ));
    env.wait_cycles(2);
  endtask

  // The model pushes a record at the edge after its trip cycle, so it waits a few cycles
  // before it looks at the FIFO.
  task drain_records(string what);
    env.wait_cycles(4);
    while (env.sb.fifo_trips.size() > 0) pop_expect(what);
    expect_register(gq_regs::TRIP_FIFO_STAT, 'h1F, 0, {what, ", FIFO after popping"});
  endtask

  // Every enabled cavity latched with cause POLICY, and the policy off again.
  task trip_by_policy(string what);
    env.write(gq_regs::POLICY, gq_regs::field("POLICY_DROP"));
    env.write(gq_regs::POLICY, 0);
    drain_records(what);
  endtask

  task expect_trips(int wanted, string what);
    expect_register(gq_regs::TRIP_STATUS, all_cav, wanted, what);
  endtask

  // A clear whose mask write completes a distance after the acceptance of the cavity's next
  // sample, with BS_PR set to level before that sample.
  task clear_near_sample(int c, int level, int distance, output longint sample);
    longint keyed, cleared;
    longint limit;
    int k;
    wait_between_samples(c);
    env.write(gq_regs::bs_pr(c), level);
    k = env.stream.next_k;
    sample = predicted_accept(k, c) + 1;  // taken from the input slice a cycle later
    env.stream.accepted_at[8*k+c] = -1;
    write_at(gq_regs::CLEAR_KEY, key, sample + distance - 20, keyed);
    write_at(gq_regs::CLEAR_MASK, 1 << c, sample + distance, cleared);
    limit = vif.cycle + env.TICK;
    while (env.stream.accepted_at[8*k+c] < 0 && vif.cycle < limit) @(negedge vif.clk);
    if (env.stream.accepted_at[8*k+c] + 1 != sample || cleared != sample + distance)
      gq_log::error($sformatf(
                    "cavity %0d: sample accepted in %0d and clear in %0d, wanted %0d and %0d",
                    c,
                    env.stream.accepted_at[8*k+c] + 1,
                    cleared,
                    sample,
                    sample + distance
                    ));
  endtask

  // Beat 1 of cavity c in instant k, for a back-to-back schedule in the driver's cavity order.
  function longint predicted_accept(int k, int c);
    int position = 0;
    foreach (env.stream.cavity_order[n]) if (env.stream.cavity_order[n] == c) position = n;
    return env.stream.target(k, c) + 2 * position + 1;
  endfunction

  function int window_start_after(int k);
    while ((env.stream.seq_base + k) % 8 != 0) k++;
    return k;
  endfunction

  // The model's evaluations are checked by the scoreboard after their deadline, which a
  // controller above 2 MS/s does not leave room for. Entries queued meanwhile are dropped.
  task scores_off();
    env.sb.score_checks = 0;
  endtask

  task scores_on();
    env.sb.check_index.delete();
    env.sb.check_due.delete();
    env.sb.score_checks = 1;
  endtask

  // Waits until the latest evaluation has decided, whatever DEADLINE is, and the next trigger
  // is still some 400 cycles away.
  task wait_after_decisions();
    longint ref_cycle;
    longint features[8];
    int scores[8];
    int valid, flags;
    void'(gqm_eval_get(env.sb.evals_seen - 1, ref_cycle, valid, features, scores, flags));
    while (vif.cycle < ref_cycle + 900) @(negedge vif.clk);
  endtask

  // CLEAR AND RE-TRIP
  // Part one re-trips by the policy. The clear completes in cycle X and the POLICY write in
  // cycle X + offset, so offsets start at 2, the shortest distance of two APB writes. Part two
  // re-trips by a backstop hit on a sample accepted offset cycles after the clear.
  task trip_retrip();
    gq_record rec = env.load_record(record_name("steady"));
    bit policy_done[8][13];
    bit backstop_done[8][13];
    int missing = 0;
    if (rec == null) return;
    bring_up(rec, all_cav);
    env.wait_evals(3);
    trip_by_policy("initial policy trip");

    // POLICY RE-TRIP
    for (int c = 0; c < n_cav; c++) begin
      for (int offset = 2; offset <= 12; offset++) begin
        for (int attempt = 0; attempt < 4 && !policy_done[c][offset]; attempt++) begin
          longint cleared, set;
          int trips_before = env.sb.trips_seen;
          env.write(gq_regs::DIGEST, digest_value++);
          env.write(gq_regs::CLEAR_KEY, key);
          write_pair(gq_regs::CLEAR_MASK, 1 << c, gq_regs::POLICY, gq_regs::field("POLICY_DROP"),
                     offset, cleared, set);
          env.write(gq_regs::POLICY, 0);
          policy_done[c][offset] = set == cleared + offset;
          env.wait_model_trips(trips_before + 1, 1);
          if (env.sb.trips_seen != trips_before + 1)
            gq_log::error($sformatf(
                          "cavity %0d policy re-trip %0d cycles after the clear: %0d model records",
                          c,
                          set - cleared,
                          env.sb.trips_seen - trips_before
                          ));
          expect_register(gq_regs::TRIP_FIFO_STAT, 'h1F, 1, $sformatf(
                          "cavity %0d, policy re-trip %0d cycles after the clear", c, set - cleared
                          ));
          drain_records($sformatf(
                        "cavity %0d, policy re-trip %0d cycles after the clear", c, set - cleared));
        end
      end
    end

    // POLICY TRIP, CLEAR AND RE-TRIP IN ONE BURST OF WRITES
    // The first record is pushed 4 cycles before the clear, and the second trip follows the
    // clear by offset cycles, so both trips fall within 6 to 16 cycles.
    for (int c = 0; c < n_cav; c++) begin
      for (int offset = 2; offset <= 12; offset++) begin
        int addrs[$] = '{
            gq_regs::CLEAR_KEY,
            gq_regs::POLICY,
            gq_regs::POLICY,
            gq_regs::CLEAR_MASK,
            gq_regs::POLICY,
            gq_regs::POLICY
        };
        int datas[$] = '{key, 1, 0, 1 << c, 1, 0};
        int gaps[$] = '{0, 2, 2, 2, offset, 2};
        longint dones[$];
        int trips_before;
        env.write(gq_regs::DIGEST, digest_value++);
        env.clear_trips(1 << c);
        write_sequence(addrs, datas, gaps, dones);
        trips_before = env.sb.trips_seen;
        env.wait_cycles(4);
        if (env.sb.trips_seen != trips_before)
          gq_log::error("model records still arriving after the burst of writes");
        expect_register(gq_regs::TRIP_FIFO_STAT, 'h1F, 2, $sformatf(
                        "cavity %0d, two policy trips %0d cycles apart", c, dones[4] - dones[1]));
        drain_records($sformatf(
                      "cavity %0d, two policy trips %0d cycles apart", c, dones[4] - dones[1]));
      end
    end

    // BACKSTOP RE-TRIP
    // The latest sample of the cavity does not hit, so the clear is accepted, and the next
    // one hits because BS_PR is 0 by then.
    for (int c = 0; c < n_cav; c++) begin
      for (int offset = 0; offset <= 12; offset++) begin
        for (int attempt = 0; attempt < 4 && !backstop_done[c][offset]; attempt++) begin
          longint cleared, keyed, hit;
          int trips_before = env.sb.trips_seen;
          int k;
          longint predicted;
          wait_between_samples(c);
          k = env.stream.next_k;
          predicted = predicted_accept(k, c) + 1;  // taken from the input slice a cycle later
          env.stream.accepted_at[8*k+c] = -1;
          env.write(gq_regs::bs_pr(c), 0);
          env.write(gq_regs::DIGEST, digest_value++);
          write_at(gq_regs::CLEAR_KEY, key, predicted - offset - 20, keyed);
          write_at(gq_regs::CLEAR_MASK, 1 << c, predicted - offset, cleared);

          // The latch falls with the clear and the hit sets it again 25 cycles after its
          // sample, so the permit may toggle in between.
          env.sb.up_seen[c]   = cleared;
          env.sb.exp_cycle[c] = cleared;
          env.sb.exp_bound[c] = gq_scoreboard::BACKSTOP_TARGET;
          while (vif.cycle < predicted + 4) @(negedge vif.clk);
          hit = env.stream.accepted_at[8*k+c] + 1;
          while (vif.cycle < hit + 56) @(negedge vif.clk);
          env.write(gq_regs::bs_pr(c), 'h7FFFFFFF);
          backstop_done[c][offset] = hit - cleared == offset;
          env.wait_model_trips(trips_before + 1, 1);
          if (env.sb.trips_seen != trips_before + 1)
            gq_log::error($sformatf(
                          "cavity %0d backstop re-trip %0d cycles after the clear: %0d model records"
                              ,
                          c,
                          hit - cleared,
                          env.sb.trips_seen - trips_before
                          ));
          expect_register(
              gq_regs::TRIP_FIFO_STAT, 'h1F, 1, $sformatf(
              "cavity %0d, backstop re-trip %0d cycles after the clear", c, hit - cleared));
          drain_records($sformatf(
                        "cavity %0d, backstop re-trip %0d cycles after the clear", c, hit - cleared
                        ));
        end
      end
    end

    for (int c = 0; c < n_cav; c++)
      for (int offset = 0; offset <= 12; offset++) begin
        if (offset >= 2 && !policy_done[c][offset]) missing++;
        if (!backstop_done[c][offset]) missing++;
      end
    if (missing != 0)
      gq_log::error($sformatf("%0d cavity and offset pairs were not reached", missing));
    env.finish();
  endtask

  // AUTHORIZED CLEAR
  task clear_auth();
    gq_record rec = env.load_record(record_name("steady"));
    int latched;
    int count;
    longint keyed, masked;
    if (rec == null) return;
    if (n_cav < 8) begin
      gq_log::error("clear_auth needs eight cavities");
      return;
    end
    bring_up(rec, all_cav);
    env.wait_evals(3);
    trip_by_policy("policy trip");
    latched = all_cav;
    expect_trips(latched, "all latched");
    env.read_settled(gq_regs::TRIP_COUNT, count);

    // KEY THEN MASK
    env.clear_trips(1 << 0);
    latched &= ~(1 << 0);
    expect_trips(latched, "key then mask");

    // WRONG KEY, AND A WRONG KEY AFTER THE RIGHT ONE
    env.write(gq_regs::CLEAR_KEY, key ^ 1);
    env.write(gq_regs::CLEAR_MASK, 1 << 1);
    expect_trips(latched, "wrong key");
    env.write(gq_regs::CLEAR_KEY, key);
    env.write(gq_regs::CLEAR_KEY, 0);
    env.write(gq_regs::CLEAR_MASK, 1 << 1);
    expect_trips(latched, "right key closed by a wrong one");

    // MASK WITH NO KEY
    env.write(gq_regs::CLEAR_MASK, 1 << 1);
    expect_trips(latched, "mask with no key");

    // WINDOW EDGE
    // A mask 65 cycles after the key is outside the 64-cycle window, one 64 cycles after is in.
    write_now(gq_regs::CLEAR_KEY, key, keyed);
    write_at(gq_regs::CLEAR_MASK, 1 << 1, keyed + 65, masked);
    if (masked != keyed + 65) gq_log::error("mask write of the expired window slipped");
    expect_trips(latched, "mask 65 cycles after the key");
    write_now(gq_regs::CLEAR_KEY, key, keyed);
    write_at(gq_regs::CLEAR_MASK, 1 << 1, keyed + 64, masked);
    if (masked != keyed + 64) gq_log::error("mask write at the window edge slipped");
    latched &= ~(1 << 1);
    expect_trips(latched, "mask 64 cycles after the key");

    // SECOND MASK AFTER ONE CLEAR
    env.clear_trips(1 << 2);
    latched &= ~(1 << 2);
    env.write(gq_regs::CLEAR_MASK, 1 << 3);
    expect_trips(latched, "second mask after a clear");

    // BACKSTOP LEVEL HOLDS
    wait_between_samples(3);
    env.write(gq_regs::bs_pr(3), 0);
    wait_between_samples(3);
    env.clear_trips(1 << 3);
    expect_trips(latched, "clear while the backstop level holds");
    env.write(gq_regs::bs_pr(3), 'h7FFFFFFF);
    wait_between_samples(3);
    env.clear_trips(1 << 3);
    latched &= ~(1 << 3);
    expect_trips(latched, "clear after the backstop level fell");

    // CLEAR AROUND THE HIT CYCLE
    // A sample's result reaches the condition 24 cycles after its acceptance and a hit trips
    // a cycle later. A clear 24 cycles after a hitting sample is therefore taken and the hit
    // trips again with a record of its own, while one 25 cycles after it is refused. After a
    // sample that does not hit, a clear is refused at 24 cycles and taken at 25.
    begin
      longint sample;
      clear_near_sample(7, 0, 24, sample);
      env.sb.up_seen[7] = sample + 24;
      expect_trips(latched, "clear 24 cycles after a hit");
      expect_register(gq_regs::TRIP_FIFO_STAT, 'h1F, 1, "record of a hit after a clear");
      drain_records("hit 1 cycle after a clear");
      clear_near_sample(7, 'h7FFFFFFF, 24, sample);
      expect_trips(latched, "clear 24 cycles after a sample that does not hit");
      clear_near_sample(7, 0, 25, sample);
      expect_trips(latched, "clear 25 cycles after a hit");
      expect_register(gq_regs::TRIP_FIFO_STAT, 'h1F, 0, "no record of a hit after a refused clear");
      clear_near_sample(7, 'h7FFFFFFF, 25, sample);
      latched &= ~(1 << 7);
      expect_trips(latched, "clear 25 cycles after a sample that does not hit");
    end

    // POLICY HOLDS
    env.write(gq_regs::POLICY, gq_regs::field("POLICY_DROP"));
    latched = all_cav;
    env.clear_trips(1 << 4);
    expect_trips(latched, "clear while the policy drops");
    env.write(gq_regs::POLICY, 0);
    drain_records("policy trips of the cleared cavities");
    env.clear_trips(1 << 4 | 1 << 5);
    latched &= ~(1 << 4 | 1 << 5);
    expect_trips(latched, "clear after the policy");

    // NOT TRIPPED AND NOT ENABLED
    env.read_settled(gq_regs::TRIP_COUNT, count);
    env.clear_trips(1 << 5);
    expect_trips(latched, "clear of a cavity that is not tripped");
    env.write(gq_regs::CAV_EN, all_cav & ~(1 << 6));
    env.clear_trips(1 << 6);
    latched &= ~(1 << 6);
    expect_trips(latched, "clear of a disabled cavity");
    expect_register(gq_regs::TRIP_COUNT, -1, count, "trip count after clears");
    env.write(gq_regs::POLICY, gq_regs::field("POLICY_DROP"));
    env.write(gq_regs::POLICY, 0);
    latched = all_cav & ~(1 << 6);
    expect_trips(latched, "policy trip with cavity 6 disabled");
    expect_register(gq_regs::TRIP_COUNT, -1, count + 2, "trip count after the policy trip");
    drain_records("policy trip with cavity 6 disabled");
    env.write(gq_regs::CAV_EN, all_cav);

    expect_register(gq_regs::IRQ_STATUS, gq_regs::field("IRQ_TRIP"), gq_regs::field("IRQ_TRIP"),
                    "trip interrupt");
    env.write(gq_regs::IRQ_STATUS, gq_regs::field("IRQ_TRIP"));
    env.clear_trips(1 << 0);
    expect_register(gq_regs::IRQ_STATUS, gq_regs::field("IRQ_TRIP"), 0,
                    "trip interrupt after a clear");
    env.finish();
  endtask

  // POLICY
  task policy_trip();
    gq_record rec = env.load_record(record_name("steady"));
    int off = 2 % n_cav;
    int mask = all_cav & ~(1 << off);
    int offsets[$];
    int values[$];
    int c = 5 % n_cav;
    longint ref_cycle;
    longint features[8];
    int scores[8];
    int valid, flags;
    if (rec == null) return;
    if (n_cav < 3) begin
      gq_log::error("policy_trip needs three cavities");
      return;
    end

    // Every decision would trip if the block were armed.
    all_trip_levels(offsets, values);
    bring_up_with(rec, mask, offsets, values);
    env.wait_evals(3);
    expect_trips(0, "after bring-up");

    // POLICY WRITTEN WHILE AN EVALUATION RUNS
    env.wait_evals(env.sb.evals_seen + 1);
    void'(gqm_eval_get(env.sb.evals_seen - 1, ref_cycle, valid, features, scores, flags));
    while (vif.cycle < ref_cycle + 300) @(negedge vif.clk);
    env.write(gq_regs::POLICY, gq_regs::field("POLICY_DROP"));
    expect_trips(mask, "policy drop while disarmed");
    expect_register(gq_regs::TRIP_FIFO_STAT, 'h1F, n_cav - 1, "records of the policy trip");
    for (int n = 0; n < n_cav; n++) begin
      int rec_words[5];
      if (n == off) continue;
      env.pop_trip(rec_words);
      if (gq_regs::get(
              "TRIP_REC0_CAV", rec_words[0]
          ) != n || gq_regs::get(
              "TRIP_REC0_CAUSE", rec_words[0]
          ) != gq_regs::field(
              "TRIP_CAUSE_POLICY"
          ) || gq_regs::get(
              "TRIP_REC0_ARMED", rec_words[0]
          ) != 0)
        gq_log::error(
            $sformatf(
            "policy trip record 0x%08x, expected cavity %0d, policy, disarmed", rec_words[0], n));
    end

    // CLEAR REFUSED WHILE THE POLICY DROPS
    env.clear_trips(mask);
    expect_trips(mask, "clear while the policy drops");
    env.wait_evals(env.sb.evals_seen + 2);
    expect_trips(mask, "policy held over two evaluations");

    // POLICY CLEAR, ONLY THE BACKSTOP TRIPS
    env.write(gq_regs::POLICY, 0);
    env.clear_trips(mask);
    expect_trips(0, "clear after the policy");
    env.wait_evals(env.sb.evals_seen + 3);
    expect_trips(0, "disarmed network with the policy clear");
    force_backstop_trip(c);
    expect_trips(1 << c, "backstop trip with the policy clear");
    pop_all_trips(1, gq_regs::field("TRIP_CAUSE_BACKSTOP"));

    // POLICY WITH SOME LATCHES ALREADY SET
    env.write(gq_regs::POLICY, gq_regs::field("POLICY_DROP"));
    expect_trips(mask, "policy over one latched cavity");
    expect_register(gq_regs::TRIP_FIFO_STAT, 'h1F, n_cav - 2, "records over one latched cavity");
    drain_records("policy over one latched cavity");
    env.write(gq_regs::POLICY, 0);
    env.clear_trips(mask);
    expect_trips(0, "final clear");
    env.finish();
    expect_at_least("policy trips in the model", env.sb.trips_by_cause[2], 2 * n_cav - 3);
  endtask

  // DISARM CAUSES
  // TRIP_HI of -128 makes every armed decision an alarm. The block is armed, then disarmed
  // by a protected write, a deadline miss and a stream fault in turn, and re-armed between.
  task disarm_causes();
    gq_record rec = env.load_record(record_name("steady"));
    int offsets[$];
    int values[$];
    int value;
    bit armed;
    int c = 1 % n_cav;
    if (rec == null) return;
    all_trip_levels(offsets, values);
    bring_up_with(rec, all_cav, offsets, values);
    env.wait_refill(all_cav);
    arm_and_trip("first arming");

    // ALARM HOLDS
    env.clear_trips(all_cav);
    expect_trips(all_cav, "clear while the alarm holds");

    // PROTECTED WRITE
    env.write(gq_regs::IRQ_ENABLE, gq_regs::field("IRQ_SWAP") | gq_regs::field("IRQ_DISARM"));
    begin
      longint written;
      write_now(gq_regs::DIGEST, gqm_digest(env.active_bank), written);
      env.apb.read_value(gq_regs::STATUS, value);
      if ((value & gq_regs::field("STATUS_ARMED")) != 0)
        gq_log::error("armed flag still set two cycles after a protected write");
    end
    check_disarmed("CAUSE_PROT", "protected write");
    after_disarm(c, "protected write");

    // DEADLINE MISS
    arm_and_trip("arming after the protected write");
    env.write(gq_regs::IRQ_ENABLE, gq_regs::field("IRQ_SWAP") | gq_regs::field("IRQ_DISARM"));
    overrun(4, 1);
    check_disarmed("CAUSE_DEADLINE", "deadline miss");
    expect_register(gq_regs::IRQ_STATUS, gq_regs::field("IRQ_DEADLINE"), gq_regs::field(
                    "IRQ_DEADLINE"), "deadline interrupt");
    after_disarm(c, "deadline miss");

    // STREAM FAULT
    env.wait_refill(all_cav);
    arm_and_trip("arming after the deadline miss");
    env.write(gq_regs::IRQ_ENABLE, gq_regs::field("IRQ_SWAP") | gq_regs::field("IRQ_DISARM"));
    begin
      int k = env.stream.next_k + 12;
      int gap_cav = 4 % n_cav;
      longint revealed;
      longint limit;
      env.stream.skip_at[8*k+gap_cav] = 1;
      env.stream.accepted_at[8*(k+1)+gap_cav] = -1;
      while (env.stream.next_k <= k + 1) @(negedge vif.clk);
      revealed = env.stream.accepted_at[8*(k+1)+gap_cav];
      limit = revealed + env.TICK;
      do
      env.apb.read_value(gq_regs::STATUS, value);
      while ((value & gq_regs::field(
          "STATUS_ARMED"
      )) != 0 && vif.cycle < limit);
      if ((value & gq_regs::field("STATUS_ARMED")) != 0)
        gq_log::error("armed flag still set a tick after the gap was revealed");
      else
        gq_log::info($sformatf(
                     "disarm seen %0d cycles after the gap was revealed", vif.cycle - revealed));
    end
    check_disarmed("CAUSE_STREAM", "stream fault");
    expect_register(gq_regs::IRQ_STATUS, gq_regs::field("IRQ_STREAM"), gq_regs::field("IRQ_STREAM"),
                    "stream interrupt");
    after_disarm(c, "stream fault");
    env.write(gq_regs::IRQ_STATUS, 'h7FF);
    env.finish();
    expect_at_least("network trips", env.sb.trips_by_cause[0], 3 * (n_cav - 1));
  endtask

  // Arms and lets the next decision trip every cavity not latched, with armed 1 in the records.
  task arm_and_trip(string what);
    bit armed;
    env.write(gq_regs::IRQ_ENABLE, gq_regs::field("IRQ_SWAP"));
    env.write(gq_regs::IRQ_STATUS, 'h7FF);
    env.arm(armed);
    expect_armed(1, what);
    env.wait_evals(env.sb.evals_seen + 2);
    env.wait_cycles(900);
    expect_trips(all_cav, {what, ", trips at the next decision"});
    env.wait_cycles(2);
    while (env.sb.fifo_trips.size() > 0) begin
      int rec[5];
      env.pop_trip(rec);
      env.wait_cycles(2);
      if (gq_regs::get(
              "TRIP_REC0_ARMED", rec[0]
          ) != 1 || gq_regs::get(
              "TRIP_REC0_CAUSE", rec[0]
          ) != gq_regs::field(
              "TRIP_CAUSE_NET"
          ))
        gq_log::error($sformatf("%s: record 0x%08x is not an armed network trip", what, rec[0]));
    end
  endtask

  task check_disarmed(string cause, string what);
    expect_armed(0, what);
    expect_register(gq_regs::DISARM_CAUSE, gq_regs::field(cause), gq_regs::field(cause), what);
    expect_register(gq_regs::IRQ_STATUS, gq_regs::field("IRQ_DISARM"), gq_regs::field("IRQ_DISARM"),
                    {what, ", disarm interrupt"});
    if (vif.irq !== 1'b1) gq_log::error($sformatf("%s: irq low with IRQ_DISARM enabled", what));
    env.write(gq_regs::IRQ_STATUS, gq_regs::field("IRQ_DISARM"));
    env.write(gq_regs::IRQ_ENABLE, gq_regs::field("IRQ_SWAP"));
    env.wait_cycles(4);
    if (vif.irq !== 1'b0) gq_log::error($sformatf("%s: irq high after the W1C", what));
  endtask

  // Once disarmed the alarm is false, so a clear is accepted, and a backstop trip after it
  // carries armed 0.
  task after_disarm(int c, string what);
    int rec[5];
    env.clear_trips(all_cav);
    expect_trips(0, {what, ", clear after the disarm"});
    force_backstop_trip(c);
    env.pop_trip(rec);
    if (gq_regs::get(
            "TRIP_REC0_ARMED", rec[0]
        ) != 0 || gq_regs::get(
            "TRIP_REC0_CAUSE", rec[0]
        ) != gq_regs::field(
            "TRIP_CAUSE_BACKSTOP"
        ))
      gq_log::error($sformatf("%s: record 0x%08x after the disarm", what, rec[0]));
    env.clear_trips(1 << c);
  endtask

  // OVERRUN
  // Windows go out back to back at the full AXI rate, after a pause of the given cycles with
  // no beat. EVAL_COUNT is polled to time the end of every evaluation, and a rise of
  // DEADLINE_MISS is reported to the model as the testbench sees it. The counter's own value
  // is held against bounds from those end times. With exact set, every evaluation must end
  // clear of those bounds, so that the misses equal the late evaluations.
  task overrun(int windows, bit expect_late, int pause = 0, bit exact = 0);
    int first;
    int evals_before;
    int count, value;
    int misses_start, misses_seen, misses;
    int late, maybe_late;
    int in_burst;
    int first_key, last_key;
    longint done;
    longint limit;
    longint end_cycle[int];
    int waits_before = env.stream.ready_waits;
    wait_after_decisions();
    env.apb.read_unchecked(gq_regs::EVAL_COUNT, count, done);
    env.apb.read_unchecked(gq_regs::DEADLINE_MISS, misses_start, done);
    misses_seen  = misses_start;
    evals_before = env.sb.evals_seen;
    if (count != evals_before)
      gq_log::error($sformatf("EVAL_COUNT %0d before the burst, model %0d", count, evals_before));
    scores_off();
    first = window_start_after(env.stream.next_k + 1);
    first_key = 8 * first + env.stream.cavity_order[0];
    last_key = 8 * (first + 8 * windows - 1) + env.stream.cavity_order[n_cav-1];
    env.stream.accepted_at[first_key] = -1;
    env.stream.accepted_at[last_key] = -1;
    if (pause > 0) env.stream.stall_at[first] = pause;
    env.stream.burst_from = first;
    env.stream.burst_to = first + 8 * windows;
    limit = vif.cycle + pause + longint'(windows + 8) * env.TICK;
    while ((env.stream.next_k < first + 8 * windows || count < env.sb.evals_seen) &&
           vif.cycle < limit) begin
      env.apb.read_unchecked(gq_regs::EVAL_COUNT, value, done);
      if (value <= count) continue;
      for (int e = count; e < value; e++) end_cycle[e] = done;
      count = value;
      env.apb.read_unchecked(gq_regs::DEADLINE_MISS, misses, done);
      if (misses <= misses_seen) continue;
      env.sb.post_deadline_miss(done, misses - misses_seen);
      misses_seen = misses;
      env.apb.read_unchecked(gq_regs::STATUS, value, done);
      if ((value & gq_regs::field("STATUS_ARMED")) != 0)
        gq_log::error("armed flag set in the read after DEADLINE_MISS rose");
    end
    env.wait_cycles(env.sb.deadline + 16);
    env.apb.read_unchecked(gq_regs::DEADLINE_MISS, misses, done);
    if (misses > misses_seen) begin
      env.sb.post_deadline_miss(done, misses - misses_seen);
      misses_seen = misses;
    end
    scores_on();

    // LATE DECISIONS
    // An evaluation that ended by its reference cycle plus DEADLINE plus one holds no late
    // decision, and one that ended 40 cycles after that is taken to hold at least one.
    late = 0;
    maybe_late = 0;
    for (int e = evals_before; e < count; e++) begin
      longint ref_cycle;
      longint features[8];
      int scores[8];
      int valid, flags;
      void'(gqm_eval_get(e, ref_cycle, valid, features, scores, flags));
      if (!end_cycle.exists(e)) continue;
      gq_log::info(
          $sformatf(
          "evaluation %0d ended %0d cycles after its trigger reference", e, end_cycle[e] - ref_cycle
          ));
      if (end_cycle[e] > ref_cycle + env.sb.deadline + 1) maybe_late++;
      if (end_cycle[e] > ref_cycle + env.sb.deadline + 40) late++;
    end
    misses = misses_seen - misses_start;
    gq_log::info($sformatf(
                 "burst of %0d windows: %0d evaluations, %0d ended late, %0d possibly late, %0d misses counted, %0d cycles with a beat held"
                     ,
                 windows,
                 count - evals_before,
                 late,
                 maybe_late,
                 misses,
                 env.stream.ready_waits - waits_before
                 ));
    if (exact && maybe_late != late)
      gq_log::error($sformatf(
                    "%0d evaluations ended within 40 cycles after DEADLINE + 1, so the misses cannot be decided"
                        ,
                    maybe_late - late
                    ));
    if (misses < late)
      gq_log::error($sformatf("%0d late evaluations but %0d deadline misses", late, misses));
    if (misses > maybe_late)
      gq_log::error(
          $sformatf(
          "%0d deadline misses from %0d evaluations that may have been late", misses, maybe_late));
    if (expect_late && late == 0) gq_log::error("the burst made no decision late");
    env.apb.read_unchecked(gq_regs::MAX_LATENCY, value, done);
    gq_log::info($sformatf("MAX_LATENCY %0d after the burst", value & 'hFFFF));
    if (((value & 'hFFFF) > env.sb.deadline) != (misses > 0))
      gq_log::error($sformatf("MAX_LATENCY %0d and %0d misses disagree", value & 'hFFFF, misses));
    env.write(gq_regs::MAX_LATENCY, 0);

    // No trigger lost: one evaluation per window, read where no trigger is near. The first
    // window closes after the first sample of the burst, and the last closes with its last,
    // which is accepted in the cycle after its beat 1 is transferred, because a closing beat 0
    // of the open window never waits in the input slice.
    env.wait_evals(env.sb.evals_seen + 2);
    wait_after_decisions();
    env.read(gq_regs::EVAL_COUNT, value);
    if (value != gqm_eval_count())
      gq_log::error($sformatf("EVAL_COUNT %0d after the burst, model %0d", value, gqm_eval_count()
                    ));
    in_burst = 0;
    for (int e = evals_before; e < env.sb.evals_seen; e++) begin
      longint ref_cycle;
      longint features[8];
      int scores[8];
      int valid, flags;
      void'(gqm_eval_get(e, ref_cycle, valid, features, scores, flags));
      if (ref_cycle < env.stream.accepted_at[first_key] ||
          ref_cycle > env.stream.accepted_at[last_key] + 1)
        continue;
      in_burst++;
      if (valid != all_cav)
        gq_log::error($sformatf("evaluation %0d of the burst has valid windows 0x%02x", e, valid));
    end
    if (env.stream.accepted_at[first_key] < 0 || env.stream.accepted_at[last_key] < 0)
      gq_log::error("the burst was not sent whole");
    else if (in_burst != windows)
      gq_log::error($sformatf("%0d evaluations for a burst of %0d windows", in_burst, windows));
    gq_log::info($sformatf(
                 "stalls: %0d cycles with a beat waiting, the longest %0d cycles",
                 env.sb.stall_cycles,
                 env.sb.longest_stall
                 ));
  endtask

  // Faults of every kind read zero in the block and in the model.
  task expect_no_faults(string what);
    int counters[5] = '{
        gq_regs::FAULT_GAP,
        gq_regs::FAULT_ORDER,
        gq_regs::FAULT_STALE,
        gq_regs::FAULT_FRAME,
        gq_regs::MODULE_FAULT
    };
    foreach (counters[k]) begin
      expect_register(counters[k], -1, 0, what);
      expect_model(counters[k], what);
    end
    for (int c = 0; c < n_cav; c++) begin
      expect_register(gq_regs::fault_cause(c), -1, 0, $sformatf("%s, cause of cavity %0d", what, c
                      ));
      expect_model(gq_regs::fault_cause(c), $sformatf("%s, cause of cavity %0d", what, c));
      expect_register(gq_regs::fault_cav(c), -1, 0, $sformatf("%s, faults of cavity %0d", what, c));
      expect_model(gq_regs::fault_cav(c), $sformatf("%s, faults of cavity %0d", what, c));
    end
    expect_register(gq_regs::DISARM_CAUSE, gq_regs::field("CAUSE_STREAM"), 0, {
                    what, ", stream cause"});
    expect_register(gq_regs::IRQ_STATUS, gq_regs::field("IRQ_STREAM"), 0, {
                    what, ", stream interrupt"});
    expect_model(gq_regs::DISARM_CAUSE, {what, ", disarm cause"});
  endtask

  task stream_overrun();
    gq_record rec = env.load_record(record_name("steady"));
    longint unsigned base = 64'h0000_0003_0000_0000;
    int value;
    longint done;
    int capture_trip;
    if (rec == null) return;
    bring_up(rec, all_cav);
    env.write(gq_regs::PM_CTRL, gq_regs::field("PM_CTRL_CAPTURE"));
    env.write(gq_regs::PM_POST, 0);
    env.write(gq_regs::IRQ_ENABLE, gq_regs::field("IRQ_SWAP") | gq_regs::field("IRQ_DEADLINE"));
    env.wait_evals(4);
    overrun(12, 1);
    if (env.stream.ready_waits == 0) gq_log::error("s_axis_tready never held a beat");
    expect_no_faults("after the burst");
    expect_register(gq_regs::DISARM_CAUSE, gq_regs::field("CAUSE_DEADLINE"), gq_regs::field(
                    "CAUSE_DEADLINE"), "deadline cause");
    expect_register(gq_regs::IRQ_STATUS, gq_regs::field("IRQ_DEADLINE"), gq_regs::field(
                    "IRQ_DEADLINE"), "deadline interrupt");
    if (vif.irq !== 1'b1) gq_log::error("irq low with IRQ_DEADLINE enabled and set");
    env.write(gq_regs::IRQ_ENABLE, gq_regs::field("IRQ_SWAP"));

    // Every evaluation of the burst, read back from the post-mortem buffer.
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
    env.finish();
  endtask

  // CATCH-UP AFTER A PAUSE
  // The controller sends nothing for two windows and then the three windows it owes back to
  // back at the full AXI rate, with every cavity enabled and the block disarmed. At the reset
  // SKEW_LIMIT the pause alone would outlast the completion limit of 1332 + SKEW_LIMIT
  // cycles, so SKEW_LIMIT is raised for it. No fault of any kind may follow, every window gets
  // one evaluation, the deadline misses are exactly the evaluations that end late, and the
  // drained tick records hold the scores of the burst.
  task burst_catchup();
    gq_record rec = env.load_record(record_name("steady"));
    longint unsigned base = 64'h0000_0006_0000_0000;
    int capture_trip;
    if (rec == null) return;
    bring_up(rec, all_cav);
    env.write(gq_regs::PM_CTRL, gq_regs::field("PM_CTRL_CAPTURE"));
    env.write(gq_regs::PM_POST, 0);
    env.write(gq_regs::SKEW_LIMIT, CATCHUP_SKEW_LIMIT);
    env.wait_evals(4);
    overrun(3, 0, 2 * env.TICK, 1);
    expect_no_faults("after the catch-up");
    expect_armed(0, "after the catch-up");
    wait_after_decisions();
    env.write(gq_regs::SKEW_LIMIT, 192);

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

  // DEADLINE BELOW THE SCHEDULE
  // With DEADLINE at 16 every evaluation is short of decisions at latency 16, so each raises
  // one miss in the cycle at latency 17, which the scoreboard tells the model. Reads timed to
  // latencies 17 and 18 see the counter and the cause bit change at the edge between them.
  // Scores are read before the decisions at that DEADLINE, so their checks pause.
  task deadline_miss();
    gq_record rec = env.load_record(record_name("steady"));
    int value;
    int evals = 4;
    int first_late;
    int index;
    longint done;
    if (rec == null) return;
    bring_up(rec, all_cav);
    env.wait_evals(4);
    expect_register(gq_regs::DEADLINE_MISS, -1, 0, "misses before");
    wait_after_decisions();
    scores_off();
    env.sb.every_decision_late = 1;
    env.write(gq_regs::DEADLINE, 16);
    env.write(gq_regs::DISARM_CAUSE, 'h3F);
    env.write(gq_regs::IRQ_STATUS, 'h7FF);
    env.write(gq_regs::IRQ_ENABLE, gq_regs::field("IRQ_SWAP") | gq_regs::field("IRQ_DEADLINE"));
    first_late = env.sb.evals_seen;

    // EDGE OF THE MISS
    miss_edge_read(gq_regs::DEADLINE_MISS, 17, value, index);
    check_value("DEADLINE_MISS at latency 17", value, -1, index - first_late);
    env.wait_cycles(900);
    expect_register(gq_regs::DEADLINE_MISS, -1, 1, "misses of one evaluation");
    expect_register(gq_regs::DISARM_CAUSE, -1, gq_regs::field("CAUSE_DEADLINE"), "disarm cause");
    expect_register(gq_regs::IRQ_STATUS, gq_regs::field("IRQ_DEADLINE"), gq_regs::field(
                    "IRQ_DEADLINE"), "deadline interrupt");
    if (vif.irq !== 1'b1) gq_log::error("irq low with IRQ_DEADLINE enabled and set");
    env.write(gq_regs::IRQ_STATUS, gq_regs::field("IRQ_DEADLINE"));
    env.write(gq_regs::DISARM_CAUSE, gq_regs::field("CAUSE_DEADLINE"));
    env.wait_cycles(4);
    if (vif.irq !== 1'b0) gq_log::error("irq high after the W1C");
    miss_edge_read(gq_regs::DEADLINE_MISS, 18, value, index);
    check_value("DEADLINE_MISS at latency 18", value, -1, index - first_late + 1);
    wait_after_decisions();
    env.write(gq_regs::DISARM_CAUSE, gq_regs::field("CAUSE_DEADLINE"));
    miss_edge_read(gq_regs::DISARM_CAUSE, 17, value, index);
    check_value("DISARM_CAUSE at latency 17", value, gq_regs::field("CAUSE_DEADLINE"), 0);
    wait_after_decisions();
    env.write(gq_regs::DISARM_CAUSE, gq_regs::field("CAUSE_DEADLINE"));
    miss_edge_read(gq_regs::DISARM_CAUSE, 18, value, index);
    check_value("DISARM_CAUSE at latency 18", value, gq_regs::field("CAUSE_DEADLINE"),
                gq_regs::field("CAUSE_DEADLINE"));
    env.wait_evals(env.sb.evals_seen + evals);
    env.wait_cycles(900);
    expect_register(gq_regs::DEADLINE_MISS, -1, env.sb.misses_posted, "misses counted");
    expect_register(gq_regs::DEADLINE_MISS, -1, env.sb.evals_seen - first_late,
                    "one miss an evaluation");
    expect_register(gq_regs::DISARM_CAUSE, -1, gq_regs::field("CAUSE_DEADLINE"),
                    "disarm cause again");
    env.apb.read_unchecked(gq_regs::MAX_LATENCY, value, done);
    if ((value & 'hFFFF) <= 16) gq_log::error($sformatf("MAX_LATENCY %0d with DEADLINE 16", value));

    // BACK TO THE RESET VALUE
    wait_after_decisions();
    env.write(gq_regs::DEADLINE, 784);
    env.sb.every_decision_late = 0;
    scores_on();
    env.write(gq_regs::IRQ_ENABLE, gq_regs::field("IRQ_SWAP"));
    env.write(gq_regs::DISARM_CAUSE, 'h3F);
    env.wait_evals(env.sb.evals_seen + 3);
    expect_register(gq_regs::DEADLINE_MISS, -1, env.sb.misses_posted, "no misses at 784");
    expect_register(gq_regs::DISARM_CAUSE, -1, 0, "no cause at 784");
    expect_at_least("misses posted", env.sb.misses_posted, evals + 4);
    env.finish();
  endtask

  // Reads a register at the given latency of the next evaluation.
  task miss_edge_read(int addr, int latency, output int value, output int index);
    longint ref_cycle, done;
    longint features[8];
    int scores[8];
    int valid, flags;
    index = env.sb.evals_seen;
    env.wait_evals(index + 1);
    void'(gqm_eval_get(index, ref_cycle, valid, features, scores, flags));
    read_at(addr, ref_cycle + latency, value, done);
  endtask

  function void check_value(string what, int value, int mask, int wanted);
    if ((value & mask) != (wanted & mask))
      gq_log::error($sformatf("%s: 0x%08x, expected 0x%08x under 0x%08x", what, value, wanted, mask
                    ));
  endfunction

  // SKEW RELEASE
  // The named cavity goes last in the schedule and its closing sample comes SKEW_LIMIT + 48
  // cycles after the others, so the skew timer declares it stale and releases the trigger.
  // Cavity 0 stays first, so positions are taken from 1 on.
  task skew_release();
    gq_record rec = env.load_record(record_name("steady"));
    int positions[2] = '{3 % n_cav, n_cav - 1};
    int stale = 0;
    if (rec == null) return;
    bring_up(rec, all_cav);
    env.wait_evals(4);
    foreach (positions[p]) begin
      int late = positions[p];
      int k = window_start_after(env.stream.next_k + 8) + 7;
      int first = -1;
      int index;
      longint ref_cycle;
      longint features[8];
      int scores[8];
      int valid, flags;
      longint first_close;

      // The driver walks the order while it waits for cavity 0 of the next instant, which
      // stays first.
      wait_between_samples(env.stream.cavity_order[n_cav-1]);
      env.stream.cavity_order.delete();
      for (int c = 0; c < n_cav; c++) if (c != late) env.stream.cavity_order.push_back(c);
      env.stream.cavity_order.push_back(late);
      if (n_cav > 1) first = env.stream.cavity_order[0];
      env.stream.delay_at[8*k+late] = 192 + 48;
      if (first >= 0) env.stream.accepted_at[8*k+first] = -1;
      index = env.sb.evals_seen;
      while (env.stream.next_k <= k + 2) @(negedge vif.clk);
      env.wait_evals(env.sb.evals_seen + 2);
      stale++;

      // The evaluation of the window is the first with the cavity missing.
      while (index < env.sb.evals_seen) begin
        void'(gqm_eval_get(index, ref_cycle, valid, features, scores, flags));
        if (!valid[late]) break;
        index++;
      end
      if (index == env.sb.evals_seen) begin
        gq_log::error($sformatf("no evaluation without cavity %0d", late));
        continue;
      end
      if (features[late] != 0)
        gq_log::error($sformatf(
                      "cavity %0d features %016x in its stale window", late, features[late]));
      if (first >= 0) begin
        // The first close is accepted a cycle after its beat 1 is transferred at the port.
        first_close = env.stream.accepted_at[8*k+first] + 1;
        if (ref_cycle != first_close + 192)
          gq_log::error($sformatf(
                        "trigger reference %0d, first close %0d, expected SKEW_LIMIT after it",
                        ref_cycle,
                        first_close
                        ));
      end
      if (valid != (all_cav & ~(1 << late)))
        gq_log::error($sformatf("valid windows 0x%02x in the released evaluation", valid));
      expect_register(gq_regs::fault_cause(late), -1, gq_regs::field("FAULT_CAUSE_STALE"),
                      "stale cause");
      expect_register(gq_regs::FAULT_STALE, -1, stale, "stale faults");
      expect_register(gq_regs::fault_cav(late), -1, 1, "cavity faults");
      expect_register(gq_regs::DISARM_CAUSE, gq_regs::field("CAUSE_STREAM"), gq_regs::field(
                      "CAUSE_STREAM"), "stream cause");
      if (gqm_refill(late) > 2)
        gq_log::error($sformatf(
                      "refill of cavity %0d is %0d after its stale window", late, gqm_refill(late)
                      ));
      env.write(gq_regs::fault_cause(late), 7);
      env.write(gq_regs::fault_cav(late), 0);
    end
    env.wait_evals(env.sb.evals_seen + 3);
    env.finish();
  endtask

  // STALE IN THE MIDDLE OF A TICK
  // Each cavity in turn stops after sample 2 of a window and comes back in the next one, so
  // STALE_LIMIT runs out in the middle of the tick while the others keep streaming.
  task stale_midtick();
    gq_record rec = env.load_record(record_name("steady"));
    if (rec == null) return;
    bring_up(rec, all_cav);
    env.wait_evals(4);
    for (int c = 0; c < n_cav; c++) begin
      int k = window_start_after(env.stream.next_k + 8) + 3;
      int index = env.sb.evals_seen;
      bit found = 0;
      env.stream.dead_from[c] = k;
      env.stream.dead_to[c]   = k + 10;
      while (env.stream.next_k <= k + 24) @(negedge vif.clk);
      env.wait_evals(env.sb.evals_seen + 1);
      for (int e = index; e < env.sb.evals_seen; e++) begin
        longint ref_cycle;
        longint features[8];
        int scores[8];
        int valid, flags;
        void'(gqm_eval_get(e, ref_cycle, valid, features, scores, flags));
        if (valid == (all_cav & ~(1 << c))) found = 1;
      end
      if (!found) gq_log::error($sformatf("no evaluation with only cavity %0d invalid", c));
      expect_register(gq_regs::fault_cause(c), -1, gq_regs::field("FAULT_CAUSE_STALE"), $sformatf(
                      "stale cause of cavity %0d", c));
      expect_register(gq_regs::fault_cav(c), -1, 1, $sformatf("faults of cavity %0d", c));
      expect_register(gq_regs::FAULT_STALE, -1, c + 1, "stale faults");
      expect_register(gq_regs::FAULT_GAP, -1, 0, "gap faults");
      env.write(gq_regs::fault_cause(c), 7);
    end
    env.wait_evals(env.sb.evals_seen + 3);
    env.finish();
  endtask

  // TRIP FIFO
  task trip_fifo();
    gq_record rec = env.load_record(record_name("steady"));
    int value;
    if (rec == null) return;
    bring_up(rec, all_cav);
    env.wait_evals(3);

    // ONE CYCLE, CAVITY ORDER
    env.write(gq_regs::POLICY, gq_regs::field("POLICY_DROP"));
    env.write(gq_regs::POLICY, 0);
    expect_register(gq_regs::TRIP_FIFO_STAT, -1, n_cav, "records of one policy trip");
    for (int c = 0; c < n_cav; c++) begin
      int rec_words[5];
      env.pop_trip(rec_words);
      if (gq_regs::get("TRIP_REC0_CAV", rec_words[0]) != c)
        gq_log::error($sformatf(
                      "record %0d of one cycle is of cavity %0d",
                      c,
                      gq_regs::get(
                          "TRIP_REC0_CAV", rec_words[0]
                      )
                      ));
    end

    // FILL AND OVERFLOW
    for (int round = 0; round * n_cav < 16 + n_cav; round++) begin
      env.clear_trips(all_cav);
      env.write(gq_regs::POLICY, gq_regs::field("POLICY_DROP"));
      env.write(gq_regs::POLICY, 0);
    end
    expect_register(gq_regs::TRIP_FIFO_STAT, -1, 16 | gq_regs::field("TRIP_FIFO_OVF"),
                    "full FIFO with overflow");
    expect_register(gq_regs::IRQ_STATUS, gq_regs::field("IRQ_FIFO_OVF"), gq_regs::field(
                    "IRQ_FIFO_OVF"), "overflow interrupt");
    env.read_settled(gq_regs::TRIP_COUNT, value);
    if (value != env.sb.trips_seen)
      gq_log::error($sformatf("TRIP_COUNT %0d, model trips %0d", value, env.sb.trips_seen));
    for (int n = 0; n < 16; n++) pop_expect($sformatf("record %0d of a full FIFO", n));

    // POPS WHILE EMPTY
    env.write(gq_regs::TRIP_POP, 0);
    env.write(gq_regs::TRIP_POP, 0);
    expect_register(gq_regs::TRIP_FIFO_STAT, -1, gq_regs::field("TRIP_FIFO_OVF"),
                    "pops while empty");
    for (int n = 0; n < 5; n++) expect_register(gq_regs::trip_rec(n), -1, 0, "empty record");
    env.write(gq_regs::TRIP_FIFO_STAT, gq_regs::field("TRIP_FIFO_OVF"));
    expect_register(gq_regs::TRIP_FIFO_STAT, -1, 0, "overflow flag cleared");

    // POPS RACING PUSHES
    // Half full, then a policy trip of every cavity in cycle X and pops from X + start on,
    // while the block pushes the new records.
    for (int gap = 2; gap <= 11; gap++) begin
      longint set, popped;
      env.clear_trips(all_cav);
      env.write(gq_regs::POLICY, gq_regs::field("POLICY_DROP"));
      env.write(gq_regs::POLICY, 0);
      expect_register(gq_regs::TRIP_FIFO_STAT, -1, n_cav, "half full");
      env.clear_trips(all_cav);
      write_pair(gq_regs::POLICY, gq_regs::field("POLICY_DROP"), gq_regs::TRIP_POP, 0, gap, set,
                 popped);
      for (int n = 1; n < 4; n++) write_now(gq_regs::TRIP_POP, 0, popped);
      env.write(gq_regs::POLICY, 0);
      expect_register(gq_regs::TRIP_FIFO_STAT, -1, 2 * n_cav - 4, $sformatf(
                      "pops from %0d cycles after the trip", gap));
      drain_records($sformatf("pops from %0d cycles after the trip", gap));
    end
    env.finish();
  endtask

  // FULL FIFO AGAINST THE PUSH EDGE
  // A record is pushed at the edge that ends the cycle after its trip cycle, after a TRIP_POP
  // of that cycle. With the FIFO full, a pop in the trip cycle or in the push cycle leaves
  // room for the lowest cavity's record, and a pop one cycle later is too late. Policy trips
  // are used because their trip cycle is exact, the cycle after the POLICY write or the second
  // cycle after the event that disarms, so every record word is held against the model.
  task trip_fifo_full();
    gq_record rec = env.load_record(record_name("steady"));
    int drop = gq_regs::field("POLICY_DROP");
    bit armed;
    if (rec == null) return;
    bring_up(rec, all_cav);
    env.wait_evals(3);

    // POLICY WRITE, POP IN THE PUSH CYCLE AND ONE CYCLE LATER
    for (int gap = 2; gap <= 3; gap++) begin
      longint set, popped;
      string what = $sformatf("pop %0d cycles after a POLICY write", gap);
      fill_trip_fifo(what);
      env.clear_trips(all_cav);
      wait_after_decisions();
      write_pair(gq_regs::POLICY, drop, gq_regs::TRIP_POP, 0, gap, set, popped);
      if (popped != set + gap)
        gq_log::error($sformatf("%s: pop completed in %0d, POLICY in %0d", what, popped, set));
      env.write(gq_regs::POLICY, 0);
      check_full_outcome(what, gap == 2);
    end

    // DISARM BY A FRAMING FAULT, POP IN THE TRIP CYCLE, THE PUSH CYCLE AND ONE CYCLE LATER
    // The block is armed with POLICY.DROP set. The fault is in cycle n and the flag is cleared
    // in cycle n + 1, so every latch is set in cycle n + 2. The lone beat is transferred at the
    // port in cycle n - 1 and accepted from the input slice in cycle n.
    for (int offset = 2; offset <= 4; offset++) begin
      string what = $sformatf("pop %0d cycles after a framing fault", offset);
      env.write(gq_regs::POLICY, 0);
      fill_trip_fifo(what);
      env.write(gq_regs::POLICY, drop);
      env.wait_refill(all_cav);
      env.arm(armed);
      expect_armed(1, {what, ", arming"});
      env.clear_trips(all_cav);
      expect_trips(0, {what, ", cleared while armed"});
      wait_after_decisions();
      frame_fault_with_write(gq_regs::TRIP_POP, 0, offset + 1);
      env.write(gq_regs::MODULE_FAULT, gq_regs::field("MODULE_FAULT_FRAME"));
      check_full_outcome(what, offset <= 3);
    end
    env.write(gq_regs::POLICY, 0);
    env.finish();
  endtask

  // Empties the FIFO, then fills it to exactly 16 records by policy trips of as many cavities
  // as there is room for, and clears the overflow flag and the trip interrupts.
  task fill_trip_fifo(string what);
    pop_exact(env.sb.fifo_trips.size(), {what, ", emptying"});
    while (env.sb.fifo_trips.size() < 16) begin
      int room = 16 - env.sb.fifo_trips.size();
      env.clear_trips(room < n_cav ? (1 << room) - 1 : all_cav);
      wait_after_decisions();
      env.write(gq_regs::POLICY, gq_regs::field("POLICY_DROP"));
      env.write(gq_regs::POLICY, 0);
      env.wait_cycles(4);
    end
    env.write(gq_regs::TRIP_FIFO_STAT, gq_regs::field("TRIP_FIFO_OVF"));
    env.write(gq_regs::IRQ_STATUS, gq_regs::field("IRQ_TRIP") | gq_regs::field("IRQ_FIFO_OVF"));
    expect_model(gq_regs::TRIP_FIFO_STAT, {what, ", filled"});
  endtask

  // FIFO state, counter and interrupts after the trip, then every record popped. Where the pop
  // came in time, exactly one record of the trip (the lowest cavity's) is in the FIFO.
  task check_full_outcome(string what, bit one_fits);
    int pushed = 0;
    int lost = 0;
    int newest = -1;
    env.wait_cycles(4);
    for (int index = env.sb.trips_seen - n_cav; index < env.sb.trips_seen; index++) begin
      int rec[5];
      longint cycle;
      int state = gqm_trip_get(index, rec, cycle);
      if (state == 0) begin
        pushed++;
        newest = rec[0] & 7;
      end
      if (state == 1) lost++;
    end
    gq_log::info($sformatf("%s: model pushed %0d and lost %0d records", what, pushed, lost));
    if (pushed != (one_fits ? 1 : 0) || lost != n_cav - pushed || (one_fits && newest != 0))
      gq_log::error(
          $sformatf(
          "%s: the stimulus missed its case, model pushed %0d, lost %0d", what, pushed, lost));
    expect_model(gq_regs::TRIP_FIFO_STAT, what);
    expect_model(gq_regs::TRIP_COUNT, what);
    expect_model(gq_regs::IRQ_STATUS, what);
    expect_model(gq_regs::TRIP_STATUS, what);
    pop_exact(env.sb.fifo_trips.size(), what);
    expect_model(gq_regs::TRIP_FIFO_STAT, {what, ", emptied"});
  endtask

  // Reads a register once the model has left it alone for its settle time, and holds it
  // against the model's value in the completing cycle.
  task expect_model(int addr, string what);
    int value, expected, mask;
    longint done;
    bit error;
    while (env.sb.settle_until.exists(
        addr
    ) && vif.cycle <= env.sb.settle_until[addr] + 2)
      @(negedge vif.clk);
    env.apb.read(addr, value, error, done);
    void'(gqm_apb_read(addr, done, expected, mask));
    if (error || ((value ^ expected) & mask) != 0)
      gq_log::error($sformatf(
                    "%s: register 0x%03x reads 0x%08x, model 0x%08x under 0x%08x",
                    what,
                    addr,
                    value,
                    expected,
                    mask
                    ));
  endtask

  // Pops records and holds all five words of each against the model's oldest record.
  task pop_exact(int count, string what);
    for (int n = 0; n < count; n++) begin
      int rec[5];
      int expected[5];
      longint cycle, done;
      bit error;
      bit same = 1;
      env.wait_cycles(2);
      if (env.sb.fifo_trips.size() == 0) begin
        gq_log::error($sformatf("%s: the model holds no record to pop", what));
        return;
      end
      void'(gqm_trip_get(env.sb.fifo_trips[0], expected, cycle));
      for (int w = 0; w < 5; w++) begin
        env.apb.read(gq_regs::trip_rec(w), rec[w], error, done);
        if (rec[w] != expected[w]) same = 0;
      end
      if (!same)
        gq_log::error($sformatf(
                      "%s: record %0d reads %08x %08x %08x %08x %08x, model %08x %08x %08x %08x %08x"
                          ,
                      what,
                      n,
                      rec[0],
                      rec[1],
                      rec[2],
                      rec[3],
                      rec[4],
                      expected[0],
                      expected[1],
                      expected[2],
                      expected[3],
                      expected[4]
                      ));
      env.write(gq_regs::TRIP_POP, 0);
    end
  endtask

  // STALE TIMERS IN A STALL
  // A burst at the full AXI rate runs ahead of the network, so closing beats 0 wait with
  // s_axis_tready low for most of an evaluation. STALE_LIMIT is set well below that wait, and
  // the idle and completion timers hold in every cycle with a beat waiting, so no cavity may
  // fault stale. The fault registers must match the model and read zero, and the drained tick
  // records hold the scores of every evaluation of the burst. DEADLINE is raised for the burst, so that the
  // queued evaluations count no miss, which the model would not know of.
  task stale_stall();
    gq_record rec = env.load_record(record_name("steady"));
    longint unsigned base = 64'h0000_0005_0000_0000;
    bit stalled[longint];
    int first, value;
    int in_stall = 0;
    int run = 0;
    int longest = 0;
    int capture_trip;
    int evals_before;
    longint limit, done;
    if (rec == null) return;
    bring_up(rec, all_cav);
    env.write(gq_regs::PM_CTRL, gq_regs::field("PM_CTRL_CAPTURE"));
    env.write(gq_regs::PM_POST, 0);
    env.wait_evals(4);
    env.write(gq_regs::DEADLINE, STALL_DEADLINE);
    env.write(gq_regs::STALE_LIMIT, STALL_STALE_LIMIT);
    wait_after_decisions();
    scores_off();
    evals_before = env.sb.evals_seen;
    env.sb.stale_cycles.delete();
    env.sb.stale_primed = 0;
    env.sb.watch_stale = 1;
    first = window_start_after(env.stream.next_k + 1);
    env.stream.burst_from = first;
    env.stream.burst_to = first + 8 * STALL_WINDOWS;
    limit = vif.cycle + longint'(STALL_WINDOWS + 8) * env.TICK;
    while (env.stream.next_k < first + 8 * STALL_WINDOWS && vif.cycle < limit) begin
      @(negedge vif.clk);
      if (vif.s_axis_tvalid === 1'b1 && vif.s_axis_tready === 1'b0) begin
        stalled[vif.cycle] = 1;
        run++;
        if (run > longest) longest = run;
      end else run = 0;
    end
    env.wait_cycles(STALL_STALE_LIMIT + 16);
    env.sb.watch_stale = 0;

    // The block works off the evaluations queued in the burst before scores are read again.
    limit = vif.cycle + 16 * env.TICK;
    do
      env.apb.read_unchecked(gq_regs::EVAL_COUNT, value, done);
    while (value < gqm_eval_count() && vif.cycle < limit);
    env.apb.read_unchecked(gq_regs::MAX_LATENCY, value, done);
    gq_log::info($sformatf("MAX_LATENCY %0d after the burst", value & 'hFFFF));
    env.write(gq_regs::DEADLINE, 784);
    env.write(gq_regs::STALE_LIMIT, 400);
    env.write(gq_regs::MAX_LATENCY, 0);
    wait_after_decisions();
    scores_on();

    foreach (env.sb.stale_cycles[n]) begin
      longint cycle = env.sb.stale_cycles[n];
      if (stalled.exists(cycle)) in_stall++;
      gq_log::error($sformatf(
                    "model stale fault in cycle %0d, %s",
                    cycle,
                    stalled.exists(
                        cycle
                    ) ? "a beat waiting" : "no beat waiting"
                    ));
    end
    gq_log::info($sformatf(
                 "%0d cycles with a beat waiting, the longest wait %0d cycles, %0d cycles with model stale faults, %0d of them in a stall"
                     ,
                 stalled.size(),
                 longest,
                 env.sb.stale_cycles.size(),
                 in_stall
                 ));
    if (stalled.size() == 0) gq_log::error("s_axis_tready never held a beat");
    if (longest <= STALL_STALE_LIMIT)
      gq_log::error($sformatf(
                    "no beat waited longer than STALE_LIMIT (%0d), the longest %0d",
                    STALL_STALE_LIMIT,
                    longest
                    ));
    expect_no_faults("after the burst");
    expect_model(gq_regs::DISARM_CAUSE, "disarm cause after the burst");
    for (int e = evals_before; e < env.sb.evals_seen; e++) begin
      longint ref_cycle;
      longint features[8];
      int scores[8];
      int valid, flags;
      void'(gqm_eval_get(e, ref_cycle, valid, features, scores, flags));
      if (valid != all_cav)
        gq_log::error($sformatf(
                      "evaluation %0d from the burst on has valid windows 0x%02x", e, valid));
    end

    // Every evaluation of the burst, read back from the post-mortem buffer.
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
    env.finish();
  endtask

  // POST-MORTEM ERRORS
  task pm_errors();
    gq_record rec = env.load_record(record_name("steady"));
    longint unsigned base = 64'h0000_0022_0000_0000;
    int value;
    int missed = 0;
    int capture_trip;
    if (rec == null) return;
    bring_up(rec, all_cav);
    env.write(gq_regs::PM_CTRL, gq_regs::field("PM_CTRL_CAPTURE"));
    env.write(gq_regs::PM_POST, 2);
    env.wait_evals(4);

    // DRAIN REFUSED WHILE NOT FROZEN
    env.memory.expect_drain(base);
    env.write(gq_regs::DMA_ADDR_LO, int'(base[31:0]));
    env.write(gq_regs::DMA_ADDR_HI, int'(base[63:32]));
    env.write(gq_regs::DMA_CTRL, gq_regs::field("DMA_CTRL_START"));
    env.wait_cycles(400);
    expect_dma(gq_regs::field("DMA_STATUS_REFUSED"), "start while not frozen");
    if (env.memory.addresses != 0 || env.memory.beats != 0)
      gq_log::error("a refused drain wrote to memory");
    env.write(gq_regs::DMA_STATUS, gq_regs::field("DMA_STATUS_REFUSED"));
    expect_dma(0, "REFUSED cleared");

    // CAPTURE, A TRIP WHILE COUNTING, UNFREEZE IGNORED
    force_backstop_trip(0);
    expect_pm(gq_regs::field("PM_STATUS_COUNTING"), "counting after the trip");
    env.write(gq_regs::PM_CTRL, gq_regs::field("PM_CTRL_CAPTURE") | gq_regs::field(
              "PM_CTRL_UNFREEZE"));
    force_backstop_trip(1);
    missed++;
    wait_frozen(4);
    expect_pm(gq_regs::field("PM_STATUS_FROZEN"), "frozen after PM_POST records");
    expect_missed(missed, "trip while counting");
    expect_register(gq_regs::STATUS, gq_regs::field("STATUS_PM_FROZEN"), gq_regs::field(
                    "STATUS_PM_FROZEN"), "STATUS frozen bit");
    env.read(gq_regs::IRQ_STATUS, value);
    if ((value & gq_regs::field("IRQ_PM_FROZEN")) == 0)
      gq_log::error("IRQ_STATUS.PM_FROZEN not set");

    // TRIP WHILE FROZEN, THEN UNFREEZE
    force_backstop_trip(2);
    missed++;
    expect_missed(missed, "trip while frozen");
    env.write(gq_regs::PM_CTRL, gq_regs::field("PM_CTRL_CAPTURE") | gq_regs::field(
              "PM_CTRL_UNFREEZE"));
    expect_pm(0, "unfrozen");
    env.wait_evals(env.sb.evals_seen + 2);
    capture_trip = env.sb.trips_seen;
    force_backstop_trip(3);
    wait_frozen(4);

    // SLVERR ON ONE BURST
    env.memory.b_delay_max = 60;
    env.memory.error_burst = 5;
    env.memory.error_code  = 2;
    start_drain(base, base);
    wait_dma(gq_regs::field("DMA_STATUS_ERROR"), 100000);
    check_error_stop(2, "SLVERR");

    // DECERR NEXT TO A 4 KB BOUNDARY
    env.memory.error_burst = 200;
    env.memory.error_code  = 3;
    start_drain(base + 'h1_0F80, base + 'h1_0F80);
    wait_dma(gq_regs::field("DMA_STATUS_ERROR"), 100000);
    check_error_stop(3, "DECERR");

    // A FULL DRAIN, LOW ADDRESS BITS IGNORED
    env.memory.error_burst = -1;
    start_drain(base + 'h2_0F80, base + 'h2_0FC5);
    wait_dma(gq_regs::field("DMA_STATUS_DONE"), 100000);
    expect_dma(gq_regs::field("DMA_STATUS_DONE"), "clean drain");
    if (env.memory.bursts != 385 || env.memory.beats != 6160)
      gq_log::error($sformatf(
                    "drain wrote %0d bursts and %0d beats", env.memory.bursts, env.memory.beats));
    check_drain(base + 'h2_0F80, capture_trip, 2);
    expect_missed(missed, "after the drains");

    // RESET WITH BURSTS OUTSTANDING
    env.memory.b_delay_max = 400;
    env.write(gq_regs::DMA_STATUS, 'hE);
    start_drain(base + 'h4_0000, base + 'h4_0000);
    begin
      longint limit = vif.cycle + 20000;
      while (env.memory.outstanding < 3 && vif.cycle < limit) @(negedge vif.clk);
      if (env.memory.outstanding < 3) gq_log::error("no drain with three bursts outstanding");
      gq_log::info(
          $sformatf(
          "reset with %0d bursts outstanding after %0d", env.memory.outstanding, env.memory.bursts
          ));
    end
    env.reset(3, 1);
    env.memory.b_delay_max = 0;
    env.memory.expect_sequential = 0;

    // RECOVERY AND A NEW DRAIN
    begin
      int digest;
      bit armed;
      env.wait_init();
      env.configure(rec, all_cav);
      env.load_bank(1, env.image);
      env.write_digest(1, digest);
      env.swap(1, armed);
      env.clear_trips(all_cav);
    end
    expect_dma(0, "after reset");
    expect_pm(0, "after reset");
    env.write(gq_regs::PM_CTRL, gq_regs::field("PM_CTRL_CAPTURE"));
    env.write(gq_regs::PM_POST, 1);
    env.wait_evals(4);
    capture_trip = env.sb.trips_seen;
    force_backstop_trip(4 % n_cav);
    wait_frozen(4);
    start_drain(base + 'h5_0000, base + 'h5_0000);
    wait_dma(gq_regs::field("DMA_STATUS_DONE"), 100000);
    if (env.memory.bursts != 385 || env.memory.beats != 6160)
      gq_log::error(
          $sformatf(
          "drain after reset wrote %0d bursts and %0d beats", env.memory.bursts, env.memory.beats));
    check_drain(base + 'h5_0000, capture_trip, 1);
    expect_missed(0, "after reset");
    env.finish();
  endtask

  task start_drain(longint unsigned destination, longint unsigned written);
    env.write(gq_regs::DMA_STATUS, 'hE);
    env.memory.expect_drain(destination);
    env.write(gq_regs::DMA_ADDR_LO, int'(written[31:0]));
    env.write(gq_regs::DMA_ADDR_HI, int'(written[63:32]));
    env.write(gq_regs::DMA_CTRL, gq_regs::field("DMA_CTRL_START"));
  endtask

  // After an error response no new burst starts (the memory model checks that), and the drain
  // waits for every response before it reports.
  task check_error_stop(int code, string what);
    int value;
    env.read(gq_regs::DMA_STATUS, value);
    if ((value & 'hF) != gq_regs::field(
            "DMA_STATUS_ERROR"
        ) || gq_regs::get(
            "DMA_STATUS_BRESP", value
        ) != code)
      gq_log::error($sformatf("%s: DMA_STATUS 0x%08x", what, value));
    if (env.memory.responses != env.memory.bursts || env.memory.outstanding != 0)
      gq_log::error($sformatf(
                    "%s: drain stopped with %0d of %0d responses",
                    what,
                    env.memory.responses,
                    env.memory.bursts
                    ));
    if (env.memory.bursts >= 385) gq_log::error($sformatf("%s: the drain did not stop", what));
    gq_log::info($sformatf("%s: drain stopped after %0d bursts", what, env.memory.bursts));
    env.read(gq_regs::IRQ_STATUS, value);
    if ((value & gq_regs::field("IRQ_DMA_ERR")) == 0)
      gq_log::error($sformatf("%s: IRQ_STATUS.DMA_ERR not set", what));
    env.write(gq_regs::IRQ_STATUS, gq_regs::field("IRQ_DMA_ERR"));
    expect_pm(gq_regs::field("PM_STATUS_FROZEN"), {what, ", still frozen"});
  endtask

  task expect_dma(int wanted, string what);
    int value;
    env.read(gq_regs::DMA_STATUS, value);
    if ((value & 'h3F) != wanted)
      gq_log::error($sformatf("%s: DMA_STATUS 0x%08x, expected 0x%02x", what, value, wanted));
  endtask

  task expect_pm(int wanted, string what);
    int value;
    env.read(gq_regs::PM_STATUS, value);
    if ((value & 7) != wanted)
      gq_log::error($sformatf("%s: PM_STATUS 0x%08x, expected 0x%0x", what, value, wanted));
  endtask

  task expect_missed(int wanted, string what);
    int value;
    longint done;
    env.apb.read_unchecked(gq_regs::MISSED_CAPTURE, value, done);
    if (value != wanted)
      gq_log::error($sformatf("%s: MISSED_CAPTURE %0d, expected %0d", what, value, wanted));
  endtask

  // REGISTER ACCESS
  task regs_access();
    gq_record rec = env.load_record(record_name("steady"));
    int value;
    bit error;
    int holes[$] = '{
        'h08C,
        'h090,
        'h09C,
        'h0C0,
        'h0FC,
        'h10C,
        'h120,
        'h17C,
        'h260,
        'h300,
        'h3FC,
        'h600,
        'h7FC,
        'h88C,
        'h900,
        'hFFC
    };
    int read_only[$];
    if (rec == null) return;
    env.stream.set_record(rec);

    // FIRST CYCLE AFTER RESET, THEN RESET VALUES
    env.reset(4, 1, 1);
    check_reset_values('hC0DE_0001, 1);

    // BANK PORT FROM THE FIRST CYCLE AFTER RESET, THEN AT THE FULL APB RATE
    bank_first_after_reset();
    bank_full_rate("bank port at the full APB rate");

    env.reset(6, 0, 0);
    check_reset_values(0, 0);

    // WRITES TO READ-ONLY REGISTERS
    read_only = '{
        gq_regs::ID,
        gq_regs::BUILD,
        gq_regs::STATUS,
        gq_regs::ARM_STATUS,
        gq_regs::CRC_RESULT,
        gq_regs::TRIP_STATUS,
        gq_regs::IRQ_RAW,
        gq_regs::BANK_STATUS,
        gq_regs::PM_STATUS
    };
    for (int n = 0; n < 5; n++) read_only.push_back(gq_regs::trip_rec(n));
    for (int c = 0; c < n_cav; c++) begin
      read_only.push_back(gq_regs::refill(c));
      read_only.push_back(gq_regs::score(c));
    end
    foreach (read_only[n]) begin
      write_strobe(read_only[n], -1, 4'hF, error);
      if (error) gq_log::error($sformatf("write to read-only 0x%03x got pslverr", read_only[n]));
    end
    check_reset_values(0, 0);

    // UNUSED OFFSETS
    foreach (holes[n]) begin
      read_error(holes[n], value, error);
      if (!error || value != 0)
        gq_log::error($sformatf(
                      "read of unused 0x%03x: pslverr %0d data 0x%08x", holes[n], error, value));
      write_strobe(holes[n], -1, 4'hF, error);
      if (!error) gq_log::error($sformatf("write to unused 0x%03x without pslverr", holes[n]));
    end

    // PARTIAL STROBES
    // No effect at all, so no protected write and no disarm cause either.
    env.wait_init();
    env.write(gq_regs::DISARM_CAUSE, 'h3F);
    expect_register(gq_regs::DISARM_CAUSE, -1, 0, "causes cleared");
    begin
      int targets[$] = '{
          gq_regs::CAV_EN,
          gq_regs::POLICY,
          gq_regs::TRIP_HI,
          gq_regs::DIGEST,
          gq_regs::DEADLINE,
          gq_regs::norm_off(0, 0),
          gq_regs::cal_kf(1),
          gq_regs::bs_pr(2),
          gq_regs::SCRATCH,
          gq_regs::IRQ_ENABLE,
          gq_regs::DISARM_CAUSE,
          gq_regs::IRQ_STATUS
      };
      bit [3:0] strobes[$] = '{4'h0, 4'h1, 4'h3, 4'h7, 4'hE, 4'h8};
      foreach (targets[t])
      foreach (strobes[s]) begin
        write_strobe(targets[t], 'h0F0F_0F0F, strobes[s], error);
        if (!error)
          gq_log::error($sformatf(
                        "write to 0x%03x with pstrb 0x%h without pslverr", targets[t], strobes[s]));
      end
    end
    expect_register(gq_regs::DISARM_CAUSE, -1, 0, "causes after partial writes");
    begin
      int targets[$] = '{
          gq_regs::CAV_EN,
          gq_regs::POLICY,
          gq_regs::TRIP_HI,
          gq_regs::DIGEST,
          gq_regs::DEADLINE,
          gq_regs::norm_off(0, 0),
          gq_regs::cal_kf(1),
          gq_regs::bs_pr(2),
          gq_regs::SCRATCH,
          gq_regs::IRQ_ENABLE
      };
      int unchanged[$] = '{0, 0, 'h7F, 0, 784, 0, 0, 'h7FFFFFFF, 0, 0};
      foreach (targets[t]) expect_register(targets[t], -1, unchanged[t], "after partial writes");
    end

    // BANK PORT ERRORS
    env.write(gq_regs::BANK_ADDR, gq_regs::bank_addr_value(1, 3, 0));
    write_strobe(gq_regs::BANK_CMD, 3, 4'hF, error);
    if (!error) gq_log::error("BANK_CMD with both bits without pslverr");
    expect_register(gq_regs::BANK_STATUS, -1, 1, "refused command");
    write_strobe(gq_regs::BANK_CMD, 0, 4'hF, error);
    if (!error) gq_log::error("BANK_CMD with neither bit without pslverr");
    write_strobe(gq_regs::BANK_CMD, gq_regs::field("BANK_CMD_READ"), 4'hF, error);
    if (error) gq_log::error("read of the inactive bank got pslverr");
    expect_register(gq_regs::BANK_STATUS, -1, 0, "accepted command");
    env.write(gq_regs::BANK_ADDR, gq_regs::bank_addr_value(0, 3, 0));
    write_strobe(gq_regs::BANK_CMD, gq_regs::field("BANK_CMD_READ"), 4'hF, error);
    if (!error) gq_log::error("read of the active bank without pslverr");
    expect_register(gq_regs::DISARM_CAUSE, -1, 0, "refused read is not a protected write");
    write_strobe(gq_regs::BANK_CMD, gq_regs::field("BANK_CMD_WRITE"), 4'hF, error);
    if (!error) gq_log::error("write to the active bank without pslverr");
    expect_register(gq_regs::BANK_STATUS, -1, 1, "refused write");
    expect_register(gq_regs::DISARM_CAUSE, -1, gq_regs::field("CAUSE_PROT"),
                    "refused write to the active bank");

    // INTERRUPTS
    begin
      int none[$];
      bring_up_with(rec, all_cav, none, none);
    end
    env.wait_evals(3);
    env.write(gq_regs::IRQ_STATUS, 'h7FF);
    env.write(gq_regs::IRQ_ENABLE, 0);
    expect_register(gq_regs::IRQ_RAW, 'h461, 'h020, "raw with every latch clear");
    env.write(gq_regs::POLICY, gq_regs::field("POLICY_DROP"));
    env.write(gq_regs::POLICY, 0);
    expect_register(gq_regs::IRQ_RAW, 'h461, 'h021, "raw with latches set");
    check_irq(0, "TRIP raised, not enabled");
    env.write(gq_regs::IRQ_ENABLE, gq_regs::field("IRQ_TRIP"));
    check_irq(1, "TRIP raised and enabled");
    env.write(gq_regs::IRQ_STATUS, gq_regs::field("IRQ_TRIP"));
    check_irq(0, "TRIP cleared by W1C");
    expect_register(gq_regs::IRQ_RAW, 'h1, 'h1, "raw still shows the latches");
    env.write(gq_regs::IRQ_ENABLE, gq_regs::field("IRQ_SWAP"));
    drain_records("policy trip");
    env.clear_trips(all_cav);

    // W1C AND WC IN THE CYCLE OF A NEW EVENT
    // A lone beat 0 with TLAST set is a framing fault in the cycle it is accepted, and the
    // clear of its status bit or counter completes in that same cycle.
    frame_fault_with_write(gq_regs::MODULE_FAULT, 1, 0);
    expect_register(gq_regs::MODULE_FAULT, -1, 1, "W1C in the cycle of a framing fault");
    frame_fault_with_write(gq_regs::FAULT_FRAME, 0, 0);
    expect_register(gq_regs::FAULT_FRAME, -1, 1, "WC in the cycle of a framing fault");
    frame_fault_with_write(gq_regs::IRQ_STATUS, gq_regs::field("IRQ_STREAM"), 0);
    expect_register(gq_regs::IRQ_STATUS, gq_regs::field("IRQ_STREAM"), gq_regs::field("IRQ_STREAM"),
                    "W1C in the cycle of a stream fault");
    frame_fault_with_write(gq_regs::MODULE_FAULT, 1, 60);
    expect_register(gq_regs::MODULE_FAULT, -1, 0, "W1C 60 cycles after a framing fault");
    frame_fault_with_write(gq_regs::FAULT_FRAME, 0, 60);
    expect_register(gq_regs::FAULT_FRAME, -1, 0, "WC 60 cycles after a framing fault");

    // BANK PORT AT THE FULL APB RATE UNDER TRAFFIC
    // The burst starts at a trigger, so the evaluation's layer loads run beside it.
    env.write(gq_regs::DISARM_CAUSE, 'h3F);
    env.wait_evals(env.sb.evals_seen + 1);
    gq_log::info(
        $sformatf(
        "bank port burst from cycle %0d, trigger in cycle %0d", vif.cycle, env.sb.last_ref_cycle));
    bank_full_rate("bank port at the full APB rate under traffic");
    env.write(gq_regs::DISARM_CAUSE, 'h3F);
    env.write(gq_regs::IRQ_STATUS, 'h7FF);
    env.finish();
  endtask

  // BANK PORT AT THE APB EDGES
  // Each run goes out as one burst, every setup phase in the cycle after the previous
  // completion. Reads are held against the model by the scoreboard and against the values
  // below, which follow from the register descriptions.
  function void add_write(int addr, int data, bit error = 0);
    gq_apb_step step = new(1, addr, data, 0, error);
    run_steps.push_back(step);
  endfunction

  function void add_read(int addr, int expected, int mask = -1, bit error = 0);
    gq_apb_step step = new(0, addr, expected, mask, error);
    run_steps.push_back(step);
  endfunction

  function void add_word_write(int bank, int row, int half, int word[8]);
    add_write(gq_regs::BANK_ADDR, gq_regs::bank_addr_value(bank, row, half));
    for (int k = 0; k < 8; k++) add_write(gq_regs::bank_data(k), word[k]);
    add_write(gq_regs::BANK_CMD, gq_regs::field("BANK_CMD_WRITE"));
  endfunction

  function void add_word_read(int bank, int row, int half, int word[8]);
    add_write(gq_regs::BANK_ADDR, gq_regs::bank_addr_value(bank, row, half));
    add_write(gq_regs::BANK_CMD, gq_regs::field("BANK_CMD_READ"));
    for (int k = 0; k < 8; k++) add_read(gq_regs::bank_data(k), word[k]);
  endfunction

  function void random_word(output int word[8]);
    for (int k = 0; k < 8; k++) word[k] = $urandom() | 1;
  endfunction

  task drive_step(gq_apb_step step);
    int waits = 0;
    @(posedge vif.clk);
    vif.psel <= 1;
    vif.penable <= 0;
    vif.pwrite <= step.write;
    vif.paddr <= 12'(step.addr);
    vif.pwdata <= step.write ? step.data : $urandom();
    vif.pstrb <= step.write ? 4'hF : 4'h0;
    @(negedge vif.clk);
    step.setup = vif.cycle;
    if (step.write && step.addr == gq_regs::BANK_CMD)
      env.sb.post_bank_access(step.setup + 1, step.data);
    @(posedge vif.clk);
    vif.penable <= 1;
    forever begin
      @(negedge vif.clk);
      if (vif.pready === 1'b1) break;
      waits++;
      if (waits > env.apb.stuck_limit) return;
      @(posedge vif.clk);
    end
    step.completed = 1;
    step.done = vif.cycle;
    step.waits = waits;
    step.rdata = vif.prdata;
    step.pslverr = vif.pslverr;
    if (step.write) begin
      env.sb.post_write(step.addr, step.data, 4'hF, step.pslverr, step.done);
    end else begin
      env.sb.strict_read[step.done] = 1;
      env.sb.post_read(step.addr, step.rdata, step.pslverr, step.done);
    end
    env.apb.check_waits(step.write, step.addr, waits, step.setup);
  endtask

  // Port view of a burst, taken at every falling edge independently of the driver
  task watch_port();
    port_setups.delete();
    port_completions.delete();
    while (port_watch) begin
      @(negedge vif.clk);
      if (vif.psel === 1'b1 && vif.penable === 1'b0) port_setups.push_back(vif.cycle);
      if (vif.psel === 1'b1 && vif.penable === 1'b1 && vif.pready === 1'b1)
        port_completions.push_back(vif.cycle);
    end
  endtask

  // The caller holds the master's lock.
  task drive_steps(string what);
    port_watch = 1;
    fork
      watch_port();
      begin
        foreach (run_steps[n]) begin
          drive_step(run_steps[n]);
          if (!run_steps[n].completed) break;
        end
        @(posedge vif.clk);
        env.apb.idle();
        port_watch = 0;
      end
    join
    check_steps(what);
  endtask

  task check_steps(string what);
    int bank_waits = 0;
    foreach (run_steps[n]) begin
      gq_apb_step step = run_steps[n];
      string kind = "read";
      string name;
      if (step.write) kind = "write";
      name = $sformatf("%s, transfer %0d (%s 0x%03x)", what, n, kind, step.addr);
      if (!step.completed) begin
        gq_log::error($sformatf(
                      "%s: no pready within %0d cycles, run stopped", name, env.apb.stuck_limit));
        return;
      end
      if (step.pslverr != step.error)
        gq_log::error($sformatf("%s: pslverr %0d, expected %0d", name, step.pslverr, step.error));
      if (!step.write && ((step.rdata ^ step.data) & step.mask) != 0)
        gq_log::error(
            $sformatf(
            "%s: 0x%08x, expected 0x%08x under mask 0x%08x", name, step.rdata, step.data, step.mask
            ));
      if (step.write && step.addr == gq_regs::BANK_CMD && step.waits > bank_waits)
        bank_waits = step.waits;
    end

    // SETUP RIGHT AFTER EVERY COMPLETION
    if (port_setups.size() != run_steps.size() || port_completions.size() != run_steps.size()) begin
      gq_log::error($sformatf(
                    "%s: port saw %0d setups and %0d completions for %0d transfers",
                    what,
                    port_setups.size(),
                    port_completions.size(),
                    run_steps.size()
                    ));
      return;
    end
    foreach (run_steps[n]) begin
      if (port_completions[n] != run_steps[n].done)
        gq_log::error($sformatf(
                      "%s: transfer %0d completed in %0d at the port, %0d in the driver",
                      what,
                      n,
                      port_completions[n],
                      run_steps[n].done
                      ));
      if (n > 0 && port_setups[n] != port_completions[n-1] + 1)
        gq_log::error($sformatf(
                      "%s: setup of transfer %0d in cycle %0d, previous completion in %0d",
                      what,
                      n,
                      port_setups[n],
                      port_completions[n-1]
                      ));
    end
    gq_log::info($sformatf(
                 "%s: %0d transfers back to back, longest BANK_CMD wait %0d cycles",
                 what,
                 run_steps.size(),
                 bank_waits
                 ));
  endtask

  // The burst starts with its setup phase in the first cycle after reset.
  task steps_after_reset(string what);
    fork
      env.reset(4, 0, 0);
      begin
        wait (vif.rst_n === 1'b0);
        wait (vif.rst_n === 1'b1);
        @(negedge vif.clk);
        env.apb.lock.get(1);
        repeat (2) @(posedge vif.clk);
        drive_steps(what);
        env.apb.lock.put(1);
      end
    join
    if (run_steps[0].setup != vif.first_cycle)
      gq_log::error($sformatf(
                    "%s: first setup in cycle %0d, first cycle after reset %0d",
                    what,
                    run_steps[0].setup,
                    vif.first_cycle
                    ));
    foreach (run_steps[n])
      if (run_steps[n].addr == gq_regs::BANK_CMD && run_steps[n].completed) begin
        gq_log::info($sformatf(
                     "%s: first BANK_CMD completed %0d cycles after the first cycle",
                     what,
                     run_steps[n].done - vif.first_cycle
                     ));
        break;
      end
  endtask

  task bank_first_after_reset();
    int write_cmd = gq_regs::field("BANK_CMD_WRITE");
    int read_cmd = gq_regs::field("BANK_CMD_READ");
    int refused = gq_regs::field("BANK_STATUS_REFUSED");
    int reset_cause = gq_regs::field("CAUSE_RESET");
    int prot = gq_regs::field("CAUSE_PROT");
    int word[8];
    int junk[8];
    int zero[8] = '{default: 0};
    random_word(word);
    random_word(junk);

    // COMMANDS WITH THE RESET ADDRESS
    // BANK_ADDR resets to bank 0, the active bank, so the command is refused. The write is a
    // protected write.
    run_steps.delete();
    add_write(gq_regs::BANK_CMD, write_cmd, 1);
    add_read(gq_regs::BANK_STATUS, refused);
    add_read(gq_regs::DISARM_CAUSE, reset_cause | prot);
    add_read(gq_regs::bank_data(0), 0);
    steps_after_reset("write command first after reset");

    run_steps.delete();
    add_write(gq_regs::BANK_CMD, read_cmd, 1);
    add_read(gq_regs::BANK_STATUS, refused);
    add_read(gq_regs::DISARM_CAUSE, reset_cause);
    add_read(gq_regs::bank_data(0), 0);
    steps_after_reset("read command first after reset");

    // ADDRESS, DATA AND WRITE FROM THE FIRST CYCLE
    run_steps.delete();
    add_word_write(1, 5, 1, word);
    add_read(gq_regs::BANK_STATUS, 0);
    for (int k = 0; k < 8; k++) add_write(gq_regs::bank_data(k), junk[k]);
    add_word_read(1, 5, 1, word);
    add_word_read(1, 5, 0, zero);
    add_read(gq_regs::BANK_STATUS, 0);
    add_read(gq_regs::DISARM_CAUSE, reset_cause);
    steps_after_reset("address, data and write first after reset");

    // READ COMMAND INSIDE THE INIT PASS
    // The read must wait for the pass, so it loads the zero word the pass wrote.
    run_steps.delete();
    add_write(gq_regs::BANK_ADDR, gq_regs::bank_addr_value(1, 9, 0));
    for (int k = 0; k < 8; k++) add_write(gq_regs::bank_data(k), junk[k]);
    add_write(gq_regs::BANK_CMD, read_cmd);
    for (int k = 0; k < 8; k++) add_read(gq_regs::bank_data(k), 0);
    add_read(gq_regs::BANK_STATUS, 0);
    steps_after_reset("read command inside the init pass");
  endtask

  // Writes, refusals and reads of the bank port with no idle cycle. The caller clears
  // DISARM_CAUSE.PROT first.
  task bank_full_rate(string what);
    int bank = 1 - env.active_bank;
    int active = env.active_bank;
    int write_cmd = gq_regs::field("BANK_CMD_WRITE");
    int read_cmd = gq_regs::field("BANK_CMD_READ");
    int refused = gq_regs::field("BANK_STATUS_REFUSED");
    int prot = gq_regs::field("CAUSE_PROT");
    int rows[6] = '{0, 0, 1, 255, 256, 511};
    int halves[6] = '{0, 1, 0, 1, 0, 1};
    int words[6][8];
    int junk[8];
    int mixed_low[8];
    int mixed_high[8];
    foreach (words[n]) random_word(words[n]);
    random_word(junk);
    run_steps.delete();

    // WRITES
    foreach (rows[n]) begin
      add_word_write(bank, rows[n], halves[n], words[n]);
      if (n == 0) add_read(gq_regs::BANK_STATUS, 0);
    end

    // REFUSED COMMANDS
    // Both bits neither load BANK_DATA nor store it, and only the write to the active bank
    // counts as a protected write.
    add_write(gq_regs::BANK_ADDR, gq_regs::bank_addr_value(bank, rows[0], halves[0]));
    for (int k = 0; k < 8; k++) add_write(gq_regs::bank_data(k), junk[k]);
    add_write(gq_regs::BANK_CMD, write_cmd | read_cmd, 1);
    add_read(gq_regs::BANK_STATUS, refused);
    add_read(gq_regs::bank_data(0), junk[0]);
    add_read(gq_regs::DISARM_CAUSE, 0, prot);
    add_write(gq_regs::BANK_CMD, 0, 1);
    add_read(gq_regs::BANK_STATUS, refused);
    add_write(gq_regs::BANK_CMD, read_cmd);
    add_read(gq_regs::BANK_STATUS, 0);
    for (int k = 0; k < 8; k++) add_read(gq_regs::bank_data(k), words[0][k]);
    add_write(gq_regs::BANK_ADDR, gq_regs::bank_addr_value(active, 3, 1));
    add_write(gq_regs::BANK_CMD, read_cmd, 1);
    add_read(gq_regs::BANK_STATUS, refused);
    add_read(gq_regs::DISARM_CAUSE, 0, prot);
    add_read(gq_regs::bank_data(7), words[0][7]);
    add_write(gq_regs::BANK_CMD, write_cmd, 1);
    add_read(gq_regs::BANK_STATUS, refused);
    add_read(gq_regs::DISARM_CAUSE, prot, prot);
    add_read(gq_regs::BANK_ADDR, gq_regs::bank_addr_value(active, 3, 1));

    // READ BACK
    for (int n = 1; n < 6; n++) add_word_read(bank, rows[n], halves[n], words[n]);

    // BANK_DATA WRITES RIGHT AFTER A READ COMMAND
    // The write completes after the load, so it must win in its own word.
    mixed_low = words[2];
    mixed_low[0] = junk[1];
    add_write(gq_regs::BANK_ADDR, gq_regs::bank_addr_value(bank, rows[2], halves[2]));
    add_write(gq_regs::BANK_CMD, read_cmd);
    add_write(gq_regs::bank_data(0), mixed_low[0]);
    for (int k = 0; k < 8; k++) add_read(gq_regs::bank_data(k), mixed_low[k]);
    add_write(gq_regs::BANK_CMD, write_cmd);
    mixed_high = words[3];
    mixed_high[7] = junk[2];
    add_write(gq_regs::BANK_ADDR, gq_regs::bank_addr_value(bank, rows[3], halves[3]));
    add_write(gq_regs::BANK_CMD, read_cmd);
    add_write(gq_regs::bank_data(7), mixed_high[7]);
    add_write(gq_regs::BANK_CMD, write_cmd);

    // WRITE COMMANDS RIGHT AFTER A READ COMMAND
    // A copy to row 400 through BANK_DATA, then a write-back of the word just read, which
    // stores the copy's data if the write takes BANK_DATA from before the load.
    add_write(gq_regs::BANK_ADDR, gq_regs::bank_addr_value(bank, rows[4], halves[4]));
    add_write(gq_regs::BANK_CMD, read_cmd);
    add_write(gq_regs::BANK_ADDR, gq_regs::bank_addr_value(bank, 400, 0));
    add_write(gq_regs::BANK_CMD, write_cmd);
    add_write(gq_regs::BANK_ADDR, gq_regs::bank_addr_value(bank, rows[5], halves[5]));
    add_write(gq_regs::BANK_CMD, read_cmd);
    add_write(gq_regs::BANK_CMD, write_cmd);
    add_read(gq_regs::BANK_STATUS, 0);

    // EVERY CHANGED WORD
    add_word_read(bank, rows[2], halves[2], mixed_low);
    add_word_read(bank, rows[3], halves[3], mixed_high);
    add_word_read(bank, 400, 0, words[4]);
    add_word_read(bank, rows[5], halves[5], words[5]);
    add_word_read(bank, rows[0], halves[0], words[0]);
    add_read(gq_regs::BANK_STATUS, 0);

    env.apb.lock.get(1);
    drive_steps(what);
    env.apb.lock.put(1);
  endtask

  task check_irq(bit wanted, string what);
    env.wait_cycles(4);
    if (vif.irq !== wanted)
      gq_log::error($sformatf("%s: irq %b, expected %0d", what, vif.irq, wanted));
  endtask

  task frame_fault_with_write(int addr, int data, int write_offset);
    longint beat_cycle;
    longint done;
    wait_between_samples(n_cav - 1);
    env.stream.pause = 1;
    beat_cycle = vif.cycle + 8;
    fork
      write_at(addr, data, beat_cycle + write_offset, done);
      begin
        while (vif.cycle < beat_cycle - 1) @(negedge vif.clk);
        @(posedge vif.clk);
        vif.s_axis_tvalid <= 1;
        vif.s_axis_tdata  <= {16'hFFF0, 48'h0};
        vif.s_axis_tlast  <= 1;
        @(negedge vif.clk);
        if (vif.cycle != beat_cycle || vif.s_axis_tready !== 1'b1)
          gq_log::error($sformatf("lone beat 0 in cycle %0d, ready %b", vif.cycle, vif.s_axis_tready
                        ));
        env.sb.post_frame_fault(vif.cycle);
        @(posedge vif.clk);
        vif.s_axis_tvalid <= 0;
        vif.s_axis_tlast  <= 0;
      end
    join
    env.stream.pause = 0;
    if (done != beat_cycle + write_offset)
      gq_log::error($sformatf(
                    "write to 0x%03x completed in %0d, the beat in %0d", addr, done, beat_cycle));
  endtask

  // Reset values of the specification's register tables. The scoreboard holds the same reads
  // against the model.
  task check_reset_values(int scratch, int dropped);
    int regs  [$];
    int values[$];
    int masks [$];
    int value;
    regs = '{
        gq_regs::ID,
        gq_regs::BUILD,
        gq_regs::SCRATCH,
        gq_regs::STATUS,
        gq_regs::CAV_EN,
        gq_regs::POLICY,
        gq_regs::STALE_LIMIT,
        gq_regs::SKEW_LIMIT,
        gq_regs::DEADLINE,
        gq_regs::DIGEST,
        gq_regs::SWAP,
        gq_regs::ARM_STATUS,
        gq_regs::CRC_RESULT,
        gq_regs::DISARM_CAUSE,
        gq_regs::TRIP_HI,
        gq_regs::TRIP_LO,
        gq_regs::PERSIST,
        gq_regs::TRIP_STATUS,
        gq_regs::CLEAR_KEY,
        gq_regs::CLEAR_MASK,
        gq_regs::TRIP_FIFO_STAT,
        gq_regs::TRIP_POP,
        gq_regs::MAX_LATENCY,
        gq_regs::IRQ_STATUS,
        gq_regs::IRQ_ENABLE,
        gq_regs::IRQ_RAW,
        gq_regs::MODULE_FAULT,
        gq_regs::BANK_ADDR,
        gq_regs::BANK_CMD,
        gq_regs::BANK_STATUS,
        gq_regs::PM_CTRL,
        gq_regs::PM_POST,
        gq_regs::PM_STATUS,
        gq_regs::DMA_ADDR_LO,
        gq_regs::DMA_ADDR_HI,
        gq_regs::DMA_CTRL,
        gq_regs::DMA_STATUS
    };
    values = '{
        'h47514453,
        n_cav | env.n_ch << 8 | env.n_layers << 16 | 1 << 24,
        scratch,
        0,
        0,
        0,
        400,
        192,
        784,
        0,
        0,
        0,
        0,
        1,
        'h7F,
        'h7F,
        4,
        all_cav,
        0,
        0,
        0,
        0,
        0,
        0,
        0,
        'h21,
        0,
        0,
        0,
        0,
        0,
        64,
        0,
        0,
        0,
        0,
        0
    };
    foreach (regs[n]) masks.push_back(-1);
    masks[3] = ~1;  // INIT_DONE rises during the sweep
    for (int n = 0; n < 8; n++) begin
      regs.push_back(gq_regs::bank_data(n));
      values.push_back(0);
      masks.push_back(-1);
    end
    foreach (gq_regs::counters[n]) begin
      regs.push_back(gq_regs::counters[n]);
      values.push_back(gq_regs::counters[n] == gq_regs::DROPPED ? dropped : 0);
      masks.push_back(-1);
    end
    for (int c = 0; c < n_cav; c++) begin
      int per_cav[$] = '{
          gq_regs::fault_cav(c),
          gq_regs::sat_cav(c),
          gq_regs::fault_cause(c),
          gq_regs::refill(c),
          gq_regs::score(c),
          gq_regs::cal_kf(c),
          gq_regs::cal_kr(c),
          gq_regs::cal_ku(c),
          gq_regs::phi_ref(c)
      };
      foreach (per_cav[n]) begin
        regs.push_back(per_cav[n]);
        values.push_back(0);
        masks.push_back(-1);
      end
      for (int j = 0; j < 8; j++) begin
        regs.push_back(gq_regs::norm_off(c, j));
        values.push_back(0);
        masks.push_back(-1);
        regs.push_back(gq_regs::norm_scl(c, j));
        values.push_back(1);
        masks.push_back(-1);
      end
      regs.push_back(gq_regs::bs_pd(c));
      regs.push_back(gq_regs::bs_d(c));
      regs.push_back(gq_regs::bs_pr(c));
      repeat (3) begin
        values.push_back('h7FFFFFFF);
        masks.push_back(-1);
      end
    end
    foreach (regs[n]) begin
      env.read(regs[n], value);
      if ((value & masks[n]) != (values[n] & masks[n]))
        gq_log::error($sformatf("0x%03x reads 0x%08x, reset value 0x%08x", regs[n], value, values[n]
                      ));
    end
  endtask
endclass
