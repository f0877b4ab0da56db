// Static per-tick schedule of the network engine with its deadline monitor.
module gq_seq (
    clk,
    rst_n,
    trig,
    trig_slot,
    trig_valid,
    flt_cav,
    trig_recover,
    hs_init_done,
    ws_init_done,
    sq_init_done,
    sq_win,
    sq_win_layer,
    sq_win_cav,
    sq_slot,
    sq_valid,
    sq_end,
    sq_skip,
    sq_flush,
    ws_ld_busy,
    sq_ld_start,
    sq_ld_layer,
    sq_wt_flip,
    hd_score,
    cfg_deadline,
    max_lat_clr,
    sq_dec_vld,
    sq_dec_cav,
    sq_dec_score,
    sq_eval_done,
    sq_eval_valid,
    sq_eval_latency,
    sq_boundary,
    sq_deadline_miss,
    sq_max_latency
);

  parameter N_CAV = 8;
  parameter N_CH = 32;
  parameter N_LAYERS = 6;

  /* verilator lint_off UNUSEDPARAM */  // shared constants, most are not used here
  `include "gq_defs.vh"
  `include "gq_derived.vh"
  `include "gq_net.vh"
  /* verilator lint_on UNUSEDPARAM */

  function integer max2(input integer a, input integer b);
    max2 = a > b ? a : b;
  endfunction

  // SCHEDULE
  // Offsets count from the first feature read of the evaluation. A layer starts
  // once the previous layer's outputs for its first cavity are buffered, the
  // previous layer has left the array and the weights have loaded.
  localparam FLIP_GAP = 1;  // idle cycle between last MAC cycle and flip
  localparam RQ_SPAN = GQ_MC_LATENCY + GQ_RQ_LATENCY + RQ_GROUPS;
  localparam S1 = max2(
      GQ_HS_MAC_DELAY + SLICES_L0 - 1 + RQ_SPAN,
      (N_CAV - 1) * WINDOW_PERIOD_L0 + SLICES_L0 + FLIP_GAP
  );
  localparam LD_OFS = max2(0, RQ_SPAN - 2 - GQ_LD_LATENCY - WROWS_LN);
  localparam T_LAYER = max2(
      max2(
          (N_CAV - 1) * WINDOW_PERIOD_LN + SLICES_LN + FLIP_GAP,
          GQ_HS_MAC_DELAY + SLICES_LN - 1 + RQ_SPAN
      ),
      LD_OFS + GQ_LD_LATENCY + LROWS_LN + 1
  );
  localparam S_LAST = S1 + (N_LAYERS - 2) * T_LAYER;
  localparam DEC_LAST = S_LAST + GQ_HS_MAC_DELAY + (N_CAV - 1) * WINDOW_PERIOD_LN + SLICES_LN - 1 +
      RQ_SPAN - 1 + GQ_HD_LATENCY;
  localparam DEC_REL = DEC_LAST - S_LAST;
  localparam LEN_MAX = max2(max2(S1, T_LAYER), DEC_REL + 2);
  localparam CYC_W = $clog2(LEN_MAX + 1);
  localparam STEP_W = $clog2(WINDOW_PERIOD_LN + 1);
  localparam WINDOW_CAV_W = CAV_W + 1;
  localparam PRELOAD_W = $clog2(GQ_LD_LATENCY + LROWS_LN + 1);

  localparam S1_END = S1 - 1;
  localparam T_END = T_LAYER - 1;
  localparam BOUND_REL = DEC_REL + 1;
  localparam FLIP_REL = GQ_HS_MAC_DELAY - 1;
  localparam LOAD_REL = GQ_HS_MAC_DELAY + LD_OFS;
  localparam READ_REL = (N_CAV - 1) * WINDOW_PERIOD_L0 + 1;  // features of the last cavity taken
  localparam PERIOD_L0_END = WINDOW_PERIOD_L0 - 1;
  localparam PERIOD_LN_END = WINDOW_PERIOD_LN - 1;

  localparam [CYC_W-1:0] C_S1_END = S1_END[CYC_W-1:0];
  localparam [CYC_W-1:0] C_T_END = T_END[CYC_W-1:0];
  localparam [CYC_W-1:0] C_DEC = DEC_REL[CYC_W-1:0];  // last decision
  localparam [CYC_W-1:0] C_BOUND = BOUND_REL[CYC_W-1:0];
  localparam [CYC_W-1:0] C_FLIP = FLIP_REL[CYC_W-1:0];
  localparam [CYC_W-1:0] C_LOAD = LOAD_REL[CYC_W-1:0];
  localparam [CYC_W-1:0] C_READ_END = READ_REL[CYC_W-1:0];
  localparam [STEP_W-1:0] C_PERIOD_L0_END = PERIOD_L0_END[STEP_W-1:0];
  localparam [STEP_W-1:0] C_PERIOD_LN_END = PERIOD_LN_END[STEP_W-1:0];

  localparam LAYER_END = N_LAYERS - 1;
  localparam PRELOAD_L0 = GQ_LD_LATENCY + LROWS_L0 - 1;
  localparam PRELOAD_L1 = GQ_LD_LATENCY + LROWS_LN - 1;
  localparam AGE_START = GQ_FE_LATENCY - 1;

  localparam [WINDOW_CAV_W-1:0] C_NCAV = N_CAV[WINDOW_CAV_W-1:0];
  localparam [GQ_LAYER_W-1:0] C_LAST_LAYER = LAYER_END[GQ_LAYER_W-1:0];
  localparam [GQ_LAYER_W-1:0] C_HEAD = N_LAYERS[GQ_LAYER_W-1:0];
  localparam [PRELOAD_W-1:0] C_PRELOAD_WAIT = GQ_PRELOAD_WAIT[PRELOAD_W-1:0];
  localparam [PRELOAD_W-1:0] C_PRELOAD_L0 = PRELOAD_L0[PRELOAD_W-1:0];
  localparam [PRELOAD_W-1:0] C_PRELOAD_L1 = PRELOAD_L1[PRELOAD_W-1:0];
  localparam [PRELOAD_W-1:0] C_PRELOAD_HEAD = GQ_LD_LATENCY[PRELOAD_W-1:0];
  localparam [GQ_LATENCY_W-1:0] C_TRIGGER_AGE = GQ_TRIGGER_AGE[GQ_LATENCY_W-1:0];
  localparam [GQ_LATENCY_W-1:0] C_AGE_START = AGE_START[GQ_LATENCY_W-1:0];
  localparam [GQ_LATENCY_W-1:0] C_AGE_MAX = {GQ_LATENCY_W{1'b1}};

  // STATES
  localparam [1:0] ST_INIT = 2'd0;
  localparam [1:0] ST_PRELOAD = 2'd1;
  localparam [1:0] ST_IDLE = 2'd2;
  localparam [1:0] ST_RUN = 2'd3;

  // PRELOAD STEPS
  localparam [2:0] PRELOAD_LOAD0 = 3'd0;
  localparam [2:0] PRELOAD_FLIP0 = 3'd1;
  localparam [2:0] PRELOAD_LOAD1 = 3'd2;
  localparam [2:0] PRELOAD_HEAD = 3'd3;
  localparam [2:0] PRELOAD_DONE = 3'd4;

  input wire clk;
  input wire rst_n;
  input wire trig;
  input wire trig_slot;
  input wire [N_CAV-1:0] trig_valid;
  input wire [N_CAV-1:0] flt_cav;
  input wire trig_recover;
  input wire hs_init_done;
  input wire ws_init_done;
  output wire sq_init_done;
  output wire sq_win;
  output wire [GQ_LAYER_W-1:0] sq_win_layer;
  output wire [CAV_W-1:0] sq_win_cav;
  output wire sq_slot;
  output wire [N_CAV-1:0] sq_valid;
  output wire sq_end;
  output wire [N_CAV-1:0] sq_skip;
  output wire sq_flush;
  input wire ws_ld_busy;
  output wire sq_ld_start;
  output wire [GQ_LAYER_W-1:0] sq_ld_layer;
  output wire sq_wt_flip;
  input wire [GQ_SCORE_W-1:0] hd_score;
  input wire [GQ_LIMIT_W-1:0] cfg_deadline;
  input wire max_lat_clr;
  output wire sq_dec_vld;
  output wire [CAV_W-1:0] sq_dec_cav;
  output wire [GQ_SCORE_W-1:0] sq_dec_score;
  output wire sq_eval_done;
  output wire [N_CAV-1:0] sq_eval_valid;
  output reg [GQ_LATENCY_W-1:0] sq_eval_latency;
  output wire sq_boundary;
  output reg sq_deadline_miss;
  output reg [GQ_LATENCY_W-1:0] sq_max_latency;

  // VOTED STATE
  // Everything that decides the cavity of a window or decision, or whether it
  // is issued, is voted. The latency counters only time and report, so they
  // stay single.
  localparam QUEUE_W = 3 + 2 * N_CAV + GQ_LATENCY_W;
  localparam SCHED_W = 5 + PRELOAD_W + GQ_LAYER_W + CYC_W + STEP_W + WINDOW_CAV_W;
  localparam EVAL_W = 2 + 2 * N_CAV;

  // TRIGGER QUEUE
  // Two entries cover every case that the two window buffers allow. Entry 0 is
  // the oldest.
  wire                    sq_queue0_q;
  wire                    sq_queue1_q;
  wire                    sq_queue0_slot_q;
  wire                    sq_queue1_slot_q;
  wire [       N_CAV-1:0] sq_queue0_mask_q;
  wire [       N_CAV-1:0] sq_queue1_mask_q;
  wire [       N_CAV-1:0] sq_queue0_skip_q;
  wire [       N_CAV-1:0] sq_queue1_skip_q;
  wire                    sq_queue0_flush_q;
  wire                    sq_queue1_flush_q;
  wire [GQ_LATENCY_W-1:0] sq_queue0_age_q;
  wire [GQ_LATENCY_W-1:0] sq_queue1_age_q;
  reg                     sq_queue0_d;
  reg                     sq_queue1_d;
  reg                     sq_queue0_slot_d;
  reg                     sq_queue1_slot_d;
  reg  [       N_CAV-1:0] sq_queue0_mask_d;
  reg  [       N_CAV-1:0] sq_queue1_mask_d;
  reg  [       N_CAV-1:0] sq_queue0_skip_d;
  reg  [       N_CAV-1:0] sq_queue1_skip_d;
  reg                     sq_queue0_flush_d;
  reg                     sq_queue1_flush_d;
  reg  [GQ_LATENCY_W-1:0] sq_queue0_age_d;
  reg  [GQ_LATENCY_W-1:0] sq_queue1_age_d;
  wire [             1:0] sq_state_q;
  wire                    sq_start;
  wire [GQ_LATENCY_W-1:0] sq_queue0_age;
  wire [GQ_LATENCY_W-1:0] sq_queue1_age;

  assign sq_queue0_age = sq_queue0_age_q == C_AGE_MAX ? C_AGE_MAX : sq_queue0_age_q + 1'b1;
  assign sq_queue1_age = sq_queue1_age_q == C_AGE_MAX ? C_AGE_MAX : sq_queue1_age_q + 1'b1;
  assign sq_start = sq_state_q == ST_IDLE && sq_queue0_q && sq_queue0_age_q >= C_AGE_START;

  always @(*) begin
    sq_queue0_d       = sq_queue0_q;
    sq_queue1_d       = sq_queue1_q;
    sq_queue0_slot_d  = sq_queue0_slot_q;
    sq_queue1_slot_d  = sq_queue1_slot_q;
    sq_queue0_mask_d  = sq_queue0_mask_q;
    sq_queue1_mask_d  = sq_queue1_mask_q;
    sq_queue0_age_d   = sq_queue0_age;
    sq_queue1_age_d   = sq_queue1_age;
    sq_queue0_flush_d = sq_queue0_flush_q;
    sq_queue1_flush_d = sq_queue1_flush_q;

    if (sq_start) begin
      sq_queue0_d       = sq_queue1_q || trig;
      sq_queue0_slot_d  = sq_queue1_q ? sq_queue1_slot_q : trig_slot;
      sq_queue0_mask_d  = sq_queue1_q ? sq_queue1_mask_q : trig_valid;
      sq_queue0_age_d   = sq_queue1_q ? sq_queue1_age : C_TRIGGER_AGE;
      sq_queue0_flush_d = sq_queue1_q && sq_queue1_flush_q;
      sq_queue1_d       = sq_queue1_q && trig;
      sq_queue1_slot_d  = trig_slot;
      sq_queue1_mask_d  = trig_valid;
      sq_queue1_age_d   = C_TRIGGER_AGE;
      sq_queue1_flush_d = 1'b0;
    end else if (trig && !sq_queue0_q) begin
      sq_queue0_d       = 1'b1;
      sq_queue0_slot_d  = trig_slot;
      sq_queue0_mask_d  = trig_valid;
      sq_queue0_age_d   = C_TRIGGER_AGE;
      sq_queue0_flush_d = 1'b0;
    end else if (trig && !sq_queue1_q) begin
      sq_queue1_d       = 1'b1;
      sq_queue1_slot_d  = trig_slot;
      sq_queue1_mask_d  = trig_valid;
      sq_queue1_age_d   = C_TRIGGER_AGE;
      sq_queue1_flush_d = 1'b0;
    end

    // recovered window buffers
    if (trig_recover) begin
      sq_queue0_mask_d  = {N_CAV{1'b0}};
      sq_queue1_mask_d  = {N_CAV{1'b0}};
      sq_queue0_flush_d = sq_queue0_d;
      sq_queue1_flush_d = sq_queue1_d;
    end
  end

  // STREAM FAULTS
  // Mark a cavity that faults after its trigger, because that evaluation's
  // window predates the discontinuity and must not count toward the refill.
  wire [N_CAV-1:0] sq_skip_q;
  reg  [N_CAV-1:0] sq_skip_d;

  always @(*) begin
    if (sq_start) begin
      sq_skip_d        = sq_queue0_skip_q | flt_cav;
      sq_queue0_skip_d = (sq_queue1_q ? sq_queue1_skip_q : {N_CAV{1'b0}}) | flt_cav;
      sq_queue1_skip_d = flt_cav;
    end else begin
      sq_skip_d        = sq_skip_q | flt_cav;
      sq_queue0_skip_d = (sq_queue0_q ? sq_queue0_skip_q : {N_CAV{1'b0}}) | flt_cav;
      sq_queue1_skip_d = (sq_queue1_q ? sq_queue1_skip_q : {N_CAV{1'b0}}) | flt_cav;
    end
  end

  gq_tmr_reg #(
      .W  (QUEUE_W),
      .RST({QUEUE_W{1'b0}})
  ) u_queue0 (
      .clk(clk),
      .rst_n(rst_n),
      .we(1'b1),
      .d({
        sq_queue0_d,
        sq_queue0_slot_d,
        sq_queue0_mask_d,
        sq_queue0_skip_d,
        sq_queue0_flush_d,
        sq_queue0_age_d
      }),
      .q({
        sq_queue0_q,
        sq_queue0_slot_q,
        sq_queue0_mask_q,
        sq_queue0_skip_q,
        sq_queue0_flush_q,
        sq_queue0_age_q
      })
  );

  gq_tmr_reg #(
      .W  (QUEUE_W),
      .RST({QUEUE_W{1'b0}})
  ) u_queue1 (
      .clk(clk),
      .rst_n(rst_n),
      .we(1'b1),
      .d({
        sq_queue1_d,
        sq_queue1_slot_d,
        sq_queue1_mask_d,
        sq_queue1_skip_d,
        sq_queue1_flush_d,
        sq_queue1_age_d
      }),
      .q({
        sq_queue1_q,
        sq_queue1_slot_q,
        sq_queue1_mask_q,
        sq_queue1_skip_q,
        sq_queue1_flush_q,
        sq_queue1_age_q
      })
  );

  // STATE
  wire [             2:0] sq_preload_q;
  wire [   PRELOAD_W-1:0] sq_preload_timer_q;
  wire [  GQ_LAYER_W-1:0] sq_layer_q;
  wire [       CYC_W-1:0] sq_layer_cycle_q;
  wire [      STEP_W-1:0] sq_step_q;
  wire [WINDOW_CAV_W-1:0] sq_window_cav_q;
  reg  [             1:0] sq_state_d;
  reg  [             2:0] sq_preload_d;
  reg  [   PRELOAD_W-1:0] sq_preload_timer_d;
  reg  [  GQ_LAYER_W-1:0] sq_layer_d;
  reg  [       CYC_W-1:0] sq_layer_cycle_d;
  reg  [      STEP_W-1:0] sq_step_d;
  reg  [WINDOW_CAV_W-1:0] sq_window_cav_d;
  wire                    sq_run;
  wire                    sq_layer0;
  wire                    sq_last_layer;
  wire [       CYC_W-1:0] sq_layer_end;
  wire                    sq_step_end;
  wire                    sq_preload_load;
  wire                    sq_preload_flip;
  wire [  GQ_LAYER_W-1:0] sq_preload_layer;
  wire                    sq_done_next;
  wire                    sq_bound_next;

  assign sq_run = sq_state_q == ST_RUN;
  assign sq_layer0 = sq_layer_q == {GQ_LAYER_W{1'b0}};
  assign sq_last_layer = sq_layer_q == C_LAST_LAYER;
  assign sq_layer_end = sq_layer0 ? C_S1_END : sq_last_layer ? C_BOUND : C_T_END;
  assign sq_step_end = sq_step_q == (sq_layer0 ? C_PERIOD_L0_END : C_PERIOD_LN_END);
  assign sq_done_next = sq_run && sq_last_layer && sq_layer_cycle_q == C_DEC;
  assign sq_bound_next = (sq_state_q == ST_INIT && sq_init_done) ||
      (sq_run && sq_last_layer && sq_layer_cycle_q == C_BOUND);

  // preload loads and flip
  assign sq_preload_load = sq_state_q == ST_PRELOAD && sq_preload_timer_q == {PRELOAD_W{1'b0}} &&
      !ws_ld_busy && (sq_preload_q == PRELOAD_LOAD0 || sq_preload_q == PRELOAD_LOAD1 ||
                      sq_preload_q == PRELOAD_HEAD);
  assign sq_preload_flip = sq_state_q == ST_PRELOAD && sq_preload_timer_q == {PRELOAD_W{1'b0}} &&
      sq_preload_q == PRELOAD_FLIP0;
  assign sq_preload_layer = sq_preload_q == PRELOAD_LOAD0 ? {GQ_LAYER_W{1'b0}} :
      sq_preload_q == PRELOAD_LOAD1 ? {{(GQ_LAYER_W - 1) {1'b0}}, 1'b1} : C_HEAD;

  always @(*) begin
    sq_state_d         = sq_state_q;
    sq_preload_d       = sq_preload_q;
    sq_preload_timer_d = sq_preload_timer_q;
    sq_layer_d         = sq_layer_q;
    sq_layer_cycle_d   = sq_layer_cycle_q;
    sq_step_d          = sq_step_q;
    sq_window_cav_d    = sq_window_cav_q;

    if (sq_preload_timer_q != {PRELOAD_W{1'b0}}) sq_preload_timer_d = sq_preload_timer_q - 1'b1;

    case (sq_state_q)
      ST_INIT: begin
        if (sq_init_done) begin
          sq_state_d         = ST_PRELOAD;
          sq_preload_d       = PRELOAD_LOAD0;
          sq_preload_timer_d = C_PRELOAD_WAIT;
        end
      end

      ST_PRELOAD: begin
        if (sq_preload_load) begin
          sq_preload_d = sq_preload_q + 1'b1;
          sq_preload_timer_d = sq_preload_q == PRELOAD_LOAD0 ? C_PRELOAD_L0 :
              sq_preload_q == PRELOAD_LOAD1 ? C_PRELOAD_L1 : C_PRELOAD_HEAD;
        end else if (sq_preload_flip) begin
          sq_preload_d = PRELOAD_LOAD1;
        end else if (sq_preload_q == PRELOAD_DONE && sq_preload_timer_q == {PRELOAD_W{1'b0}}) begin
          sq_state_d = ST_IDLE;
        end
      end

      ST_IDLE: begin
        if (sq_start) begin
          sq_state_d = ST_RUN;
          sq_layer_d = {GQ_LAYER_W{1'b0}};
          sq_layer_cycle_d = {CYC_W{1'b0}};
          sq_step_d = {STEP_W{1'b0}};
          sq_window_cav_d = {WINDOW_CAV_W{1'b0}};
        end
      end

      default: begin
        if (sq_layer_cycle_q == sq_layer_end) begin
          sq_layer_cycle_d = {CYC_W{1'b0}};
          sq_step_d = {STEP_W{1'b0}};
          sq_window_cav_d = {WINDOW_CAV_W{1'b0}};
          if (sq_last_layer) begin
            sq_state_d         = ST_PRELOAD;
            sq_preload_d       = PRELOAD_LOAD0;
            sq_preload_timer_d = C_PRELOAD_WAIT;
          end else begin
            sq_layer_d = sq_layer_q + 1'b1;
          end
        end else begin
          sq_layer_cycle_d = sq_layer_cycle_q + 1'b1;
          if (sq_step_end) begin
            sq_step_d = {STEP_W{1'b0}};
            if (sq_window_cav_q != C_NCAV) sq_window_cav_d = sq_window_cav_q + 1'b1;
          end else begin
            sq_step_d = sq_step_q + 1'b1;
          end
        end
      end
    endcase
  end

  gq_tmr_reg #(
      .W  (SCHED_W),
      .RST({ST_INIT, PRELOAD_LOAD0, {(SCHED_W - 5) {1'b0}}})
  ) u_sched (
      .clk(clk),
      .rst_n(rst_n),
      .we(1'b1),
      .d({
        sq_state_d,
        sq_preload_d,
        sq_preload_timer_d,
        sq_layer_d,
        sq_layer_cycle_d,
        sq_step_d,
        sq_window_cav_d
      }),
      .q({
        sq_state_q,
        sq_preload_q,
        sq_preload_timer_q,
        sq_layer_q,
        sq_layer_cycle_q,
        sq_step_q,
        sq_window_cav_q
      })
  );

  // WINDOWS, LOADS AND FLIPS
  wire sq_run_load;

  assign sq_win       = sq_run && sq_step_q == {STEP_W{1'b0}} && sq_window_cav_q != C_NCAV;
  assign sq_win_layer = sq_layer_q;
  assign sq_win_cav   = sq_window_cav_q[CAV_W-1:0];
  assign sq_run_load  = sq_run && !sq_layer0 && !sq_last_layer && sq_layer_cycle_q == C_LOAD;
  assign sq_ld_start  = sq_preload_load || sq_run_load;
  assign sq_ld_layer  = sq_run ? sq_layer_q + 1'b1 : sq_preload_layer;
  assign sq_wt_flip   = sq_preload_flip || (sq_run && !sq_layer0 && sq_layer_cycle_q == C_FLIP);

  // EVALUATION
  // A recovery flushes the running evaluation only while it has features
  // left to take, because a finished read has already released its buffer.
  // The cavities taken before the recovery keep their valid mark.
  wire                sq_slot_q;
  wire    [N_CAV-1:0] sq_valid_q;
  wire                sq_flush_q;
  wire                sq_slot_d;
  wire    [N_CAV-1:0] sq_valid_d;
  wire                sq_flush_d;
  wire                sq_reading;
  wire                sq_flush_now;
  reg     [N_CAV-1:0] sq_taken;
  integer             take_index;
  /* verilator lint_off UNUSEDSIGNAL */  // compared at the counter's width
  integer             take_at;
  /* verilator lint_on UNUSEDSIGNAL */

  // features taken before this cycle
  always @(*) begin
    for (take_index = 0; take_index < N_CAV; take_index = take_index + 1) begin
      take_at = take_index * WINDOW_PERIOD_L0 + 1;
      sq_taken[take_index] = sq_layer_cycle_q > take_at[CYC_W-1:0];
    end
  end

  assign sq_reading = sq_start || (sq_run && sq_layer0 && sq_layer_cycle_q <= C_READ_END);
  assign sq_flush_now = trig_recover && sq_reading;
  assign sq_slot_d = sq_start ? sq_queue0_slot_q : sq_slot_q;
  assign sq_valid_d = sq_start ? (trig_recover ? {N_CAV{1'b0}} : sq_queue0_mask_q) :
      sq_flush_now ? sq_valid_q & sq_taken : sq_valid_q;
  assign sq_flush_d = sq_flush_now || (sq_start ? sq_queue0_flush_q : sq_flush_q);

  gq_tmr_reg #(
      .W  (EVAL_W),
      .RST({EVAL_W{1'b0}})
  ) u_eval (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (1'b1),
      .d    ({sq_slot_d, sq_valid_d, sq_skip_d, sq_flush_d}),
      .q    ({sq_slot_q, sq_valid_q, sq_skip_q, sq_flush_q})
  );

  // Init, done and boundary are voted like the schedule, because they gate the
  // first preload, move the rings on and let a swap in.
  gq_tmr_reg #(
      .W  (3),
      .RST(3'b000)
  ) u_events (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (1'b1),
      .d    ({hs_init_done && ws_init_done, sq_done_next, sq_bound_next}),
      .q    ({sq_init_done, sq_eval_done, sq_boundary})
  );

  assign sq_slot       = sq_slot_q;
  assign sq_valid      = sq_valid_q;
  assign sq_end        = sq_eval_done;
  assign sq_skip       = sq_skip_q;
  assign sq_flush      = sq_flush_q || sq_flush_now;
  assign sq_eval_valid = sq_valid_q;

  // DECISIONS
  // Strobe and cavity are decoded from the voted counter into their own voted
  // group, so no datapath upset can drop, add or move a decision.
  localparam DEC_FIRST = DEC_REL - (N_CAV - 1) * WINDOW_PERIOD_LN;

  reg                 sq_dec_vld_d;
  reg     [CAV_W-1:0] sq_dec_cav_d;
  integer             dec_index;
  /* verilator lint_off UNUSEDSIGNAL */  // compared at the counter's width
  integer             dec_at;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(*) begin
    sq_dec_vld_d = 1'b0;
    sq_dec_cav_d = {CAV_W{1'b0}};
    for (dec_index = 0; dec_index < N_CAV; dec_index = dec_index + 1) begin
      dec_at = DEC_FIRST - 1 + dec_index * WINDOW_PERIOD_LN;
      if (sq_run && sq_last_layer && sq_layer_cycle_q == dec_at[CYC_W-1:0]) begin
        sq_dec_vld_d = 1'b1;
        sq_dec_cav_d = dec_index[CAV_W-1:0];
      end
    end
  end

  gq_tmr_reg #(
      .W  (1 + CAV_W),
      .RST({(1 + CAV_W) {1'b0}})
  ) u_dec (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (1'b1),
      .d    ({sq_dec_vld_d, sq_dec_cav_d}),
      .q    ({sq_dec_vld, sq_dec_cav})
  );

  assign sq_dec_score = hd_score;

  // DEADLINE MONITOR
  wire dm_due;

  gq_deadline #(
      .N_CAV(N_CAV)
  ) u_deadline (
      .clk            (clk),
      .rst_n          (rst_n),
      .trig           (trig),
      .sq_start       (sq_start),
      .sq_queue0_q    (sq_queue0_q),
      .sq_queue0_age_q(sq_queue0_age_q),
      .sq_queue1_q    (sq_queue1_q),
      .sq_queue1_age_q(sq_queue1_age_q),
      .sq_eval_done   (sq_eval_done),
      .sq_dec_vld     (sq_dec_vld),
      .sq_dec_cav     (sq_dec_cav),
      .cfg_deadline   (cfg_deadline),
      .dm_due         (dm_due)
  );

  // LATENCY
  reg [GQ_LATENCY_W-1:0] sq_latency_q;  // cycles since the reference cycle

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_latency_q     <= {GQ_LATENCY_W{1'b0}};
      sq_deadline_miss <= 1'b0;
      sq_max_latency   <= {GQ_LATENCY_W{1'b0}};
      sq_eval_latency  <= {GQ_LATENCY_W{1'b0}};
    end else begin
      if (sq_start) sq_latency_q <= sq_queue0_age;
      else if (sq_latency_q != C_AGE_MAX) sq_latency_q <= sq_latency_q + 1'b1;

      sq_deadline_miss <= dm_due;

      if (max_lat_clr) sq_max_latency <= sq_dec_vld ? sq_latency_q : {GQ_LATENCY_W{1'b0}};
      else if (sq_dec_vld && sq_latency_q > sq_max_latency) sq_max_latency <= sq_latency_q;

      if (sq_start) sq_eval_latency <= {GQ_LATENCY_W{1'b0}};
      else if (sq_dec_vld && sq_latency_q > sq_eval_latency) sq_eval_latency <= sq_latency_q;
    end
  end

endmodule
