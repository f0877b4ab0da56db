// One requantizer lane from INT32 sum to INT8.
module gq_requant_lane (
    clk,
    rq_sum,
    rq_mult,
    rq_shift,
    rq_y_s4
);

  parameter N_CAV = 8;
  parameter N_CH = 32;
  parameter N_LAYERS = 6;
  parameter RELU = 1;

  /* verilator lint_off UNUSEDPARAM */  // shared constants, most are not used here
  `include "gq_defs.vh"
  `include "gq_derived.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam HALF_W = GQ_ACC_W / 2;  // partial product operand
  localparam PP_W = 2 * HALF_W;
  localparam PROD_W = GQ_ACC_W + GQ_MULT_W;
  localparam UPPER_W = PROD_W - HALF_W;  // product bits above the low partial product
  localparam LOW_W = GQ_ACC_W;  // carry-select split of the upper field
  localparam HIGH_W = UPPER_W - LOW_W;

  input wire clk;
  input wire [GQ_ACC_W-1:0] rq_sum;
  input wire [GQ_MULT_W-1:0] rq_mult;
  input wire [GQ_QSHIFT_W-1:0] rq_shift;
  output reg [GQ_ACT_W-1:0] rq_y_s4;

  // PARTIAL PRODUCTS
  // The mixed products take a zero-extended 17-bit operand, because the low
  // halves are unsigned.
  wire signed [HALF_W:0] rq_sum_high;
  wire signed [HALF_W:0] rq_mult_high;
  wire signed [HALF_W:0] rq_sum_low;
  wire signed [HALF_W:0] rq_mult_low;
  wire signed [PP_W-1:0] rq_pp_hh;
  wire signed [  PP_W:0] rq_pp_hl;
  wire signed [  PP_W:0] rq_pp_lh;

  assign rq_sum_high  = $signed({rq_sum[GQ_ACC_W-1], rq_sum[GQ_ACC_W-1:HALF_W]});
  assign rq_mult_high = $signed({rq_mult[GQ_MULT_W-1], rq_mult[GQ_MULT_W-1:HALF_W]});
  assign rq_sum_low   = $signed({1'b0, rq_sum[HALF_W-1:0]});
  assign rq_mult_low  = $signed({1'b0, rq_mult[HALF_W-1:0]});
  assign rq_pp_hh     = rq_sum_high * rq_mult_high;
  assign rq_pp_hl     = rq_sum_high * rq_mult_low;
  assign rq_pp_lh     = rq_sum_low * rq_mult_high;

  reg [PP_W-1:0] rq_pp_hh_s1;
  reg [PP_W:0] rq_pp_hl_s1;
  reg [PP_W:0] rq_pp_lh_s1;
  reg [PP_W-1:0] rq_pp_ll_s1;
  reg [GQ_QSHIFT_W-1:0] rq_shift_s1;

  always @(posedge clk) begin
    rq_pp_hh_s1 <= $unsigned(rq_pp_hh);
    rq_pp_hl_s1 <= $unsigned(rq_pp_hl);
    rq_pp_lh_s1 <= $unsigned(rq_pp_lh);
    rq_pp_ll_s1 <= rq_sum[HALF_W-1:0] * rq_mult[HALF_W-1:0];
    rq_shift_s1 <= rq_shift;
  end

  // PRODUCT SUM
  // The 48-bit add of bits 63:16 is split as a carry-select adder to keep the
  // longest carry chain at 32 bits.
  wire [UPPER_W-1:0] rq_term_a;
  wire [UPPER_W-1:0] rq_term_b;
  wire [UPPER_W-1:0] rq_term_c;
  wire [UPPER_W-1:0] rq_csa_sum;
  wire [UPPER_W-1:0] rq_csa_carry;
  wire [LOW_W:0] rq_upper_low;
  wire [HIGH_W-1:0] rq_upper_high0;
  wire [HIGH_W-1:0] rq_upper_high1;
  wire [UPPER_W-1:0] rq_upper;

  assign rq_term_a = {rq_pp_hh_s1, rq_pp_ll_s1[PP_W-1:HALF_W]};
  assign rq_term_b = {{(UPPER_W - PP_W - 1) {rq_pp_hl_s1[PP_W]}}, rq_pp_hl_s1};
  assign rq_term_c = {{(UPPER_W - PP_W - 1) {rq_pp_lh_s1[PP_W]}}, rq_pp_lh_s1};
  assign rq_csa_sum = rq_term_a ^ rq_term_b ^ rq_term_c;
  assign rq_csa_carry = {
    (rq_term_a[UPPER_W-2:0] & rq_term_b[UPPER_W-2:0]) |
        (rq_term_a[UPPER_W-2:0] & rq_term_c[UPPER_W-2:0]) |
        (rq_term_b[UPPER_W-2:0] & rq_term_c[UPPER_W-2:0]),
    1'b0
  };
  assign rq_upper_low = {1'b0, rq_csa_sum[LOW_W-1:0]} + {1'b0, rq_csa_carry[LOW_W-1:0]};
  assign rq_upper_high0 = rq_csa_sum[UPPER_W-1:LOW_W] + rq_csa_carry[UPPER_W-1:LOW_W];
  assign rq_upper_high1 = rq_upper_high0 + {{(HIGH_W - 1) {1'b0}}, 1'b1};
  assign rq_upper = {
    rq_upper_low[LOW_W] ? rq_upper_high1 : rq_upper_high0, rq_upper_low[LOW_W-1:0]
  };

  reg [PROD_W-1:0] rq_prod_s2;
  reg [GQ_QSHIFT_W-1:0] rq_shift_s2;

  always @(posedge clk) begin
    rq_prod_s2  <= {rq_upper, rq_pp_ll_s1[HALF_W-1:0]};
    rq_shift_s2 <= rq_shift_s1;
  end

  // SHIFT AND ROUNDING BITS
  // Guard and sticky are taken through masks to avoid a subtraction.
  wire [PROD_W-1:0] rq_rem_mask;
  wire [PROD_W-1:0] rq_sticky_mask;
  wire [PROD_W-1:0] rq_quotient;

  assign rq_rem_mask    = ~({PROD_W{1'b1}} << rq_shift_s2);
  assign rq_sticky_mask = rq_rem_mask >> 1;
  assign rq_quotient    = $unsigned($signed(rq_prod_s2) >>> rq_shift_s2);

  reg [PROD_W-1:0] rq_quotient_s3;
  reg rq_guard_s3;
  reg rq_sticky_s3;

  always @(posedge clk) begin
    rq_quotient_s3 <= rq_quotient;
    rq_guard_s3    <= |(rq_prod_s2 & rq_rem_mask & ~rq_sticky_mask);
    rq_sticky_s3   <= |(rq_prod_s2 & rq_sticky_mask);
  end

  // ROUND AND SATURATE
  // A quotient of 127 saturates whether or not it rounds up, so the 8-bit
  // increment never overflows.
  localparam [GQ_ACT_W-1:0] INT8_MAX = {1'b0, {(GQ_ACT_W - 1) {1'b1}}};
  localparam [GQ_ACT_W-1:0] INT8_MIN = {1'b1, {(GQ_ACT_W - 1) {1'b0}}};

  wire rq_round_up;
  wire rq_sign;
  wire rq_sat_high;
  wire rq_sat_low;
  wire [GQ_ACT_W-1:0] rq_rounded;
  wire [GQ_ACT_W-1:0] rq_y;

  assign rq_round_up = rq_guard_s3 && (rq_sticky_s3 || rq_quotient_s3[0]);
  assign rq_sign = rq_quotient_s3[PROD_W-1];
  assign rq_sat_high = !rq_sign &&
      (|rq_quotient_s3[PROD_W-2:GQ_ACT_W-1] || &rq_quotient_s3[GQ_ACT_W-2:0]);
  assign rq_sat_low = rq_sign && !(&rq_quotient_s3[PROD_W-2:GQ_ACT_W-1]);
  assign rq_rounded = rq_quotient_s3[GQ_ACT_W-1:0] + {{(GQ_ACT_W - 1) {1'b0}}, rq_round_up};
  assign rq_y = rq_sat_high ? INT8_MAX : rq_sat_low ? INT8_MIN : rq_rounded;

  always @(posedge clk) begin
    if (RELU != 0 && rq_y[GQ_ACT_W-1]) rq_y_s4 <= {GQ_ACT_W{1'b0}};
    else rq_y_s4 <= rq_y;
  end

endmodule
