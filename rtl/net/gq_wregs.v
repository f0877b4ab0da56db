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
  localparam ROWS_MAX = WROWS_LN;
  localparam SET_W = SLICE_MAX * GQ_SLICE_W;
  localparam CONST_W = CROWS_BIAS * GQ_ROW_W;
  localparam SHIFT_W = N_CH * GQ_QSHIFT_W;
  localparam BIAS_W = N_CH * GQ_ACC_W;
  localparam BYTE_W = 8;
  localparam [IDX_W-1:0] MULT_ROW = CROWS_BIAS[IDX_W-1:0];
  localparam [IDX_W-1:0] SHIFT_ROW = 2 * MULT_ROW;
  localparam [GQ_LAYER_W-1:0] HEAD_LAYER = N_LAYERS[GQ_LAYER_W-1:0];
  localparam [IDX_W-1:0] WROWS_L0_IDX = WROWS_L0[IDX_W-1:0];
  localparam [IDX_W-1:0] WROWS_LN_IDX = WROWS_LN[IDX_W-1:0];

  // HEAD ROW FIELDS
  localparam HEAD_BIAS_BYTE = 32;
  localparam HEAD_MULT_BYTE = 36;
  localparam HEAD_SHIFT_BYTE = 40;

  // ROW DECODE
  wire             wr_head_row;
  wire             wr_layer0;
  wire [IDX_W-1:0] wr_weight_rows;
  wire             wr_weight_row;
  wire [IDX_W-1:0] wr_const_idx;
  wire             wr_const_row;

  assign wr_head_row    = row_vld && row_layer == HEAD_LAYER;
  assign wr_layer0      = row_layer == 0;
  assign wr_weight_rows = wr_layer0 ? WROWS_L0_IDX : WROWS_LN_IDX;
  assign wr_weight_row  = row_vld && row_layer < HEAD_LAYER && row_idx < wr_weight_rows;
  assign wr_const_idx   = row_idx - wr_weight_rows;
  assign wr_const_row   = row_vld && row_layer < HEAD_LAYER && !wr_weight_row;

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

  // ARRAY HALF
  // Rotate the half one slice per MAC cycle, so the array reads slot 0 straight
  // from flops. Layer 0 wraps at its own slice count.
  reg [SET_W-1:0] wr_arr_q;
  reg [SET_W-1:0] wr_ld_q;
  integer slot;

  always @(posedge clk) begin
    for (slot = 0; slot < SLICE_MAX; slot = slot + 1) begin
      if (wt_flip) wr_arr_q[slot*GQ_SLICE_W+:GQ_SLICE_W] <= wr_ld_q[slot*GQ_SLICE_W+:GQ_SLICE_W];
      else if (wt_rot && wr_arr_l0_q && slot == SLICES_L0 - 1)
        wr_arr_q[slot*GQ_SLICE_W+:GQ_SLICE_W] <= wr_arr_q[0+:GQ_SLICE_W];
      else if (wt_rot)
        wr_arr_q[slot*GQ_SLICE_W+:GQ_SLICE_W] <=
            wr_arr_q[((slot+1)%SLICE_MAX)*GQ_SLICE_W+:GQ_SLICE_W];
    end
  end

  assign wr_slice = wr_arr_q[GQ_SLICE_W-1:0];

  // LOADING HALF
  integer row;

  always @(posedge clk) begin
    for (row = 0; row < ROWS_MAX; row = row + 1) begin
      if (wr_weight_row && row_idx == row[IDX_W-1:0]) wr_ld_q[row*GQ_ROW_W+:GQ_ROW_W] <= row_data;
      else if (wt_flip) wr_ld_q[row*GQ_ROW_W+:GQ_ROW_W] <= wr_arr_q[row*GQ_ROW_W+:GQ_ROW_W];
    end
  end

  // CONSTANT HALVES BY LAYER PARITY
  reg     [2*CONST_W-1:0] wr_bias_q;
  reg     [2*CONST_W-1:0] wr_mult_q;
  reg     [2*SHIFT_W-1:0] wr_shift_q;
  integer                 half;
  integer                 part;
  integer                 channel;

  always @(posedge clk) begin
    for (half = 0; half < 2; half = half + 1) begin
      if (wr_const_row && row_layer[0] == half[0]) begin
        for (part = 0; part < CROWS_BIAS; part = part + 1) begin
          if (wr_const_idx == part[IDX_W-1:0])
            wr_bias_q[half*CONST_W+part*GQ_ROW_W+:GQ_ROW_W] <= row_data;
          if (wr_const_idx == MULT_ROW + part[IDX_W-1:0])
            wr_mult_q[half*CONST_W+part*GQ_ROW_W+:GQ_ROW_W] <= row_data;
        end
        if (wr_const_idx == SHIFT_ROW) begin
          for (channel = 0; channel < N_CH; channel = channel + 1)
          wr_shift_q[half*SHIFT_W+channel*GQ_QSHIFT_W+:GQ_QSHIFT_W] <=
              row_data[channel*BYTE_W+:GQ_QSHIFT_W];
        end
      end
    end
  end

  assign wr_bias  = rq_csel ? wr_bias_q[CONST_W+:BIAS_W] : wr_bias_q[0+:BIAS_W];
  assign wr_mult  = rq_csel ? wr_mult_q[CONST_W+:BIAS_W] : wr_mult_q[0+:BIAS_W];
  assign wr_shift = rq_csel ? wr_shift_q[SHIFT_W+:SHIFT_W] : wr_shift_q[0+:SHIFT_W];

  // HEAD SET
  reg [N_CH*BYTE_W-1:0] wr_hw_q;
  reg [   GQ_ACC_W-1:0] wr_hbias_q;
  reg [  GQ_MULT_W-1:0] wr_hmult_q;
  reg [GQ_QSHIFT_W-1:0] wr_hshift_q;

  always @(posedge clk) begin
    if (wr_head_row) begin
      wr_hw_q     <= row_data[N_CH*BYTE_W-1:0];
      wr_hbias_q  <= row_data[HEAD_BIAS_BYTE*BYTE_W+:GQ_ACC_W];
      wr_hmult_q  <= row_data[HEAD_MULT_BYTE*BYTE_W+:GQ_MULT_W];
      wr_hshift_q <= row_data[HEAD_SHIFT_BYTE*BYTE_W+:GQ_QSHIFT_W];
    end
  end

  assign wr_hw     = wr_hw_q;
  assign wr_hbias  = wr_hbias_q;
  assign wr_hmult  = wr_hmult_q;
  assign wr_hshift = wr_hshift_q;

endmodule
