class gq_tests;
  gq_env           env;
  virtual gq_tb_if vif;
  int              n_cav;
  int              all_cav;
  int              rf;
  bit              background_apb;

  localparam int STEADY_WINDOWS = 24;

  function new(gq_env env);
    this.env = env;
    vif = env.vif;
    n_cav = env.n_cav;
    all_cav = env.all_cav;
    rf = env.rf;
  endfunction

  virtual task run(string name);
    case (name)
      "smoke": smoke();
      "e2e_quench": e2e_quench();
      "reset_traffic": reset_traffic();
      "swap_inflight": swap_inflight();
      "dma_backpressure": dma_backpressure();
      "dr_swap_no_digest": dr_swap_no_digest();
      "dr_bank_change_no_arm": dr_bank_change_no_arm();
      "dr_window_edge": dr_window_edge();
      "dr_lost_sample": dr_lost_sample();
      "dr_disabled_streams": dr_disabled_streams();
      "dr_large_latency": dr_large_latency();
      "dr_spread": dr_spread();
      "dr_refill_high_scores": dr_refill_high_scores();
      "dr_dead_cavity": dr_dead_cavity();
      "dr_norm_write": dr_norm_write();
      "dr_phase180": dr_phase180();
      "dr_gap_backstop": dr_gap_backstop();
      "dr_permit_rule": dr_permit_rule();
      "stream_faults": stream_faults();
      default: gq_log::error($sformatf("unknown test %s", name));
    endcase
  endtask

  // SHARED SEQUENCES
  // Steady records repeat, so one serves every build with the same cavity count.
  function string record_name(string scenario);
    if (scenario == "steady") return $sformatf("steady%0d", n_cav);
    return {scenario, "_", env.build_name};
  endfunction

  // Reset, configuration, bank 1 loaded and made active by a first swap, stream running and
  // every trip latch cleared.
  task bring_up_with(gq_record rec, int enable_mask, int extra_offset[$], int extra_value[$]);
    int digest;
    bit armed;
    env.reset();
    env.wait_init();
    env.configure(rec, enable_mask);
    foreach (extra_offset[k]) env.write(extra_offset[k], extra_value[k]);
    env.load_bank(1, env.image);
    env.write_digest(1, digest);
    env.start_traffic(rec);
    env.swap(1, armed);
    if (armed) gq_log::error("a bank-changing swap armed the block");
    env.clear_trips(all_cav);
  endtask

  task bring_up(gq_record rec, int enable_mask);
    int none[$];
    bring_up_with(rec, enable_mask, none, none);
  endtask

  function void expect_at_least(string what, int seen, int wanted);
    if (seen < wanted) gq_log::error($sformatf("%s: %0d, at least %0d needed", what, seen, wanted));
  endfunction

  task expect_register(int addr, int mask, int wanted, string what);
    int value;
    env.read_settled(addr, value);
    if ((value & mask) != (wanted & mask))
      gq_log::error($sformatf(
                    "%s: register 0x%03x reads 0x%08x, expected 0x%08x under 0x%08x",
                    what,
                    addr,
                    value,
                    wanted,
                    mask
                    ));
  endtask

  task expect_armed(bit wanted, string what);
    int value;
    env.read_settled(gq_regs::STATUS, value);
    if (((value & gq_regs::field("STATUS_ARMED")) != 0) != wanted)
      gq_log::error($sformatf(
                    "%s: STATUS.armed %0d, expected %0d",
                    what,
                    (value & gq_regs::field(
                        "STATUS_ARMED"
                    )) != 0,
                    wanted
                    ));
    if (gqm_armed() != wanted)
      gq_log::error(
          $sformatf(
          "%s: the model gives armed %0d, the test expected %0d", what, gqm_armed(), wanted));
  endtask

  // Every decision after arming trips, so the first armed evaluation trips every enabled cavity.
  function void all_trip_levels(ref int offsets[$], ref int values[$], input int persist = 1);
    offsets = {gq_regs::TRIP_HI, gq_regs::TRIP_LO, gq_regs::PERSIST};
    values  = {'h80, 'h80, persist};
  endfunction

  // BS_PR of 0 makes the cavity's next sample hit. Both writes land at least 56 cycles after
  // a sample of the cavity and well before its next one, so that no sample is between its
  // acceptance and its comparison when the level changes. The interface specification does
  // not say which level such a sample would use.
  task force_backstop_trip(int c);
    int trips = env.sb.trips_seen;
    wait_between_samples(c);
    env.write(gq_regs::bs_pr(c), 0);
    env.wait_model_trips(trips + 1, 4);
    if (env.sb.trips_seen == trips)
      gq_log::error($sformatf("backstop trip of cavity %0d not seen", c));
    while (vif.cycle < env.stream.last_accept[c] + 56) @(negedge vif.clk);
    env.write(gq_regs::bs_pr(c), 'h7FFFFFFF);
  endtask

  task wait_between_samples(int c);
    longint latest = env.stream.last_accept[c];
    longint limit = vif.cycle + 4 * env.TICK;
    while (env.stream.last_accept[c] == latest && vif.cycle < limit) @(negedge vif.clk);
    while (vif.cycle < env.stream.last_accept[c] + 56) @(negedge vif.clk);
  endtask

  task pop_all_trips(int count, int expect_cause);
    int rec[5];
    for (int n = 0; n < count; n++) begin
      env.pop_trip(rec);
      if (gq_regs::get("TRIP_REC0_CAUSE", rec[0]) != expect_cause)
        gq_log::error($sformatf(
                      "trip record of cavity %0d has cause %0b, expected %0b",
                      gq_regs::get(
                          "TRIP_REC0_CAV", rec[0]
                      ),
                      gq_regs::get(
                          "TRIP_REC0_CAUSE", rec[0]
                      ),
                      expect_cause
                      ));
    end
  endtask

  task run_background_apb();
    int value;
    while (background_apb) begin
      env.write(gq_regs::SCRATCH, $urandom());
      env.read(gq_regs::SCRATCH, value);
      env.read(gq_regs::EVAL_COUNT, value);
      env.wait_cycles($urandom_range(40, 1));
    end
  endtask

  // SMOKE
  task smoke();
    int value;
    int digest;
    bit armed;
    gq_record rec = env.load_record(record_name("steady"));
    if (rec == null) return;

    env.stream.set_record(rec);
    env.reset(4, 1);
    env.read(gq_regs::ID, value);
    if (value != gq_regs::field("ID_VALUE")) gq_log::error($sformatf("ID reads 0x%08x", value));
    env.read(gq_regs::BUILD, value);
    if (gq_regs::get(
            "BUILD_N_CAV", value
        ) != n_cav || gq_regs::get(
            "BUILD_N_CH", value
        ) != env.n_ch || gq_regs::get(
            "BUILD_N_LAYERS", value
        ) != env.n_layers)
      gq_log::error($sformatf("BUILD reads 0x%08x", value));
    env.write(gq_regs::SCRATCH, 'h5A5AC3C3);
    env.read(gq_regs::SCRATCH, value);
    env.read(gq_regs::DROPPED, value);
    env.wait_init();

    // The generator's digest comes from zlib, so it checks the model's digest too.
    env.write(gq_regs::IRQ_ENABLE, gq_regs::field("IRQ_SWAP"));
    env.write_regs_file();
    env.load_bank(1, env.image);
    env.wait_cycles(3);
    if (gqm_digest(1) != env.image.digest)
      gq_log::error($sformatf(
                    "model digest 0x%08x, generator digest 0x%08x", gqm_digest(1), env.image.digest
                    ));
    env.read_bank_word(1, 0, 0);
    env.read_bank_word(1, gqm_image_rows() - 1, 1);
    env.read_bank_word(0, 3, 1);

    env.write_calibration(rec);
    env.write(gq_regs::CAV_EN, all_cav);
    env.write_digest(1, digest);
    env.start_traffic(rec);
    env.swap(1, armed);
    if (armed) gq_log::error("a bank-changing swap armed the block");
    expect_register(gq_regs::CRC_RESULT, -1, digest, "digest walk over bank 1");
    env.clear_trips(all_cav);
    env.wait_evals(STEADY_WINDOWS);
    env.finish();
    expect_at_least("evaluations checked", env.sb.evals_checked, STEADY_WINDOWS - 4);
  endtask

  // END TO END QUENCH
  // TRIP_HI, TRIP_LO and PERSIST are those of the weight set's register file, which the
  // generator chose from its own training records. Once armed, the quench cavity alone must
  // trip, on a decision inside its precursor, and the model gives the evaluation.
  task e2e_quench();
    gq_record rec = env.load_record(record_name("quench"));
    int target, precursor, collapse, armed_at, trips, alarm, level_hi, level_lo, persist;
    int rec_words[5];
    int expected[5];
    int scores[8];
    int valid, flags;
    longint trip_cycle, ref_cycle;
    longint features[8];
    bit armed;
    if (rec == null) return;
    if (rec.event_cavity.size() == 0) begin
      gq_log::error("quench record has no events");
      return;
    end
    target = rec.event_cavity[0];
    precursor = rec.event_precursor[0] / 8;
    collapse = rec.event_collapse[0] / 8;

    bring_up(rec, all_cav);
    env.read(gq_regs::TRIP_HI, level_hi);
    env.read(gq_regs::TRIP_LO, level_lo);
    env.read(gq_regs::PERSIST, persist);
    gq_log::info($sformatf(
                 "quench cavity %0d: precursor from evaluation %0d, collapse at %0d, TRIP_HI %0d TRIP_LO %0d PERSIST %0d"
                     ,
                 target,
                 precursor,
                 collapse,
                 signed'(8'(level_hi)),
                 signed'(8'(level_lo)),
                 persist
                 ));
    env.wait_refill(all_cav);
    env.arm(armed);
    armed_at = env.sb.evals_seen;
    expect_armed(1, "arming after the refill");
    gq_log::info($sformatf("armed after evaluation %0d", armed_at - 1));
    if (armed_at >= precursor) gq_log::error("armed after the precursor started");

    trips = env.sb.trips_seen;
    env.wait_evals(collapse);
    env.wait_cycles(900);
    if (env.sb.trips_seen != trips + 1) begin
      gq_log::error($sformatf(
                    "model gives %0d trips between arming and the collapse, expected one network trip of cavity %0d"
                        ,
                    env.sb.trips_seen - trips,
                    target
                    ));
      env.finish();
      return;
    end
    void'(gqm_trip_get(trips, expected, trip_cycle));
    alarm = -1;
    for (int e = armed_at; e < env.sb.evals_seen; e++) begin
      void'(gqm_eval_get(e, ref_cycle, valid, features, scores, flags));
      if (ref_cycle == trip_cycle) alarm = e;
    end
    gq_log::info($sformatf(
                 "model alarm at evaluation %0d, %0d before the collapse", alarm, collapse - alarm
                 ));
    if ((expected[0] & 7) != target || gq_regs::get(
            "TRIP_REC0_CAUSE", expected[0]
        ) != gq_regs::field(
            "TRIP_CAUSE_NET"
        ) || alarm < precursor || alarm >= collapse)
      gq_log::error($sformatf(
                    "model trip REC0 0x%08x at evaluation %0d, expected a network trip of cavity %0d at %0d to %0d"
                        ,
                    expected[0],
                    alarm,
                    target,
                    precursor,
                    collapse - 1
                    ));
    expect_at_least("network drops measured", env.permits.net_drops, 1);
    env.pop_trip(rec_words);
    if ((rec_words[0] & 'h00FF_01FF) != (expected[0] & 'h00FF_01FF))
      gq_log::error($sformatf("trip record REC0 0x%08x, model 0x%08x", rec_words[0], expected[0]));
    env.wait_evals(env.sb.evals_seen + 4);
    env.finish();
  endtask

  // RESET UNDER TRAFFIC
  task reset_traffic();
    gq_record rec = env.load_record(record_name("steady"));
    int offsets[$];
    int values[$];
    int value;
    bit armed;
    if (rec == null) return;
    all_trip_levels(offsets, values);
    bring_up_with(rec, all_cav, offsets, values);
    env.write(gq_regs::PM_CTRL, gq_regs::field("PM_CTRL_CAPTURE"));
    env.write(gq_regs::PM_POST, 1);
    env.wait_evals(4);
    force_backstop_trip(0);
    env.wait_evals(env.sb.evals_seen + 3);

    // DRAIN, APB AND STREAM IN FLIGHT
    env.memory.aw_ready_percent = 30;
    env.memory.w_ready_percent = 30;
    env.memory.b_delay_max = 50;
    env.memory.expect_drain(64'h0000_0040_0000_0000);
    env.write(gq_regs::DMA_ADDR_LO, 0);
    env.write(gq_regs::DMA_ADDR_HI, 'h40);
    env.write(gq_regs::DMA_CTRL, gq_regs::field("DMA_CTRL_START"));
    background_apb = 1;
    fork
      run_background_apb();
    join_none
    env.wait_cycles(300 + $urandom_range(400, 0));
    gq_log::info($sformatf("reset under traffic, %0d bursts written so far", env.memory.bursts));
    env.reset($urandom_range(9, 2), 1);
    env.memory.expect_sequential = 0;
    background_apb = 0;

    // RECOVERY
    env.wait_init();
    env.configure(rec, all_cav);
    foreach (offsets[k]) env.write(offsets[k], values[k]);
    env.load_bank(1, env.image);
    env.write_digest(1, value);
    env.swap(1, armed);
    if (armed) gq_log::error("a bank-changing swap armed the block");
    env.clear_trips(all_cav);
    env.wait_evals(rf / 2);
    env.arm(armed);
    if (armed) gq_log::error("the block armed before its refill");
    expect_armed(0, "arming halfway through the refill");
    env.wait_refill(all_cav);
    if (env.sb.trips_by_cause[0] != 0 || env.permits.net_drops != 0)
      gq_log::error("a network trip came before the refill");
    env.arm(armed);
    expect_armed(1, "arming after the refill");
    env.wait_evals(env.sb.evals_seen + 2);
    env.wait_cycles(900);
    expect_at_least("network trips after arming", env.sb.trips_by_cause[0], n_cav);
    pop_all_trips(n_cav, gq_regs::field("TRIP_CAUSE_NET"));
    env.finish();
  endtask

  // SWAP WHILE AN EVALUATION RUNS
  task swap_inflight();
    gq_record rec = env.load_record(record_name("steady"));
    gq_image other;
    int delays[$] = {20, 150, 420, 700, 790, 1000, 1310};
    int value;
    bit armed;
    if (rec == null) return;
    other = env.image.variant(env.n_ch, env.n_layers);
    bring_up(rec, all_cav);
    env.load_bank(0, other);
    foreach (delays[n]) begin
      int index = env.sb.evals_seen;
      longint ref_cycle;
      longint features[8];
      int scores[8];
      int valid, flags;
      env.wait_evals(index + 1);
      void'(gqm_eval_get(index, ref_cycle, valid, features, scores, flags));
      while (vif.cycle < ref_cycle + delays[n]) @(negedge vif.clk);
      gq_log::info($sformatf("swap requested %0d cycles after trigger %0d", delays[n], index));
      env.swap(1 - env.active_bank, armed);
      if (armed) gq_log::error("a bank-changing swap armed the block");
      env.read(gq_regs::ARM_STATUS, value);
      if ((value & (gq_regs::field("ARM_LAST_SAME") | gq_regs::field("ARM_LAST_ARMED"))) != 0)
        gq_log::error($sformatf("ARM_STATUS 0x%08x after a bank-changing swap", value));
    end
    env.wait_refill(all_cav);
    env.write_digest(env.active_bank, value);
    env.arm(armed);
    expect_armed(1, "same-bank swap after the refill");
    env.wait_evals(env.sb.evals_seen + 2);
    env.finish();
  endtask

  // DRAIN UNDER BACKPRESSURE
  task dma_backpressure();
    gq_record rec = env.load_record(record_name("steady"));
    longint unsigned base = 64'h0000_0012_3450_0000;
    int value;
    int capture_trip;
    longint limit;
    if (rec == null) return;
    bring_up(rec, all_cav);
    env.write(gq_regs::PM_CTRL, gq_regs::field("PM_CTRL_CAPTURE"));
    env.write(gq_regs::PM_POST, 8);
    env.wait_evals(12);
    capture_trip = env.sb.trips_seen;
    force_backstop_trip(1 % n_cav);
    wait_frozen(12);

    // BACKPRESSURE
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
    env.wait_cycles(3000);
    env.read(gq_regs::DMA_STATUS, value);
    if ((value & gq_regs::field("DMA_STATUS_BUSY")) == 0) gq_log::error("drain not running");
    force_backstop_trip(2 % n_cav);
    wait_dma(gq_regs::field("DMA_STATUS_DONE"), 600000);
    gq_log::info($sformatf(
                 "drain: %0d bursts, most outstanding %0d, longest stalls AW %0d W %0d, longest B wait %0d"
                     ,
                 env.memory.bursts,
                 env.memory.max_outstanding,
                 env.memory.longest_aw_stall,
                 env.memory.longest_w_stall,
                 env.memory.longest_b_wait
                 ));
    if (env.memory.bursts != 385 || env.memory.beats != 6160 || env.memory.responses != 385)
      gq_log::error($sformatf(
                    "drain wrote %0d bursts and %0d beats with %0d responses",
                    env.memory.bursts,
                    env.memory.beats,
                    env.memory.responses
                    ));
    check_drain(base, capture_trip, 8);
    env.read(gq_regs::IRQ_STATUS, value);
    if ((value & gq_regs::field("IRQ_DMA_DONE")) == 0) gq_log::error("IRQ_STATUS.DMA_DONE not set");

    // ERROR RESPONSE
    env.write(gq_regs::DMA_STATUS, 'hE);
    env.memory.stall_per_mille = 0;
    env.memory.error_burst = 37;
    env.memory.error_code = 2;
    env.memory.expect_drain(base + 64'h10_0000);
    env.write(gq_regs::DMA_ADDR_LO, int'(base[31:0]) + 'h10_0000);
    env.write(gq_regs::DMA_CTRL, gq_regs::field("DMA_CTRL_START"));
    wait_dma(gq_regs::field("DMA_STATUS_ERROR"), 200000);
    env.read(gq_regs::DMA_STATUS, value);
    if (gq_regs::get("DMA_STATUS_BRESP", value) != 2)
      gq_log::error($sformatf("DMA_STATUS 0x%08x, expected response 2", value));
    if (env.memory.responses != env.memory.bursts)
      gq_log::error("drain stopped with responses outstanding");
    env.read(gq_regs::IRQ_STATUS, value);
    if ((value & gq_regs::field("IRQ_DMA_ERR")) == 0) gq_log::error("IRQ_STATUS.DMA_ERR not set");
    env.memory.error_burst = -1;
    env.finish();
    expect_at_least("backstop drops measured", env.permits.backstop_drops, 2);
  endtask

  task wait_frozen(int ticks);
    int value;
    longint limit = vif.cycle + longint'(ticks) * env.TICK;
    do begin
      env.wait_cycles(200);
      env.read(gq_regs::PM_STATUS, value);
    end while ((value & gq_regs::field(
        "PM_STATUS_FROZEN"
    )) == 0 && vif.cycle < limit);
    if ((value & gq_regs::field("PM_STATUS_FROZEN")) == 0)
      gq_log::error("post-mortem buffer never froze");
  endtask

  task wait_dma(int bit_mask, int cycles);
    int value;
    longint limit = vif.cycle + cycles;
    do begin
      env.wait_cycles(500);
      env.read(gq_regs::DMA_STATUS, value);
    end while ((value & bit_mask) == 0 && vif.cycle < limit);
    if ((value & bit_mask) == 0)
      gq_log::error($sformatf("DMA_STATUS 0x%08x after %0d cycles", value, cycles));
  endtask

  // The drained header and the 512 tick records against the model. Record r holds slot
  // oldest + r, which holds evaluation written - 512 + r, or zero before the first write.
  function void check_drain(longint unsigned base, int capture_trip, int post);
    longint unsigned header = env.memory.read64(base);
    int oldest = int'(header[63:48]);
    int written;
    int rec[5];
    longint trip_cycle;
    int mismatches = 0;
    int checked = 0;
    if (header[15:0] != 16'h5147 || header[31:24] != 8'(n_cav) || header[47:32] != 16'd512)
      gq_log::error($sformatf("drain header beat 0 is %016x", header));
    written = env.sb.evals_seen - ((env.sb.evals_seen - oldest) % 512 + 512) % 512;
    if (gqm_trip_get(capture_trip, rec, trip_cycle) < 0)
      gq_log::error("no capture trip in the model");
    else begin
      longint unsigned beat1 = env.memory.read64(base + 8);
      longint unsigned beat2 = env.memory.read64(base + 16);
      longint unsigned beat3 = env.memory.read64(base + 24);
      longint unsigned ticked = 64'(env.sb.record_tick_time(capture_trip));
      int seen[5] = '{
          int'(beat1[31:0]),
          int'(beat1[63:32]),
          int'(beat2[31:0]),
          int'(beat2[63:32]),
          int'(beat3[31:0])
      };
      bit score_ok = seen[0] == rec[0] ||
          (((seen[0] ^ rec[0]) & ~32'h00FF_0000) == 0 && env.sb.record_score_allowed(
          capture_trip, seen[0] >> 16
      ));
      bit time_ok = beat2 == {32'(rec[3]), 32'(rec[2])} || beat2 == ticked;
      if (!score_ok || !time_ok || seen[1] != rec[1] || beat3[63:32] != 32'(post))
        gq_log::error($sformatf(
                      "drain header beats 1 to 3 are %016x %016x %016x", beat1, beat2, beat3));
      env.check_offset(seen, rec[4]);
    end
    for (int b = 4; b < 16; b++)
    if (env.memory.read64(base + 8 * b) != 0)
      gq_log::error($sformatf("drain header beat %0d is not zero", b));
    for (int r = 0; r < 512; r++) begin
      int index = written - 512 + r;
      int words[24];
      int mask[24];
      longint unsigned record_base = base + 128 + 96 * r;
      if (index < 0) begin
        for (int k = 0; k < 24; k++) begin
          words[k] = 0;
          mask[k]  = -1;
        end
      end else void'(gqm_tick_record(index, words, mask));
      for (int b = 0; b < 12; b++) begin
        longint unsigned beat = env.memory.read64(record_base + 8 * b);
        longint unsigned expected = {32'(words[2*b+1]), 32'(words[2*b])};
        longint unsigned exact = {32'(mask[2*b+1]), 32'(mask[2*b])};
        if (!env.memory.present(record_base + 8 * b) || ((beat ^ expected) & exact) != 0) begin
          mismatches++;
          if (mismatches <= 8)
            gq_log::error($sformatf(
                          "drained record %0d (evaluation %0d) beat %0d: %016x, model %016x under %016x"
                              ,
                          r,
                          index,
                          b,
                          beat,
                          expected,
                          exact
                          ));
        end
      end
      checked++;
    end
    gq_log::info($sformatf(
                 "drained %0d records checked, newest evaluation %0d, %0d beats differ",
                 checked,
                 written - 1,
                 mismatches
                 ));
  endfunction

  // DESIGN REVIEW CASES
  task dr_swap_no_digest();
    gq_record rec = env.load_record(record_name("steady"));
    gq_image other;
    bit armed;
    if (rec == null) return;
    other = env.image.variant(env.n_ch, env.n_layers);
    bring_up(rec, all_cav);
    env.wait_refill(all_cav);
    env.arm(armed);
    expect_armed(1, "arming after the refill");
    env.load_bank(0, other);
    expect_armed(1, "after loading the inactive bank");
    env.swap(0, armed);
    if (armed) gq_log::error("a swap without a new digest left the block armed");
    expect_armed(0, "swap to a new bank without a new digest");
    expect_register(gq_regs::DISARM_CAUSE, gq_regs::field("CAUSE_SWAP"), gq_regs::field("CAUSE_SWAP"
                    ), "digest mismatch cause");
    expect_register(gq_regs::ARM_STATUS, gq_regs::field("ARM_LAST_DIGEST") | gq_regs::field(
                    "ARM_LAST_SAME"), 0, "swap outcome");
    env.wait_evals(env.sb.evals_seen + 3);
    env.finish();
  endtask

  // Bank 0 gets the image that bank 1 holds, so the swap to it changes only the bank.
  task dr_bank_change_no_arm();
    gq_record rec = env.load_record(record_name("steady"));
    int digest;
    bit armed;
    if (rec == null) return;
    bring_up(rec, all_cav);
    env.wait_refill(all_cav);
    env.load_bank(0, env.image);
    env.write_digest(0, digest);
    if (digest != gqm_digest(1)) gq_log::error("banks with the same image give different digests");
    env.write(gq_regs::DISARM_CAUSE, 'h3F);
    env.swap(0, armed);
    if (armed) gq_log::error("a bank-changing swap armed the block");
    expect_armed(0, "bank-changing swap with every other check met");
    expect_register(gq_regs::ARM_STATUS, gq_regs::field("ARM_LAST_DIGEST") | gq_regs::field(
                    "ARM_LAST_REFILL") | gq_regs::field("ARM_LAST_CAUSE") | gq_regs::field(
                    "ARM_LAST_SAME") | gq_regs::field("ARM_LAST_ARMED"), gq_regs::field(
                    "ARM_LAST_DIGEST") | gq_regs::field("ARM_LAST_REFILL") | gq_regs::field(
                    "ARM_LAST_CAUSE"), "bank-changing swap outcome");
    env.wait_evals(env.sb.evals_seen + rf / 2);
    env.arm(armed);
    expect_armed(0, "same-bank swap halfway through the refill");
    env.wait_refill(all_cav);
    env.arm(armed);
    expect_armed(1, "same-bank swap after the full refill");
    env.wait_evals(env.sb.evals_seen + 2);
    env.finish();
  endtask

  // From the third window after bring-up on, every window's last sample lands within six
  // cycles of a tick strobe, either side. Window w closes 1,180 cycles after the anchor plus
  // 1,332 w plus its shift.
  task dr_window_edge();
    gq_record rec = env.load_record(record_name("steady"));
    int windows = 40;
    int first;
    longint close_offset;
    if (rec == null) return;
    bring_up(rec, all_cav);
    first = env.stream.window_of(env.stream.next_k) + 3;
    for (int w = first; w < first + windows + 8; w++) env.stream.window_shift[w] = w % 13 - 6;
    close_offset = (longint'(7) * 333) / 2 + 2 * n_cav - 1;
    env.timing.next_tick = env.stream.anchor + close_offset +
        longint'(first - env.stream.window_of(0)) * env.TICK;
    env.wait_evals(env.sb.evals_seen + windows);
    expect_register(gq_regs::FAULT_STALE, -1, 0, "stale faults");
    expect_register(gq_regs::DISARM_CAUSE, gq_regs::field("CAUSE_STREAM"), 0, "stream cause");
    for (int c = 0; c < n_cav; c++) expect_register(gq_regs::fault_cause(c), -1, 0, "fault cause");
    env.finish();
    expect_at_least("evaluations checked", env.sb.evals_checked, windows);
  endtask

  task dr_lost_sample();
    gq_record rec = env.load_record(record_name("steady"));
    int c = 2 % n_cav;
    int lost_k;
    longint ref_cycle;
    longint features[8];
    int scores[8];
    int valid, flags;
    if (rec == null) return;
    bring_up(rec, all_cav);
    env.wait_evals(6);
    lost_k = env.stream.next_k + 19;
    env.stream.skip_at[8*lost_k+c] = 1;
    env.wait_evals(env.sb.evals_seen + 8);
    expect_register(gq_regs::FAULT_GAP, -1, 1, "gap faults");
    expect_register(gq_regs::fault_cause(c), -1, gq_regs::field("FAULT_CAUSE_GAP"), "fault cause");
    expect_register(gq_regs::fault_cav(c), -1, 1, "cavity fault count");
    expect_register(gq_regs::DISARM_CAUSE, gq_regs::field("CAUSE_STREAM"), gq_regs::field(
                    "CAUSE_STREAM"), "stream cause");
    void'(gqm_eval_get(env.sb.evals_seen - 1, ref_cycle, valid, features, scores, flags));
    if (valid != all_cav) gq_log::error($sformatf("windows after recovery: valid 0x%02x", valid));
    if (gqm_refill(c) < 3)
      gq_log::error($sformatf("refill of cavity %0d is %0d after recovery", c, gqm_refill(c)));
    env.write(gq_regs::fault_cause(c), 7);
    env.write(gq_regs::DISARM_CAUSE, 'h3F);
    env.write(gq_regs::IRQ_STATUS, 'h7FF);
    expect_register(gq_regs::fault_cause(c), -1, 0, "fault cause after clearing");
    env.wait_evals(env.sb.evals_seen + 3);
    env.finish();
  endtask

  task dr_disabled_streams();
    gq_record rec = env.load_record(record_name("steady"));
    int off = 3 % n_cav;
    int mask = all_cav & ~(1 << off);
    int offsets[$];
    int values[$];
    bit armed;
    if (rec == null) return;
    if (n_cav < 2) begin
      gq_log::error("the test needs two cavities");
      return;
    end
    all_trip_levels(offsets, values);
    bring_up_with(rec, mask, offsets, values);
    env.wait_refill(mask);
    env.arm(armed);
    expect_armed(1, "arming with a disabled cavity streaming");
    env.wait_evals(env.sb.evals_seen + 2);
    env.wait_cycles(900);
    if (env.sb.trips_by_cause[0] != n_cav - 1)
      gq_log::error(
          $sformatf(
          "model gives %0d network trips, expected %0d", env.sb.trips_by_cause[0], n_cav - 1));
    expect_register(gq_regs::TRIP_STATUS, all_cav, mask, "trip latches");
    expect_at_least("network drops measured", env.permits.net_drops, n_cav - 1);
    pop_all_trips(n_cav - 1, gq_regs::field("TRIP_CAUSE_NET"));
    env.finish();
  endtask

  // Every cavity trips at the first decision after arming.
  task dr_large_latency();
    gq_record rec = env.load_record(record_name("steady"));
    int offsets[$];
    int values[$];
    bit armed;
    if (rec == null) return;
    if (env.build_name != "large") gq_log::error("dr_large_latency runs on the large build");
    all_trip_levels(offsets, values);
    bring_up_with(rec, all_cav, offsets, values);
    env.wait_refill(all_cav);
    env.arm(armed);
    expect_armed(1, "arming after the refill");
    env.wait_evals(env.sb.evals_seen + 2);
    env.wait_cycles(900);
    expect_at_least("network drops measured", env.permits.net_drops, n_cav);
    pop_all_trips(n_cav, gq_regs::field("TRIP_CAUSE_NET"));
    env.finish();
  endtask

  task dr_spread();
    gq_record rec = env.load_record(record_name("steady"));
    if (rec == null) return;
    env.stream.spread = 1;
    env.stream.gap_percent = 30;
    env.stream.gap_max = 3;
    bring_up(rec, all_cav);
    env.wait_evals(30);
    expect_register(gq_regs::DISARM_CAUSE, gq_regs::field("CAUSE_STREAM"), 0, "stream cause");
    for (int c = 0; c < n_cav; c++) expect_register(gq_regs::fault_cause(c), -1, 0, "fault cause");
    env.finish();
    expect_at_least("evaluations checked", env.sb.evals_checked, 26);
  endtask

  // Scores sit above TRIP_HI through the refill. With PERSIST 3 the third decision after
  // arming trips, and nothing trips at the swap itself.
  task dr_refill_high_scores();
    gq_record rec = env.load_record(record_name("steady"));
    int offsets[$];
    int values[$];
    int armed_at;
    bit armed;
    if (rec == null) return;
    all_trip_levels(offsets, values, 3);
    bring_up_with(rec, all_cav, offsets, values);
    env.wait_refill(all_cav);
    env.arm(armed);
    expect_armed(1, "arming after the refill");
    armed_at = env.sb.evals_seen;
    env.wait_evals(armed_at + 2);
    env.wait_cycles(900);
    expect_register(gq_regs::TRIP_STATUS, all_cav, 0, "trip latches two decisions after arming");
    if (env.sb.trips_seen != 0 || env.permits.net_drops != 0)
      gq_log::error("a trip came within two decisions of arming");
    env.wait_evals(armed_at + 3);
    env.wait_cycles(900);
    expect_at_least("network drops measured", env.permits.net_drops, n_cav);
    pop_all_trips(n_cav, gq_regs::field("TRIP_CAUSE_NET"));
    env.finish();
  endtask

  task dr_dead_cavity();
    gq_record rec = env.load_record(record_name("steady"));
    int dead = 5 % n_cav;
    int back_k;
    bit armed;
    if (rec == null) return;
    bring_up(rec, all_cav);
    env.wait_evals(10);
    env.stream.dead_from[dead] = env.stream.next_k + 11;
    env.stream.dead_to[dead] = env.stream.next_k + 11 + 24;
    back_k = env.stream.dead_to[dead];
    env.wait_evals(env.sb.evals_seen + 3);
    expect_register(gq_regs::fault_cause(dead), gq_regs::field("FAULT_CAUSE_STALE"), gq_regs::field(
                    "FAULT_CAUSE_STALE"), "stale cause");
    expect_register(gq_regs::refill(dead), -1, 0, "refill while faulted");
    while (env.stream.next_k < back_k + 8) @(negedge vif.clk);
    env.wait_refill(all_cav & ~(1 << dead));
    if (gqm_refill(dead) >= rf)
      gq_log::error("the returning cavity refilled too early for the test");
    env.arm(armed);
    expect_armed(0, "arming before the returning cavity refilled");
    expect_register(gq_regs::ARM_STATUS, gq_regs::field("ARM_LAST_REFILL"), 0, "refill check");
    env.wait_refill(all_cav);
    env.arm(armed);
    expect_armed(1, "arming after the returning cavity refilled");
    env.wait_evals(env.sb.evals_seen + 2);
    env.finish();
  endtask

  task dr_norm_write();
    gq_record rec = env.load_record(record_name("steady"));
    int c = 2 % n_cav;
    int value;
    bit armed;
    if (rec == null) return;
    bring_up(rec, all_cav);
    env.wait_evals(8);
    env.read(gq_regs::norm_scl(c, 0), value);
    if (gq_norm_scl_value(value & 'hFFFF, value >> 16) != value)
      gq_log::error($sformatf("NORM_SCL 0x%08x does not match the header's field layout", value));
    env.write(gq_regs::norm_scl(c, 0), gq_norm_scl_value(value & 'hFFFF, value >> 16));
    env.wait_refill(all_cav & ~(1 << c));
    if (gqm_refill(c) >= rf) gq_log::error("the written cavity refilled too early for the test");
    env.arm(armed);
    expect_armed(0, "arming before the written cavity refilled");
    env.wait_refill(all_cav);
    env.arm(armed);
    expect_armed(1, "arming after the written cavity refilled");
    env.wait_evals(env.sb.evals_seen + 2);
    env.finish();
  endtask

  // The named cavity's probe-forward phase sits at half a turn. With PHI_REF from the
  // record's calibration its phase feature is steady near zero. With PHI_REF at 0 the window
  // mean itself sits at half a turn and must follow the wrapped average. The features the
  // network used are read back through the post-mortem drain.
  task dr_phase180();
    gq_record rec = env.load_record(record_name("phase180"));
    longint unsigned base = 64'h0000_0000_8000_0000;
    int target;
    int capture_trip;
    int calibrated_end;
    int lowest, highest, step;
    if (rec == null) return;
    target = rec.event_cavity.size() > 0 ? rec.event_cavity[0] : (n_cav - 1) / 2;
    bring_up(rec, all_cav);
    env.write(gq_regs::PM_CTRL, gq_regs::field("PM_CTRL_CAPTURE"));
    env.write(gq_regs::PM_POST, 0);
    env.wait_evals(16);
    calibrated_end = env.sb.evals_seen;
    phase_range(target, 4, calibrated_end, lowest, highest, step);
    gq_log::info($sformatf(
                 "calibrated phase feature of cavity %0d from %0d to %0d, steps up to %0d",
                 target,
                 lowest,
                 highest,
                 step
                 ));
    if (step > 4) gq_log::error("the model's phase feature jumps with the calibrated PHI_REF");
    env.write(gq_regs::phi_ref(target), 0);
    env.wait_evals(calibrated_end + 14);
    phase_range(target, calibrated_end + 2, env.sb.evals_seen, lowest, highest, step);
    gq_log::info($sformatf(
                 "uncalibrated phase feature of cavity %0d from %0d to %0d", target, lowest, highest
                 ));
    capture_trip = env.sb.trips_seen;
    force_backstop_trip((target + 1) % n_cav);
    wait_frozen(4);
    env.memory.expect_drain(base);
    env.write(gq_regs::DMA_ADDR_LO, int'(base[31:0]));
    env.write(gq_regs::DMA_ADDR_HI, 0);
    env.write(gq_regs::DMA_CTRL, gq_regs::field("DMA_CTRL_START"));
    wait_dma(gq_regs::field("DMA_STATUS_DONE"), 100000);
    check_drain(base, capture_trip, 0);
    env.finish();
  endtask

  function void phase_range(int target, int first, int last, output int lowest, output int highest,
                            output int step);
    int previous = 0;
    lowest = 127;
    highest = -128;
    step = 0;
    for (int e = first; e < last; e++) begin
      longint ref_cycle;
      longint features[8];
      int scores[8];
      int valid, flags;
      int phase;
      void'(gqm_eval_get(e, ref_cycle, valid, features, scores, flags));
      phase = 32'(signed'(features[target][15:8]));
      if (phase < lowest) lowest = phase;
      if (phase > highest) highest = phase;
      if (e > first && (phase - previous > step || previous - phase > step))
        step = phase > previous ? phase - previous : previous - phase;
      previous = phase;
    end
  endfunction

  // A gap just before the collapse, with the backstop level between the true D (or Pd) of the
  // first two samples after the gap and the value that a stale previous sample would give.
  task dr_gap_backstop();
    gq_record rec = env.load_record(record_name("multi"));
    int offsets[$];
    int values[$];
    int skipped[2];
    int hit_sample[2];
    if (rec == null) return;
    if (rec.event_cavity.size() < 2) begin
      gq_log::error("the multi record needs two quench events");
      return;
    end
    for (int q = 0; q < 2; q++) begin
      int c = rec.event_cavity[q];
      int level;
      int g = choose_gap(rec, c, rec.event_collapse[q], q == 0 ? 7 : 6, level);
      if (g < 0) return;
      skipped[q] = g;
      hit_sample[q] = g + 2;
      offsets.push_back(q == 0 ? gq_regs::bs_d(c) : gq_regs::bs_pd(c));
      values.push_back(level);
      offsets.push_back(q == 0 ? gq_regs::bs_pd(c) : gq_regs::bs_d(c));
      values.push_back('h7FFFFFFF);
      env.stream.skip_at[8*g+c] = 1;
      env.stream.accepted_at[8*(g+2)+c] = -1;
      gq_log::info($sformatf(
                   "cavity %0d: sample %0d left out, %s level %0d, hit expected on sample %0d",
                   c,
                   g,
                   q == 0 ? "BS_D" : "BS_PD",
                   level,
                   g + 2
                   ));
    end
    bring_up_with(rec, all_cav, offsets, values);
    while (env.stream.next_k < hit_sample[1] + 16) @(negedge vif.clk);
    env.wait_cycles(200);
    expect_at_least("backstop drops measured", env.permits.backstop_drops, 2);
    for (int q = 0; q < 2; q++) begin
      int c = rec.event_cavity[q];
      // The sample is accepted when its beat 1 leaves the input slice, a cycle after the port.
      if (env.sb.record_cause[c] != 2 || env.sb.record_cycle[c] !=
          env.stream.accepted_at[8*hit_sample[q]+c] + 1 + gq_scoreboard::HIT_DELAY)
        gq_log::error($sformatf(
                      "cavity %0d: the model's backstop trip at %0d is not sample %0d (%0d)",
                      c,
                      env.sb.record_cycle[c],
                      hit_sample[q],
                      env.stream.accepted_at[8*hit_sample[q]+c]
                      ));
    end
    env.finish();
  endtask

  // Values index 6 is Pd and 7 is D. Returns the sample to leave out, or -1.
  function int choose_gap(gq_record rec, int c, int collapse, int which, output int level);
    int kf = rec.cal_kf(c);
    int kr = rec.cal_kr(c);
    int ku = rec.cal_ku(c);
    int phi = rec.cal_phi(c);
    int right[$][8];
    longint highest = -(64'sd1 << 40);
    level = 0;

    // CONTINUOUS VALUES
    for (int k = 0; k < collapse + 200 && k < rec.samples; k++) begin
      int iq[6];
      int values[8];
      for (int j = 0; j < 6; j++) iq[j] = rec.value(k, c, j);
      dpi_sample_values(iq, kf, kr, ku, phi, k > 0, k > 0 ? right[k-1][0] : 0,
                        k > 0 ? right[k-1][2] : 0, values);
      right.push_back(values);
    end

    // Sample g + 1 follows a discontinuity. A block that kept sample g - 1 as the previous
    // one would see the change over two periods.
    for (int g = 1; g + 2 < right.size(); g++) begin
      int iq[6];
      int stale[8];
      int fresh[8];
      longint upper;
      if (right[g-1][which] > highest) highest = right[g-1][which];
      if (g < collapse - 4) continue;
      for (int j = 0; j < 6; j++) iq[j] = rec.value(g + 1, c, j);
      dpi_sample_values(iq, kf, kr, ku, phi, 1, right[g-1][0], right[g-1][2], stale);
      dpi_sample_values(iq, kf, kr, ku, phi, 0, 0, 0, fresh);
      upper = right[g+2][which] < stale[which] ? right[g+2][which] : stale[which];
      if (upper - 1 >= highest && upper - 1 >= fresh[which]) begin
        level = int'(upper - 1);
        return g;
      end
    end
    gq_log::error($sformatf("no gap position near the collapse of cavity %0d suits the test", c));
    return -1;
  endfunction

  // A repeated sample, three kinds of framing fault and a stall of the whole stream long
  // enough to make every cavity stale, each followed by recovery.
  task stream_faults();
    gq_record rec = env.load_record(record_name("steady"));
    int k;
    if (rec == null) return;
    bring_up(rec, all_cav);
    env.wait_evals(4);
    k = env.stream.next_k + 10;
    env.stream.repeat_at[8*k+1%n_cav] = 1;
    env.stream.lone_beat0_at[8*(k+16)+2%n_cav] = 1;
    env.stream.open_beat1_at[8*(k+32)+3%n_cav] = 1;
    env.stream.bad_index_at[8*(k+48)+4%n_cav] = 1;
    env.stream.stall_at[k+68] = 700;
    while (env.stream.next_k < k + 68 + 40) @(negedge vif.clk);
    env.wait_evals(env.sb.evals_seen + 3);
    expect_register(gq_regs::FAULT_ORDER, -1, 1, "order faults");
    expect_register(gq_regs::FAULT_FRAME, -1, 3, "framing faults");
    expect_register(gq_regs::FAULT_STALE, -1, n_cav, "stale faults");
    expect_register(gq_regs::MODULE_FAULT, -1, gq_regs::field("MODULE_FAULT_FRAME"),
                    "module fault");
    expect_register(gq_regs::fault_cause(1 % n_cav), gq_regs::field("FAULT_CAUSE_ORDER"),
                    gq_regs::field("FAULT_CAUSE_ORDER"), "order cause");
    env.finish();
  endtask

  // Backstop trips whose samples are accepted in every phase of the permit toggle.
  task dr_permit_rule();
    gq_record rec = env.load_record(record_name("steady"));
    bit covered[8];
    int phases = 0;
    int trials = 0;
    if (rec == null) return;
    bring_up(rec, all_cav);
    env.wait_evals(3);
    while (phases < 8 && trials < 48) begin
      int c = trials % n_cav;
      int drops = env.permits.backstop_drops;
      int phase;
      env.stream.anchor += trials % 3 + 1;
      force_backstop_trip(c);
      phase = env.permits.phase_of(env.sb.record_cycle[c] - gq_scoreboard::HIT_DELAY);
      if (!covered[phase]) phases++;
      covered[phase] = 1;
      env.wait_cycles(60);
      if (env.permits.backstop_drops != drops + 1)
        gq_log::error($sformatf("trial %0d: permit of cavity %0d did not drop", trials, c));
      env.wait_cycles(220);
      env.clear_trips(1 << c);
      env.wait_cycles(20 + $urandom_range(7, 0));
      trials++;
    end
    gq_log::info($sformatf("%0d backstop trials covered %0d of 8 phases", trials, phases));
    if (phases < 8) gq_log::error("not every phase of the toggle was covered");
    env.finish();
  endtask
endclass
