class gq_tests_stall_partial extends gq_tests_reenable;
  localparam int READ_LATENCY = 41;  // cavity 0's features, evaluation started on a free network
  localparam int PLACE_WAIT = 8;  // cycles after the predicted trigger to find it in the model
  localparam int PM_RECORDS = 2;  // tick records after the capture trip
  localparam longint unsigned DRAIN_BASE = 64'h0000_0012_0000_0000;

  int unfrozen_index;  // first evaluation whose tick record follows the latest unfreeze
  int unfrozen_slot;  // and its slot

  function new(gq_env env);
    super.new(env);
  endfunction

  virtual task run(string name);
    case (name)
      "stall_partial": stall_partial();
      default: super.run(name);
    endcase
  endtask

  // BOUND IN THE MIDDLE OF A READ
  // As in stall_stuck, V's release is lost to two upset copies, and at the closing instant of
  // W = V + 1 a closing beat 0 numbered for V + 2 waits for V's buffer behind the closes of the
  // first cavities. Here the waiting beat is the staller's own close of W, and the staller is
  // enabled and synchronized inside W. Once the stall runs, SKEW_LIMIT is set so that the skew
  // declaration of the staller and the cavities behind it triggers W with the read of cavity
  // N_CAV / 2 (the split) due offset cycles after the bound cycle. The closers on either side
  // of the split show which features the flush keeps. An offset of 2 leaves two cycles on each
  // side, and offsets of 0 and 1 put the split's read in the bound cycle and in the cycle after.
  // W's release would free V's buffer, but a flushed evaluation releases nothing, so the beat is
  // taken only after the bound.
  task stall_partial();
    gq_record rec = env.load_record(record_name("steady"));
    int offsets[$] = '{2, 0, 1};
    int split, staller, closers;
    int order [$];
    bit armed;
    if (n_cav < 5) begin
      gq_log::error("stall_partial needs five cavities");
      return;
    end
    if (rec == null) return;

    // Cavity 0 stays first in the driver's order, so the order can change at any instant.
    split   = n_cav / 2;
    staller = n_cav - 1;
    order   = '{0, split - 1, split, split + 1, staller};
    closers = 0;
    for (int n = 0; n < 4; n++) closers |= 1 << order[n];
    for (int c = 1; c < n_cav; c++) if (!closers[c] && c != staller) order.push_back(c);

    bring_up(rec, all_cav);
    env.write(gq_regs::PM_CTRL, gq_regs::field("PM_CTRL_CAPTURE"));
    env.write(gq_regs::PM_POST, PM_RECORDS);
    env.write(gq_regs::SKEW_LIMIT, LONG_SKEW);
    env.wait_refill(all_cav);
    env.arm(armed);
    expect_armed(1, "arming before the first stall");
    arrange(order);

    foreach (offsets[n]) begin
      string what = $sformatf(
          "read of cavity %0d due %0d cycles after the bound", split, offsets[n]
      );
      partial_stall(staller, split, offsets[n], closers, DRAIN_BASE + 64'(n) * 'h1_0000, what);
      env.write(gq_regs::SKEW_LIMIT, LONG_SKEW);
      rearm(all_cav, what);
    end
    if (stalls_seen != offsets.size())
      gq_log::error($sformatf("%0d of %0d stalls reached the bound", stalls_seen, offsets.size()));
    env.finish();
  endtask

  task arrange(int order[$]);
    int k = env.stream.next_k;
    while (env.stream.next_k == k) @(negedge vif.clk);
    env.stream.cavity_order = order;
  endtask

  // P0, the window period of layer 0
  function int layer0_period();
    int lanes = 256 / env.n_ch;
    int slices = (24 + lanes - 1) / lanes;
    return slices > env.n_ch / 8 ? slices : env.n_ch / 8;
  endfunction

  task partial_stall(int staller, int split, int offset, int closers, longint unsigned base,
                     string what);
    int k0 = window_start_after(env.stream.next_k + 16) + 7;
    int k1 = k0 + 8;
    int first = env.stream.cavity_order[0];
    int key = 8 * k1 + staller;
    int period = layer0_period();
    int index_v, index_w, valid_before, valid_after, flags, evals_in_stall, limit_value;
    int stale_mid, kept, zeroed, changed, after;
    int stream = gq_regs::field("CAUSE_STREAM");
    int scores_before[8];
    int scores_after[8];
    int values[$];
    int addrs[$];
    longint cycles[$];
    longint features_before[8];
    longint features_after[8];
    longint due, opened, head, taken, ref_w, ref_target, limit;

    env.stream.seq_at[key] = env.stream.sequence_of(k1 + 8);
    env.stream.presented_at[key] = -1;
    env.stream.taken_at[key] = -1;
    env.stream.accepted_at[8*k1+first] = -1;

    // RELEASE OF V
    while (env.stream.next_k < k0 - 4) @(negedge vif.clk);
    index_v = env.sb.evals_seen;
    env.wait_evals(index_v + 1);
    suppress_release(index_v);

    // STALL AND SKEW LIMIT
    limit = vif.cycle + 3 * env.TICK;
    while (gqm_bound_due() < 0 && vif.cycle < limit) @(negedge vif.clk);
    due = gqm_bound_due();
    if (due < 0 || env.stream.accepted_at[8*k1+first] < 0) begin
      gq_log::error({what, ": the stall did not start"});
      return;
    end
    evals_in_stall = gqm_eval_count();
    opened = gqm_slice_exit(env.stream.accepted_at[8*k1+first], head);
    ref_target = due + offset - READ_LATENCY - split * period;
    limit_value = int'(ref_target - opened);
    env.write(gq_regs::SKEW_LIMIT, limit_value);
    gq_log::info($sformatf(
                 "%s: W opened in %0d, bound cycle due %0d, SKEW_LIMIT %0d written by %0d",
                 what,
                 opened,
                 due,
                 limit_value,
                 vif.cycle
                 ));

    // TRIGGER OF W, BEFORE THE FLUSH
    while (vif.cycle < ref_target + PLACE_WAIT) @(negedge vif.clk);
    index_w = evaluation_from(opened);
    ref_w   = reference_of(index_w, valid_before);
    if (index_w < 0 || ref_w != ref_target) begin
      gq_log::error(
          $sformatf(
          "%s: W triggered in %0d (evaluation %0d), wanted in %0d", what, ref_w, index_w, ref_target
          ));
      return;
    end
    void'(gqm_eval_get(index_w, ref_w, valid_before, features_before, scores_before, flags));
    if (valid_before != closers)
      gq_log::error($sformatf(
                    "%s: W has valid windows 0x%02x in the model, the closers are 0x%02x",
                    what,
                    valid_before,
                    closers
                    ));
    for (int c = 0; c < n_cav; c++)
      if (closers[c] && features_before[c] == 0)
        gq_log::error($sformatf("%s: closer %0d has zero features, so no flush can show", what, c));

    // BOUND CYCLE
    // DISARM_CAUSE is cleared after the skew declaration's edge, so that STREAM is the bound's.
    while (vif.cycle < due - 16) @(negedge vif.clk);
    env.write(gq_regs::DISARM_CAUSE, 'h3F);
    stale_mid = model_value(gq_regs::FAULT_STALE);
    addrs = '{
        gq_regs::FAULT_STALE,
        gq_regs::DISARM_CAUSE,
        gq_regs::fault_cause(split),
        gq_regs::DISARM_CAUSE,
        gq_regs::FAULT_STALE
    };
    cycles = '{due - 1, due + 1, due + 3, due + 5, due + 7};
    reads_at(addrs, cycles, values);
    while (vif.cycle < due + 10) @(negedge vif.clk);
    foreach (values[n])
      gq_log::info($sformatf(
                   "%s: read of 0x%03x in %0d gave 0x%0h", what, addrs[n], cycles[n], values[n]));
    if (gqm_recovery_cycle() != due)
      gq_log::error($sformatf(
                    "%s: model recovery in cycle %0d, due %0d", what, gqm_recovery_cycle(), due));
    else stalls_seen++;
    if (values[0] != stale_mid || values[4] != stale_mid + n_cav)
      gq_log::error($sformatf(
                    "%s: FAULT_STALE %0d before the bound and %0d after it, expected %0d and %0d",
                    what,
                    values[0],
                    values[4],
                    stale_mid,
                    stale_mid + n_cav
                    ));
    if ((values[1] & stream) != 0 || (values[3] & stream) == 0)
      gq_log::error($sformatf(
                    "%s: DISARM_CAUSE 0x%02x and 0x%02x around the edge of the bound",
                    what,
                    values[1],
                    values[3]
                    ));
    if ((values[2] & gq_regs::field("FAULT_CAUSE_STALE")) == 0)
      gq_log::error($sformatf("%s: FAULT_CAUSE[%0d] 0x%0h after the bound", what, split, values[2]
                    ));
    if (gqm_eval_count() != evals_in_stall + 1)
      gq_log::error($sformatf(
                    "%s: %0d evaluations in the model during the stall, only W expected",
                    what,
                    gqm_eval_count() - evals_in_stall
                    ));

    // WAITING BEAT
    taken = gqm_slice_exit(env.stream.taken_at[key], head);
    gq_log::info($sformatf(
                 "%s: cavity %0d's beat 0 transferred in %0d, at the output from %0d, taken in %0d",
                 what,
                 staller,
                 env.stream.taken_at[key],
                 head,
                 taken
                 ));
    if (taken != due + 1 || due - head != 4095)
      gq_log::error($sformatf(
                    "%s: the waiting beat stood at the output from %0d and was taken in %0d, bound cycle %0d"
                        ,
                    what,
                    head,
                    taken,
                    due
                    ));

    // FLUSH OF W
    void'(gqm_eval_get(index_w, ref_w, valid_after, features_after, scores_after, flags));
    kept = 0;
    zeroed = 0;
    changed = 0;
    for (int c = 0; c < n_cav; c++) begin
      longint take = ref_w + READ_LATENCY + c * period;
      bit closer = closers[c];
      gq_log::info($sformatf(
                   "%s: cavity %0d read in %0d, features %016x to %016x, valid %0d to %0d, score %0d to %0d"
                       ,
                   what,
                   c,
                   take,
                   features_before[c],
                   features_after[c],
                   valid_before[c],
                   valid_after[c],
                   scores_before[c],
                   scores_after[c]
                   ));
      if (take <= due ? (features_after[c] != features_before[c] || valid_after[c] !=
                         valid_before[c]) : (features_after[c] != 0 || valid_after[c] != 0))
        gq_log::error($sformatf("%s: the model's flush of cavity %0d, read in %0d", what, c, take));
      if (closer && take <= due) kept++;
      if (closer && take > due) zeroed++;
      if (scores_after[c] != scores_before[c]) changed++;
    end
    gq_log::info($sformatf("%s: the flush changed %0d scores in the model", what, changed));
    if (kept == 0 || zeroed == 0)
      gq_log::error($sformatf("%s: %0d closers kept and %0d zeroed", what, kept, zeroed));

    // RESUMED STREAM AND REFILL RESTART
    // Every score of W and the evaluations after it is held to the model by the scoreboard.
    env.wait_evals(env.sb.evals_seen + 3);
    wait_after_decisions();
    after = env.sb.evals_seen - 1 - index_w;
    void'(gqm_eval_get(
        env.sb.evals_seen - 1, ref_w, valid_after, features_after, scores_after, flags
    ));
    if (valid_after != all_cav)
      gq_log::error($sformatf(
                    "%s: evaluation %0d after the recovery has valid windows 0x%02x",
                    what,
                    env.sb.evals_seen - 1,
                    valid_after
                    ));
    for (int c = 0; c < n_cav; c++) begin
      string cavity = $sformatf("%s, cavity %0d", what, c);
      int count, model_count;
      env.read(gq_regs::refill(c), count);
      model_count = gqm_refill(c);
      if (count != model_count || count > after)
        gq_log::error(
            $sformatf(
            "%s: REFILL %0d, model %0d, %0d evaluations after W", cavity, count, model_count, after
            ));
      expect_model(gq_regs::fault_cav(c), cavity);
      expect_model(gq_regs::fault_cause(c), cavity);
    end
    expect_model(gq_regs::FAULT_STALE, what);
    expect_model(gq_regs::IRQ_STATUS, what);
    expect_model(gq_regs::DISARM_CAUSE, what);
    expect_model(gq_regs::STATUS, what);
    expect_register(gq_regs::DISARM_CAUSE, stream, stream, what);

    drain_flushed(base, index_w, features_before, what);
    env.write(gq_regs::IRQ_STATUS, 'h7FF);
    for (int c = 0; c < n_cav; c++) env.write(gq_regs::fault_cause(c), 7);
  endtask

  // TICK RECORD OF THE FLUSHED EVALUATION
  // The scores of the steady record hardly move with one window's features, so the features
  // and valid windows that W's evaluation used are read from the drained tick record. Records
  // are not written while the buffer is frozen, so each drain checks the records written since
  // the latest unfreeze, from the slot that PM_STATUS gave then. The first drain also holds the
  // header and the whole buffer to the model.
  task drain_flushed(longint unsigned base, int index_w, longint features_before[8], string what);
    int capture_trip = env.sb.trips_seen;
    int valid, flags, oldest, written, newest, differ, status;
    int scores[8];
    longint features[8];
    longint ref_w;
    longint unsigned header;

    force_backstop_trip(0);
    wait_frozen(PM_RECORDS + 4);
    env.write(gq_regs::DMA_STATUS, 'hE);
    env.memory.expect_drain(base);
    env.write(gq_regs::DMA_ADDR_LO, int'(base[31:0]));
    env.write(gq_regs::DMA_ADDR_HI, int'(base[63:32]));
    env.write(gq_regs::DMA_CTRL, gq_regs::field("DMA_CTRL_START"));
    wait_dma(gq_regs::field("DMA_STATUS_DONE"), 100000);
    if (unfrozen_index == 0) check_drain(base, capture_trip, PM_RECORDS);

    // RECORDS SINCE THE LATEST UNFREEZE
    header  = env.memory.read64(base);
    oldest  = int'(header[63:48]);
    written = ((oldest - unfrozen_slot) % 512 + 512) % 512;
    newest  = unfrozen_index + written - 1;
    differ  = 0;
    if (index_w < unfrozen_index || index_w > newest || newest >= env.sb.evals_seen)
      gq_log::error($sformatf(
                    "%s: the drain holds evaluations %0d to %0d, W's is %0d and %0d have triggered",
                    what,
                    unfrozen_index,
                    newest,
                    index_w,
                    env.sb.evals_seen
                    ));
    for (int e = unfrozen_index; e <= newest; e++) begin
      int r = ((unfrozen_slot + e - unfrozen_index - oldest) % 512 + 512) % 512;
      int words[24];
      int mask[24];
      longint unsigned record_base = base + 128 + 96 * r;
      void'(gqm_tick_record(e, words, mask));
      for (int b = 0; b < 12; b++) begin
        longint unsigned beat = env.memory.read64(record_base + 8 * b);
        longint unsigned expected = {32'(words[2*b+1]), 32'(words[2*b])};
        longint unsigned exact = {32'(mask[2*b+1]), 32'(mask[2*b])};
        if (((beat ^ expected) & exact) != 0 || !env.memory.present(record_base + 8 * b)) begin
          differ++;
          if (differ <= 8)
            gq_log::error($sformatf(
                          "%s: drained record %0d (evaluation %0d) beat %0d: %016x, model %016x under %016x"
                              ,
                          what,
                          r,
                          e,
                          b,
                          beat,
                          expected,
                          exact
                          ));
        end
      end
      if (e == index_w) begin
        void'(gqm_eval_get(index_w, ref_w, valid, features, scores, flags));
        for (int c = 0; c < n_cav; c++)
        gq_log::info($sformatf(
                     "%s: W's tick record, cavity %0d features %016x, model %016x, before the flush %016x"
                         ,
                     what,
                     c,
                     env.memory.read64(
                         record_base + 32 + 8 * c
                     ),
                     features[c],
                     features_before[c]
                     ));
      end
    end
    gq_log::info($sformatf(
                 "%s: records of evaluations %0d to %0d drained, %0d beats differ",
                 what,
                 unfrozen_index,
                 newest,
                 differ
                 ));

    // UNFREEZE BETWEEN EVALUATIONS
    env.write(gq_regs::DMA_STATUS, 'hE);
    wait_after_decisions();
    env.write(gq_regs::PM_CTRL, gq_regs::field("PM_CTRL_CAPTURE") | gq_regs::field(
              "PM_CTRL_UNFREEZE"));
    env.read(gq_regs::PM_STATUS, status);
    unfrozen_index = env.sb.evals_seen;
    unfrozen_slot  = gq_regs::get("PM_STATUS_NEXT_SLOT", status);
    if ((status & gq_regs::field("PM_STATUS_FROZEN")) != 0)
      gq_log::error($sformatf("%s: PM_STATUS 0x%08x after the unfreeze", what, status));
    env.clear_trips(all_cav);
  endtask
endclass
