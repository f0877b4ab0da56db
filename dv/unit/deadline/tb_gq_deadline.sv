/* verilator lint_off BLKSEQ */  // the reference keeps its state in blocking variables
/* verilator lint_off WIDTHEXPAND */  // expectations are computed in int and longint
/* verilator lint_off WIDTHTRUNC */  // same reason as above
/* verilator lint_off UNUSEDSIGNAL */  // most sequencer outputs are not checked here
module tb_gq_deadline #(
    parameter int    N_CAV     = 8,
    parameter int    N_CH      = 32,
    parameter int    N_LAYERS  = 6,
    parameter string TEST_NAME = "deadline"  // name on the PASS line
);

  /* verilator lint_off UNUSEDPARAM */
  `include "gq_defs.vh"
  `include "gq_derived.vh"
  `include "gq_net.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Window to decision of the same cavity in the last layer
  localparam int PIPE_LAT = GQ_HS_MAC_DELAY + SLICES_LN - 1 + GQ_MC_LATENCY + GQ_RQ_LATENCY +
      RQ_GROUPS - 1 + GQ_HD_LATENCY;
  localparam int TICK = 1332;
  localparam int INIT_CYCLES = 300;
  localparam int INIT_MAX = 1024;  // longest init pass of any build
  localparam int WATCHDOG_CYCLES = 3000000;
  localparam int DEADLINE_RST = 784;

  // CLOCK, RESET AND WATCHDOG
  logic   clk;
  logic   rst_n;
  longint cycle;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  initial cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= WATCHDOG_CYCLES) $fatal(1, "watchdog expired after %0d cycles", cycle);
  end

  // SEQUENCER
  logic                    trig;
  logic                    trig_slot;
  logic                    init_done;
  logic [            15:0] deadline;
  logic                    hd_vld;
  logic [       CAV_W-1:0] hd_cav;
  logic                    sq_init_done;
  logic                    sq_win;
  logic [  GQ_LAYER_W-1:0] sq_win_layer;
  logic [       CAV_W-1:0] sq_win_cav;
  logic                    sq_slot;
  logic [       N_CAV-1:0] sq_valid;
  logic                    sq_end;
  logic [       N_CAV-1:0] sq_skip;
  logic                    sq_flush;
  logic                    sq_ld_start;
  logic [  GQ_LAYER_W-1:0] sq_ld_layer;
  logic                    sq_wt_flip;
  logic                    sq_dec_vld;
  logic [       CAV_W-1:0] sq_dec_cav;
  logic [  GQ_SCORE_W-1:0] sq_dec_score;
  logic                    sq_eval_done;
  logic [       N_CAV-1:0] sq_eval_valid;
  logic [GQ_LATENCY_W-1:0] sq_eval_latency;
  logic                    sq_boundary;
  logic                    sq_deadline_miss;
  logic [GQ_LATENCY_W-1:0] sq_max_latency;

  gq_seq #(
      .N_CAV   (N_CAV),
      .N_CH    (N_CH),
      .N_LAYERS(N_LAYERS)
  ) u_seq (
      .clk             (clk),
      .rst_n           (rst_n),
      .trig            (trig),
      .trig_slot       (trig_slot),
      .trig_valid      ({N_CAV{1'b1}}),
      .flt_cav         ({N_CAV{1'b0}}),
      .trig_recover    (1'b0),
      .hs_init_done    (init_done),
      .ws_init_done    (init_done),
      .sq_init_done    (sq_init_done),
      .sq_win          (sq_win),
      .sq_win_layer    (sq_win_layer),
      .sq_win_cav      (sq_win_cav),
      .sq_slot         (sq_slot),
      .sq_valid        (sq_valid),
      .sq_end          (sq_end),
      .sq_skip         (sq_skip),
      .sq_flush        (sq_flush),
      .ws_ld_busy      (1'b0),
      .sq_ld_start     (sq_ld_start),
      .sq_ld_layer     (sq_ld_layer),
      .sq_wt_flip      (sq_wt_flip),
      .hd_score        ({GQ_SCORE_W{1'b0}}),
      .cfg_deadline    (deadline),
      .max_lat_clr     (1'b0),
      .sq_dec_vld      (sq_dec_vld),
      .sq_dec_cav      (sq_dec_cav),
      .sq_dec_score    (sq_dec_score),
      .sq_eval_done    (sq_eval_done),
      .sq_eval_valid   (sq_eval_valid),
      .sq_eval_latency (sq_eval_latency),
      .sq_boundary     (sq_boundary),
      .sq_deadline_miss(sq_deadline_miss),
      .sq_max_latency  (sq_max_latency)
  );

  // HEAD MODEL
  // Each cavity decides PIPE_LAT cycles after its last-layer window.
  longint decide_at [$];
  int     decide_cav[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      decide_at.delete();
      decide_cav.delete();
    end else if (sq_win && sq_win_layer == N_LAYERS - 1) begin
      decide_at.push_back(cycle + PIPE_LAT);
      decide_cav.push_back(sq_win_cav);
    end
  end

  always @(negedge clk) begin
    hd_vld = decide_at.size() > 0 && decide_at[0] == cycle;
    hd_cav = hd_vld ? decide_cav[0] : '0;
    if (hd_vld) begin
      void'(decide_at.pop_front());
      void'(decide_cav.pop_front());
    end
  end

  // REFERENCE
  // From the Latency section of the specification. An evaluation that has
  // raised no miss raises one in the next cycle when, by the end of the
  // current cycle:
  // - its latency is at or above the DEADLINE in effect and its decisions
  //   are not all in, whether it waits or runs,
  // - it ends with a cavity undecided,
  // - its trigger has been lost from the queue.
  // A trigger that arrives while two others wait and no evaluation starts
  // is lost and raises its miss in the next cycle. An evaluation starts in
  // the cycle before its first window, so such a trigger is held as pending
  // for a cycle, and kept only if a first window comes then.
  // Misses of several evaluations in one cycle are one pulse. The latency
  // counts from the trigger reference cycle, GQ_TRIG_DELAY before the
  // trigger. An evaluation takes the oldest trigger still queued, and its
  // decisions are those delivered between its start and its end.
  typedef struct {
    longint           ref_cycle;
    logic [N_CAV-1:0] decided;
    bit               missed;
    bit               dropped;
  } eval_t;

  eval_t  evals           [$];
  int     waiting         [$];
  int     running;
  int     pending;
  bit     miss_expect;
  int     pulses_seen;
  int     pulses_expected;
  int     evals_started;
  longint last_pulse;

  task automatic ref_reset();
    evals.delete();
    waiting.delete();
    running = -1;
    pending = -1;
    miss_expect = 0;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      ref_reset();
    end else begin
      bit due;
      bit first_window;
      bit full_drop;

      first_window = sq_win && sq_win_layer == 0 && sq_win_cav == 0;
      full_drop = pending >= 0 && !first_window;
      if (full_drop) begin
        evals[pending].dropped = 1;
        evals[pending].missed = 1;
        pending = -1;
        if (!miss_expect) pulses_expected++;
      end

      if (sq_deadline_miss !== (miss_expect || full_drop))
        $fatal(
            1,
            "cycle %0d: deadline miss %b, expected %b (DEADLINE %0d)",
            cycle,
            sq_deadline_miss,
            miss_expect || full_drop,
            deadline
        );
      if (sq_deadline_miss) begin
        pulses_seen++;
        last_pulse = cycle;
      end

      if (first_window) begin
        if (waiting.size() == 0) $fatal(1, "cycle %0d: evaluation without a trigger", cycle);
        if (running >= 0) $fatal(1, "cycle %0d: evaluation started inside another", cycle);
        running = waiting.pop_front();
        evals_started++;
        if (pending >= 0) waiting.push_back(pending);
        pending = -1;
      end

      if (u_seq.sq_dec_vld) begin
        if (running < 0) $fatal(1, "cycle %0d: decision outside an evaluation", cycle);
        evals[running].decided[u_seq.sq_dec_cav] = 1'b1;
      end

      due = 0;
      foreach (evals[i]) begin
        if (!evals[i].missed && evals[i].decided != '1 &&
            (cycle - evals[i].ref_cycle >= longint'(deadline) || evals[i].dropped ||
             (sq_eval_done && i == running))) begin
          evals[i].missed = 1;
          due = 1;
        end
      end
      if (trig) begin
        eval_t e;
        e.ref_cycle = cycle - GQ_TRIG_DELAY;
        e.decided = '0;
        e.missed = 0;
        e.dropped = 0;
        evals.push_back(e);
        if (waiting.size() >= 2) pending = evals.size() - 1;
        else waiting.push_back(evals.size() - 1);
      end

      miss_expect = due;
      if (due) pulses_expected++;

      if (sq_eval_done) running = -1;
    end
  end

  // TRIGGER DRIVER
  // A trigger fires at its time, or later while two are waiting, as the
  // window buffers of the specification would hold its closing beat. A
  // trigger at full_at, or with full_at_start set in the next cycle that
  // starts an evaluation behind two waiting, fires whatever the queue holds,
  // as from a stream that breaks the Trigger rules. The start is read from
  // the sequencer only to place the trigger.
  longint trig_times    [$];
  longint full_at;
  bit     full_at_start;

  always @(negedge clk) begin
    if (rst_n &&
        (cycle == full_at || (full_at_start && u_seq.sq_start && waiting.size() == 2))) begin
      trig = 1'b1;
      full_at_start = 0;
    end else begin
      trig = rst_n && trig_times.size() > 0 && trig_times[0] <= cycle && waiting.size() < 2 &&
          pending < 0;
      if (trig) void'(trig_times.pop_front());
    end
    if (trig) trig_slot = ~trig_slot;
  end

  // WITHHELD DECISIONS
  // The decision strobe of one cavity in one evaluation is forced low for
  // its cycle. The index counts evaluations from the last reset.
  int     hold_eval  [$];
  int     hold_cav   [$];
  longint hold_cycles[$];
  int     held;

  always @(posedge clk) begin
    if (rst_n && sq_win && sq_win_layer == N_LAYERS - 1) begin
      foreach (hold_eval[i]) begin
        if (hold_eval[i] == running && hold_cav[i] == sq_win_cav)
          hold_cycles.push_back(cycle + PIPE_LAT);
      end
    end
  end

  always @(negedge clk) begin
    if (hold_cycles.size() > 0 && hold_cycles[0] == cycle) begin
      force u_seq.sq_dec_vld = 1'b0;
    end else if (hold_cycles.size() > 0 && hold_cycles[0] == cycle - 1) begin
      release u_seq.sq_dec_vld;
      void'(hold_cycles.pop_front());
    end
  end

  always @(posedge clk) begin
    if (rst_n && hold_cycles.size() > 0 && hold_cycles[0] == cycle) begin
      if (!hd_vld) $fatal(1, "cycle %0d: withheld cycle holds no decision", cycle);
      if (u_seq.sq_dec_vld) $fatal(1, "cycle %0d: decision strobe not held", cycle);
      held++;
    end
  end

  // DEADLINE WRITES
  // A value is in effect from the cycle given, the first after its write.
  longint write_at   [$];
  int     write_value[$];

  always @(negedge clk) begin
    while (write_at.size() > 0 && write_at[0] <= cycle) begin
      deadline = 16'(write_value[0]);
      void'(write_at.pop_front());
      void'(write_value.pop_front());
    end
  end

  // PHASES
  task automatic do_reset(int init_cycles = INIT_CYCLES, int early = 0);
    rst_n = 0;
    init_done = 0;
    trig_times.delete();
    hold_eval.delete();
    hold_cav.delete();
    hold_cycles.delete();
    write_at.delete();
    write_value.delete();
    full_at = -1;
    full_at_start = 0;
    evals_started = 0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1;
    for (int k = 0; k < early; k++) trig_times.push_back(cycle + 20 + 16 * k);
    repeat (init_cycles) @(negedge clk);
    init_done = 1;
    while (!(u_seq.sq_state_q == 2'd2)) @(negedge clk);
    repeat (10) @(negedge clk);
  endtask

  // Waits until every trigger has started and ended and every miss is out.
  task automatic wait_idle(string what);
    int guard;
    guard = 0;
    while (trig_times.size() > 0 || waiting.size() > 0 || running >= 0 || pending >= 0 ||
           hold_cycles.size() > 0 || write_at.size() > 0) begin
      @(negedge clk);
      guard++;
      if (guard > 200000) $fatal(1, "%s: evaluations never drained", what);
    end
    repeat (int'(deadline) + 8) @(negedge clk);
  endtask

  // Misses raised by each evaluation in the reference, checked against the
  // indices the case means to be late.
  task automatic expect_missed(string what, int late_a = -1, int late_b = -1, int late_c = -1);
    int want;
    foreach (evals[i]) begin
      want = i == late_a || i == late_b || i == late_c;
      if (evals[i].missed != want)
        $fatal(
            1, "%s: evaluation %0d missed %0b, the case means %0b", what, i, evals[i].missed, want
        );
    end
  endtask

  task automatic report(string what, int pulses_start);
    $display("%s: %0d evaluations, %0d misses", what, evals.size(), pulses_seen - pulses_start);
  endtask

  // One trigger a tick, first at the given cycle.
  task automatic paced(longint first, int count);
    for (int k = 0; k < count; k++) trig_times.push_back(first + longint'(k) * TICK);
  endtask

  // CASES
  // Two triggers 16 cycles apart are held over the longest init pass. The second waits for
  // the pass and the whole first evaluation, and both miss.
  task automatic run_init_held();
    int pulses_start = pulses_seen;
    do_reset(INIT_MAX, 2);
    wait_idle("held over the init pass");
    expect_missed("held over the init pass", 0, 1);
    report("held over the init pass", pulses_start);
  endtask

  // Evaluations one tick apart and every decision in time raise nothing.
  task automatic run_in_time();
    int pulses_start = pulses_seen;
    do_reset();
    paced(cycle + 10, 8);
    wait_idle("in time");
    expect_missed("in time");
    report("in time", pulses_start);
  endtask

  // The last cavity's decision is withheld in evaluation 0 and that of
  // cavity 3 in evaluation 8. Each raises one miss, and the seven
  // evaluations after each raise none.
  task automatic run_withheld();
    int pulses_start = pulses_seen;
    do_reset();
    hold_eval.push_back(0);
    hold_cav.push_back(N_CAV - 1);
    hold_eval.push_back(8);
    hold_cav.push_back(3);
    paced(cycle + 10, 16);
    wait_idle("withheld decisions");
    if (held != 2) $fatal(1, "withheld decisions: %0d decisions held, expected 2", held);
    expect_missed("withheld decisions", 0, 8);
    if (pulses_seen - pulses_start != 2)
      $fatal(1, "withheld decisions: %0d misses, expected 2", pulses_seen - pulses_start);
    report("withheld decisions", pulses_start);
  endtask

  // Three triggers close together, and the third, waiting second in the
  // queue, is dropped by upsets of two copies of its valid bit. It raises
  // one miss at once. DEADLINE is high enough that the waiting evaluations
  // are in time. Triggers keep coming, and seven more one tick apart at the
  // reset DEADLINE raise nothing.
  task automatic run_dropped();
    int pulses_start = pulses_seen;
    int guard;
    longint drop_cycle;
    do_reset();
    deadline = 16'd3000;
    for (int k = 0; k < 3; k++) trig_times.push_back(cycle + 10 + 20 * k);
    guard = 0;
    while (evals.size() < 3 || waiting.size() < 2) begin
      @(negedge clk);
      guard++;
      if (guard > 10000) $fatal(1, "dropped trigger: the queue never held two");
    end
    if (!u_seq.sq_queue1_q) $fatal(1, "dropped trigger: the third trigger is not waiting second");
    u_seq.u_queue1.u_copy_a.tb_upset($bits(u_seq.u_queue1.u_copy_a.state_q) - 1);
    u_seq.u_queue1.u_copy_b.tb_upset($bits(u_seq.u_queue1.u_copy_b.state_q) - 1);
    evals[waiting[1]].dropped = 1;
    void'(waiting.pop_back());
    drop_cycle = cycle;
    for (int k = 0; k < 3; k++) trig_times.push_back(cycle + 100 + 300 * k);
    wait_idle("dropped trigger, burst");
    deadline = DEADLINE_RST;
    paced(cycle + 10, 7);
    wait_idle("dropped trigger, after");
    expect_missed("dropped trigger", 2);
    if (pulses_seen - pulses_start != 1)
      $fatal(1, "dropped trigger: %0d misses, expected 1", pulses_seen - pulses_start);
    if (last_pulse != drop_cycle + 1)
      $fatal(1, "dropped trigger: miss in cycle %0d, expected %0d", last_pulse, drop_cycle + 1);
    report("dropped trigger", pulses_start);
  endtask

  // Three triggers close together, and while the first evaluation runs
  // with the other two waiting, a fourth arrives. It is lost and raises one
  // miss in the next cycle. With late_first set, DEADLINE is first low
  // enough that the running evaluation misses, and then raised before the
  // waiting ones reach it, so the fourth arrives with that evaluation's
  // timer already free. DEADLINE then stays high enough that the waiting
  // evaluations are in time, and seven more one tick apart at the reset
  // DEADLINE raise nothing.
  task automatic run_full(bit late_first);
    string what = late_first ? "full queue, running evaluation late" : "full queue";
    int pulses_start = pulses_seen;
    int guard;
    longint start_at;
    do_reset();
    start_at = cycle;
    deadline = late_first ? 16'd100 : 16'd3000;
    for (int k = 0; k < 3; k++) trig_times.push_back(start_at + 10 + 20 * k);
    if (late_first) begin
      write_at.push_back(start_at + 10 + GQ_TRIG_DELAY + 110);
      write_value.push_back(3000);
    end
    guard = 0;
    while (!(running == 0 && waiting.size() == 2 && write_at.size() == 0)) begin
      @(negedge clk);
      guard++;
      if (guard > 10000)
        $fatal(1, "%s: the queue never held two behind a running evaluation", what);
    end
    full_at = cycle + 20;
    while (cycle <= full_at + 1) @(negedge clk);
    if (running != 0 || evals.size() != 4 || !evals[3].dropped)
      $fatal(1, "%s: the fourth trigger did not meet a full queue", what);
    for (int k = 0; k < 3; k++) trig_times.push_back(cycle + 100 + 300 * k);
    wait_idle({what, ", burst"});
    deadline = DEADLINE_RST;
    paced(cycle + 10, 7);
    wait_idle({what, ", after"});
    if (late_first) expect_missed(what, 0, 3);
    else expect_missed(what, 3);
    if (pulses_seen - pulses_start != (late_first ? 2 : 1))
      $fatal(
          1, "%s: %0d misses, expected %0d", what, pulses_seen - pulses_start, late_first ? 2 : 1
      );
    report(what, pulses_start);
  endtask

  // Three triggers close together, and when the first evaluation has ended,
  // with the other two waiting through the preload, a fourth arrives. No
  // evaluation runs or starts, so it is lost and raises one miss in the
  // next cycle.
  task automatic run_full_idle();
    string what = "full queue between evaluations";
    int pulses_start = pulses_seen;
    int guard;
    do_reset();
    deadline = 16'd6000;
    for (int k = 0; k < 3; k++) trig_times.push_back(cycle + 10 + 20 * k);
    guard = 0;
    while (!(evals.size() == 3 && running < 0 && waiting.size() == 2 &&
             u_seq.sq_state_q == 2'd1)) begin
      @(negedge clk);
      guard++;
      if (guard > 10000) $fatal(1, "%s: the queue never held two in a preload", what);
    end
    full_at = cycle + 2;
    while (cycle <= full_at + 1) @(negedge clk);
    if (evals.size() != 4 || !evals[3].dropped || evals_started != 1)
      $fatal(1, "%s: the fourth trigger did not meet a full queue between evaluations", what);
    wait_idle({what, ", burst"});
    deadline = DEADLINE_RST;
    paced(cycle + 10, 7);
    wait_idle({what, ", after"});
    expect_missed(what, 3);
    if (pulses_seen - pulses_start != 1)
      $fatal(1, "%s: %0d misses, expected 1", what, pulses_seen - pulses_start);
    report(what, pulses_start);
  endtask

  // Three triggers close together, and a fourth in the cycle in which an
  // evaluation starts with two waiting. The queue takes it, it is evaluated
  // after the other two, and no evaluation is late.
  task automatic run_full_start();
    string what = "full queue at a start";
    int pulses_start = pulses_seen;
    int guard;
    do_reset();
    deadline = 16'd6000;
    for (int k = 0; k < 3; k++) trig_times.push_back(cycle + 10 + 20 * k);
    guard = 0;
    while (evals.size() < 3) begin
      @(negedge clk);
      guard++;
      if (guard > 10000) $fatal(1, "%s: three triggers never came", what);
    end
    full_at_start = 1;
    guard = 0;
    while (full_at_start) begin
      @(negedge clk);
      guard++;
      if (guard > 10000) $fatal(1, "%s: no evaluation started behind two waiting", what);
    end
    repeat (2) @(negedge clk);
    if (evals.size() != 4 || evals[3].dropped || pending >= 0 || waiting[waiting.size()-1] != 3)
      $fatal(1, "%s: the fourth trigger was not queued behind the other two", what);
    wait_idle({what, ", burst"});
    if (evals_started != 4)
      $fatal(1, "%s: %0d evaluations started, expected 4", what, evals_started);
    deadline = DEADLINE_RST;
    paced(cycle + 10, 7);
    wait_idle({what, ", after"});
    expect_missed(what);
    if (pulses_seen - pulses_start != 0)
      $fatal(1, "%s: %0d misses, expected none", what, pulses_seen - pulses_start);
    report(what, pulses_start);
  endtask

  // Triggers as fast as the queue takes them. Every evaluation that waits
  // long enough is late, each raising one miss, and then seven evaluations
  // one tick apart raise nothing. With DEADLINE below the schedule every
  // evaluation is late.
  task automatic run_back_to_back();
    int pulses_start = pulses_seen;
    int late[$];
    int count;
    do_reset();
    for (int k = 0; k < 10; k++) trig_times.push_back(cycle + 10 + 30 * k);
    wait_idle("back to back");
    foreach (evals[i]) if (evals[i].missed) late.push_back(i);
    if (late.size() < 4) $fatal(1, "back to back: only %0d late evaluations", late.size());
    for (int k = 1; k < late.size(); k++)
      if (late[k] != late[k-1] + 1)
        $fatal(1, "back to back: late evaluations %0d and %0d not consecutive", late[k-1], late[k]);
    if (pulses_seen - pulses_start != late.size())
      $fatal(
          1,
          "back to back: %0d misses for %0d late evaluations",
          pulses_seen - pulses_start,
          late.size()
      );
    count = evals.size();
    paced(cycle + 10, 7);
    wait_idle("back to back, after");
    for (int i = count; i < evals.size(); i++)
      if (evals[i].missed) $fatal(1, "back to back: evaluation %0d after the burst missed", i);
    if (pulses_seen - pulses_start != late.size())
      $fatal(1, "back to back: misses after the burst");
    report("back to back", pulses_start);

    pulses_start = pulses_seen;
    do_reset();
    deadline = 16'd300;
    for (int k = 0; k < 8; k++) trig_times.push_back(cycle + 10 + 30 * k);
    wait_idle("back to back, DEADLINE 300");
    foreach (evals[i])
      if (!evals[i].missed) $fatal(1, "back to back, DEADLINE 300: evaluation %0d not late", i);
    if (pulses_seen - pulses_start != evals.size())
      $fatal(
          1,
          "back to back, DEADLINE 300: %0d misses for %0d evaluations",
          pulses_seen - pulses_start,
          evals.size()
      );
    report("back to back, DEADLINE 300", pulses_start);
    deadline = DEADLINE_RST;
  endtask

  // DEADLINE written while evaluations run or wait:
  // - lowered below the latency of a running evaluation,
  // - raised pulses_start an evaluation reaches the old value,
  // - lowered below both a running and a waiting evaluation in one cycle,
  // - lowered in the cycle of the last decision, which still counts as in.
  task automatic run_writes();
    int pulses_start = pulses_seen;
    int guard;
    longint last_dec;
    do_reset();

    // lowered mid-evaluation
    paced(cycle + 10, 1);
    while (evals.size() < 1) @(negedge clk);
    write_at.push_back(evals[0].ref_cycle + 400);
    write_value.push_back(300);
    write_at.push_back(evals[0].ref_cycle + 800);
    write_value.push_back(DEADLINE_RST);
    wait_idle("DEADLINE lowered");
    if (!evals[0].missed || last_pulse != evals[0].ref_cycle + 401)
      $fatal(
          1,
          "DEADLINE lowered: miss in cycle %0d, expected %0d",
          last_pulse,
          evals[0].ref_cycle + 401
      );

    // raised pulses_start the old value is reached
    deadline = 16'd400;
    paced(cycle + 10, 1);
    while (evals.size() < 2) @(negedge clk);
    write_at.push_back(evals[1].ref_cycle + 350);
    write_value.push_back(2000);
    wait_idle("DEADLINE raised");
    deadline = DEADLINE_RST;

    // lowered below a running and a waiting evaluation at once
    for (int k = 0; k < 2; k++) trig_times.push_back(cycle + 10 + 50 * k);
    while (evals.size() < 4) @(negedge clk);
    write_at.push_back(evals[3].ref_cycle + 200);
    write_value.push_back(100);
    write_at.push_back(evals[3].ref_cycle + 2000);
    write_value.push_back(DEADLINE_RST);
    wait_idle("DEADLINE lowered below two");

    // lowered in the cycle of the last decision
    paced(cycle + 10, 1);
    guard = 0;
    while (!(sq_win && sq_win_layer == N_LAYERS - 1 && sq_win_cav == N_CAV - 1)) begin
      @(negedge clk);
      guard++;
      if (guard > 10000) $fatal(1, "DEADLINE at the last decision: no last-layer window");
    end
    last_dec = cycle + PIPE_LAT;
    write_at.push_back(last_dec);
    write_value.push_back(16);
    write_at.push_back(last_dec + 2);
    write_value.push_back(DEADLINE_RST);
    wait_idle("DEADLINE at the last decision");

    expect_missed("DEADLINE writes", 0, 2, 3);
    if (pulses_seen - pulses_start != 2)
      $fatal(
          1,
          "DEADLINE writes: %0d misses, expected 2 (two in one cycle count once)",
          pulses_seen - pulses_start
      );
    report("DEADLINE writes", pulses_start);
  endtask

  // Random spacing, withheld decisions and DEADLINE writes, checked cycle by
  // cycle against the reference only.
  typedef struct {
    longint at;
    int     value;
  } write_t;

  task automatic run_random(int count);
    int pulses_start = pulses_seen;
    longint at;
    int late;
    write_t writes[$];
    do_reset();
    at = cycle + 10;
    for (int k = 0; k < count; k++) begin
      write_t w;
      at += longint'($urandom_range(2 * TICK, 300));
      trig_times.push_back(at);
      if ($urandom_range(3, 0) == 0) begin
        hold_eval.push_back(k);
        hold_cav.push_back($urandom_range(N_CAV - 1, 0));
      end
      if ($urandom_range(2, 0) == 0) begin
        w.at = at + longint'($urandom_range(1500, 0));
        w.value = $urandom_range(1500, 450);
        writes.push_back(w);
      end
    end
    writes.sort() with (item.at);
    foreach (writes[i]) begin
      write_at.push_back(writes[i].at);
      write_value.push_back(writes[i].value);
    end
    wait_idle("random");
    late = 0;
    foreach (evals[i]) late += evals[i].missed;
    if (late == 0 || late == evals.size() || writes.size() == 0 || hold_eval.size() == 0)
      $fatal(
          1,
          "random: %0d of %0d evaluations late, %0d writes, %0d decisions withheld",
          late,
          evals.size(),
          writes.size(),
          hold_eval.size()
      );
    report("random", pulses_start);
    deadline = DEADLINE_RST;
  endtask

  initial begin
    rst_n = 0;
    trig = 0;
    trig_slot = 0;
    init_done = 0;
    hd_vld = 0;
    hd_cav = '0;
    deadline = DEADLINE_RST;
    pulses_seen = 0;
    pulses_expected = 0;
    held = 0;
    last_pulse = -1;
    running = -1;
    pending = -1;
    full_at = -1;
    full_at_start = 0;
    void'($urandom(7));

    run_in_time();
    run_withheld();
    run_dropped();
    run_full(0);
    run_full(1);
    run_full_idle();
    run_full_start();
    run_back_to_back();
    run_writes();
    run_random(60);
    run_init_held();
    if (pulses_seen != pulses_expected)
      $fatal(1, "%0d misses seen, %0d expected", pulses_seen, pulses_expected);
    $display("PASS %s", TEST_NAME);
    $finish;
  end

endmodule
