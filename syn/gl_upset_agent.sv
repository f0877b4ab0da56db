// Upset agent of the gate-level run, where the RTL hierarchy is gone.
module gq_upset_agent #(
    parameter int N_CAV    = 8,
    parameter int N_LAYERS = 6
) (
    gq_upset_if bus
);

  // Requests are never answered, so a test that needs the RTL hooks fails
  // its own checks instead of passing without upsets. The netlist upsets
  // come from gl_upset.

endmodule
