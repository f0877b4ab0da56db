class gq_tests_seu_mem extends gq_tests_dbe_skew;
  localparam int SWEEP_TICKS = 2;  // ticks with an upset in every cycle
  localparam int LOAD_SPAN = 16;  // cycles upset on each side of a layer-0 load start
  localparam int CORRECT_TICKS = 4;  // for a single-bit error in a quiet bank to be written back
  localparam int SCORE_SHIFT = 20;  // LSB that the rewritten head row adds to every score
  localparam int WB_FLIPS = 4;
  localparam int WB_SPACING = 400;  // cycles between write-back flag flips
  localparam int RUN_EVALS = 8;  // evaluations after the last upset of a phase

  // RESULTS
  int  upsets;
  int  upsets_near_load;
  int  not_repaired;
  int  not_upset;
  int  wb_flips;
  int  row_changes;
  int  compares_before;
  int  errors_before;
  int  armed_before;
  int  checked_before;
  int  trips_before;
  int  first_eval;

  function new(gq_env env);
    super.new(env);
  endfunction

  virtual task run(string name);
    case (name)
      "seu_mem_ctl": seu_mem_ctl();
      default: super.run(name);
    endcase
  endtask

  // ONE COPY OF A VOTED FLAG
  // The copies must agree before the upset, which the previous upset's repair at the edge
  // gives, and must disagree after it.
  task upset_copy(int unit, int index, int address, int copy, string what);
    bit differ_before, differ_after;
    up.upset_voted_copy(unit, index, address, copy, differ_before, differ_after);
    upsets++;
    if (differ_before) begin
      not_repaired++;
      if (not_repaired <= 5)
        gq_log::error($sformatf(
                      "cycle %0d: the copies of the %s disagree before the upset", vif.cycle, what));
    end
    if (!differ_after) begin
      not_upset++;
      if (not_upset <= 5)
        gq_log::error($sformatf(
                      "cycle %0d: the upset left every copy of the %s equal", vif.cycle, what));
    end
  endtask

  // PHASE ACCOUNTING
  // Scores of the phase come from the model. A zeroed bank or ring gives scores that are all
  // equal, so the phase must show a spread.
  task begin_phase();
    compares_before = env.sb.score_compares;
    errors_before = env.sb.score_errors;
    armed_before = env.sb.armed_mismatches;
    checked_before = env.sb.evals_checked;
    trips_before = env.sb.trips_seen;
    first_eval = env.sb.evals_seen;
    upsets = 0;
    upsets_near_load = 0;
  endtask

  task end_phase(string what);
    int decided[8];
    int lowest = 127;
    int highest = -128;
    int zeros = 0;
    int count = 0;
    int last = env.sb.evals_seen;
    env.wait_cycles(env.sb.deadline + 40);
    for (int e = first_eval; e < last; e++) begin
      void'(gqm_eval_decided(e, decided));
      for (int c = 0; c < n_cav; c++) begin
        int score = int'(signed'(8'(decided[c])));
        if (score < lowest) lowest = score;
        if (score > highest) highest = score;
        if (score == 0) zeros++;
        count++;
      end
    end
    gq_log::info($sformatf(
                 "%s: evaluations %0d to %0d, %0d upsets, %0d scores compared in %0d evaluations with %0d mismatches, armed flag differing in %0d cycles, model scores %0d to %0d (%0d of %0d zero), %0d trips (%0d network in all so far)"
                     ,
                 what,
                 first_eval,
                 last - 1,
                 upsets,
                 env.sb.score_compares - compares_before,
                 env.sb.evals_checked - checked_before,
                 env.sb.score_errors - errors_before,
                 env.sb.armed_mismatches - armed_before,
                 lowest,
                 highest,
                 zeros,
                 count,
                 env.sb.trips_seen - trips_before,
                 env.sb.trips_by_cause[0]
                 ));
    if (count == 0 || highest - lowest < 8 || 2 * zeros > count)
      gq_log::error($sformatf("%s: the scores of the phase are too uniform to show an upset", what));
    if (env.sb.score_compares - compares_before < n_cav * (last - first_eval - 2))
      gq_log::error($sformatf("%s: not every evaluation had its scores compared", what));
  endtask

  // INIT FLAG OF THE ACTIVE BANK
  // One copy is upset in every other cycle of two whole ticks, the even cycles in the first and
  // the odd ones in the second. Then, in every evaluation up to two after the quench, it is
  // upset in every other cycle from LOAD_SPAN before to LOAD_SPAN after the start of the layer-0
  // load, alternating between the odd and the even offsets. Upsets are never in consecutive
  // cycles, because the copies' checker takes two disagreeing edges in a row for a copy left
  // unrepaired. The copies take turns.
  task init_phase(int last_eval);
    int bank = env.active_bank;
    string what = $sformatf("init flag of bank %0d", bank);
    longint start_cycle, sweep_end, last_upset;
    begin_phase();
    start_cycle = vif.cycle;
    sweep_end = vif.cycle + SWEEP_TICKS * env.TICK;
    last_upset = 0;
    while (vif.cycle < sweep_end) begin
      @(negedge vif.clk);
      if ((vif.cycle + (vif.cycle - start_cycle) / env.TICK) % 2 == 0 &&
          vif.cycle > last_upset + 1) begin
        upset_copy(gq_upset::CTL_BANK_INIT, bank, 0, upsets % 3, what);
        last_upset = vif.cycle;
      end
    end
    gq_log::info($sformatf(
                 "%s: %0d upsets, one in every other cycle from %0d to %0d",
                 what,
                 upsets,
                 start_cycle + 1,
                 sweep_end
                 ));

    while (env.sb.evals_seen < last_eval) begin
      longint load_start;
      int parity;
      env.wait_evals(env.sb.evals_seen + 1);
      load_start = env.sb.last_ref_cycle + START_LATENCY;
      parity = env.sb.evals_seen % 2;
      if (vif.cycle > load_start - LOAD_SPAN)
        gq_log::error($sformatf(
                      "evaluation %0d was seen only in cycle %0d, after its load window opened",
                      env.sb.evals_seen - 1,
                      vif.cycle
                      ));
      while (vif.cycle < load_start - LOAD_SPAN + parity) @(negedge vif.clk);
      while (vif.cycle <= load_start + LOAD_SPAN) begin
        upset_copy(gq_upset::CTL_BANK_INIT, bank, 0, upsets % 3, what);
        upsets_near_load++;
        env.wait_cycles(2);
      end
    end
    gq_log::info($sformatf(
                 "%s: %0d upsets within %0d cycles of the layer-0 load start (reference + %0d) of evaluations %0d to %0d, the last in cycle %0d"
                     ,
                 what,
                 upsets_near_load,
                 LOAD_SPAN,
                 START_LATENCY,
                 first_eval + SWEEP_TICKS,
                 last_eval - 1,
                 vif.cycle - 1
                 ));
    env.wait_evals(env.sb.evals_seen + RUN_EVALS);
    expect_armed(1, $sformatf("after the upsets of the %s", what));
    end_phase(what);
  endtask

  // HEAD ROW WITH A SHIFTED BIAS
  // Word 1 of the head row holds HB, HM and HS. The bias moves by the amount that adds
  // SCORE_SHIFT to the score before rounding.
  function bit shifted_head(int old_word[8], output int new_word[8]);
    int multiplier = old_word[1];
    int shift = old_word[2] & 'h3F;
    real step;
    longint bias;
    new_word = old_word;
    if (multiplier <= 0) return 0;
    step = real'(SCORE_SHIFT) * (2.0 ** shift) / real'(multiplier);
    bias = longint'(old_word[0]) + longint'(step);
    if (step < 1.0 || bias > 64'sh7FFF_FFFF || bias < -64'sh8000_0000) return 0;
    new_word[0] = int'(bias);
    return 1;
  endfunction

  function logic [255:0] packed_word(int data[8]);
    logic [255:0] word;
    for (int k = 0; k < 8; k++) word[32*k+:32] = data[k];
    return word;
  endfunction

  // The data bits of the word as the SRAM holds them against the value the test wrote. A
  // single-bit error left there by the scrubber would show too, and none is outstanding.
  task expect_row(int bank, int half, int row, int data[8], string what);
    logic [511:0] word;
    up.peek(gq_upset::KIND_WBANK, bank, half, row, word);
    if (word[255:0] != packed_word(data)) begin
      row_changes++;
      gq_log::error($sformatf(
                    "%s: bank %0d row %0d word %0d holds %064x, the written value is %064x",
                    what,
                    bank,
                    row,
                    half,
                    word[255:0],
                    packed_word(
                        data
                    )
                    ));
    end
  endtask

  // WRITE-BACK FLAG OF THE NEW ACTIVE BANK
  // A single-bit error in the head row of the inactive bank is written back by its scrubber,
  // which leaves the corrected word in the write-back buffer. The row is then rewritten with
  // a shifted head bias, the bank made active and armed on a digest of the new image, and its
  // write-back flag flipped. The old word must never return to the row.
  task write_back_phase(gq_record rec);
    int bank = 1 - env.active_bank;
    int row = gqm_image_rows() - 1;
    int half = 1;
    int counter = up.corr_counter(gq_upset::MEM_WBANK);
    int bitpos = $urandom_range(255, 0);
    int count_before, count_after, digest, other_digest, errors_at_flip;
    int new_word[8];
    logic [511:0] original, flipped, seen;
    longint planted, limit;
    bit armed, value;
    string what = $sformatf("write-back flag of bank %0d", bank);

    // BANK B
    env.load_bank(bank, env.image);
    env.wait_cycles(3);
    begin_phase();

    // SINGLE-BIT ERROR
    env.read(counter, count_before);
    up.peek(gq_upset::KIND_WBANK, bank, half, row, original);
    up.flip(gq_upset::KIND_WBANK, bank, half, row, bitpos);
    flipped = up.vif.word;
    planted = vif.cycle;
    limit = vif.cycle + CORRECT_TICKS * env.TICK;
    do begin
      env.wait_cycles(16);
      up.peek(gq_upset::KIND_WBANK, bank, half, row, seen);
    end while (seen == flipped && vif.cycle < limit);
    env.wait_cycles(COUNT_LAG);
    env.read(counter, count_after);
    gq_log::info($sformatf(
                 "single-bit error in bank %0d row %0d word %0d bit %0d planted in cycle %0d, word whole again by cycle %0d, ECC_CORR_WBANK %0d to %0d"
                     ,
                 bank,
                 row,
                 half,
                 bitpos,
                 planted,
                 vif.cycle - COUNT_LAG,
                 count_before,
                 count_after
                 ));
    if (seen == flipped)
      gq_log::error($sformatf("the planted error was not written back within %0d ticks",
                              CORRECT_TICKS));
    else if (seen != original) gq_log::error("the planted word was written back with other data");
    if (count_after <= count_before)
      gq_log::error("ECC_CORR_WBANK did not count the corrected error");

    // REWRITE
    if (!shifted_head(env.image.words[2*row+half], new_word)) begin
      gq_log::error("the head row of the weight set gives no bias shift");
      return;
    end
    env.write(gq_regs::BANK_ADDR, gq_regs::bank_addr_value(bank, row, half));
    for (int k = 0; k < 8; k++) env.write(gq_regs::bank_data(k), new_word[k]);
    env.write(gq_regs::BANK_CMD, gq_regs::field("BANK_CMD_WRITE"));
    env.wait_cycles(3);
    expect_row(bank, half, row, new_word, "after the rewrite");
    other_digest = gqm_digest(1 - bank);
    if (gqm_digest(bank) == other_digest)
      gq_log::error("the model gives the rewritten bank the digest of the other");
    gq_log::info($sformatf(
                 "bank %0d row %0d word %0d rewritten: HB 0x%08x to 0x%08x (HM 0x%08x, HS %0d), model digests 0x%08x and 0x%08x"
                     ,
                 bank,
                 row,
                 half,
                 env.image.words[2*row+half][0],
                 new_word[0],
                 new_word[1],
                 new_word[2] & 'h3F,
                 gqm_digest(bank),
                 other_digest
                 ));

    // SWAP, REFILL AND ARMING
    env.write_digest(bank, digest);
    env.swap(bank, armed);
    if (armed) gq_log::error("a bank-changing swap armed the block");
    env.wait_refill(all_cav);
    env.clear_trips(all_cav);
    env.arm(armed);
    expect_armed(1, $sformatf("arming on bank %0d with the rewritten row", bank));
    expect_register(gq_regs::CRC_RESULT, -1, digest, "digest walk over the rewritten bank");
    expect_row(bank, half, row, new_word, "after the refill");

    // FLIPS
    errors_at_flip = env.sb.score_errors;
    for (int n = 0; n < WB_FLIPS; n++) begin
      env.wait_cycles(WB_SPACING + $urandom_range(WB_SPACING / 4, 0));
      @(negedge vif.clk);
      up.toggle_flop(gq_upset::CTL_BANK_WB, bank, value);
      wb_flips++;
      upsets++;
      gq_log::info($sformatf(
                   "%s flipped in cycle %0d, %0d cycles after the latest trigger reference (flag now %0d)"
                       ,
                   what,
                   vif.cycle,
                   vif.cycle - env.sb.last_ref_cycle,
                   value
                   ));
      env.wait_cycles(64);
      expect_row(bank, half, row, new_word, $sformatf("after flip %0d of the %s", n, what));
    end

    // RUN ON THROUGH THE NEXT QUENCH OF THE RECORD
    env.wait_evals(env.sb.evals_seen + RUN_EVALS);
    while (env.sb.evals_seen < rec.event_collapse[0] / 8 + rec.samples / 8 + 2)
      env.wait_evals(env.sb.evals_seen + 1);
    expect_row(bank, half, row, new_word, "at the end of the phase");
    gq_log::info($sformatf(
                 "%s: %0d score mismatches before the first flip and %0d after it",
                 what,
                 errors_at_flip - errors_before,
                 env.sb.score_errors - errors_at_flip
                 ));
    expect_armed(1, $sformatf("after the flips of the %s", what));
    end_phase(what);
  endtask

  // SINGLE UPSETS OF THE MEMORY CONTROL
  // The quench record makes the scores move and trips the quench cavity on the weight set's
  // levels. The armed flag is compared with the model in every cycle from the first arming.
  task seu_mem_ctl();
    gq_record rec = env.load_record(record_name("quench"));
    bit armed;
    if (rec == null) return;
    if (rec.event_cavity.size() == 0) begin
      gq_log::error("quench record has no events");
      return;
    end
    bring_up(rec, all_cav);
    env.write(up.corr_counter(gq_upset::MEM_WBANK), 0);
    env.wait_refill(all_cav);
    env.arm(armed);
    expect_armed(1, "arming after the refill");
    up.sample_armed();

    init_phase(rec.event_collapse[0] / 8 + 2);
    write_back_phase(rec);

    env.finish();
    gq_log::info($sformatf(
                 "voted copies: %0d left disagreeing at the next upset, %0d upsets that changed no copy; write-back flag flips %0d, rewritten row changed %0d times"
                     ,
                 not_repaired,
                 not_upset,
                 wb_flips,
                 row_changes
                 ));
  endtask
endclass
