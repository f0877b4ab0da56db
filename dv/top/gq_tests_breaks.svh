class gq_tests_breaks extends gq_tests_stall;
  longint paused_distance;  // trigger reference cycle to the swap cycle of a paused swap
  int bank_waits;  // access cycles of a bank port write to the inactive bank, or -1
  int image_digest;

  localparam int QUEUE_LEAD = 100;  // cycles the queued trigger comes before the end of W
  localparam int SHORT_LEAD = 30;  // least lead that leaves room for the writes and a read
  localparam int INIT_READS_TO = 1100;
  localparam int BANK_PASS = 512;  // init pass of a weight bank
  localparam int PM_PASS = 512;  // init pass of a post-mortem memory
  localparam int RING_WORDS_MAX = 1024;

  function new(gq_env env);
    super.new(env);
    bank_waits = -1;
  endfunction

  virtual task run(string name);
    case (name)
      "norm_queued": norm_queued();
      "bank_swap_order": bank_swap_order();
      "init_done": init_done();
      default: super.run(name);
    endcase
  endtask

  // SHARED STEPS
  function longint reference_cycle(int index);
    longint ref_cycle;
    longint features[8];
    int scores[8];
    int valid, flags;
    if (gqm_eval_get(index, ref_cycle, valid, features, scores, flags) < 0) return -1;
    return ref_cycle;
  endfunction

  function int evaluation_at(longint ref_cycle);
    for (int e = env.sb.evals_seen - 1; e >= 0; e--) if (reference_cycle(e) == ref_cycle) return e;
    return -1;
  endfunction

  // First cycle in which EVAL_COUNT reads above count, polled from now on.
  task end_after(int count, longint limit, output longint ended);
    int value;
    longint done;
    ended = -1;
    while (vif.cycle < limit) begin
      env.apb.read_unchecked(gq_regs::EVAL_COUNT, value, done);
      if (value > count) begin
        ended = done;
        return;
      end
    end
  endtask

  // SCORE of every cavity against the model's decisions of one evaluation.
  task expect_scores(int index, string what);
    int decided[8];
    int value;
    longint done;
    void'(gqm_eval_decided(index, decided));
    for (int c = 0; c < n_cav; c++) begin
      env.apb.read_unchecked(gq_regs::score(c), value, done);
      if (value[31:8] != 0 || value[7:0] != decided[c][7:0])
        gq_log::error($sformatf(
                      "%s: SCORE[%0d] 0x%02x after evaluation %0d, model 0x%02x",
                      what,
                      c,
                      value,
                      index,
                      decided[c] & 'hFF
                      ));
    end
  endtask

  task expect_refill(int c, int wanted, string what);
    int value;
    env.read(gq_regs::refill(c), value);
    if (value != gqm_refill(c) || (wanted >= 0 && value != wanted))
      gq_log::error(
          $sformatf(
          "%s: REFILL[%0d] %0d, model %0d, expected %0d", what, c, value, gqm_refill(c), wanted));
  endtask

  // Stops the stream at a window boundary, requests a swap, waits for its walk and resumes.
  // The swap then takes effect at the end of the first evaluation after the stream resumes.
  // Returns the index of that evaluation, or -1.
  task paused_request(int bank, string what, output int index);
    int value;
    longint done, limit;
    index = -1;
    env.stop_stream_at_window();
    env.wait_cycles(8);  // the model takes the last window's trigger at the slice's output
    wait_after_decisions();
    env.write(gq_regs::IRQ_STATUS, 'h7FF);
    env.write(gq_regs::SWAP, bank);
    limit = vif.cycle + 20 * env.TICK;
    do
      env.apb.read_unchecked(gq_regs::ARM_STATUS, value, done);
    while ((value & gq_regs::field(
        "ARM_READY"
    )) == 0 && vif.cycle < limit);
    if ((value & gq_regs::field("ARM_READY")) == 0) begin
      gq_log::error({what, ": the walk did not finish with the stream paused"});
      return;
    end
    index = env.sb.evals_seen;
    env.stream.start(vif.cycle + 20);
  endtask

  // The swap's interrupt is cleared, so that irq can rise for the next one.
  task wait_swap(int seen, string what);
    longint limit = vif.cycle + 8 * env.TICK;
    while (env.sb.swaps_seen == seen && vif.cycle < limit) @(negedge vif.clk);
    if (env.sb.swaps_seen == seen) begin
      gq_log::error({what, ": the swap did not take effect"});
      return;
    end
    env.active_bank = env.sb.swap_target;
    env.write(gq_regs::IRQ_STATUS, gq_regs::field("IRQ_SWAP"));
  endtask

  // Every register of the arm monitor against the model, settled.
  task expect_arm_state(string what);
    expect_model(gq_regs::STATUS, what);
    expect_model(gq_regs::ARM_STATUS, what);
    expect_model(gq_regs::DISARM_CAUSE, what);
    expect_model(gq_regs::CRC_RESULT, what);
    expect_model(gq_regs::IRQ_RAW, what);
  endtask

  // NORM AND CAL WRITES WITH A WINDOW QUEUED
  // Window W goes out at the normal rate, and W + 1 at the full AXI rate after a pause chosen
  // so that its trigger comes QUEUE_LEAD cycles before the evaluation of W ends. A NORM write
  // of one cavity and a CAL write of another complete while W + 1 waits in the sequencer's
  // queue, each writing back the value it reads, so that only the refill and the validity of
  // the windows can change. Both evaluations were triggered before the writes and end after
  // them, so both written counts must read 0 after W + 1, and the block must not arm one
  // evaluation before the model's count reaches RF.
  // With one cavity both writes go to cavity 0, where either would hide the other, so each
  // placement is run twice with one write at a time.
  task norm_queued();
    gq_record rec = env.load_record(record_name("steady"));
    int norm_cav = 2 % n_cav;
    int cal_cav = n_cav > 1 ? 5 % n_cav : 0;
    int other = n_cav > 2 ? 7 % n_cav : -1;
    int norm_value, cal_value, value, mask, index, lead;
    bit armed;
    longint ended, duration;
    if (rec == null) return;
    bring_up(rec, all_cav);
    env.write(gq_regs::SKEW_LIMIT, 'hFFFF);
    env.wait_refill(all_cav);
    env.arm(armed);
    expect_armed(1, "arming before the writes");
    env.read(gq_regs::norm_off(norm_cav, 3), norm_value);
    env.read(gq_regs::cal_kr(cal_cav), cal_value);

    // LENGTH OF AN EVALUATION
    wait_after_decisions();
    index = env.sb.evals_seen;
    env.wait_evals(index + 1);
    end_after(index, vif.cycle + 2 * env.TICK, ended);
    duration = ended - reference_cycle(index);
    lead = int'(duration) - burst_cycles() - 40;
    if (lead > QUEUE_LEAD) lead = QUEUE_LEAD;
    gq_log::info($sformatf(
                 "evaluation %0d ended %0d cycles after its trigger, W + 1 to trigger %0d cycles before the end of W"
                     ,
                 index,
                 duration,
                 lead
                 ));
    if (ended < 0 || lead < SHORT_LEAD || duration > 700) begin
      gq_log::error($sformatf("an evaluation of %0d cycles leaves no room to queue one", duration));
      return;
    end
    if (norm_cav != cal_cav) begin
      queued_writes(norm_cav, norm_value, cal_cav, cal_value, duration, lead, 1, 1);
      same_cycle_writes(norm_cav, norm_value, cal_cav, cal_value, 1, 1);
    end else begin
      queued_writes(norm_cav, norm_value, cal_cav, cal_value, duration, lead, 1, 0);
      queued_writes(norm_cav, norm_value, cal_cav, cal_value, duration, lead, 0, 1);
      same_cycle_writes(norm_cav, norm_value, cal_cav, cal_value, 1, 0);
      same_cycle_writes(norm_cav, norm_value, cal_cav, cal_value, 0, 1);
    end

    // REFILL AFTER THE BREAK
    expect_register(gq_regs::DISARM_CAUSE, gq_regs::field("CAUSE_PROT"), gq_regs::field("CAUSE_PROT"
                    ), "protected writes");
    expect_armed(0, "after the writes");
    env.wait_evals(env.sb.evals_seen + 2);
    wait_after_decisions();
    expect_refill(norm_cav, -1, "two windows after the writes");
    expect_refill(cal_cav, -1, "two windows after the writes");

    // ONE EVALUATION SHORT
    // The count the model gives at the swap is RF - 1, where a block that counted a queued
    // evaluation already has RF.
    begin
      int start;
      int seen = env.sb.swaps_seen;
      longint limit = vif.cycle + longint'(rf + 8) * env.TICK;
      while (gqm_refill(norm_cav) < rf - 3 && vif.cycle < limit) @(negedge vif.clk);
      env.write(gq_regs::DISARM_CAUSE, 'h3F);
      paused_request(env.active_bank, "swap one evaluation short", start);
      if (start < 0) return;
      if (gqm_refill(norm_cav) != rf - 2 || gqm_refill(cal_cav) != rf - 2)
        gq_log::error($sformatf(
                      "model counts %0d and %0d at the request, so the swap cannot fall one short",
                      gqm_refill(
                          norm_cav
                      ),
                      gqm_refill(
                          cal_cav
                      )
                      ));
      wait_swap(seen, "swap one evaluation short");
      env.wait_cycles(4);
      void'(gqm_apb_read(gq_regs::ARM_STATUS, vif.cycle, value, mask));
      if ((value & gq_regs::field("ARM_LAST_REFILL")) != 0)
        gq_log::error("the model's refill check passed one evaluation short");
      expect_arm_state("swap one evaluation short");
      expect_armed(0, "swap one evaluation short");
      expect_register(gq_regs::ARM_STATUS, gq_regs::field("ARM_LAST_REFILL"), 0,
                      "swap one evaluation short");
    end

    env.wait_refill(all_cav);
    wait_after_decisions();
    expect_refill(norm_cav, rf, "refilled");
    expect_refill(cal_cav, rf, "refilled");
    if (other >= 0) expect_refill(other, rf, "cavity left alone");
    env.arm(armed);
    expect_armed(1, "arming after the refill");
    env.wait_evals(env.sb.evals_seen + 2);
    env.finish();
  endtask

  // One window of every cavity at the full AXI rate
  function int burst_cycles();
    return 16 * n_cav + 2;
  endfunction

  task queued_writes(int norm_cav, int norm_value, int cal_cav, int cal_value, longint duration,
                     int lead, bit do_norm, bit do_cal);
    int first, key_w, key_next, index, value;
    longint ref_w, ref_next, done, norm_done, cal_done, ended_w, ended_next, limit;
    int last = env.stream.cavity_order[n_cav-1];

    wait_after_decisions();
    scores_off();
    first = window_start_after(env.stream.next_k + 1);
    key_w = 8 * (first + 7) + last;
    key_next = 8 * (first + 15) + last;
    env.stream.accepted_at[key_w] = -1;
    env.stream.accepted_at[key_next] = -1;
    env.stream.stall_at[first+8] = int'(duration) - lead - burst_cycles();
    env.stream.burst_from = first + 8;
    env.stream.burst_to = first + 16;
    env.stream.stall_at[first+16] = 200;  // the next sample 0 comes well after the writes

    // WRITES WHILE W + 1 WAITS
    limit = vif.cycle + 4 * env.TICK;
    while (env.stream.accepted_at[key_next] < 0 && vif.cycle < limit) @(negedge vif.clk);
    ref_w = env.stream.accepted_at[key_w];
    ref_next = env.stream.accepted_at[key_next];
    if (ref_w >= 0) ref_w += port_delay();
    if (ref_next >= 0) ref_next += port_delay();
    while ((env.sb.evals_seen == 0 || reference_cycle(
        env.sb.evals_seen - 1
    ) < ref_next) && vif.cycle < limit)
      @(negedge vif.clk);
    index = evaluation_at(ref_w);
    if (ref_w < 0 || ref_next < 0 || index < 0 || evaluation_at(ref_next) != index + 1) begin
      gq_log::error($sformatf(
                    "windows W and W + 1 not triggered as sent (%0d, %0d, evaluation %0d)",
                    ref_w,
                    ref_next,
                    index
                    ));
      scores_on();
      return;
    end
    norm_done = -1;
    cal_done  = -1;
    if (do_norm) write_at(gq_regs::norm_off(norm_cav, 3), norm_value, ref_next + 6, norm_done);
    if (do_cal)
      write_at(gq_regs::cal_kr(cal_cav), cal_value, do_norm ? norm_done + 4 : ref_next + 6,
               cal_done);
    env.apb.read_unchecked(gq_regs::EVAL_COUNT, value, done);
    gq_log::info($sformatf(
                 "W triggered at %0d, W + 1 at %0d, NORM write at %0d, CAL write at %0d, EVAL_COUNT %0d in %0d"
                     ,
                 ref_w,
                 ref_next,
                 norm_done,
                 cal_done,
                 value,
                 done
                 ));
    if (value != index)
      gq_log::error($sformatf(
                    "EVAL_COUNT %0d after the writes, so the evaluation of W (%0d) had ended and W + 1 may not have waited"
                        ,
                    value,
                    index
                    ));

    // SCORES OF W AND W + 1
    // Each is read right after the end of its evaluation, before the next one decides.
    end_after(index, ref_w + 4 * env.TICK, ended_w);
    expect_scores(index, "W");
    end_after(index + 1, ref_w + 4 * env.TICK, ended_next);
    expect_scores(index + 1, "W + 1");
    gq_log::info($sformatf(
                 "evaluation of W ended at %0d, of W + 1 at %0d (latency %0d)",
                 ended_w,
                 ended_next,
                 ended_next - ref_next
                 ));
    if (ended_w < 0 || ended_next < 0) gq_log::error("the evaluations of W and W + 1 did not end");
    expect_register(gq_regs::DEADLINE_MISS, -1, 0, "W + 1 decided within DEADLINE");

    // Both counts read where no trigger and no restart is within DEADLINE.
    while (vif.cycle <= (do_cal ? cal_done : norm_done) + env.sb.deadline + 2) @(negedge vif.clk);
    if (do_norm) expect_refill(norm_cav, 0, "NORM write with W + 1 queued");
    if (do_cal) expect_refill(cal_cav, 0, "CAL write with W + 1 queued");
    while (env.stream.next_k < first + 24) @(negedge vif.clk);
    scores_on();
  endtask

  // WRITES IN THE CYCLE OF A TRIGGER AND OF A SAMPLE 0
  // At the normal rate the cavities of an instant go back to back from its start, and every
  // beat is taken in the cycle it is presented, so the acceptance cycles follow from the
  // driver's schedule. A CAL write completes in the cycle in which one cavity's sample 0 of
  // window X is accepted, and a NORM write of another cavity in the trigger reference cycle of
  // X. Each makes its cavity's window of X invalid, so after X + 1 both count 1. The writes wait
  // until shortly before their cycles, because they hold the port and the scoreboard reads
  // the scores of the evaluation before X in between.
  function longint accepted_cycle(int k, int c);
    int position = 0;
    foreach (env.stream.cavity_order[n]) if (env.stream.cavity_order[n] == c) position = n;
    return env.stream.target(k, c) + 2 * position + 1 + port_delay();
  endfunction


  // A write left out keeps its planned cycle, which must still be the acceptance cycle.
  task same_cycle_writes(int norm_cav, int norm_value, int cal_cav, int cal_value, bit do_norm,
                         bit do_cal);
    int last = env.stream.cavity_order[n_cav-1];
    int first, key_trigger, key_sample0, index, valid;
    longint trigger, sample0, norm_done, cal_done, limit;
    string norm_note, cal_note;
    if (!do_norm) norm_note = " left out";
    if (!do_cal) cal_note = " left out";
    wait_after_decisions();
    first = window_start_after(env.stream.next_k + 1);
    key_trigger = 8 * (first + 7) + last;
    key_sample0 = 8 * first + cal_cav;
    env.stream.accepted_at[key_trigger] = -1;
    env.stream.accepted_at[key_sample0] = -1;
    trigger = accepted_cycle(first + 7, last);
    sample0 = accepted_cycle(first, cal_cav);
    cal_done = sample0;
    norm_done = trigger;
    while (vif.cycle < sample0 - 30) @(negedge vif.clk);
    if (do_cal) write_at(gq_regs::cal_kr(cal_cav), cal_value, sample0, cal_done);
    while (vif.cycle < trigger - 30) @(negedge vif.clk);
    if (do_norm) write_at(gq_regs::norm_off(norm_cav, 3), norm_value, trigger, norm_done);
    limit = vif.cycle + 2 * env.TICK;
    while (env.stream.accepted_at[key_trigger] < 0 && vif.cycle < limit) @(negedge vif.clk);
    env.wait_cycles(3);
    gq_log::info($sformatf(
                 "sample 0 of X accepted in %0d, CAL write%s in %0d, trigger of X accepted in %0d, NORM write%s in %0d"
                     ,
                 env.stream.accepted_at[key_sample0],
                 cal_note,
                 cal_done,
                 env.stream.accepted_at[key_trigger],
                 norm_note,
                 norm_done
                 ));
    if (env.stream.accepted_at[key_trigger] + port_delay() != norm_done ||
        env.stream.accepted_at[key_sample0] + port_delay() != cal_done) begin
      gq_log::error("the writes missed the cycles of the trigger and of sample 0");
      return;
    end
    index = evaluation_at(norm_done);
    if (index < 0 || reference_cycle(index) != norm_done) begin
      gq_log::error("no evaluation with the NORM write's cycle as its trigger reference");
      return;
    end
    env.wait_evals(index + 2);
    valid = 0;
    begin
      longint ref_cycle;
      longint features[8];
      int scores[8];
      int flags, valid_next;
      void'(gqm_eval_get(index, ref_cycle, valid, features, scores, flags));
      void'(gqm_eval_get(index + 1, ref_cycle, valid_next, features, scores, flags));
      if (valid[norm_cav] || valid[cal_cav] || !valid_next[norm_cav] || !valid_next[cal_cav])
        gq_log::error($sformatf(
                      "model windows 0x%02x and 0x%02x, the rule gives cavities %0d and %0d invalid in X only"
                          ,
                      valid,
                      valid_next,
                      norm_cav,
                      cal_cav
                      ));
    end
    wait_after_decisions();
    if (do_norm) expect_refill(norm_cav, 1, "NORM write in the trigger reference cycle");
    if (do_cal) expect_refill(cal_cav, 1, "CAL write in the cycle of sample 0");
  endtask

  // BANK PORT WRITES AT A SWAP
  // A first swap of the paused stream to the active bank arms the block and measures where
  // the swap of a paused stream lands. Each case then swaps to the other bank with a write to
  // that bank placed against the edge the swap would take: completing two cycles and one
  // cycle before it, completing in the cycle the edge ends, and with its access phase starting
  // in that cycle or in the cycle after. The written word changes a byte of the head row that the network does
  // not use, so the digest differs while the scores stay the same.
  task bank_swap_order();
    gq_record rec = env.load_record(record_name("steady"));
    int offsets[5] = '{-2, 1, -1, 0, 0};
    bit by_start[5] = '{0, 1, 0, 0, 1};
    int start, value;
    int seen;
    bit armed;
    if (rec == null) return;
    bring_up(rec, all_cav);
    env.write(gq_regs::SKEW_LIMIT, 'hFFFF);
    env.load_bank(1 - env.active_bank, env.image);
    env.wait_cycles(3);
    image_digest = gqm_digest(env.active_bank);
    if (gqm_digest(0) != image_digest) gq_log::error("the two banks differ before the cases");
    measure_bank_waits();
    env.wait_refill(all_cav);

    env.write(gq_regs::DISARM_CAUSE, 'h3F);
    seen = env.sb.swaps_seen;
    paused_request(env.active_bank, "measuring swap", start);
    if (start < 0) return;
    wait_swap(seen, "measuring swap");
    paused_distance = env.sb.last_swap_cycle - reference_cycle(start);
    gq_log::info($sformatf("paused swap %0d cycles after its trigger", paused_distance));
    expect_armed(1, "measuring swap");

    foreach (offsets[n]) begin
      restore_head_row(1 - env.active_bank);
      placed_bank_write(offsets[n], by_start[n]);
    end
    env.wait_evals(env.sb.evals_seen + 2);
    env.finish();
  endtask

  function void head_word(bit altered, output int data[8]);
    int row = gqm_image_rows() - 1;
    data = env.image.words[2*row+1];
    if (altered) data[7] ^= 32'h8000_0000;
  endfunction

  task write_head_address(int bank);
    env.write(gq_regs::BANK_ADDR, gq_regs::bank_addr_value(bank, gqm_image_rows() - 1, 1));
  endtask

  task restore_head_row(int bank);
    int data[8];
    head_word(0, data);
    write_head_address(bank);
    for (int k = 0; k < 8; k++) env.write(gq_regs::bank_data(k), data[k]);
    env.write(gq_regs::BANK_CMD, gq_regs::field("BANK_CMD_WRITE"));
    env.wait_cycles(3);
    if (gqm_digest(bank) != image_digest) gq_log::error($sformatf("bank %0d not restored", bank));
  endtask

  // Access cycles of a write to the inactive bank while the network runs, which must not
  // vary for the write to be placed.
  task measure_bank_waits();
    int data[8];
    int seen[$];
    head_word(0, data);
    write_head_address(1 - env.active_bank);
    for (int k = 0; k < 8; k++) env.write(gq_regs::bank_data(k), data[k]);
    for (int n = 0; n < 8; n++) begin
      int none  [$];
      int values[$];
      longint setup, done;
      bit error;
      env.wait_evals(env.sb.evals_seen + 1);
      env.wait_cycles(100 + 70 * n);
      bank_command_at(gq_regs::field("BANK_CMD_WRITE"), vif.cycle + 3, none, setup, done, error,
                      values);
      seen.push_back(int'(done - setup - 1));
    end
    bank_waits = seen[0];
    foreach (seen[n]) if (seen[n] != bank_waits) bank_waits = -1;
    gq_log::info($sformatf("bank port write access phases %p cycles", seen));
    if (bank_waits < 0)
      gq_log::error("bank port writes take varying access cycles, so none can be placed");
  endtask

  // A BANK_CMD write set up in the cycle given, holding the port, then the reads given back to
  // back from the cycle after it completes, so the first one completes two cycles after it.
  // The reads go to the model with no settle time.
  task bank_command_at(int command, longint setup, int addrs[$], output longint setup_seen,
                       output longint done, output bit error, output int values[$]);
    int waits = 0;
    env.apb.lock.get(1);
    @(negedge vif.clk);
    if (vif.cycle > setup - 1)
      gq_log::error(
          $sformatf(
          "bank command wanted set up in cycle %0d, asked for in cycle %0d", setup, vif.cycle));
    while (vif.cycle < setup - 1) @(negedge vif.clk);
    @(posedge vif.clk);
    vif.psel <= 1;
    vif.penable <= 0;
    vif.pwrite <= 1;
    vif.paddr <= 12'(gq_regs::BANK_CMD);
    vif.pwdata <= command;
    vif.pstrb <= 4'hF;
    @(negedge vif.clk);
    setup_seen = vif.cycle;
    env.sb.post_bank_access(setup_seen + 1, command);
    @(posedge vif.clk);
    vif.penable <= 1;
    forever begin
      @(negedge vif.clk);
      if (vif.pready === 1'b1 || waits > env.apb.stuck_limit) break;
      waits++;
      @(posedge vif.clk);
    end
    done  = vif.cycle;
    error = vif.pslverr;
    env.sb.post_write(gq_regs::BANK_CMD, command, 4'hF, error, done);
    env.apb.check_waits(1, gq_regs::BANK_CMD, waits, setup_seen);

    // READ TRAIN
    values.delete();
    foreach (addrs[n]) begin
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
      values.push_back(vif.prdata);
      env.sb.strict_read[vif.cycle] = 1;
      env.sb.post_read(addrs[n], vif.prdata, vif.pslverr, vif.cycle);
    end
    @(posedge vif.clk);
    env.apb.idle();
    env.apb.lock.put(1);
  endtask

  // The swap would take effect at the edge that ends cycle s. The write completes in s plus
  // the offset, or with by_start its access phase starts there. Reads right after the write
  // and after the swap go to the model.
  task placed_bank_write(int offset, bit by_start);
    int target = 1 - env.active_bank;
    int data[8];
    int start, seen;
    int addrs[$] = {
      gq_regs::ARM_STATUS,
      gq_regs::STATUS,
      gq_regs::ARM_STATUS,
      gq_regs::DISARM_CAUSE,
      gq_regs::CRC_RESULT,
      gq_regs::BANK_STATUS,
      gq_regs::STATUS
    };
    int values[$];
    longint s, setup, setup_seen, done;
    bit error;
    bit refused = by_start && offset > 0;
    string kind, place, what;

    if (by_start) kind = "starting";
    else kind = "completing";
    if (offset < 0) place = $sformatf("s - %0d", -offset);
    else if (offset > 0) place = $sformatf("s + %0d", offset);
    else place = "s";
    what = $sformatf("bank port write %s in %s against the swap to bank %0d", kind, place, target);

    head_word(1, data);
    write_head_address(target);
    for (int k = 0; k < 8; k++) env.write(gq_regs::bank_data(k), data[k]);
    env.write(gq_regs::DISARM_CAUSE, 'h3F);
    seen = env.sb.swaps_seen;
    paused_request(target, what, start);
    if (start < 0 || bank_waits < 0) return;
    env.wait_evals(start + 1);
    s = reference_cycle(start) + paused_distance - 1;
    setup = by_start ? s + offset - 1 : s + offset - bank_waits - 1;

    // The reads complete from two cycles after the write, so the first one completes in s
    // for the write two cycles before.
    bank_command_at(gq_regs::field("BANK_CMD_WRITE"), setup, addrs, setup_seen, done, error,
                    values);
    gq_log::info($sformatf(
                 "%s: edge due at the end of %0d, write set up in %0d, completed in %0d with pslverr %0d"
                     ,
                 what,
                 s,
                 setup_seen,
                 done,
                 error
                 ));
    if (setup_seen != setup || (!refused && done != setup + bank_waits + 1))
      gq_log::error($sformatf(
                    "%s: the write was set up in %0d and completed in %0d, not as placed",
                    what,
                    setup_seen,
                    done
                    ));
    gq_log::info($sformatf(
                 "%s: ARM_STATUS 0x%08x in %0d, 0x%08x in %0d",
                 what,
                 values[0],
                 done + 2,
                 values[2],
                 done + 6
                 ));

    // AFTER THE SWAP
    wait_swap(seen, what);
    gq_log::info($sformatf(
                 "%s: swap cycle %0d, %0d after the one due",
                 what,
                 env.sb.last_swap_cycle,
                 env.sb.last_swap_cycle - (s + 1)
                 ));
    if (refused && env.sb.last_swap_cycle != s + 1)
      gq_log::error(
          $sformatf(
          "%s: swap in cycle %0d, the placement assumed %0d", what, env.sb.last_swap_cycle, s + 1));
    env.wait_cycles(4);
    expect_arm_state(what);
    expect_model(gq_regs::BANK_STATUS, what);
    expect_armed(0, what);
    read_values_against_rule(refused, what);
    env.write(gq_regs::IRQ_STATUS, 'h7FF);
  endtask

  // The outcome the Swap section gives for each placement, besides the model's values.
  task read_values_against_rule(bit refused, string what);
    int arm_status, crc, cause, bank_status;
    int digest = gqm_digest(env.active_bank);
    env.read(gq_regs::ARM_STATUS, arm_status);
    env.read(gq_regs::CRC_RESULT, crc);
    env.read(gq_regs::DISARM_CAUSE, cause);
    env.read(gq_regs::BANK_STATUS, bank_status);
    if (crc != digest)
      gq_log::error($sformatf("%s: CRC_RESULT 0x%08x, the bank's digest 0x%08x", what, crc, digest
                    ));
    if (refused) begin
      if ((arm_status & gq_regs::field(
              "ARM_LAST_DIGEST"
          )) == 0 || (cause & gq_regs::field(
              "CAUSE_PROT"
          )) == 0 || bank_status != 1)
        gq_log::error($sformatf(
                      "%s: ARM_STATUS 0x%08x, DISARM_CAUSE 0x%02x, BANK_STATUS %0d for a refused write"
                          ,
                      what,
                      arm_status,
                      cause,
                      bank_status
                      ));
    end else if ((arm_status & gq_regs::field(
            "ARM_LAST_DIGEST"
        )) != 0 || (cause & gq_regs::field(
            "CAUSE_SWAP"
        )) == 0 || bank_status != 0) begin
      gq_log::error($sformatf(
                    "%s: ARM_STATUS 0x%08x, DISARM_CAUSE 0x%02x, BANK_STATUS %0d for a stored write"
                        ,
                    what,
                    arm_status,
                    cause,
                    bank_status
                    ));
    end
  endtask

  // INIT_DONE AROUND THE END OF THE INIT PASSES
  // Two resets read STATUS every second cycle, one from an even and one from an odd cycle
  // after reset, so together they see every cycle. A third reset sets up a bank port read of
  // the inactive bank in the first cycles, which waits for the pass of that bank.
  // Where the history pass is not as long as the others, the rise also tells the history pass
  // from the bank and post-mortem passes, which always take the same time.
  task init_done();
    longint rise[2];
    longint bank_done, first, after_bank, earliest;
    int ring_pass = n_cav << env.n_layers;
    int longest;
    int value;
    bit error, aborted;
    if (ring_pass > RING_WORDS_MAX) ring_pass = RING_WORDS_MAX;
    longest = ring_pass > BANK_PASS ? ring_pass : BANK_PASS;
    gq_log::info($sformatf(
                 "init passes: banks %0d, post-mortem %0d, history rings %0d cycles",
                 BANK_PASS,
                 PM_PASS,
                 ring_pass
                 ));
    for (int pass = 0; pass < 2; pass++) begin
      int addrs[$];
      longint cycles[$];
      int values[$];
      env.reset();
      first = vif.first_cycle;
      for (longint cycle = first + 4 + pass; cycle <= first + INIT_READS_TO; cycle += 2) begin
        addrs.push_back(gq_regs::STATUS);
        cycles.push_back(cycle);
      end
      reads_at(addrs, cycles, values);
      rise[pass] = -1;
      foreach (values[n]) begin
        bit done_bit = (values[n] & gq_regs::field("STATUS_INIT_DONE")) != 0;
        if (done_bit && rise[pass] < 0) rise[pass] = cycles[n] - first;
        if (!done_bit && rise[pass] >= 0)
          gq_log::error($sformatf(
                        "INIT_DONE fell back to 0 %0d cycles after reset", cycles[n] - first));
      end
      gq_log::info($sformatf(
                   "reset %0d: INIT_DONE first read 1 %0d cycles after the first cycle after reset",
                   pass,
                   rise[pass]
                   ));
      if (rise[pass] < 0) gq_log::error("INIT_DONE never read 1");
    end
    if (rise[0] >= 0 && rise[1] >= 0 && (rise[0] - rise[1] > 1 || rise[1] - rise[0] > 1))
      gq_log::error($sformatf(
                    "INIT_DONE rose %0d and %0d cycles after the two resets, so the reads cannot be combined"
                        ,
                    rise[0],
                    rise[1]
                    ));
    else
      gq_log::info($sformatf(
                   "INIT_DONE reads 1 from %0d cycles after the first cycle after reset",
                   rise[0] < rise[1] ? rise[0] : rise[1]
                   ));
    earliest = rise[0] < rise[1] ? rise[0] : rise[1];

    // WHICH PASS
    // Counting the first cycle after reset as cycle 1, INIT_DONE reads 1 from cycle P + 2,
    // that is P + 1 cycles after the first cycle.
    if (ring_pass == BANK_PASS)
      gq_log::info("every init pass takes as long, so the rise cannot tell which one it waits for");
    else begin
      string passes = "a bank or a post-mortem memory";
      string shorter = "the history rings";
      if (ring_pass > BANK_PASS) begin
        passes  = "the history rings";
        shorter = "a bank or a post-mortem memory";
      end
      if (rise[0] < 0 || rise[1] < 0) gq_log::info("no rise to tell the passes apart");
      else if (earliest != longest + 1)
        gq_log::error($sformatf(
                      "INIT_DONE first read 1 %0d cycles after the first cycle, the pass of %s gives %0d and that of %s %0d"
                          ,
                      earliest,
                      passes,
                      longest + 1,
                      shorter,
                      (ring_pass > BANK_PASS ? BANK_PASS : ring_pass) + 1
                      ));
      else
        gq_log::info($sformatf(
                     "INIT_DONE waits for the pass of %s, not only for that of %s", passes, shorter
                     ));
    end

    // BANK PASS
    env.reset();
    first = vif.first_cycle;
    env.write(gq_regs::BANK_ADDR, gq_regs::bank_addr_value(1, 3, 0));
    env.apb.transfer(1, gq_regs::BANK_CMD, gq_regs::field("BANK_CMD_READ"), 4'hF, value, error,
                     bank_done, aborted);
    env.apb.read(gq_regs::STATUS, value, error, after_bank);
    gq_log::info($sformatf(
                 "bank read set up in the first cycles completed about %0d cycles after reset, INIT_DONE %0d about %0d"
                     ,
                 bank_done - first,
                 value & 1,
                 after_bank - first
                 ));
    if (rise[0] >= 0 && rise[1] >= 0 &&
        (rise[0] < rise[1] ? rise[0] : rise[1]) < bank_done - first - 40)
      gq_log::error("INIT_DONE rose more than 40 cycles before the bank's pass could have ended");
    env.finish();
  endtask
endclass
