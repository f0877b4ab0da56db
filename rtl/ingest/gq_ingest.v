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
  output reg ing_smp_vld;
  output reg [CAV_W-1:0] ing_smp_cav;
  output reg [GQ_SEQ_W-1:0] ing_smp_seq;
  output reg [GQ_SMP_W-1:0] ing_smp_data;
  output reg ing_smp_disc;
  output reg ing_smp_inwin;
  output reg ing_smp_first;
  output reg ing_smp_last;
  output reg ing_trig;
  output reg ing_trig_slot;
  output reg [N_CAV-1:0] ing_trig_valid;
  output reg [N_CAV-1:0] ing_flt_gap;
  output reg [N_CAV-1:0] ing_flt_order;
  output reg [N_CAV-1:0] ing_flt_stale;
  output reg ing_flt_frame;
  output reg ing_drop;

  genvar c;

  // BUS FIELDS
  wire [GQ_SEQ_W-1:0] bus_seq;
  wire [GQ_CAV_FIELD_W-1:0] bus_cav;
  wire [POS_W-1:0] bus_pos;
  wire [WIN_W-1:0] bus_win;
  wire bus_slot;

  assign bus_seq  = s_axis_tdata[GQ_B0_SEQ_LSB+:GQ_SEQ_W];
  assign bus_cav  = s_axis_tdata[GQ_B0_CAV_LSB+:GQ_CAV_FIELD_W];
  assign bus_pos  = bus_seq[POS_W-1:0];
  assign bus_win  = bus_seq[GQ_SEQ_W-1:POS_W];
  assign bus_slot = bus_win[0];

  // WINDOW BUFFERS
  reg [1:0] ing_held_q;  // buffer slot holds a window
  reg [WIN_W-1:0] ing_held_win_q[0:1];
  reg [1:0] ing_trg_q;  // held window has triggered
  reg ing_old_q;  // slot of the oldest triggered window

  // HANDSHAKE
  reg [1:0] ing_state_q;
  wire in_beat0;
  wire in_beat1;
  wire stall;
  wire beat_acc;

  assign in_beat0 = ing_state_q == ST_BEAT0;
  assign in_beat1 = ing_state_q == ST_BEAT1;

  // A closing beat 0 waits while its slot holds another window, and the idle
  // and completion timers hold meanwhile.
  assign stall = in_beat0 && s_axis_tvalid && bus_pos == POS_CLOSE && ing_held_q[bus_slot] &&
      ing_held_win_q[bus_slot] != bus_win;

  // Ready takes the synchronized reset directly to be ready in the first cycle
  // after reset. The port copy has one load to keep the block reset slew off
  // the stream inputs.
  assign s_axis_tready = rst_port_n && !stall;
  assign beat_acc = s_axis_tvalid && s_axis_tready;

  // FRAMING
  reg [GQ_SEQ_W-1:0] ing_b0_seq_q;
  reg [CAV_W-1:0] ing_b0_cav_q;
  reg [2*GQ_IQ_W-1:0] ing_b0_probe_q;
  reg ing_b0_bad_q;
  wire b0_take;
  wire b0_bad_cav;
  wire b1_take;
  wire smp_take;
  wire frame_fault;

  assign b0_take = beat_acc && in_beat0 && !s_axis_tlast;
  assign b0_bad_cav = bus_cav >= CAV_LIMIT;
  assign b1_take = beat_acc && in_beat1 && s_axis_tlast;
  assign smp_take = b1_take && !ing_b0_bad_q;
  assign frame_fault = (beat_acc && in_beat0 && s_axis_tlast) || (b0_take && b0_bad_cav) ||
      (beat_acc && in_beat1 && !s_axis_tlast);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_state_q  <= ST_BEAT0;
      ing_b0_bad_q <= 1'b0;
    end else if (beat_acc) begin
      case (ing_state_q)
        ST_BEAT0: begin
          if (!s_axis_tlast) ing_state_q <= ST_BEAT1;
          ing_b0_bad_q <= b0_bad_cav;
        end
        ST_BEAT1: begin
          ing_state_q <= s_axis_tlast ? ST_BEAT0 : ST_SKIP;
        end
        default: begin
          if (s_axis_tlast) ing_state_q <= ST_BEAT0;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (b0_take) begin
      ing_b0_seq_q   <= bus_seq;
      ing_b0_cav_q   <= bus_cav[CAV_W-1:0];
      ing_b0_probe_q <= s_axis_tdata[GQ_B0_PQ_LSB+:2*GQ_IQ_W];
    end
  end

  // PER-CAVITY STATE VIEWS
  wire [GQ_SEQ_W-1:0] next_view[0:N_CAV-1];
  wire [N_CAV-1:0] sync_vec;
  wire [N_CAV-1:0] have_vec;

  // SAMPLE CHECKS
  reg ing_open_q;
  reg [WIN_W-1:0] ing_open_win_q;
  reg ing_trig_seen_q;
  reg [WIN_W-1:0] ing_trig_win_q;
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
  reg [GQ_LIMIT_W-1:0] ing_skew_q;
  wire skew_fire;
  wire open_pre;
  wire [WIN_W-1:0] open_win_pre;
  wire [N_CAV-1:0] touch_now;
  reg [N_CAV-1:0] ing_en_q;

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
      reg ing_sync_q;
      reg ing_have_q;
      reg [GQ_SEQ_W-1:0] ing_next_q;  // expected sequence number
      reg [GQ_LIMIT_W-1:0] ing_idle_q;  // cycles since the latest sample
      reg [WAIT_W-1:0] ing_wait_q;  // cycles since completion or synchronization, less a tick
      reg ing_clean_q;  // window in progress untouched since its sample 0
      reg ing_done_q;  // open window completed and untouched
      wire in_window;
      wire expected;
      wire idle_due;
      wire wait_due;
      wire sync_after;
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
      assign stale_fire[c] = cfg_cav_en[c] && ing_sync_q && !this_cav[c] &&
          ((!stall && (idle_due || wait_due)) || (skew_fire && expected));

      assign sync_after = cfg_cav_en[c] && !stale_fire[c] && (this_cav[c] ? inwin : ing_sync_q);
      assign
          next_win_after = this_cav[c] ? seq_next[GQ_SEQ_W-1:POS_W] : ing_next_q[GQ_SEQ_W-1:POS_W];
      assign expect_after[c] = open_pre && sync_after && next_win_after == open_win_pre;

      // A fault invalidates a window that is complete but not yet triggered.
      assign done_next[c] = (this_cav[c] && last) ? ing_clean_q && !touch_now[c] :
          ing_done_q && !touch_now[c] && !stale_fire[c] && !(this_cav[c] && fault);
      assign wait_restart = this_cav[c] && (last || (inwin && !ing_sync_q));

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ing_sync_q  <= 1'b0;
          ing_have_q  <= 1'b0;
          ing_next_q  <= {GQ_SEQ_W{1'b0}};
          ing_idle_q  <= {GQ_LIMIT_W{1'b0}};
          ing_wait_q  <= WAIT_START;
          ing_clean_q <= 1'b0;
          ing_done_q  <= 1'b0;
        end else begin
          ing_sync_q <= sync_after;

          if (!cfg_cav_en[c]) ing_have_q <= 1'b0;
          else if (this_cav[c]) ing_have_q <= 1'b1;

          if (this_cav[c]) ing_next_q <= seq_next;

          if (this_cav[c]) ing_idle_q <= {{(GQ_LIMIT_W - 1) {1'b0}}, 1'b1};
          else if (!stall && ~&ing_idle_q) ing_idle_q <= ing_idle_q + 1'b1;

          if (wait_restart) ing_wait_q <= WAIT_START;
          else if (!stall && ing_wait_q != WAIT_TOP) ing_wait_q <= ing_wait_q + 1'b1;

          if (this_cav[c] && first) ing_clean_q <= !touch_now[c];
          else if (touch_now[c]) ing_clean_q <= 1'b0;

          ing_done_q <= done_next[c] && !trig_now;
        end
      end
    end
  endgenerate

  assign trig_now = open_pre && expect_after == {N_CAV{1'b0}};

  // TRIGGER AND OPEN WINDOW
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_open_q      <= 1'b0;
      ing_open_win_q  <= {WIN_W{1'b0}};
      ing_skew_q      <= {GQ_LIMIT_W{1'b0}};
      ing_trig_seen_q <= 1'b0;
      ing_trig_win_q  <= {WIN_W{1'b0}};
      ing_en_q        <= {N_CAV{1'b0}};
      ing_trig        <= 1'b0;
      ing_trig_slot   <= 1'b0;
      ing_trig_valid  <= {N_CAV{1'b0}};
    end else begin
      ing_open_q <= open_pre && !trig_now;
      if (opening) ing_open_win_q <= win;

      if (opening) ing_skew_q <= {{(GQ_LIMIT_W - 1) {1'b0}}, 1'b1};
      else if (ing_open_q && ~&ing_skew_q) ing_skew_q <= ing_skew_q + 1'b1;

      // Forget the last triggered window while no enabled cavity is
      // synchronized, so that a resumed stream is not compared with a stale
      // window number.
      if (trig_now) begin
        ing_trig_seen_q <= 1'b1;
        ing_trig_win_q  <= open_win_pre;
      end else if ((sync_vec & cfg_cav_en) == {N_CAV{1'b0}}) begin
        ing_trig_seen_q <= 1'b0;
      end

      ing_en_q <= cfg_cav_en;
      ing_trig <= trig_now;
      if (trig_now) begin
        ing_trig_slot  <= open_win_pre[0];
        ing_trig_valid <= done_next;
      end
    end
  end

  // BUFFER HOLD AND RELEASE
  wire rel_ok;
  wire [1:0] rel_hot;
  wire [1:0] trg_rel;
  wire old_rel;
  wire [1:0] slot_hot;
  wire [1:0] open_hot;

  assign rel_ok   = feat_release && ing_trg_q[ing_old_q];
  assign rel_hot  = rel_ok ? (2'b01 << ing_old_q) : 2'b00;
  assign trg_rel  = ing_trg_q & ~rel_hot;
  assign old_rel  = rel_ok ? !ing_old_q : ing_old_q;
  assign slot_hot = 2'b01 << open_win_pre[0];
  assign open_hot = opening ? (2'b01 << win[0]) : 2'b00;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_held_q <= 2'b00;
      ing_trg_q  <= 2'b00;
      ing_old_q  <= 1'b0;
    end else begin
      ing_held_q <= (ing_held_q & ~rel_hot) | open_hot;
      if (trig_now) begin
        ing_trg_q <= trg_rel | slot_hot;
        ing_old_q <= (trg_rel == 2'b00) ? open_win_pre[0] : old_rel;
      end else begin
        ing_trg_q <= trg_rel;
        ing_old_q <= old_rel;
      end
    end
  end

  always @(posedge clk) begin
    if (opening) ing_held_win_q[win[0]] <= win;
  end

  // SAMPLE AND FAULT OUTPUTS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_smp_vld   <= 1'b0;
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
      ing_smp_vld   <= commit;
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
      ing_smp_cav <= cav;
      ing_smp_seq <= seq;
      ing_smp_data[GQ_SMP_PI_LSB+:GQ_IQ_W] <= ing_b0_probe_q[GQ_B0_PI_LSB-GQ_B0_PQ_LSB+:GQ_IQ_W];
      ing_smp_data[GQ_SMP_PQ_LSB+:GQ_IQ_W] <= ing_b0_probe_q[0+:GQ_IQ_W];
      ing_smp_data[GQ_SMP_FI_LSB+:GQ_IQ_W] <= s_axis_tdata[GQ_B1_FI_LSB+:GQ_IQ_W];
      ing_smp_data[GQ_SMP_FQ_LSB+:GQ_IQ_W] <= s_axis_tdata[GQ_B1_FQ_LSB+:GQ_IQ_W];
      ing_smp_data[GQ_SMP_RI_LSB+:GQ_IQ_W] <= s_axis_tdata[GQ_B1_RI_LSB+:GQ_IQ_W];
      ing_smp_data[GQ_SMP_RQ_LSB+:GQ_IQ_W] <= s_axis_tdata[GQ_B1_RQ_LSB+:GQ_IQ_W];
    end
  end

endmodule
