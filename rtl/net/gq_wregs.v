// Double-buffered weight register set with constant and head sets.
module gq_wregs #(
    parameter N_CAV    = 8,
    parameter N_CH     = 32,
    parameter N_LAYERS = 6
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               row_vld,
    input  wire [        3:0] row_layer,
    input  wire [        6:0] row_idx,
    input  wire [      511:0] row_data,
    input  wire               wt_flip,
    input  wire               wt_rot,
    input  wire               rq_csel,
    output wire [     2047:0] wr_slice,
    output wire [N_CH*32-1:0] wr_bias,
    output wire [N_CH*32-1:0] wr_mult,
    output wire [ N_CH*6-1:0] wr_shift,
    output wire [ N_CH*8-1:0] wr_hw,
    output wire [       31:0] wr_hbias,
    output wire [       31:0] wr_hmult,
    output wire [        5:0] wr_hshift
);

  /* verilator lint_off UNUSEDPARAM */  // shared constants, each unit uses a few
  `include "gq_defs.vh"
  `include "gq_derived.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam IDX_W = 7;
  localparam LANES = 8;
  localparam LANE_W = GQ_SLICE_W / LANES;
  localparam LANES_PER_ROW = GQ_ROW_W / LANE_W;
  localparam ROW_POS_W = $clog2(GQ_ROWS_PER_SLICE);
  localparam SLOT_W = IDX_W - ROW_POS_W;
  localparam [GQ_LAYER_W-1:0] HEAD_LAYER = N_LAYERS[GQ_LAYER_W-1:0];
  localparam [IDX_W-1:0] WROWS_L0_IDX = WROWS_L0[IDX_W-1:0];
  localparam [IDX_W-1:0] WROWS_LN_IDX = WROWS_LN[IDX_W-1:0];

  // ROW DECODE
  wire                 wr_head_row;
  wire                 wr_layer0;
  wire [    IDX_W-1:0] wr_weight_rows;
  wire                 wr_weight_row;
  wire [    IDX_W-1:0] wr_const_idx;
  wire                 wr_const_row;
  wire [ROW_POS_W-1:0] wr_row_pos;
  wire [   SLOT_W-1:0] wr_slot;

  assign wr_head_row    = row_vld && row_layer == HEAD_LAYER;
  assign wr_layer0      = row_layer == 0;
  assign wr_weight_rows = wr_layer0 ? WROWS_L0_IDX : WROWS_LN_IDX;
  assign wr_weight_row  = row_vld && row_layer < HEAD_LAYER && row_idx < wr_weight_rows;
  assign wr_const_idx   = row_idx - wr_weight_rows;
  assign wr_const_row   = row_vld && row_layer < HEAD_LAYER && !wr_weight_row;
  assign wr_row_pos     = row_idx[ROW_POS_W-1:0];
  assign wr_slot        = row_idx[IDX_W-1:ROW_POS_W];

  // LAYER 0 FLAGS
  // One flag per half is enough, because only layer 0 has a shorter rotation.
  reg wr_arr_l0_q;
  reg wr_ld_l0_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_arr_l0_q <= 1'b0;
      wr_ld_l0_q  <= 1'b0;
    end else begin
      if (wt_flip) wr_arr_l0_q <= wr_ld_l0_q;
      if (wr_weight_row) wr_ld_l0_q <= wr_layer0;
      else if (wt_flip) wr_ld_l0_q <= wr_arr_l0_q;
    end
  end

  // WEIGHT COLUMNS
  // A row fills LANES_PER_ROW columns of one slice, so each column takes its
  // part of every row whose position in the slice matches.
  genvar lane;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      localparam ROW_POS = lane / LANES_PER_ROW;
      localparam ROW_OFFSET = (lane % LANES_PER_ROW) * LANE_W;

      gq_wregs_lane #(
          .N_CAV   (N_CAV),
          .N_CH    (N_CH),
          .N_LAYERS(N_LAYERS),
          .LANE_W  (LANE_W),
          .SLOT_W  (SLOT_W)
      ) u_lane (
          .clk      (clk),
          .wl_load  (wr_weight_row && wr_row_pos == ROW_POS[ROW_POS_W-1:0]),
          .wl_slot  (wr_slot),
          .wl_data  (row_data[ROW_OFFSET+:LANE_W]),
          .wt_flip  (wt_flip),
          .wt_rot   (wt_rot),
          .wl_arr_l0(wr_arr_l0_q),
          .wl_slice (wr_slice[lane*LANE_W+:LANE_W])
      );
    end
  endgenerate

  // CONSTANTS AND HEAD
  gq_wregs_const #(
      .N_CAV   (N_CAV),
      .N_CH    (N_CH),
      .N_LAYERS(N_LAYERS),
      .IDX_W   (IDX_W)
  ) u_const (
      .clk      (clk),
      .wc_load  (wr_const_row),
      .wc_half  (row_layer[0]),
      .wc_idx   (wr_const_idx),
      .wc_head  (wr_head_row),
      .row_data (row_data),
      .rq_csel  (rq_csel),
      .wr_bias  (wr_bias),
      .wr_mult  (wr_mult),
      .wr_shift (wr_shift),
      .wr_hw    (wr_hw),
      .wr_hbias (wr_hbias),
      .wr_hmult (wr_hmult),
      .wr_hshift(wr_hshift)
  );

endmodule
