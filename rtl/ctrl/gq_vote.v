// Majority vote of the three decision copies and permit phase counters.
module gq_vote (
    cnt0,
    cnt1,
    cnt2,
    trip0,
    trip1,
    trip2,
    cause0,
    cause1,
    cause2,
    phase0,
    phase1,
    phase2,
    vt_cnt,
    vt_trip,
    vt_cause,
    vt_phase
);

  parameter N_CAV = 8;

  /* verilator lint_off UNUSEDPARAM */  // shared constants, most are not used here
  `include "gq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam CNT_W = N_CAV * GQ_PERSIST_W;
  localparam CAUSE_W = N_CAV * GQ_TRIP_CAUSE_W;

  input wire [CNT_W-1:0] cnt0;
  input wire [CNT_W-1:0] cnt1;
  input wire [CNT_W-1:0] cnt2;
  input wire [N_CAV-1:0] trip0;
  input wire [N_CAV-1:0] trip1;
  input wire [N_CAV-1:0] trip2;
  input wire [CAUSE_W-1:0] cause0;
  input wire [CAUSE_W-1:0] cause1;
  input wire [CAUSE_W-1:0] cause2;
  input wire [GQ_PHASE_W-1:0] phase0;
  input wire [GQ_PHASE_W-1:0] phase1;
  input wire [GQ_PHASE_W-1:0] phase2;
  output wire [CNT_W-1:0] vt_cnt;
  output wire [N_CAV-1:0] vt_trip;
  output wire [CAUSE_W-1:0] vt_cause;
  output wire [GQ_PHASE_W-1:0] vt_phase;

  gq_vote3 #(
      .W(CNT_W)
  ) u_cnt (
      .a(cnt0),
      .b(cnt1),
      .c(cnt2),
      .y(vt_cnt)
  );

  gq_vote3 #(
      .W(N_CAV)
  ) u_trip (
      .a(trip0),
      .b(trip1),
      .c(trip2),
      .y(vt_trip)
  );

  gq_vote3 #(
      .W(CAUSE_W)
  ) u_cause (
      .a(cause0),
      .b(cause1),
      .c(cause2),
      .y(vt_cause)
  );

  gq_vote3 #(
      .W(GQ_PHASE_W)
  ) u_phase (
      .a(phase0),
      .b(phase1),
      .c(phase2),
      .y(vt_phase)
  );

endmodule
