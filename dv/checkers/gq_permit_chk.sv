module gq_permit_chk #(
    parameter int N_CAV = 8
) (
    input logic             clk,
    input logic             rst_n,
    input logic [N_CAV-1:0] vt_trip,
    input logic [      2:0] vt_phase,
    input logic [N_CAV-1:0] cfg_cav_en,
    input logic [      2:0] pmt_phase,
    input logic [N_CAV-1:0] pmt_cav,
    input logic             pmt_sum
);

  // UPSET WINDOW
  // A testbench that flips a state flop on purpose sets this for the edge
  // that loads the flipped value, since no logic property holds across it.
  bit upset_active = 1'b0;

  // PHASE
  a_phase_steps :
  assert property (@(posedge clk) disable iff (!rst_n || upset_active) 1'b1 |=> pmt_phase == $past(
      vt_phase
  ) + 3'd1);

  // PINS
  // A pin is high only in the high half, and only if the cavity was enabled and
  // its voted trip clear in the cycle before.
  a_pin_high_half :
  assert property (
      @(posedge clk) disable iff (!rst_n || upset_active) pmt_cav != '0 |-> vt_phase < 3'd4);

  a_pin_drop :
  assert property (@(posedge clk) disable iff (!rst_n || upset_active) 1'b1 |=> (pmt_cav & $past(
      vt_trip | ~cfg_cav_en
  )) == '0);

  a_pin_toggle :
  assert property (
      @(posedge clk) disable iff (!rst_n || upset_active) vt_phase == 3'd7 |=> pmt_cav == $past(
      cfg_cav_en & ~vt_trip
  ));

  a_sum :
  assert property (@(posedge clk) disable iff (!rst_n || upset_active) 1'b1 |=> pmt_sum == ($past(
      vt_phase
  ) + 3'd1 < 3'd4 && $past(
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
