// Requantizer constants by layer parity, and the head set.
module gq_wregs_const #(
    parameter N_CAV    = 8,
    parameter N_CH     = 32,
    parameter N_LAYERS = 6,
    parameter IDX_W    = 7
) (
    input  wire               clk,
    input  wire               wc_load,
    input  wire               wc_half,
    input  wire [  IDX_W-1:0] wc_idx,
    input  wire               wc_head,
    input  wire [      511:0] row_data,
    input  wire               rq_csel,
    output wire [N_CH*32-1:0] wr_bias,
    output wire [N_CH*32-1:0] wr_mult,
    output wire [ N_CH*6-1:0] wr_shift,
    output wire [ N_CH*8-1:0] wr_hw,
    output wire [       31:0] wr_hbias,
    output wire [       31:0] wr_hmult,
    output wire [        5:0] wr_hshift
);

  /* verilator lint_off UNUSEDPARAM */  // shared constants, most are not used here
  `include "gq_defs.vh"
  `include "gq_derived.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam CONST_W = CROWS_BIAS * GQ_ROW_W;
  localparam SHIFT_W = N_CH * GQ_QSHIFT_W;
  localparam BIAS_W = N_CH * GQ_ACC_W;
  localparam BYTE_W = 8;
  localparam [IDX_W-1:0] MULT_ROW = CROWS_BIAS[IDX_W-1:0];
  localparam [IDX_W-1:0] SHIFT_ROW = 2 * MULT_ROW;

  // HEAD ROW FIELDS
  localparam HEAD_BIAS_BYTE = 32;
  localparam HEAD_MULT_BYTE = 36;
  localparam HEAD_SHIFT_BYTE = 40;

  // CONSTANT HALVES
  reg     [2*CONST_W-1:0] wc_bias_q;
  reg     [2*CONST_W-1:0] wc_mult_q;
  reg     [2*SHIFT_W-1:0] wc_shift_q;
  integer                 half;
  integer                 part;
  integer                 channel;

  always @(posedge clk) begin
    for (half = 0; half < 2; half = half + 1) begin
      if (wc_load && wc_half == half[0]) begin
        for (part = 0; part < CROWS_BIAS; part = part + 1) begin
          if (wc_idx == part[IDX_W-1:0])
            wc_bias_q[half*CONST_W+part*GQ_ROW_W+:GQ_ROW_W] <= row_data;
          if (wc_idx == MULT_ROW + part[IDX_W-1:0])
            wc_mult_q[half*CONST_W+part*GQ_ROW_W+:GQ_ROW_W] <= row_data;
        end
        if (wc_idx == SHIFT_ROW) begin
          for (channel = 0; channel < N_CH; channel = channel + 1)
          wc_shift_q[half*SHIFT_W+channel*GQ_QSHIFT_W+:GQ_QSHIFT_W] <=
              row_data[channel*BYTE_W+:GQ_QSHIFT_W];
        end
      end
    end
  end

  assign wr_bias  = rq_csel ? wc_bias_q[CONST_W+:BIAS_W] : wc_bias_q[0+:BIAS_W];
  assign wr_mult  = rq_csel ? wc_mult_q[CONST_W+:BIAS_W] : wc_mult_q[0+:BIAS_W];
  assign wr_shift = rq_csel ? wc_shift_q[SHIFT_W+:SHIFT_W] : wc_shift_q[0+:SHIFT_W];

  // HEAD SET
  reg [N_CH*BYTE_W-1:0] wc_hw_q;
  reg [   GQ_ACC_W-1:0] wc_hbias_q;
  reg [  GQ_MULT_W-1:0] wc_hmult_q;
  reg [GQ_QSHIFT_W-1:0] wc_hshift_q;

  always @(posedge clk) begin
    if (wc_head) begin
      wc_hw_q     <= row_data[N_CH*BYTE_W-1:0];
      wc_hbias_q  <= row_data[HEAD_BIAS_BYTE*BYTE_W+:GQ_ACC_W];
      wc_hmult_q  <= row_data[HEAD_MULT_BYTE*BYTE_W+:GQ_MULT_W];
      wc_hshift_q <= row_data[HEAD_SHIFT_BYTE*BYTE_W+:GQ_QSHIFT_W];
    end
  end

  assign wr_hw     = wc_hw_q;
  assign wr_hbias  = wc_hbias_q;
  assign wr_hmult  = wc_hmult_q;
  assign wr_hshift = wc_hshift_q;

endmodule
