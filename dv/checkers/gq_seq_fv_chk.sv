module gq_seq_fv_chk #(
    parameter int N_CAV    = 8,
    parameter int N_CH     = 32,
    parameter int N_LAYERS = 6,
    parameter int CW       = (N_CAV > 1) ? $clog2(N_CAV) : 1
) (
    input logic             clk,
    input logic             rst_n,
    input logic             init_done,
    input logic             trig,
    input logic             trig_slot,
    input logic [N_CAV-1:0] trig_valid,
    input logic             recover,
    input logic             flush,
    input logic             sq_win,
    input logic [      3:0] sq_win_layer,
    input logic [   CW-1:0] sq_win_cav,
    input logic             sq_slot,
    input logic [N_CAV-1:0] sq_valid,
    input logic             dec_vld,
    input logic [   CW-1:0] dec_cav,
    input logic             dec_vld_next,
    input logic             start,
    input logic [      1:0] queue_next,
    input logic [      1:0] queue,
    input logic [     15:0] queue_age0,
    input logic [     15:0] queue_age1,
    input logic             eval_done,
    input logic             boundary,
    input logic [     15:0] cfg_deadline,
    input logic             deadline_miss
);

  /* verilator lint_off UNUSEDPARAM */
  `include "gq_defs.vh"
  `include "gq_derived.vh"
  `include "gq_net.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Window to decision of the same cavity in the last layer, from the
  // declared unit latencies.
  localparam int PIPE_LAT = GQ_HS_MAC_DELAY + SLICES_LN - 1 + GQ_MC_LATENCY + GQ_RQ_LATENCY +
      RQ_GROUPS - 1 + GQ_HD_LATENCY;

  // Two triggers can be held over the init pass (at most 1,024 cycles), so the
  // second starts after the pass, the load that follows it, the first
  // evaluation and its load. These take less than twice the DEADLINE reset
  // value, which also covers a trigger that waits behind two evaluations.
  localparam int START_BOUND = 1024 + 2 * int'(GQ_DEADLINE_RST);

  localparam int QUEUE = 3;

  logic eval_start;

  assign eval_start = sq_win && sq_win_layer == 0 && sq_win_cav == 0;

  // TWO-COPY UPSETS
  // Every copy of the decision strobe and of a queue entry loads its next
  // value in every cycle, so the voted value differs from the one loaded
  // only when two copies are upset. A strobe that was loaded but reads low
  // is a withheld decision, and a valid bit that reads low a lost trigger.
  logic       dec_loaded;
  logic [1:0] queue_loaded;
  logic       dec_held;
  logic [1:0] queue_lost;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dec_loaded   <= 1'b0;
      queue_loaded <= '0;
    end else begin
      dec_loaded   <= dec_vld_next;
      queue_loaded <= queue_next;
    end
  end

  assign dec_held   = dec_loaded && !dec_vld;
  assign queue_lost = queue_loaded & ~queue;

  // A trigger taken after the init pass has the DEADLINE reset value from its
  // reference cycle to the last decision of its evaluation.
  localparam int DEC_BOUND = int'(GQ_DEADLINE_RST);

  // WAITING TRIGGERS
  // Entry 0 is the oldest trigger whose evaluation has not started.
  logic [QUEUE-1:0] wait_vld;
  int               wait_age   [QUEUE];
  logic [QUEUE-1:0] wait_slot;
  logic [N_CAV-1:0] wait_mask  [QUEUE];
  logic [QUEUE-1:0] wait_late;
  logic [QUEUE-1:0] wait_miss;
  logic [QUEUE-1:0] wait_flush;
  logic [QUEUE-1:0] wait_due;
  logic [QUEUE-1:0] wait_lost;
  logic             queue_full;

  // A lost entry is matched to its trigger by age, because no two triggers
  // share a reference cycle.
  always_comb begin
    for (int k = 0; k < QUEUE; k++) begin
      wait_lost[k] = wait_vld[k] && ((queue_lost[0] && wait_age[k] == int'(queue_age0)) ||
                                     (queue_lost[1] && wait_age[k] == int'(queue_age1)));
    end
  end

  // A trigger that finds two others waiting, with no evaluation starting
  // from the queue in its cycle, is lost. The sequencer's own start decides
  // this, because the first window comes a cycle later.
  always_comb begin
    automatic int waiting = 0;
    for (int k = 0; k < QUEUE; k++) begin
      if (wait_vld[k] && !wait_lost[k] && !(k == 0 && eval_start)) waiting++;
    end
    queue_full = waiting >= 2 && !start;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_vld   <= '0;
      wait_age   <= '{default: 0};
      wait_slot  <= '0;
      wait_mask  <= '{default: '0};
      wait_late  <= '0;
      wait_miss  <= '0;
      wait_flush <= '0;
    end else begin
      automatic logic [QUEUE-1:0] flsh = wait_flush;
      automatic logic [QUEUE-1:0] vld = wait_vld;
      automatic int age[QUEUE] = wait_age;
      automatic logic [QUEUE-1:0] slot = wait_slot;
      automatic logic [N_CAV-1:0] mask[QUEUE] = wait_mask;
      automatic logic [QUEUE-1:0] late = wait_late;
      automatic logic [QUEUE-1:0] miss = wait_miss | wait_due;
      automatic int fill = 0;

      for (int k = 0; k < QUEUE; k++) age[k] = age[k] + 1;

      // started and lost triggers leave, the rest close up
      for (int k = QUEUE - 1; k >= 0; k--) begin
        if (wait_lost[k] || (k == 0 && eval_start)) begin
          for (int j = k; j < QUEUE - 1; j++) begin
            vld[j]  = vld[j+1];
            age[j]  = age[j+1];
            slot[j] = slot[j+1];
            mask[j] = mask[j+1];
            late[j] = late[j+1];
            miss[j] = miss[j+1];
            flsh[j] = flsh[j+1];
          end
          vld[QUEUE-1] = 1'b0;
        end
      end

      while (fill < QUEUE && vld[fill]) fill++;
      if (trig && !queue_full && fill < QUEUE) begin
        vld[fill]  = 1'b1;
        age[fill]  = GQ_TRIG_DELAY + 1;
        slot[fill] = trig_slot;
        mask[fill] = trig_valid;
        late[fill] = init_done;
        miss[fill] = 1'b0;
        flsh[fill] = 1'b0;
      end

      // A recovery flushes every waiting trigger, the one taken in its cycle
      // included.
      if (recover) begin
        for (int k = 0; k < QUEUE; k++) begin
          mask[k] = '0;
          flsh[k] = vld[k];
        end
      end

      wait_vld   <= vld;
      wait_age   <= age;
      wait_slot  <= slot;
      wait_mask  <= mask;
      wait_late  <= late;
      wait_miss  <= miss;
      wait_flush <= flsh;
    end
  end

  a_start_opens_window :
  assert property (@(posedge clk) disable iff (!rst_n) start |=> eval_start);

  a_window_after_start :
  assert property (@(posedge clk) disable iff (!rst_n) eval_start |-> $past(start));

  a_start_progress :
  assert property (@(posedge clk) disable iff (!rst_n) wait_vld[0] |-> wait_age[0] <= START_BOUND);

  a_start_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) eval_start |-> wait_vld[0] &&
                   sq_slot == wait_slot[0] && sq_valid == wait_mask[0]);

  // FLUSH OF THE RUNNING EVALUATION
  // The evaluation takes the features of cavity c P0 cycles apart from the
  // cycle after its first window. A recovery up to the take of the last
  // cavity flushes it, and a recovery in the cycle before the first window
  // flushes the trigger that is about to start.
  localparam int P0 = SLICES_L0 > RQ_GROUPS ? SLICES_L0 : RQ_GROUPS;
  localparam int READ_END = (N_CAV - 1) * P0 + 1;

  logic             run_flush;
  logic [N_CAV-1:0] run_mask;
  int               run_cycle;
  logic             reading;
  logic             flush_expect;
  logic [N_CAV-1:0] taken;  // features taken before this cycle

  always_comb begin
    for (int c = 0; c < N_CAV; c++) taken[c] = run_cycle > c * P0 + 1;
  end

  assign reading = eval_start || (run_cycle > 0 && run_cycle <= READ_END);
  assign flush_expect = (eval_start ? wait_flush[0] : run_flush) || (recover && reading);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_flush <= 1'b0;
      run_mask  <= '0;
      run_cycle <= 0;
    end else begin
      if (eval_start) begin
        run_cycle <= 1;
        run_mask  <= recover ? '0 : wait_mask[0];
      end else begin
        if (run_cycle > 0 && run_cycle <= READ_END) run_cycle <= run_cycle + 1;
        if (recover && reading) run_mask <= run_mask & taken;
      end
      run_flush <= flush_expect;
    end
  end

  a_flush_when_reading :
  assert property (@(posedge clk) disable iff (!rst_n) reading |-> flush == flush_expect);

  a_mask_of_running :
  assert property (
      @(posedge clk) disable iff (!rst_n) run_cycle > 0 && !eval_start |-> sq_valid == run_mask);

  a_features_ready :
  assert property (@(posedge clk) disable iff (!rst_n) eval_start &&
                   wait_vld[0] |-> wait_age[0] >= GQ_FE_LATENCY);

  // RUNNING EVALUATION
  logic             in_eval;
  logic             eval_timed;
  int               eval_age;
  int               eval_wait;  // cycles waited after the features were ready
  logic [N_CAV-1:0] eval_decided;
  logic [N_CAV-1:0] dec_now;
  logic             eval_miss;
  logic             eval_due;

  always_comb begin
    dec_now = '0;
    if (dec_vld) dec_now[dec_cav] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_eval      <= 1'b0;
      eval_timed   <= 1'b0;
      eval_age     <= 0;
      eval_wait    <= 0;
      eval_decided <= '0;
      eval_miss    <= 1'b0;
    end else begin
      eval_age <= eval_age + 1;
      eval_decided <= eval_decided | dec_now;
      if (eval_start) begin
        in_eval      <= 1'b1;
        eval_timed   <= wait_late[0];
        eval_age     <= wait_age[0] + 1;
        eval_wait    <= wait_age[0] > GQ_FE_LATENCY ? wait_age[0] - GQ_FE_LATENCY : 0;
        eval_decided <= '0;
        eval_miss    <= wait_miss[0] || wait_due[0];
      end else begin
        if (eval_done) in_eval <= 1'b0;
        if (eval_due) eval_miss <= 1'b1;
      end
    end
  end

  // DEADLINE MISSES
  // An evaluation, waiting or running, whose latency is at or above the DEADLINE of the cycle
  // and whose decisions are not all in by the end of that cycle, that ends with one
  // outstanding, or whose trigger is lost from the queue or finds it full, raises one miss in
  // the next cycle, unless it has raised one.
  logic miss_expect_q;

  always_comb begin
    for (int k = 0; k < QUEUE; k++) begin
      wait_due[k] = wait_vld[k] && !wait_miss[k] &&
          (wait_age[k] >= int'(cfg_deadline) || wait_lost[k]);
    end
    eval_due = in_eval && !eval_miss && (eval_decided | dec_now) != '1 &&
        (eval_age >= int'(cfg_deadline) || eval_done);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) miss_expect_q <= 1'b0;
    else miss_expect_q <= wait_due != '0 || eval_due || (trig && queue_full);
  end

  a_deadline_miss_once :
  assert property (@(posedge clk) disable iff (!rst_n) deadline_miss == miss_expect_q);

  a_no_start_in_eval :
  assert property (@(posedge clk) disable iff (!rst_n) eval_start |-> !in_eval);

  a_window_in_eval :
  assert property (@(posedge clk) disable iff (!rst_n) sq_win |-> in_eval || eval_start);

  a_decision_in_eval :
  assert property (@(posedge clk) disable iff (!rst_n) dec_vld |-> in_eval);

  // DECISION BOUND
  // The cycles that an evaluation waited for the sequencer after its features
  // were ready are not counted. At the proof's size two evaluations and their
  // preloads fit in the bound, but in the default build an evaluation that
  // waits behind another can end late and raise a deadline miss, which a
  // stream that runs ahead is allowed to cause. The cover counts those.
  a_decision_bound :
  assert property (@(posedge clk) disable iff (!rst_n) dec_vld &&
                   eval_timed |-> eval_age - eval_wait <= DEC_BOUND);

  c_decision_late :
  cover
      property (@(posedge clk) disable iff (!rst_n) dec_vld && eval_timed && eval_age > DEC_BOUND);

  // WINDOW ORDER
  // Windows run layer by layer and, within a layer, in cavity order.
  logic [ 3:0] next_layer;
  logic [CW:0] next_cav;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_layer <= '0;
      next_cav   <= '0;
    end else if (sq_win) begin
      if (int'(sq_win_cav) == N_CAV - 1) begin
        next_layer <= sq_win_layer + 1'b1;
        next_cav   <= '0;
      end else begin
        next_layer <= sq_win_layer;
        next_cav   <= {1'b0, sq_win_cav} + 1'b1;
      end
    end
  end

  a_window_order :
  assert property (@(posedge clk) disable iff (!rst_n) sq_win &&
                   !eval_start |-> sq_win_layer == next_layer && {1'b0, sq_win_cav} == next_cav);

  a_window_layer :
  assert property (@(posedge clk) disable iff (!rst_n) sq_win |-> int'(sq_win_layer) < N_LAYERS);

  a_windows_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
                   eval_done |-> int'(next_layer) == N_LAYERS && next_cav == 0);

  // DECISION PIPELINE
  // Every decision follows its cavity's last-layer window by PIPE_LAT, unless it is withheld.
  int due[N_CAV];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      due <= '{default: 0};
    end else begin
      for (int c = 0; c < N_CAV; c++) begin
        if (sq_win && int'(sq_win_layer) == N_LAYERS - 1 && int'(sq_win_cav) == c)
          due[c] <= PIPE_LAT;
        else if (due[c] > 0) due[c] <= due[c] - 1;
      end
    end
  end

  for (genvar c = 0; c < N_CAV; c++) begin : g_cav
    a_decision_when_due :
    assert property (@(posedge clk) disable iff (!rst_n) (dec_vld && int'(dec_cav) == c) ==
                     (due[c] == 1 && !dec_held));
  end

  // DONE AND BOUNDARY
  // A decision slot is the cycle in which the schedule gives a decision,
  // whether it comes or is withheld. Done follows the slot of the last cavity
  // and the boundary follows done. The only other boundary is the one after
  // the init pass, before any evaluation.
  logic last_slot;
  int   slots;
  logic done_q;
  logic lone_boundary;
  logic any_eval;

  assign last_slot = due[N_CAV-1] == 1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slots         <= 0;
      done_q        <= 1'b0;
      lone_boundary <= 1'b0;
      any_eval      <= 1'b0;
    end else begin
      automatic int slots_next = eval_start ? 0 : slots;
      for (int c = 0; c < N_CAV; c++) if (due[c] == 1) slots_next++;
      slots  <= slots_next;
      done_q <= eval_done;
      if (eval_start) any_eval <= 1'b1;
      if (boundary && !done_q) lone_boundary <= 1'b1;
    end
  end

  a_done_after_last :
  assert property (@(posedge clk) disable iff (!rst_n) last_slot |=> eval_done);

  a_done_only_after_last :
  assert property (@(posedge clk) disable iff (!rst_n) eval_done |-> $past(last_slot));

  a_done_all_slots :
  assert property (@(posedge clk) disable iff (!rst_n) eval_done |-> in_eval && slots == N_CAV);

  a_boundary_after_done :
  assert property (@(posedge clk) disable iff (!rst_n) eval_done |=> boundary);

  a_boundary_only_after_done :
  assert property (
      @(posedge clk) disable iff (!rst_n) boundary && !done_q |-> !lone_boundary && !any_eval);

endmodule

bind gq_seq gq_seq_fv_chk #(
    .N_CAV   (N_CAV),
    .N_CH    (N_CH),
    .N_LAYERS(N_LAYERS)
) u_seq_fv_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .init_done    (sq_init_done),
    .trig         (trig),
    .trig_slot    (trig_slot),
    .trig_valid   (trig_valid),
    .recover      (trig_recover),
    .flush        (sq_flush),
    .sq_win       (sq_win),
    .sq_win_layer (sq_win_layer),
    .sq_win_cav   (sq_win_cav),
    .sq_slot      (sq_slot),
    .sq_valid     (sq_valid),
    .dec_vld      (sq_dec_vld),
    .dec_cav      (sq_dec_cav),
    .dec_vld_next (sq_dec_vld_d),
    .start        (sq_start),
    .queue_next   ({sq_queue1_d, sq_queue0_d}),
    .queue        ({sq_queue1_q, sq_queue0_q}),
    .queue_age0   (sq_queue0_age_q),
    .queue_age1   (sq_queue1_age_q),
    .eval_done    (sq_eval_done),
    .boundary     (sq_boundary),
    .cfg_deadline (cfg_deadline),
    .deadline_miss(sq_deadline_miss)
);
