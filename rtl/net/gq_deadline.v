// Deadline monitor with one voted timer for every outstanding evaluation.
module gq_deadline (
    clk,
    rst_n,
    trig,
    sq_start,
    sq_queue0_q,
    sq_queue0_age_q,
    sq_queue1_q,
    sq_queue1_age_q,
    sq_eval_done,
    sq_dec_vld,
    sq_dec_cav,
    cfg_deadline,
    dm_due
);

  parameter N_CAV = 8;

  /* verilator lint_off UNUSEDPARAM */  // shared constants, most are not used here
  `include "gq_defs.vh"
  `include "gq_net.vh"
  /* verilator lint_on UNUSEDPARAM */

  `include "gq_cav.vh"

  localparam TIMERS = 3;  // running evaluation and two queue entries
  localparam DM_W = TIMERS * (2 + N_CAV + GQ_LATENCY_W);

  localparam [GQ_LATENCY_W-1:0] C_TRIGGER_AGE = GQ_TRIGGER_AGE[GQ_LATENCY_W-1:0];
  localparam [GQ_LATENCY_W-1:0] C_AGE_MAX = {GQ_LATENCY_W{1'b1}};

  input wire clk;
  input wire rst_n;
  input wire trig;
  input wire sq_start;
  input wire sq_queue0_q;
  input wire [GQ_LATENCY_W-1:0] sq_queue0_age_q;
  input wire sq_queue1_q;
  input wire [GQ_LATENCY_W-1:0] sq_queue1_age_q;
  input wire sq_eval_done;
  input wire sq_dec_vld;
  input wire [CAV_W-1:0] sq_dec_cav;
  input wire [GQ_LIMIT_W-1:0] cfg_deadline;
  output reg dm_due;

  // TIMERS
  // A timer finds its queue entry by age, because both count from the same
  // reference cycle and no two triggers share one.
  wire    [             TIMERS-1:0] dm_vld_q;
  wire    [             TIMERS-1:0] dm_attached_q;
  wire    [       TIMERS*N_CAV-1:0] dm_done_q;
  wire    [TIMERS*GQ_LATENCY_W-1:0] dm_age_q;
  reg     [             TIMERS-1:0] dm_vld_d;
  reg     [             TIMERS-1:0] dm_attached_d;
  reg     [       TIMERS*N_CAV-1:0] dm_done_d;
  reg     [TIMERS*GQ_LATENCY_W-1:0] dm_age_d;
  reg     [              N_CAV-1:0] dm_done;
  reg     [       GQ_LATENCY_W-1:0] dm_age;
  reg                               dm_queued;
  reg                               dm_found;
  integer                           dm_index;

  always @(*) begin
    dm_vld_d  = dm_vld_q;
    dm_attached_d  = dm_attached_q;
    dm_done_d = dm_done_q;
    dm_age_d  = dm_age_q;
    dm_due    = 1'b0;
    dm_found  = 1'b0;

    for (dm_index = 0; dm_index < TIMERS; dm_index = dm_index + 1) begin
      dm_done = dm_done_q[dm_index*N_CAV+:N_CAV];
      dm_age = dm_age_q[dm_index*GQ_LATENCY_W+:GQ_LATENCY_W];
      dm_queued = (sq_queue0_q && dm_age == sq_queue0_age_q) ||
          (sq_queue1_q && dm_age == sq_queue1_age_q);

      // decisions of the running evaluation
      if (dm_attached_q[dm_index] && sq_dec_vld) dm_done[sq_dec_cav] = 1'b1;

      // attach at the start
      if (sq_start) dm_attached_d[dm_index] = dm_vld_q[dm_index] && dm_age == sq_queue0_age_q;

      if (dm_vld_q[dm_index] && (&dm_done || dm_age >= cfg_deadline ||
                                 (dm_attached_q[dm_index] ? sq_eval_done : !dm_queued))) begin
        if (!(&dm_done)) dm_due = 1'b1;
        dm_vld_d[dm_index] = 1'b0;
        dm_attached_d[dm_index] = 1'b0;
        dm_done = {N_CAV{1'b0}};
        dm_age = {GQ_LATENCY_W{1'b0}};
      end else if (dm_vld_q[dm_index] && dm_age != C_AGE_MAX) begin
        dm_age = dm_age + 1'b1;
      end

      dm_done_d[dm_index*N_CAV+:N_CAV] = dm_done;
      dm_age_d[dm_index*GQ_LATENCY_W+:GQ_LATENCY_W] = dm_age;
    end

    // new trigger
    // A trigger dropped by the full queue raises its miss at once, even with a
    // timer free. Running out of timers takes an upset and is a miss as well.
    if (trig && sq_queue0_q && sq_queue1_q && !sq_start) begin
      dm_due = 1'b1;
    end else if (trig) begin
      for (dm_index = 0; dm_index < TIMERS; dm_index = dm_index + 1) begin
        if (!dm_found && !dm_vld_d[dm_index]) begin
          dm_found = 1'b1;
          dm_vld_d[dm_index] = 1'b1;
          dm_attached_d[dm_index] = 1'b0;
          dm_done_d[dm_index*N_CAV+:N_CAV] = {N_CAV{1'b0}};
          dm_age_d[dm_index*GQ_LATENCY_W+:GQ_LATENCY_W] = C_TRIGGER_AGE;
        end
      end
      if (!dm_found) dm_due = 1'b1;
    end
  end

  gq_tmr_reg #(
      .W  (DM_W),
      .RST({DM_W{1'b0}})
  ) u_timers (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (1'b1),
      .d    ({dm_vld_d, dm_attached_d, dm_done_d, dm_age_d}),
      .q    ({dm_vld_q, dm_attached_q, dm_done_q, dm_age_q})
  );

endmodule
