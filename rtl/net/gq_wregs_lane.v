// One column of the weight register set, both halves.
module gq_wregs_lane #(
    parameter N_CAV    = 8,
    parameter N_CH     = 32,
    parameter N_LAYERS = 6,
    parameter LANE_W   = 256,
    parameter SLOT_W   = 5
) (
    input  wire              clk,
    input  wire              wl_load,
    input  wire [SLOT_W-1:0] wl_slot,
    input  wire [LANE_W-1:0] wl_data,
    input  wire              wt_flip,
    input  wire              wt_rot,
    input  wire              wl_arr_l0,
    output wire [LANE_W-1:0] wl_slice
);

  /* verilator lint_off UNUSEDPARAM */  // shared constants, most are not used here
  `include "gq_defs.vh"
  `include "gq_derived.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam SET_W = SLICE_MAX * LANE_W;

  reg     [SET_W-1:0] wl_arr_q;
  reg     [SET_W-1:0] wl_ld_q;
  integer             slot;
  integer             load;

  // ARRAY HALF
  // Slot 0 feeds the MAC array, and layer 0 wraps at its own slice count.
  always @(posedge clk) begin
    for (slot = 0; slot < SLICE_MAX; slot = slot + 1) begin
      if (wt_flip) wl_arr_q[slot*LANE_W+:LANE_W] <= wl_ld_q[slot*LANE_W+:LANE_W];
      else if (wt_rot && wl_arr_l0 && slot == SLICES_L0 - 1)
        wl_arr_q[slot*LANE_W+:LANE_W] <= wl_arr_q[0+:LANE_W];
      else if (wt_rot)
        wl_arr_q[slot*LANE_W+:LANE_W] <= wl_arr_q[((slot+1)%SLICE_MAX)*LANE_W+:LANE_W];
    end
  end

  assign wl_slice = wl_arr_q[LANE_W-1:0];

  // LOADING HALF
  always @(posedge clk) begin
    for (load = 0; load < SLICE_MAX; load = load + 1) begin
      if (wl_load && wl_slot == load[SLOT_W-1:0]) wl_ld_q[load*LANE_W+:LANE_W] <= wl_data;
      else if (wt_flip) wl_ld_q[load*LANE_W+:LANE_W] <= wl_arr_q[load*LANE_W+:LANE_W];
    end
  end

endmodule
