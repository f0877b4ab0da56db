module gq_seq_fv (
    input logic          clk,
    input logic          trig,
    input logic          trig_slot,
    input logic [   1:0] trig_valid,
    input logic [   1:0] flt_cav,
    input logic          trig_recover,
    input logic          hs_init_done,
    input logic          ws_init_done,
    input logic [  15:0] cfg_deadline,
    input logic          max_lat_clr,
    input logic [ 127:0] mac_act,
    input logic [2047:0] mac_wt,
    input logic [ 511:0] bias,
    input logic [ 511:0] mult,
    input logic [  95:0] shift,
    input logic [ 127:0] hw,
    input logic [  31:0] hbias,
    input logic [  31:0] hmult,
    input logic [   5:0] hshift,
    input logic          dec_drop,
    input logic [   1:0] queue_drop,
    input logic [   1:0] timer_copy,
    input logic [  59:0] timer_bad
);

  localparam int N_CAV = 2;
  localparam int N_CH = 16;
  localparam int N_LAYERS = 4;

  /* verilator lint_off UNUSEDPARAM */
  `include "gq_defs.vh"
  `include "gq_derived.vh"
  `include "gq_net.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int TAG_W = GQ_LAYER_W + CAV_W;
  localparam int AGE_W = 12;
  localparam int AGE_MAX = (1 << AGE_W) - 1;

  // Window to decision of the same cavity in the last layer, from the
  // declared unit latencies: MAC pass, array, requantizer groups and head.
  localparam int PIPE_LAT = GQ_HS_MAC_DELAY + SLICES_LN - 1 + GQ_MC_LATENCY + GQ_RQ_LATENCY +
      RQ_GROUPS - 1 + GQ_HD_LATENCY;

  // Limits taken from the specification: the init pass takes at most 1,024
  // cycles, and DEADLINE resets to the decision bound after the reference.
  localparam int INIT_MAX = 1024;
  localparam int DEC_BOUND = GQ_DEADLINE_RST;
  localparam int START_BOUND = INIT_MAX + DEC_BOUND;

  // RESET
  logic rst_n;
  logic started;

  initial started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  assign rst_n = started;

  // SEQUENCER
  logic                    sq_init_done;
  logic                    sq_win;
  logic [  GQ_LAYER_W-1:0] sq_win_layer;
  logic [       CAV_W-1:0] sq_win_cav;
  logic                    sq_slot;
  logic [       N_CAV-1:0] sq_valid;
  logic                    sq_flush;
  logic                    sq_end;
  logic                    ws_ld_busy;
  logic                    sq_ld_start;
  logic [  GQ_LAYER_W-1:0] sq_ld_layer;
  logic                    sq_wt_flip;
  logic                    hd_vld;
  logic [       CAV_W-1:0] hd_cav;
  logic [  GQ_SCORE_W-1:0] hd_score;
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
      .trig_valid      (trig_valid),
      .flt_cav         (flt_cav),
      .trig_recover    (trig_recover),
      .hs_init_done    (hs_init_done),
      .ws_init_done    (ws_init_done),
      .sq_init_done    (sq_init_done),
      .sq_win          (sq_win),
      .sq_win_layer    (sq_win_layer),
      .sq_win_cav      (sq_win_cav),
      .sq_slot         (sq_slot),
      .sq_valid        (sq_valid),
      .sq_end          (sq_end),
      .sq_skip         (),
      .sq_flush        (sq_flush),
      .ws_ld_busy      (ws_ld_busy),
      .sq_ld_start     (sq_ld_start),
      .sq_ld_layer     (sq_ld_layer),
      .sq_wt_flip      (sq_wt_flip),
      .hd_score        (hd_score),
      .cfg_deadline    (cfg_deadline),
      .max_lat_clr     (max_lat_clr),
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

  // TWO-COPY UPSETS
  // Copies a and b of the decision strobe and of both queue entries are cut
  // points in seq.sby, and follow copy c here. While dec_drop or queue_drop[k]
  // is high, both show the strobe or the valid bit of entry k cleared, which
  // outvotes copy c for that cycle, as an upset of two copies would.
  localparam int DEC_W = 1 + CAV_W;
  localparam int QUEUE_W = 3 + 2 * N_CAV + GQ_LATENCY_W;

  logic [  DEC_W-1:0] dec_copy;
  logic [QUEUE_W-1:0] queue0_copy;
  logic [QUEUE_W-1:0] queue1_copy;
  logic [  DEC_W-1:0] dec_upset;
  logic [QUEUE_W-1:0] queue0_upset;
  logic [QUEUE_W-1:0] queue1_upset;
  logic [        1:0] queue_lost;

  assign dec_copy = u_seq.u_dec.u_copy_c.state_q;
  assign queue0_copy = u_seq.u_queue0.u_copy_c.state_q;
  assign queue1_copy = u_seq.u_queue1.u_copy_c.state_q;
  assign dec_upset = {dec_copy[DEC_W-1] && !dec_drop, dec_copy[DEC_W-2:0]};
  assign queue0_upset = {queue0_copy[QUEUE_W-1] && !queue_drop[0], queue0_copy[QUEUE_W-2:0]};
  assign queue1_upset = {queue1_copy[QUEUE_W-1] && !queue_drop[1], queue1_copy[QUEUE_W-2:0]};
  assign queue_lost = queue_drop & {queue1_copy[QUEUE_W-1], queue0_copy[QUEUE_W-1]};

  always_comb begin
    assume (u_seq.u_dec.u_copy_a.state_q == dec_upset);
    assume (u_seq.u_dec.u_copy_b.state_q == dec_upset);
    assume (u_seq.u_queue0.u_copy_a.state_q == queue0_upset);
    assume (u_seq.u_queue0.u_copy_b.state_q == queue0_upset);
    assume (u_seq.u_queue1.u_copy_a.state_q == queue1_upset);
    assume (u_seq.u_queue1.u_copy_b.state_q == queue1_upset);
  end

  // DEADLINE TIMER UPSETS
  // The prove and cover_loss tasks make all three copies of the deadline
  // timers cut points. Each copy then shows timer_state, the value every copy
  // loads, except the one that timer_copy names (3 names none), which shows
  // timer_bad for that cycle. One copy can so differ in any bits in every
  // cycle, which takes in every pattern of single-copy upsets.
  localparam int TIMER_W = 3 * (2 + N_CAV + GQ_LATENCY_W);
  localparam int TIMER_VLD = TIMER_W - 3;  // valid bits on top

  logic timer_upset;

`ifdef GQ_FV_TIMER_UPSETS
  logic [TIMER_W-1:0] timer_state;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) timer_state <= '0;
    else timer_state <= u_seq.u_deadline.u_timers.d;
  end

  assign timer_upset = rst_n && timer_copy != 2'd3;

  always_comb begin
    assume (u_seq.u_deadline.u_timers.u_copy_a.state_q ==
            (timer_upset && timer_copy == 2'd0 ? timer_bad : timer_state));
    assume (u_seq.u_deadline.u_timers.u_copy_b.state_q ==
            (timer_upset && timer_copy == 2'd1 ? timer_bad : timer_state));
    assume (u_seq.u_deadline.u_timers.u_copy_c.state_q ==
            (timer_upset && timer_copy == 2'd2 ? timer_bad : timer_state));
  end
`else
  assign timer_upset = 1'b0;
`endif

  // WEIGHT STORE LOADS
  // A load keeps the store busy for one cycle per row of its block.
  logic [6:0] ld_rows_left;
  logic [6:0] ld_rows;

  assign ld_rows = sq_ld_layer == 0 ? 7'(LROWS_L0) :
      int'(sq_ld_layer) < N_LAYERS ? 7'(LROWS_LN) : 7'd1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ld_rows_left <= '0;
    else if (sq_ld_start) ld_rows_left <= ld_rows;
    else if (ld_rows_left != 0) ld_rows_left <= ld_rows_left - 1'b1;
  end

  assign ws_ld_busy = ld_rows_left != 0;

  // HISTORY MAC FEED
  // A window becomes a MAC pass GQ_HS_MAC_DELAY cycles later, one slice a
  // cycle, with the window's layer and cavity as the tag.
  logic             win_d1;
  logic             win_d2;
  logic [TAG_W-1:0] win_tag_d1;
  logic [TAG_W-1:0] win_tag_d2;
  logic             pass_busy;
  logic [      1:0] pass_slice;
  logic [TAG_W-1:0] pass_tag;
  logic             feed_go;
  logic [      1:0] feed_slice;
  logic [TAG_W-1:0] feed_tag;
  logic             feed_last;
  logic             mac_vld;
  logic             mac_first;
  logic             mac_last;
  logic [TAG_W-1:0] mac_tag;

  assign feed_go = win_d2 || pass_busy;
  assign feed_slice = win_d2 ? 2'd0 : pass_slice;
  assign feed_tag = win_d2 ? win_tag_d2 : pass_tag;
  assign feed_last = int'(feed_slice) == (feed_tag[TAG_W-1:CAV_W] == 0 ? SLICES_L0 : SLICES_LN) - 1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_d1     <= 1'b0;
      win_d2     <= 1'b0;
      win_tag_d1 <= '0;
      win_tag_d2 <= '0;
      pass_busy  <= 1'b0;
      pass_slice <= '0;
      pass_tag   <= '0;
      mac_vld    <= 1'b0;
      mac_first  <= 1'b0;
      mac_last   <= 1'b0;
      mac_tag    <= '0;
    end else begin
      win_d1     <= sq_win;
      win_d2     <= win_d1;
      win_tag_d1 <= {sq_win_layer, sq_win_cav};
      win_tag_d2 <= win_tag_d1;
      pass_busy  <= feed_go && !feed_last;
      pass_slice <= feed_slice + 1'b1;
      pass_tag   <= feed_tag;
      mac_vld    <= feed_go;
      mac_first  <= win_d2;
      mac_last   <= feed_go && feed_last;
      mac_tag    <= feed_tag;
    end
  end

  // MAC ARRAY, REQUANTIZER AND HEAD
  logic                            mc_vld;
  logic [               TAG_W-1:0] mc_tag;
  logic [       N_CH*GQ_ACC_W-1:0] mc_acc;
  logic                            rq_csel;
  logic                            rq_vld;
  logic [               TAG_W-1:0] rq_tag;
  logic [                     1:0] rq_grp;
  logic                            rq_last;
  logic [GQ_RQ_LANES*GQ_ACT_W-1:0] rq_data;

  gq_mac_array #(
      .N_CAV   (N_CAV),
      .N_CH    (N_CH),
      .N_LAYERS(N_LAYERS)
  ) u_mac (
      .clk      (clk),
      .rst_n    (rst_n),
      .mac_vld  (mac_vld),
      .mac_first(mac_first),
      .mac_last (mac_last),
      .mac_tag  (mac_tag),
      .mac_act  (mac_act),
      .mac_wt   (mac_wt),
      .mc_vld   (mc_vld),
      .mc_tag   (mc_tag),
      .mc_acc   (mc_acc)
  );

  gq_requant #(
      .N_CAV   (N_CAV),
      .N_CH    (N_CH),
      .N_LAYERS(N_LAYERS)
  ) u_requant (
      .clk    (clk),
      .rst_n  (rst_n),
      .acc_vld(mc_vld),
      .acc_tag(mc_tag),
      .acc    (mc_acc),
      .rq_csel(rq_csel),
      .bias   (bias),
      .mult   (mult),
      .shift  (shift),
      .rq_vld (rq_vld),
      .rq_tag (rq_tag),
      .rq_grp (rq_grp),
      .rq_last(rq_last),
      .rq_data(rq_data)
  );

  gq_head #(
      .N_CAV   (N_CAV),
      .N_CH    (N_CH),
      .N_LAYERS(N_LAYERS)
  ) u_head (
      .clk     (clk),
      .rst_n   (rst_n),
      .rq_vld  (rq_vld),
      .rq_tag  (rq_tag),
      .rq_grp  (rq_grp),
      .rq_last (rq_last),
      .rq_data (rq_data),
      .hw      (hw),
      .hbias   (hbias),
      .hmult   (hmult),
      .hshift  (hshift),
      .hd_vld  (hd_vld),
      .hd_cav  (hd_cav),
      .hd_score(hd_score)
  );

  // The requantizer drops the rest of a vector when the next one arrives
  // before its last group has left, so vectors must be RQ_GROUPS apart.
  logic [2:0] acc_gap;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) acc_gap <= 3'd7;
    else if (mc_vld) acc_gap <= 3'd1;
    else if (acc_gap != 3'd7) acc_gap <= acc_gap + 1'b1;
  end

  // INIT PASS
  // Both init-done inputs rise once and finish within INIT_MAX cycles. The
  // cover build ends the pass at once, because the sequencer only waits for
  // it, and a short pass brings the later evaluations within reach.
  logic             hs_init_prev;
  logic             ws_init_prev;
  logic [AGE_W-1:0] since_reset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hs_init_prev <= 1'b0;
      ws_init_prev <= 1'b0;
      since_reset  <= '0;
    end else begin
      hs_init_prev <= hs_init_done;
      ws_init_prev <= ws_init_done;
      if (since_reset != AGE_W'(AGE_MAX)) since_reset <= since_reset + 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (!hs_init_prev || hs_init_done);
      assume (!ws_init_prev || ws_init_done);
      assume (int'(since_reset) < INIT_MAX || (hs_init_done && ws_init_done));
`ifdef GQ_FV_COVER
      assume (hs_init_done && ws_init_done);
`endif
    end
  end

  // TRIGGER ARRIVALS
  // Triggers are free. The two window buffers hold back the closing beat of
  // a third window, so a stream that keeps to the Trigger rules never sends
  // a trigger that finds two others waiting, but one that breaks them can.
  logic [      2:0] wait_vld;
  logic [AGE_W-1:0] wait_age   [3];
  logic [      2:0] wait_slot;
  logic [N_CAV-1:0] wait_mask  [3];
  logic [      2:0] wait_late;
  logic [      2:0] wait_miss;
  logic [      2:0] wait_flush;
  logic [      2:0] wait_due;
  logic             eval_start;

  // A lost queue entry is matched to its trigger by age, because no two
  // triggers share a reference cycle.
  logic [      2:0] wait_lost;
  logic [      2:0] drop_due;

  // A trigger that finds two others waiting is held in entry 2 for one
  // cycle. An evaluation starts in the cycle before its first window, so the
  // trigger is kept if that window comes in the next cycle and dropped
  // otherwise, raising its miss at once.
  logic             full_drop;

  assign full_drop = wait_vld[2] && !eval_start;

  always_comb begin
    for (int k = 0; k < 3; k++) begin
      wait_lost[k] = wait_vld[k] &&
          ((queue_lost[0] && int'(wait_age[k]) == int'(queue0_copy[GQ_LATENCY_W-1:0])) ||
           (queue_lost[1] && int'(wait_age[k]) == int'(queue1_copy[GQ_LATENCY_W-1:0])));
    end
  end

  // Entry 0 is lost only with entry 1 empty or lost as well. The sequencer
  // does not close the gap that entry 0 alone would leave, so entry 1 would
  // wait for the next trigger. The loss0 task lifts this to show it.
`ifndef GQ_FV_LOSS0
  always_comb begin
    if (rst_n) assume (!(queue_lost[0] && queue1_copy[QUEUE_W-1] && !queue_drop[1]));
  end
`endif

`ifdef GQ_FV_COVER
`ifndef GQ_FV_LOSS0
  // The cover builds send a trigger whenever fewer than two wait.
  always_comb begin
    if (rst_n) assume (trig || wait_vld[1]);
  end
`endif
`endif

  // WAITING TRIGGERS
  // Entry 0 is the oldest trigger whose evaluation has not started. Ages
  // count cycles since the reference cycle.
  assign eval_start = sq_win && sq_win_layer == 0 && sq_win_cav == 0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_vld   <= '0;
      wait_age   <= '{default: '0};
      wait_slot  <= '0;
      wait_mask  <= '{default: '0};
      wait_late  <= '0;
      wait_miss  <= '0;
      wait_flush <= '0;
    end else begin
      automatic logic [2:0] flush = wait_flush;
      automatic logic [2:0] vld = wait_vld;
      automatic logic [AGE_W-1:0] age[3] = wait_age;
      automatic logic [2:0] slot = wait_slot;
      automatic logic [N_CAV-1:0] mask[3] = wait_mask;
      automatic logic [2:0] late = wait_late;
      automatic logic [2:0] miss = wait_miss | wait_due;
      automatic int fill;

      for (int k = 0; k < 3; k++) begin
        if (age[k] != AGE_W'(AGE_MAX)) age[k] = age[k] + 1'b1;
      end
      if (full_drop) begin
        vld[2]  = 1'b0;
        miss[2] = 1'b0;
      end

      // started and lost triggers leave, the rest close up
      for (int k = 2; k >= 0; k--) begin
        if (wait_lost[k] || (k == 0 && eval_start)) begin
          for (int j = k; j < 2; j++) begin
            vld[j]   = vld[j+1];
            age[j]   = age[j+1];
            slot[j]  = slot[j+1];
            mask[j]  = mask[j+1];
            late[j]  = late[j+1];
            miss[j]  = miss[j+1];
            flush[j] = flush[j+1];
          end
          vld[2]  = 1'b0;
          miss[2] = 1'b0;
        end
      end

      fill = vld[0] ? (vld[1] ? 2 : 1) : 0;
      if (trig) begin
        vld[fill]   = 1'b1;
        age[fill]   = AGE_W'(GQ_TRIG_DELAY + 1);
        slot[fill]  = trig_slot;
        mask[fill]  = trig_valid;
        late[fill]  = sq_init_done;
        miss[fill]  = 1'b0;
        flush[fill] = 1'b0;
      end

      // a recovery flushes every waiting trigger and empties its mask
      if (trig_recover) begin
        for (int k = 0; k < 3; k++) begin
          mask[k]  = '0;
          flush[k] = vld[k];
        end
      end

      wait_vld   <= vld;
      wait_age   <= age;
      wait_slot  <= slot;
      wait_mask  <= mask;
      wait_late  <= late;
      wait_miss  <= miss;
      wait_flush <= flush;
    end
  end

  // EVALUATION
  logic                  in_eval;
  logic [     AGE_W-1:0] eval_age;
  logic                  eval_timed;
  logic [GQ_LAYER_W-1:0] next_layer;
  logic [     CAV_W-1:0] next_win_cav;
  logic [           1:0] next_dec;
  logic [     N_CAV-1:0] eval_decided;
  logic [     N_CAV-1:0] dec_now;
  logic                  dec_slot;
  logic                  last_dec_q;
  logic                  done_q;
  logic                  init_boundary;
  logic                  any_eval;
  logic [           1:0] evals;
  logic [           4:0] due           [N_CAV];
  logic                  eval_miss;
  logic                  eval_due;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_eval       <= 1'b0;
      eval_age      <= '0;
      eval_timed    <= 1'b0;
      next_layer    <= '0;
      next_win_cav  <= '0;
      next_dec      <= '0;
      eval_decided  <= '0;
      last_dec_q    <= 1'b0;
      done_q        <= 1'b0;
      init_boundary <= 1'b0;
      any_eval      <= 1'b0;
      evals         <= '0;
      due           <= '{default: '0};
      eval_miss     <= 1'b0;
    end else begin
      if (eval_age != AGE_W'(AGE_MAX)) eval_age <= eval_age + 1'b1;

      if (eval_start) begin
        in_eval    <= 1'b1;
        any_eval   <= 1'b1;
        eval_age   <= wait_age[0] + 1'b1;
        eval_timed <= wait_late[0];
        eval_miss  <= wait_miss[0] || wait_due[0];
        next_dec   <= '0;
        eval_decided <= '0;
        if (evals != 2'd3) evals <= evals + 1'b1;
      end else begin
        if (sq_eval_done) in_eval <= 1'b0;
        if (eval_due) eval_miss <= 1'b1;
      end

      if (sq_win) begin
        if (int'(sq_win_cav) == N_CAV - 1) begin
          next_win_cav <= '0;
          next_layer   <= sq_win_layer + 1'b1;
        end else begin
          next_win_cav <= sq_win_cav + 1'b1;
          next_layer   <= sq_win_layer;
        end
      end

      if (dec_slot) next_dec <= next_dec + 1'b1;
      if (!eval_start) eval_decided <= eval_decided | dec_now;

      for (int c = 0; c < N_CAV; c++) begin
        if (sq_win && int'(sq_win_layer) == N_LAYERS - 1 && int'(sq_win_cav) == c)
          due[c] <= 5'(PIPE_LAT);
        else if (due[c] != 0) due[c] <= due[c] - 1'b1;
      end

      last_dec_q <= due[N_CAV-1] == 5'd1;
      done_q     <= sq_eval_done;
      if (sq_boundary && !done_q) init_boundary <= 1'b1;
    end
  end

  // A decision slot is the cycle in which the schedule gives a decision,
  // whether it comes or is withheld.
  always_comb begin
    dec_slot = 1'b0;
    for (int c = 0; c < N_CAV; c++) if (due[c] == 5'd1) dec_slot = 1'b1;
    dec_now = '0;
    if (sq_dec_vld) dec_now[sq_dec_cav] = 1'b1;
  end

  // DEADLINE MISSES
  // An evaluation, waiting or running, whose latency is at or above the
  // DEADLINE of the cycle and whose decisions are not all in by the end of
  // that cycle, that ends with one outstanding, or whose trigger leaves the
  // queue unstarted, raises one miss in the next cycle, unless it has raised
  // one. A trigger dropped by the full queue raises its miss in the cycle
  // after it arrives. DEADLINE is free in every cycle, so this covers its
  // writes too.
  logic miss_expect_q;

  always_comb begin
    for (int k = 0; k < 3; k++) begin
      wait_due[k] = wait_vld[k] && !(k == 2 && full_drop) && !wait_miss[k] &&
          int'(wait_age[k]) >= int'(cfg_deadline);
    end
    drop_due = wait_lost & ~wait_miss & ~{full_drop, 2'b00};
    eval_due = in_eval && !eval_miss && (eval_decided | dec_now) != '1 &&
        (int'(eval_age) >= int'(cfg_deadline) || sq_eval_done);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) miss_expect_q <= 1'b0;
    else miss_expect_q <= wait_due != '0 || drop_due != '0 || eval_due;
  end

  // FLUSH OF THE RUNNING EVALUATION
  // The evaluation takes the features of cavity c in cycle c * TAKE_PERIOD + 1
  // after its first window, TAKE_PERIOD being the window period of layer 0. A
  // recovery up to the last take flushes it, keeping the valid mark of every
  // cavity taken before the recovery.
  localparam int TAKE_PERIOD = SLICES_L0 > RQ_GROUPS ? SLICES_L0 : RQ_GROUPS;
  localparam int READ_END = (N_CAV - 1) * TAKE_PERIOD + 1;

  logic [      7:0] run_cycle;
  logic             run_flush;
  logic [N_CAV-1:0] run_mask;
  logic [N_CAV-1:0] run_taken;
  logic             reading;
  logic             flush_expect;

  always_comb begin
    for (int c = 0; c < N_CAV; c++) run_taken[c] = int'(run_cycle) > c * TAKE_PERIOD + 1;
  end

  assign reading = eval_start || (in_eval && int'(run_cycle) <= READ_END);
  assign flush_expect = (eval_start ? wait_flush[0] : run_flush) || (trig_recover && reading);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_cycle <= '0;
      run_flush <= 1'b0;
      run_mask  <= '0;
    end else begin
      if (eval_start) run_cycle <= 8'd1;
      else if (in_eval && int'(run_cycle) <= READ_END) run_cycle <= run_cycle + 1'b1;
      run_flush <= flush_expect;
      if (eval_start) run_mask <= trig_recover ? '0 : wait_mask[0];
      else if (trig_recover && reading) run_mask <= run_mask & run_taken;
    end
  end

  // PROPERTIES
  always_comb begin
    if (rst_n) begin
      // nothing lost, nothing invented, in arrival order
      assert (!wait_vld[0] || int'(wait_age[0]) <= START_BOUND);
      assert (!eval_start || wait_vld[0]);
      assert (!eval_start || !in_eval);
      assert (!eval_start || int'(wait_age[0]) >= GQ_FE_LATENCY);
      assert (!eval_start || (sq_slot == wait_slot[0] && sq_valid == wait_mask[0]));

      // a recovery flushes what has not taken its features, and nothing else
      assert (!reading || sq_flush == flush_expect);
      assert (!in_eval || sq_valid == run_mask);

      // every window of the evaluation, layer by layer, in cavity order
      assert (!sq_win || in_eval || eval_start);
      assert (!sq_win || eval_start || (sq_win_layer == next_layer && sq_win_cav == next_win_cav));
      assert (!sq_win || int'(sq_win_layer) < N_LAYERS);

      // one decision per cavity, in cavity order, within the bound, unless withheld
      assert (!sq_dec_vld || in_eval);
      assert (!sq_dec_vld || (int'(next_dec) < N_CAV && sq_dec_cav == next_dec[CAV_W-1:0]));
      assert (!(sq_dec_vld && eval_timed) || int'(eval_age) <= DEC_BOUND);
      for (int c = 0; c < N_CAV; c++) begin
        assert ((sq_dec_vld && int'(sq_dec_cav) == c) == (due[c] == 5'd1 && !dec_drop));
      end

      // one miss for each late evaluation, none for one in time
      assert (sq_deadline_miss == (miss_expect_q || full_drop));

      // done after the last decision, then the boundary
      assert (sq_eval_done == last_dec_q);
      assert (!sq_eval_done ||
              (in_eval && int'(next_dec) == N_CAV && int'(next_layer) == N_LAYERS));
      assert (!done_q || sq_boundary);
      assert (!sq_boundary || done_q || (!init_boundary && !any_eval));

      // abstraction limits
      assert (!(sq_ld_start && ws_ld_busy));
      assert (!(win_d2 && pass_busy));
      assert (!mc_vld || int'(acc_gap) >= RQ_GROUPS);
    end
  end

  // SCHEDULE LENGTHS
  localparam int ST_INIT = 0;
  localparam int ST_PRE = 1;
  localparam int ST_IDLE = 2;
  localparam int ST_RUN = 3;
  localparam int PR_LOAD0 = 0;
  localparam int PR_FLIP0 = 1;
  localparam int PR_LOAD1 = 2;
  localparam int PR_HEAD = 3;
  localparam int PR_DONE = 4;

  // schedule lengths of the sequencer
  function automatic int max2(input int a, input int b);
    return a > b ? a : b;
  endfunction

  localparam int P0 = max2(SLICES_L0, RQ_GROUPS);
  localparam int PN = max2(SLICES_LN, RQ_GROUPS);
  localparam int RQ_SPAN = GQ_MC_LATENCY + GQ_RQ_LATENCY + RQ_GROUPS;
  localparam int S1 = max2(
      GQ_HS_MAC_DELAY + SLICES_L0 - 1 + RQ_SPAN, (N_CAV - 1) * P0 + SLICES_L0 + 1
  );
  localparam int LD_OFS = max2(0, RQ_SPAN - 2 - GQ_LD_LATENCY - WROWS_LN);
  localparam int T_LAYER = max2(
      max2(
          (N_CAV - 1) * PN + SLICES_LN + 1, GQ_HS_MAC_DELAY + SLICES_LN - 1 + RQ_SPAN
      ),
      LD_OFS + GQ_LD_LATENCY + LROWS_LN + 1
  );
  localparam int DEC_REL = GQ_HS_MAC_DELAY + (N_CAV - 1) * PN + SLICES_LN - 1 + RQ_SPAN - 1 +
      GQ_HD_LATENCY;
  localparam int BOUND_REL = DEC_REL + 1;
  localparam int RUN_LEN = S1 + (N_LAYERS - 2) * T_LAYER + BOUND_REL + 1;
  localparam int DEC_ELAPSED = S1 + (N_LAYERS - 2) * T_LAYER + DEC_REL;

  // Preload steps, each bounding the cycles spent in the preload so far
  // together with its timer and the rows still loading.
  localparam int ROWS_MAX = LROWS_L0 > LROWS_LN ? LROWS_L0 : LROWS_LN;
  localparam int PRE_LOAD0 = 2 + ROWS_MAX;
  localparam int PRE_FLIP0 = PRE_LOAD0 + 1 + GQ_LD_LATENCY + LROWS_L0 - 1;
  localparam int PRE_LOAD1 = PRE_FLIP0 + 1;
  localparam int PRE_HEAD = PRE_LOAD1 + 1 + GQ_LD_LATENCY + LROWS_LN - 1;
  localparam int PRE_MAX = PRE_HEAD + 1 + GQ_LD_LATENCY;

  // Cycles from one evaluation start to the next at the earliest. SLACK
  // covers the wait for a trigger's features.
  localparam int SLACK = GQ_FE_LATENCY;
  localparam int NEXT_START = RUN_LEN + PRE_MAX + 2 + SLACK;

`ifdef GQ_FV_PROVE
  // STRENGTHENING
  // Induction needs the wrapper's records tied to the sequencer's own state.
  // These invariants are proved like the properties, so none of them narrows
  // what is proved.

  int   state;
  int   layer;
  int   lcyc;
  int   pre_step;
  int   pre_timer;
  int   rows;
  logic lag;
  int   elapsed;
  int   to_start;
  int   pre_time;

  assign state = int'(u_seq.sq_state_q);
  assign layer = int'(u_seq.sq_layer_q);
  assign lcyc = int'(u_seq.sq_layer_cycle_q);
  assign pre_step = int'(u_seq.sq_preload_q);
  assign pre_timer = int'(u_seq.sq_preload_timer_q);
  assign rows = int'(ld_rows_left);
  assign lag = state == ST_RUN && layer == 0 && lcyc == 0;
  assign elapsed = layer == 0 ? lcyc : S1 + (layer - 1) * T_LAYER + lcyc;

  // Window cavity and step follow the layer cycle until every window of the
  // layer has opened. The step phase after that opens nothing.
  logic steps_ok;

  always_comb begin
    automatic int period = layer == 0 ? P0 : PN;
    automatic int wcav = int'(u_seq.sq_window_cav_q);
    automatic int step = int'(u_seq.sq_step_q);
    steps_ok = step < period && wcav <= N_CAV &&
        (wcav < N_CAV ? lcyc == wcav * period + step : lcyc >= N_CAV * period);
  end

  logic [7:0] pre_cycles;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pre_cycles <= '0;
    else if (state != ST_PRE) pre_cycles <= '0;
    else if (pre_cycles != 8'hff) pre_cycles <= pre_cycles + 1'b1;
  end

  assign pre_time = int'(pre_cycles);

  // deadline timers of the monitor
  localparam int DM_TIMERS = 3;

  logic [DM_TIMERS-1:0] dm_vld;
  logic [DM_TIMERS-1:0] dm_attached;

  assign dm_vld = u_seq.u_deadline.dm_vld_q;
  assign dm_attached = u_seq.u_deadline.dm_attached_q;

  function automatic logic [N_CAV-1:0] dm_done(input int i);
    return u_seq.u_deadline.dm_done_q[i*N_CAV+:N_CAV];
  endfunction

  function automatic logic [GQ_LATENCY_W-1:0] dm_age(input int i);
    return u_seq.u_deadline.dm_age_q[i*GQ_LATENCY_W+:GQ_LATENCY_W];
  endfunction

  // Upper bound on the cycles until the oldest waiting trigger starts.
  always_comb begin
    case (state)
      ST_INIT:
      to_start = u_seq.sq_init_done ? PRE_MAX + 3 + SLACK :
          INIT_MAX + 2 - int'(since_reset) + PRE_MAX + 2 + SLACK;
      ST_PRE: to_start = PRE_MAX - pre_time + 2 + SLACK;
      ST_IDLE:
      to_start = 1 +
          (int'(wait_age[0]) < GQ_FE_LATENCY - 1 ? GQ_FE_LATENCY - 1 - int'(wait_age[0]) : 0);
      default: to_start = RUN_LEN - elapsed + PRE_MAX + 2 + SLACK;
    endcase
  end

  always_comb begin
    if (rst_n) begin
      // init pass
      assert (u_seq.sq_init_done == (hs_init_prev && ws_init_prev));
      assert (int'(since_reset) <= INIT_MAX || (hs_init_prev && ws_init_prev));
      assert (state != ST_INIT || int'(since_reset) <= INIT_MAX + 1);
      assert (state == ST_INIT || u_seq.sq_init_done);
      assert (state != ST_INIT || (!any_eval && !init_boundary && !in_eval));
      assert (!any_eval || init_boundary);
      assert (state == ST_INIT || init_boundary ||
              (state == ST_PRE && pre_time == 0 && sq_boundary && !done_q));

      // sequencer counters
      assert (rows <= ROWS_MAX);
      assert (state != ST_IDLE || rows == 0);
      assert (state != ST_RUN || layer < N_LAYERS);
      assert (state != ST_RUN ||
              lcyc <= (layer == 0 ? S1 - 1 : layer == N_LAYERS - 1 ? BOUND_REL : T_LAYER - 1));
      assert (state != ST_RUN || steps_ok);

      // preload steps
      assert (state != ST_PRE || pre_step <= PR_DONE);
      assert (!(state == ST_PRE && pre_step == PR_LOAD0) ||
              pre_time + pre_timer + rows <= PRE_LOAD0);
      assert (!(state == ST_PRE && pre_step == PR_FLIP0) ||
              (pre_time + pre_timer <= PRE_FLIP0 && rows <= pre_timer));
      assert (!(state == ST_PRE && pre_step == PR_LOAD1) ||
              (pre_time <= PRE_LOAD1 && pre_timer == 0 && rows == 0));
      assert (!(state == ST_PRE && pre_step == PR_HEAD) ||
              (pre_time + pre_timer <= PRE_HEAD && rows <= pre_timer));
      assert (!(state == ST_PRE && pre_step == PR_DONE) ||
              (pre_time + pre_timer <= PRE_MAX && rows <= pre_timer));

      // waiting triggers against the sequencer queue, one cycle behind at a start
      assert (!wait_vld[1] || wait_vld[0]);
      assert (!wait_vld[2] || (wait_vld[1] && int'(wait_age[2]) == GQ_TRIG_DELAY + 1));
      if (lag) begin
        assert (wait_vld[0] && wait_vld[1] == queue0_copy[QUEUE_W-1] &&
                wait_vld[2] == queue1_copy[QUEUE_W-1]);
        assert (int'(wait_age[0]) == int'(u_seq.sq_latency_q));
        assert (!wait_vld[1] ||
                (wait_slot[1] == u_seq.sq_queue0_slot_q && wait_mask[1] == u_seq.sq_queue0_mask_q &&
                 int'(wait_age[1]) == int'(u_seq.sq_queue0_age_q)));
        assert (!wait_vld[2] ||
                (wait_slot[2] == u_seq.sq_queue1_slot_q && wait_mask[2] == u_seq.sq_queue1_mask_q &&
                 int'(wait_age[2]) == int'(u_seq.sq_queue1_age_q)));
        assert (!wait_vld[1] || wait_flush[1] == u_seq.sq_queue0_flush_q);
        assert (!wait_vld[2] || wait_flush[2] == u_seq.sq_queue1_flush_q);
        assert (u_seq.sq_flush_q == wait_flush[0]);
      end else begin
        assert (wait_vld[0] == queue0_copy[QUEUE_W-1] && wait_vld[1] == queue1_copy[QUEUE_W-1]);
        assert (!wait_vld[0] ||
                (wait_slot[0] == u_seq.sq_queue0_slot_q && wait_mask[0] == u_seq.sq_queue0_mask_q &&
                 int'(wait_age[0]) == int'(u_seq.sq_queue0_age_q)));
        assert (!wait_vld[1] ||
                (wait_slot[1] == u_seq.sq_queue1_slot_q && wait_mask[1] == u_seq.sq_queue1_mask_q &&
                 int'(wait_age[1]) == int'(u_seq.sq_queue1_age_q)));
        assert (!wait_vld[0] || wait_flush[0] == u_seq.sq_queue0_flush_q);
        assert (!wait_vld[1] || wait_flush[1] == u_seq.sq_queue1_flush_q);
      end
      assert ((wait_vld & wait_late) == '0 || u_seq.sq_init_done);

      // the flush records of the running evaluation
      assert (!in_eval || u_seq.sq_flush_q == run_flush);
      assert (!in_eval || int'(run_cycle) == (elapsed < READ_END + 1 ? elapsed : READ_END + 1));

      // the running evaluation
      assert (in_eval == (state == ST_RUN && !lag));
      assert (!in_eval || int'(eval_age) == int'(u_seq.sq_latency_q));
      assert (!in_eval || int'(eval_age) <= START_BOUND + elapsed);
      assert (!in_eval || (sq_slot == u_seq.sq_slot_q && sq_valid == u_seq.sq_valid_q));
      if (in_eval) begin
        automatic int wcav = int'(u_seq.sq_window_cav_q);
        automatic int step = int'(u_seq.sq_step_q);
        if (wcav == N_CAV || (wcav == N_CAV - 1 && step != 0)) begin
          assert (int'(next_layer) == layer + 1 && next_win_cav == '0);
        end else if (step == 0) begin
          assert (int'(next_layer) == layer && int'(next_win_cav) == wcav);
        end else begin
          assert (int'(next_layer) == layer && int'(next_win_cav) == wcav + 1);
        end
      end
      for (int c = 0; c < N_CAV; c++) begin
        if (state == ST_RUN && layer == N_LAYERS - 1 && lcyc > c * PN &&
            lcyc <= c * PN + PIPE_LAT) begin
          assert (int'(due[c]) == PIPE_LAT - (lcyc - c * PN - 1));
        end else begin
          assert (due[c] == '0);
        end
      end
      if (in_eval) begin
        automatic int decided = 0;
        for (int c = 0; c < N_CAV; c++) begin
          if (layer == N_LAYERS - 1 && lcyc > c * PN + PIPE_LAT) decided++;
        end
        assert (int'(next_dec) == decided);
        assert ((eval_decided & ~N_CAV'((1 << next_dec) - 1)) == '0);
      end

      // deadline timers against the waiting and running evaluations
      // Every timer in use belongs to exactly one evaluation that has raised
      // no miss, with its age, and the running one holds the cavities decided
      // so far. Every such evaluation with decisions outstanding has a timer.
      assert (!wait_vld[1] || wait_age[1] < wait_age[0]);
      assert (!wait_vld[2] || wait_age[2] < wait_age[1]);
      assert (!(in_eval && wait_vld[0]) || int'(wait_age[0]) < int'(eval_age));
      for (int i = 0; i < DM_TIMERS; i++) begin
        automatic int age = int'(dm_age(i));
        if (!dm_vld[i]) begin
          assert (!dm_attached[i] && dm_done(i) == '0 && age == 0);
        end else if (dm_attached[i]) begin
          if (lag) begin
            assert (!wait_miss[0] && age == int'(wait_age[0]) && dm_done(i) == '0);
          end else begin
            assert (in_eval && !eval_miss && age == int'(eval_age) && eval_decided != '1 &&
                    dm_done(i) == eval_decided);
          end
        end else begin
          assert (dm_done(i) == '0);
          assert ((wait_vld[0] && !lag && !wait_miss[0] && age == int'(wait_age[0])) ||
                  (wait_vld[1] && !wait_miss[1] && age == int'(wait_age[1])) ||
                  (wait_vld[2] && lag && !wait_miss[2] && age == int'(wait_age[2])));
        end
        for (int j = i + 1; j < DM_TIMERS; j++)
        assert (!(dm_vld[i] && dm_vld[j]) || dm_age(i) != dm_age(j));
      end
      for (int k = 0; k < 3; k++) begin
        if (wait_vld[k] && !wait_miss[k] && (k < 2 || lag)) begin
          automatic logic found = 1'b0;
          for (int i = 0; i < DM_TIMERS; i++) begin
            if (dm_vld[i] && dm_attached[i] == (lag && k == 0) && int'(dm_age(
                    i
                )) == int'(wait_age[k]))
              found = 1'b1;
          end
          assert (found);
        end
      end
      if (in_eval && !eval_miss && eval_decided != '1) begin
        automatic logic found = 1'b0;
        for (int i = 0; i < DM_TIMERS; i++) begin
          if (dm_vld[i] && dm_attached[i] && int'(dm_age(i)) == int'(eval_age)) found = 1'b1;
        end
        assert (found);
      end
      assert (!wait_miss[2]);

      // time left for the waiting triggers and the running evaluation
      assert (!(wait_vld[0] && !lag) || int'(wait_age[0]) + to_start <= START_BOUND);
      assert (!(wait_vld[1] && !lag) || int'(wait_age[1]) + to_start + NEXT_START <= START_BOUND);
      assert (!(wait_vld[1] && lag) || int'(wait_age[1]) + NEXT_START <= START_BOUND);
      assert (!(wait_vld[2] && lag) || int'(wait_age[2]) + 2 * NEXT_START <= START_BOUND);
      assert (!(wait_vld[0] && wait_late[0] && !lag) ||
              int'(wait_age[0]) + to_start + DEC_ELAPSED <= DEC_BOUND);
      assert (!(wait_vld[1] && wait_late[1] && !lag) ||
              int'(wait_age[1]) + to_start + NEXT_START + DEC_ELAPSED <= DEC_BOUND);
      assert (!(wait_vld[1] && wait_late[1] && lag) ||
              int'(wait_age[1]) + NEXT_START + DEC_ELAPSED <= DEC_BOUND);
      assert (!(wait_vld[2] && wait_late[2] && lag) ||
              int'(wait_age[2]) + 2 * NEXT_START + DEC_ELAPSED <= DEC_BOUND);
      assert (!(lag && wait_late[0]) || int'(wait_age[0]) + DEC_ELAPSED <= DEC_BOUND);
      assert (!(in_eval && eval_timed && elapsed <= DEC_ELAPSED) ||
              int'(eval_age) + DEC_ELAPSED - elapsed <= DEC_BOUND);
    end
  end

`endif

`ifdef GQ_FV_COVER
  // COVER
`ifdef GQ_FV_LOSS0
  // Entry 0 is lost alone while entry 1 waits, with no other fault and no
  // trigger while two wait. Entry 1 is stranded if it still waits NEXT_START
  // cycles later with the sequencer idle and no trigger since the loss. A
  // queue that closed the gap would have started it by then, because the
  // invariants bound the wait of the oldest trigger outside the init pass by
  // NEXT_START.
  always_comb begin
    if (rst_n) begin
      assume (!dec_drop && !queue_drop[1] && !timer_upset && !(trig && wait_vld[1]));
      assume (cfg_deadline == GQ_DEADLINE_RST);
    end
  end

  logic       stranded;
  logic [7:0] stranded_cycles;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stranded        <= 1'b0;
      stranded_cycles <= '0;
    end else if (trig) begin
      stranded <= 1'b0;
    end else if (queue_lost[0] && queue1_copy[QUEUE_W-1]) begin
      stranded        <= 1'b1;
      stranded_cycles <= 8'd1;
    end else if (stranded && stranded_cycles != 8'hff) begin
      stranded_cycles <= stranded_cycles + 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      cover (stranded && int'(stranded_cycles) == NEXT_START && u_seq.sq_queue1_q &&
             !u_seq.sq_queue0_q && int'(u_seq.sq_state_q) == ST_IDLE);
    end
  end
`elsif GQ_FV_LOSS
  // Losses and timer upsets come only up to the end of the first evaluation,
  // at the reset DEADLINE, which keeps the search small.
  logic [2:0] timer_shown_vld;
  logic [2:0] timer_vld;

  assign timer_shown_vld = timer_bad[TIMER_W-1:TIMER_VLD];
  assign timer_vld = timer_state[TIMER_W-1:TIMER_VLD];

  always_comb begin
    if (rst_n) begin
      assume ((!dec_drop && queue_drop == '0 && !timer_upset && !(trig && wait_vld[1])) ||
              evals <= 2'd1);
      assume (cfg_deadline == GQ_DEADLINE_RST);
    end
  end

  logic lost_any;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) lost_any <= 1'b0;
    else if (queue_lost != '0) lost_any <= 1'b1;
  end

  always_comb begin
    if (rst_n) begin
      cover (dec_slot && dec_drop);
      cover (sq_deadline_miss && done_q && eval_decided != '1);
      cover (full_drop);
      cover (wait_vld[2] && eval_start);
      cover (queue_lost[0]);
      cover (queue_lost[1]);
      cover (eval_start && lost_any);
      cover (timer_upset && (timer_vld & ~timer_shown_vld) != '0);
      cover (timer_upset && (~timer_vld & timer_shown_vld) != '0);
      cover (timer_upset && timer_bad != timer_state && u_seq.dm_due);
      cover (timer_upset && timer_bad != timer_state && sq_dec_vld);
    end
  end
`else
  // No upsets, and no trigger while two wait, as from a stream that keeps
  // to the Trigger rules.
  always_comb begin
    if (rst_n) assume (!dec_drop && queue_drop == '0 && !timer_upset && !(trig && wait_vld[1]));
  end

  always_comb begin
    if (rst_n) begin
      cover (trig && !sq_init_done);
      cover (sq_dec_vld && sq_dec_cav == '0);
      cover (sq_dec_vld && int'(sq_dec_cav) == N_CAV - 1);
      cover (sq_boundary && done_q);
      cover (trig && in_eval);
      cover (wait_vld[1]);
      cover (eval_start && evals == 2'd1);
      cover (sq_dec_vld && sq_dec_cav == '0 && evals == 2'd2);
      cover (sq_dec_vld && int'(sq_dec_cav) == N_CAV - 1 && evals == 2'd2 && eval_timed);
      cover (sq_boundary && done_q && evals == 2'd2);
      cover (miss_expect_q && in_eval);
      cover (trig_recover && in_eval && int'(run_cycle) > 1 && int'(run_cycle) <= READ_END);
      cover (trig_recover && wait_vld[0] && !eval_start);
    end
  end
`endif
`endif

endmodule
