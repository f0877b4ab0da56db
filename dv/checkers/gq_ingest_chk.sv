module gq_ingest_chk #(
    parameter int N_CAV = 8,
    parameter int STALL_LIMIT = 4096
) (
    input logic             clk,
    input logic             rst_n,
    input logic             s_axis_tvalid,
    input logic             s_axis_tready,
    input logic [     63:0] s_axis_tdata,
    input logic             s_axis_tlast,
    input logic [     63:0] head_data,
    input logic             head_last,
    input logic             beat_taken,
    input logic             stall,
    input logic             stall_bound,
    input logic [     15:0] head_seq,
    input logic             in_beat0,
    input logic [      1:0] held,
    input logic             open,
    input logic [     12:0] held_win0,
    input logic [     12:0] held_win1,
    input logic [N_CAV-1:0] cfg_cav_en,
    input logic             feat_release,
    input logic             ing_smp_vld,
    input logic             ing_trig,
    input logic             ing_recover,
    input logic [     12:0] trig_win,
    input logic [N_CAV-1:0] ing_flt_gap,
    input logic [N_CAV-1:0] ing_flt_order,
    input logic [N_CAV-1:0] ing_flt_stale
);

  // STALL RULE
  logic [ 2:0] head_pos;
  logic [12:0] head_win;
  logic [12:0] slot_win;

  assign head_pos = head_seq[2:0];
  assign head_win = head_seq[15:3];
  assign slot_win = head_win[0] ? held_win1 : held_win0;

  // A reset that starts low from random initial state gives the simulator no
  // falling edge, so the check starts at the second clock edge.
  bit settled;

  initial begin
    settled = 1'b0;
    repeat (2) @(posedge clk);
    settled = 1'b1;
  end

  always @(posedge clk) begin
    if (!rst_n && settled) a_ready_in_reset : assert (!s_axis_tready);
  end

  // INPUT SLICE
  // The slice is followed from the port alone: every transferred beat comes
  // out unchanged and in order, ready is low exactly while two are held, and
  // the beat at the output waits exactly when the stall rule says so.
  logic [64:0] slice_beats[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slice_beats.delete();
    end else begin
      if (beat_taken) begin
        a_taken_beat_held : assert (slice_beats.size() > 0);
        if (slice_beats.size() > 0) begin
          a_taken_beat_in_order : assert (slice_beats[0] == {head_last, head_data});
          void'(slice_beats.pop_front());
        end
      end
      if (s_axis_tvalid && s_axis_tready) slice_beats.push_back({s_axis_tlast, s_axis_tdata});
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      a_ready_from_count : assert (s_axis_tready == (slice_beats.size() < 2));
      a_taken_when_free : assert (beat_taken == (slice_beats.size() > 0 && !stall));
      a_wait_by_rule :
      assert (stall == (slice_beats.size() > 0 && in_beat0 && head_pos == 3'd7 &&
                        held[head_win[0]] && slot_win != head_win));
    end
  end

  // STALL BOUND
  // Consecutive waiting cycles are counted whatever the slice fill, because a
  // lone waiting beat leaves ready high. The recovery pulse follows the last
  // of STALL_LIMIT such cycles by one cycle, with every enabled cavity stale,
  // no trigger and both buffers free.
  int               stall_run;
  logic             bound_q;
  logic [N_CAV-1:0] enabled_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stall_run <= 0;
      bound_q   <= 1'b0;
    end else begin
      bound_q   <= stall && stall_run == STALL_LIMIT - 1;
      stall_run <= (stall && stall_run < STALL_LIMIT - 1) ? stall_run + 1 : 0;
    end
  end

  always @(posedge clk) enabled_q <= cfg_cav_en;

  a_recover_at_bound :
  assert property (@(posedge clk) disable iff (!rst_n) ing_recover == bound_q);

  a_bound_cycle_from_run :
  assert property (
      @(posedge clk) disable iff (!rst_n) stall_bound == (stall && stall_run == STALL_LIMIT - 1));

  a_recover_stales_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) ing_recover |-> ing_flt_stale == enabled_q);

  a_recover_without_trigger :
  assert property (@(posedge clk) disable iff (!rst_n) ing_recover |-> !ing_trig);

  a_recover_frees_buffers :
  assert property (@(posedge clk) disable iff (!rst_n) ing_recover |-> held == 2'b00 && !open);

  a_ready_after_recover :
  assert property (@(posedge clk) disable iff (!rst_n) ing_recover |=> s_axis_tready);

  // Windows held while triggered and not yet read, counted from the ports.
  int outstanding;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) outstanding <= 0;
    else if (ing_recover) outstanding <= 0;
    else outstanding <= outstanding + int'(ing_trig) - int'(feat_release && outstanding > 0);
  end

  a_two_windows_at_most :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding <= 2);

  // The open window holds its buffer before it triggers, so it can stall a
  // closing beat of the other window of its parity too. A window that has
  // just triggered is counted one cycle after its trigger pulse.
  a_stall_needs_held_window :
  assert
      property (@(posedge clk) disable iff (!rst_n) stall |-> outstanding > 0 || open || ing_trig);

  // STALE TIMERS
  // The per-cavity timers sit in generate blocks of the bound module, so they
  // are reached through it by name. The timers and the stall are registered
  // here and compared in the next cycle, because Verilator takes $past in the
  // consequent of |=> at the cycle of the antecedent.
  logic stalled_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) stalled_q <= 1'b0;
    else stalled_q <= stall;
  end

  for (genvar c = 0; c < N_CAV; c++) begin : g_timer
    logic [15:0] idle;
    logic [16:0] completion;
    logic [32:0] timers_q;

    assign idle = gq_ingest.g_cav[c].ing_idle_q;
    assign completion = gq_ingest.g_cav[c].ing_wait_q;

    always @(posedge clk) timers_q <= {idle, completion};

    a_timers_hold_in_stall :
    assert
        property (@(posedge clk) disable iff (!rst_n) stalled_q |-> {idle, completion} == timers_q);

    a_stall_declares_by_skew_only :
    assert property (@(posedge clk) disable iff (!rst_n) stall && !stall_bound &&
                     gq_ingest.stale_fire[c] |-> gq_ingest.skew_fire);
  end

  // LAST TRIGGERED WINDOW
  // The last triggered window counts while a window has triggered since the
  // latest cycle in which no enabled cavity was synchronized.
  logic kept_q;
  logic remembered;

  assign remembered = ing_trig || kept_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) kept_q <= 1'b0;
    else kept_q <= remembered && (gq_ingest.sync_vec & cfg_cav_en) != '0;
  end

  // TRIGGER
  // ing_trig follows the cycle in which the trigger was decided. A window
  // may repeat the last triggered one only if that one no longer counted in
  // the deciding cycle.
  logic [12:0] last_win;
  logic        decided_kept_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) decided_kept_q <= 1'b0;
    else decided_kept_q <= remembered;
  end

  always @(posedge clk) if (ing_trig) last_win <= trig_win;

  a_one_trigger_per_window :
  assert property (
      @(posedge clk) disable iff (!rst_n) ing_trig && decided_kept_q |-> trig_win != last_win);

  a_trigger_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) ing_trig |=> !ing_trig);

  a_sample_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) ing_smp_vld |=> !ing_smp_vld);

  // CLOSING WINDOWS
  // A closing sample with no window open faults when the last triggered
  // window counts and is at most 4095 windows ahead of its own, modulo 8192,
  // and opens its window otherwise.
  logic [     12:0] close_lag;
  logic             close_free;
  logic             close_behind;
  logic [N_CAV-1:0] close_cav_q;

  assign close_lag = trig_win - gq_ingest.win;
  assign close_free = gq_ingest.commit && gq_ingest.closing && !open;
  assign close_behind = remembered && close_lag < 13'd4096;

  always @(posedge clk) close_cav_q <= gq_ingest.this_cav;

  a_close_behind_faults :
  assert property (@(posedge clk) disable iff (!rst_n) close_free &&
                   close_behind |=> ing_flt_order == close_cav_q);

  a_close_ahead_opens :
  assert property (@(posedge clk) disable iff (!rst_n) close_free &&
                   !close_behind |=> ing_flt_order == '0 && (open || ing_trig));

  // FAULTS
  a_faults_enabled_only :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ##1 ((ing_flt_gap | ing_flt_order | ing_flt_stale) & ~$past(
      cfg_cav_en
  )) == '0);

  a_one_fault_per_cavity :
  assert property (@(posedge clk) disable iff (!rst_n) (ing_flt_gap & ing_flt_order) == '0 &&
                   ((ing_flt_gap | ing_flt_order) & ing_flt_stale) == '0);

endmodule

bind gq_ingest gq_ingest_chk #(
    .N_CAV      (N_CAV),
    .STALL_LIMIT(GQ_STALL_LIMIT)
) u_ingest_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_axis_tvalid(s_axis_tvalid),
    .s_axis_tready(s_axis_tready),
    .s_axis_tdata (s_axis_tdata),
    .s_axis_tlast (s_axis_tlast),
    .head_data    (head_data),
    .head_last    (ing_head_last_q),
    .beat_taken   (beat_taken),
    .stall        (stall),
    .stall_bound  (stall_bound),
    .head_seq     (head_seq),
    .in_beat0     (in_beat0),
    .held         (ing_held_q),
    .open         (ing_open_q),
    .held_win0    (ing_held_win_q[0]),
    .held_win1    (ing_held_win_q[1]),
    .cfg_cav_en   (cfg_cav_en),
    .feat_release (feat_release),
    .ing_smp_vld  (ing_smp_vld),
    .ing_trig     (ing_trig),
    .ing_recover  (ing_recover),
    .trig_win     (ing_trig_win_q),
    .ing_flt_gap  (ing_flt_gap),
    .ing_flt_order(ing_flt_order),
    .ing_flt_stale(ing_flt_stale)
);
