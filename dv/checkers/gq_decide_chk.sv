module gq_decide_chk (
    clk,
    rst_n,
    dec_vld,
    dec_cav,
    dec_score,
    bs_hit,
    bs_level,
    armed,
    cfg_policy,
    cfg_cav_en,
    cfg_trip_hi,
    cfg_trip_lo,
    cfg_persist,
    clear_vld,
    clear_mask,
    vt_cnt,
    vt_trip,
    vt_cause,
    dc_cnt,
    dc_trip,
    dc_cause
);

  parameter int N_CAV = 8;

  /* verilator lint_off UNUSEDPARAM */  // shared constants, most are not used here
  `include "gq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  `include "gq_cav.vh"

  localparam int COUNT_MAX = 2 ** GQ_PERSIST_W - 1;

  input logic clk;
  input logic rst_n;
  input logic dec_vld;
  input logic [CAV_W-1:0] dec_cav;
  input logic [GQ_SCORE_W-1:0] dec_score;
  input logic [N_CAV-1:0] bs_hit;
  input logic [N_CAV-1:0] bs_level;
  input logic armed;
  input logic cfg_policy;
  input logic [N_CAV-1:0] cfg_cav_en;
  input logic [GQ_SCORE_W-1:0] cfg_trip_hi;
  input logic [GQ_SCORE_W-1:0] cfg_trip_lo;
  input logic [GQ_PERSIST_W-1:0] cfg_persist;
  input logic clear_vld;
  input logic [N_CAV-1:0] clear_mask;
  input logic [N_CAV*GQ_PERSIST_W-1:0] vt_cnt;
  input logic [N_CAV-1:0] vt_trip;
  input logic [N_CAV*GQ_TRIP_CAUSE_W-1:0] vt_cause;
  input logic [N_CAV*GQ_PERSIST_W-1:0] dc_cnt;
  input logic [N_CAV-1:0] dc_trip;
  input logic [N_CAV*GQ_TRIP_CAUSE_W-1:0] dc_cause;

  // UPSET WINDOW
  // A testbench that flips a state flop on purpose sets this for the edge
  // that loads the flipped value, since no logic property holds across it.
  bit upset_active = 1'b0;

  // UPSET HOOKS
  // The flops of a cavity sit in its generate block of the bound copy, which these reach by
  // upward names.
  for (genvar c = 0; c < N_CAV; c++) begin : g_hook
    task automatic tb_upset(int unit, int bitpos);
      case (unit)
        0: g_cav[c].dc_count_q[bitpos%GQ_PERSIST_W] = ~g_cav[c].dc_count_q[bitpos%GQ_PERSIST_W];
        1: g_cav[c].dc_trip_q = ~g_cav[c].dc_trip_q;
        default:
        g_cav[c].dc_cause_q[bitpos%GQ_TRIP_CAUSE_W] = ~g_cav[c].dc_cause_q[bitpos%GQ_TRIP_CAUSE_W];
      endcase
    endtask

    function automatic logic [GQ_PERSIST_W+GQ_TRIP_CAUSE_W:0] tb_state();
      return {g_cav[c].dc_count_q, g_cav[c].dc_cause_q, g_cav[c].dc_trip_q};
    endfunction
  end

  // STEP FROM THE VOTE
  // Every copy must load a function of the voted state and the shared inputs
  // alone. Two healthy copies then agree and outvote a faulty third, which is
  // the property the vote proof shows for the whole path.
  logic [N_CAV*GQ_PERSIST_W-1:0] want_cnt;
  logic [N_CAV-1:0] want_trip;
  logic [N_CAV*GQ_TRIP_CAUSE_W-1:0] want_cause;

  always_comb begin
    int threshold;
    bit policy_drop;
    threshold   = cfg_persist == 0 ? 1 : int'(cfg_persist);
    policy_drop = !armed && cfg_policy;
    for (int c = 0; c < N_CAV; c++) begin
      bit mine, alarm, set_any, clear_ok;
      bit [GQ_TRIP_CAUSE_W-1:0] cause;
      int cnt;
      mine = dec_vld && int'(dec_cav) == c && cfg_cav_en[c];
      cnt  = int'(vt_cnt[GQ_PERSIST_W*c+:GQ_PERSIST_W]);
      if (!armed) cnt = 0;
      else if (mine && $signed(dec_score) >= $signed(cfg_trip_hi))
        cnt = cnt == COUNT_MAX ? COUNT_MAX : cnt + 1;
      else if (mine && $signed(dec_score) < $signed(cfg_trip_lo)) cnt = 0;
      alarm = armed && cnt >= threshold;
      cause = {policy_drop, bs_hit[c], mine && alarm};
      set_any = cfg_cav_en[c] && cause != 0;
      clear_ok = clear_vld && clear_mask[c] && !alarm && !bs_level[c] && !policy_drop;
      want_cnt[GQ_PERSIST_W*c+:GQ_PERSIST_W] = GQ_PERSIST_W'(cnt);
      want_trip[c] = vt_trip[c];
      want_cause[GQ_TRIP_CAUSE_W*c+:GQ_TRIP_CAUSE_W] = vt_cause[GQ_TRIP_CAUSE_W*c+:GQ_TRIP_CAUSE_W];
      if (set_any && !vt_trip[c]) begin
        want_trip[c] = 1'b1;
        want_cause[GQ_TRIP_CAUSE_W*c+:GQ_TRIP_CAUSE_W] = cause;
      end else if (!set_any && clear_ok) begin
        want_trip[c] = 1'b0;
        want_cause[GQ_TRIP_CAUSE_W*c+:GQ_TRIP_CAUSE_W] = '0;
      end
    end
  end

  a_step_from_vote :
  assert property (@(posedge clk) disable iff (!rst_n || upset_active)
                   1'b1 |=> {dc_cnt, dc_trip, dc_cause} == $past(
      {want_cnt, want_trip, want_cause}
  ));

  // TRIP SETTING
  a_hit_sets_trip :
  assert property (@(posedge clk) disable iff (!rst_n || upset_active)
                   |(bs_hit & cfg_cav_en) |=> (dc_trip & $past(
      bs_hit & cfg_cav_en
  )) == $past(
      bs_hit & cfg_cav_en
  ));

  a_policy_holds_trips :
  assert property (
      @(posedge clk) disable iff (!rst_n || upset_active) !armed && cfg_policy |=> (dc_trip & $past(
      cfg_cav_en
  )) == $past(
      cfg_cav_en
  ));

  a_disarmed_count_zero :
  assert property (@(posedge clk) disable iff (!rst_n || upset_active) !armed |=> dc_cnt == '0);

endmodule

bind gq_decide gq_decide_chk #(
    .N_CAV(N_CAV)
) u_decide_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .dec_vld    (dec_vld),
    .dec_cav    (dec_cav),
    .dec_score  (dec_score),
    .bs_hit     (bs_hit),
    .bs_level   (bs_level),
    .armed      (armed),
    .cfg_policy (cfg_policy),
    .cfg_cav_en (cfg_cav_en),
    .cfg_trip_hi(cfg_trip_hi),
    .cfg_trip_lo(cfg_trip_lo),
    .cfg_persist(cfg_persist),
    .clear_vld  (clear_vld),
    .clear_mask (clear_mask),
    .vt_cnt     (vt_cnt),
    .vt_trip    (vt_trip),
    .vt_cause   (vt_cause),
    .dc_cnt     (dc_cnt),
    .dc_trip    (dc_trip),
    .dc_cause   (dc_cause)
);
