// One copy of the per-cavity persistence, trip latch and trip cause state.
module gq_decide (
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

  parameter N_CAV = 8;

  /* verilator lint_off UNUSEDPARAM */  // shared constants, most are not used here
  `include "gq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  `include "gq_cav.vh"
  localparam [GQ_PERSIST_W-1:0] COUNT_MAX = {GQ_PERSIST_W{1'b1}};

  input wire clk;
  input wire rst_n;
  input wire dec_vld;
  input wire [CAV_W-1:0] dec_cav;
  input wire [GQ_SCORE_W-1:0] dec_score;
  input wire [N_CAV-1:0] bs_hit;
  input wire [N_CAV-1:0] bs_level;
  input wire armed;
  input wire cfg_policy;
  input wire [N_CAV-1:0] cfg_cav_en;
  input wire [GQ_SCORE_W-1:0] cfg_trip_hi;
  input wire [GQ_SCORE_W-1:0] cfg_trip_lo;
  input wire [GQ_PERSIST_W-1:0] cfg_persist;
  input wire clear_vld;
  input wire [N_CAV-1:0] clear_mask;
  input wire [N_CAV*GQ_PERSIST_W-1:0] vt_cnt;
  input wire [N_CAV-1:0] vt_trip;
  input wire [N_CAV*GQ_TRIP_CAUSE_W-1:0] vt_cause;
  output wire [N_CAV*GQ_PERSIST_W-1:0] dc_cnt;
  output wire [N_CAV-1:0] dc_trip;
  output wire [N_CAV*GQ_TRIP_CAUSE_W-1:0] dc_cause;

  // SHARED TERMS
  wire dc_score_high;
  wire dc_score_low;
  wire dc_policy_drop;
  wire [GQ_PERSIST_W-1:0] dc_persist_min;

  assign dc_score_high = $signed(dec_score) >= $signed(cfg_trip_hi);
  assign dc_score_low = $signed(dec_score) < $signed(cfg_trip_lo);
  assign dc_policy_drop = !armed && cfg_policy;
  assign dc_persist_min = (cfg_persist == {GQ_PERSIST_W{1'b0}}) ?
      {{(GQ_PERSIST_W - 1) {1'b0}}, 1'b1} : cfg_persist;

  // PER CAVITY
  genvar c;
  generate
    for (c = 0; c < N_CAV; c = c + 1) begin : g_cav
      wire [GQ_PERSIST_W-1:0] dc_voted_count;
      wire dc_voted_trip;
      wire dc_decision;
      wire dc_alarm;
      wire dc_net_set;
      wire [GQ_TRIP_CAUSE_W-1:0] dc_set_cause;
      wire dc_trip_set;
      wire dc_clear_ok;
      reg [GQ_PERSIST_W-1:0] dc_count_d;
      reg dc_trip_d;
      reg [GQ_TRIP_CAUSE_W-1:0] dc_cause_d;
      (* keep *) reg [GQ_PERSIST_W-1:0] dc_count_q;
      (* keep *) reg dc_trip_q;
      (* keep *) reg [GQ_TRIP_CAUSE_W-1:0] dc_cause_q;

      assign dc_voted_count = vt_cnt[c*GQ_PERSIST_W+:GQ_PERSIST_W];
      assign dc_voted_trip  = vt_trip[c];
      assign dc_decision    = dec_vld && dec_cav == c && cfg_cav_en[c];

      // persistence
      always @(*) begin
        dc_count_d = dc_voted_count;
        if (!armed) dc_count_d = {GQ_PERSIST_W{1'b0}};
        else if (dc_decision && dc_score_high)
          dc_count_d = (dc_voted_count == COUNT_MAX) ? COUNT_MAX : dc_voted_count + 1'b1;
        else if (dc_decision && dc_score_low) dc_count_d = {GQ_PERSIST_W{1'b0}};
      end

      assign dc_alarm = armed && dc_count_d >= dc_persist_min;
      assign dc_net_set = dc_decision && dc_alarm;

      // trip latch and cause
      assign dc_set_cause[GQ_TRIP_NET] = dc_net_set;
      assign dc_set_cause[GQ_TRIP_BACKSTOP] = bs_hit[c];
      assign dc_set_cause[GQ_TRIP_POLICY] = dc_policy_drop;
      assign dc_trip_set = cfg_cav_en[c] && (|dc_set_cause);
      assign
          dc_clear_ok = clear_vld && clear_mask[c] && !dc_alarm && !bs_level[c] && !dc_policy_drop;

      always @(*) begin
        dc_trip_d  = dc_voted_trip;
        dc_cause_d = vt_cause[c*GQ_TRIP_CAUSE_W+:GQ_TRIP_CAUSE_W];
        if (dc_trip_set && !dc_voted_trip) begin
          dc_trip_d  = 1'b1;
          dc_cause_d = dc_set_cause;
        end else if (!dc_trip_set && dc_clear_ok) begin
          dc_trip_d  = 1'b0;
          dc_cause_d = {GQ_TRIP_CAUSE_W{1'b0}};
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          dc_count_q <= {GQ_PERSIST_W{1'b0}};
          dc_trip_q  <= 1'b1;
          dc_cause_q <= {GQ_TRIP_CAUSE_W{1'b0}};
        end else begin
          dc_count_q <= dc_count_d;
          dc_trip_q  <= dc_trip_d;
          dc_cause_q <= dc_cause_d;
        end
      end

      assign dc_cnt[c*GQ_PERSIST_W+:GQ_PERSIST_W] = dc_count_q;
      assign dc_trip[c] = dc_trip_q;
      assign dc_cause[c*GQ_TRIP_CAUSE_W+:GQ_TRIP_CAUSE_W] = dc_cause_q;
    end
  endgenerate

endmodule
