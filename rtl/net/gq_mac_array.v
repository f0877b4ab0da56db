// MAC array of N_CH rows by N_LANE signed INT8 lanes with INT32 accumulators.
module gq_mac_array (
    clk,
    rst_n,
    mac_vld,
    mac_first,
    mac_last,
    mac_tag,
    mac_act,
    mac_wt,
    mc_vld,
    mc_tag,
    mc_acc
);

  parameter N_CAV = 8;
  parameter N_CH = 32;
  parameter N_LAYERS = 6;

  /* verilator lint_off UNUSEDPARAM */  // shared constants, most are not used here
  `include "gq_defs.vh"
  `include "gq_derived.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam TAG_W = GQ_LAYER_W + CAV_W;
  localparam COUNT_W = $clog2(SLICES_LN + 1) + 1;  // holds twice a pass
  localparam [COUNT_W-1:0] C_SLICES_L0 = SLICES_L0[COUNT_W-1:0];
  localparam [COUNT_W-1:0] C_SLICES_LN = SLICES_LN[COUNT_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire mac_vld;
  input wire mac_first;
  input wire mac_last;
  input wire [TAG_W-1:0] mac_tag;
  input wire [LANE_VEC_W-1:0] mac_act;
  input wire [GQ_SLICE_W-1:0] mac_wt;
  output reg mc_vld;
  output reg [TAG_W-1:0] mc_tag;
  output wire [N_CH*GQ_ACC_W-1:0] mc_acc;

  // CONTROL PIPELINE
  reg mc_vld_s1;
  reg mc_vld_s2;
  reg mc_vld_s3;
  reg mc_first_s1;
  reg mc_first_s2;
  reg mc_first_s3;
  reg mc_last_s1;
  reg mc_last_s2;
  reg mc_last_s3;
  reg [TAG_W-1:0] mc_tag_s1;
  reg [TAG_W-1:0] mc_tag_s2;
  reg [TAG_W-1:0] mc_tag_s3;
  reg [COUNT_W-1:0] mc_count_s4;  // slices accumulated in this pass
  wire [COUNT_W-1:0] mc_count_next;
  wire [COUNT_W-1:0] mc_count_want;

  // Strobe only a pass that summed the slice count of its layer. An upset
  // enable or first flop then drops the result, which the tag check reports.
  assign mc_count_next = mc_first_s3 ? {{(COUNT_W - 1) {1'b0}}, 1'b1} : mc_count_s4 + 1'b1;
  assign mc_count_want = mc_tag_s3[TAG_W-1:CAV_W] == {GQ_LAYER_W{1'b0}} ? C_SLICES_L0 : C_SLICES_LN;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mc_vld_s1   <= 1'b0;
      mc_vld_s2   <= 1'b0;
      mc_vld_s3   <= 1'b0;
      mc_first_s1 <= 1'b0;
      mc_first_s2 <= 1'b0;
      mc_first_s3 <= 1'b0;
      mc_last_s1  <= 1'b0;
      mc_last_s2  <= 1'b0;
      mc_last_s3  <= 1'b0;
      mc_tag_s1   <= {TAG_W{1'b0}};
      mc_tag_s2   <= {TAG_W{1'b0}};
      mc_tag_s3   <= {TAG_W{1'b0}};
      mc_count_s4 <= C_SLICES_LN;  // a lost first flag fails on the first pass
      mc_vld      <= 1'b0;
      mc_tag      <= {TAG_W{1'b0}};
    end else begin
      mc_vld_s1   <= mac_vld;
      mc_vld_s2   <= mc_vld_s1;
      mc_vld_s3   <= mc_vld_s2;
      mc_first_s1 <= mac_first;
      mc_first_s2 <= mc_first_s1;
      mc_first_s3 <= mc_first_s2;
      mc_last_s1  <= mac_last;
      mc_last_s2  <= mc_last_s1;
      mc_last_s3  <= mc_last_s2;
      mc_tag_s1   <= mac_tag;
      mc_tag_s2   <= mc_tag_s1;
      mc_tag_s3   <= mc_tag_s2;
      mc_vld      <= mc_vld_s3 && mc_last_s3 && mc_count_next == mc_count_want;
      if (mc_vld_s3) mc_count_s4 <= mc_count_next;
      if (mc_vld_s3 && mc_last_s3) mc_tag <= mc_tag_s3;
    end
  end

  // ROWS
  genvar o;

  generate
    for (o = 0; o < N_CH; o = o + 1) begin : g_row
      gq_mac_row #(
          .N_CAV   (N_CAV),
          .N_CH    (N_CH),
          .N_LAYERS(N_LAYERS)
      ) u_row (
          .clk            (clk),
          .mc_act_s0      (mac_act),
          .mc_wt_s0       (mac_wt[o*LANE_VEC_W+:LANE_VEC_W]),
          .mc_acc_en_s3   (mc_vld_s3),
          .mc_acc_first_s3(mc_first_s3),
          .mc_acc_s4      (mc_acc[o*GQ_ACC_W+:GQ_ACC_W])
      );
    end
  endgenerate

endmodule
