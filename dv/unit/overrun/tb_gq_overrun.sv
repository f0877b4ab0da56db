/* verilator lint_off BLKSEQ */  // the monitors keep their expected state in blocking variables
/* verilator lint_off WIDTHEXPAND */  // expectations are computed in int and longint
/* verilator lint_off WIDTHTRUNC */  // same reason as above
/* verilator lint_off UNUSEDSIGNAL */  // the sample outputs are not checked here
/* verilator lint_off SYNCASYNCNET */  // monitors sample the reset synchronously
module tb_gq_overrun;

  localparam int N_CAV = 8;
  localparam int CAV_W = 3;
  localparam int N_LAYERS = 6;
  localparam int WATCHDOG_CYCLES = 600000;
  localparam int INIT_CYCLES = 900;  // init pass of the memories, triggers wait for it
  localparam int RELEASE_DELAY = 2;  // last layer-0 window to the feature release
  localparam int DECISION_DELAY = 40;  // last-layer window to the head's decision
  localparam int RELEASE_BOUND = 64;  // evaluation start to feature release
  localparam int TICK = 1332;
  localparam int SAMPLE_GAP = TICK / 8;
  localparam int REFILL_W = N_LAYERS + 1;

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

  // DUT SIGNALS
  logic                      s_axis_tvalid;
  logic                      s_axis_tready;
  logic [              63:0] s_axis_tdata;
  logic                      s_axis_tlast;
  logic [         N_CAV-1:0] cav_en;
  logic [              15:0] stale_limit;
  logic [              15:0] skew_limit;
  logic [              15:0] deadline;
  logic                      feat_release;
  logic                      init_done;
  logic                      ing_smp_vld;
  logic [         CAV_W-1:0] ing_smp_cav;
  logic [              15:0] ing_smp_seq;
  logic [              95:0] ing_smp_data;
  logic                      ing_smp_disc;
  logic                      ing_smp_inwin;
  logic                      ing_smp_first;
  logic                      ing_smp_last;
  logic                      ing_trig;
  logic                      ing_trig_slot;
  logic [         N_CAV-1:0] ing_trig_valid;
  logic [         N_CAV-1:0] ing_flt_gap;
  logic [         N_CAV-1:0] ing_flt_order;
  logic [         N_CAV-1:0] ing_flt_stale;
  logic                      ing_flt_frame;
  logic                      ing_drop;
  logic                      sq_init_done;
  logic                      sq_win;
  logic [               3:0] sq_win_layer;
  logic [         CAV_W-1:0] sq_win_cav;
  logic                      sq_slot;
  logic [         N_CAV-1:0] sq_valid;
  logic                      sq_end;
  logic [         N_CAV-1:0] sq_skip;
  logic                      sq_ld_start;
  logic [               3:0] sq_ld_layer;
  logic                      sq_wt_flip;
  logic                      hd_vld;
  logic [         CAV_W-1:0] hd_cav;
  logic                      sq_dec_vld;
  logic [         CAV_W-1:0] sq_dec_cav;
  logic [               7:0] sq_dec_score;
  logic                      sq_eval_done;
  logic [         N_CAV-1:0] sq_eval_valid;
  logic [              15:0] sq_eval_latency;
  logic                      sq_boundary;
  logic                      sq_deadline_miss;
  logic [              15:0] sq_max_latency;
  logic [         N_CAV-1:0] ing_flt_cav;
  logic [         N_CAV-1:0] rf_restart;
  logic [N_CAV*REFILL_W-1:0] rf_cnt;
  logic [         N_CAV-1:0] rf_full;

  assign ing_flt_cav = ing_flt_gap | ing_flt_order | ing_flt_stale;

  gq_ingest #(
      .N_CAV(N_CAV)
  ) u_ingest (
      .clk            (clk),
      .rst_n          (rst_n),
      .rst_port_n     (rst_n),
      .s_axis_tvalid  (s_axis_tvalid),
      .s_axis_tready  (s_axis_tready),
      .s_axis_tdata   (s_axis_tdata),
      .s_axis_tlast   (s_axis_tlast),
      .cfg_cav_en     (cav_en),
      .cfg_stale_limit(stale_limit),
      .cfg_skew_limit (skew_limit),
      .cfg_touch      ('0),
      .feat_release   (feat_release),
      .ing_smp_vld    (ing_smp_vld),
      .ing_smp_cav    (ing_smp_cav),
      .ing_smp_seq    (ing_smp_seq),
      .ing_smp_data   (ing_smp_data),
      .ing_smp_disc   (ing_smp_disc),
      .ing_smp_inwin  (ing_smp_inwin),
      .ing_smp_first  (ing_smp_first),
      .ing_smp_last   (ing_smp_last),
      .ing_trig       (ing_trig),
      .ing_trig_slot  (ing_trig_slot),
      .ing_trig_valid (ing_trig_valid),
      .ing_flt_gap    (ing_flt_gap),
      .ing_flt_order  (ing_flt_order),
      .ing_flt_stale  (ing_flt_stale),
      .ing_flt_frame  (ing_flt_frame),
      .ing_drop       (ing_drop)
  );

  gq_seq #(
      .N_CAV   (N_CAV),
      .N_LAYERS(N_LAYERS)
  ) u_seq (
      .clk             (clk),
      .rst_n           (rst_n),
      .trig            (ing_trig),
      .trig_slot       (ing_trig_slot),
      .trig_valid      (ing_trig_valid),
      .flt_cav         (ing_flt_cav),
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
      .ws_ld_busy      (1'b0),
      .sq_ld_start     (sq_ld_start),
      .sq_ld_layer     (sq_ld_layer),
      .sq_wt_flip      (sq_wt_flip),
      .hd_vld          (hd_vld),
      .hd_cav          (hd_cav),
      .hd_score        (8'h00),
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

  // REFILL COUNTS
  // Restarts wired as in the network engine.
  assign rf_restart = ing_flt_cav | ({N_CAV{sq_end}} & sq_skip);

  gq_refill #(
      .N_CAV   (N_CAV),
      .N_LAYERS(N_LAYERS)
  ) u_refill (
      .clk        (clk),
      .rst_n      (rst_n),
      .eval_end   (sq_end),
      .eval_valid (sq_valid),
      .cfg_cav_en (cav_en),
      .cfg_touch  (rf_restart),
      .bank_change(1'b0),
      .uncorr_cav ('0),
      .rf_cnt     (rf_cnt),
      .rf_full    (rf_full)
  );

  // NETWORK MODEL
  // The history rings release the window buffer after the last cavity's
  // layer-0 window, and the head decides each cavity a fixed time after its
  // last-layer window.
  longint release_at[$];
  longint decide_at [$];
  int     decide_cav[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      release_at.delete();
      decide_at.delete();
      decide_cav.delete();
    end else if (sq_win) begin
      if (sq_win_layer == 0 && sq_win_cav == N_CAV - 1) release_at.push_back(cycle + RELEASE_DELAY);
      if (sq_win_layer == N_LAYERS - 1) begin
        decide_at.push_back(cycle + DECISION_DELAY);
        decide_cav.push_back(sq_win_cav);
      end
    end
  end

  always @(negedge clk) begin
    feat_release = release_at.size() > 0 && release_at[0] == cycle;
    if (feat_release) void'(release_at.pop_front());
    hd_vld = decide_at.size() > 0 && decide_at[0] == cycle;
    hd_cav = hd_vld ? decide_cav[0] : 0;
    if (hd_vld) begin
      void'(decide_at.pop_front());
      void'(decide_cav.pop_front());
    end
  end

  // STREAM DRIVER
  typedef struct {
    logic [63:0] data;
    logic        last;
    longint      not_before;
    bit          closes;      // beat 1 of the window's last sample in stream order
  } beat_t;

  beat_t  beats        [$];
  longint stall_cycles;
  longint closes_sent  [$];  // acceptance cycles of window-closing beats, kept by the scoreboard

  always @(negedge clk) begin
    s_axis_tvalid = rst_n && beats.size() > 0 && beats[0].not_before <= cycle;
    s_axis_tdata  = beats.size() > 0 ? beats[0].data : '0;
    s_axis_tlast  = beats.size() > 0 ? beats[0].last : 1'b0;
  end

  // Queues every sample of windows first to first + count - 1 for the
  // cavities in mask, in sequence order and cavity order. With pace set a
  // window takes one tick, otherwise the beats are back to back.
  task automatic send_windows(int first, int count, logic [N_CAV-1:0] mask, bit pace);
    longint start;
    int last_cav;
    start = cycle + 4;
    last_cav = 0;
    for (int c = 0; c < N_CAV; c++) if (mask[c]) last_cav = c;
    for (int w = first; w < first + count; w++) begin
      for (int k = 0; k < 8; k++) begin
        logic [15:0] seq;
        seq = 16'(w * 8 + k);
        for (int c = 0; c < N_CAV; c++) begin
          beat_t b0, b1;
          if (!mask[c]) continue;
          b0.data = {seq, 8'(c), 8'h00, 32'(c * 1000 + k)};
          b0.last = 1'b0;
          b0.not_before = pace ? start + longint'((w - first) * 8 + k) * SAMPLE_GAP : 0;
          b0.closes = 1'b0;
          b1.data = {16'(k), 16'(c), 16'(w), 16'(k * 7)};
          b1.last = 1'b1;
          b1.not_before = b0.not_before;
          b1.closes = k == 7 && c == last_cav;
          beats.push_back(b0);
          beats.push_back(b1);
        end
      end
    end
  endtask

  typedef struct {
    longint at;
    int     cav;
    int     seq;
  } sample_t;

  // Paced stream of windows first to first + count - 1 for the cavities in
  // mask, without sample drop_seq of cavity drop_cav, and with every sample of
  // cavity late_cav from late_seq on delivered late_by cycles late.
  task automatic send_faulty(int first, int count, logic [N_CAV-1:0] mask, int drop_cav,
                             int drop_seq, int late_cav, int late_seq, int late_by);
    sample_t samples[$];
    longint  start;
    start = cycle + 4;
    for (int w = first; w < first + count; w++) begin
      for (int k = 0; k < 8; k++) begin
        for (int c = 0; c < N_CAV; c++) begin
          sample_t smp;
          if (!mask[c] || (c == drop_cav && w * 8 + k == drop_seq)) continue;
          smp.cav = c;
          smp.seq = w * 8 + k;
          smp.at  = start + longint'((w - first) * 8 + k) * SAMPLE_GAP;
          if (c == late_cav && smp.seq >= late_seq) smp.at += late_by;
          samples.push_back(smp);
        end
      end
    end
    samples.sort() with (item.at);
    foreach (samples[i]) begin
      beat_t b0, b1;
      b0.data = {16'(samples[i].seq), 8'(samples[i].cav), 8'h00, 32'(samples[i].seq)};
      b0.last = 1'b0;
      b0.not_before = samples[i].at;
      b0.closes = 1'b0;
      b1.data = {16'(samples[i].seq), 48'(samples[i].cav)};
      b1.last = 1'b1;
      b1.not_before = samples[i].at;
      b1.closes = 1'b0;
      beats.push_back(b0);
      beats.push_back(b1);
    end
  endtask

  // Refill count of cavity 0 after every evaluation, and the valid masks of
  // the triggers, in order.
  int rf_after  [$];
  int trig_masks[$];
  bit rf_due;

  always @(posedge clk) begin
    if (!rst_n) begin
      rf_due = 0;
    end else begin
      if (rf_due) rf_after.push_back(int'(rf_cnt[REFILL_W-1:0]));
      rf_due = sq_end;
      if (ing_trig) trig_masks.push_back(int'(ing_trig_valid));
    end
  end

  task automatic expect_list(string what, int seen[$], int want[$]);
    if (seen.size() != want.size())
      $fatal(1, "%s: %0d values seen, %0d expected", what, seen.size(), want.size());
    foreach (want[i])
      if (seen[i] != want[i])
        $fatal(1, "%s: value %0d is %0d, expected %0d", what, i, seen[i], want[i]);
  endtask

  // A gap fault restarts the count, and a window completed before the fault
  // never counts, whether its evaluation was running, waiting or not yet
  // triggered.
  task automatic run_refill_faults();
    int want_rf  [$];
    int want_mask[$];

    // one cavity, sample 0 of window 13 lost while window 12 is evaluated
    do_reset();
    cav_en = 8'h01;
    rf_after.delete();
    trig_masks.delete();
    send_faulty(10, 7, 8'h01, 0, 13 * 8, -1, 0, 0);
    wait_drained(200000);
    want_rf   = '{1, 2, 0, 1, 2, 3};
    want_mask = '{1, 1, 1, 1, 1, 1};
    expect_list("one cavity, refill after each evaluation", rf_after, want_rf);
    expect_list("one cavity, trigger masks", trig_masks, want_mask);

    // two cavities, cavity 1 late by two samples, so cavity 0 faults while
    // window 12 is complete for it but not yet triggered
    do_reset();
    cav_en = 8'h03;
    rf_after.delete();
    trig_masks.delete();
    send_faulty(10, 7, 8'h03, 0, 13 * 8, 1, 12 * 8 + 7, 2 * SAMPLE_GAP + 50);
    wait_drained(200000);
    want_rf   = '{1, 2, 0, 0, 1, 2, 3};
    want_mask = '{3, 3, 2, 2, 3, 3, 3};
    expect_list("two cavities, refill of cavity 0 after each evaluation", rf_after, want_rf);
    expect_list("two cavities, trigger masks", trig_masks, want_mask);
    $display("refill after stream faults: as expected");
  endtask

  // A CAV_EN write that disables the last cavity expected releases the
  // trigger, and the reference is the first cycle with the new enables.
  task automatic run_enable_release();
    longint enable_cycle;
    longint trig_cycle;
    longint last_decision;
    int guard;
    do_reset();
    cav_en = 8'h03;
    trig_masks.delete();
    send_faulty(10, 2, 8'h03, -1, 0, 1, 11 * 8 + 7, 300);
    guard = 0;
    while (!(ing_smp_vld && ing_smp_cav == 0 && ing_smp_seq == 16'(11 * 8 + 7))) begin
      @(negedge clk);
      guard++;
      if (guard > 100000) $fatal(1, "enable release: cavity 0 never closed window 11");
    end
    repeat (20) @(negedge clk);
    if (triggers != 1) $fatal(1, "enable release: %0d triggers before the write", triggers);
    enable_cycle = cycle;
    cav_en = 8'h01;
    trig_cycle = -1;
    last_decision = -1;
    guard = 0;
    while (last_decision < 0 || trig_cycle < 0) begin
      @(posedge clk);
      if (ing_trig && trig_cycle < 0) trig_cycle = cycle;
      if (hd_vld && hd_cav == N_CAV - 1 && trig_cycle >= 0) last_decision = cycle;
      guard++;
      if (guard > 5000) $fatal(1, "enable release: no trigger or no decision");
    end
    @(negedge clk);
    if (trig_cycle != enable_cycle + 1)
      $fatal(1, "enable release: trigger in cycle %0d, expected %0d", trig_cycle, enable_cycle + 1);
    if (sq_eval_latency != last_decision - enable_cycle)
      $fatal(
          1,
          "enable release: evaluation latency %0d, expected %0d",
          sq_eval_latency,
          last_decision - enable_cycle
      );
    beats.delete();
    $display("enable release: trigger and latency from the first cycle with the new enables");
  endtask

  // Windows 10 and 11 hold both buffers when the controller skips ahead. One
  // sample of window 13 reveals the gap, the cavity resynchronizes on window
  // 14, and the closing beat 0 of window 14 must wait for the buffer of
  // window 10.
  task automatic run_parity_stall();
    int guard;
    bit stalled;
    longint released;
    longint accepted;
    beat_t b0, b1;
    do_reset();
    cav_en = 8'h01;
    send_windows(10, 2, 8'h01, 0);
    b0.data = {16'(13 * 8 + 6), 8'd0, 8'h00, 32'd0};
    b0.last = 1'b0;
    b0.not_before = 0;
    b0.closes = 1'b0;
    b1.data = '0;
    b1.last = 1'b1;
    b1.not_before = 0;
    b1.closes = 1'b0;
    beats.push_back(b0);
    beats.push_back(b1);
    send_windows(14, 2, 8'h01, 0);
    stalled = 0;
    released = -1;
    accepted = -1;
    guard = 0;
    while (beats.size() > 0 || starts != triggers || guard < 3000) begin
      @(posedge clk);
      if (feat_release && released < 0) released = cycle;
      if (s_axis_tvalid && beats[0].data[63:48] == 16'(14 * 8 + 7) && !beats[0].last) begin
        if (!s_axis_tready) stalled = 1;
        else accepted = cycle;
      end
      guard++;
      if (guard > 100000) $fatal(1, "parity stall: stream never drained");
    end
    if (!stalled || accepted <= released)
      $fatal(
          1,
          "parity stall: closing beat 0 of window 14 accepted in cycle %0d, window 10 released in cycle %0d"
              ,
          accepted,
          released
      );
    if (triggers != 4 || starts != 4)
      $fatal(1, "parity stall: %0d triggers and %0d evaluations, expected 4", triggers, starts);
    $display("parity stall: window 14 waited for the buffer of window 10");
  endtask

  // A trigger dropped from the queue still raises its miss at latency
  // DEADLINE + 1. The queue is voted, so the drop takes upsets of two copies
  // of the entry's valid bit, its top bit.
  task automatic run_dropped_trigger();
    longint ref_cycle;
    longint miss_cycles[$];
    int guard;
    do_reset();
    cav_en   = 8'h01;
    deadline = 16'd2000;
    closes_sent.delete();
    // Start after the init pass so that only the dropped trigger is late.
    while (!sq_init_done) @(negedge clk);
    repeat (200) @(negedge clk);
    send_windows(10, 3, 8'h01, 0);
    guard = 0;
    while (triggers < 3) begin
      @(negedge clk);
      guard++;
      if (guard > 100000) $fatal(1, "dropped trigger: three triggers never came");
    end
    if (!u_seq.sq_tq1_q) $fatal(1, "dropped trigger: the third trigger is not waiting second");
    u_seq.u_tq1.u_copy_a.tb_upset($bits(u_seq.u_tq1.u_copy_a.state_q) - 1);
    u_seq.u_tq1.u_copy_b.tb_upset($bits(u_seq.u_tq1.u_copy_b.state_q) - 1);
    ref_cycle = closes_sent[2];
    guard = 0;
    while (cycle < ref_cycle + 3000) begin
      @(posedge clk);
      if (sq_deadline_miss) miss_cycles.push_back(cycle);
    end
    if (miss_cycles.size() != 1 || miss_cycles[0] != ref_cycle + 2001)
      $fatal(
          1,
          "dropped trigger: %0d misses, first in cycle %0d, expected one in cycle %0d",
          miss_cycles.size(),
          miss_cycles.size() > 0 ? miss_cycles[0] : -1,
          ref_cycle + 2001
      );
    deadline = 16'd784;
    $display("dropped trigger: one miss at latency DEADLINE + 1");
  endtask

  // SCOREBOARD
  // Expected values come from the stream itself: every window sent gives one
  // trigger whose reference is the acceptance of its last closing beat, and
  // every evaluation takes the oldest trigger. A trigger whose last decision
  // has not come by latency DEADLINE raises one miss at latency DEADLINE + 1,
  // whether its evaluation runs or waits.
  int     triggers;
  int     starts;
  int     decisions;
  int     misses;
  int     on_time;
  int     max_waiting;
  bit     check_latency;
  longint start_cycle;
  longint current_ref;
  bit     miss_due;
  longint max_seen;
  bit     slot_q        [$];
  int     stale_faults;
  longint open_refs     [$];  // references still short of their last decision
  bit     open_late     [$];
  int     window_misses;

  always @(posedge clk) begin
    if (!rst_n) begin
      miss_due = 0;
    end else begin
      if (s_axis_tvalid && s_axis_tready) begin
        if (beats[0].closes) begin
          closes_sent.push_back(cycle);
          open_refs.push_back(cycle);
          open_late.push_back(0);
        end
        void'(beats.pop_front());
      end else if (s_axis_tvalid) begin
        stall_cycles++;
      end

      if (check_latency && sq_deadline_miss !== miss_due)
        $fatal(
            1, "cycle %0d: deadline miss expected %0b seen %0b", cycle, miss_due, sq_deadline_miss
        );
      miss_due = 0;

      if (ing_trig) begin
        triggers++;
        slot_q.push_back(ing_trig_slot);
      end
      if (triggers - starts > max_waiting) max_waiting = triggers - starts;
      if (triggers - starts > 2)
        $fatal(1, "cycle %0d: %0d triggers waiting, the queue holds two", cycle, triggers - starts);

      if (sq_win && sq_win_layer == 0 && sq_win_cav == 0) begin
        starts++;
        start_cycle = cycle;
        if (slot_q.size() == 0) $fatal(1, "cycle %0d: evaluation without a trigger", cycle);
        if (sq_slot !== slot_q[0])
          $fatal(
              1,
              "cycle %0d: evaluation slot %0b, oldest trigger slot %0b",
              cycle,
              sq_slot,
              slot_q[0]
          );
        void'(slot_q.pop_front());
        if (check_latency) begin
          if (closes_sent.size() == 0)
            $fatal(1, "cycle %0d: evaluation before its window closed", cycle);
          current_ref = closes_sent.pop_front();
        end
      end

      if (feat_release && cycle - start_cycle > RELEASE_BOUND)
        $fatal(1, "cycle %0d: release %0d cycles after the start", cycle, cycle - start_cycle);

      if (hd_vld && check_latency) begin
        longint latency;
        latency = cycle - current_ref;
        decisions++;
        if (latency > deadline) misses++;
        else on_time++;
        if (latency > max_seen) max_seen = latency;
        if (hd_cav == N_CAV - 1) begin
          void'(open_refs.pop_front());
          void'(open_late.pop_front());
        end
      end
      if (check_latency) begin
        foreach (open_refs[i]) begin
          if (!open_late[i] && cycle - open_refs[i] >= deadline) begin
            miss_due = 1;
            open_late[i] = 1;
            window_misses++;
          end
        end
      end

      stale_faults += $countones(ing_flt_stale);
    end
  end

  // PHASES
  task automatic do_reset();
    rst_n = 0;
    init_done = 0;
    beats.delete();
    closes_sent.delete();
    open_refs.delete();
    open_late.delete();
    slot_q.delete();
    triggers = 0;
    starts   = 0;
    max_seen = 0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1;
    fork
      begin
        repeat (INIT_CYCLES) @(posedge clk);
        @(negedge clk);
        init_done = 1;
      end
    join_none
  endtask

  task automatic wait_drained(int guard);
    int idle;
    idle = 0;
    while (beats.size() > 0 || starts != triggers || idle < 2000) begin
      @(posedge clk);
      if (beats.size() == 0 && starts == triggers && !sq_win) idle++;
      else idle = 0;
      guard--;
      if (guard == 0)
        $fatal(
            1,
            "cycle %0d: stream or evaluations never drained, %0d beats left, %0d of %0d started",
            cycle,
            beats.size(),
            starts,
            triggers
        );
    end
  endtask

  task automatic run_phase(string name, logic [N_CAV-1:0] mask, int count, bit pace,
                           bit expect_all);
    longint stalls_before;
    int misses_before;
    int on_time_before;
    do_reset();
    cav_en = mask;
    stalls_before = stall_cycles;
    misses_before = misses;
    on_time_before = on_time;
    send_windows(10, count, mask, pace);
    wait_drained(200000);
    if (check_latency && closes_sent.size() != 0)
      $fatal(1, "%s: %0d closed windows never evaluated", name, closes_sent.size());
    if (expect_all && triggers != count)
      $fatal(1, "%s: %0d windows sent, %0d triggers", name, count, triggers);
    if (starts != triggers) $fatal(1, "%s: %0d triggers, %0d evaluations", name, triggers, starts);
    if (check_latency && sq_max_latency != max_seen)
      $fatal(
          1, "%s: MAX_LATENCY %0d, largest decision latency %0d", name, sq_max_latency, max_seen
      );
    if (check_latency && open_refs.size() != 0)
      $fatal(1, "%s: %0d triggers without their last decision", name, open_refs.size());
    $display(
        "%s: %0d windows, %0d triggers, %0d evaluations, %0d stall cycles, %0d late and %0d on time, largest latency %0d",
        name, count, triggers, starts, stall_cycles - stalls_before, misses - misses_before,
        on_time - on_time_before, max_seen);
  endtask

  initial begin
    rst_n = 0;
    s_axis_tvalid = 0;
    s_axis_tdata = '0;
    s_axis_tlast = 0;
    feat_release = 0;
    hd_vld = 0;
    hd_cav = 0;
    init_done = 0;
    cav_en = '0;
    deadline = 16'd784;
    stall_cycles = 0;
    misses = 0;
    on_time = 0;
    decisions = 0;
    max_waiting = 0;
    stale_faults = 0;
    window_misses = 0;

    // Limits at their largest so that the stalls raise no stream fault and
    // every window triggers with its last closing sample.
    check_latency = 1;
    stale_limit = 16'hFFFF;
    skew_limit = 16'hFFFF;
    run_phase("eight cavities at full rate", '1, 40, 0, 1);
    run_phase("one cavity at full rate", 8'h01, 60, 0, 1);
    run_phase("two cavities at full rate", 8'h81, 50, 0, 1);
    run_phase("eight cavities at the sample rate", '1, 6, 1, 1);
    if (max_waiting != 2) $fatal(1, "the queue never held two triggers");
    if (stall_cycles == 0) $fatal(1, "the stream never stalled");
    if (misses == 0 || on_time == 0) $fatal(1, "decisions were not both late and on time");
    $display("deadline misses raised %0d", window_misses);

    // Default limits: the stalls are longer than STALE_LIMIT, so cavities
    // fault stale and windows are lost to the stream, but every trigger still
    // reaches an evaluation.
    check_latency = 0;
    stale_limit = 16'd400;
    skew_limit = 16'd192;
    run_phase("eight cavities at full rate, default limits", '1, 40, 0, 0);
    run_phase("one cavity at full rate, default limits", 8'h01, 60, 0, 0);
    $display("stale faults with default limits %0d", stale_faults);

    stale_limit = 16'hFFFF;
    skew_limit  = 16'hFFFF;
    run_refill_faults();
    run_enable_release();
    run_parity_stall();
    run_dropped_trigger();
    $display("PASS overrun");
    $finish;
  end

endmodule
