class gq_tests_edges extends gq_tests_review;
  int stale_limit;
  int enables;  // CAV_EN with the cavities that faulted since the latest refill left out
  bit covered[string];  // "event register offset" of every read that landed next to an edge
  int plantings;
  longint flag_seen;  // cycle in which irq rose for the latest event, -1 before
  bit flag_watch;
  int sched_err;  // offset of SCHED_ERR

  // WORD OF THE LATEST PLANTED ERROR
  int spot_kind;
  int spot_unit;
  int spot_index;
  int spot_address;
  int spot_bit0;
  int spot_bit1;
  int spot_owners;  // cavities whose ring data the word holds
  longint planted_at;

  // DECISIONS AT THE SEQUENCER'S OUTPUT
  int decisions_seen[8];
  longint decided_at[8];
  int edge_delay[8];  // cycles from the request of a head flip to its edge, by unit

  int short_deadline;  // DEADLINE below the latency of every evaluation

  // SWAPS
  longint swap_distance;  // trigger reference cycle to the first cycle after the swap's edge
  int swap_delay;  // cycles from the last decisions to a SWAP write
  int digests[2];

  // Reads of a train ahead of the one or two that land next to the edge
  localparam int TRAIN_LEAD = 3;
  localparam int DBE_PLANTINGS = 150;
  localparam int DBE_LIMIT = 4 * 1332;  // cycles from a planting to its flag
  localparam int EVENT_LIMIT = 90;  // events of one kind with the block armed, and disarmed
  localparam int HEAD_STAGE = 3;
  localparam int MODEL_LAG = 2;  // irq rises three cycles after a failing tag check

  localparam int EVENT_GAP = 0;
  localparam int EVENT_ORDER = 1;
  localparam int EVENT_STALE = 2;
  localparam int EVENT_FRAME = 3;
  localparam int EVENT_DBE = 4;
  localparam int EVENT_DEADLINE = 5;
  localparam int EVENT_RING = 6;
  localparam int EVENT_PM = 7;
  localparam int EVENT_SCHED = 8;
  localparam int EVENT_SWAP = 9;

  function new(gq_env env);
    super.new(env);
    sched_err = gq_regs::offset("SCHED_ERR");
  endfunction

  virtual task run(string name);
    case (name)
      "edges": edges();
      "edges_ecc": edges_ecc();
      "edges_schedule": edges_schedule();
      "edges_swap": edges_swap();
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
      EVENT_DBE: return "bank uncorrectable";
      EVENT_RING: return "ring uncorrectable";
      EVENT_PM: return "post-mortem uncorrectable";
      EVENT_SCHED: return "schedule";
      default: return "swap";
    endcase
  endfunction

  function bit stream_kind(int kind);
    return kind == EVENT_GAP || kind == EVENT_ORDER || kind == EVENT_STALE;
  endfunction

  function int ecc_uncorr(int memory);
    return up.uncorr_counter(memory);
  endfunction

  function int ecc_memory(int kind);
    if (kind == EVENT_RING) return gq_upset::MEM_HIST;
    if (kind == EVENT_PM) return gq_upset::MEM_PM;
    return gq_upset::MEM_WBANK;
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
    if (addr == sched_err) return "SCHED_ERR";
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
      ecc_uncorr(gq_upset::MEM_PM),
      sched_err
    };
  endfunction

  // Their edge shows only when the block was armed before the event.
  function bit flag_register(int addr);
    return addr == gq_regs::STATUS || addr == gq_regs::ARM_STATUS || addr == gq_regs::IRQ_STATUS ||
        addr == gq_regs::IRQ_RAW;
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
    int disarm_bit = gq_regs::field("IRQ_DISARM");
    int swap_bit = gq_regs::field("IRQ_SWAP");
    int event_bit = stream_bit;
    string cause = "CAUSE_STREAM";
    int counter = -1;
    mask  = -1;
    value = base[addr];
    case (kind)
      EVENT_GAP:   counter = gq_regs::FAULT_GAP;
      EVENT_ORDER: counter = gq_regs::FAULT_ORDER;
      EVENT_STALE: counter = gq_regs::FAULT_STALE;
      EVENT_FRAME: counter = gq_regs::FAULT_FRAME;
      EVENT_DEADLINE: begin
        counter = gq_regs::DEADLINE_MISS;
        event_bit = deadline_bit;
        cause = "CAUSE_DEADLINE";
      end
      EVENT_SCHED: begin
        counter = sched_err;
        event_bit = ecc_bit;
        cause = "CAUSE_ECC";
      end
      EVENT_SWAP: begin
        event_bit = swap_bit;
        cause = "CAUSE_SWAP";
      end
      default: begin
        counter = ecc_uncorr(ecc_memory(kind));
        event_bit = ecc_bit;
        cause = "CAUSE_ECC";
      end
    endcase

    if (addr == gq_regs::STATUS) begin
      mask = gq_regs::field("STATUS_ARMED");
      if (after) value = 0;
    end else if (addr == gq_regs::ARM_STATUS) begin
      if (kind == EVENT_SWAP) begin
        swap_outcome(base, after, mask, value);
      end else begin
        mask = ~(gq_regs::field("ARM_WALKING") | gq_regs::field("ARM_READY"));
        if (after) value &= ~gq_regs::field("ARM_ARMED");
      end
    end else if (addr == gq_regs::IRQ_STATUS) begin
      mask = stream_bit | ecc_bit | deadline_bit | disarm_bit | swap_bit;
      if (after) value |= event_bit | (was_armed ? disarm_bit : 0);
    end else if (addr == gq_regs::IRQ_RAW) begin
      if (after) begin
        value |= disarm_bit | (event_bit == stream_bit ? stream_bit : 0);
        if (kind == EVENT_SWAP) value &= ~swap_bit;
      end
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

  // A swap whose walk has finished reads as pending and ready up to its edge. After the edge
  // the swap is taken, with the checks as they stood before it. Every swap of these tests
  // fails the digest, and the refill check is left to the model.
  function void swap_outcome(int base[int], bit after, output int mask, output int value);
    int old_value = base[gq_regs::ARM_STATUS];
    bit target = (old_value & gq_regs::field("ARM_TARGET")) != 0;
    bit bank = (old_value & gq_regs::field("ARM_BANK")) != 0;
    int count = (old_value >> 16) & 'hFF;
    mask  = ~gq_regs::field("ARM_LAST_REFILL");
    value = old_value;
    if (!after) return;
    value = old_value & gq_regs::field("ARM_LAST_REFILL");
    if (target) value |= gq_regs::field("ARM_BANK");
    if (base[gq_regs::DISARM_CAUSE] == 0) value |= gq_regs::field("ARM_LAST_CAUSE");
    if (target == bank) value |= gq_regs::field("ARM_LAST_SAME");
    value |= ((count + 1) & 'hFF) << 16;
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
      line = {
        line, $sformatf(" %s@%s=0x%0x", register_name(addrs[n], c), place(offset), values[n])
      };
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
    if ((armed || !flag_register(addrs[n])) && !covered.exists(key(kind, addrs[n], 0, offset)))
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
    foreach (all[n])
      if (all[n] != picked[0] && all[n] != picked[picked.size()-1]) rest.push_back(all[n]);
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
  // out in known cycles. Its beat 1 is transferred at the port in start + 1 and taken from the
  // input slice, so accepted, in start + 2. A gap skips sample 3 of a window and sample 4 reveals it. An order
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
      fault = start + 2;
    end else if (kind == EVENT_ORDER) begin
      env.stream.seq_at[8*k+c] = env.stream.sequence_for(k - 1, c);
      fault = start + 2;
    end else begin
      env.stream.dead_from[c] = k;
      env.stream.dead_to[c] = k + 24;
      fault = start + 2 + (stale_limit > 0 ? stale_limit : 1);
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

  // The cavity whose count restarted is left out, so that the others can arm again at once.
  // When one cavity is left, every cavity is enabled again and refills.
  task leave_out(int c, string what);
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
    if (env.stream.frame_fault_at + 1 != wanted)
      gq_log::error(
          $sformatf(
          "framing fault accepted in cycle %0d, wanted %0d", env.stream.frame_fault_at + 1, wanted
          ));
    report_train(EVENT_FRAME, 0, edge_cycle, addrs, done, values, base);
  endtask

  // EDGES SEEN BY IRQ
  // Where the test cannot place the edge, reads run back to back from the stimulus on, over
  // the registers whose edge is still missing, until irq rises and for a few reads after. irq
  // rises in the second cycle after the edge. It is caught just after the clock edge, before
  // the scoreboard takes the reads of the cycle before, and the event goes to the model then.
  task catch_edge(int kind, int missing[$], longint limit, int base[int]);
    int addrs[$];
    int values[$];
    longint done[$];
    int near_addrs[$];
    int near_values[$];
    longint near_done[$];
    longint edge_cycle;
    int n = 0;

    start_watch(kind, limit);
    env.apb.lock.get(1);
    while (vif.cycle < limit && (flag_watch || vif.cycle < flag_seen + 2 * TRAIN_LEAD)) begin
      read_one(missing[n%missing.size()], done, values);
      addrs.push_back(missing[n%missing.size()]);
      n++;
    end
    @(posedge vif.clk);
    env.apb.idle();
    env.apb.lock.put(1);
    flag_watch = 0;
    if (flag_seen < 0) return;

    // Only the reads near the edge are logged.
    edge_cycle = flag_seen - 2;
    foreach (done[k])
      if (done[k] >= edge_cycle - 2 * TRAIN_LEAD && done[k] <= edge_cycle + 2 * TRAIN_LEAD) begin
        near_addrs.push_back(addrs[k]);
        near_values.push_back(values[k]);
        near_done.push_back(done[k]);
      end
    report_train(kind, 0, edge_cycle, near_addrs, near_done, near_values, base);
  endtask

  task start_watch(int kind, longint limit);
    flag_watch = 1;
    flag_seen  = -1;
    for (int c = 0; c < 8; c++) begin
      decisions_seen[c] = up.vif.decisions[c];
      decided_at[c] = -1;
    end
    fork
      watch_irq(kind, limit);
    join_none
  endtask

  task watch_irq(int kind, longint limit);
    while (flag_watch && vif.cycle < limit) begin
      @(posedge vif.clk);
      #1;
      note_decisions();
      if (vif.irq === 1'b1) begin
        flag_seen = vif.cycle;
        report_event(kind);
        break;
      end
    end
    flag_watch = 0;
  endtask

  // The agent counts a decision at the clock edge that ends its cycle.
  function void note_decisions();
    for (int c = 0; c < n_cav; c++) begin
      if (up.vif.decisions[c] == decisions_seen[c]) continue;
      decisions_seen[c] = up.vif.decisions[c];
      decided_at[c] = vif.cycle - 1;
    end
  endfunction

  function int decided_in(longint cycle);
    for (int c = 0; c < n_cav; c++) if (decided_at[c] == cycle) return c;
    return -1;
  endfunction

  // An uncorrectable error is flagged at its edge, and the planted bits are flipped back at
  // once, so the word is flagged once. A failing tag check comes a cycle before its edge and
  // names the cavity decided in that cycle. A swap goes to the model ahead of the reads of the
  // first cycle after its edge, which must see it.
  task report_event(int kind);
    gq_event swap_event;
    case (kind)
      EVENT_SCHED: begin
        int cav = decided_in(flag_seen - 3);
        if (cav < 0)
          gq_log::error($sformatf(
                        "no decision in cycle %0d, where the schedule error of irq %0d failed",
                        flag_seen - 3,
                        flag_seen
                        ));
        env.sb.post_schedule_error(flag_seen - 3, cav);
      end
      EVENT_SWAP: begin
        swap_event = new(EV_SWAP, flag_seen - 1);
        if (!env.sb.swap_pending) gq_log::error("irq rose with no swap pending");
        else env.sb.process(swap_event);
      end
      default: begin
        env.sb.post_uncorrectable(flag_seen - 2, ecc_memory(kind), spot_owners);
        up.flip(spot_kind, spot_unit, spot_index, spot_address, spot_bit0, spot_bit1);
      end
    endcase
  endtask

  // UNCORRECTABLE ERRORS
  // Two bits of one word are flipped at a falling edge. A weight bank error goes into the
  // inactive bank, a post-mortem error into a slot 200 to 299 records ahead of the next tick
  // record, and a ring error into the slot of the deepest ring that the latest evaluation wrote, planted
  // before the next one starts. The network reads that slot next as x[t - d], d - 1
  // evaluations on, so the scrubber finds the error first. Word 1 of a layer-0 memory in a
  // one-cavity build holds no cavity's data, but the scrubber reads its two-word memory again
  // before irq shows the first flag, so the second flag cannot be given to the model.
  task choose_spot(int kind, int owner);
    int width;
    spot_owners = 0;
    if (kind == EVENT_DBE) begin
      spot_kind = gq_upset::KIND_WBANK;
      spot_unit = 0;
      spot_index = $urandom_range(1, 0);
      spot_address = $urandom_range(gqm_image_rows() - 1, 0);
      width = up.vif.bank_width;
    end else if (kind == EVENT_PM) begin
      int status;
      env.read(gq_regs::PM_STATUS, status);
      spot_kind = gq_upset::KIND_PM;
      spot_unit = plantings % 3;
      spot_index = 0;
      spot_address = (gq_regs::get("PM_STATUS_NEXT_SLOT", status) + $urandom_range(299, 200)) %
          up.vif.pm_depth;
      width = up.vif.pm_width;
    end else begin
      int layer = env.n_layers - 1;
      spot_kind = gq_upset::KIND_HIST;
      spot_unit = layer;
      spot_index = up.ring_port(layer, owner);
      spot_address = up.ring_address(layer, owner, env.sb.evals_seen - 1);
      spot_owners = 1 << owner;
      width = up.width_of(gq_upset::KIND_HIST, layer);
    end
    spot_bit0 = $urandom_range(width - 1, 0);
    do spot_bit1 = $urandom_range(width - 1, 0); while (spot_bit1 == spot_bit0);
  endtask

  task plant_after(int delay);
    repeat (delay) @(negedge vif.clk);
    up.flip(spot_kind, spot_unit, spot_index, spot_address, spot_bit0, spot_bit1);
    planted_at = vif.cycle;
    plantings++;
  endtask

  task memory_event(int kind, int owner, int missing[$]);
    int addrs[$];
    int base[int];
    longint limit;

    edge_set(0, addrs);
    read_bases(addrs, base);
    if (vif.irq !== 1'b0) gq_log::error("irq is high before a double-bit error");
    if (kind == EVENT_RING) wait_between_evaluations();
    choose_spot(kind, owner);

    // The reads start after a random number of cycles, so that any register of the rotation
    // can land next to the edge, even where the scrubber reaches the word at a fixed cycle of
    // the schedule.
    repeat ($urandom_range(2 * missing.size() + 1, 0)) @(negedge vif.clk);
    planted_at = -1;
    limit = vif.cycle + DBE_LIMIT;
    fork
      plant_after(1);
    join_none
    catch_edge(kind, missing, limit, base);
    if (flag_seen < 0) begin
      gq_log::error($sformatf(
                    "%s error in memory %0d/%0d/%0d word %0d not flagged within %0d cycles",
                    event_name(
                        kind
                    ),
                    spot_kind,
                    spot_unit,
                    spot_index,
                    spot_address,
                    limit - planted_at
                    ));
      up.flip(spot_kind, spot_unit, spot_index, spot_address, spot_bit0, spot_bit1);
      return;
    end
    gq_log::info($sformatf(
                 "%s error in memory %0d/%0d/%0d word %0d planted in cycle %0d, irq %0d cycles later"
                     ,
                 event_name(
                     kind
                 ),
                 spot_kind,
                 spot_unit,
                 spot_index,
                 spot_address,
                 planted_at,
                 flag_seen - planted_at
                 ));
  endtask

  // A ring error goes into the words of the spare cavity, which is left disabled, so the block
  // can arm again at once. A one-cavity build has no spare, and its only cavity refills after
  // each error of the armed block. The specification does not give the edge at which a ring
  // error restarts the owner's count, and the model restarts it at the error. An enabled owner
  // can then read one count apart in the model and the block, after an error between a trigger
  // and the end of its evaluation, until the count is full again. A disabled cavity's count
  // stays at 0.
  task memory_phase(int kind, bit armed, int owner);
    int missing[$];
    missing_in(kind, armed, armed, missing);
    for (int events = 0; missing.size() > 0 && events < EVENT_LIMIT; events++) begin
      if (!armed) clear_flags();
      scores_off();
      memory_event(kind, owner, missing);
      scores_on();
      if (armed && kind == EVENT_RING && enables[owner]) begin
        leave_out(owner, $sformatf("after a %s error", event_name(kind)));
      end else if (armed) begin
        clear_flags();
        rearm($sformatf("after a %s error", event_name(kind)));
      end
      missing_in(kind, armed, armed, missing);
    end
  endtask

  // SCHEDULE ERRORS
  // One of the head's cavity flops is flipped at its next pass, so the head strobes the score
  // for another cavity than the schedule and the check fails in the decision cycle. The score
  // itself is kept. The model trails the block, because irq shows the error only three cycles
  // after the failing cycle. It trails only while the test waits for irq, because the permit
  // monitor follows the model. The flip is requested half a decision period ahead of the
  // decision of the wanted cavity, placed from MAX_LATENCY, which is the latency of the last
  // cavity.
  function int decision_period();
    int lanes = 256 / env.n_ch;
    return 3 * env.n_ch / lanes > env.n_ch / 8 ? 3 * env.n_ch / lanes : env.n_ch / 8;
  endfunction

  task request_flip(int unit, longint at);
    logic [511:0] word;
    while (vif.cycle < at) @(negedge vif.clk);
    env.sb.model_lag = MODEL_LAG;
    up.request(0, gq_upset::KIND_TAG, HEAD_STAGE, unit, 0, $urandom_range(7, 0), -1, 0, word);
  endtask

  // The first error of a unit is caught by reads that start a random number of cycles ahead
  // of the request, so that any register of the rotation can land next to the edge. It gives
  // the distance from the request to the edge, and the trains of the later errors are placed
  // by it, as for a stream fault.
  task schedule_event(int unit, int wanted, int last_latency, bit armed, output int named);
    int addrs[$];
    int base[int];
    int missing[$];
    int values[$];
    longint done[$];
    longint ref_cycle, request_at, edge_cycle;
    longint features[8];
    int scores[8];
    int valid, flags, index, flips, lead_offset;
    int period = decision_period();

    named = -1;
    edge_set(0, addrs);
    read_bases(addrs, base);
    if (vif.irq !== 1'b0) gq_log::error("irq is high before a schedule error");
    index = env.sb.evals_seen;
    env.wait_evals(index + 1);
    void'(gqm_eval_get(index, ref_cycle, valid, features, scores, flags));
    request_at = ref_cycle + last_latency - (n_cav - 1 - wanted) * period - period / 2;
    flips = up.vif.tag_flips;
    if (edge_delay[unit] == 0) begin
      missing_in(EVENT_SCHED, armed, armed, missing);
      while (vif.cycle < request_at - $urandom_range(2 * missing.size() + 2, 2)) @(negedge vif.clk);
      fork
        request_flip(unit, request_at);
      join_none
      catch_edge(EVENT_SCHED, missing, vif.cycle + 2 * env.TICK, base);
    end else begin
      plan_train(EVENT_SCHED, 0, armed, armed, addrs, lead_offset);
      edge_cycle = request_at + edge_delay[unit];
      while (vif.cycle < edge_cycle + lead_offset - 16) @(negedge vif.clk);
      start_watch(EVENT_SCHED, vif.cycle + 2 * env.TICK);
      fork
        request_flip(unit, request_at);
      join_none
      train_at(addrs, edge_cycle + lead_offset, done, values);
      while (flag_watch) @(negedge vif.clk);
      if (flag_seen >= 0) report_train(EVENT_SCHED, 0, flag_seen - 2, addrs, done, values, base);
    end
    env.sb.model_lag = 0;

    if (up.vif.tag_flips != flips + 1) gq_log::error("the head flop was not flipped");
    if (flag_seen < 0) begin
      gq_log::error($sformatf(
                    "head unit %0d flipped in cycle %0d raised no interrupt", unit, up.vif.tag_cycle
                    ));
      return;
    end
    if (edge_delay[unit] == 0) edge_delay[unit] = int'(flag_seen - 2 - request_at);
    else if (flag_seen - 2 != edge_cycle)
      gq_log::info($sformatf(
                   "schedule error edge in cycle %0d, placed for %0d", flag_seen - 2, edge_cycle));
    named = decided_in(flag_seen - 3);
    gq_log::info($sformatf(
                 "head unit %0d flipped in cycle %0d for cavity %0d, check failed in cycle %0d, cavity %0d named"
                     ,
                 unit,
                 up.vif.tag_cycle,
                 wanted,
                 flag_seen - 3,
                 named
                 ));
  endtask

  // Armed, the errors name a cavity already left out where there is one, and a named cavity
  // that is still enabled is left out before the block arms again. Disarmed, they name every
  // cavity in turn.
  task schedule_phase(bit armed, inout int unit);
    int missing[$];
    int named, last_latency, wanted;
    env.read(gq_regs::MAX_LATENCY, last_latency);
    last_latency &= 'hFFFF;
    missing_in(EVENT_SCHED, armed, armed, missing);
    for (int events = 0; missing.size() > 0 && events < EVENT_LIMIT; events++) begin
      if (!armed) clear_flags();
      wanted = events % n_cav;
      if (armed) begin
        wanted = 0;
        while (wanted < n_cav - 1 && enables[wanted]) wanted++;
        if (enables[wanted]) wanted = 0;
      end
      scores_off();
      schedule_event(unit, wanted, last_latency, armed, named);
      scores_on();
      unit = unit == 5 ? 7 : 5;
      if (armed && named >= 0 && enables[named]) begin
        leave_out(named, $sformatf("after a schedule error naming cavity %0d", named));
      end else if (armed) begin
        clear_flags();
        rearm("after a schedule error");
      end
      missing_in(EVENT_SCHED, armed, armed, missing);
    end
  endtask

  // SWAPS WHOSE DIGEST DOES NOT MATCH
  // The swap takes effect at the boundary after the evaluation in which its walk finished. The
  // specification does not place that boundary, so the test takes its distance from the
  // evaluation's trigger reference cycle from the swap before, places the edge there once the
  // walk is seen to have finished, and takes the edge from irq in the end.
  function longint distance_of_latest_swap();
    longint ref_cycle;
    longint features[8];
    int scores[8];
    int valid, flags;
    for (int index = env.sb.evals_seen - 1; index >= 0; index--) begin
      void'(gqm_eval_get(index, ref_cycle, valid, features, scores, flags));
      if (ref_cycle < env.sb.last_swap_cycle) return env.sb.last_swap_cycle - ref_cycle;
    end
    return -1;
  endfunction

  task placed_swap(int target, bit armed);
    int addrs[$];
    int base[int];
    int values[$];
    longint done[$];
    longint ref_cycle, edge_cycle, limit, ready_at;
    longint features[8];
    int scores[8];
    int valid, flags, value, lead_offset, index;
    int seen = env.sb.swaps_seen;
    bit placed = 0;
    string what = $sformatf("%s swap to bank %0d", armed ? "armed" : "disarmed", target);

    wait_after_decisions();
    index = env.sb.evals_seen;
    if (vif.irq !== 1'b0) gq_log::error({what, ": irq is high before the swap"});
    if (swap_delay > 0) env.wait_cycles(swap_delay);
    env.write(gq_regs::SWAP, target);
    limit = vif.cycle + 6 * env.TICK;
    start_watch(EVENT_SWAP, limit);

    // WALK
    do
      env.read(gq_regs::ARM_STATUS, value);
    while ((value & gq_regs::field(
        "ARM_READY"
    )) == 0 && flag_seen < 0 && vif.cycle < limit);
    ready_at = vif.cycle;

    // PLACEMENT
    if (flag_seen < 0 && vif.cycle < limit) begin
      scores_off();
      edge_set(0, addrs);
      read_bases(addrs, base);
      plan_train(EVENT_SWAP, 0, armed, armed, addrs, lead_offset);
      forever begin
        env.wait_evals(index + 1);
        void'(gqm_eval_get(index, ref_cycle, valid, features, scores, flags));
        edge_cycle = ref_cycle + swap_distance - 1;
        if (edge_cycle > ready_at || flag_seen >= 0) break;
        index++;
      end
      placed = flag_seen < 0 && vif.cycle < edge_cycle + lead_offset - 4;
      if (armed && (base[gq_regs::STATUS] & gq_regs::field("STATUS_ARMED")) == 0)
        gq_log::error({what, ": the block was not armed before the swap"});
    end
    if (placed) train_at(addrs, edge_cycle + lead_offset, done, values);
    scores_on();

    while (env.sb.swaps_seen == seen && vif.cycle < limit) @(negedge vif.clk);
    flag_watch = 0;
    if (env.sb.swaps_seen == seen) begin
      gq_log::error({what, ": the swap did not take effect"});
      return;
    end
    env.active_bank = target;
    if (placed) begin
      if (flag_seen - 2 != edge_cycle)
        gq_log::info($sformatf(
                     "%s: edge in cycle %0d, placed for %0d", what, flag_seen - 2, edge_cycle));
      report_train(EVENT_SWAP, 0, flag_seen - 2, addrs, done, values, base);
    end else begin
      // A walk may wait for a scrub pass, so the next SWAP write moves by a third of a tick
      // to let its walk end earlier in an evaluation.
      gq_log::info($sformatf(
                   "%s: walk finished in cycle %0d, too late to place the edge", what, ready_at));
      swap_delay = (swap_delay + env.TICK / 3) % env.TICK;
    end
    swap_distance = distance_of_latest_swap();
  endtask

  // Bank loaded with the build's image but for one bit in byte 63 of the head row, which the
  // network does not use, so the two banks give the same scores and different digests.
  task load_altered_bank(int bank);
    int row = gqm_image_rows() - 1;
    int data[8] = env.image.words[2*row+1];
    data[7] ^= 32'h8000_0000;
    env.load_bank(bank, env.image);
    env.write(gq_regs::BANK_ADDR, gq_regs::bank_addr_value(bank, row, 1));
    for (int k = 0; k < 8; k++) env.write(gq_regs::bank_data(k), data[k]);
    env.write(gq_regs::BANK_CMD, gq_regs::field("BANK_CMD_WRITE"));
    env.wait_cycles(3);
    digests[0] = gqm_digest(0);
    digests[1] = gqm_digest(1);
    if (digests[0] == digests[1]) gq_log::error("the two banks have the same digest");
  endtask

  // An armed swap goes to the other bank, whose digest differs from DIGEST, so the flag falls
  // at its edge. The bank change restarts every refill count, and while the block refills, swaps
  // to the same bank fail the digest for the same reason and cover the other registers.
  task swap_phase();
    int missing[$];
    int others [$];
    for (int events = 0; events < EVENT_LIMIT; events++) begin
      missing_in(EVENT_SWAP, 1, 1, missing);
      if (missing.size() == 0) break;
      placed_swap(1 - env.active_bank, 1);
      missing_in(EVENT_SWAP, 0, 0, others);
      while (others.size() > 0 && !env.refill_complete(
          enables
      )) begin
        clear_flags();
        placed_swap(env.active_bank, 0);
        missing_in(EVENT_SWAP, 0, 0, others);
      end
      env.wait_refill(enables);
      env.write(gq_regs::DIGEST, digests[env.active_bank]);
      clear_flags();
      rearm("after a swap to the other bank");
      swap_distance = distance_of_latest_swap();
    end

    missing_in(EVENT_SWAP, 0, 0, others);
    if (others.size() > 0) env.write(gq_regs::DIGEST, digests[1-env.active_bank]);
    for (int events = 0; others.size() > 0 && events < EVENT_LIMIT; events++) begin
      clear_flags();
      placed_swap(env.active_bank, 0);
      missing_in(EVENT_SWAP, 0, 0, others);
    end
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
    armed_at = -1;
    for (int attempt = 0; attempt < 4; attempt++) begin
      int seen = env.sb.swaps_seen;
      env.write(gq_regs::SWAP, env.active_bank);
      limit = vif.cycle + 20 * env.TICK;

      // The walk may wait for a scrub pass, so its end is not placed. The causes are cleared
      // after the miss of every evaluation until the swap takes effect at one of their ends.
      while (env.sb.swaps_seen == seen && vif.cycle < limit) begin
        int index = env.sb.evals_seen;
        while (env.sb.evals_seen == index && env.sb.swaps_seen == seen && vif.cycle < limit)
        @(negedge vif.clk);
        ref_cycle = env.sb.last_ref_cycle;
        while (vif.cycle < ref_cycle + short_deadline + 8 && env.sb.swaps_seen == seen)
        @(negedge vif.clk);
        if (env.sb.swaps_seen == seen) env.write(gq_regs::DISARM_CAUSE, 'h3F);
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
    edge_cycle = ref_cycle + short_deadline + 1;
    train_at(addrs, edge_cycle + lead_offset, done, values);
    report_train(EVENT_DEADLINE, 0, edge_cycle, addrs, done, values, base);
  endtask

  // DEADLINE is 200, or half of MAX_LATENCY where that is less, as in the small build.
  task deadline_phase();
    int missing[$];
    int armed_at, latency;
    env.read(gq_regs::MAX_LATENCY, latency);
    latency &= 'hFFFF;
    short_deadline = latency / 2 < 200 ? latency / 2 : 200;
    wait_after_decisions();
    scores_off();
    env.sb.every_decision_late = 1;
    env.write(gq_regs::DEADLINE, short_deadline);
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
      if (armed) leave_out(c, $sformatf("after a %s fault of cavity %0d", event_name(kind), c));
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
      scores_off();
      memory_event(EVENT_DBE, -1, missing);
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

  // Steady stream, every enabled cavity refilled and the block armed, with irq enabled for
  // swaps and uncorrectable errors. With ECC_UNCORR enabled as well, the permit monitor accepts
  // a rise of irq for a swap that the test has already given to the model.
  task start_armed(gq_record rec, int enable_mask);
    bring_up(rec, enable_mask);
    enables = enable_mask;
    env.wait_refill(enables);
    clear_flags();
    rearm("first arming");
    env.write(gq_regs::IRQ_ENABLE, gq_regs::field("IRQ_SWAP") | gq_regs::field("IRQ_ECC_UNCORR"));
  endtask

  // Ring and post-mortem errors. The last cavity stays disabled and takes the ring errors,
  // except in a one-cavity build, which refills at the end.
  task edges_ecc();
    gq_record rec = env.load_record(record_name("steady"));
    int owner = n_cav - 1;
    if (rec == null) return;
    start_armed(rec, n_cav > 1 ? all_cav & ~(1 << owner) : all_cav);
    for (int kind = EVENT_RING; kind <= EVENT_PM; kind++) memory_phase(kind, 1, owner);
    for (int kind = EVENT_RING; kind <= EVENT_PM; kind++) memory_phase(kind, 0, owner);
    env.write(gq_regs::IRQ_ENABLE, gq_regs::field("IRQ_SWAP"));
    env.wait_refill(enables);
    gq_log::info($sformatf("%0d double-bit errors planted", plantings));
    report_coverage(EVENT_RING);
    report_coverage(EVENT_PM);
    env.finish();
  endtask

  task edges_schedule();
    gq_record rec = env.load_record(record_name("steady"));
    int unit = 5;
    if (rec == null) return;
    if (!up.vif.tag_hooks) begin
      gq_log::error("edges_schedule: no hooks for the pipeline flops in this build");
      return;
    end
    start_armed(rec, all_cav);
    schedule_phase(1, unit);
    schedule_phase(0, unit);
    env.write(gq_regs::IRQ_ENABLE, gq_regs::field("IRQ_SWAP"));
    if (env.sb.stall_cycles != 0)
      gq_log::error("the stream stalled in a test that holds the model back");
    report_coverage(EVENT_SCHED);
    env.finish();
  endtask

  task edges_swap();
    gq_record rec = env.load_record(record_name("steady"));
    if (rec == null) return;
    start_armed(rec, all_cav);
    load_altered_bank(1 - env.active_bank);
    swap_distance = distance_of_latest_swap();
    gq_log::info($sformatf("swap edge %0d cycles after the trigger reference", swap_distance - 1));
    if (swap_distance < 1 || swap_distance > 880) begin
      gq_log::error("the arming swap came too late after its trigger to place the next swap by");
      return;
    end
    swap_phase();
    env.write(gq_regs::IRQ_ENABLE, gq_regs::field("IRQ_SWAP"));
    report_coverage(EVENT_SWAP);
    env.finish();
  endtask
endclass
