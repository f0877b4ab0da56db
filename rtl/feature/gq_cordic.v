// Pipelined vectoring CORDIC for the amplitude and phase of an I/Q pair.
module gq_cordic (
    clk,
    rst_n,
    in_vld,
    in_i,
    in_q,
    cr_vld,
    cr_amp,
    cr_ang
);

  /* verilator lint_off UNUSEDPARAM */  // shared constants, most are not used here
  `include "gq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam W = GQ_CORDIC_W;
  localparam ITER = GQ_CORDIC_ITER;
  localparam KINV_W = 16;
  localparam PROD_LO_W = GQ_IQ_W + KINV_W;
  localparam X_HI_W = W - 1 - GQ_IQ_W;  // X is never negative, so bit W-1 is clear
  localparam PROD_HI_W = X_HI_W + KINV_W;
  localparam SUM_W = PROD_LO_W + X_HI_W + 1;
  localparam AMP_SHIFT = 18;
  localparam [SUM_W-1:0] AMP_ROUND = 1 << (AMP_SHIFT - 1);
  localparam [PROD_LO_W-1:0] KINV_LO = {{(PROD_LO_W - KINV_W) {1'b0}}, GQ_CORDIC_KINV};
  localparam [PROD_HI_W-1:0] KINV_HI = {{(PROD_HI_W - KINV_W) {1'b0}}, GQ_CORDIC_KINV};
  localparam [GQ_ANGLE_W-1:0] HALF_TURN = 1 << (GQ_ANGLE_W - 1);

  input wire clk;
  input wire rst_n;
  input wire in_vld;
  input wire [GQ_IQ_W-1:0] in_i;
  input wire [GQ_IQ_W-1:0] in_q;
  output reg cr_vld;
  output reg [GQ_AMP_W-1:0] cr_amp;
  output reg [GQ_ANGLE_W-1:0] cr_ang;

  // ANGLE TABLE
  function [GQ_ANGLE_W-1:0] atan_step(input integer index);
    case (index)
      0: atan_step = 16'd8192;
      1: atan_step = 16'd4836;
      2: atan_step = 16'd2555;
      3: atan_step = 16'd1297;
      4: atan_step = 16'd651;
      5: atan_step = 16'd326;
      6: atan_step = 16'd163;
      7: atan_step = 16'd81;
      8: atan_step = 16'd41;
      9: atan_step = 16'd20;
      10: atan_step = 16'd10;
      11: atan_step = 16'd5;
      12: atan_step = 16'd3;
      13: atan_step = 16'd1;
      14: atan_step = 16'd1;
      default: atan_step = 16'd0;
    endcase
  endfunction

  // PRE-ROTATION
  // Negate one bit wider, because -I of -32768 needs 17 bits.
  wire signed [GQ_IQ_W:0] in_i_wide;
  wire signed [GQ_IQ_W:0] in_q_wide;
  wire in_left;
  wire signed [GQ_IQ_W:0] x_start;
  wire signed [GQ_IQ_W:0] y_start;

  assign in_i_wide = $signed({in_i[GQ_IQ_W-1], in_i});
  assign in_q_wide = $signed({in_q[GQ_IQ_W-1], in_q});
  assign in_left   = in_i[GQ_IQ_W-1];
  assign x_start   = in_left ? -in_i_wide : in_i_wide;
  assign y_start   = in_left ? -in_q_wide : in_q_wide;

  reg [ITER:0] cr_vld_q;
  reg signed [W-1:0] cr_x_q[0:ITER];
  reg signed [W-1:0] cr_y_q[0:ITER];
  reg [GQ_ANGLE_W-1:0] cr_z_q[0:ITER];

  always @(posedge clk) begin
    cr_x_q[0] <= $signed(
        {{(W - GQ_IQ_W - 1 - GQ_CORDIC_GUARD) {x_start[GQ_IQ_W]}}, x_start, {GQ_CORDIC_GUARD{1'b0}}}
    );
    cr_y_q[0] <= $signed(
        {{(W - GQ_IQ_W - 1 - GQ_CORDIC_GUARD) {y_start[GQ_IQ_W]}}, y_start, {GQ_CORDIC_GUARD{1'b0}}}
    );
    cr_z_q[0] <= in_left ? HALF_TURN : {GQ_ANGLE_W{1'b0}};
  end

  // ITERATIONS
  genvar step;
  generate
    for (step = 0; step < ITER; step = step + 1) begin : g_iter
      wire signed [W-1:0] x_shift;
      wire signed [W-1:0] y_shift;
      wire y_neg;

      assign x_shift = cr_x_q[step] >>> step;
      assign y_shift = cr_y_q[step] >>> step;
      assign y_neg   = cr_y_q[step][W-1];

      always @(posedge clk) begin
        if (y_neg) begin
          cr_x_q[step+1] <= cr_x_q[step] - y_shift;
          cr_y_q[step+1] <= cr_y_q[step] + x_shift;
          cr_z_q[step+1] <= cr_z_q[step] - atan_step(step);
        end else begin
          cr_x_q[step+1] <= cr_x_q[step] + y_shift;
          cr_y_q[step+1] <= cr_y_q[step] - x_shift;
          cr_z_q[step+1] <= cr_z_q[step] + atan_step(step);
        end
      end
    end
  endgenerate

  // GAIN CORRECTION PRODUCTS
  /* verilator lint_off UNUSEDSIGNAL */  // sign bit, always clear after the pre-rotation
  wire [W-1:0] x_final;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [PROD_LO_W-1:0] cr_prod_lo_q;
  reg [PROD_HI_W-1:0] cr_prod_hi_q;
  reg [GQ_ANGLE_W-1:0] cr_z_prod_q;

  assign x_final = $unsigned(cr_x_q[ITER]);

  always @(posedge clk) begin
    cr_prod_lo_q <= {{KINV_W{1'b0}}, x_final[GQ_IQ_W-1:0]} * KINV_LO;
    cr_prod_hi_q <= {{KINV_W{1'b0}}, x_final[W-2:GQ_IQ_W]} * KINV_HI;
    cr_z_prod_q  <= cr_z_q[ITER];
  end

  // ROUNDED SUM
  /* verilator lint_off UNUSEDSIGNAL */  // bits below the rounding shift only carry
  wire [SUM_W-1:0] amp_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [SUM_W-AMP_SHIFT-1:0] cr_amp_wide_q;
  reg [GQ_ANGLE_W-1:0] cr_z_sum_q;

  assign amp_sum = {{(SUM_W - PROD_LO_W) {1'b0}}, cr_prod_lo_q} +
      {{(SUM_W - PROD_HI_W - GQ_IQ_W) {1'b0}}, cr_prod_hi_q, {GQ_IQ_W{1'b0}}} + AMP_ROUND;

  always @(posedge clk) begin
    cr_amp_wide_q <= amp_sum[SUM_W-1:AMP_SHIFT];
    cr_z_sum_q <= cr_z_prod_q;
  end

  // CLAMP
  always @(posedge clk) begin
    if (|cr_amp_wide_q[SUM_W-AMP_SHIFT-1:GQ_AMP_W]) cr_amp <= {GQ_AMP_W{1'b1}};
    else cr_amp <= cr_amp_wide_q[GQ_AMP_W-1:0];
    cr_ang <= cr_z_sum_q;
  end

  // VALID PIPELINE
  reg [1:0] cr_vld_out_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cr_vld_q     <= {(ITER + 1) {1'b0}};
      cr_vld_out_q <= 2'd0;
      cr_vld       <= 1'b0;
    end else begin
      cr_vld_q     <= {cr_vld_q[ITER-1:0], in_vld};
      cr_vld_out_q <= {cr_vld_out_q[0], cr_vld_q[ITER]};
      cr_vld       <= cr_vld_out_q[1];
    end
  end

endmodule
