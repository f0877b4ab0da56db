module gq_wregs_chk #(
    parameter int N_CAV    = 8,
    parameter int N_CH     = 32,
    parameter int N_LAYERS = 6
) (
    input logic          clk,
    input logic          rst_n,
    input logic          row_vld,
    input logic [   3:0] row_layer,
    input logic [   6:0] row_idx,
    input logic          wt_flip,
    input logic          wt_rot,
    input logic [2047:0] wr_slice
);

  /* verilator lint_off UNUSEDPARAM */  // shared constants, the checker uses a few
  `include "gq_defs.vh"
  `include "gq_derived.vh"
  /* verilator lint_on UNUSEDPARAM */

  int layer;
  int index;

  assign layer = int'(row_layer);
  assign index = int'(row_idx);

  // ROW RANGE
  a_row_layer_range :
  assert property (@(posedge clk) disable iff (!rst_n) row_vld |-> layer <= N_LAYERS);

  a_row_idx_range :
  assert property
      (@(posedge clk) disable iff (!rst_n) row_vld |-> (layer == 0 && index < LROWS_L0) ||
       (layer != 0 && layer < N_LAYERS && index < LROWS_LN) || (layer == N_LAYERS && index == 0));

  // ROTATION WRAP
  // The array half must show its first slice again after a full turn. Rows
  // never write the array half, so nothing else can change it.
  logic          load_l0;
  logic          array_l0;
  logic          armed;
  logic          capture;
  logic          wrapped;
  logic [   3:0] turns;
  logic [2047:0] first_slice;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_l0  <= 1'b0;
      array_l0 <= 1'b0;
      armed    <= 1'b0;
      capture  <= 1'b0;
      wrapped  <= 1'b0;
      turns    <= '0;
    end else begin
      if (wt_flip) array_l0 <= load_l0;
      if (row_vld && layer < N_LAYERS && index < (layer == 0 ? WROWS_L0 : WROWS_LN))
        load_l0 <= row_layer == 0;
      else if (wt_flip) load_l0 <= array_l0;

      capture <= wt_flip;
      wrapped <= 1'b0;
      if (wt_flip) begin
        armed <= 1'b0;
        turns <= '0;
      end else if (capture) begin
        armed <= 1'b1;
      end
      if (!wt_flip && wt_rot) begin
        if (turns == 4'(unsigned'((array_l0 ? SLICES_L0 : SLICES_LN) - 1))) begin
          turns   <= '0;
          wrapped <= armed || capture;
        end else begin
          turns <= turns + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (capture) first_slice <= wr_slice;
  end

  a_rotation_wraps :
  assert property (@(posedge clk) disable iff (!rst_n) wrapped |-> wr_slice == first_slice);

endmodule

bind gq_wregs gq_wregs_chk #(
    .N_CAV   (N_CAV),
    .N_CH    (N_CH),
    .N_LAYERS(N_LAYERS)
) u_wregs_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .row_vld  (row_vld),
    .row_layer(row_layer),
    .row_idx  (row_idx),
    .wt_flip  (wt_flip),
    .wt_rot   (wt_rot),
    .wr_slice (wr_slice)
);
