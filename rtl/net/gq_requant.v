// Requantizer that adds the bias and turns INT32 accumulators into INT8 groups.
module gq_requant (
    clk,
    rst_n,
    acc_vld,
    acc_tag,
    acc,
    rq_csel,
    bias,
    mult,
    shift,
    rq_vld,
    rq_tag,
    rq_grp,
    rq_last,
    rq_data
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
  localparam GRP_W = 2;  // group index, up to four groups
  localparam CHAN_W = GQ_ACC_W + GQ_MULT_W + GQ_QSHIFT_W;  // one held channel
  localparam GRP_HOLD_W = GQ_RQ_LANES * CHAN_W;
  localparam LANE_STAGES = GQ_RQ_LATENCY - 1;  // behind the capture stage
  localparam SIDE_W = TAG_W + GRP_W + 1;
  localparam integer LAST_GRP = RQ_GROUPS - 1;

  input wire clk;
  input wire rst_n;
  input wire acc_vld;
  input wire [TAG_W-1:0] acc_tag;
  input wire [N_CH*GQ_ACC_W-1:0] acc;
  output wire rq_csel;
  input wire [N_CH*GQ_ACC_W-1:0] bias;
  input wire [N_CH*GQ_MULT_W-1:0] mult;
  input wire [N_CH*GQ_QSHIFT_W-1:0] shift;
  output wire rq_vld;
  output wire [TAG_W-1:0] rq_tag;
  output wire [GRP_W-1:0] rq_grp;
  output wire rq_last;
  output wire [GQ_RQ_LANES*GQ_ACT_W-1:0] rq_data;

  genvar o;

  // CONSTANT HALF BY LAYER LSB
  assign rq_csel = acc_tag[CAV_W];

  // BIAS ADD AND CAPTURE
  wire [N_CH*CHAN_W-1:0] rq_capture;

  generate
    for (o = 0; o < N_CH; o = o + 1) begin : g_channel
      wire [GQ_ACC_W-1:0] acc_word;
      wire [GQ_ACC_W-1:0] bias_word;
      wire [  GQ_ACC_W:0] sum_wide;
      wire                overflow;
      wire [GQ_ACC_W-1:0] sum_sat;

      assign acc_word = acc[o*GQ_ACC_W+:GQ_ACC_W];
      assign bias_word = bias[o*GQ_ACC_W+:GQ_ACC_W];
      assign sum_wide = {acc_word[GQ_ACC_W-1], acc_word} + {bias_word[GQ_ACC_W-1], bias_word};
      assign overflow = sum_wide[GQ_ACC_W] != sum_wide[GQ_ACC_W-1];
      assign sum_sat = overflow ? {sum_wide[GQ_ACC_W], {(GQ_ACC_W - 1) {~sum_wide[GQ_ACC_W]}}} :
          sum_wide[GQ_ACC_W-1:0];
      assign rq_capture[o*CHAN_W+:CHAN_W] = {
        shift[o*GQ_QSHIFT_W+:GQ_QSHIFT_W], mult[o*GQ_MULT_W+:GQ_MULT_W], sum_sat
      };
    end
  endgenerate

  // GROUP HOLD
  // Shift the held vector down one group a cycle, so the lanes read group 0
  // with no selector.
  reg [N_CH*CHAN_W-1:0] rq_hold_s1;

  always @(posedge clk) begin
    if (acc_vld) rq_hold_s1 <= rq_capture;
    else rq_hold_s1 <= rq_hold_s1 >> GRP_HOLD_W;
  end

  // GROUP SEQUENCE
  reg rq_busy_s1;
  reg [GRP_W-1:0] rq_grp_s1;
  reg [TAG_W-1:0] rq_tag_s1;
  wire rq_last_s1;

  assign rq_last_s1 = rq_grp_s1 == LAST_GRP[GRP_W-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_busy_s1 <= 1'b0;
      rq_grp_s1  <= {GRP_W{1'b0}};
      rq_tag_s1  <= {TAG_W{1'b0}};
    end else if (acc_vld) begin
      rq_busy_s1 <= 1'b1;
      rq_grp_s1  <= {GRP_W{1'b0}};
      rq_tag_s1  <= acc_tag;
    end else if (rq_busy_s1) begin
      rq_busy_s1 <= !rq_last_s1;
      rq_grp_s1  <= rq_grp_s1 + {{(GRP_W - 1) {1'b0}}, 1'b1};
    end
  end

  // LANES
  generate
    for (o = 0; o < GQ_RQ_LANES; o = o + 1) begin : g_lane
      wire [CHAN_W-1:0] held;

      assign held = rq_hold_s1[o*CHAN_W+:CHAN_W];

      gq_requant_lane #(
          .N_CAV   (N_CAV),
          .N_CH    (N_CH),
          .N_LAYERS(N_LAYERS),
          .RELU    (1)
      ) u_lane (
          .clk     (clk),
          .rq_sum  (held[GQ_ACC_W-1:0]),
          .rq_mult (held[GQ_ACC_W+:GQ_MULT_W]),
          .rq_shift(held[GQ_ACC_W+GQ_MULT_W+:GQ_QSHIFT_W]),
          .rq_y_s4 (rq_data[o*GQ_ACT_W+:GQ_ACT_W])
      );
    end
  endgenerate

  // SIDE PIPELINE
  reg [LANE_STAGES-1:0] rq_vld_pipe;
  reg [LANE_STAGES*SIDE_W-1:0] rq_side_pipe;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rq_vld_pipe  <= {LANE_STAGES{1'b0}};
      rq_side_pipe <= {(LANE_STAGES * SIDE_W) {1'b0}};
    end else begin
      rq_vld_pipe  <= {rq_vld_pipe[LANE_STAGES-2:0], rq_busy_s1};
      rq_side_pipe <= {rq_side_pipe[(LANE_STAGES-1)*SIDE_W-1:0], rq_tag_s1, rq_grp_s1, rq_last_s1};
    end
  end

  assign rq_vld = rq_vld_pipe[LANE_STAGES-1];
  assign {rq_tag, rq_grp, rq_last} = rq_side_pipe[(LANE_STAGES-1)*SIDE_W+:SIDE_W];

endmodule
