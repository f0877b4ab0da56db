class gq_tests_dbe_bank_loading extends gq_tests_trip_burst;
  localparam int GAP_MIN = 40;  // cycles from one BANK_CMD write to the next
  localparam int GAP_MAX = 60;

  // PACED LOAD
  bit             loading;
  int             commands_done;
  int             gap_shortest;
  int             gap_longest;
  int             gaps_stretched;  // gaps the command's own writes made longer than drawn
  longint         load_started;
  longint         load_ended;

  // PLANTED WORD
  int             dbe_bank;
  int             dbe_half;
  int             dbe_row;
  int             dbe_bit0;
  int             dbe_bit1;
  logic   [511:0] dbe_word;
  longint         dbe_planted;
  longint         dbe_flag;  // cycle in which irq rose for the error, -1 before
  bit             dbe_watching;

  function new(gq_env env);
    super.new(env);
  endfunction

  virtual task run(string name);
    case (name)
      "dbe_bank_loading": dbe_bank_loading();
      default: super.run(name);
    endcase
  endtask

  // One BANK_CMD write every GAP_MIN to GAP_MAX cycles, with the address and data writes of the
  // next word in between.
  task load_paced(int bank);
    int keys[$];
    int previous[8];
    bit first = 1;
    longint next_at = vif.cycle;
    longint last_start = -1;
    foreach (env.image.words[key]) keys.push_back(key);
    gap_shortest = 1 << 30;
    gap_longest  = 0;
    load_started = vif.cycle;
    foreach (keys[n]) begin
      int key = keys[n];
      int rdata, drawn;
      bit error, aborted;
      longint done, started;
      env.write(gq_regs::BANK_ADDR, gq_regs::bank_addr_value(bank, key / 2, key % 2));
      for (int k = 0; k < 8; k++)
      if (first || env.image.words[key][k] != previous[k])
        env.write(gq_regs::bank_data(k), env.image.words[key][k]);
      if (vif.cycle > next_at) gaps_stretched++;
      while (vif.cycle < next_at) @(negedge vif.clk);

      started = vif.cycle;
      if (last_start >= 0) begin
        if (started - last_start < gap_shortest) gap_shortest = int'(started - last_start);
        if (started - last_start > gap_longest) gap_longest = int'(started - last_start);
      end
      env.apb.transfer(1, gq_regs::BANK_CMD, gq_regs::field("BANK_CMD_WRITE"), 4'hF, rdata, error,
                       done, aborted);
      if (error || aborted)
        gq_log::error($sformatf(
                      "BANK_CMD write of bank %0d row %0d word %0d refused in cycle %0d",
                      bank,
                      key / 2,
                      key % 2,
                      done
                      ));
      commands_done++;
      last_start = started;
      drawn = $urandom_range(GAP_MAX, GAP_MIN);
      next_at = started + drawn;
      previous = env.image.words[key];
      first = 0;
    end
    load_ended = vif.cycle;
    loading = 0;
  endtask

  // A swap is pending, so a rise of irq is given to the model here as the error, and the
  // permit monitor is told not to take it for the swap. The planted bits are flipped back at
  // once, so the word is flagged once.
  task watch_flag();
    bit late = 0;
    while (dbe_watching) begin
      @(posedge vif.clk);
      #1;
      if (vif.irq === 1'b1) begin
        dbe_flag = vif.cycle;
        env.sb.irq_taken = vif.cycle;
        env.sb.post_uncorrectable(vif.cycle - 2, gq_upset::MEM_WBANK, 0);
        restore_word();
        break;
      end
      if (!late && vif.cycle > dbe_planted + env.TICK) begin
        late = 1;
        gq_log::error($sformatf(
                      "double-bit error in bank %0d row %0d word %0d planted in cycle %0d not flagged within %0d cycles, %0d BANK_CMD writes done"
                          ,
                      dbe_bank,
                      dbe_row,
                      dbe_half,
                      dbe_planted,
                      env.TICK,
                      commands_done
                      ));
      end
    end
    dbe_watching = 0;
  endtask

  // Only a word that still holds the planted value is flipped back.
  task restore_word();
    logic [511:0] seen;
    up.peek(gq_upset::KIND_WBANK, dbe_bank, dbe_half, dbe_row, seen);
    if (seen == dbe_word)
      up.flip(gq_upset::KIND_WBANK, dbe_bank, dbe_half, dbe_row, dbe_bit0, dbe_bit1);
    else gq_log::info($sformatf("planted word was rewritten by the block before the restore"));
  endtask

  // Once the load is over the swap can take effect at any boundary, so irq is left to the swap
  // and the counter is read until it rises. The model takes the latest edge that the reads
  // allow.
  task poll_after_load(int count_before);
    int value;
    bit error;
    longint done;
    longint limit = vif.cycle + 20 * env.TICK;
    env.write(gq_regs::IRQ_ENABLE, gq_regs::field("IRQ_SWAP"));
    do
      env.apb.read(up.uncorr_counter(gq_upset::MEM_WBANK), value, error, done);
    while (value == count_before && vif.cycle < limit);
    if (value == count_before) begin
      gq_log::error("double-bit error not counted within 20 ticks of the end of the load");
      restore_word();
      return;
    end
    for (int n = count_before; n < value; n++)
      env.sb.post_uncorrectable(done - 1, gq_upset::MEM_WBANK, 0);
    restore_word();
    gq_log::info($sformatf(
                 "ECC_UNCORR_WBANK read %0d in cycle %0d, %0d cycles after the planting and %0d after the last BANK_CMD write"
                     ,
                 value,
                 done,
                 done - dbe_planted,
                 done - load_ended
                 ));
  endtask

  // DOUBLE-BIT ERROR IN A BANK LOADED UNDER A PENDING SWAP
  task dbe_bank_loading();
    gq_record rec = env.load_record(record_name("steady"));
    int offsets[$];
    int values[$];
    int count_before, value, digest, seen, net_before, trips_before;
    int pending_bits = gq_regs::field("ARM_PENDING") | gq_regs::field("ARM_TARGET");
    longint plant_after, limit;
    bit armed;
    if (rec == null) return;
    offsets = {gq_regs::POLICY};
    values  = {gq_regs::field("POLICY_DROP")};

    // ARMED ON BANK 0
    bring_up_with(rec, all_cav, offsets, values);
    env.load_bank(0, env.image);
    env.write_digest(0, digest);
    env.swap(0, armed);
    if (armed) gq_log::error("a bank-changing swap armed the block");
    env.wait_refill(all_cav);
    env.arm(armed);
    expect_armed(1, "same-bank swap to bank 0 after the refill");
    env.clear_trips(all_cav);
    expect_trips(0, "clear after arming");
    env.wait_evals(env.sb.evals_seen + 2);

    // SWAP REQUEST AND LOAD
    dbe_bank = 1;
    dbe_half = $urandom_range(1, 0);
    dbe_row  = $urandom_range(up.vif.bank_depth - 1, gqm_image_rows());
    dbe_bit0 = $urandom_range(up.vif.bank_width - 1, 0);
    do dbe_bit1 = $urandom_range(up.vif.bank_width - 1, 0); while (dbe_bit1 == dbe_bit0);
    env.write(gq_regs::IRQ_STATUS, 'h7FF);
    env.write(gq_regs::IRQ_ENABLE, gq_regs::field("IRQ_SWAP") | gq_regs::field("IRQ_ECC_UNCORR"));
    env.read(up.uncorr_counter(gq_upset::MEM_WBANK), count_before);
    net_before = env.sb.trips_by_cause[0];
    trips_before = env.sb.trips_seen;
    seen = env.sb.swaps_seen;
    env.write(gq_regs::SWAP, dbe_bank);
    expect_register(gq_regs::ARM_STATUS, gq_regs::field("ARM_ARMED") | pending_bits, gq_regs::field(
                    "ARM_ARMED") | pending_bits, "armed with the swap pending");
    loading = 1;
    fork
      load_paced(dbe_bank);
    join_none

    // PLANTING
    // The word is flipped just after a BANK_CMD write completes, one to two ticks into the load.
    plant_after = vif.cycle + $urandom_range(2 * env.TICK, env.TICK);
    while (vif.cycle < plant_after && loading) @(negedge vif.clk);
    value = commands_done;
    while (commands_done == value && loading) @(negedge vif.clk);
    if (!loading) begin
      gq_log::error("the load ended before the planting");
      return;
    end
    if (vif.irq !== 1'b0) gq_log::error("irq is high before the double-bit error");
    up.flip(gq_upset::KIND_WBANK, dbe_bank, dbe_half, dbe_row, dbe_bit0, dbe_bit1);
    dbe_word = up.vif.word;
    dbe_planted = vif.cycle;
    gq_log::info($sformatf(
                 "double-bit error planted in bank %0d row %0d word %0d (bits %0d, %0d) in cycle %0d, after %0d BANK_CMD writes"
                     ,
                 dbe_bank,
                 dbe_row,
                 dbe_half,
                 dbe_bit0,
                 dbe_bit1,
                 dbe_planted,
                 commands_done
                 ));
    dbe_flag = -1;
    dbe_watching = 1;
    fork
      watch_flag();
    join_none

    // FLAG UNDER THE LOAD
    while (dbe_flag < 0 && loading) @(negedge vif.clk);
    if (dbe_flag < 0) begin
      dbe_watching = 0;
      @(posedge vif.clk);
      #2;
      gq_log::error($sformatf(
                    "double-bit error not flagged by the end of the load in cycle %0d, %0d cycles after the planting"
                        ,
                    load_ended,
                    load_ended - dbe_planted
                    ));
      poll_after_load(count_before);
    end else begin
      gq_log::info($sformatf(
                   "irq rose %0d cycles after the planting, %0d BANK_CMD writes done",
                   dbe_flag - dbe_planted,
                   commands_done
                   ));
      if (dbe_flag - dbe_planted > env.TICK)
        gq_log::error($sformatf(
                      "double-bit error flagged %0d cycles after the planting, more than %0d",
                      dbe_flag - dbe_planted,
                      env.TICK
                      ));
      expect_armed(0, "after the double-bit error");
      expect_register(gq_regs::ARM_STATUS, gq_regs::field("ARM_ARMED") | pending_bits, pending_bits,
                      "disarmed with the swap still pending");
      expect_register(gq_regs::DISARM_CAUSE, gq_regs::field("CAUSE_ECC"), gq_regs::field("CAUSE_ECC"
                      ), "ECC disarm cause");
      expect_register(gq_regs::IRQ_STATUS, gq_regs::field("IRQ_ECC_UNCORR") | gq_regs::field(
                      "IRQ_DISARM") | gq_regs::field("IRQ_SWAP"), gq_regs::field("IRQ_ECC_UNCORR"
                      ) | gq_regs::field("IRQ_DISARM"), "interrupt status after the error");
      expect_register(gq_regs::IRQ_RAW, gq_regs::field("IRQ_DISARM"), gq_regs::field("IRQ_DISARM"),
                      "disarmed level");
      env.read(up.uncorr_counter(gq_upset::MEM_WBANK), value);
      if (value != count_before + 1)
        gq_log::error(
            $sformatf(
            "ECC_UNCORR_WBANK reads %0d after the error, %0d expected", value, count_before + 1));
      env.write(gq_regs::IRQ_STATUS, gq_regs::field("IRQ_ECC_UNCORR") | gq_regs::field("IRQ_DISARM"
                ));
    end
    while (loading) @(negedge vif.clk);
    gq_log::info($sformatf(
                 "bank %0d loaded in %0d cycles, %0d BANK_CMD writes %0d to %0d cycles apart, %0d gaps longer than drawn"
                     ,
                 dbe_bank,
                 load_ended - load_started,
                 commands_done,
                 gap_shortest,
                 gap_longest,
                 gaps_stretched
                 ));

    // SWAP AFTER THE LOAD
    limit = vif.cycle + 40 * env.TICK;
    while (env.sb.swaps_seen == seen && vif.cycle < limit) @(negedge vif.clk);
    if (env.sb.swaps_seen == seen) begin
      gq_log::error("the swap to bank 1 did not take effect within 40 ticks of the load");
    end else begin
      env.write(gq_regs::IRQ_STATUS, gq_regs::field("IRQ_SWAP"));
      env.active_bank = dbe_bank;
      if (env.sb.last_swap_armed) gq_log::error("the bank-changing swap armed the block");
      gq_log::info($sformatf(
                   "swap took effect %0d cycles after the last BANK_CMD write",
                   env.sb.last_swap_cycle - load_ended
                   ));
    end
    expect_armed(0, "after the swap");
    expect_register(gq_regs::DISARM_CAUSE, gq_regs::field("CAUSE_ECC"), gq_regs::field("CAUSE_ECC"),
                    "ECC disarm cause after the swap");
    env.read(up.uncorr_counter(gq_upset::MEM_WBANK), value);
    gq_log::info($sformatf(
                 "ECC_UNCORR_WBANK reads %0d, %0d before the planting", value, count_before));

    // POLICY TRIP RECORDS
    if (env.sb.trips_by_cause[0] != net_before) gq_log::error("a network trip followed the error");
    if (env.sb.trips_seen != trips_before + n_cav)
      gq_log::error($sformatf(
                    "the model gives %0d trips after the error, one policy trip per cavity expected"
                        ,
                    env.sb.trips_seen - trips_before
                    ));
    for (int n = 0; n < n_cav && env.sb.fifo_trips.size() > 0; n++) begin
      int words[5];
      env.pop_trip(words);
      if (gq_regs::get(
              "TRIP_REC0_CAV", words[0]
          ) != n || gq_regs::get(
              "TRIP_REC0_CAUSE", words[0]
          ) != gq_regs::field(
              "TRIP_CAUSE_POLICY"
          ) || gq_regs::get(
              "TRIP_REC0_ARMED", words[0]
          ) != 0)
        gq_log::error(
            $sformatf(
            "policy trip record 0x%08x, expected cavity %0d, policy, disarmed", words[0], n));
    end
    env.finish();
  endtask
endclass
