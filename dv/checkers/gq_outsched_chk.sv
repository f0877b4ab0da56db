module gq_outsched_chk #(
    parameter int N_CAV      = 8,
    parameter int N_CH       = 32,
    parameter int N_LAYERS   = 6,
    parameter int LAYER_BITS = 4,
    parameter int CAV_BITS   = 3
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           sq_win,
    input logic [         LAYER_BITS-1:0] sq_win_layer,
    input logic [           CAV_BITS-1:0] sq_win_cav,
    input logic                           sq_end,
    input logic                           sq_dec_vld,
    input logic [           CAV_BITS-1:0] sq_dec_cav,
    input logic                           rq_vld,
    input logic [LAYER_BITS+CAV_BITS-1:0] rq_tag,
    input logic [                    1:0] rq_grp,
    input logic                           rq_last,
    input logic                           hd_vld,
    input logic [           CAV_BITS-1:0] hd_cav,
    input logic                           os_vld,
    input logic [LAYER_BITS+CAV_BITS-1:0] os_tag,
    input logic [                    1:0] os_grp,
    input logic                           os_last,
    input logic                           os_bad,
    input logic                           os_fail
);

  /* verilator lint_off UNUSEDPARAM */  // shared constants, most are not used here
  `include "gq_defs.vh"
  `include "gq_derived.vh"
  `include "gq_net.vh"
  /* verilator lint_on UNUSEDPARAM */

  // PASS TIMING
  // Window to first output group, from the latencies of the feed, the array
  // and the requantizer, and window to decision through the head.
  localparam int OUT_L0 = GQ_HS_MAC_DELAY + SLICES_L0 - 1 + GQ_MC_LATENCY + GQ_RQ_LATENCY;
  localparam int OUT_LN = GQ_HS_MAC_DELAY + SLICES_LN - 1 + GQ_MC_LATENCY + GQ_RQ_LATENCY;
  localparam int DEC_DELAY = OUT_LN + RQ_GROUPS - 1 + GQ_HD_LATENCY;

  // TESTBENCH EVENTS
  // A testbench that forces a decision strobe away calls tb_withhold in that
  // cycle, and one that flips a control flop of a MAC pass calls tb_upset
  // after the flip. The pass may then leave the schedule until the end of
  // the evaluation in progress, and the tag check must still fail exactly
  // where the datapath does.
  int withholds = 0;
  int withholds_seen;
  int withheld_cav = 0;
  int upsets = 0;
  int upsets_closed;

  task automatic tb_withhold(int cav);
    withheld_cav = cav;
    withholds++;
  endtask

  task automatic tb_upset();
    upsets++;
  endtask

  typedef struct {
    longint due;
    int     layer;
    int     cav;
    int     grp;
  } group_t;

  longint cycle;
  group_t groups   [    $];
  group_t decisions[    $];
  int     seen     [N_CAV];
  bit     missing  [N_CAV];
  int     next_cav;
  bit     fail_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle <= 0;
      groups.delete();
      decisions.delete();
      next_cav       <= 0;
      withholds_seen <= withholds;
      upsets_closed  <= upsets;
      fail_q         <= 1'b0;
      for (int c = 0; c < N_CAV; c++) begin
        seen[c]    <= 0;
        missing[c] <= 1'b0;
      end
    end else begin
      bit exp_vld, exp_dec, withheld, slot, rq_fail, hd_fail;
      int slot_cav;
      group_t exp;
      exp_vld = groups.size() > 0 && groups[0].due == cycle;
      exp = exp_vld ? groups[0] : '{0, 0, 0, 0};
      if (exp_vld) void'(groups.pop_front());

      // OUTPUT GROUPS FOLLOW THE WINDOWS
      a_output_scheduled :
      assert (os_vld == exp_vld)
      else $error("output schedule strobe %0b, windows expect %0b", os_vld, exp_vld);
      if (exp_vld) begin
        a_output_tag :
        assert (int'(os_tag[LAYER_BITS+CAV_BITS-1:CAV_BITS]) == exp.layer &&
                int'(os_tag[CAV_BITS-1:0]) == exp.cav && int'(os_grp) == exp.grp &&
                os_last == (exp.grp == RQ_GROUPS - 1))
        else
          $error(
              "output group tag %h group %0d, windows expect layer %0d cavity %0d group %0d",
              os_tag,
              os_grp,
              exp.layer,
              exp.cav,
              exp.grp
          );
      end

      // DECISIONS FOLLOW THE LAST LAYER'S WINDOWS
      exp_dec  = decisions.size() > 0 && decisions[0].due == cycle;
      withheld = withholds != withholds_seen;
      withholds_seen <= withholds;
      if (withheld) begin
        a_withheld_strobe :
        assert (exp_dec && decisions[0].cav == withheld_cav && !sq_dec_vld)
        else $error("decision of cavity %0d withheld off the schedule", withheld_cav);
      end else begin
        a_decision_scheduled :
        assert (sq_dec_vld == exp_dec && (!exp_dec || int'(sq_dec_cav) == decisions[0].cav))
        else $error("decision strobe %0b cavity %0d off the schedule", sq_dec_vld, sq_dec_cav);
      end
      if (exp_dec) void'(decisions.pop_front());

      // ONE DECISION PER CAVITY PER EVALUATION
      // A withheld strobe keeps its place in cavity order and leaves its
      // cavity undecided. Every evaluation starts again at cavity 0.
      slot     = sq_dec_vld || withheld;
      slot_cav = withheld ? withheld_cav : int'(sq_dec_cav);
      if (slot) begin
        a_decision_order :
        assert (slot_cav == next_cav)
        else $error("decision of cavity %0d where cavity %0d is next", slot_cav, next_cav);
      end
      if (sq_dec_vld) seen[sq_dec_cav] <= seen[sq_dec_cav] + 1;
      if (withheld) missing[withheld_cav] <= 1'b1;
      if (sq_end) begin
        a_all_slots :
        assert (next_cav == N_CAV && !slot)
        else $error("evaluation ends after %0d decisions", next_cav);
        for (int c = 0; c < N_CAV; c++) begin
          a_one_decision_each :
          assert (seen[c] == (missing[c] ? 0 : 1))
          else $error("cavity %0d got %0d decisions in the evaluation", c, seen[c]);
          seen[c]    <= 0;
          missing[c] <= 1'b0;
        end
        next_cav <= 0;
      end else if (slot) begin
        next_cav <= next_cav + 1;
      end

      // TAG CHECK
      // The requantizer output is compared with the expected group and the
      // head's strobe with the decision strobe, in every cycle in which
      // either side is valid. Without an upset only a withheld strobe may
      // leave the head's own strobe unmatched.
      rq_fail = (rq_vld || exp_vld) &&
          !(rq_vld && exp_vld && int'(rq_tag[LAYER_BITS+CAV_BITS-1:CAV_BITS]) == exp.layer &&
            int'(rq_tag[CAV_BITS-1:0]) == exp.cav && int'(rq_grp) == exp.grp &&
            rq_last == (exp.grp == RQ_GROUPS - 1));
      hd_fail = (hd_vld || sq_dec_vld) && !(hd_vld && sq_dec_vld && hd_cav == sq_dec_cav);
      a_tag_check :
      assert (os_bad == (rq_fail || hd_fail))
      else
        $error(
            "tag check %0b, requantizer %0b head %0b off the schedule", os_bad, rq_fail, hd_fail
        );
      a_datapath_on_schedule :
      assert (upsets != upsets_closed ||
              (!rq_fail && (!hd_fail || (withheld && hd_vld && int'(hd_cav) == withheld_cav))))
      else $error("requantizer %0b head %0b off the schedule with no upset", rq_fail, hd_fail);
      if (sq_end) upsets_closed <= upsets;

      // FAILING CYCLE FLAG
      a_fail_flag :
      assert (os_fail == fail_q)
      else $error("failing cycle flag %0b, the check failed %0b", os_fail, fail_q);
      fail_q <= rq_fail || hd_fail;

      if (sq_win) begin
        longint first;
        first = sq_win_layer == 0 ? longint'(OUT_L0) : longint'(OUT_LN);
        for (int g = 0; g < RQ_GROUPS; g++) begin
          groups.push_back('{cycle + first + longint'(g), int'(sq_win_layer), int'(sq_win_cav), g});
        end
        if (int'(sq_win_layer) == N_LAYERS - 1) begin
          decisions.push_back('{cycle + longint'(DEC_DELAY), 0, int'(sq_win_cav), 0});
        end
      end
      cycle <= cycle + 1;
    end
  end

endmodule

bind gq_outsched gq_outsched_chk #(
    .N_CAV     (N_CAV),
    .N_CH      (N_CH),
    .N_LAYERS  (N_LAYERS),
    .LAYER_BITS(GQ_LAYER_W),
    .CAV_BITS  (CAV_W)
) u_outsched_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .sq_win      (sq_win),
    .sq_win_layer(sq_win_layer),
    .sq_win_cav  (sq_win_cav),
    .sq_end      (sq_end),
    .sq_dec_vld  (sq_dec_vld),
    .sq_dec_cav  (sq_dec_cav),
    .rq_vld      (rq_vld),
    .rq_tag      (rq_tag),
    .rq_grp      (rq_grp),
    .rq_last     (rq_last),
    .hd_vld      (hd_vld),
    .hd_cav      (hd_cav),
    .os_vld      (os_vld),
    .os_tag      (os_tag),
    .os_grp      (os_grp),
    .os_last     (os_last),
    .os_bad      (os_bad),
    .os_fail     (os_fail)
);
