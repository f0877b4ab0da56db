module gq_mac_chk #(
    parameter int N_CAV    = 8,
    parameter int N_CH     = 32,
    parameter int N_LAYERS = 6,
    parameter int TAG_BITS = 7
) (
    input logic                clk,
    input logic                rst_n,
    input logic                mac_vld,
    input logic                mac_first,
    input logic                mac_last,
    input logic [TAG_BITS-1:0] mac_tag,
    input logic                mc_vld,
    input logic [TAG_BITS-1:0] mc_tag
);

  /* verilator lint_off UNUSEDPARAM */  // shared constants, most are not used here
  `include "gq_defs.vh"
  `include "gq_derived.vh"
  `include "gq_net.vh"
  /* verilator lint_on UNUSEDPARAM */

  // PASS FRAMING
  logic in_pass;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) in_pass <= 1'b0;
    else if (mac_vld) in_pass <= !mac_last;
  end

  a_pass_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n) in_pass |-> mac_vld);

  a_pass_opens_with_first :
  assert property (@(posedge clk) disable iff (!rst_n) mac_vld && !in_pass |-> mac_first);

  a_no_first_inside_pass :
  assert property (@(posedge clk) disable iff (!rst_n) mac_vld && in_pass |-> !mac_first);

  // ONE RESULT PER PASS
  a_result_at_latency :
  assert property (@(posedge clk) disable iff (!rst_n) mac_vld &&
                   mac_last |-> ##GQ_MC_LATENCY mc_vld && mc_tag == $past(
      mac_tag, GQ_MC_LATENCY
  ));

  a_result_has_pass :
  assert property (@(posedge clk) disable iff (!rst_n) mc_vld |-> $past(
      mac_vld && mac_last, GQ_MC_LATENCY
  ));

endmodule

/* verilator lint_off DECLFILENAME */  // the checkers of the network datapath share one file
module gq_requant_chk #(
    parameter int N_CAV    = 8,
    parameter int N_CH     = 32,
    parameter int N_LAYERS = 6,
    parameter int TAG_BITS = 7
) (
    input logic                clk,
    input logic                rst_n,
    input logic                acc_vld,
    input logic [TAG_BITS-1:0] acc_tag,
    input logic                rq_csel,
    input logic                rq_vld,
    input logic [TAG_BITS-1:0] rq_tag,
    input logic [         1:0] rq_grp,
    input logic                rq_last
);

  /* verilator lint_off UNUSEDPARAM */  // shared constants, most are not used here
  `include "gq_defs.vh"
  `include "gq_derived.vh"
  `include "gq_net.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int HIST = GQ_RQ_LATENCY + RQ_GROUPS - 1;

  // INPUT SPACING
  int since_acc;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_acc <= RQ_GROUPS;
    else if (acc_vld) since_acc <= 1;
    else if (since_acc < RQ_GROUPS) since_acc <= since_acc + 1;
  end

  a_input_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) acc_vld |-> since_acc >= RQ_GROUPS);

  a_constant_half :
  assert property (@(posedge clk) disable iff (!rst_n) acc_vld |-> rq_csel == acc_tag[CAV_W]);

  // GROUPS OF EVERY VECTOR
  for (genvar g = 0; g < RQ_GROUPS; g++) begin : g_group
    a_group_out :
    assert property (@(posedge clk) disable iff (!rst_n) acc_vld |-> ##(GQ_RQ_LATENCY+g) rq_vld &&
                     rq_grp == g && rq_last == (g == RQ_GROUPS - 1) && rq_tag == $past(
        acc_tag, GQ_RQ_LATENCY + g
    ));
  end

  // NO OUTPUT WITHOUT A VECTOR
  logic [HIST-1:0] acc_hist;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) acc_hist <= '0;
    else acc_hist <= {acc_hist[HIST-2:0], acc_vld};
  end

  a_output_has_vector :
  assert property (@(posedge clk) disable iff (!rst_n) rq_vld ==
                   |acc_hist[GQ_RQ_LATENCY+RQ_GROUPS-2:GQ_RQ_LATENCY-1]);

endmodule

module gq_head_chk #(
    parameter int N_CAV    = 8,
    parameter int N_CH     = 32,
    parameter int N_LAYERS = 6,
    parameter int TAG_BITS = 7,
    parameter int CAV_BITS = 3
) (
    input logic                clk,
    input logic                rst_n,
    input logic                rq_vld,
    input logic [TAG_BITS-1:0] rq_tag,
    input logic [         1:0] rq_grp,
    input logic                rq_last,
    input logic                hd_vld,
    input logic [CAV_BITS-1:0] hd_cav
);

  /* verilator lint_off UNUSEDPARAM */  // shared constants, most are not used here
  `include "gq_defs.vh"
  `include "gq_derived.vh"
  `include "gq_net.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam logic [GQ_LAYER_W-1:0] LAST_LAYER = GQ_LAYER_W'(N_LAYERS - 1);
  localparam logic [1:0] LAST_GRP = 2'(RQ_GROUPS - 1);

  logic take;

  assign take = rq_vld && rq_tag[TAG_BITS-1:CAV_W] == LAST_LAYER;

  // GROUP ORDER
  logic [1:0] next_grp;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) next_grp <= '0;
    else if (take) next_grp <= rq_last ? 2'd0 : rq_grp + 2'd1;
  end

  a_groups_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> rq_grp == next_grp);

  a_last_group :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> rq_last == (rq_grp == LAST_GRP));

  // ONE SCORE PER CAVITY PASS
  a_score_at_latency :
  assert property (@(posedge clk) disable iff (!rst_n) take &&
                   rq_last |-> ##GQ_HD_LATENCY hd_vld && hd_cav == $past(
      rq_tag[CAV_W-1:0], GQ_HD_LATENCY
  ));

  a_score_has_pass :
  assert property (@(posedge clk) disable iff (!rst_n) hd_vld |-> $past(
      take && rq_last, GQ_HD_LATENCY
  ));

endmodule

bind gq_mac_array gq_mac_chk #(
    .N_CAV   (N_CAV),
    .N_CH    (N_CH),
    .N_LAYERS(N_LAYERS),
    .TAG_BITS(TAG_W)
) u_mac_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .mac_vld  (mac_vld),
    .mac_first(mac_first),
    .mac_last (mac_last),
    .mac_tag  (mac_tag),
    .mc_vld   (mc_vld),
    .mc_tag   (mc_tag)
);

bind gq_requant gq_requant_chk #(
    .N_CAV   (N_CAV),
    .N_CH    (N_CH),
    .N_LAYERS(N_LAYERS),
    .TAG_BITS(TAG_W)
) u_requant_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .acc_vld(acc_vld),
    .acc_tag(acc_tag),
    .rq_csel(rq_csel),
    .rq_vld (rq_vld),
    .rq_tag (rq_tag),
    .rq_grp (rq_grp),
    .rq_last(rq_last)
);

bind gq_head gq_head_chk #(
    .N_CAV   (N_CAV),
    .N_CH    (N_CH),
    .N_LAYERS(N_LAYERS),
    .TAG_BITS(TAG_W),
    .CAV_BITS(CAV_W)
) u_head_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .rq_vld (rq_vld),
    .rq_tag (rq_tag),
    .rq_grp (rq_grp),
    .rq_last(rq_last),
    .hd_vld (hd_vld),
    .hd_cav (hd_cav)
);
