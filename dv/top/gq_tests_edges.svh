class gq_tests_edges extends gq_tests_review;
  int stale_limit;
  int enables;  // CAV_EN with the cavities that faulted since the latest refill left out
  bit covered[string];  // "event register offset" of every read that landed next to an edge
  int plantings;
  longint flag_seen;  // cycle in which irq rose for the latest planting, -1 before
  bit flag_watch;

  // Reads of a train ahead of the one or two that land next to the edge
  localparam int TRAIN_LEAD = 3;
  localparam int DBE_PLANTINGS = 150;
  localparam int DBE_LIMIT = 4 * 1332;  // cycles from a planting to its flag
  localparam int SHORT_DEADLINE = 200;  // below the latency of every evaluation

  localparam int EVENT_GAP = 0;
  localparam int EVENT_ORDER = 1;
  localparam int EVENT_STALE = 2;
  localparam int EVENT_FRAME = 3;
  localparam int EVENT_DBE = 4;
  localparam int EVENT_DEADLINE = 5;

  function new(gq_env env);
    super.new(env);
  endfunction

  virtual task run(string name);
    case (name)
      "edges": edges();
      default: super.run(name);
    endcase
  endtask

  // NAMES AND REGISTER SETS
  function string event_name(int kind);
    case (kind)
      EVENT_GAP: return "gap";
      EVENT_ORDER: return "order";
      EVENT_STALE: return "stale";
      EVENT_FRAME: return "framing";
      EVENT_DEADLINE: return "deadline";
      default: return "uncorrectable";
    endcase
  endfunction

  function bit stream_kind(int kind);
    return kind == EVENT_GAP || kind == EVENT_ORDER || kind == EVENT_STALE;
  endfunction

  function int ecc_uncorr(int memory);
    return up.uncorr_counter(memory);
  endfunction

  // Per-cavity registers are named without the cavity, since each stream fault takes another.
  function string register_name(int addr, int c);
    if (addr == gq_regs::STATUS) return "STATUS";
    if (addr == gq_regs::ARM_STATUS) return "ARM_STATUS";
    if (addr == gq_regs::IRQ_STATUS) return "IRQ_STATUS";
    if (addr == gq_regs::IRQ_RAW) return "IRQ_RAW";
    if (addr == gq_regs::DISARM_CAUSE) return "DISARM_CAUSE";
    if (addr == gq_regs::MODULE_FAULT) return "MODULE_FAULT";
    if (addr == gq_regs::FAULT_GAP) return "FAULT_GAP";
    if (addr == gq_regs::FAULT_ORDER) return "FAULT_ORDER";
    if (addr == gq_regs::FAULT_STALE) return "FAULT_STALE";
    if (addr == gq_regs::FAULT_FRAME) return "FAULT_FRAME";
    if (addr == gq_regs::DEADLINE_MISS) return "DEADLINE_MISS";
    if (addr == ecc_uncorr(gq_upset::MEM_WBANK)) return "ECC_UNCORR_WBANK";
    if (addr == ecc_uncorr(gq_upset::MEM_HIST)) return "ECC_UNCORR_HIST";
    if (addr == ecc_uncorr(gq_upset::MEM_PM)) return "ECC_UNCORR_PM";
    if (addr == gq_regs::fault_cav(c)) return "FAULT_CAV[c]";
    if (addr == gq_regs::fault_cause(c)) return "FAULT_CAUSE[c]";
    return $sformatf("0x%03x", addr);
  endfunction

  // Every event is read over the same registers. The flag registers come first.
  function void edge_set(int c, ref int addrs[$]);
    addrs = {
      gq_regs::STATUS,
      gq_regs::ARM_STATUS,
      gq_regs::IRQ_STATUS,
      gq_regs::IRQ_RAW,
      gq_regs::DISARM_CAUSE,
      gq_regs::FAULT_GAP,
      gq_regs::FAULT_ORDER,
      gq_regs::FAULT_STALE,
      gq_regs::FAULT_FRAME,
      gq_regs::DEADLINE_MISS,
      gq_regs::fault_cav(c),
      gq_regs::fault_cause(c),
      gq_regs::MODULE_FAULT,
      ecc_uncorr(gq_upset::MEM_WBANK),
      ecc_uncorr(gq_upset::MEM_HIST),
      ecc_uncorr(gq_upset::MEM_PM)
    };
  endfunction

  // Their edge shows only when the block was armed before the event.
  function bit flag_register(int addr);
    return addr == gq_regs::STATUS || addr == gq_regs::ARM_STATUS ||
        addr == gq_regs::IRQ_STATUS || addr == gq_regs::IRQ_RAW;
  endfunction

  function string place(int offset);
    return offset < 0 ? $sformatf("e-%0d", -offset) : $sformatf("e+%0d", offset);
  endfunction

  function string key(int kind, int addr, int c, int offset);
    return $sformatf("%s %s@%s", event_name(kind), register_name(addr, c), place(offset));
  endfunction

  // EXPECTED VALUES
  // The values the specification gives on either side of the edge, from the registers as
  // they stood before the event and independent of the model.
  function void expected_side(int kind, int c, int addr, bit after, int base[int], output int mask,
                              output int value);
    bit was_armed = (base[gq_regs::STATUS] & gq_regs::field("STATUS_ARMED")) != 0;
    int stream_bit = gq_regs::field("IRQ_STREAM");
    int ecc_bit = gq_regs::field("IRQ_ECC_UNCORR");
    int deadline_bit = gq_regs::field("IRQ_DEADLINE");
    int event_bit = stream_bit;
    string cause = "CAUSE_STREAM";
    int disarm_bit = gq_regs::field("IRQ_DISARM");
    int counter = -1;
    mask  = -1;
    value = base[addr];
    case (kind)
      EVENT_GAP: counter = gq_regs::FAULT_GAP;
      EVENT_ORDER: counter = gq_regs::FAULT_ORDER;
      EVENT_STALE: counter = gq_regs::FAULT_STALE;
      EVENT_FRAME: counter = gq_regs::FAULT_FRAME;
      EVENT_DEADLINE: counter = gq_regs::DEADLINE_MISS;
      default: counter = ecc_uncorr(gq_upset::MEM_WBANK);
    endcase
    if (kind == EVENT_DBE) begin
      event_bit = ecc_bit;
      cause = "CAUSE_ECC";
    end else if (kind == EVENT_DEADLINE) begin
      event_bit = deadline_bit;
      cause = "CAUSE_DEADLINE";
    end

    if (addr == gq_regs::STATUS) begin
      mask = gq_regs::field("STATUS_ARMED");
      if (after) value = 0;
    end else if (addr == gq_regs::ARM_STATUS) begin
      mask = gq_regs::field("ARM_ARMED");
      if (after) value = 0;
    end else if (addr == gq_regs::IRQ_STATUS) begin
      mask = stream_bit | ecc_bit | deadline_bit | disarm_bit;
      if (after) value |= event_bit | (was_armed ? disarm_bit : 0);
    end else if (addr == gq_regs::IRQ_RAW) begin
      mask = stream_bit | disarm_bit;
      if (after) value |= (event_bit == stream_bit ? stream_bit : 0) | disarm_bit;
    end else if (addr == gq_regs::DISARM_CAUSE) begin
      if (after) value |= gq_regs::field(cause);
    end else if (addr == gq_regs::fault_cause(c)) begin
      if (after && kind == EVENT_GAP) value |= gq_regs::field("FAULT_CAUSE_GAP");
      if (after && kind == EVENT_ORDER) value |= gq_regs::field("FAULT_CAUSE_ORDER");
      if (after && kind == EVENT_STALE) value |= gq_regs::field("FAULT_CAUSE_STALE");
    end else if (addr == gq_regs::MODULE_FAULT) begin
      if (after && kind == EVENT_FRAME) value |= gq_regs::field("MODULE_FAULT_FRAME");
    end else if (addr == counter || (addr == gq_regs::fault_cav(c) && stream_kind(kind))) begin
      if (after) value += 1;
    end
  endfunction

  // A read before the edge must hold the old value, one after it the new value.
  function void check_side(int kind, int c, int addr, int value, int offset, int base[int]);
    int mask, wanted;
    expected_side(kind, c, addr, offset > 0, base, mask, wanted);
    if (((value ^ wanted) & mask) != 0)
      gq_log::error($sformatf(
                    "%s event, %s read at %s: 0x%08x, the specification gives 0x%08x under 0x%08x",
                    event_name(
                        kind
                    ),
                    register_name(
                        addr, c
                    ),
                    place(
                        offset
                    ),
                    value,
                    wanted,
                    mask
                    ));
  endfunction

  // The registers before the event, read once they have settled and held against the model.
  task read_bases(int addrs[$], ref int base[int]);
    base.delete();
    foreach (addrs[n]) begin
      int value;
      env.read_settled(addrs[n], value);
      base[addrs[n]] = value;
    end
  endtask

  // READ TRAINS
  // Reads run back to back, so one completes every second cycle, and each is held against the
  // model with no settle time.
  task read_one(int addr, ref longint done[$], ref int values[$]);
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
    done.push_back(vif.cycle);
    values.push_back(vif.prdata);
    env.sb.strict_read[vif.cycle] = 1;
    env.sb.post_read(addr, vif.prdata, vif.pslverr, vif.cycle);
  endtask

  // The first read completes in cycle first.
  task train_at(int addrs[$], longint first, ref longint done[$], ref int values[$]);
    env.apb.lock.get(1);
    @(negedge vif.clk);
    if (vif.cycle > first - 2)
      gq_log::error($sformatf("read train for cycle %0d started in cycle %0d", first, vif.cycle));
    while (vif.cycle < first - 2) @(negedge vif.clk);
    foreach (addrs[n]) read_one(addrs[n], done, values);
    @(posedge vif.clk);
    env.apb.idle();
    env.apb.lock.put(1);
  endtask

  // Reads that complete one cycle before the edge's cycle e, in it, and one after are held
  // against the specification as well. A read in e still returns the old value.
  task report_train(int kind, int c, longint edge_cycle, int addrs[$], longint done[$],
                    int values[$], int base[int]);
    bit was_armed = (base[gq_regs::STATUS] & gq_regs::field("STATUS_ARMED")) != 0;
    string state = "a disarmed";
    string line = "";
    if (was_armed) state = "an armed";
    foreach (done[n]) begin
      int offset = int'(done[n] - edge_cycle);
      line = {line, $sformatf(" %s@%s=0x%0x", register_name(addrs[n], c), place(offset), values[n])};
      if (offset < -1 || offset > 1) continue;
      check_side(kind, c, addrs[n], values[n], offset, base);
      if (was_armed || !flag_register(addrs[n])) covered[key(kind, addrs[n], c, offset)] = 1;
    end
    gq_log::info($sformatf(
                 "%s event of %s block, edge ends cycle e = %0d:%s",
                 event_name(
                     kind
                 ),
                 state,
                 edge_cycle,
                 line
                 ));
  endtask

  // COVERAGE OF THE EDGES
  function void missing_at(int kind, int offset, bit armed, ref int missing[$]);
    int addrs[$];
    edge_set(0, addrs);
    missing.delete();
    foreach (addrs[n])
    if ((armed || !flag_register(
            addrs[n]
        )) && !covered.exists(
            key(kind, addrs[n], 0, offset)
        ))
      missing.push_back(addrs[n]);
  endfunction

  // A stream event armed for the flag registers, or disarmed for the others.
  function void missing_in(int kind, bit armed, bit flags_only, ref int missing[$]);
    int addrs[$];
    edge_set(0, addrs);
    missing.delete();
    foreach (addrs[n]) begin
      bit lacking = 0;
      if (flags_only && !flag_register(addrs[n])) continue;
      if (!armed && flag_register(addrs[n])) continue;
      for (int offset = -1; offset <= 1; offset++)
      if (!covered.exists(key(kind, addrs[n], 0, offset))) lacking = 1;
      if (lacking) missing.push_back(addrs[n]);
    end
  endfunction

  function void report_coverage(int kind);
    int addrs[$];
    string line = "";
    edge_set(0, addrs);
    foreach (addrs[n])
    for (int offset = -1; offset <= 1; offset++) begin
      string name = key(kind, addrs[n], 0, offset);
      if (!covered.exists(name)) gq_log::error({"no read landed next to the edge: ", name});
      else line = {line, $sformatf(" %s@%s", register_name(addrs[n], 0), place(offset))};
    end
    gq_log::info($sformatf("%s event edges read:%s", event_name(kind), line));
  endfunction

  // The next train for a placed edge. An odd train puts one read in e - 1 and the next in
  // e + 1, an even one puts a read in e. The rest of the register set fills the train.
  task plan_train(int kind, int c, bit flags_only, bit armed, output int addrs[$],
                  output int lead_offset);
    int minus[$], zero[$], plus[$], all[$], picked[$], rest[$];
    bit odd;
    edge_set(c, all);
    missing_at(kind, -1, armed, minus);
    missing_at(kind, 0, armed, zero);
    missing_at(kind, 1, armed, plus);
    if (flags_only) begin
      minus = minus.find(a) with (flag_register(a));
      zero  = zero.find(a) with (flag_register(a));
      plus  = plus.find(a) with (flag_register(a));
    end
    odd = minus.size() > 0 || plus.size() > 0;
    if (odd) begin
      picked.push_back(minus.size() > 0 ? same_cavity(minus[0], c) : all[0]);
      picked.push_back(plus.size() > 0 ? same_cavity(plus[0], c) : all[0]);
      lead_offset = -1 - 2 * TRAIN_LEAD;
    end else begin
      picked.push_back(zero.size() > 0 ? same_cavity(zero[0], c) : all[0]);
      lead_offset = -2 * TRAIN_LEAD;
    end
    foreach (all[n]) if (all[n] != picked[0] && all[n] != picked[picked.size()-1]) rest.push_back(all[n]);
    addrs.delete();
    for (int n = 0; n < TRAIN_LEAD; n++) addrs.push_back(rest[n]);
    foreach (picked[n]) addrs.push_back(picked[n]);
    for (int n = TRAIN_LEAD; n < rest.size(); n++) addrs.push_back(rest[n]);
  endtask

  // The coverage lists name cavity 0 for the per-cavity registers.
  function int same_cavity(int addr, int c);
    if (addr == gq_regs::fault_cav(0)) return gq_regs::fault_cav(c);
    if (addr == gq_regs::fault_cause(0)) return gq_regs::fault_cause(c);
    return addr;
  endfunction

  // ARMING
  task clear_flags();
    env.write(gq_regs::IRQ_STATUS, 'h7FF);
    env.write(gq_regs::MODULE_FAULT, 1);
    env.write(gq_regs::DISARM_CAUSE, 'h3F);
    for (int n = 0; n < n_cav; n++) env.write(gq_regs::fault_cause(n), 'h7);
  endtask

  task rearm(string what);
    bit armed;
    env.arm(armed);
    env.write(gq_regs::IRQ_STATUS, 'h7FF);
    expect_armed(1, what);
  endtask

  // STREAM EVENTS
  // The faulting sample is moved past the other cavities of its instant, so that its beats go
  // out in known cycles. A gap skips sample 3 of a window and sample 4 reveals it. An order
  // fault repeats the number of sample 2 in sample 3. A stale cavity sends sample 2 and then
  // nothing, so its idle timer declares it STALE_LIMIT cycles after that sample, long before
  // the window closes.
  task stream_event(int kind, int c, bit flags_only, bit armed);
    int addrs[$];
    int base[int];
    int values[$];
    longint done[$];
    int lead_offset, k, shown;
    longint start, fault, edge_cycle, accepted;

    edge_set(c, addrs);
    read_bases(addrs, base);
    plan_train(kind, c, flags_only, armed, addrs, lead_offset);
    k = window_start_after(env.stream.next_k + 2) + 3;
    shown = kind == EVENT_GAP ? k + 1 : kind == EVENT_ORDER ? k : k - 1;
    start = env.stream.target(shown, c) + 2 * n_cav + 4;
    env.stream.delay_at[8*shown+c] = int'(start - env.stream.target(shown, c));
    env.stream.accepted_at[8*shown+c] = -1;
    if (kind == EVENT_GAP) begin
      env.stream.skip_at[8*k+c] = 1;
      fault = start + 1;
    end else if (kind == EVENT_ORDER) begin
      env.stream.seq_at[8*k+c] = env.stream.sequence_for(k - 1, c);
      fault = start + 1;
    end else begin
      env.stream.dead_from[c] = k;
      env.stream.dead_to[c] = k + 24;
      fault = start + 1 + (stale_limit > 0 ? stale_limit : 1);
    end
    edge_cycle = fault + 1;

    train_at(addrs, edge_cycle + lead_offset, done, values);
    accepted = env.stream.accepted_at[8*shown+c];
    if (accepted != start + 1)
      gq_log::error($sformatf(
                    "%s event of cavity %0d: sample accepted in cycle %0d, wanted %0d",
                    event_name(
                        kind
                    ),
                    c,
                    accepted,
                    start + 1
                    ));
    report_train(kind, c, edge_cycle, addrs, done, values, base);
  endtask

  // The cavity that faulted is left out, so that the others can arm again at once. When one
  // cavity is left, every cavity is enabled again and refills.
  task after_stream_event(int c, string what);
    enables &= ~(1 << c);
    if ($countones(enables) <= 1) begin
      enables = all_cav;
      env.write(gq_regs::CAV_EN, enables);
      env.wait_refill(all_cav);
    end else begin
      env.write(gq_regs::CAV_EN, enables);
    end
    clear_flags();
    rearm(what);
  endtask

  task frame_event();
    int addrs[$];
    int base[int];
    int values[$];
    longint done[$];
    int lead_offset;
    longint wanted, edge_cycle;

    edge_set(0, addrs);
    read_bases(addrs, base);
    plan_train(EVENT_FRAME, 0, 0, 1, addrs, lead_offset);
    wanted = vif.cycle + 400;
    if (!place_frame_fault(wanted)) return;
    edge_cycle = wanted + 1;
    train_at(addrs, edge_cycle + lead_offset, done, values);
    if (env.stream.frame_fault_at != wanted)
      gq_log::error(
          $sformatf(
          "framing fault accepted in cycle %0d, wanted %0d", env.stream.frame_fault_at, wanted));
    report_train(EVENT_FRAME, 0, edge_cycle, addrs, done, values, base);
  endtask

  // UNCORRECTABLE ERRORS
  // A double-bit error in the inactive bank is found by the scrubber at a cycle the test
  // cannot place, so reads run back to back from the planting on, over the registers whose
  // edge has not yet been read from every side. irq rises in the second cycle after the edge,
  // and it is caught just after the clock edge, before the scoreboard takes the reads of the
  // cycle before. The planted bits are flipped back at once, so the word is flagged once.
  task watch_flag(int row, int half, int b0, int b1, longint limit);
    flag_seen = -1;
    while (flag_watch && vif.cycle < limit) begin
      @(posedge vif.clk);
      #1;
      if (vif.irq === 1'b1) begin
        flag_seen = vif.cycle;
        env.sb.post_uncorrectable(flag_seen - 2, gq_upset::MEM_WBANK, 0);
        up.flip(gq_upset::KIND_WBANK, 0, half, row, b0, b1);
        break;
      end
    end
    flag_watch = 0;
  endtask

  task dbe_event(int missing[$]);
    int rows = gqm_image_rows();
    int row = $urandom_range(rows - 1, 0);
    int half = $urandom_range(1, 0);
    int b0 = $urandom_range(up.vif.bank_width - 1, 0);
    int b1;
    int addrs[$];
    int base[int];
    int values[$];
    longint done[$];
    int near_addrs[$];
    int near_values[$];
    longint near_done[$];
    longint planted, limit, edge_cycle;
    int n = 0;
    do b1 = $urandom_range(up.vif.bank_width - 1, 0); while (b1 == b0);

    edge_set(0, addrs);
    read_bases(addrs, base);
    if (vif.irq !== 1'b0) gq_log::error("irq is high before a double-bit error");
    @(negedge vif.clk);
    up.flip(gq_upset::KIND_WBANK, 0, half, row, b0, b1);
    planted = vif.cycle;
    limit = planted + DBE_LIMIT;
    flag_watch = 1;
    flag_seen = -1;
    fork
      watch_flag(row, half, b0, b1, limit);
    join_none

    addrs.delete();
    env.apb.lock.get(1);
    while (vif.cycle < limit && (flag_watch || vif.cycle < flag_seen + 2 * TRAIN_LEAD)) begin
      read_one(missing[n%missing.size()], done, values);
      addrs.push_back(missing[n%missing.size()]);
      n++;
    end
    @(posedge vif.clk);
    env.apb.idle();
    env.apb.lock.put(1);
    if (flag_seen < 0) begin
      gq_log::error($sformatf(
                    "double-bit error in inactive bank row %0d word %0d not flagged within %0d cycles"
                        ,
                    row,
                    half,
                    DBE_LIMIT
                    ));
      flag_watch = 0;
      up.flip(gq_upset::KIND_WBANK, 0, half, row, b0, b1);
      return;
    end
    edge_cycle = flag_seen - 2;
    gq_log::info($sformatf(
                 "double-bit error in inactive bank row %0d word %0d planted in cycle %0d, irq in cycle %0d"
                     ,
                 row,
                 half,
                 planted,
                 flag_seen
                 ));

    // Only the reads near the edge are logged.
    foreach (done[k])
    if (done[k] >= edge_cycle - 2 * TRAIN_LEAD && done[k] <= edge_cycle + 2 * TRAIN_LEAD) begin
      near_addrs.push_back(addrs[k]);
      near_values.push_back(values[k]);
      near_done.push_back(done[k]);
    end
    report_train(EVENT_DBE, 0, edge_cycle, near_addrs, near_done, near_values, base);
  endtask

  // DEADLINE MISSES
  // With DEADLINE below the schedule every evaluation misses at latency DEADLINE + 1, and each
  // miss sets DISARM_CAUSE.DEADLINE. A same-bank swap whose walk has finished takes effect at
  // the end of an evaluation, so the cause is cleared after that evaluation's miss and the
  // swap arms. The miss of the next evaluation is the event.
  task next_reference(output longint ref_cycle);
    longint features[8];
    int scores[8];
    int valid, flags;
    int index = env.sb.evals_seen;
    env.wait_evals(index + 1);
    void'(gqm_eval_get(index, ref_cycle, valid, features, scores, flags));
  endtask

  task deadline_arm(string what, output int armed_at);
    longint ref_cycle, limit;
    int value;
    armed_at = -1;
    for (int attempt = 0; attempt < 4; attempt++) begin
      int seen = env.sb.swaps_seen;
      env.write(gq_regs::SWAP, env.active_bank);
      limit = vif.cycle + 20 * env.TICK;
      do env.read(gq_regs::ARM_STATUS, value);
      while ((value & gq_regs::field(
          "ARM_READY"
      )) == 0 && env.sb.swaps_seen == seen && vif.cycle < limit);
      if (env.sb.swaps_seen == seen) begin
        next_reference(ref_cycle);
        while (vif.cycle < ref_cycle + SHORT_DEADLINE + 8) @(negedge vif.clk);
        env.write(gq_regs::DISARM_CAUSE, 'h3F);
        limit = vif.cycle + 4 * env.TICK;
        while (env.sb.swaps_seen == seen && vif.cycle < limit) @(negedge vif.clk);
      end
      if (env.sb.swaps_seen == seen) begin
        gq_log::error({what, ": the swap did not take effect"});
        return;
      end
      armed_at = env.sb.evals_seen;
      env.write(gq_regs::IRQ_STATUS, 'h7FF);
      if (env.sb.last_swap_armed) begin
        expect_armed(1, what);
        return;
      end
    end
    gq_log::error({what, ": four swaps did not arm"});
  endtask

  // The reads before the event must finish ahead of the next trigger, or the block is no
  // longer armed when they are taken.
  task deadline_event(int armed_at);
    int addrs[$];
    int base[int];
    int values[$];
    longint done[$];
    int lead_offset;
    longint ref_cycle, edge_cycle;

    edge_set(0, addrs);
    read_bases(addrs, base);
    plan_train(EVENT_DEADLINE, 0, 0, 1, addrs, lead_offset);
    if (env.sb.evals_seen != armed_at) begin
      gq_log::error("a trigger came before the reads ahead of a deadline miss");
      return;
    end
    next_reference(ref_cycle);
    edge_cycle = ref_cycle + SHORT_DEADLINE + 1;
    train_at(addrs, edge_cycle + lead_offset, done, values);
    report_train(EVENT_DEADLINE, 0, edge_cycle, addrs, done, values, base);
  endtask

  task deadline_phase();
    int missing[$];
    int armed_at;
    wait_after_decisions();
    scores_off();
    env.sb.every_decision_late = 1;
    env.write(gq_regs::DEADLINE, SHORT_DEADLINE);
    missing_in(EVENT_DEADLINE, 1, 0, missing);
    for (int events = 0; missing.size() > 0 && events < 48; events++) begin
      clear_flags();
      deadline_arm("arming with every evaluation late", armed_at);
      if (armed_at < 0) break;
      deadline_event(armed_at);
      missing_in(EVENT_DEADLINE, 1, 0, missing);
    end
    wait_after_decisions();
    env.write(gq_regs::DEADLINE, 784);
    env.sb.every_decision_late = 0;
    scores_on();
    report_coverage(EVENT_DEADLINE);
    clear_flags();
    rearm("after the deadline misses");
  endtask

  // STREAM FAULTS OF ONE KIND
  // Armed, each fault takes the next cavity still enabled and covers the flag registers.
  // Disarmed, the faults go round every cavity and cover the others, which change at the same
  // edge whether or not the block was armed.
  task stream_phase(int kind, bit armed, inout int c);
    int missing[$];
    int events = 0;
    missing_in(kind, armed, armed, missing);
    while (missing.size() > 0 && events < 40) begin
      events++;
      if (armed) while (!enables[c]) c = (c + 1) % n_cav;
      else clear_flags();
      scores_off();
      stream_event(kind, c, armed, armed);
      scores_on();
      if (armed)
        after_stream_event(c, $sformatf("after a %s fault of cavity %0d", event_name(kind), c));
      c = (c + 1) % n_cav;
      missing_in(kind, armed, armed, missing);
    end
  endtask

  // TEST
  task edges();
    gq_record rec = env.load_record(record_name("steady"));
    int missing[$];
    int c = 0;
    if (rec == null) return;
    if (n_cav < 3) begin
      gq_log::error("edges needs three cavities");
      return;
    end
    bring_up(rec, all_cav);
    env.read(gq_regs::STALE_LIMIT, stale_limit);
    stale_limit &= 'hFFFF;
    enables = all_cav;
    env.wait_refill(all_cav);
    clear_flags();
    rearm("first arming");

    // FRAMING FAULTS
    missing_in(EVENT_FRAME, 1, 0, missing);
    for (int events = 0; missing.size() > 0 && events < 40; events++) begin
      scores_off();
      frame_event();
      scores_on();
      clear_flags();
      rearm("after a framing fault");
      missing_in(EVENT_FRAME, 1, 0, missing);
    end
    report_coverage(EVENT_FRAME);

    // DOUBLE-BIT ERRORS
    env.write(gq_regs::IRQ_ENABLE, gq_regs::field("IRQ_SWAP") | gq_regs::field("IRQ_ECC_UNCORR"));
    missing_in(EVENT_DBE, 1, 0, missing);
    while (missing.size() > 0 && plantings < DBE_PLANTINGS) begin
      plantings++;
      scores_off();
      dbe_event(missing);
      scores_on();
      clear_flags();
      rearm("after a double-bit error");
      missing_in(EVENT_DBE, 1, 0, missing);
    end
    env.write(gq_regs::IRQ_ENABLE, gq_regs::field("IRQ_SWAP"));
    gq_log::info($sformatf("%0d double-bit errors planted", plantings));
    report_coverage(EVENT_DBE);

    deadline_phase();

    // GAP, ORDER AND STALE FAULTS
    for (int kind = EVENT_GAP; kind <= EVENT_STALE; kind++) stream_phase(kind, 1, c);
    enables = all_cav;
    env.write(gq_regs::CAV_EN, enables);
    for (int kind = EVENT_GAP; kind <= EVENT_STALE; kind++) stream_phase(kind, 0, c);
    for (int kind = EVENT_GAP; kind <= EVENT_STALE; kind++) report_coverage(kind);
    scores_on();
    env.finish();
  endtask
endclass
