// LLRF stream slave with per-cavity sequence checks and the window trigger.
module gq_ingest (
    clk,
    rst_n,
    rst_port_n,
    s_axis_tvalid,
    s_axis_tready,
    s_axis_tdata,
    s_axis_tlast,
    cfg_cav_en,
    cfg_stale_limit,
    cfg_skew_limit,
    cfg_touch,
    feat_release,
    ing_smp_vld,
    ing_smp_cav,
    ing_smp_seq,
    ing_smp_data,
    ing_smp_disc,
    ing_smp_inwin,
    ing_smp_first,
    ing_smp_last,
    ing_trig,
    ing_trig_slot,
    ing_trig_valid,
    ing_recover,
    ing_flt_gap,
    ing_flt_order,
    ing_flt_stale,
    ing_flt_frame,
    ing_drop
);

  parameter N_CAV = 8;

  /* verilator lint_off UNUSEDPARAM */  // shared constants, most are not used here
  `include "gq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  `include "gq_cav.vh"

  localparam POS_W = GQ_WIN_LOG2;
  localparam WIN_W = GQ_WIN_W;
  localparam WAIT_W = GQ_LIMIT_W + 1;
  localparam [POS_W-1:0] POS_OPEN = {POS_W{1'b0}};
  localparam [POS_W-1:0] POS_CLOSE = {POS_W{1'b1}};
  localparam [GQ_CAV_FIELD_W-1:0] CAV_LIMIT = N_CAV[GQ_CAV_FIELD_W-1:0];
  localparam [WAIT_W-1:0] TICK_CYCLES = GQ_TICK_CYCLES;
  localparam [WAIT_W-1:0] WAIT_ONE = {{(WAIT_W - 1) {1'b0}}, 1'b1};
  localparam [WAIT_W-1:0] WAIT_START = WAIT_ONE - TICK_CYCLES;
  localparam [WAIT_W-1:0] WAIT_TOP = {1'b0, {GQ_LIMIT_W{1'b1}}};

  // FRAMING STATES
  localparam [1:0] ST_BEAT0 = 2'd0;
  localparam [1:0] ST_BEAT1 = 2'd1;
  localparam [1:0] ST_SKIP = 2'd2;

  input wire clk;
  input wire rst_n;
  input wire rst_port_n;  // reset copy for the ready gate only
  input wire s_axis_tvalid;
  output wire s_axis_tready;
  input wire [GQ_AXIS_W-1:0] s_axis_tdata;
  input wire s_axis_tlast;
  input wire [N_CAV-1:0] cfg_cav_en;
  input wire [GQ_LIMIT_W-1:0] cfg_stale_limit;
  input wire [GQ_LIMIT_W-1:0] cfg_skew_limit;
  input wire [N_CAV-1:0] cfg_touch;
  input wire feat_release;
  output wire ing_smp_vld;
  output wire [CAV_W-1:0] ing_smp_cav;
  output reg [GQ_SEQ_W-1:0] ing_smp_seq;
  output reg [GQ_SMP_W-1:0] ing_smp_data;
  output reg ing_smp_disc;
  output reg ing_smp_inwin;
  output reg ing_smp_first;
  output reg ing_smp_last;
  output wire ing_trig;
  output wire ing_trig_slot;
  output wire [N_CAV-1:0] ing_trig_valid;
  output wire ing_recover;  // buffers recovered at the stall bound
  output reg [N_CAV-1:0] ing_flt_gap;
  output reg [N_CAV-1:0] ing_flt_order;
  output reg [N_CAV-1:0] ing_flt_stale;
  output reg ing_flt_frame;
  output reg ing_drop;

  genvar c;

  // VOTED STATE WIDTHS
  localparam SLICE_W = 2 + GQ_STALL_W;
  localparam TAG_W = 2 * (1 + GQ_CAV_FIELD_W);
  localparam FRAME_W = 3 + CAV_W;
  localparam SAMPLE_W = 1 + CAV_W;
  localparam BUFFER_W = 5 + 2 * WIN_W;
  localparam WINDOW_W = 2 + 2 * WIN_W + GQ_LIMIT_W + N_CAV;
  localparam CAVITY_W = 4 + GQ_SEQ_W + GQ_LIMIT_W + WAIT_W;
  localparam TRIGGER_W = 3 + N_CAV;
  localparam STALL_LAST_COUNT = GQ_STALL_LIMIT - 1;
  localparam [GQ_STALL_W-1:0] STALL_LAST = STALL_LAST_COUNT[GQ_STALL_W-1:0];
  localparam CAV_HI = GQ_B0_CAV_LSB + GQ_CAV_FIELD_W;
  localparam WORD_W = GQ_AXIS_W - GQ_CAV_FIELD_W;  // beat without its cavity field

  // INPUT SLICE
  wire ing_head_valid_q;
  wire ing_skid_valid_q;
  wire [GQ_STALL_W-1:0] ing_stall_count_q;
  reg [WORD_W-1:0] ing_head_word_q;
  reg [WORD_W-1:0] ing_skid_word_q;
  wire ing_head_last_q;
  wire [GQ_CAV_FIELD_W-1:0] ing_head_cav_q;
  wire ing_skid_last_q;
  wire [GQ_CAV_FIELD_W-1:0] ing_skid_cav_q;
  wire ing_head_last_d;
  wire [GQ_CAV_FIELD_W-1:0] ing_head_cav_d;
  wire ing_skid_last_d;
  wire [GQ_CAV_FIELD_W-1:0] ing_skid_cav_d;
  wire [WORD_W-1:0] port_word;
  wire [GQ_CAV_FIELD_W-1:0] port_cav;
  wire [GQ_AXIS_W-1:0] head_data;
  wire port_take;
  wire head_load;
  wire skid_load;
  wire stall_bound;
  wire stall;
  wire beat_taken;
  wire ing_head_valid_d;
  wire ing_skid_valid_d;
  wire [GQ_STALL_W-1:0] ing_stall_count_d;

  // Ready is the skid entry's empty flag, gated by the reset copy that
  // releases together with the block reset, so the port is ready in the first
  // cycle after reset and no stream input reaches it.
  assign s_axis_tready = rst_port_n && !ing_skid_valid_q;
  assign port_take = s_axis_tvalid && s_axis_tready;

  // Count waiting cycles rather than cycles with ready low, because a lone
  // beat 0 can wait with the skid entry empty and ready high.
  assign stall_bound = stall && ing_stall_count_q == STALL_LAST;
  assign
      ing_stall_count_d = (stall && !stall_bound) ? ing_stall_count_q + 1'b1 : {GQ_STALL_W{1'b0}};

  assign beat_taken = ing_head_valid_q && !stall;
  assign head_load = !ing_head_valid_q || beat_taken;
  assign skid_load = port_take && !head_load;
  assign ing_head_valid_d = ing_skid_valid_q || port_take || !head_load;
  assign ing_skid_valid_d = ing_skid_valid_q ? !beat_taken : skid_load;

  // The cavity field and TLAST steer a beat to its cavity and its framing, so
  // they are voted with the valid bits. The rest of the beat is data.
  assign port_word = {s_axis_tdata[GQ_AXIS_W-1:CAV_HI], s_axis_tdata[GQ_B0_CAV_LSB-1:0]};
  assign port_cav = s_axis_tdata[GQ_B0_CAV_LSB+:GQ_CAV_FIELD_W];
  assign head_data = {
    ing_head_word_q[WORD_W-1:GQ_B0_CAV_LSB], ing_head_cav_q, ing_head_word_q[GQ_B0_CAV_LSB-1:0]
  };

  always @(posedge clk) begin
    if (head_load) ing_head_word_q <= ing_skid_valid_q ? ing_skid_word_q : port_word;
    if (skid_load) ing_skid_word_q <= port_word;
  end

  assign ing_head_last_d = !head_load ? ing_head_last_q :
      ing_skid_valid_q ? ing_skid_last_q : s_axis_tlast;
  assign
      ing_head_cav_d = !head_load ? ing_head_cav_q : ing_skid_valid_q ? ing_skid_cav_q : port_cav;
  assign ing_skid_last_d = skid_load ? s_axis_tlast : ing_skid_last_q;
  assign ing_skid_cav_d = skid_load ? port_cav : ing_skid_cav_q;

  gq_tmr_reg #(
      .W  (TAG_W),
      .RST({TAG_W{1'b0}})
  ) u_tags (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (1'b1),
      .d    ({ing_head_last_d, ing_head_cav_d, ing_skid_last_d, ing_skid_cav_d}),
      .q    ({ing_head_last_q, ing_head_cav_q, ing_skid_last_q, ing_skid_cav_q})
  );

  gq_tmr_reg #(
      .W  (SLICE_W),
      .RST({SLICE_W{1'b0}})
  ) u_slice (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (1'b1),
      .d    ({ing_head_valid_d, ing_skid_valid_d, ing_stall_count_d}),
      .q    ({ing_head_valid_q, ing_skid_valid_q, ing_stall_count_q})
  );

  // BEAT FIELDS
  wire [GQ_SEQ_W-1:0] head_seq;
  wire [GQ_CAV_FIELD_W-1:0] head_cav;
  wire [POS_W-1:0] head_pos;
  wire [WIN_W-1:0] head_win;
  wire head_slot;

  assign head_seq  = head_data[GQ_B0_SEQ_LSB+:GQ_SEQ_W];
  assign head_cav  = ing_head_cav_q;
  assign head_pos  = head_seq[POS_W-1:0];
  assign head_win  = head_seq[GQ_SEQ_W-1:POS_W];
  assign head_slot = head_win[0];

  // WINDOW BUFFERS
  wire [1:0] ing_held_q;  // buffer slot holds a window
  wire [WIN_W-1:0] ing_held_win_q[0:1];
  wire [1:0] ing_triggered_q;  // held window has triggered
  wire ing_oldest_q;  // slot of the oldest triggered window

  // FRAMING STATE
  wire [1:0] ing_state_q;
  wire ing_b0_bad_q;
  reg [1:0] ing_state_d;
  reg ing_b0_bad_d;
  wire in_beat0;
  wire in_beat1;

  assign in_beat0 = ing_state_q == ST_BEAT0;
  assign in_beat1 = ing_state_q == ST_BEAT1;

  // A closing beat 0 waits while its slot holds another window, and the idle
  // and completion timers hold meanwhile.
  assign stall = ing_head_valid_q && in_beat0 && head_pos == POS_CLOSE && ing_held_q[head_slot] &&
      ing_held_win_q[head_slot] != head_win;

  // FRAMING
  reg [GQ_SEQ_W-1:0] ing_b0_seq_q;
  wire [CAV_W-1:0] ing_b0_cav_q;
  wire [CAV_W-1:0] ing_b0_cav_d;
  reg [2*GQ_IQ_W-1:0] ing_b0_probe_q;
  wire b0_take;
  wire b0_bad_cav;
  wire b1_take;
  wire smp_take;
  wire frame_fault;

  assign b0_take = beat_taken && in_beat0 && !ing_head_last_q;
  assign b0_bad_cav = head_cav >= CAV_LIMIT;
  assign b1_take = beat_taken && in_beat1 && ing_head_last_q;
  assign smp_take = b1_take && !ing_b0_bad_q;
  assign frame_fault = (beat_taken && in_beat0 && ing_head_last_q) || (b0_take && b0_bad_cav) ||
      (beat_taken && in_beat1 && !ing_head_last_q);

  always @(*) begin
    ing_state_d  = ing_state_q;
    ing_b0_bad_d = ing_b0_bad_q;
    if (beat_taken) begin
      case (ing_state_q)
        ST_BEAT0: begin
          if (!ing_head_last_q) ing_state_d = ST_BEAT1;
          ing_b0_bad_d = b0_bad_cav;
        end
        ST_BEAT1: begin
          ing_state_d = ing_head_last_q ? ST_BEAT0 : ST_SKIP;
        end
        default: begin
          if (ing_head_last_q) ing_state_d = ST_BEAT0;
        end
      endcase
    end
  end

  assign ing_b0_cav_d = b0_take ? head_cav[CAV_W-1:0] : ing_b0_cav_q;

  gq_tmr_reg #(
      .W  (FRAME_W),
      .RST({ST_BEAT0, 1'b0, {CAV_W{1'b0}}})
  ) u_frame (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (1'b1),
      .d    ({ing_state_d, ing_b0_bad_d, ing_b0_cav_d}),
      .q    ({ing_state_q, ing_b0_bad_q, ing_b0_cav_q})
  );

  always @(posedge clk) begin
    if (b0_take) begin
      ing_b0_seq_q   <= head_seq;
      ing_b0_probe_q <= head_data[GQ_B0_PQ_LSB+:2*GQ_IQ_W];
    end
  end

  // PER-CAVITY STATE VIEWS
  wire [GQ_SEQ_W-1:0] next_view[0:N_CAV-1];
  wire [N_CAV-1:0] sync_vec;
  wire [N_CAV-1:0] have_vec;

  // SAMPLE CHECKS
  wire ing_open_q;
  wire [WIN_W-1:0] ing_open_win_q;
  wire ing_trig_seen_q;
  wire [WIN_W-1:0] ing_trig_win_q;
  wire [CAV_W-1:0] cav;
  wire cav_en;
  wire commit;
  wire [GQ_SEQ_W-1:0] seq;
  wire [GQ_SEQ_W-1:0] seq_next;
  wire [GQ_SEQ_W-1:0] seq_expect;
  wire [GQ_SEQ_W-1:0] seq_ahead;
  wire [POS_W-1:0] pos;
  wire [WIN_W-1:0] win;
  wire in_order;
  wire was_sync;
  wire gap;
  wire order_seq;
  wire closing;
  wire [WIN_W-1:0] trig_lag;
  wire triggered;
  wire close_bad;
  wire fault;
  wire inwin;
  wire first;
  wire last;
  wire disc;
  wire opening;

  assign cav = ing_b0_cav_q;
  assign cav_en = cfg_cav_en[cav];
  assign commit = smp_take && cav_en;
  assign seq = ing_b0_seq_q;
  assign seq_next = seq + 1'b1;
  assign seq_expect = next_view[cav];
  assign seq_ahead = seq - seq_expect;
  assign pos = seq[POS_W-1:0];
  assign win = seq[GQ_SEQ_W-1:POS_W];
  assign in_order = seq_ahead == {GQ_SEQ_W{1'b0}};
  assign was_sync = sync_vec[cav];
  assign gap = was_sync && !in_order && !seq_ahead[GQ_SEQ_W-1];
  assign order_seq = was_sync && !in_order && seq_ahead[GQ_SEQ_W-1];
  assign closing = was_sync && in_order && pos == POS_CLOSE;

  // A window has triggered when it is at most 4095 windows behind the
  // last triggered window, counted modulo 8192.
  assign trig_lag = ing_trig_win_q - win;
  assign triggered = ing_trig_seen_q && !trig_lag[WIN_W-1];
  assign close_bad = closing && (ing_open_q ? win != ing_open_win_q : triggered);
  assign fault = gap || order_seq || close_bad;
  assign inwin = !fault && (was_sync || pos == POS_OPEN);
  assign first = inwin && pos == POS_OPEN;
  assign last = inwin && pos == POS_CLOSE;
  assign disc = !have_vec[cav] || !in_order;
  assign opening = commit && last && !ing_open_q;

  // OPEN WINDOW AND SKEW TIMER
  wire [GQ_LIMIT_W-1:0] ing_skew_q;
  wire [N_CAV-1:0] ing_en_q;
  wire skew_fire;
  wire open_pre;
  wire [WIN_W-1:0] open_win_pre;
  wire [N_CAV-1:0] touch_now;

  assign skew_fire = ing_open_q && ing_skew_q >= cfg_skew_limit;
  assign open_pre = ing_open_q || opening;
  assign open_win_pre = ing_open_q ? ing_open_win_q : win;
  assign touch_now = cfg_touch | (cfg_cav_en & ~ing_en_q);

  // PER-CAVITY CHECKS AND TIMERS
  wire [N_CAV-1:0] this_cav;
  wire [N_CAV-1:0] stale_fire;
  wire [N_CAV-1:0] expect_after;
  wire [N_CAV-1:0] done_next;
  wire trig_now;

  generate
    for (c = 0; c < N_CAV; c = c + 1) begin : g_cav
      wire ing_sync_q;
      wire ing_have_q;
      wire [GQ_SEQ_W-1:0] ing_next_q;  // expected sequence number
      wire [GQ_LIMIT_W-1:0] ing_idle_q;  // cycles since the latest sample
      wire [WAIT_W-1:0] ing_wait_q;  // cycles since completion or synchronization, less a tick
      wire ing_clean_q;  // window in progress untouched since its sample 0
      wire ing_done_q;  // open window completed and untouched
      wire ing_sync_d;
      wire ing_have_d;
      wire [GQ_SEQ_W-1:0] ing_next_d;
      wire [GQ_LIMIT_W-1:0] ing_idle_d;
      wire [WAIT_W-1:0] ing_wait_d;
      wire ing_clean_d;
      wire ing_done_d;
      wire in_window;
      wire expected;
      wire idle_due;
      wire wait_due;
      wire stale_timer;
      wire [WIN_W-1:0] next_win_after;
      wire wait_restart;

      assign this_cav[c] = commit && cav == c;
      assign next_view[c] = ing_next_q;
      assign sync_vec[c] = ing_sync_q;
      assign have_vec[c] = ing_have_q;

      assign in_window = ing_next_q[POS_W-1:0] != POS_OPEN;
      assign expected = ing_open_q && ing_sync_q && ing_next_q[GQ_SEQ_W-1:POS_W] == ing_open_win_q;

      // The completion timer runs a tick behind, so it meets SKEW_LIMIT without
      // an adder and sees a limit write together with the skew timer.
      assign idle_due = in_window && ing_idle_q >= cfg_stale_limit;
      assign wait_due = !ing_wait_q[WAIT_W-1] && ing_wait_q[GQ_LIMIT_W-1:0] >= cfg_skew_limit;

      // A sample in the limit cycle keeps the cavity alive and defers a skew
      // fault by a cycle. The skew timer runs through a stall, because only it
      // can release a closing beat waiting behind the open window.
      assign stale_timer = ing_sync_q && !this_cav[c] &&
          ((!stall && (idle_due || wait_due)) || (skew_fire && expected));
      assign stale_fire[c] = cfg_cav_en[c] && (stale_timer || stall_bound);

      assign ing_sync_d = cfg_cav_en[c] && !stale_fire[c] && (this_cav[c] ? inwin : ing_sync_q);
      assign
          next_win_after = this_cav[c] ? seq_next[GQ_SEQ_W-1:POS_W] : ing_next_q[GQ_SEQ_W-1:POS_W];
      assign expect_after[c] = open_pre && ing_sync_d && next_win_after == open_win_pre;

      // A fault invalidates a window that is complete but not yet triggered.
      assign done_next[c] = (this_cav[c] && last) ? ing_clean_q && !touch_now[c] :
          ing_done_q && !touch_now[c] && !stale_fire[c] && !(this_cav[c] && fault);
      assign wait_restart = this_cav[c] && (last || (inwin && !ing_sync_q));

      assign ing_have_d = cfg_cav_en[c] && (this_cav[c] || ing_have_q);
      assign ing_next_d = this_cav[c] ? seq_next : ing_next_q;
      assign ing_idle_d = this_cav[c] ? {{(GQ_LIMIT_W - 1) {1'b0}}, 1'b1} :
          (!stall && ~&ing_idle_q) ? ing_idle_q + 1'b1 : ing_idle_q;
      assign ing_wait_d = wait_restart ?
          WAIT_START : (!stall && ing_wait_q != WAIT_TOP) ? ing_wait_q + 1'b1 : ing_wait_q;
      assign ing_clean_d = (this_cav[c] && first) ? !touch_now[c] : ing_clean_q && !touch_now[c];
      assign ing_done_d = done_next[c] && !trig_now;

      gq_tmr_reg #(
          .W  (CAVITY_W),
          .RST({2'b00, {GQ_SEQ_W{1'b0}}, {GQ_LIMIT_W{1'b0}}, WAIT_START, 2'b00})
      ) u_cavity (
          .clk(clk),
          .rst_n(rst_n),
          .we(1'b1),
          .d({ing_sync_d, ing_have_d, ing_next_d, ing_idle_d, ing_wait_d, ing_clean_d, ing_done_d}),
          .q({ing_sync_q, ing_have_q, ing_next_q, ing_idle_q, ing_wait_q, ing_clean_q, ing_done_q})
      );
    end
  endgenerate

  // The bound drops the open window without a trigger, because its buffer is
  // recovered at the same edge and no evaluation may read it.
  assign trig_now = open_pre && expect_after == {N_CAV{1'b0}} && !stall_bound;

  // TRIGGER AND OPEN WINDOW
  wire ing_open_d;
  wire [WIN_W-1:0] ing_open_win_d;
  wire [GQ_LIMIT_W-1:0] ing_skew_d;
  wire ing_trig_seen_d;
  wire [WIN_W-1:0] ing_trig_win_d;

  assign ing_open_d = open_pre && !trig_now && !stall_bound;
  assign ing_open_win_d = opening ? win : ing_open_win_q;
  assign ing_skew_d = opening ? {{(GQ_LIMIT_W - 1) {1'b0}}, 1'b1} : (ing_open_q && ~&ing_skew_q) ?
      ing_skew_q + 1'b1 : ing_skew_q;

  // Forget the last triggered window while no enabled cavity is
  // synchronized, so that a resumed stream is not compared with a stale
  // window number.
  assign ing_trig_seen_d = trig_now ||
      (ing_trig_seen_q && (sync_vec & cfg_cav_en) != {N_CAV{1'b0}} && !stall_bound);
  assign ing_trig_win_d = trig_now ? open_win_pre : ing_trig_win_q;

  gq_tmr_reg #(
      .W  (WINDOW_W),
      .RST({WINDOW_W{1'b0}})
  ) u_window (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (1'b1),
      .d    ({ing_open_d, ing_open_win_d, ing_skew_d, ing_trig_seen_d, ing_trig_win_d, cfg_cav_en}),
      .q    ({ing_open_q, ing_open_win_q, ing_skew_q, ing_trig_seen_q, ing_trig_win_q, ing_en_q})
  );

  // TRIGGER OUTPUTS
  wire ing_trig_slot_d;
  wire [N_CAV-1:0] ing_trig_valid_d;

  assign ing_trig_slot_d  = trig_now ? open_win_pre[0] : ing_trig_slot;
  assign ing_trig_valid_d = trig_now ? done_next : ing_trig_valid;

  gq_tmr_reg #(
      .W  (TRIGGER_W),
      .RST({TRIGGER_W{1'b0}})
  ) u_trigger (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (1'b1),
      .d    ({trig_now, ing_trig_slot_d, ing_trig_valid_d, stall_bound}),
      .q    ({ing_trig, ing_trig_slot, ing_trig_valid, ing_recover})
  );

  // BUFFER HOLD AND RELEASE
  wire release_taken;
  wire [1:0] release_mask;
  wire [1:0] triggered_kept;
  wire oldest_kept;
  wire [1:0] slot_mask;
  wire [1:0] open_mask;
  wire [1:0] ing_held_d;
  wire [1:0] ing_triggered_d;
  wire ing_oldest_d;
  wire [WIN_W-1:0] ing_held_win_d[0:1];

  assign release_taken = feat_release && ing_triggered_q[ing_oldest_q];
  assign release_mask = release_taken ? (2'b01 << ing_oldest_q) : 2'b00;
  assign triggered_kept = ing_triggered_q & ~release_mask;
  assign oldest_kept = release_taken ? !ing_oldest_q : ing_oldest_q;
  assign slot_mask = 2'b01 << open_win_pre[0];
  assign open_mask = opening ? (2'b01 << win[0]) : 2'b00;

  // The bound frees both buffers and forgets their order.
  assign ing_held_d = stall_bound ? 2'b00 : (ing_held_q & ~release_mask) | open_mask;
  assign ing_triggered_d = stall_bound ? 2'b00 :
      trig_now ? triggered_kept | slot_mask : triggered_kept;
  assign ing_oldest_d = !stall_bound &&
      (trig_now && triggered_kept == 2'b00 ? open_win_pre[0] : oldest_kept);
  assign ing_held_win_d[0] = (opening && !win[0]) ? win : ing_held_win_q[0];
  assign ing_held_win_d[1] = (opening && win[0]) ? win : ing_held_win_q[1];

  gq_tmr_reg #(
      .W  (BUFFER_W),
      .RST({BUFFER_W{1'b0}})
  ) u_buffers (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (1'b1),
      .d    ({ing_held_d, ing_triggered_d, ing_oldest_d, ing_held_win_d[1], ing_held_win_d[0]}),
      .q    ({ing_held_q, ing_triggered_q, ing_oldest_q, ing_held_win_q[1], ing_held_win_q[0]})
  );

  // SAMPLE AND FAULT OUTPUTS
  // The sample strobe and cavity are voted, because one upset there would move
  // a sample to another cavity's window and backstop.
  gq_tmr_reg #(
      .W  (SAMPLE_W),
      .RST({SAMPLE_W{1'b0}})
  ) u_sample (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (1'b1),
      .d    ({commit, smp_take ? cav : ing_smp_cav}),
      .q    ({ing_smp_vld, ing_smp_cav})
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_smp_disc  <= 1'b0;
      ing_smp_inwin <= 1'b0;
      ing_smp_first <= 1'b0;
      ing_smp_last  <= 1'b0;
      ing_flt_gap   <= {N_CAV{1'b0}};
      ing_flt_order <= {N_CAV{1'b0}};
      ing_flt_stale <= {N_CAV{1'b0}};
      ing_flt_frame <= 1'b0;
      ing_drop      <= 1'b0;
    end else begin
      ing_smp_disc  <= disc;
      ing_smp_inwin <= inwin;
      ing_smp_first <= first;
      ing_smp_last  <= last;
      ing_flt_gap   <= this_cav & {N_CAV{gap}};
      ing_flt_order <= this_cav & {N_CAV{order_seq || close_bad}};
      ing_flt_stale <= stale_fire;
      ing_flt_frame <= frame_fault;
      ing_drop      <= smp_take && !cav_en;
    end
  end

  always @(posedge clk) begin
    if (smp_take) begin
      ing_smp_seq <= seq;
      ing_smp_data[GQ_SMP_PI_LSB+:GQ_IQ_W] <= ing_b0_probe_q[GQ_B0_PI_LSB-GQ_B0_PQ_LSB+:GQ_IQ_W];
      ing_smp_data[GQ_SMP_PQ_LSB+:GQ_IQ_W] <= ing_b0_probe_q[0+:GQ_IQ_W];
      ing_smp_data[GQ_SMP_FI_LSB+:GQ_IQ_W] <= head_data[GQ_B1_FI_LSB+:GQ_IQ_W];
      ing_smp_data[GQ_SMP_FQ_LSB+:GQ_IQ_W] <= head_data[GQ_B1_FQ_LSB+:GQ_IQ_W];
      ing_smp_data[GQ_SMP_RI_LSB+:GQ_IQ_W] <= head_data[GQ_B1_RI_LSB+:GQ_IQ_W];
      ing_smp_data[GQ_SMP_RQ_LSB+:GQ_IQ_W] <= head_data[GQ_B1_RQ_LSB+:GQ_IQ_W];
    end
  end

endmodule
