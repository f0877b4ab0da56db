class gq_tests_dbe_skew extends gq_tests_windows;
  localparam int STALE_ABOVE = 500;  // STALE_LIMIT over SKEW_LIMIT
  localparam int SILENT_FROM = 6;  // first sample of W that the silent cavity leaves out
  localparam int LOAD_END = 700;  // last close to the end of the loads of its evaluation
  localparam int OUTAGE_MARGIN = 64;  // past the completion limit of every cavity
  localparam int START_LATENCY = 39;  // evaluation start after its reference, network free
  localparam int MODEL_LAG = 40;  // irq rise to the read of IRQ_STATUS that names its source
  localparam int CASE_DEADLINE = 590;  // above the last decision at latency 577
  localparam int FIND_TICKS = 2;  // a scrub pass of a quiet bank is well inside this

  // CASES
  int case_skew[$];
  int case_offset[$];
  int skew_now;

  // RESULTS
  int cases_run;
  int cases_late;
  int worst_latency;
  int worst_offset;
  int worst_skew;
  int best_latency;

  function new(gq_env env);
    super.new(env);
  endfunction

  virtual task run(string name);
    case (name)
      "dbe_skew_walk": dbe_skew_walk();
      default: super.run(name);
    endcase
  endtask

  // SCRUB READ OF THE LAST ROW
  // A single-bit error in the row is written back by the scrubber once it has read the row, so
  // the cycle in which the word is whole again follows that read by the scrubber's own fixed
  // delay. A quiet bank repeats it once a pass.
  task find_scrub(int bank, int half, output longint seen);
    int row = up.vif.bank_depth - 1;
    int bitpos = $urandom_range(up.vif.bank_width - 1, 0);
    logic [511:0] original, flipped, word;
    longint limit = vif.cycle + FIND_TICKS * env.TICK;
    seen = -1;
    up.peek(gq_upset::KIND_WBANK, bank, half, row, original);
    up.flip(gq_upset::KIND_WBANK, bank, half, row, bitpos);
    flipped = up.vif.word;
    do begin
      @(negedge vif.clk);
      up.peek(gq_upset::KIND_WBANK, bank, half, row, word);
    end while (word == flipped && vif.cycle < limit);
    if (word == flipped) begin
      gq_log::error($sformatf(
                    "single-bit error in bank %0d row %0d word %0d not written back within %0d ticks"
                        ,
                    bank,
                    row,
                    half,
                    FIND_TICKS
                    ));
      up.flip(gq_upset::KIND_WBANK, bank, half, row, bitpos);
      return;
    end
    if (word != original)
      gq_log::error($sformatf(
                    "bank %0d row %0d word %0d written back with other data", bank, row, half));
    seen = vif.cycle;
  endtask

  // LIMITS
  // STALE_LIMIT stays above SKEW_LIMIT at every step.
  task set_limits(int skew);
    if (skew == skew_now) return;
    if (skew > skew_now) begin
      env.write(gq_regs::STALE_LIMIT, skew + STALE_ABOVE);
      env.write(gq_regs::SKEW_LIMIT, skew);
    end else begin
      env.write(gq_regs::SKEW_LIMIT, skew);
      env.write(gq_regs::STALE_LIMIT, skew + STALE_ABOVE);
    end
    skew_now = skew;
  endtask

  // EVENTS OF THE CASE
  // The double-bit error and the swap both raise irq. Each rise is given to the model once a
  // read of IRQ_STATUS has named its source, so the model trails the block while the case runs.
  // The planted word is restored as soon as its flag is seen.
  task watch_case(int bank, int half, int bit0, int bit1, logic [511:0] planted_word,
                  longint planted, output longint flag, output longint swapped);
    int ecc = gq_regs::field("IRQ_ECC_UNCORR");
    int swap = gq_regs::field("IRQ_SWAP");
    int row = up.vif.bank_depth - 1;
    longint limit = planted + 40 * env.TICK;
    bit high_before = vif.irq === 1'b1;
    bit restored = 0;
    flag = -1;
    swapped = -1;
    if (high_before) gq_log::error("irq is high at the planting");
    while ((flag < 0 || swapped < 0) && vif.cycle < limit) begin
      @(posedge vif.clk);
      #1;
      if (!restored && vif.cycle > planted + 2 * env.TICK) begin
        gq_log::error($sformatf(
                      "double-bit error in bank %0d row %0d planted in cycle %0d not flagged within two ticks"
                          ,
                      bank,
                      row,
                      planted
                      ));
        restore_planted(bank, half, bit0, bit1, planted_word);
        restored = 1;
      end
      if (vif.irq === 1'b1 && !high_before) begin
        longint rise = vif.cycle;
        int status, named, rdata;
        bit error, aborted;
        longint done;
        env.sb.irq_taken = rise;
        env.apb.read(gq_regs::IRQ_STATUS, status, error, done);
        if (done > rise + MODEL_LAG - 4)
          gq_log::error($sformatf(
                        "IRQ_STATUS read for the irq rise of cycle %0d completed only in cycle %0d",
                        rise,
                        done
                        ));
        named = status & ((flag < 0 ? ecc : 0) | (swapped < 0 ? swap : 0));
        if (named == (ecc | swap)) begin
          gq_log::error($sformatf(
                        "irq rose in cycle %0d with both the error and the swap in IRQ_STATUS 0x%03x, so neither can be placed"
                            ,
                        rise,
                        status
                        ));
        end else if (named == ecc) begin
          flag = rise;
          env.sb.post_uncorrectable(env.uncorrectable_edge(rise), gq_upset::MEM_WBANK, 0);
          if (!restored) restore_planted(bank, half, bit0, bit1, planted_word);
          restored = 1;
        end else if (named == swap) begin
          swapped = rise - 1;
          env.sb.post_swap(swapped);
        end else begin
          gq_log::error($sformatf("irq rose in cycle %0d with IRQ_STATUS 0x%03x", rise, status));
        end
        env.apb.transfer(1, gq_regs::IRQ_STATUS, named, 4'hF, rdata, error, done, aborted);
        #1;
        while (vif.cycle < done + 2) begin
          @(posedge vif.clk);
          #1;
        end
        if (vif.irq === 1'b1)
          gq_log::error($sformatf(
                        "irq still high in cycle %0d after the write that cleared 0x%03x, a second event cannot be placed"
                            ,
                        vif.cycle,
                        named
                        ));
      end
      high_before = vif.irq === 1'b1;
    end
    if (swapped < 0) gq_log::error("the same-bank swap did not take effect within 40 ticks");
    if (!restored) restore_planted(bank, half, bit0, bit1, planted_word);
  endtask

  task restore_planted(int bank, int half, int bit0, int bit1, logic [511:0] planted_word);
    logic [511:0] seen;
    int row = up.vif.bank_depth - 1;
    up.peek(gq_upset::KIND_WBANK, bank, half, row, seen);
    if (seen == planted_word) up.flip(gq_upset::KIND_WBANK, bank, half, row, bit0, bit1);
    else gq_log::error("the planted word was rewritten before the restore");
  endtask

  // ONE ALIGNMENT
  // The stream stops at a window boundary and stays away until every cavity has faulted stale,
  // so no evaluation loads the bank meanwhile and every scrub pass has the same length. Three
  // scrub reads of the last row give that length. The silent cavity's skew declaration starts
  // the first evaluation SKEW_LIMIT plus 39 cycles after the first close of W, so the stream is
  // brought back at 2 MS/s in the cycle that puts this start the given offset before a later
  // scrub read of the row. The scrub reads are followed up to that one, where the double-bit
  // error is planted and SWAP is written with the active bank.
  task dbe_case(int skew, int offset, int digest);
    int bank = env.active_bank;
    int half = $urandom_range(1, 0);
    int row = up.vif.bank_depth - 1;
    int first = env.stream.cavity_order[0];
    int silent = env.stream.cavity_order[n_cav-1];
    int bit0, bit1, k0, e1, period, count_before, value, latency, start_offset, passes;
    logic [511:0] planted_word;
    longint seen[3];
    longint last_close, lead, earliest, planned, restart, found, planted, flag, swapped;
    longint first_close, ref1, ref2;
    string what;

    set_limits(skew);
    env.write(gq_regs::IRQ_STATUS, 'h7FF);
    env.write(gq_regs::DISARM_CAUSE, 'h3F);
    env.write(gq_regs::IRQ_ENABLE, gq_regs::field("IRQ_SWAP") | gq_regs::field("IRQ_ECC_UNCORR"));
    env.read(up.uncorr_counter(gq_upset::MEM_WBANK), count_before);

    // OUTAGE
    env.stop_stream_at_window();
    last_close = env.stream.last_sample;
    while (vif.cycle < last_close + LOAD_END) @(negedge vif.clk);

    // SCRUB PASS
    foreach (seen[n]) begin
      find_scrub(bank, half, seen[n]);
      if (seen[n] < 0) return;
    end
    period = int'(seen[2] - seen[1]);
    if (seen[1] - seen[0] != period)
      gq_log::info($sformatf(
                   "scrub passes of %0d and %0d cycles in a quiet bank", seen[1] - seen[0], period
                   ));

    // RESTART
    k0 = env.stream.next_k;
    lead = env.stream.target(k0 + 7, first) - env.stream.target(k0, first) + 2 + skew +
        START_LATENCY + offset;
    earliest = last_close + env.TICK + skew + OUTAGE_MARGIN;
    if (earliest < vif.cycle + 40) earliest = vif.cycle + 40;
    planned = seen[2] + period;
    while (planned - lead < earliest) planned += period;
    restart = planned - lead;
    env.stream.dead_from[silent] = k0 + SILENT_FROM;
    env.stream.dead_to[silent] = k0 + 16;
    env.stream.accepted_at[8*(k0+7)+first] = -1;
    env.stream.start(restart);

    // SCRUB READS UP TO THE PLANTING
    found  = seen[2];
    passes = 0;
    while (found < planned - period / 2) begin
      find_scrub(bank, half, found);
      if (found < 0) return;
      passes++;
    end

    // PLANTING
    bit0 = $urandom_range(up.vif.bank_width - 1, 0);
    do bit1 = $urandom_range(up.vif.bank_width - 1, 0); while (bit1 == bit0);
    env.sb.model_lag = MODEL_LAG;
    up.flip(gq_upset::KIND_WBANK, bank, half, row, bit0, bit1);
    planted_word = up.vif.word;
    planted = vif.cycle;
    fork
      env.write(gq_regs::SWAP, bank);
    join_none
    watch_case(bank, half, bit0, bit1, planted_word, planted, flag, swapped);
    env.sb.model_lag = 0;

    // EVALUATIONS OF W AND W + 1
    first_close = env.stream.accepted_at[8*(k0+7)+first] + 1;
    ref1 = first_close + skew;
    e1 = evaluation_at(ref1);
    if (first_close <= 0 || e1 < 0) begin
      gq_log::error($sformatf(
                    "no evaluation released SKEW_LIMIT (%0d) after the first close of W in cycle %0d"
                        ,
                    skew,
                    first_close
                    ));
      return;
    end
    env.wait_evals(e1 + 2);
    ref2 = reference_cycle(e1 + 1);
    start_offset = int'(planted - ref1 - START_LATENCY);
    latency = flag < 0 ? -1 : int'(flag - planted);
    what = $sformatf(
        "SKEW_LIMIT %0d, planting %0d cycles after the start of the first evaluation",
        skew,
        start_offset
    );
    gq_log::info($sformatf(
                 "%s (planned %0d, %0d scrub passes of %0d cycles before): references %0d cycles apart, error flagged at the edge ending cycle %0d and irq %0d cycles after the planting, swap %0d cycles after it"
                     ,
                 what,
                 offset,
                 passes + 3,
                 period,
                 ref2 - ref1,
                 env.uncorrectable_edge(
                     flag
                 ),
                 latency,
                 swapped - planted
                 ));
    if (ref2 - ref1 > env.TICK - skew + 32)
      gq_log::error($sformatf(
                    "%s: the trigger of W + 1 came %0d cycles after that of W", what, ref2 - ref1));
    if (flag < 0) return;

    // FLAG AND WALK
    cases_run++;
    if (latency > worst_latency) begin
      worst_latency = latency;
      worst_offset  = start_offset;
      worst_skew    = skew;
    end
    if (best_latency < 0 || latency < best_latency) best_latency = latency;
    if (latency > env.TICK) begin
      cases_late++;
      gq_log::error($sformatf(
                    "%s: double-bit error in bank %0d row %0d flagged %0d cycles after the planting, more than %0d"
                        ,
                    what,
                    bank,
                    row,
                    latency,
                    env.TICK
                    ));
    end
    env.read(up.uncorr_counter(gq_upset::MEM_WBANK), value);
    if (value != count_before + 1)
      gq_log::error($sformatf(
                    "%s: ECC_UNCORR_WBANK reads %0d, %0d expected", what, value, count_before + 1));
    expect_register(gq_regs::DISARM_CAUSE, gq_regs::field("CAUSE_ECC"), gq_regs::field("CAUSE_ECC"),
                    what);
    expect_register(gq_regs::ARM_STATUS, gq_regs::field("ARM_PENDING") | gq_regs::field(
                    "ARM_LAST_DIGEST") | gq_regs::field("ARM_LAST_SAME"), gq_regs::field(
                    "ARM_LAST_DIGEST") | gq_regs::field("ARM_LAST_SAME"), what);
    expect_register(gq_regs::CRC_RESULT, -1, digest, what);
    expect_register(gq_regs::fault_cause(silent), -1, gq_regs::field("FAULT_CAUSE_STALE"), what);
  endtask

  function void add_cases(int skew, int offsets[$]);
    foreach (offsets[n]) begin
      case_skew.push_back(skew);
      case_offset.push_back(offsets[n]);
    end
  endfunction

  // DOUBLE-BIT ERROR UNDER TWO CLOSE EVALUATIONS AND A SAME-BANK WALK
  // SKEW_LIMIT 600 puts the two evaluations 744 cycles apart and 700 puts them 644 apart.
  // DEADLINE is lowered so that the scoreboard can read the scores of the first before the
  // second trigger. The planting offsets are counted from the start of the first evaluation.
  // An offset past its first layer load cannot be planned, because the load delays the scrub
  // read, and the case is measured where that read falls.
  task dbe_skew_walk();
    gq_record rec = env.load_record(record_name("steady"));
    int offsets[$];
    int values[$];
    int digest;
    if (rec == null) return;
    add_cases(600, {-40, 0, 16, 24, 25, 26, 27, 28, 29, 30, 31, 32, 33, 34, 35, 36, 60});
    add_cases(700, {-40, -8, 24, 36});
    add_cases(400, {0, 32});

    skew_now = case_skew[0];
    offsets  = {gq_regs::STALE_LIMIT, gq_regs::SKEW_LIMIT, gq_regs::DEADLINE};
    values   = {skew_now + STALE_ABOVE, skew_now, CASE_DEADLINE};
    bring_up_with(rec, all_cav, offsets, values);
    digest = gqm_digest(env.active_bank);
    env.wait_evals(3);
    worst_latency = -1;
    best_latency  = -1;
    foreach (case_skew[n]) dbe_case(case_skew[n], case_offset[n], digest);

    gq_log::info($sformatf(
                 "%0d alignments: flagged %0d to %0d cycles after the planting, worst at SKEW_LIMIT %0d with the planting %0d cycles after the start of the first evaluation, %0d later than %0d"
                     ,
                 cases_run,
                 best_latency,
                 worst_latency,
                 worst_skew,
                 worst_offset,
                 cases_late,
                 env.TICK
                 ));
    if (cases_run != case_skew.size())
      gq_log::error($sformatf("%0d of %0d alignments measured", cases_run, case_skew.size()));
    env.finish();
  endtask
endclass
