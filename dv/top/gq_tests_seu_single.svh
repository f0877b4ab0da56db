class gq_tests_seu_single extends gq_tests_edges;
  // AGENT UNITS
  localparam int KIND_SINGLE = 9;
  localparam int UNIT_COUNTER = 0;
  localparam int UNIT_STICKY = 1;
  localparam int UNIT_SWAPS = 2;
  localparam int UNIT_APB = 3;
  localparam int UNIT_LATENCY = 4;
  localparam int UNIT_BACKSTOP = 5;
  localparam int UNIT_WALK = 6;
  localparam int UNIT_INGEST = 7;

  localparam int BLOCK_COUNTERS = 16;  // 0x180 to 0x1BC
  localparam int APB_ADDRESS = 0;
  localparam int APB_DATA = 1;
  localparam int APB_VALID = 2;
  localparam int APB_WRITE = 3;
  localparam int STICKY_CAUSE = 0;
  localparam int STICKY_FRAME = 1;
  localparam int STICKY_OVF = 2;
  localparam int STICKY_DMA = 3;
  localparam int STICKY_IRQ = 4;
  localparam int BACKSTOP_OVER = 1;
  localparam int INGEST_SHARED = 14;

  // FLIPS OF EACH KIND
  localparam int COUNTER_FLIPS = 6;
  localparam int SWAP_COUNT_FLIPS = 2;
  localparam int STICKY_FLIPS = 6;
  localparam int APB_FLIPS = 6;
  localparam int LATENCY_FLIPS = 4;
  localparam int BACKSTOP_FLIPS = 6;
  localparam int WALK_FLIPS = 3;
  localparam int INGEST_FLIPS = 6;

  gq_record steady;
  int sched_err;
  int flips[string];
  int outcomes[string];
  bit gap_seen[string];  // flops upset for which the specification gives no effect

  string ingest_names[INGEST_SHARED] = '{
      "ing_head_word_q",
      "ing_skid_word_q",
      "ing_b0_seq_q",
      "ing_smp_seq",
      "ing_smp_data",
      "ing_smp_disc",
      "ing_smp_inwin",
      "ing_smp_first",
      "ing_smp_last",
      "ing_flt_gap",
      "ing_flt_order",
      "ing_flt_stale",
      "ing_flt_frame",
      "ing_drop"
  };

  function new(gq_env env);
    super.new(env);
  endfunction

  virtual task run(string name);
    case (name)
      "seu_single": seu_single();
      default: super.run(name);
    endcase
  endtask

  // AGENT ACCESS
  task single(int op, int unit, int index, int address, int bitpos, output logic [511:0] word);
    up.request(op, KIND_SINGLE, unit, index, address, bitpos, -1, 0, word);
  endtask

  task flip_single(int unit, int index, int address, int bitpos);
    logic [511:0] word;
    single(0, unit, index, address, bitpos, word);
  endtask

  task peek_single(int unit, int index, int address, output logic [511:0] word);
    single(1, unit, index, address, 0, word);
  endtask

  task width_of(int unit, int index, output int width);
    logic [511:0] word;
    single(2, unit, index, 0, 0, word);
    width = int'(word[31:0]);
  endtask

  // REGISTER ACCESS
  // A read the scoreboard leaves alone, with the model's value and exact bits for the cycle
  // in which it completed.
  task read_pair(int addr, output int value, output int model, output int mask);
    longint done;
    env.apb.read_unchecked(addr, value, done);
    void'(gqm_apb_read(addr, done, model, mask));
  endtask

  function void free(int addr);
    env.sb.read_free[addr] = 1;
  endfunction

  function void unfree(int addr);
    env.sb.read_free.delete(addr);
  endfunction

  function int counter_address(int slot);
    if (slot < BLOCK_COUNTERS) return gq_regs::counters[0] + 4 * slot;
    if (slot < BLOCK_COUNTERS + n_cav) return gq_regs::fault_cav(slot - BLOCK_COUNTERS);
    return gq_regs::sat_cav(slot - BLOCK_COUNTERS - n_cav);
  endfunction

  // The corrected-error counters and MISSED_CAPTURE read with no exact bits in the model,
  // because their timing is free. This test plants no SRAM error and captures nothing, so
  // they must read 0.
  function bit idle_counter(int addr);
    return addr == up.corr_counter(0) || addr == up.corr_counter(1) || addr == up.corr_counter(2) ||
        addr == gq_regs::MISSED_CAPTURE;
  endfunction

  // Every register that an upset in this test may move, read through the scoreboard, so each
  // one not freed must equal the model.
  task sweep_state(string what);
    int value, model, mask;
    foreach (gq_regs::counters[k]) begin
      int addr = gq_regs::counters[k];
      if (idle_counter(addr) && !env.sb.read_free.exists(addr)) begin
        read_pair(addr, value, model, mask);
        if (value != 0)
          gq_log::error($sformatf(
                        "%s: counter 0x%03x reads %0d with nothing to count", what, addr, value));
      end else env.read(addr, value);
    end
    env.read(sched_err, value);
    for (int c = 0; c < n_cav; c++) begin
      env.read(gq_regs::fault_cav(c), value);
      env.read(gq_regs::sat_cav(c), value);
      env.read(gq_regs::fault_cause(c), value);
      env.read(gq_regs::refill(c), value);
    end
    foreach (watched_flags[k]) env.read(watched_flags[k], value);
  endtask

  int watched_flags[$];

  function void build_flags();
    watched_flags = {
      gq_regs::STATUS,
      gq_regs::ARM_STATUS,
      gq_regs::DISARM_CAUSE,
      gq_regs::IRQ_STATUS,
      gq_regs::IRQ_RAW,
      gq_regs::MODULE_FAULT,
      gq_regs::TRIP_STATUS,
      gq_regs::TRIP_FIFO_STAT,
      gq_regs::SCRATCH,
      gq_regs::STALE_LIMIT,
      gq_regs::PERSIST,
      gq_regs::CRC_RESULT
    };
  endfunction

  // The block must read armed, and so must the model.
  task expect_still_armed(string what);
    int value, model, mask;
    read_pair(gq_regs::STATUS, value, model, mask);
    if ((value & gq_regs::field("STATUS_ARMED")) == 0)
      gq_log::error($sformatf("%s: the block reads disarmed (STATUS 0x%08x)", what, value));
    if (gqm_armed() == 0) gq_log::error($sformatf("%s: the model is disarmed", what));
  endtask

  task armed_bring_up();
    int offsets[$] = {gq_regs::TRIP_HI, gq_regs::TRIP_LO};
    int values [$] = {'h7F, 'h7F};
    bit armed;
    bring_up_with(steady, all_cav, offsets, values);
    env.wait_refill(all_cav);
    env.arm(armed);
    expect_still_armed("after the bring-up");
  endtask

  // A random cycle between the decisions of one evaluation and the next trigger.
  task quiet_point(int spread);
    wait_between_evaluations();
    env.wait_cycles($urandom_range(spread, 0));
    wait_between_evaluations();
  endtask

  // MAIN SEQUENCE
  // The weight set's levels are raised so that no score trips and the policy leaves the
  // permits up while disarmed, so every permit change at the pins comes from an upset.
  task seu_single();
    steady = env.load_record(record_name("steady"));
    if (steady == null) return;
    sched_err = gq_reg("SCHED_ERR", 0);
    if (sched_err < 0) begin
      gq_log::error("seu_single: SCHED_ERR is not in the register header");
      return;
    end
    build_flags();
    armed_bring_up();

    repeat (COUNTER_FLIPS) counter_flip();
    repeat (SWAP_COUNT_FLIPS) swap_count_flip();
    repeat (STICKY_FLIPS) sticky_flip();
    for (int n = 0; n < APB_FLIPS; n++) apb_flip(n % 3);
    apb_gap_flips();
    repeat (LATENCY_FLIPS) latency_flip();
    for (int n = 0; n < BACKSTOP_FLIPS; n++) backstop_flip(n % 3);
    repeat (WALK_FLIPS) walk_flip();
    ingest_flips();

    foreach (flips[kind]) gq_log::info($sformatf("flips of %s: %0d", kind, flips[kind]));
    foreach (outcomes[name]) gq_log::info($sformatf("outcome %s: %0d", name, outcomes[name]));
    foreach (gap_seen[name])
      gq_log::info($sformatf(
                   "%s: the specification gives no effect, permits and armed state checked", name));
    env.finish();
  endtask

  // COUNTERS
  // A flip of bit b moves the count by 2^b, up or down by the bit's old value, and the count
  // goes on from there. Every other register must keep the model's value, and a write clears
  // the count in both.
  task counter_flip();
    int slot = $urandom_range(BLOCK_COUNTERS + 2 * n_cav - 1, 0);
    int bitpos = $urandom_range(31, 0);
    int addr = counter_address(slot);
    string what = $sformatf("counter 0x%03x bit %0d", addr, bitpos);
    int old_count, value, model, mask, evals;
    longint flipped_at;
    longint delta;
    longint wanted;

    flips["counter"]++;
    quiet_point(200);
    free(addr);
    @(negedge vif.clk);
    flip_single(UNIT_COUNTER, slot, 0, bitpos);
    flipped_at = vif.cycle;
    @(posedge vif.clk);
    void'(gqm_apb_read(addr, flipped_at, old_count, mask));
    if (idle_counter(addr)) old_count = 0;
    delta = old_count[bitpos] ? -(longint'(1) << bitpos) : longint'(1) << bitpos;

    evals = env.sb.evals_seen + $urandom_range(3, 1);
    env.wait_evals(evals);
    quiet_point(100);
    read_pair(addr, value, model, mask);
    if (idle_counter(addr)) model = 0;
    wanted = longint'(unsigned'(model)) + delta;
    if (wanted > 64'hFFFF_FFFF) wanted = 64'hFFFF_FFFF;
    if (longint'(unsigned'(value)) != wanted)
      gq_log::error($sformatf(
                    "%s flipped at %0d: reads %0d, the model's %0d moved by %0d gives %0d",
                    what,
                    flipped_at,
                    unsigned'(value),
                    unsigned'(model),
                    delta,
                    wanted
                    ));
    else
      gq_log::info($sformatf(
                   "%s flipped at %0d: reads %0d, the model's %0d moved by %0d",
                   what,
                   flipped_at,
                   unsigned'(value),
                   unsigned'(model),
                   delta
                   ));
    sweep_state(what);
    expect_still_armed(what);

    env.write(addr, 0);
    env.wait_cycles(2);
    unfree(addr);
    if (idle_counter(addr)) begin
      read_pair(addr, value, model, mask);
      if (value != 0) gq_log::error($sformatf("%s: reads %0d after its clear", what, value));
    end else env.read(addr, value);
  endtask

  // SWAP COUNT
  // ARM_STATUS bits 23:16 are a count with no clear, so after the check the bit is flipped
  // back and the register must equal the model again.
  task swap_count_flip();
    int width, bitpos, value, model, mask;
    int field = 16;
    string what;

    width_of(UNIT_SWAPS, 0, width);
    bitpos = $urandom_range(width - 1, 0);
    what   = $sformatf("swap count bit %0d", bitpos);
    flips["swap count"]++;
    quiet_point(300);
    free(gq_regs::ARM_STATUS);
    @(negedge vif.clk);
    flip_single(UNIT_SWAPS, 0, 0, bitpos);
    env.wait_cycles($urandom_range(40, 1));
    read_pair(gq_regs::ARM_STATUS, value, model, mask);
    if (((value ^ model) & mask) != 1 << (field + bitpos))
      gq_log::error($sformatf(
                    "%s: ARM_STATUS 0x%08x, model 0x%08x under 0x%08x, only bit %0d may differ",
                    what,
                    value,
                    model,
                    mask,
                    field + bitpos
                    ));
    gq_log::info($sformatf("%s: ARM_STATUS 0x%08x, model 0x%08x", what, value, model));
    sweep_state(what);
    expect_still_armed(what);

    @(negedge vif.clk);
    flip_single(UNIT_SWAPS, 0, 0, bitpos);
    env.wait_cycles(2);
    unfree(gq_regs::ARM_STATUS);
    env.read(gq_regs::ARM_STATUS, value);
  endtask

  // STICKY STATUS
  // A flip sets one status bit falsely. The bits that IRQ_RAW derives from it follow, and irq
  // rises in the next cycle only for an interrupt status bit. Every interrupt is enabled
  // meanwhile, so that any other interrupt shows too. A write of one clears the bit in the
  // block, where the model holds it clear already.
  task sticky_flip();
    int index = $urandom_range(STICKY_IRQ, STICKY_CAUSE);
    int width, bitpos, addr, field, raw, value, model, mask;
    bit is_irq = index == STICKY_IRQ;
    string what;
    longint flipped_at;

    width_of(UNIT_STICKY, index, width);
    bitpos = $urandom_range(width - 1, 0);
    raw = -1;
    case (index)
      STICKY_CAUSE: begin
        addr  = gq_regs::fault_cause(bitpos / 3);
        field = bitpos % 3;
        raw   = 1;
      end
      STICKY_FRAME: begin
        addr  = gq_regs::MODULE_FAULT;
        field = 0;
        raw   = 1;
      end
      STICKY_OVF: begin
        addr  = gq_regs::TRIP_FIFO_STAT;
        field = 8;
        raw   = 10;
      end
      STICKY_DMA: begin
        addr  = gq_regs::DMA_STATUS;
        field = 1 + bitpos;
        raw   = field == 1 ? 8 : field == 2 ? 9 : -1;
      end
      default: begin
        addr  = gq_regs::IRQ_STATUS;
        field = bitpos;
      end
    endcase
    what = $sformatf("status 0x%03x bit %0d", addr, field);
    flips["sticky status"]++;

    quiet_point(100);
    env.write(gq_regs::IRQ_STATUS, 'h7FF);
    env.write(gq_regs::IRQ_ENABLE, 'h7FF);
    env.wait_cycles(2);
    if (vif.irq !== 1'b0) gq_log::error($sformatf("%s: irq high before the flip", what));
    free(addr);
    free(gq_regs::IRQ_RAW);
    @(negedge vif.clk);
    flip_single(UNIT_STICKY, index, 0, bitpos);
    flipped_at = vif.cycle;
    @(negedge vif.clk);
    if (vif.irq !== is_irq)
      gq_log::error($sformatf(
                    "%s flipped at %0d: irq %b in the next cycle, %b expected",
                    what,
                    flipped_at,
                    vif.irq,
                    is_irq
                    ));
    for (int n = 0; n < 64 && (is_irq || vif.irq === 1'b0); n++) @(negedge vif.clk);
    if (!is_irq && vif.irq !== 1'b0)
      gq_log::error($sformatf("%s flipped at %0d: irq rose", what, flipped_at));

    read_pair(addr, value, model, mask);
    if (index == STICKY_DMA) begin
      // No drain runs in this test, so the register is 0 but for the flipped bit.
      if (value != 1 << field)
        gq_log::error($sformatf("%s: DMA_STATUS 0x%08x, 0x%08x expected", what, value, 1 << field));
    end else if (((value ^ model) & (mask | 1 << field)) != 1 << field)
      gq_log::error($sformatf(
                    "%s: reads 0x%08x, model 0x%08x under 0x%08x, only bit %0d may differ",
                    what,
                    value,
                    model,
                    mask,
                    field
                    ));
    gq_log::info($sformatf(
                 "%s flipped at %0d: reads 0x%08x, model 0x%08x, irq %b",
                 what,
                 flipped_at,
                 value,
                 model,
                 vif.irq
                 ));
    read_pair(gq_regs::IRQ_RAW, value, model, mask);
    if (raw >= 0) begin
      model |= 1 << raw;
      mask |= 1 << raw;
    end
    if (((value ^ model) & mask) != 0)
      gq_log::error($sformatf(
                    "%s: IRQ_RAW 0x%08x, 0x%08x expected under 0x%08x", what, value, model, mask));
    sweep_state(what);
    expect_still_armed(what);

    env.write(addr, 1 << field);
    env.wait_cycles(2);
    if (vif.irq !== 1'b0) gq_log::error($sformatf("%s: irq still high after the clear", what));
    unfree(addr);
    unfree(gq_regs::IRQ_RAW);
    env.read(addr, value);
    env.read(gq_regs::IRQ_RAW, value);
    if (index == STICKY_DMA) begin
      read_pair(addr, value, model, mask);
      if (value != 0)
        gq_log::error($sformatf("%s: DMA_STATUS 0x%08x after the clear", what, value));
    end
    env.write(gq_regs::IRQ_ENABLE, gq_regs::field("IRQ_SWAP"));
  endtask

  // APB REQUEST
  // The flip lands in the access cycle of a write, after the request has been taken, so the
  // model is told of the write as it was changed. Case 0 changes the data of a SCRATCH write,
  // case 1 one of the eight stored data bits of a protected write that keeps PERSIST as it
  // is, so the next swap must fail the digest, and case 2 the address of a SCRATCH write.
  // Addresses that leave the register map are not drawn, because the specification does not
  // say whether pslverr follows the changed address.
  task flipped_write(int addr, int data, int index, int bitpos, output int taken_addr,
                     output int taken_data);
    logic [511:0] word;
    bit error;
    taken_addr = index == APB_ADDRESS ? addr ^ (1 << bitpos) : addr;
    taken_data = index == APB_DATA ? data ^ (1 << bitpos) : data;
    env.apb.lock.get(1);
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
    peek_single(UNIT_APB, APB_ADDRESS, 0, word);
    if (word[11:0] != 12'(addr))
      gq_log::error($sformatf(
                    "APB address register holds 0x%03x in the access cycle of a write to 0x%03x",
                    word[11:0],
                    addr
                    ));
    peek_single(UNIT_APB, APB_DATA, 0, word);
    if (word[31:0] != data)
      gq_log::error($sformatf(
                    "APB data register holds 0x%08x in the access cycle of a write of 0x%08x",
                    word[31:0],
                    data
                    ));
    flip_single(UNIT_APB, index, 0, bitpos);
    if (vif.pready !== 1'b1) gq_log::error($sformatf("write to 0x%03x took a wait state", addr));
    error = vif.pslverr;
    env.sb.post_write(taken_addr, taken_data, 4'hF, error, vif.cycle);
    @(posedge vif.clk);
    env.apb.idle();
    env.apb.lock.put(1);
  endtask

  function bit protected_offset(int addr);
    return addr == gq_regs::CAV_EN || addr == gq_regs::POLICY || addr == gq_regs::STALE_LIMIT ||
        addr == gq_regs::SKEW_LIMIT || addr == gq_regs::DEADLINE || addr == gq_regs::DIGEST ||
        addr == gq_regs::TRIP_HI || addr == gq_regs::TRIP_LO || addr == gq_regs::PERSIST ||
        addr >= gq_regs::norm_off(0, 0);
  endfunction

  task apb_flip(int choice);
    int index = choice == 2 ? APB_ADDRESS : APB_DATA;
    int addr = choice == 1 ? gq_regs::PERSIST : gq_regs::SCRATCH;
    int data, bitpos, taken_addr, taken_data, original, value, model, mask;
    bit was_armed, armed, cavity_target;
    string what;

    if (choice == 2) begin
      // SCRATCH is 0x008. Bit 9 reaches FAULT_CAUSE[2], which only builds of three cavities
      // or more have.
      do bitpos = $urandom_range(11, 0); while (bitpos == 9 && n_cav < 3);
    end else if (choice == 1) bitpos = $urandom_range(7, 0);
    else bitpos = $urandom_range(31, 0);
    quiet_point(200);
    read_pair(addr ^ (index == APB_ADDRESS ? 1 << bitpos : 0), value, original, mask);

    // An address flip can reach STALE_LIMIT or SWAP, so the value keeps the stale limit near
    // its reset value and names the active bank.
    case (choice)
      0: data = $urandom();
      1: data = original;
      default: data = {16'($urandom()), 16'(400 + env.active_bank)};
    endcase
    was_armed = gqm_armed() != 0;
    flips["APB request"]++;

    // An address flip can turn the write into a NORM or CAL write, which env.write keeps away
    // from samples in flight, so the stream is paused the same way.
    if (choice == 2) begin
      forever begin
        while (vif.cycle <= env.sb.last_ref_cycle + env.sb.deadline + 16) @(negedge vif.clk);
        env.stream.pause = 1;
        while (vif.cycle < env.stream.last_sample + 56) @(negedge vif.clk);
        if (vif.cycle > env.sb.last_ref_cycle + env.sb.deadline + 16) break;
        env.stream.pause = 0;
      end
    end
    flipped_write(addr, data, index, bitpos, taken_addr, taken_data);
    env.stream.pause = 0;
    what = $sformatf(
        "write of 0x%08x to 0x%03x with %s bit %0d flipped",
        data,
        addr,
        index == APB_ADDRESS ? "address" : "data",
        bitpos
    );
    gq_log::info($sformatf("%s: taken as 0x%08x to 0x%03x", what, taken_data, taken_addr));
    env.wait_cycles(4);

    // The register written and the one meant must both read as the model has them. The
    // calibration and normalization registers take their data from a register of their own,
    // so an address flip into them stores data the model cannot know, and that one register is
    // not compared until the restore below rewrites it.
    cavity_target = choice == 2 && taken_addr >= gq_regs::norm_off(0, 0);
    if (cavity_target) free(taken_addr);
    env.read(taken_addr, value);
    if (taken_addr != addr) env.read(addr, value);
    sweep_state(what);
    if (protected_offset(taken_addr)) begin
      outcomes["APB protected write"]++;
      if (gqm_armed() != 0) gq_log::error($sformatf("%s: the model stays armed", what));
    end else if (taken_addr == gq_regs::SWAP) begin
      outcomes["APB swap request"]++;
      wait_swap(what);
      expect_still_armed(what);
    end else if (was_armed) expect_still_armed(what);

    // A changed protected value must fail the digest at the next swap, and the value as
    // meant must arm again.
    if (choice == 1) begin
      env.arm(armed);
      read_pair(gq_regs::DISARM_CAUSE, value, model, mask);
      if (armed || value != gq_regs::field("CAUSE_SWAP"))
        gq_log::error($sformatf(
                      "%s: the swap after it gives armed %0d and DISARM_CAUSE 0x%02x, a digest failure expected"
                          ,
                      what,
                      armed,
                      value
                      ));
      env.read(gq_regs::STATUS, value);
      env.read(gq_regs::DISARM_CAUSE, value);
      outcomes["APB data flip of a protected write, digest failed"]++;
    end
    if (protected_offset(taken_addr)) begin
      env.write(taken_addr, original);
      if (cavity_target) unfree(taken_addr);
      if (taken_addr >= gq_regs::norm_off(0, 0)) env.wait_refill(all_cav);
    end
    env.wait_cycles(4);
    if (gqm_armed() == 0) begin
      env.arm(armed);
      if (!armed) gq_log::error($sformatf("%s: the block does not arm again", what));
    end
    expect_still_armed({what, ", after the restore"});
  endtask

  task wait_swap(string what);
    longint limit = vif.cycle + 40 * env.TICK;
    while (env.sb.swap_pending && vif.cycle < limit) @(negedge vif.clk);
    if (env.sb.swap_pending) gq_log::error($sformatf("%s: the swap did not take effect", what));
    env.write(gq_regs::IRQ_STATUS, gq_regs::field("IRQ_SWAP"));
  endtask

  // The specification names the address, data and strobes of a write in progress. The valid
  // and write flags of the request are upset once each after a SCRATCH read, and only the
  // permits and the armed state are checked. SCRATCH is written again after each, so that the
  // model and the block agree whatever the flip did. A valid flag set outside a transfer
  // raises pready with psel low, which the APB checker forbids and the specification does
  // not, so assertions are off for the eight cycles after the flip.
  task apb_gap_flips();
    string names[2] = '{"rg_vld_q", "rg_write_q"};
    for (int index = APB_VALID; index <= APB_WRITE; index++) begin
      int value;
      string what = {"APB request flag ", names[index-APB_VALID]};
      quiet_point(200);
      env.read(gq_regs::SCRATCH, value);
      free(gq_regs::SCRATCH);
      flips["APB request"]++;
      gap_seen[names[index-APB_VALID]] = 1;
      $assertoff;
      @(negedge vif.clk);
      flip_single(UNIT_APB, index, 0, 0);
      env.wait_cycles(8);
      $asserton;
      gq_log::info($sformatf("%s flipped", what));
      expect_still_armed(what);
      env.write(gq_regs::SCRATCH, $urandom());
      unfree(gq_regs::SCRATCH);
      env.read(gq_regs::SCRATCH, value);
    end
  endtask

  // LATENCY COUNTER
  // The counter holds the cycles since the reference cycle of the running evaluation. A flip
  // before the first decision moves every decision of that evaluation by 2^b, down when the
  // bit was set at that latency and up otherwise, so MAX_LATENCY reads the clean figure moved
  // by that much, with no deadline miss and no disarm. The specification does not say from
  // which cycle the counter runs, so a flip that an early reload overwrites may leave the
  // clean figure, and nothing else. The next evaluation must read clean.
  // The sequencer checker asserts MAX_LATENCY and the evaluation's latency against its own
  // count, which the flip rightly breaks, so assertions are off from the flip until
  // MAX_LATENCY has been read and cleared.
  function int window_period();
    int lanes = 256 / env.n_ch;
    int period = 3 * env.n_ch / lanes;
    return period > env.n_ch / 8 ? period : env.n_ch / 8;
  endfunction

  task measure_latency(bit flip, int bitpos, output int latency, output longint flipped_at,
                       output int flipped_latency, input int clean = 0);
    longint ref_cycle, offset;
    longint features[8];
    int scores[8];
    int valid, flags, index, value;
    longint done;
    int first_decision = clean - (n_cav - 1) * window_period();

    flipped_at = -1;
    wait_between_evaluations();
    env.write(gq_regs::MAX_LATENCY, 0);
    index = env.sb.evals_seen;
    env.wait_evals(index + 1);
    void'(gqm_eval_get(index, ref_cycle, valid, features, scores, flags));
    if (flip) begin
      offset = $urandom_range(first_decision - 8, first_decision / 2);
      while (vif.cycle < ref_cycle + offset) @(negedge vif.clk);
      $assertoff;
      flip_single(UNIT_LATENCY, 0, 0, bitpos);
      flipped_at = vif.cycle;
      flipped_latency = int'(flipped_at - ref_cycle);
    end
    while (vif.cycle < ref_cycle + env.sb.deadline + 16) @(negedge vif.clk);
    env.apb.read_unchecked(gq_regs::MAX_LATENCY, value, done);
    latency = value & 'hFFFF;
    if (flip) begin
      env.write(gq_regs::MAX_LATENCY, 0);
      env.wait_cycles(2);
      $asserton;
    end
  endtask

  task latency_flip();
    int width, bitpos, clean, seen, after, wanted, at;
    longint flipped_at, unused;
    string what;

    width_of(UNIT_LATENCY, 0, width);
    bitpos = $urandom_range(width - 1, 0);
    what   = $sformatf("latency counter bit %0d", bitpos);
    flips["latency counter"]++;
    measure_latency(0, 0, clean, unused, at);
    measure_latency(1, bitpos, seen, flipped_at, at, clean);
    wanted = at[bitpos] ? clean - (1 << bitpos) : clean + (1 << bitpos);
    if (seen != wanted && seen != clean)
      gq_log::error($sformatf(
                    "%s flipped at latency %0d: MAX_LATENCY %0d, clean %0d, %0d or the clean figure expected"
                        ,
                    what,
                    at,
                    seen,
                    clean,
                    wanted
                    ));
    else
      gq_log::info($sformatf(
                   "%s flipped at latency %0d: MAX_LATENCY %0d, clean %0d", what, at, seen, clean));
    if (seen == wanted) outcomes["latency flip, figure moved"]++;
    else if (seen == clean) outcomes["latency flip, figure unchanged"]++;
    sweep_state(what);
    expect_still_armed(what);
    measure_latency(0, 0, after, unused, at);
    if (after != clean)
      gq_log::error($sformatf(
                    "%s: the evaluation after reads MAX_LATENCY %0d, clean %0d", what, after, clean
                    ));
  endtask

  // BACKSTOP COMPARE STAGE
  // One flip can raise or lose the hit of one sample of one cavity. The stream holds no hit,
  // so a flip either changes nothing or trips one cavity by the backstop while armed, with
  // its record, count and interrupt status, and drops its permit within 48 cycles. The
  // permit monitor is paused and the pins are checked here, because the model sees no hit.
  // The trip is then cleared, popped and its count cleared, so that the model and the block
  // agree again. An over flip waits for a sample in the stage, so that it can raise a hit.
  int trip_registers[$];

  task backstop_flip(int index);
    int width, bitpos, value, model, mask, tripped, dropped, count, rec[5];
    longint flipped_at, limit;
    longint drop_at[8];
    logic [511:0] word;
    string what;

    trip_registers = {
      gq_regs::TRIP_STATUS,
      gq_regs::TRIP_FIFO_STAT,
      gq_regs::TRIP_COUNT,
      gq_regs::IRQ_STATUS,
      gq_regs::IRQ_RAW
    };
    for (int n = 0; n < 5; n++) trip_registers.push_back(gq_regs::trip_rec(n));
    width_of(UNIT_BACKSTOP, index, width);
    bitpos = $urandom_range(width - 1, 0);
    what   = $sformatf("backstop stage flop %0d bit %0d", index, bitpos);
    flips["backstop stage"]++;

    quiet_point(300);
    foreach (trip_registers[k]) free(trip_registers[k]);
    env.permits.paused = 1;
    @(negedge vif.clk);
    // The over flag is flipped with a sample in the stage, and early enough in the quiet time
    // that the record's score is still the latest when it is read.
    if (index == BACKSTOP_OVER) begin
      word = '0;
      while (!word[0]) begin
        wait_between_evaluations();
        limit = env.sb.last_ref_cycle + env.TICK - QUIET_MARGIN;
        while (vif.cycle < limit) begin
          peek_single(UNIT_BACKSTOP, 0, 0, word);
          if (word[0]) break;
          @(negedge vif.clk);
        end
      end
    end
    flip_single(UNIT_BACKSTOP, index, 0, bitpos);
    flipped_at = vif.cycle;

    // PINS
    foreach (drop_at[c]) drop_at[c] = -1;
    repeat (64) begin
      @(negedge vif.clk);
      if (env.permits.phase_of(vif.cycle) < 4)
        for (int c = 0; c < n_cav; c++)
        if (drop_at[c] < 0 && !(vif.permit0[c] & vif.permit1[c] | vif.permit0[c] & vif.permit2[c] |
                                vif.permit1[c] & vif.permit2[c]))
          drop_at[c] = vif.cycle;
    end
    dropped = 0;
    foreach (drop_at[c]) if (drop_at[c] >= 0) dropped |= 1 << c;

    read_pair(gq_regs::TRIP_STATUS, value, model, mask);
    tripped = value & ~model;
    if (tripped == 0) begin
      outcomes["backstop flip, no hit"]++;
      gq_log::info($sformatf("%s flipped at %0d: no latch set", what, flipped_at));
      if (dropped != 0)
        gq_log::error($sformatf(
                      "%s flipped at %0d: permits 0x%02x dropped with no trip latched",
                      what,
                      flipped_at,
                      dropped
                      ));
    end else if ($countones(tripped) != 1) begin
      gq_log::error(
          $sformatf(
          "%s flipped at %0d: latches 0x%02x set, one cavity at most", what, flipped_at, tripped));
    end else begin
      int c = $clog2(tripped);
      outcomes["backstop flip, hit raised"]++;
      gq_log::info($sformatf(
                   "%s flipped at %0d: cavity %0d tripped, permit dropped at %0d",
                   what,
                   flipped_at,
                   c,
                   drop_at[c]
                   ));
      if (dropped != tripped)
        gq_log::error($sformatf(
                      "%s: permits 0x%02x dropped for latch 0x%02x", what, dropped, tripped));
      else if (drop_at[c] > flipped_at + 48)
        gq_log::error($sformatf(
                      "%s: permit of cavity %0d dropped %0d cycles after the flip, 48 at most",
                      what,
                      c,
                      drop_at[c] - flipped_at
                      ));
      check_backstop_record(c, what);
      read_pair(gq_regs::TRIP_COUNT, value, model, mask);
      if (value != model + 1)
        gq_log::error($sformatf("%s: TRIP_COUNT %0d, model %0d", what, value, model));
      read_pair(gq_regs::IRQ_STATUS, value, model, mask);
      if (((value ^ (model | gq_regs::field("IRQ_TRIP"))) & mask) != 0)
        gq_log::error($sformatf("%s: IRQ_STATUS 0x%08x, model 0x%08x with TRIP", what, value, model
                      ));

      // Wait for the cavity's next sample to clear its backstop condition, then clear.
      env.wait_cycles(400);
      env.clear_trips(1 << c);
      env.write(gq_regs::TRIP_POP, 0);
      env.write(gq_regs::TRIP_COUNT, 0);
      env.write(gq_regs::IRQ_STATUS, gq_regs::field("IRQ_TRIP"));
      env.wait_cycles(32);
    end
    expect_still_armed(what);
    env.permits.paused = 0;
    foreach (trip_registers[k]) unfree(trip_registers[k]);
    sweep_state(what);
  endtask

  task check_backstop_record(int c, string what);
    int rec[5];
    int value, model, mask, fifo, cav, cause, armed, score;
    int backstop = gq_regs::field("TRIP_CAUSE_BACKSTOP");
    read_pair(gq_regs::TRIP_FIFO_STAT, fifo, model, mask);
    if ((fifo & 'h1F) != (model & 'h1F) + 1)
      gq_log::error($sformatf("%s: TRIP_FIFO_STAT 0x%08x, model 0x%08x", what, fifo, model));
    for (int n = 0; n < 2; n++) begin
      longint done;
      env.apb.read_unchecked(gq_regs::trip_rec(n), rec[n], done);
    end
    read_pair(gq_regs::score(c), value, model, mask);
    cav   = gq_regs::get("TRIP_REC0_CAV", rec[0]);
    cause = gq_regs::get("TRIP_REC0_CAUSE", rec[0]);
    armed = gq_regs::get("TRIP_REC0_ARMED", rec[0]);
    score = gq_regs::get("TRIP_REC0_SCORE", rec[0]) & 'hFF;
    if (cav != c || cause != backstop || armed != 1 || score != (model & 'hFF))
      gq_log::error($sformatf(
                    "%s: TRIP_REC0 0x%08x, cavity %0d, backstop, armed and score 0x%02x expected",
                    what,
                    rec[0],
                    c,
                    model & 'hFF
                    ));
    read_pair(gq_regs::DIGEST, value, model, mask);
    if (rec[1] != model)
      gq_log::error($sformatf("%s: TRIP_REC1 0x%08x, DIGEST 0x%08x", what, rec[1], model));
  endtask

  // DIGEST WALK
  // A flip of the CRC accumulator while the walk runs changes its result, so the arming swap
  // after it fails the digest: the block ends disarmed with DISARM_CAUSE.SWAP, ARM_STATUS
  // bits 8 and 12 clear and a CRC_RESULT other than DIGEST. The model has no view of the
  // flip and arms, so the arm registers are checked here, and a second swap must arm both.
  int arm_registers[$];

  task walk_flip();
    int width, bitpos, value, model, mask, status, seen, bank, digest;
    longint flipped_at, limit, done;
    bit armed;
    string what;

    arm_registers = {
      gq_regs::STATUS,
      gq_regs::ARM_STATUS,
      gq_regs::DISARM_CAUSE,
      gq_regs::CRC_RESULT,
      gq_regs::IRQ_STATUS,
      gq_regs::IRQ_RAW
    };
    width_of(UNIT_WALK, 0, width);
    bitpos = $urandom_range(width - 1, 0);
    what   = $sformatf("walk accumulator bit %0d", bitpos);
    flips["walk accumulator"]++;

    quiet_point(100);
    foreach (arm_registers[k]) free(arm_registers[k]);
    bank = env.active_bank;
    seen = env.sb.swaps_seen;
    env.write(gq_regs::SWAP, bank);
    limit = vif.cycle + 4 * env.TICK;
    do
      env.apb.read_unchecked(gq_regs::ARM_STATUS, status, done);
    while ((status & gq_regs::field(
        "ARM_WALKING"
    )) == 0 && vif.cycle < limit);
    env.wait_cycles($urandom_range(40, 0));
    @(negedge vif.clk);
    flip_single(UNIT_WALK, 0, 0, bitpos);
    flipped_at = vif.cycle;
    env.apb.read_unchecked(gq_regs::ARM_STATUS, status, done);
    if ((status & gq_regs::field("ARM_WALKING")) == 0)
      gq_log::error($sformatf(
                    "%s flipped at %0d: ARM_STATUS 0x%08x shows no walk running after the flip",
                    what,
                    flipped_at,
                    status
                    ));
    limit = vif.cycle + 40 * env.TICK;
    while (env.sb.swaps_seen == seen && vif.cycle < limit) @(negedge vif.clk);
    if (env.sb.swaps_seen == seen) gq_log::error($sformatf("%s: the swap never took effect", what));
    env.wait_cycles(4);

    read_pair(gq_regs::STATUS, value, model, mask);
    if ((value & gq_regs::field("STATUS_ARMED")) != 0)
      gq_log::error($sformatf("%s: the block armed with a flipped walk", what));
    read_pair(gq_regs::DISARM_CAUSE, value, model, mask);
    if (value != (model | gq_regs::field("CAUSE_SWAP")))
      gq_log::error(
          $sformatf(
          "%s: DISARM_CAUSE 0x%02x, the model's 0x%02x with SWAP expected", what, value, model));
    read_pair(gq_regs::ARM_STATUS, value, model, mask);
    mask &= ~(gq_regs::field(
        "ARM_ARMED"
    ) | gq_regs::field(
        "ARM_LAST_DIGEST"
    ) | gq_regs::field(
        "ARM_LAST_ARMED"
    ));
    if (((value ^ model) & mask) != 0 || (value & (gq_regs::field(
            "ARM_ARMED"
        ) | gq_regs::field(
            "ARM_LAST_DIGEST"
        ) | gq_regs::field(
            "ARM_LAST_ARMED"
        ))) != 0)
      gq_log::error($sformatf(
                    "%s: ARM_STATUS 0x%08x, the model's 0x%08x with bits 0, 8 and 12 clear",
                    what,
                    value,
                    model
                    ));
    read_pair(gq_regs::DIGEST, digest, model, mask);
    read_pair(gq_regs::CRC_RESULT, value, model, mask);
    if (value == digest)
      gq_log::error($sformatf("%s: CRC_RESULT equals DIGEST 0x%08x", what, digest));
    read_pair(gq_regs::IRQ_STATUS, value, model, mask);
    model |= gq_regs::field("IRQ_DISARM");
    if (((value ^ model) & mask) != 0)
      gq_log::error($sformatf(
                    "%s: IRQ_STATUS 0x%08x, the model's with DISARM 0x%08x", what, value, model));
    read_pair(gq_regs::IRQ_RAW, value, model, mask);
    model |= gq_regs::field("IRQ_DISARM");
    if (((value ^ model) & mask) != 0)
      gq_log::error($sformatf(
                    "%s: IRQ_RAW 0x%08x, the model's with DISARM 0x%08x", what, value, model));
    outcomes["walk flip, digest failed"]++;
    sweep_state(what);

    env.write(gq_regs::IRQ_STATUS, gq_regs::field("IRQ_SWAP") | gq_regs::field("IRQ_DISARM"));
    env.arm(armed);
    foreach (arm_registers[k]) unfree(arm_registers[k]);
    expect_still_armed({what, ", after a second swap"});
    sweep_state({what, ", after a second swap"});
  endtask

  // INGEST
  // The ingest's control state is voted, and what is left single is data and event pulses:
  // the beats in the input slice (less their cavity field and TLAST), the beat-0 sequence
  // number and probe data, the sample outputs to the feature front end and the backstop (less
  // their strobe and cavity), and the fault and drop pulses. One flip can raise or lose a
  // stream fault or a dropped-sample count, or change one sample, so one window of one
  // cavity. The stream is clean, so the outcome must be one of these: nothing, one gap, order
  // or stale fault of one cavity with its counts, cause bit and STREAM disarm, a framing fault
  // with the gap that the dropped packet's cavity then shows, one cavity whose refill restarts
  // with no fault and no disarm, one cavity whose scores differ with no fault, or one count
  // of DROPPED. Changed data may also raise a backstop hit, which trips one cavity. Where that cavity is the only one enabled, its window may not trigger at all.
  // The counts of evaluations, misses, schedule errors and trips must stay as the model has
  // them. A changed beat may wait under the stall rule, which must end. The beat-0 probe data
  // have no row of their own, so for them only the permits and the armed state are checked.
  //
  // Assertions are off from the flip until the block agrees with the model again. That takes
  // every refill full and a receptive field of new evaluations, after which counts, causes
  // and interrupt status are cleared and the block is armed again. A stream still stalled at
  // the end is recovered by a reset.
  localparam int INGEST_ALL = INGEST_SHARED + 1;
  localparam int OBSERVED_EVALS = 3;
  localparam int EXTRA_DROPPED = 1 << 2;  // the DROPPED bit of the counts compared
  localparam int EXTRA_TRIPS = 1 << 3;  // the TRIP_COUNT bit

  int ingest_registers[$];
  int ingest_order[$];
  int flips_live;
  bit stall_watch;
  int stall_run;
  int longest_stall;

  // Every ingest flop costs a refill when it has an effect, so only a build with a short
  // receptive field takes them all. The others take a handful drawn without repeats.
  task ingest_flips();
    int count = rf < 64 ? INGEST_ALL : INGEST_FLIPS;
    for (int n = 0; n < INGEST_ALL; n++) ingest_order.push_back(n);
    ingest_order.shuffle();
    for (int n = 0; n < count; n++) ingest_flip(ingest_order[n]);
    gq_log::info($sformatf("ingest flips on a live value: %0d of %0d", flips_live, count));
  endtask

  task watch_stalls();
    stall_run = 0;
    longest_stall = 0;
    while (stall_watch) begin
      @(negedge vif.clk);
      if (vif.s_axis_tvalid === 1'b1 && vif.s_axis_tready !== 1'b1) stall_run++;
      else stall_run = 0;
      if (stall_run > longest_stall) longest_stall = stall_run;
    end
  endtask

  // Picks 0 to 13 are the flops named above and 14 the beat-0 probe data.
  task ingest_flip(int pick);
    int cav = 0;
    int unit = UNIT_INGEST;
    int index = pick;
    bit probe = pick == INGEST_SHARED;
    int width, bitpos, first_eval, mismatch;
    string name, what;
    longint flipped_at, live_limit;
    logic [511:0] word;
    bit live;

    if (probe) name = "ing_b0_probe_q";
    else name = ingest_names[index];
    width_of(unit, index, width);
    bitpos = $urandom_range(width - 1, 0);
    what   = $sformatf("%s bit %0d", name, bitpos);
    flips["ingest"]++;
    if (probe) gap_seen[name] = 1;

    ingest_registers = {
      gq_regs::FAULT_GAP,
      gq_regs::FAULT_ORDER,
      gq_regs::FAULT_STALE,
      gq_regs::FAULT_FRAME,
      gq_regs::MODULE_FAULT,
      gq_regs::IRQ_STATUS,
      gq_regs::IRQ_RAW,
      gq_regs::DISARM_CAUSE,
      gq_regs::STATUS,
      gq_regs::ARM_STATUS,
      gq_regs::EVAL_COUNT,
      gq_regs::DEADLINE_MISS,
      gq_regs::TRIP_STATUS,
      gq_regs::TRIP_FIFO_STAT,
      gq_regs::TRIP_COUNT
    };
    for (int n = 0; n < 5; n++) ingest_registers.push_back(gq_regs::trip_rec(n));
    for (int c = 0; c < n_cav; c++) begin
      ingest_registers.push_back(gq_regs::fault_cav(c));
      ingest_registers.push_back(gq_regs::sat_cav(c));
      ingest_registers.push_back(gq_regs::fault_cause(c));
      ingest_registers.push_back(gq_regs::refill(c));
      ingest_registers.push_back(gq_regs::score(c));
    end

    quiet_point(300);
    foreach (ingest_registers[k]) free(ingest_registers[k]);
    scores_off();
    env.wait_cycles($urandom_range(env.TICK - 1, 0));
    @(negedge vif.clk);

    // A data flop is flipped while it holds a value still to be used, so that the flip reaches
    // a beat or a sample. A beat waits in the skid entry only behind a stall, which a clean
    // stream never has, so that one may be flipped empty.
    live_limit = vif.cycle + 2 * env.TICK;
    do begin
      single(3, unit, index, 0, 0, word);
      if (word[0]) break;
      @(negedge vif.clk);
    end while (vif.cycle < live_limit);
    live = word[0];
    what = {what, live ? ", live" : ", holding no live value"};
    env.permits.paused = 1;
    if (live) flips_live++;
    first_eval = env.sb.evals_seen;
    $assertoff;
    flip_single(unit, index, cav, bitpos);
    flipped_at  = vif.cycle;
    stall_watch = 1;
    fork
      watch_stalls();
    join_none

    // SCORES
    // An evaluation still deciding at the flip is compared too.
    mismatch = 0;
    if (first_eval > 0 && vif.cycle < env.sb.last_ref_cycle + env.sb.deadline + 16)
      compare_scores(first_eval - 1, mismatch);
    for (int e = first_eval; e < first_eval + OBSERVED_EVALS; e++) compare_scores(e, mismatch);
    if (stall_run == 0) quiet_point(0);
    stall_watch = 0;
    classify_ingest(what, flipped_at, probe, live, mismatch, first_eval);
  endtask

  // Scores of evaluation index, read once its decisions are in, against the model. A stream
  // that stalls brings no evaluation, which the classification reports.
  task compare_scores(int index, inout int mismatch);
    longint ref_cycle;
    longint limit = vif.cycle + 3 * env.TICK;
    longint features[8];
    int scores[8];
    int decided[8];
    int valid, flags, value;
    longint done;
    while (env.sb.evals_seen <= index && vif.cycle < limit) @(negedge vif.clk);
    if (env.sb.evals_seen <= index) return;
    void'(gqm_eval_get(index, ref_cycle, valid, features, scores, flags));
    void'(gqm_eval_decided(index, decided));
    while (vif.cycle < ref_cycle + env.sb.deadline + 16) @(negedge vif.clk);
    for (int c = 0; c < n_cav; c++) begin
      env.apb.read_unchecked(gq_regs::score(c), value, done);
      if (value[7:0] != decided[c][7:0]) mismatch |= 1 << c;
    end
  endtask

  // Differences between the block and the model at this point.
  task ingest_counts(output int fault_delta[4], output int cav_delta[8], output int cause[8],
                     output int restarted, output int faulted, output int extra,
                     output int saturated);
    int fault_regs[4] = '{
        gq_regs::FAULT_GAP,
        gq_regs::FAULT_ORDER,
        gq_regs::FAULT_STALE,
        gq_regs::FAULT_FRAME
    };
    int extra_regs[$] = {
      gq_regs::EVAL_COUNT, gq_regs::DEADLINE_MISS, gq_regs::DROPPED, gq_regs::TRIP_COUNT, sched_err
    };
    int value, model, mask;
    restarted = 0;
    faulted = 0;
    extra = 0;
    saturated = 0;
    foreach (fault_regs[k]) begin
      read_pair(fault_regs[k], value, model, mask);
      fault_delta[k] = value - model;
    end
    foreach (cav_delta[c]) begin
      cav_delta[c] = 0;
      cause[c] = 0;
    end
    for (int c = 0; c < n_cav; c++) begin
      read_pair(gq_regs::fault_cav(c), value, model, mask);
      cav_delta[c] = value - model;
      if (cav_delta[c] != 0) faulted |= 1 << c;
      read_pair(gq_regs::fault_cause(c), cause[c], model, mask);
      cause[c] ^= model;
      read_pair(gq_regs::refill(c), value, model, mask);
      if (value < model) restarted |= 1 << c;
      read_pair(gq_regs::sat_cav(c), value, model, mask);
      if (value != model) saturated |= 1 << c;
    end
    foreach (extra_regs[k]) begin
      read_pair(extra_regs[k], value, model, mask);
      if (value != model) extra |= 1 << k;
    end
  endtask

  task classify_ingest(string what, longint flipped_at, bit probe, bit live, int mismatch,
                       int first_eval);
    int fault_delta[4];
    int cav_delta[8];
    int cause[8];
    int restarted, faulted, extra, faults, stall, frames, faulted_count, restarted_count;
    int saturated, evals, evals_model, tripped, trips, trips_model;
    bit trip_ok;
    int lost_window;
    bit quiet, stream_disarm;
    int value, model, mask, cause_bits, armed, frame, irq_status, irq_model;
    bit stalled_now = stall_run > 0;
    string outcome;
    bit good;

    stall = longest_stall;
    ingest_counts(fault_delta, cav_delta, cause, restarted, faulted, extra, saturated);
    faults = fault_delta[0] + fault_delta[1] + fault_delta[2];

    // A changed sample can change the saturation count of its window, which goes with the
    // window's features.
    mismatch |= saturated;

    // A fault, or a cavity wrongly made to wait, keeps the cavity from closing its window, so
    // a window that no other cavity closes never opens and never triggers. The evaluation
    // count may then fall one behind the model's.
    frames = fault_delta[3];
    faulted_count = $countones(faulted);
    restarted_count = $countones(restarted);
    lost_window = 0;
    read_pair(gq_regs::EVAL_COUNT, evals, evals_model, mask);
    if ((faulted == all_cav && faults + frames > 0) || (n_cav == 1 && faults + frames == 0))
      lost_window = evals == evals_model - 1;
    extra &= ~lost_window;

    // Changed data can raise a backstop hit of the sample's cavity, which trips it. That is
    // fail-safe and goes with any of the outcomes below.
    read_pair(gq_regs::TRIP_STATUS, value, model, mask);
    tripped = value & ~model;
    read_pair(gq_regs::TRIP_COUNT, trips, trips_model, mask);
    trip_ok = $countones(tripped) == 1 && trips == trips_model + 1;
    if (trip_ok) extra &= ~EXTRA_TRIPS;
    read_pair(gq_regs::MODULE_FAULT, frame, model, mask);
    frame ^= model;
    read_pair(gq_regs::STATUS, armed, model, mask);
    armed = (armed & gq_regs::field("STATUS_ARMED")) != 0;
    read_pair(gq_regs::DISARM_CAUSE, cause_bits, model, mask);
    cause_bits ^= model;
    read_pair(gq_regs::IRQ_STATUS, irq_status, irq_model, mask);
    irq_status = (irq_status ^ irq_model) & mask;
    if (trip_ok) irq_status &= ~gq_regs::field("IRQ_TRIP");
    quiet = armed == 1 && cause_bits == 0 && frame == 0 && irq_status == 0;
    stream_disarm = armed == 0 && cause_bits == gq_regs::field("CAUSE_STREAM");

    if (probe) begin
      outcome = "beat-0 probe flip";
      good = armed == 1;
    end else if ((extra & ~EXTRA_DROPPED) != 0 || stalled_now || (tripped != 0 && !trip_ok)) begin
      outcome = "ingest flip, outside the specification";
      good = 0;
    end else if (extra == EXTRA_DROPPED) begin
      read_pair(gq_regs::DROPPED, value, model, mask);
      outcome = "ingest flip, one dropped sample counted";
      good = quiet && value - model == 1 && faults + frames == 0 && faulted == 0 &&
          restarted == 0 && mismatch == 0;
    end else if (extra != 0) begin
      outcome = "ingest flip, outside the specification";
      good = 0;
    end else if (faults + frames == 0 && faulted == 0 && restarted == 0 && mismatch == 0) begin
      outcome = "ingest flip, no effect";
      good = quiet;
    end else if (faults + frames == 0 && restarted_count == 1 && (mismatch & ~restarted) == 0) begin
      outcome = "ingest flip, one window invalid";
      good = quiet;
    end else if (faults + frames == 0 && lost_window != 0 && restarted == 0) begin
      outcome = "ingest flip, the window of the only cavity lost";
      good = quiet;
    end else if (faults + frames == 0 && faulted == 0 && restarted == 0 && $countones(
            mismatch
        ) == 1) begin
      outcome = "ingest flip, one cavity's window changed";
      good = quiet;
    end else if (frames == 0 && faults == 1 && faulted_count == 1 && (restarted & ~faulted) == 0 &&
                 (mismatch & ~faulted) == 0) begin
      int c = $clog2(faulted);
      int kind = fault_delta[0] == 1 ? 0 : fault_delta[1] == 1 ? 1 : 2;
      outcome = "ingest flip, one stream fault";
      good = stream_disarm && frame == 0 && cav_delta[c] == 1 && cause[c] == 1 << kind &&
          (irq_status & gq_regs::field("IRQ_STREAM")) != 0;
    end else if (frames == 1 && faults == fault_delta[0] && faults <= 1 && faulted_count ==
                 faults && restarted == faulted && (mismatch & ~faulted) == 0) begin
      // The packet that the framing fault drops leaves its cavity one gap.
      outcome = "ingest flip, framing fault";
      good = stream_disarm && frame == gq_regs::field("MODULE_FAULT_FRAME");
    end else begin
      outcome = "ingest flip, outside the specification";
      good = 0;
    end
    if (trip_ok) outcome = {outcome, ", backstop hit raised"};
    outcomes[outcome]++;
    if (!good)
      gq_log::error($sformatf(
                    "%s flipped at %0d: %s, fault counts %p, FAULT_CAV %p, refill restarted 0x%02x, scores differ 0x%02x, armed %0d, new causes 0x%02x, MODULE_FAULT 0x%0x, new IRQ_STATUS 0x%03x, counts off 0x%02x (evaluations, misses, drops, trips, schedule errors), EVAL_COUNT %0d against %0d, longest stall %0d cycles%s"
                        ,
                    what,
                    flipped_at,
                    outcome,
                    fault_delta,
                    cav_delta,
                    restarted,
                    mismatch,
                    armed,
                    cause_bits,
                    frame,
                    irq_status,
                    extra,
                    evals,
                    evals_model,
                    stall,
                    stalled_now ? ", still stalled" : ""
                    ));
    else
      gq_log::info($sformatf(
                   "%s flipped at %0d: %s, refill restarted 0x%02x, scores differ 0x%02x",
                   what,
                   flipped_at,
                   outcome,
                   restarted,
                   mismatch
                   ));

    // A tripped cavity is cleared once its next sample has taken the condition away, and its
    // record popped, as after a backstop flip.
    if (tripped != 0) begin
      env.wait_cycles(400);
      env.clear_trips(tripped);
      for (int n = 0; n < $countones(tripped); n++) env.write(gq_regs::TRIP_POP, 0);
      env.write(gq_regs::TRIP_COUNT, 0);
      env.write(gq_regs::IRQ_STATUS, gq_regs::field("IRQ_TRIP"));
      env.wait_cycles(32);
    end

    // The permit monitor also sees the swaps of the recovery, so it runs again first. A flip
    // that changed a window's features can move a score only in a later evaluation whose
    // receptive field holds that window, after the ones compared here, so a live flip is always
    // followed by a full recovery.
    env.permits.paused = 0;
    if (stalled_now) begin
      env.stream.running = 0;
      armed_bring_up();
    end else
      recover_ingest(what,
                     live || restarted != 0 || faulted != 0 || fault_delta[3] != 0 ||
                         mismatch != 0 || extra != 0 || stall != 0,
                     first_eval);
    scores_on();
    foreach (ingest_registers[k]) unfree(ingest_registers[k]);
    env.wait_cycles(4);
    $asserton;
    sweep_state({what, ", after the recovery"});
    for (int c = 0; c < n_cav; c++) env.read(gq_regs::score(c), value);
    expect_still_armed({what, ", after the recovery"});
  endtask

  // Every refill full in the block and a receptive field of evaluations after the flip, so
  // that every history word is new, then the counts, causes and interrupt status cleared in
  // both and the block armed again.
  task recover_ingest(string what, bit changed, int first_eval);
    int value, model, mask;
    bit armed, full;
    longint limit = vif.cycle + longint'(rf + 8) * env.TICK;
    if (!changed) return;
    env.wait_evals(first_eval + rf + 2, rf + 8);
    do begin
      full = 1;
      quiet_point(0);
      for (int c = 0; c < n_cav; c++) begin
        read_pair(gq_regs::refill(c), value, model, mask);
        if (value != rf) full = 0;
      end
    end while (!full && vif.cycle < limit);
    if (!full) gq_log::error($sformatf("%s: the refill counts never came back to %0d", what, rf));
    foreach (gq_regs::counters[k]) env.write(gq_regs::counters[k], 0);
    env.write(sched_err, 0);
    for (int c = 0; c < n_cav; c++) begin
      env.write(gq_regs::fault_cav(c), 0);
      env.write(gq_regs::sat_cav(c), 0);
      env.write(gq_regs::fault_cause(c), 'h7);
    end
    env.write(gq_regs::MODULE_FAULT, 'h1);
    env.write(gq_regs::IRQ_STATUS, 'h7FF);
    read_pair(gq_regs::STATUS, value, model, mask);
    if ((value & gq_regs::field("STATUS_ARMED")) == 0 || gqm_armed() == 0) begin
      env.arm(armed);
      if (!armed) gq_log::error($sformatf("%s: the model does not arm again", what));
    end
  endtask
endclass
