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


  // UPSET HOOKS
  // A testbench flips one control flop of the bound unit through tb_upset.
  // With live set the flip waits for the next cycle in which the flop carries
  // a pass, so its outcome is fixed. The pass assertions below pause for
  // QUIET cycles after a flip, and tb_quiet pauses them for an upset
  // upstream.
  localparam int QUIET = 64;
  longint cycle;
  longint quiet_until = 0;
  logic   quiet;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cycle <= 0;
    else cycle <= cycle + 1;
  end

  assign quiet = cycle < quiet_until;

  task automatic tb_quiet(int cycles);
    quiet_until = cycle + longint'(cycles);
  endtask

  function automatic bit tb_live(int unit);
    case (unit)
      0: return gq_mac_array.mc_vld_s1;
      1: return gq_mac_array.mc_vld_s2;
      2: return gq_mac_array.mc_vld_s3;
      3: return gq_mac_array.mc_vld_s3 && gq_mac_array.mc_first_s3;
      4, 5: return gq_mac_array.mc_vld_s3 && gq_mac_array.mc_last_s3;
      default: return gq_mac_array.mc_vld;
    endcase
  endfunction

  task automatic tb_upset(int unit, int bitpos, bit live);
    if (live) do @(negedge clk); while (!tb_live(unit));
    quiet_until = cycle + longint'(QUIET);
    case (unit)
      0: gq_mac_array.mc_vld_s1 = ~gq_mac_array.mc_vld_s1;
      1: gq_mac_array.mc_vld_s2 = ~gq_mac_array.mc_vld_s2;
      2: gq_mac_array.mc_vld_s3 = ~gq_mac_array.mc_vld_s3;
      3: gq_mac_array.mc_first_s3 = ~gq_mac_array.mc_first_s3;
      4: gq_mac_array.mc_last_s3 = ~gq_mac_array.mc_last_s3;
      5: gq_mac_array.mc_tag_s3[bitpos%TAG_BITS] = ~gq_mac_array.mc_tag_s3[bitpos%TAG_BITS];
      6: gq_mac_array.mc_vld = ~gq_mac_array.mc_vld;
      default: gq_mac_array.mc_tag[bitpos%TAG_BITS] = ~gq_mac_array.mc_tag[bitpos%TAG_BITS];
    endcase
  endtask

  // PASS FRAMING
  logic in_pass;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) in_pass <= 1'b0;
    else if (mac_vld) in_pass <= !mac_last;
  end

  a_pass_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n || quiet) in_pass |-> mac_vld);

  a_pass_opens_with_first :
  assert property (@(posedge clk) disable iff (!rst_n || quiet) mac_vld && !in_pass |-> mac_first);

  a_no_first_inside_pass :
  assert property (@(posedge clk) disable iff (!rst_n || quiet) mac_vld && in_pass |-> !mac_first);

  // ONE RESULT PER PASS
  a_result_at_latency :
  assert property (@(posedge clk) disable iff (!rst_n || quiet) mac_vld &&
                   mac_last |-> ##GQ_MC_LATENCY mc_vld && mc_tag == $past(
      mac_tag, GQ_MC_LATENCY
  ));

  a_result_has_pass :
  assert property (@(posedge clk) disable iff (!rst_n || quiet) mc_vld |-> $past(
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
  localparam int STAGES = GQ_RQ_LATENCY - 1;
  localparam int SIDE_W = TAG_BITS + 3;

  // UPSET HOOKS
  // A testbench flips one control flop of the bound unit through tb_upset.
  // With live set the flip waits for the next cycle in which the flop carries
  // a pass, so its outcome is fixed. The pass assertions below pause for
  // QUIET cycles after a flip, and tb_quiet pauses them for an upset
  // upstream.
  localparam int QUIET = 64;
  longint cycle;
  longint quiet_until = 0;
  logic   quiet;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cycle <= 0;
    else cycle <= cycle + 1;
  end

  assign quiet = cycle < quiet_until;

  task automatic tb_quiet(int cycles);
    quiet_until = cycle + longint'(cycles);
  endtask

  function automatic bit tb_live(int unit, int bitpos);
    case (unit)
      0: return gq_requant.rq_busy_s1 && !gq_requant.rq_last_s1;
      1, 2: return gq_requant.rq_busy_s1;
      3: return gq_requant.rq_vld_pipe[bitpos%STAGES];
      default: return gq_requant.rq_vld;
    endcase
  endfunction

  task automatic tb_upset(int unit, int bitpos, bit live);
    if (live) do @(negedge clk); while (!tb_live(unit, bitpos));
    quiet_until = cycle + longint'(QUIET);
    case (unit)
      0: gq_requant.rq_busy_s1 = ~gq_requant.rq_busy_s1;
      1: gq_requant.rq_tag_s1[bitpos%TAG_BITS] = ~gq_requant.rq_tag_s1[bitpos%TAG_BITS];
      2: gq_requant.rq_grp_s1[bitpos%2] = ~gq_requant.rq_grp_s1[bitpos%2];
      3: gq_requant.rq_vld_pipe[bitpos%STAGES] = ~gq_requant.rq_vld_pipe[bitpos%STAGES];
      default:
      gq_requant.rq_side_pipe[(STAGES-1)*SIDE_W+3+bitpos%TAG_BITS] =
          ~gq_requant.rq_side_pipe[(STAGES-1)*SIDE_W+3+bitpos%TAG_BITS];
    endcase
  endtask

  // INPUT SPACING
  int since_acc;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_acc <= RQ_GROUPS;
    else if (acc_vld) since_acc <= 1;
    else if (since_acc < RQ_GROUPS) since_acc <= since_acc + 1;
  end

  a_input_spacing :
  assert property (@(posedge clk) disable iff (!rst_n || quiet) acc_vld |-> since_acc >= RQ_GROUPS);

  a_constant_half :
  assert
      property (@(posedge clk) disable iff (!rst_n || quiet) acc_vld |-> rq_csel == acc_tag[CAV_W]);

  // GROUPS OF EVERY VECTOR
  for (genvar g = 0; g < RQ_GROUPS; g++) begin : g_group
    a_group_out :
    assert property (@(posedge clk) disable iff (!rst_n || quiet) acc_vld |-> ##(GQ_RQ_LATENCY+g)
                     rq_vld && rq_grp == g && rq_last == (g == RQ_GROUPS - 1) && rq_tag == $past(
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
  assert property (@(posedge clk) disable iff (!rst_n || quiet) rq_vld ==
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

  localparam int STAGES = GQ_HD_LATENCY - 3;

  // UPSET HOOKS
  // A testbench flips one control flop of the bound unit through tb_upset.
  // With live set the flip waits for the next cycle in which the flop carries
  // a pass, so its outcome is fixed. The pass assertions below pause for
  // QUIET cycles after a flip, and tb_quiet pauses them for an upset
  // upstream.
  localparam int QUIET = 64;
  longint cycle;
  longint quiet_until = 0;
  logic   quiet;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cycle <= 0;
    else cycle <= cycle + 1;
  end

  assign quiet = cycle < quiet_until;

  task automatic tb_quiet(int cycles);
    quiet_until = cycle + longint'(cycles);
  endtask

  function automatic bit tb_live(int unit, int bitpos);
    case (unit)
      0: return gq_head.hd_take_s1;
      1: return gq_head.hd_take_s2;
      2: return gq_head.hd_take_s2 && gq_head.hd_first_s2;
      3: return gq_head.hd_take_s2 && gq_head.hd_last_s2;
      4, 5: return gq_head.hd_lane_vld_s3;
      6: return gq_head.hd_vld_pipe[bitpos%STAGES];
      default: return gq_head.hd_vld;
    endcase
  endfunction

  task automatic tb_upset(int unit, int bitpos, bit live);
    if (live) do @(negedge clk); while (!tb_live(unit, bitpos));
    quiet_until = cycle + longint'(QUIET);
    case (unit)
      0: gq_head.hd_take_s1 = ~gq_head.hd_take_s1;
      1: gq_head.hd_take_s2 = ~gq_head.hd_take_s2;
      2: gq_head.hd_first_s2 = ~gq_head.hd_first_s2;
      3: gq_head.hd_last_s2 = ~gq_head.hd_last_s2;
      4: gq_head.hd_lane_vld_s3 = ~gq_head.hd_lane_vld_s3;
      5: gq_head.hd_cav_s3[bitpos%CAV_BITS] = ~gq_head.hd_cav_s3[bitpos%CAV_BITS];
      6: gq_head.hd_vld_pipe[bitpos%STAGES] = ~gq_head.hd_vld_pipe[bitpos%STAGES];
      default:
      gq_head.hd_cav_pipe[(STAGES-1)*CAV_BITS+bitpos%CAV_BITS] =
          ~gq_head.hd_cav_pipe[(STAGES-1)*CAV_BITS+bitpos%CAV_BITS];
    endcase
  endtask

  logic take;

  assign take = rq_vld && rq_tag[TAG_BITS-1:CAV_W] == LAST_LAYER;

  // GROUP ORDER
  logic [1:0] next_grp;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) next_grp <= '0;
    else if (take) next_grp <= rq_last ? 2'd0 : rq_grp + 2'd1;
  end

  a_groups_in_order :
  assert property (@(posedge clk) disable iff (!rst_n || quiet) take |-> rq_grp == next_grp);

  a_last_group :
  assert property (
      @(posedge clk) disable iff (!rst_n || quiet) take |-> rq_last == (rq_grp == LAST_GRP));

  // ONE SCORE PER CAVITY PASS
  a_score_at_latency :
  assert property (@(posedge clk) disable iff (!rst_n || quiet) take &&
                   rq_last |-> ##GQ_HD_LATENCY hd_vld && hd_cav == $past(
      rq_tag[CAV_W-1:0], GQ_HD_LATENCY
  ));

  a_score_has_pass :
  assert property (@(posedge clk) disable iff (!rst_n || quiet) hd_vld |-> $past(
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
