/* verilator lint_off BLKSEQ */  // the monitors keep their expected state in blocking variables
/* verilator lint_off WIDTHEXPAND */  // expectations are computed in int and longint
/* verilator lint_off WIDTHTRUNC */  // same reason as above
/* verilator lint_off UNUSEDSIGNAL */  // the sample outputs are not checked here
/* verilator lint_off SYNCASYNCNET */  // monitors sample the reset synchronously
module tb_gq_overrun;

  localparam int N_CAV = 8;
  localparam int CAV_W = 3;
  localparam int N_LAYERS = 6;
  localparam int WATCHDOG_CYCLES = 4000000;
  localparam int INIT_CYCLES = 900;  // init pass of the memories, triggers wait for it
  localparam int RELEASE_DELAY = 2;  // last layer-0 window to the feature release
  localparam int DECISION_DELAY = 33;  // last-layer window to decision, the schedule's figure
  localparam int RELEASE_BOUND = 64;  // evaluation start to feature release
  localparam int TICK = 1332;
  localparam int SAMPLE_GAP = TICK / 8;
  localparam int REFILL_W = N_LAYERS + 1;
  localparam int STALL_LIMIT = 4096;  // consecutive stall cycles that end a stall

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
  logic                      ing_recover;
  logic [         N_CAV-1:0] ing_flt_gap;
  logic [         N_CAV-1:0] ing_flt_order;
  logic [         N_CAV-1:0] ing_flt_stale;
  logic                      ing_flt_frame;
  logic                      ing_drop;
  logic                      sq_init_done;
  logic                      sq_flush;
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
      .ing_recover    (ing_recover),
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
      .trig_recover    (ing_recover),
      .sq_flush        (sq_flush),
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

  // A case can lose releases of the network and inject its own.
  int     releases_to_drop;
  longint release_inject   [$];
  bit     release_injected;

  always @(negedge clk) begin
    feat_release = release_at.size() > 0 && release_at[0] == cycle;
    if (feat_release) begin
      void'(release_at.pop_front());
      if (releases_to_drop > 0) begin
        releases_to_drop--;
        feat_release = 0;
      end
    end
    release_injected = release_inject.size() > 0 && release_inject[0] == cycle;
    if (release_injected) begin
      void'(release_inject.pop_front());
      feat_release = 1;
    end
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
    int          tag;         // nonzero for a beat that a case watches
  } beat_t;

  beat_t beats[$];
  longint stall_cycles;
  longint closes_sent[$];  // acceptance cycles of window-closing beats, kept by the scoreboard

  bit port_closes;  // what the testbench knows of the beat at the port
  int port_tag;

  always @(negedge clk) begin
    s_axis_tvalid = rst_n && beats.size() > 0 && beats[0].not_before <= cycle;
    s_axis_tdata  = beats.size() > 0 ? beats[0].data : '0;
    s_axis_tlast  = beats.size() > 0 ? beats[0].last : 1'b0;
    port_closes   = beats.size() > 0 && beats[0].closes;
    port_tag      = beats.size() > 0 ? beats[0].tag : 0;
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
          b0.tag = 0;
          b1.data = {16'(k), 16'(c), 16'(w), 16'(k * 7)};
          b1.last = 1'b1;
          b1.not_before = b0.not_before;
          b1.closes = k == 7 && c == last_cav;
          b1.tag = 0;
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
      b0.tag = 0;
      b1.data = {16'(samples[i].seq), 48'(samples[i].cav)};
      b1.last = 1'b1;
      b1.not_before = samples[i].at;
      b1.closes = 1'b0;
      b1.tag = 0;
      beats.push_back(b0);
      beats.push_back(b1);
    end
  endtask

  // STREAM REFERENCE
  // Input slice, stall bound, framing, sequence checks, window buffers, stall
  // and stale timers, stepped once per cycle from the rules of the
  // specification. What the block registers in one cycle is compared in the
  // next. The timers hold the number of advancing cycles since their start
  // event.
  typedef struct {
    bit        sync;
    bit [15:0] next;
    int        idle;
    int        completion;
    bit        clean;
    bit        done;
  } ref_cav_t;

  ref_cav_t ref_cav[N_CAV];
  int ref_frame_state;  // 0 beat 0, 1 beat 1, 2 dropping
  bit [15:0] ref_b0_seq;
  int ref_b0_cav;
  bit ref_b0_bad;
  bit ref_open;
  bit [12:0] ref_open_win;
  int ref_skew;
  bit ref_trig_seen;
  bit [12:0] ref_trig_win;
  bit ref_held[2];
  bit [12:0] ref_held_win[2];
  int ref_triggered[$];  // slots of triggered windows, oldest first
  logic [N_CAV-1:0] ref_en_prev;
  logic [N_CAV-1:0] want_gap;
  logic [N_CAV-1:0] want_order;
  logic [N_CAV-1:0] want_stale;
  logic [N_CAV-1:0] want_valid;
  bit want_frame;
  bit want_trig;
  bit want_slot;
  bit ref_stall;  // the cycle just stepped was a stall cycle
  beat_t ref_slice[$];  // beats in the input slice, the output first
  int ref_stall_run;  // consecutive stall cycles, restarted by the bound
  int ref_stall_max;
  longint ref_stall_start;  // first cycle of the latest run of stall cycles
  longint ref_bound_cycles[$];
  int ref_bound_faults;
  int ref_skew_at_bound;  // skew declarations that fell in a bound cycle
  bit want_recover;

  // Events counted over the whole run, and per case where a case clears them
  int ref_idle_faults;
  int ref_completion_faults;
  int ref_skew_faults;
  int ref_skew_in_stall;  // skew declarations in stall cycles
  int ref_held_at_limit;  // stall cycles that held a timer back from its limit
  int ref_order_faults;
  int ref_gap_faults;
  int ref_stream_stale;  // declarations while beats were still queued
  logic [N_CAV-1:0] ref_stream_stale_mask;

  task automatic ref_reset();
    foreach (ref_cav[c]) begin
      ref_cav[c].sync = 0;
      ref_cav[c].next = '0;
      ref_cav[c].idle = 0;
      ref_cav[c].completion = 0;
      ref_cav[c].clean = 0;
      ref_cav[c].done = 0;
    end
    ref_frame_state = 0;
    ref_b0_seq = '0;
    ref_b0_cav = 0;
    ref_b0_bad = 0;
    ref_open = 0;
    ref_open_win = '0;
    ref_skew = 0;
    ref_trig_seen = 0;
    ref_trig_win = '0;
    ref_held = '{0, 0};
    ref_held_win = '{'0, '0};
    ref_triggered.delete();
    ref_en_prev = '0;
    want_gap = '0;
    want_order = '0;
    want_stale = '0;
    want_valid = '0;
    want_frame = 0;
    want_trig = 0;
    want_slot = 0;
    ref_stall = 0;
    ref_slice.delete();
    ref_stall_run = 0;
    want_recover  = 0;
  endtask

  task automatic ref_compare();
    if (ing_flt_gap !== want_gap || ing_flt_order !== want_order || ing_flt_stale !== want_stale ||
        ing_flt_frame !== want_frame)
      $fatal(
          1,
          "cycle %0d: faults gap %b order %b stale %b frame %b, expected %b %b %b %b",
          cycle,
          ing_flt_gap,
          ing_flt_order,
          ing_flt_stale,
          ing_flt_frame,
          want_gap,
          want_order,
          want_stale,
          want_frame
      );
    if (ing_trig !== want_trig)
      $fatal(1, "cycle %0d: trigger %b, expected %b", cycle, ing_trig, want_trig);
    if (ing_recover !== want_recover)
      $fatal(1, "cycle %0d: recovery %b, expected %b", cycle, ing_recover, want_recover);
    if (want_trig && (ing_trig_slot !== want_slot || ing_trig_valid !== want_valid))
      $fatal(
          1,
          "cycle %0d: trigger slot %b valid %b, expected %b %b",
          cycle,
          ing_trig_slot,
          ing_trig_valid,
          want_slot,
          want_valid
      );
  endtask

  task automatic ref_step();
    beat_t             head;
    bit                head_valid;
    bit                bound;
    bit                take;
    logic  [     15:0] bus_seq;
    int                bus_cav;
    logic  [     12:0] bus_win;
    bit                stall;
    bit                commit;
    int                cav;
    logic  [     15:0] seq;
    logic  [     15:0] seq_next;
    logic  [     15:0] ahead;
    bit                was_sync;
    bit                gap;
    bit                order;
    bit                fault;
    bit                inwin;
    bit                first;
    bit                last;
    bit                opening;
    bit                open_pre;
    logic  [     12:0] open_win_pre;
    bit                trig;
    bit                any_sync;
    logic  [N_CAV-1:0] sync_after;
    logic  [N_CAV-1:0] expect_after;
    logic  [N_CAV-1:0] done_next;
    logic  [N_CAV-1:0] touch;

    ref_compare();

    // Input slice
    if (s_axis_tready !== (ref_slice.size() < 2))
      $fatal(
          1,
          "cycle %0d: s_axis_tready %b with %0d beats in the slice",
          cycle,
          s_axis_tready,
          ref_slice.size()
      );
    head_valid = ref_slice.size() > 0;
    head = head_valid ? ref_slice[0] : '{default: 0};

    // Stall rule and stall bound
    bus_seq = head.data[63:48];
    bus_cav = int'(head.data[47:40]);
    bus_win = bus_seq[15:3];
    stall = head_valid && ref_frame_state == 0 && bus_seq[2:0] == 3'd7 && ref_held[bus_win[0]] &&
        ref_held_win[bus_win[0]] != bus_win;
    ref_stall = stall;
    take = head_valid && !stall;

    ref_stall_run = stall ? ref_stall_run + 1 : 0;
    if (ref_stall_run == 1) ref_stall_start = cycle;
    if (ref_stall_run > ref_stall_max) ref_stall_max = ref_stall_run;
    bound = ref_stall_run == STALL_LIMIT;
    if (bound) begin
      ref_stall_run = 0;
      ref_bound_cycles.push_back(cycle);
    end

    // Watched beats and framing
    if (head_valid && head.tag != 0) begin
      if (!tag_seen.exists(head.tag)) begin
        tag_seen[head.tag]   = cycle;
        tag_waited[head.tag] = 0;
      end
      if (take) tag_accepted[head.tag] = cycle;
      else tag_waited[head.tag]++;
    end
    if (take && head.closes) begin
      closes_sent.push_back(cycle);
      open_refs.push_back(cycle);
      open_late.push_back(0);
    end

    want_frame = 0;
    commit = 0;
    if (take) begin
      case (ref_frame_state)
        0:
        if (head.last) begin
          want_frame = 1;
        end else begin
          ref_b0_seq = bus_seq;
          ref_b0_cav = bus_cav;
          ref_b0_bad = bus_cav >= N_CAV;
          want_frame = ref_b0_bad;
          ref_frame_state = 1;
        end
        1:
        if (head.last) begin
          ref_frame_state = 0;
          commit = !ref_b0_bad && cav_en[ref_b0_cav];
        end else begin
          want_frame = 1;
          ref_frame_state = 2;
        end
        default: if (head.last) ref_frame_state = 0;
      endcase
    end
    cav = ref_b0_cav;
    seq = ref_b0_seq;
    seq_next = seq + 16'd1;

    // Timers and stale declarations
    if (ref_open) ref_skew++;
    for (int c = 0; c < N_CAV; c++) begin
      bit idle_due;
      bit completion_due;
      bit skew_due;
      if (!stall) begin
        ref_cav[c].idle++;
        ref_cav[c].completion++;
      end
      idle_due = ref_cav[c].next[2:0] != 3'd0 && ref_cav[c].idle >= int'(stale_limit);
      completion_due = ref_cav[c].completion >= TICK + int'(skew_limit);
      skew_due = ref_open && ref_cav[c].next[15:3] == ref_open_win && ref_skew >= int'(skew_limit);
      want_stale[c] = cav_en[c] &&
          (bound || (ref_cav[c].sync && !(commit && cav == c) &&
                     ((!stall && (idle_due || completion_due)) || skew_due)));
      if (stall && cav_en[c] && ref_cav[c].sync &&
          ((ref_cav[c].next[2:0] != 3'd0 && ref_cav[c].idle + 1 >= int'(stale_limit)) ||
           ref_cav[c].completion + 1 >= TICK + int'(skew_limit)))
        ref_held_at_limit++;
      if (want_stale[c] && bound) begin
        ref_bound_faults++;
        if (skew_due && ref_cav[c].sync) ref_skew_at_bound++;
      end else if (want_stale[c]) begin
        if (skew_due) ref_skew_faults++;
        else if (idle_due) ref_idle_faults++;
        else ref_completion_faults++;
        if (skew_due && stall) ref_skew_in_stall++;
        if (beats.size() > 0 || ref_slice.size() > 0) begin
          ref_stream_stale++;
          ref_stream_stale_mask[c] = 1;
        end
      end
    end

    // Sample checks
    gap = 0;
    order = 0;
    fault = 0;
    inwin = 0;
    first = 0;
    last = 0;
    was_sync = 0;
    if (commit) begin
      was_sync = ref_cav[cav].sync;
      ahead = seq - ref_cav[cav].next;
      gap = was_sync && ahead != 0 && ahead < 16'd32768;
      order = was_sync && ahead >= 16'd32768;
      if (was_sync && ahead == 0 && seq[2:0] == 3'd7) begin
        if (ref_open) order = seq[15:3] != ref_open_win;
        else order = ref_trig_seen && 13'(ref_trig_win - seq[15:3]) < 13'd4096;
      end
      fault = gap || order;
      inwin = !fault && (was_sync || seq[2:0] == 3'd0);
      first = inwin && seq[2:0] == 3'd0;
      last  = inwin && seq[2:0] == 3'd7;
    end
    want_gap   = '0;
    want_order = '0;
    if (commit && gap) begin
      want_gap[cav] = 1;
      ref_gap_faults++;
    end
    if (commit && order) begin
      want_order[cav] = 1;
      ref_order_faults++;
    end

    // Open window and trigger
    opening = commit && last && !ref_open;
    open_pre = ref_open || opening;
    open_win_pre = ref_open ? ref_open_win : seq[15:3];
    for (int c = 0; c < N_CAV; c++) begin
      bit this_cav;
      logic [12:0] next_win;
      this_cav = commit && cav == c;
      touch[c] = cav_en[c] && !ref_en_prev[c];
      sync_after[c] = cav_en[c] && !want_stale[c] && (this_cav ? inwin : ref_cav[c].sync);
      next_win = this_cav ? seq_next[15:3] : ref_cav[c].next[15:3];
      expect_after[c] = open_pre && sync_after[c] && next_win == open_win_pre;
      if (this_cav && last) done_next[c] = ref_cav[c].clean && !touch[c];
      else done_next[c] = ref_cav[c].done && !touch[c] && !want_stale[c] && !(this_cav && fault);
    end
    trig = open_pre && expect_after == '0 && !bound;

    // State updates
    any_sync = 0;
    for (int c = 0; c < N_CAV; c++) if (cav_en[c] && ref_cav[c].sync) any_sync = 1;
    for (int c = 0; c < N_CAV; c++) begin
      bit this_cav;
      this_cav = commit && cav == c;
      ref_cav[c].sync = sync_after[c];
      if (this_cav) begin
        ref_cav[c].next = seq_next;
        ref_cav[c].idle = 0;
        if (last || (inwin && !was_sync)) ref_cav[c].completion = 0;
      end
      if (this_cav && first) ref_cav[c].clean = !touch[c];
      else if (touch[c]) ref_cav[c].clean = 0;
      ref_cav[c].done = done_next[c] && !trig;
    end
    if (feat_release && ref_triggered.size() > 0) ref_held[ref_triggered.pop_front()] = 0;
    if (opening) begin
      ref_held[seq[3]] = 1;
      ref_held_win[seq[3]] = seq[15:3];
      ref_open_win = seq[15:3];
      ref_skew = 0;
    end
    if (trig) begin
      ref_trig_seen = 1;
      ref_trig_win  = open_win_pre;
      ref_triggered.push_back(int'(open_win_pre[0]));
    end else if (!any_sync) begin
      ref_trig_seen = 0;
    end
    if (bound) begin
      ref_held = '{0, 0};
      ref_triggered.delete();
      ref_trig_seen = 0;
    end
    ref_open = open_pre && !trig && !bound;
    ref_en_prev = cav_en;
    want_trig = trig;
    want_slot = open_win_pre[0];
    want_valid = done_next;
    want_recover = bound;

    // Slice contents for the next cycle
    if (take) void'(ref_slice.pop_front());
    if (s_axis_tvalid && s_axis_tready) begin
      beat_t b;
      b.data = s_axis_tdata;
      b.last = s_axis_tlast;
      b.not_before = 0;
      b.closes = port_closes;
      b.tag = port_tag;
      ref_slice.push_back(b);
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) ref_reset();
    else ref_step();
  end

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
    b0.tag = 0;
    b1.data = '0;
    b1.last = 1'b1;
    b1.not_before = 0;
    b1.closes = 1'b0;
    b1.tag = 0;
    beats.push_back(b0);
    beats.push_back(b1);
    send_windows(14, 2, 8'h01, 0);
    foreach (beats[i])
      if (beats[i].data[63:48] == 16'(14 * 8 + 7) && !beats[i].last) beats[i].tag = 1;
    clear_case();
    released = -1;
    guard = 0;
    while (beats.size() > 0 || starts != triggers || guard < 3000) begin
      @(posedge clk);
      if (feat_release && released < 0) released = cycle;
      guard++;
      if (guard > 100000) $fatal(1, "parity stall: stream never drained");
    end
    stalled  = tag_waited.exists(1) && tag_waited[1] > 0;
    accepted = tag_accepted.exists(1) ? tag_accepted[1] : -1;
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

  // A trigger dropped from the queue raises its miss in the cycle after the
  // first cycle without it. The queue is voted, so the drop takes upsets of
  // two copies of the entry's valid bit, its top bit.
  task automatic run_dropped_trigger();
    longint ref_cycle;
    longint drop_cycle;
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
    if (!u_seq.sq_queue1_q) $fatal(1, "dropped trigger: the third trigger is not waiting second");
    u_seq.u_queue1.u_copy_a.tb_upset($bits(u_seq.u_queue1.u_copy_a.state_q) - 1);
    u_seq.u_queue1.u_copy_b.tb_upset($bits(u_seq.u_queue1.u_copy_b.state_q) - 1);
    drop_cycle = cycle;
    ref_cycle = closes_sent[2];
    guard = 0;
    while (cycle < ref_cycle + 3000) begin
      @(posedge clk);
      if (sq_deadline_miss) miss_cycles.push_back(cycle);
    end
    if (miss_cycles.size() != 1 || miss_cycles[0] != drop_cycle + 1)
      $fatal(
          1,
          "dropped trigger: %0d misses, first in cycle %0d, expected one in cycle %0d",
          miss_cycles.size(),
          miss_cycles.size() > 0 ? miss_cycles[0] : -1,
          drop_cycle + 1
      );
    deadline = 16'd784;
    $display("dropped trigger: one miss in the cycle after the drop");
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

      if (feat_release && !release_injected && cycle - start_cycle > RELEASE_BOUND)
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

  // WATCHED BEATS
  // First cycle at the slice output, cycles waited there and cycle accepted,
  // by tag, as the reference steps them.
  longint             tag_seen      [int];
  longint             tag_waited    [int];
  longint             tag_accepted  [int];
  longint             stale_cycles  [$];  // cycles of stale declarations seen at the outputs
  logic   [N_CAV-1:0] stale_masks   [$];
  longint             frame_cycles  [$];  // cycles of framing faults
  longint             recover_cycles[$];  // cycles of recovery pulses
  longint             ready_low     [$];  // cycles of ready low at the port

  always @(posedge clk) begin
    if (rst_n && ing_flt_stale != '0) begin
      stale_cycles.push_back(cycle - 1);
      stale_masks.push_back(ing_flt_stale);
    end
    if (rst_n && ing_flt_frame) frame_cycles.push_back(cycle - 1);
    if (rst_n && ing_recover) recover_cycles.push_back(cycle);
    if (rst_n && !s_axis_tready) ready_low.push_back(cycle);
  end

  localparam longint NEVER = 64'h7FFF_FFFF_FFFF_FFFF;

  // Presents the queued beat tagged tag from cycle at on.
  task automatic release_tag(int tag, longint at);
    foreach (beats[i]) if (beats[i].tag == tag) beats[i].not_before = at;
  endtask

  task automatic add_beat(logic [63:0] data, logic last, longint at, int tag);
    beat_t b;
    b.data = data;
    b.last = last;
    b.not_before = at;
    b.closes = 1'b0;
    b.tag = tag;
    beats.push_back(b);
  endtask

  // Both beats of a sample, the tag on beat 0 and tag + 1 on beat 1
  task automatic add_sample(int cav, logic [15:0] seq, longint at, int tag);
    add_beat({seq, 8'(cav), 8'h00, 32'(seq)}, 1'b0, at, tag);
    add_beat({seq, 16'(cav), 32'(at)}, 1'b1, at, tag == 0 ? 0 : tag + 1);
  endtask

  task automatic clear_case();
    tag_seen.delete();
    tag_waited.delete();
    tag_accepted.delete();
    stale_cycles.delete();
    stale_masks.delete();
    frame_cycles.delete();
    recover_cycles.delete();
    ready_low.delete();
    ref_stall_start = -1;
    ref_stall_max   = 0;
    ref_bound_cycles.delete();
    ref_bound_faults = 0;
    ref_skew_at_bound = 0;
    ref_stream_stale = 0;
    ref_stream_stale_mask = '0;
    ref_order_faults = 0;
    ref_gap_faults = 0;
    ref_skew_in_stall = 0;
    ref_held_at_limit = 0;
  endtask

  task automatic wait_tag(int tag, string what);
    int guard;
    guard = 0;
    while (!tag_accepted.exists(
        tag
    )) begin
      @(negedge clk);
      guard++;
      if (guard > 100000) $fatal(1, "%s: watched beat %0d never accepted", what, tag);
    end
  endtask

  // A closing beat 0 whose sequence number has bit 4 flipped reads as window
  // 8 and waits for the buffer of window 10, with the closing beats of the
  // cavities after it queued behind it. Only the skew timer can release
  // window 10, so it must run through the stall.
  task automatic run_corrupt_close();
    longint start;
    do_reset();
    clear_case();
    cav_en = '1;
    stale_limit = 16'd400;
    skew_limit = 16'd192;
    start = cycle + 4;
    for (int w = 9; w < 13; w++) begin
      for (int k = 0; k < 8; k++) begin
        for (int c = 0; c < N_CAV; c++) begin
          logic [15:0] seq;
          longint at;
          seq = 16'(w * 8 + k);
          at  = start + longint'((w - 9) * 8 + k) * SAMPLE_GAP;
          if (w == 10 && k == 7 && c == 3) add_sample(c, seq ^ 16'h0010, at, 1);
          else add_sample(c, seq, at, 0);
        end
      end
    end
    wait_drained(200000);
    if (tag_waited[1] == 0) $fatal(1, "corrupt close: the corrupt closing beat never waited");
    if (ref_stream_stale_mask != 8'hF8 || ref_stream_stale != 5 || ref_skew_in_stall != 5)
      $fatal(
          1,
          "corrupt close: %0d stale faults (mask %b, %0d in stall cycles), expected cavities 3 to 7 by the skew timer in a stall"
              ,
          ref_stream_stale,
          ref_stream_stale_mask,
          ref_skew_in_stall
      );
    if (triggers != 4 || starts != 4)
      $fatal(1, "corrupt close: %0d triggers and %0d evaluations, expected 4", triggers, starts);
    $display("corrupt close: beat waited %0d cycles, skew declared cavities 3 to 7 in the stall",
             tag_waited[1]);
  endtask

  // Full rate with cavity 5 silent after sample 86. Window 10 stays open for
  // cavity 5 while the closing beat 0 of window 11 waits for the buffer of
  // window 9. The skew timer closes window 10 during that stall, so the
  // closing samples of window 11 find no other window open.
  task automatic run_dead_cavity();
    do_reset();
    clear_case();
    cav_en = '1;
    stale_limit = 16'd400;
    skew_limit = 16'd192;
    for (int seq = 8 * 8; seq < 13 * 8; seq++)
      for (int c = 0; c < N_CAV; c++)
        if (!(c == 5 && seq > 86))
          add_sample(c, 16'(seq), 0, (c == 0 && seq == 11 * 8 + 7) ? 1 : 0);
    wait_drained(200000);
    if (tag_waited[1] == 0) $fatal(1, "dead cavity: the closing beat 0 of window 11 never waited");
    if (ref_order_faults != 0 || ref_gap_faults != 0)
      $fatal(
          1,
          "dead cavity: %0d order and %0d gap faults, expected none",
          ref_order_faults,
          ref_gap_faults
      );
    if (ref_stream_stale != 1 || ref_stream_stale_mask != 8'h20 || ref_skew_in_stall != 1)
      $fatal(
          1,
          "dead cavity: %0d stale faults (mask %b, %0d in stall cycles), expected cavity 5 alone, in a stall"
              ,
          ref_stream_stale,
          ref_stream_stale_mask,
          ref_skew_in_stall
      );
    if (triggers != 5 || starts != 5)
      $fatal(1, "dead cavity: %0d triggers and %0d evaluations, expected 5", triggers, starts);
    $display("dead cavity: cavity 5 stale by the skew timer in a stall, no order fault");
  endtask

  // One cavity at full rate, windows 10 and 11 held. The closing beat 0 of
  // window 12 is held back until gap cycles after sample 94 was accepted, so
  // that it stalls from there. With STALE_LIMIT at gap the idle count reaches
  // the limit exactly as the stall starts, and the declaration waits for the
  // first advancing cycle, which is the one that accepts the beat. With
  // STALE_LIMIT at gap - 1 it falls in the cycle before the stall.
  task automatic run_idle_at_stall(int limit_less);
    localparam int GAP = 40;
    longint t6;
    longint want;
    do_reset();
    clear_case();
    cav_en = 8'h01;
    stale_limit = 16'hFFFF;
    skew_limit = 16'd192;
    for (int seq = 10 * 8; seq < 12 * 8 + 7; seq++)
      add_sample(0, 16'(seq), 0, seq == 12 * 8 + 6 ? 1 : 0);
    add_sample(0, 16'(12 * 8 + 7), NEVER, 3);
    wait_tag(2, "idle at stall");
    t6 = tag_accepted[2];
    release_tag(3, t6 + GAP - 1);
    release_tag(4, t6 + GAP - 1);
    stale_limit = 16'(GAP - limit_less);
    wait_tag(3, "idle at stall");
    repeat (4) @(negedge clk);
    if (tag_seen[3] != t6 + GAP || tag_waited[3] == 0)
      $fatal(
          1,
          "idle at stall: beat presented in cycle %0d, expected %0d, and waited %0d cycles",
          tag_seen[3],
          t6 + GAP,
          tag_waited[3]
      );
    want = limit_less != 0 ? t6 + GAP - 1 : tag_accepted[3];
    if (stale_cycles.size() != 1 || stale_cycles[0] != want)
      $fatal(
          1,
          "idle at stall, limit %0d: %0d declarations, first in cycle %0d, expected one in cycle %0d"
              ,
          stale_limit,
          stale_cycles.size(),
          stale_cycles.size() > 0 ? stale_cycles[0] : -1,
          want
      );
    stale_limit = 16'hFFFF;
    wait_drained(200000);
    $display("idle at stall, limit %0d: declared in cycle %0d, the stall ran from %0d to %0d",
             GAP - limit_less, want, tag_seen[3], tag_accepted[3]);
  endtask

  // A lower STALE_LIMIT is in effect from the cycle after the write, and a
  // timer already above it declares there, or in the first advancing cycle
  // when that cycle is a stall.
  task automatic run_limit_write();
    longint write_cycle;
    // no stall
    do_reset();
    clear_case();
    cav_en = 8'h01;
    stale_limit = 16'd1000;
    skew_limit = 16'd192;
    for (int seq = 10 * 8; seq < 10 * 8 + 4; seq++) add_sample(0, 16'(seq), 0, 0);
    while (beats.size() > 0) @(negedge clk);
    repeat (300) @(negedge clk);
    stale_limit = 16'd100;
    write_cycle = cycle;
    repeat (4) @(negedge clk);
    if (stale_cycles.size() != 1 || stale_cycles[0] != write_cycle)
      $fatal(
          1,
          "limit write: %0d declarations, first in cycle %0d, expected one in cycle %0d",
          stale_cycles.size(),
          stale_cycles.size() > 0 ? stale_cycles[0] : -1,
          write_cycle
      );

    // during a stall, with the idle count at 39 when it starts
    do_reset();
    clear_case();
    cav_en = 8'h01;
    stale_limit = 16'hFFFF;
    for (int seq = 10 * 8; seq < 12 * 8 + 7; seq++)
      add_sample(0, 16'(seq), 0, seq == 12 * 8 + 6 ? 1 : 0);
    add_sample(0, 16'(12 * 8 + 7), NEVER, 3);
    wait_tag(2, "limit write");
    release_tag(3, tag_accepted[2] + 40);
    release_tag(4, tag_accepted[2] + 40);
    while (!tag_seen.exists(3)) @(negedge clk);
    repeat (100) @(negedge clk);
    if (tag_accepted.exists(3)) $fatal(1, "limit write: the stall ended too early for the case");
    stale_limit = 16'd5;
    wait_tag(3, "limit write");
    repeat (4) @(negedge clk);
    if (stale_cycles.size() != 1 || stale_cycles[0] != tag_accepted[3])
      $fatal(
          1,
          "limit write in a stall: %0d declarations, first in cycle %0d, expected one in cycle %0d",
          stale_cycles.size(),
          stale_cycles.size() > 0 ? stale_cycles[0] : -1,
          tag_accepted[3]
      );
    stale_limit = 16'hFFFF;
    wait_drained(200000);
    $display("limit write: declared in the first cycle of the new limit, or after the stall");
  endtask

  // A beat 0 with TLAST set and seq[2:0] = 7 waits for its parity buffer and
  // raises its framing fault when accepted. A beat of the same look that is
  // dropped after a beat 1 without TLAST does not wait.
  task automatic run_misframed_close();
    do_reset();
    clear_case();
    cav_en = 8'h01;
    stale_limit = 16'hFFFF;
    skew_limit = 16'd192;
    for (int seq = 10 * 8; seq < 12 * 8; seq++) add_sample(0, 16'(seq), 0, 0);
    // beat 0 of sample 96 with TLAST set
    add_beat({16'(12 * 8 + 7), 8'd0, 8'h00, 32'd0}, 1'b1, 0, 1);
    // beat 1 without TLAST, then a closing beat 0 look-alike, dropped
    add_beat({16'(12 * 8), 8'd0, 8'h00, 32'd0}, 1'b0, 0, 0);
    add_beat('0, 1'b0, 0, 0);
    add_beat({16'(13 * 8 + 7), 8'd0, 8'h00, 32'd0}, 1'b0, 0, 3);
    add_beat('0, 1'b1, 0, 0);
    wait_drained(200000);
    if (tag_waited[1] == 0) $fatal(1, "misframed close: the beat 0 with TLAST set never waited");
    if (tag_waited[3] != 0)
      $fatal(1, "misframed close: a dropped beat waited %0d cycles", tag_waited[3]);
    if (frame_cycles.size() != 2 || frame_cycles[0] != tag_accepted[1])
      $fatal(
          1,
          "misframed close: %0d framing faults, first in cycle %0d, expected two, the first in cycle %0d"
              ,
          frame_cycles.size(),
          frame_cycles.size() > 0 ? frame_cycles[0] : -1,
          tag_accepted[1]
      );
    $display("misframed close: the TLAST beat 0 waited %0d cycles, the dropped beat none",
             tag_waited[1]);
  endtask

  // CLOSING AN OLDER WINDOW
  // Cavities 0, 2 and 3 run paced windows from first on. Cavity 1 runs
  // samples of its own numbering, each placed at an instant of the others'
  // stream, half a window out of step with them.
  int lag_order[N_CAV];
  int lag_other_faults;
  longint lag_order_cycle;  // cycle of the latest order fault

  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < N_CAV; c++) if (ing_flt_order[c]) lag_order[c]++;
      lag_other_faults += $countones(ing_flt_gap | ing_flt_stale) + int'(ing_flt_frame);
      if (ing_flt_order != '0) lag_order_cycle = cycle - 1;
    end
  end

  task automatic lag_start(logic [N_CAV-1:0] enable);
    do_reset();
    clear_case();
    cav_en = enable;
    stale_limit = 16'hFFFF;
    skew_limit = 16'hFFFF;
    trig_masks.delete();
    foreach (lag_order[c]) lag_order[c] = 0;
    lag_other_faults = 0;
    lag_order_cycle  = -1;
  endtask

  // Windows first to first + count - 1 of cavities 0, 2 and 3, and the
  // samples of cavity 1 in lagged, which are sent at the instants from
  // lag_slot on. Instant n is the others' sample n counted from first.
  task automatic lag_send(int first, int count, int lagged[$], int lag_slot[$]);
    sample_t samples[$];
    longint  start;
    start = cycle + 4;
    for (int n = 0; n < count * 8; n++) begin
      for (int c = 0; c < 4; c++) begin
        sample_t smp;
        if (c == 1) continue;
        smp.cav = c;
        smp.seq = first * 8 + n;
        smp.at  = start + longint'(n) * SAMPLE_GAP + c;
        samples.push_back(smp);
      end
    end
    foreach (lagged[i]) begin
      sample_t smp;
      smp.cav = 1;
      smp.seq = lagged[i];
      smp.at  = start + longint'(lag_slot[i]) * SAMPLE_GAP + 1;
      samples.push_back(smp);
    end
    samples.sort() with (item.at);
    foreach (samples[i]) add_sample(samples[i].cav, 16'(samples[i].seq), samples[i].at, 0);
  endtask

  task automatic lag_expect(string name, int want_triggers, int want_lag_faults, int want_other,
                            int want_mask[$]);
    if (triggers != want_triggers || starts != want_triggers)
      $fatal(
          1,
          "%s: %0d triggers and %0d evaluations, expected %0d",
          name,
          triggers,
          starts,
          want_triggers
      );
    if (lag_order[1] != want_lag_faults)
      $fatal(
          1, "%s: cavity 1 took %0d order faults, expected %0d", name, lag_order[1], want_lag_faults
      );
    if (lag_order[0] != 0 || lag_order[2] != 0 || lag_order[3] != 0 ||
        lag_other_faults != want_other)
      $fatal(
          1,
          "%s: order faults %0d %0d %0d on cavities 0, 2 and 3 and %0d other faults, expected %0d",
          name,
          lag_order[0],
          lag_order[2],
          lag_order[3],
          lag_other_faults,
          want_other
      );
    expect_list({name, ", trigger masks"}, trig_masks, want_mask);
  endtask

  // Cavity 1 closes window first while no window is open and first + 2 has
  // triggered last, so two windows behind. After its fault it pauses for one
  // window and closes first + 1 three windows behind. Both closing samples
  // are order faults, and every window of the others triggers with them
  // valid.
  task automatic run_lagging_source(int first);
    int lagged[$];
    int lag_slot[$];
    int want_mask[$];
    string name;
    name = $sformatf("lagging source from window %0d", first);
    lag_start(8'h0F);
    for (int k = 0; k < 16; k++) begin
      lagged.push_back(first * 8 + k);
      lag_slot.push_back(k < 8 ? 20 + k : 28 + k);
    end
    lag_send(first, 7, lagged, lag_slot);
    wait_drained(200000);
    want_mask = '{13, 13, 13, 13, 13, 13, 13};
    lag_expect(name, 7, 2, 0, want_mask);
    $display("%s: cavity 1 faulted two and three windows behind, the others triggered", name);
  endtask

  // Cavity 1 closes the window lag windows behind the last triggered one
  // while no window is open. Up to 4095 behind it is an order fault, and the
  // others run two more windows. At 4096 it opens a new window that
  // triggers at once with cavity 1 valid, and the others have stopped.
  task automatic run_lag_limit(int lag);
    int lagged[$];
    int lag_slot[$];
    int want_mask[$];
    int behind;
    string name;
    name   = $sformatf("closing %0d windows behind", lag);
    behind = lag < 4096;
    lag_start(8'h0F);
    for (int k = 0; k < 8; k++) begin
      lagged.push_back(((12 - lag) & 8191) * 8 + k);
      lag_slot.push_back(20 + k);
    end
    lag_send(10, behind ? 5 : 3, lagged, lag_slot);
    wait_drained(200000);
    if (behind) begin
      want_mask = '{13, 13, 13, 13, 13};
      lag_expect(name, 5, 1, 0, want_mask);
    end else begin
      want_mask = '{13, 13, 13, 2};
      lag_expect(name, 4, 0, 0, want_mask);
    end
    if (behind) $display("%s: order fault", name);
    else $display("%s: opened and triggered a window", name);
  endtask

  // Windows 10 to 12 trigger, then the stream stops and cavities 0, 2 and 3
  // fault stale by the completion timer. With no enabled cavity
  // synchronized the last triggered window is forgotten, so cavity 1,
  // resuming two windows behind it, opens window 10. Cavity 1 faults stale
  // in turn after its window.
  task automatic run_lag_after_outage();
    int lagged[$];
    int lag_slot[$];
    int want_mask[$];
    string name;
    name = "closing two windows behind after an outage";
    lag_start(8'h0F);
    stale_limit = 16'd400;
    skew_limit  = 16'd192;
    for (int k = 0; k < 8; k++) begin
      lagged.push_back(10 * 8 + k);
      lag_slot.push_back(40 + k);
    end
    lag_send(10, 3, lagged, lag_slot);
    wait_drained(200000);
    want_mask = '{13, 13, 13, 2};
    lag_expect(name, 4, 0, 4, want_mask);
    $display("%s: opened and triggered a window", name);
  endtask

  // Cavity 5 joins in window 10 and falls silent after sample 86, so only
  // the skew timer releases window 10. Cavity 0's closing sample of window
  // 11 is accepted in the cycle of that declaration. Window 10 still counts
  // as open for it, so it is an order fault, and it voids cavity 0's
  // window 10, which triggers in the same cycle.
  task automatic run_close_at_release();
    int want_mask[$];
    longint start;
    longint opened;
    string name;
    name = "closing in the cycle of a skew release";
    lag_start(8'h21);
    skew_limit = 16'd1300;
    start = cycle + 4;
    for (int seq = 9 * 8; seq < 12 * 8; seq++) begin
      longint at;
      at = start + longint'(seq - 9 * 8) * SAMPLE_GAP;
      if (seq == 10 * 8 + 7) add_sample(0, 16'(seq), at, 1);
      else if (seq == 11 * 8 + 7) add_sample(0, 16'(seq), NEVER, 3);
      else add_sample(0, 16'(seq), at, 0);
      if (seq >= 10 * 8 && seq <= 86) add_sample(5, 16'(seq), at + 5, 0);
    end
    wait_tag(2, name);
    opened = tag_accepted[2];
    release_tag(3, opened + 1298);
    release_tag(4, opened + 1298);
    wait_drained(200000);
    if (tag_accepted[4] != opened + 1300)
      $fatal(
          1,
          "%s: closing sample accepted in cycle %0d, aimed at %0d",
          name,
          tag_accepted[4],
          opened + 1300
      );
    if (stale_cycles.size() != 1 || stale_cycles[0] != opened + 1300 || lag_order[0] != 1 ||
        lag_order_cycle != opened + 1300)
      $fatal(
          1,
          "%s: %0d stale declarations, order faults %0d in cycle %0d, expected one each in cycle %0d"
              ,
          name,
          stale_cycles.size(),
          lag_order[0],
          lag_order_cycle,
          opened + 1300
      );
    want_mask = '{1, 0};
    if (triggers != 2 || starts != 2)
      $fatal(1, "%s: %0d triggers and %0d evaluations, expected 2", name, triggers, starts);
    expect_list({name, ", trigger masks"}, trig_masks, want_mask);
    $display("%s: order fault and stale declaration in cycle %0d", name, opened + 1300);
  endtask

  // STALL BOUND
  // Cavities 0 and 1 at full rate, with the releases of windows 10 and 11 lost,
  // so cavity 0's closing beat 0 of window 12 waits for good from cycle S.
  // Two releases are injected at offset and offset + 1 from S, or none when
  // offset is negative. A release in cycle S + k frees the beat in the next
  // cycle, so offsets of 4093 and 4094 end the stall two and one cycles short
  // of the bound, and 4095 and none reach it in cycle S + 4095. With skew set,
  // cavity 1 leaves window 11 open and SKEW_LIMIT is written so that its
  // declaration falls in the bound cycle. With lone set, beat 1 is held back
  // until after the recovery, so the beat waits alone with ready high.
  task automatic run_stall_bound(int offset, bit skew, bit lone);
    string name;
    longint stall_start;
    longint bound_cycle;
    longint opened;
    int want_triggers;
    int want_low;
    longint low_cycles[$];
    bit reached;
    name = lone ? "stall bound with a lone waiting beat" :
        skew ? "stall bound with a skew declaration in its cycle" :
        offset < 0 ? "stall bound without a release" :
        $sformatf("stall bound with the release %0d cycles into the stall", offset);
    do_reset();
    clear_case();
    cav_en = 8'h03;
    stale_limit = 16'hFFFF;
    skew_limit = 16'hFFFF;
    trig_masks.delete();
    releases_to_drop = skew ? 1 : 2;
    for (int seq = 10 * 8; seq < 15 * 8; seq++) begin
      for (int c = 0; c < 2; c++) begin
        if (skew && c == 1 && seq >= 11 * 8 + 7 && seq < 13 * 8) continue;
        if (c == 0 && seq == 12 * 8 + 7) begin
          add_beat({16'(seq), 8'(c), 8'h00, 32'(seq)}, 1'b0, 0, 3);
          add_beat({16'(seq), 16'(c), 32'(seq)}, 1'b1, lone ? NEVER : 0, 4);
        end else begin
          add_sample(c, 16'(seq), 0, (c == 0 && seq == 11 * 8 + 7) ? 1 : 0);
        end
      end
    end
    while (ref_stall_start < 0) @(negedge clk);
    stall_start = ref_stall_start;
    bound_cycle = stall_start + STALL_LIMIT - 1;
    if (tag_seen[3] != stall_start)
      $fatal(
          1,
          "%s: stall from cycle %0d, closing beat waiting from %0d",
          name,
          stall_start,
          tag_seen[3]
      );
    if (offset >= 0) begin
      release_inject.push_back(stall_start + offset);
      release_inject.push_back(stall_start + offset + 1);
    end
    if (skew) begin
      opened = tag_accepted[2];
      skew_limit = 16'(bound_cycle - opened);
    end
    if (lone) release_tag(4, bound_cycle + 20);
    wait_drained(200000);

    reached = offset < 0 || offset >= STALL_LIMIT - 1;
    if (reached) begin
      if (ref_bound_cycles.size() != 1 || ref_bound_cycles[0] != bound_cycle ||
          tag_accepted[3] != bound_cycle + 1)
        $fatal(
            1,
            "%s: %0d bound cycles, the first %0d, beat taken in %0d, expected one bound in cycle %0d"
                ,
            name,
            ref_bound_cycles.size(),
            ref_bound_cycles.size() > 0 ? ref_bound_cycles[0] : -1,
            tag_accepted[3],
            bound_cycle
        );
      if (stale_cycles.size() != 1 || stale_cycles[0] != bound_cycle || stale_masks[0] != 8'h03)
        $fatal(
            1,
            "%s: %0d stale declarations, the first in cycle %0d, expected one of mask 03 in cycle %0d"
                ,
            name,
            stale_cycles.size(),
            stale_cycles.size() > 0 ? stale_cycles[0] : -1,
            bound_cycle
        );
      if (recover_cycles.size() != 1 || recover_cycles[0] != bound_cycle + 1)
        $fatal(
            1,
            "%s: %0d recovery pulses, the first in cycle %0d, expected one in cycle %0d",
            name,
            recover_cycles.size(),
            recover_cycles.size() > 0 ? recover_cycles[0] : -1,
            bound_cycle + 1
        );
      if (skew && ref_skew_at_bound != 1)
        $fatal(
            1, "%s: %0d skew declarations in the bound cycle, expected 1", name, ref_skew_at_bound
        );
    end else begin
      if (ref_bound_cycles.size() != 0 || stale_cycles.size() != 0 || recover_cycles.size() != 0)
        $fatal(
            1,
            "%s: %0d bound cycles, %0d stale declarations and %0d recovery pulses, expected none",
            name,
            ref_bound_cycles.size(),
            stale_cycles.size(),
            recover_cycles.size()
        );
      if (ref_stall_max != offset + 1 || tag_accepted[3] != stall_start + offset + 1)
        $fatal(
            1,
            "%s: %0d stall cycles, beat taken in %0d, expected %0d and %0d",
            name,
            ref_stall_max,
            tag_accepted[3],
            offset + 1,
            stall_start + offset + 1
        );
    end

    // With the stream back to back beat 1 enters the skid entry in cycle S,
    // so ready is low from S + 1 until the beat leaves and high in the cycle
    // after. A lone beat leaves ready high throughout.
    low_cycles.delete();
    foreach (ready_low[i])
      if (ready_low[i] >= stall_start && ready_low[i] <= tag_accepted[3] + 1)
        low_cycles.push_back(ready_low[i]);
    want_low = lone ? 0 : int'(tag_accepted[3] - stall_start);
    if (low_cycles.size() != want_low ||
        (want_low > 0 && (low_cycles[0] != stall_start + 1 || low_cycles[$] != tag_accepted[3])))
      $fatal(
          1,
          "%s: ready low in %0d cycles from %0d to %0d, expected %0d from %0d to %0d",
          name,
          low_cycles.size(),
          low_cycles.size() > 0 ? low_cycles[0] : -1,
          low_cycles.size() > 0 ? low_cycles[$] : -1,
          want_low,
          stall_start + 1,
          tag_accepted[3]
      );

    // The bound drops window 12, and the cavities synchronize again on window 13.
    want_triggers = !reached ? 5 : skew ? 3 : 4;
    if (triggers != want_triggers || starts != want_triggers)
      $fatal(
          1,
          "%s: %0d triggers and %0d evaluations, expected %0d",
          name,
          triggers,
          starts,
          want_triggers
      );
    skew_limit = 16'hFFFF;
    $display("%s: %0d stall cycles, ready low in %0d of them, %0d bound cycles, %0d triggers",
             name, ref_stall_max, low_cycles.size(), ref_bound_cycles.size(), triggers);
  endtask

  // Random stream of four enabled cavities with bursts, pauses, silent
  // stretches, lost, repeated and corrupted samples, framing errors, samples
  // of disabled and absent cavities, and limit writes at random cycles,
  // checked cycle by cycle against the reference.
  task automatic run_random_stream(int instants);
    longint at;
    logic [15:0] seq;
    longint next_write;
    int silent_cav;
    int silent_left;
    do_reset();
    clear_case();
    ref_idle_faults = 0;
    ref_completion_faults = 0;
    ref_skew_faults = 0;
    cav_en = 8'h0F;
    stale_limit = 16'd300;
    skew_limit = 16'd150;
    at = cycle + 4;
    seq = 16'(16 * 8);
    silent_cav = 0;
    silent_left = 0;
    for (int n = 0; n < instants; n++) begin
      int pace;
      pace = $urandom_range(0, 99);
      if (pace < 60) at += 0;
      else if (pace < 95) at += SAMPLE_GAP;
      else if (pace < 99) at += $urandom_range(200, 400);
      else at += $urandom_range(1500, 2500);
      if (silent_left == 0 && $urandom_range(0, 199) == 0) begin
        silent_cav  = $urandom_range(0, 3);
        silent_left = $urandom_range(10, 40);
      end
      for (int c = 0; c < 6; c++) begin
        int kind;
        if (c >= 4 && $urandom_range(0, 19) != 0) continue;
        if (c == silent_cav && silent_left > 0) continue;
        kind = $urandom_range(0, 999);
        if (seq[2:0] == 3'd7 && kind < 40) add_sample(c, seq ^ 16'h0010, at, 0);
        else if (kind < 45) continue;
        else if (kind < 50) add_sample(c, seq - 16'd1, at, 0);
        else if (kind < 55) add_sample(c, seq ^ (16'd1 << $urandom_range(0, 5)), at, 0);
        else if (kind < 58) add_beat({seq, 8'(c), 8'h00, 32'd0}, 1'b1, at, 0);
        else if (kind < 61) begin
          add_beat({seq, 8'(c), 8'h00, 32'd0}, 1'b0, at, 0);
          add_beat('0, 1'b0, at, 0);
          add_beat({seq, 8'(c), 8'h00, 32'd0}, 1'b1, at, 0);
        end else if (kind < 64) add_sample(N_CAV + c, seq, at, 0);
        else add_sample(c, seq, at, 0);
      end
      if (silent_left > 0) silent_left--;
      seq++;
    end
    next_write = cycle + $urandom_range(20, 600);
    while (beats.size() > 0) begin
      @(negedge clk);
      if (cycle >= next_write) begin
        if ($urandom_range(0, 1) == 0) begin
          int pick;
          pick = $urandom_range(0, 19);
          if (pick < 2) stale_limit = 16'($urandom_range(0, 20));
          else if (pick < 5) stale_limit = 16'($urandom_range(20, 170));
          else stale_limit = 16'($urandom_range(170, 600));
        end else skew_limit = 16'($urandom_range(0, 300));
        next_write = cycle + $urandom_range(20, 600);
      end
    end
    wait_drained(2000000);
    $display(
        "random stream: %0d instants, %0d triggers, stale faults %0d idle, %0d completion, %0d skew (%0d in stall cycles), %0d order, %0d gap, %0d stall cycles that held a timer back from its limit",
        instants, triggers, ref_idle_faults, ref_completion_faults, ref_skew_faults,
        ref_skew_in_stall, ref_order_faults, ref_gap_faults, ref_held_at_limit);
    if (ref_idle_faults == 0 || ref_completion_faults == 0 || ref_skew_faults == 0 ||
        ref_skew_in_stall == 0 || ref_held_at_limit == 0)
      $fatal(
          1, "random stream: a kind of stale declaration or a held timer at its limit never came"
      );
  endtask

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
    starts = 0;
    max_seen = 0;
    releases_to_drop = 0;
    release_inject.delete();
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

    // Default limits: the stalls are longer than STALE_LIMIT, but the idle
    // and completion timers hold through them, so no window is lost and no
    // cavity faults stale while the stream runs. Once it stops, every cavity
    // faults stale by the completion timer.
    if (stale_faults != 0) $fatal(1, "%0d stale faults with the largest limits", stale_faults);
    clear_case();
    stale_limit = 16'd400;
    skew_limit  = 16'd192;
    run_phase("eight cavities at full rate, default limits", '1, 40, 0, 1);
    run_phase("one cavity at full rate, default limits", 8'h01, 60, 0, 1);
    if (ref_stream_stale != 0)
      $fatal(1, "%0d stale faults while the stream ran with default limits", ref_stream_stale);
    if (stale_faults != 9)
      $fatal(1, "%0d stale faults after the streams with default limits, expected 9", stale_faults);
    $display("stale faults with default limits: none while the stream ran, %0d after it",
             stale_faults);

    check_latency = 0;
    stale_limit = 16'hFFFF;
    skew_limit = 16'hFFFF;
    run_refill_faults();
    run_enable_release();
    run_parity_stall();
    run_dropped_trigger();
    run_corrupt_close();
    run_dead_cavity();
    run_idle_at_stall(0);
    run_idle_at_stall(1);
    run_limit_write();
    run_misframed_close();
    run_lagging_source(10);
    run_lagging_source(8190);
    run_lag_limit(4095);
    run_lag_limit(4096);
    run_lag_after_outage();
    run_close_at_release();
    run_stall_bound(STALL_LIMIT - 3, 0, 0);
    run_stall_bound(STALL_LIMIT - 2, 0, 0);
    run_stall_bound(STALL_LIMIT - 1, 0, 0);
    run_stall_bound(-1, 0, 0);
    run_stall_bound(-1, 1, 0);
    run_stall_bound(-1, 0, 1);
    run_random_stream(2000);
    $display("PASS overrun");
    $finish;
  end

endmodule
