module gq_permit_chk (
    clk,
    rst_n,
    vt_trip,
    vt_phase,
    cfg_cav_en,
    pmt_phase,
    pmt_cav,
    pmt_sum
);

  parameter int N_CAV = 8;

  /* verilator lint_off UNUSEDPARAM */  // shared constants, most are not used here
  `include "gq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam logic [GQ_PHASE_W-1:0] PHASE_ONE = GQ_PHASE_W'(1);
  localparam logic [GQ_PHASE_W-1:0] PHASE_HALF = GQ_PHASE_W'(GQ_PERMIT_HALF);
  localparam logic [GQ_PHASE_W-1:0] PHASE_LAST = GQ_PHASE_W'(2 * GQ_PERMIT_HALF - 1);

  input logic clk;
  input logic rst_n;
  input logic [N_CAV-1:0] vt_trip;
  input logic [GQ_PHASE_W-1:0] vt_phase;
  input logic [N_CAV-1:0] cfg_cav_en;
  input logic [GQ_PHASE_W-1:0] pmt_phase;
  input logic [N_CAV-1:0] pmt_cav;
  input logic pmt_sum;

  // UPSET WINDOW
  // A testbench that flips a state flop on purpose sets this for the edge
  // that loads the flipped value, since no logic property holds across it.
  bit upset_active = 1'b0;

  // PHASE
  a_phase_steps :
  assert property (@(posedge clk) disable iff (!rst_n || upset_active) 1'b1 |=> pmt_phase == $past(
      vt_phase
  ) + PHASE_ONE);

  // PINS
  // A pin is high only in the high half, and only if the cavity was enabled and
  // its voted trip clear in the cycle before.
  a_pin_high_half :
  assert property (
      @(posedge clk) disable iff (!rst_n || upset_active) pmt_cav != '0 |-> vt_phase < PHASE_HALF);

  a_pin_drop :
  assert property (@(posedge clk) disable iff (!rst_n || upset_active) 1'b1 |=> (pmt_cav & $past(
      vt_trip | ~cfg_cav_en
  )) == '0);

  a_pin_toggle :
  assert property (@(posedge clk) disable iff (!rst_n || upset_active) vt_phase ==
                   PHASE_LAST |=> pmt_cav == $past(
      cfg_cav_en & ~vt_trip
  ));

  a_sum :
  assert property (@(posedge clk) disable iff (!rst_n || upset_active) 1'b1 |=> pmt_sum == ($past(
      vt_phase
  ) + PHASE_ONE < PHASE_HALF && $past(
      cfg_cav_en
  ) != '0 && $past(
      cfg_cav_en & vt_trip
  ) == '0));

endmodule

bind gq_permit gq_permit_chk #(
    .N_CAV(N_CAV)
) u_permit_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .vt_trip   (vt_trip),
    .vt_phase  (vt_phase),
    .cfg_cav_en(cfg_cav_en),
    .pmt_phase (pmt_phase),
    .pmt_cav   (pmt_cav),
    .pmt_sum   (pmt_sum)
);
