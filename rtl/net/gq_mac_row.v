// One MAC row with its products, adder tree and accumulator.
module gq_mac_row (
    clk,
    mc_act_s0,
    mc_wt_s0,
    mc_acc_en_s3,
    mc_acc_first_s3,
    mc_acc_s4
);

  parameter N_CAV = 8;
  parameter N_CH = 32;
  parameter N_LAYERS = 6;

  /* verilator lint_off UNUSEDPARAM */  // shared constants, most are not used here
  `include "gq_defs.vh"
  `include "gq_derived.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam PROD_W = 2 * GQ_ACT_W;
  localparam PAIR_W = PROD_W + 1;
  localparam QUAD_W = PROD_W + 2;
  localparam QUAD_N = N_LANE / 4;  // four products per first-stage sum
  localparam ROW_W = QUAD_W + $clog2(QUAD_N);

  input wire clk;
  input wire [LANE_VEC_W-1:0] mc_act_s0;
  input wire [LANE_VEC_W-1:0] mc_wt_s0;
  input wire mc_acc_en_s3;
  input wire mc_acc_first_s3;
  output reg [GQ_ACC_W-1:0] mc_acc_s4;

  genvar j;

  // PRODUCTS
  reg [N_LANE*PROD_W-1:0] mc_prod_s1;

  generate
    for (j = 0; j < N_LANE; j = j + 1) begin : g_lane
      wire signed [GQ_ACT_W-1:0] act;
      wire signed [GQ_ACT_W-1:0] weight;
      wire signed [  PROD_W-1:0] prod;

      assign act    = $signed(mc_act_s0[j*GQ_ACT_W+:GQ_ACT_W]);
      assign weight = $signed(mc_wt_s0[j*GQ_ACT_W+:GQ_ACT_W]);
      assign prod   = act * weight;

      always @(posedge clk) mc_prod_s1[j*PROD_W+:PROD_W] <= $unsigned(prod);
    end
  endgenerate

  // FIRST TWO ADDER LEVELS
  reg [QUAD_N*QUAD_W-1:0] mc_quad_s2;

  generate
    for (j = 0; j < QUAD_N; j = j + 1) begin : g_quad
      wire signed [PROD_W-1:0] prod0;
      wire signed [PROD_W-1:0] prod1;
      wire signed [PROD_W-1:0] prod2;
      wire signed [PROD_W-1:0] prod3;
      wire signed [PAIR_W-1:0] pair_low;
      wire signed [PAIR_W-1:0] pair_high;
      wire signed [QUAD_W-1:0] quad;

      assign prod0     = $signed(mc_prod_s1[(4*j+0)*PROD_W+:PROD_W]);
      assign prod1     = $signed(mc_prod_s1[(4*j+1)*PROD_W+:PROD_W]);
      assign prod2     = $signed(mc_prod_s1[(4*j+2)*PROD_W+:PROD_W]);
      assign prod3     = $signed(mc_prod_s1[(4*j+3)*PROD_W+:PROD_W]);
      assign pair_low  = prod0 + prod1;
      assign pair_high = prod2 + prod3;
      assign quad      = pair_low + pair_high;

      always @(posedge clk) mc_quad_s2[j*QUAD_W+:QUAD_W] <= $unsigned(quad);
    end
  endgenerate

  // REMAINING ADDER LEVELS
  wire signed [ROW_W-1:0] mc_row_sum;

  generate
    if (QUAD_N == 2) begin : g_tree2  // 8 lanes
      wire signed [QUAD_W-1:0] quad0;
      wire signed [QUAD_W-1:0] quad1;

      assign quad0      = $signed(mc_quad_s2[0+:QUAD_W]);
      assign quad1      = $signed(mc_quad_s2[QUAD_W+:QUAD_W]);
      assign mc_row_sum = quad0 + quad1;
    end else begin : g_tree4
      wire signed [QUAD_W-1:0] quad0;
      wire signed [QUAD_W-1:0] quad1;
      wire signed [QUAD_W-1:0] quad2;
      wire signed [QUAD_W-1:0] quad3;
      wire signed [ ROW_W-2:0] half_low;
      wire signed [ ROW_W-2:0] half_high;

      assign quad0      = $signed(mc_quad_s2[0+:QUAD_W]);
      assign quad1      = $signed(mc_quad_s2[QUAD_W+:QUAD_W]);
      assign quad2      = $signed(mc_quad_s2[2*QUAD_W+:QUAD_W]);
      assign quad3      = $signed(mc_quad_s2[3*QUAD_W+:QUAD_W]);
      assign half_low   = quad0 + quad1;
      assign half_high  = quad2 + quad3;
      assign mc_row_sum = half_low + half_high;
    end
  endgenerate

  reg [ROW_W-1:0] mc_row_s3;

  always @(posedge clk) mc_row_s3 <= $unsigned(mc_row_sum);

  // ACCUMULATOR
  wire [GQ_ACC_W-1:0] mc_row_ext;
  wire [GQ_ACC_W-1:0] mc_acc_base;

  assign mc_row_ext  = {{(GQ_ACC_W - ROW_W) {mc_row_s3[ROW_W-1]}}, mc_row_s3};
  assign mc_acc_base = mc_acc_first_s3 ? {GQ_ACC_W{1'b0}} : mc_acc_s4;

  always @(posedge clk) begin
    if (mc_acc_en_s3) mc_acc_s4 <= mc_acc_base + mc_row_ext;
  end

endmodule
