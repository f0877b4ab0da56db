// Score head that folds the last layer's outputs into one signed INT8 score.
module gq_head (
    clk,
    rst_n,
    rq_vld,
    rq_tag,
    rq_grp,
    rq_last,
    rq_data,
    hw,
    hbias,
    hmult,
    hshift,
    hd_vld,
    hd_cav,
    hd_score
);

  parameter N_CAV = 8;
  parameter N_CH = 32;
  parameter N_LAYERS = 6;

  /* verilator lint_off UNUSEDPARAM */  // shared constants, most are not used here
  `include "gq_defs.vh"
  `include "gq_derived.vh"
  `include "gq_net.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam TAG_W = GQ_LAYER_W + CAV_W;
  localparam GRP_W = 2;
  localparam GRP_BITS = GQ_RQ_LANES * GQ_ACT_W;
  localparam PROD_W = 2 * GQ_ACT_W;
  localparam PAIR_W = PROD_W + 1;
  localparam GSUM_W = PROD_W + $clog2(GQ_RQ_LANES);
  localparam SUM_W = GQ_ACC_W + 1;  // bias plus dot product before saturation
  localparam LANE_STAGES = GQ_HD_LATENCY - 3;  // behind products, tree and accumulator
  localparam integer LAST_LAYER = N_LAYERS - 1;
  localparam [GRP_W:0] C_GROUPS = RQ_GROUPS[GRP_W:0];

  input wire clk;
  input wire rst_n;
  input wire rq_vld;
  input wire [TAG_W-1:0] rq_tag;
  input wire [GRP_W-1:0] rq_grp;
  input wire rq_last;
  input wire [GRP_BITS-1:0] rq_data;
  input wire [N_CH*GQ_ACT_W-1:0] hw;
  input wire [GQ_ACC_W-1:0] hbias;
  input wire [GQ_MULT_W-1:0] hmult;
  input wire [GQ_QSHIFT_W-1:0] hshift;
  output wire hd_vld;
  output wire [CAV_W-1:0] hd_cav;
  output wire [GQ_SCORE_W-1:0] hd_score;

  genvar k;

  // CONTROL PIPELINE
  wire hd_take_s0;

  assign hd_take_s0 = rq_vld && rq_tag[TAG_W-1:CAV_W] == LAST_LAYER[GQ_LAYER_W-1:0];

  reg hd_take_s1;
  reg hd_take_s2;
  reg hd_first_s1;
  reg hd_first_s2;
  reg hd_last_s1;
  reg hd_last_s2;
  reg hd_lane_vld_s3;
  reg [CAV_W-1:0] hd_cav_s1;
  reg [CAV_W-1:0] hd_cav_s2;
  reg [CAV_W-1:0] hd_cav_s3;
  reg [GRP_W:0] hd_count_s3;  // groups taken in this pass
  wire [GRP_W:0] hd_count_next;

  // Strobe a score only after every group of its pass was taken. An upset take,
  // first or last flop then drops the strobe, which the tag check reports.
  assign hd_count_next = hd_first_s2 ? {{GRP_W{1'b0}}, 1'b1} : hd_count_s3 + 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hd_take_s1     <= 1'b0;
      hd_take_s2     <= 1'b0;
      hd_first_s1    <= 1'b0;
      hd_first_s2    <= 1'b0;
      hd_last_s1     <= 1'b0;
      hd_last_s2     <= 1'b0;
      hd_lane_vld_s3 <= 1'b0;
      hd_cav_s1      <= {CAV_W{1'b0}};
      hd_cav_s2      <= {CAV_W{1'b0}};
      hd_cav_s3      <= {CAV_W{1'b0}};
      hd_count_s3    <= C_GROUPS;  // a lost first flag fails on the first pass
    end else begin
      hd_take_s1     <= hd_take_s0;
      hd_take_s2     <= hd_take_s1;
      hd_first_s1    <= rq_grp == {GRP_W{1'b0}};
      hd_first_s2    <= hd_first_s1;
      hd_last_s1     <= rq_last;
      hd_last_s2     <= hd_last_s1;
      hd_lane_vld_s3 <= hd_take_s2 && hd_last_s2 && hd_count_next == C_GROUPS;
      hd_cav_s1      <= rq_tag[CAV_W-1:0];
      hd_cav_s2      <= hd_cav_s1;
      hd_cav_s3      <= hd_cav_s2;
      if (hd_take_s2) hd_count_s3 <= hd_count_next;
    end
  end

  // GROUP WEIGHTS
  reg [GRP_BITS-1:0] hd_hw_grp;
  integer group;

  always @* begin
    hd_hw_grp = {GRP_BITS{1'b0}};
    for (group = 0; group < RQ_GROUPS; group = group + 1) begin
      if (rq_grp == group[GRP_W-1:0]) hd_hw_grp = hw[group*GRP_BITS+:GRP_BITS];
    end
  end

  // PRODUCTS AND FIRST ADDER LEVEL
  reg [GQ_RQ_LANES/2*PAIR_W-1:0] hd_pair_s1;

  generate
    for (k = 0; k < GQ_RQ_LANES / 2; k = k + 1) begin : g_pair
      wire signed [GQ_ACT_W-1:0] act0;
      wire signed [GQ_ACT_W-1:0] act1;
      wire signed [GQ_ACT_W-1:0] weight0;
      wire signed [GQ_ACT_W-1:0] weight1;
      wire signed [  PROD_W-1:0] prod0;
      wire signed [  PROD_W-1:0] prod1;
      wire signed [  PAIR_W-1:0] pair;

      assign act0    = $signed(rq_data[(2*k)*GQ_ACT_W+:GQ_ACT_W]);
      assign act1    = $signed(rq_data[(2*k+1)*GQ_ACT_W+:GQ_ACT_W]);
      assign weight0 = $signed(hd_hw_grp[(2*k)*GQ_ACT_W+:GQ_ACT_W]);
      assign weight1 = $signed(hd_hw_grp[(2*k+1)*GQ_ACT_W+:GQ_ACT_W]);
      assign prod0   = act0 * weight0;
      assign prod1   = act1 * weight1;
      assign pair    = prod0 + prod1;

      always @(posedge clk) hd_pair_s1[k*PAIR_W+:PAIR_W] <= $unsigned(pair);
    end
  endgenerate

  // GROUP SUM
  wire signed [PAIR_W-1:0] hd_pair0;
  wire signed [PAIR_W-1:0] hd_pair1;
  wire signed [PAIR_W-1:0] hd_pair2;
  wire signed [PAIR_W-1:0] hd_pair3;
  wire signed [  PAIR_W:0] hd_half_low;
  wire signed [  PAIR_W:0] hd_half_high;
  wire signed [GSUM_W-1:0] hd_gsum;

  assign hd_pair0     = $signed(hd_pair_s1[0+:PAIR_W]);
  assign hd_pair1     = $signed(hd_pair_s1[PAIR_W+:PAIR_W]);
  assign hd_pair2     = $signed(hd_pair_s1[2*PAIR_W+:PAIR_W]);
  assign hd_pair3     = $signed(hd_pair_s1[3*PAIR_W+:PAIR_W]);
  assign hd_half_low  = hd_pair0 + hd_pair1;
  assign hd_half_high = hd_pair2 + hd_pair3;
  assign hd_gsum      = hd_half_low + hd_half_high;

  reg [GSUM_W-1:0] hd_gsum_s2;

  always @(posedge clk) hd_gsum_s2 <= $unsigned(hd_gsum);

  // ACCUMULATOR
  wire [SUM_W-1:0] hd_gsum_ext;
  wire [SUM_W-1:0] hd_acc_base;
  reg  [SUM_W-1:0] hd_acc_s3;

  assign hd_gsum_ext = {{(SUM_W - GSUM_W) {hd_gsum_s2[GSUM_W-1]}}, hd_gsum_s2};
  assign hd_acc_base = hd_first_s2 ? {hbias[GQ_ACC_W-1], hbias} : hd_acc_s3;

  always @(posedge clk) begin
    if (hd_take_s2) hd_acc_s3 <= hd_acc_base + hd_gsum_ext;
  end

  // SATURATION TO INT32
  wire                hd_overflow;
  wire [GQ_ACC_W-1:0] hd_sum_sat;

  assign hd_overflow = hd_acc_s3[SUM_W-1] != hd_acc_s3[SUM_W-2];
  assign hd_sum_sat = hd_overflow ? {hd_acc_s3[SUM_W-1], {(GQ_ACC_W - 1) {~hd_acc_s3[SUM_W-1]}}} :
      hd_acc_s3[GQ_ACC_W-1:0];

  // SCORE REQUANTIZATION
  gq_requant_lane #(
      .N_CAV   (N_CAV),
      .N_CH    (N_CH),
      .N_LAYERS(N_LAYERS),
      .RELU    (0)
  ) u_lane (
      .clk     (clk),
      .rq_sum  (hd_sum_sat),
      .rq_mult (hmult),
      .rq_shift(hshift),
      .rq_y_s4 (hd_score)
  );

  // SCORE STROBE
  reg [      LANE_STAGES-1:0] hd_vld_pipe;
  reg [LANE_STAGES*CAV_W-1:0] hd_cav_pipe;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hd_vld_pipe <= {LANE_STAGES{1'b0}};
      hd_cav_pipe <= {(LANE_STAGES * CAV_W) {1'b0}};
    end else begin
      hd_vld_pipe <= {hd_vld_pipe[LANE_STAGES-2:0], hd_lane_vld_s3};
      hd_cav_pipe <= {hd_cav_pipe[(LANE_STAGES-1)*CAV_W-1:0], hd_cav_s3};
    end
  end

  assign hd_vld = hd_vld_pipe[LANE_STAGES-1];
  assign hd_cav = hd_cav_pipe[(LANE_STAGES-1)*CAV_W+:CAV_W];

endmodule
