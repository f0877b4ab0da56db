module gq_deadline_chk #(
    parameter int N_CAV  = 8,
    parameter int CW     = (N_CAV > 1) ? $clog2(N_CAV) : 1,
    parameter int TIMERS = 3
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    trig,
    input logic                    start,
    input logic                    queue0,
    input logic [            15:0] queue0_age,
    input logic                    queue1,
    input logic [            15:0] queue1_age,
    input logic                    eval_done,
    input logic                    dec_vld,
    input logic [          CW-1:0] dec_cav,
    input logic [            15:0] cfg_deadline,
    input logic                    due,
    input logic [      TIMERS-1:0] timer_vld,
    input logic [      TIMERS-1:0] timer_attached,
    input logic [TIMERS*N_CAV-1:0] timer_done,
    input logic [   TIMERS*16-1:0] timer_age
);

  /* verilator lint_off UNUSEDPARAM */
  `include "gq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam logic [15:0] AGE_NEW = 16'(GQ_TRIG_DELAY + 1);
  localparam logic [15:0] AGE_MAX = 16'hffff;

  // TIMER STATE
  logic [TIMERS-1:0][N_CAV-1:0] done;
  logic [TIMERS-1:0][     15:0] age;
  logic [TIMERS-1:0][N_CAV-1:0] decided;
  logic [TIMERS-1:0]            queued;
  logic [TIMERS-1:0]            all_in;
  logic [TIMERS-1:0]            late;
  logic [TIMERS-1:0]            freed;
  logic [TIMERS-1:0]            fresh;
  logic [TIMERS-1:0]            at_new;
  logic                         full_drop;
  logic                         no_timer;

  // A timer is late when its evaluation has a decision outstanding at the
  // end of the cycle and has reached DEADLINE, has ended, or has left the
  // queue unstarted. A trigger that meets two waiting with no start is
  // dropped, and one that finds every timer taken cannot be timed.
  always_comb begin
    for (int i = 0; i < TIMERS; i++) begin
      done[i] = timer_done[i*N_CAV+:N_CAV];
      age[i] = timer_age[i*16+:16];
      decided[i] = done[i];
      if (timer_attached[i] && dec_vld) decided[i][dec_cav] = 1'b1;
      queued[i] = (queue0 && age[i] == queue0_age) || (queue1 && age[i] == queue1_age);
      all_in[i] = &decided[i];
      late[i] = timer_vld[i] && !all_in[i] &&
          (age[i] >= cfg_deadline || (timer_attached[i] ? eval_done : !queued[i]));
      freed[i] = timer_vld[i] && (all_in[i] || late[i]);
      fresh[i] = timer_vld[i] && !timer_attached[i] && done[i] == '0 && age[i] == AGE_NEW;
      at_new[i] = timer_vld[i] && age[i] == AGE_NEW;
    end
    full_drop = trig && queue0 && queue1 && !start;
    no_timer  = trig && !full_drop && (timer_vld & ~freed) == '1;
  end

  // MISSES
  a_miss_has_cause :
  assert property (@(posedge clk) disable iff (!rst_n) due |-> late != '0 || full_drop || no_timer);

  a_late_raises_miss :
  assert property (@(posedge clk) disable iff (!rst_n) late != '0 || full_drop |-> due);

  // NEW TIMERS
  a_timer_only_for_trigger :
  assert property (@(posedge clk) disable iff (!rst_n) !trig |=> at_new == '0);

  a_full_drop_takes_no_timer :
  assert property (@(posedge clk) disable iff (!rst_n) full_drop |=> at_new == '0);

  a_trigger_takes_timer :
  assert property (@(posedge clk) disable iff (!rst_n) trig && !full_drop && !no_timer |=> $onehot(
      fresh
  ));

  for (genvar i = 0; i < TIMERS; i++) begin : g_timer
    // FREE AND RUNNING TIMERS
    a_free_timer_clear :
    assert property (@(posedge clk) disable iff (!rst_n)
                     !timer_vld[i] |-> !timer_attached[i] && done[i] == '0 && age[i] == '0);

    a_waiting_undecided :
    assert property (
        @(posedge clk) disable iff (!rst_n) timer_vld[i] && !timer_attached[i] |-> done[i] == '0);

    // A timer that is late or complete is free in the next cycle, unless a
    // trigger takes it at once, so no evaluation raises a second miss.
    a_timer_freed :
    assert property (@(posedge clk) disable iff (!rst_n) freed[i] |=> !timer_vld[i] || fresh[i]);

    a_timer_advances :
    assert property (@(posedge clk) disable iff (!rst_n) timer_vld[i] &&
                     !freed[i] |=> timer_vld[i] && done[i] == $past(
        decided[i]
    ) && age[i] == ($past(
        age[i]
    ) == AGE_MAX ? AGE_MAX : $past(
        age[i]
    ) + 16'd1));

    // ATTACHMENT
    a_attach_at_start :
    assert property (
        @(posedge clk) disable iff (!rst_n) !timer_attached[i] ##1 timer_attached[i] |-> $past(
        start
    ));

    a_start_attaches_oldest :
    assert property (@(posedge clk) disable iff (!rst_n) start && timer_vld[i] &&
                     !freed[i] |=> timer_attached[i] == ($past(
        age[i]
    ) == $past(
        queue0_age
    )));

    for (genvar j = i + 1; j < TIMERS; j++) begin : g_pair
      a_ages_distinct :
      assert property (
          @(posedge clk) disable iff (!rst_n) timer_vld[i] && timer_vld[j] |-> age[i] != age[j]);
    end
  end

  a_one_attached :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(timer_attached));

  // COVER
  c_full_drop_timer_free :
  cover property (@(posedge clk) disable iff (!rst_n) full_drop && timer_vld != '1);

  c_lost_entry :
  cover property (@(posedge clk) disable iff (!rst_n) (late & ~timer_attached & ~queued) != '0);

endmodule

bind gq_deadline gq_deadline_chk #(
    .N_CAV (N_CAV),
    .TIMERS(TIMERS)
) u_deadline_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .trig          (trig),
    .start         (sq_start),
    .queue0        (sq_queue0_q),
    .queue0_age    (sq_queue0_age_q),
    .queue1        (sq_queue1_q),
    .queue1_age    (sq_queue1_age_q),
    .eval_done     (sq_eval_done),
    .dec_vld       (sq_dec_vld),
    .dec_cav       (sq_dec_cav),
    .cfg_deadline  (cfg_deadline),
    .due           (dm_due),
    .timer_vld     (dm_vld_q),
    .timer_attached(dm_attached_q),
    .timer_done    (dm_done_q),
    .timer_age     (dm_age_q)
);
