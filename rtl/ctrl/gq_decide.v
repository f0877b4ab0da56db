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
  localparam [GQ_PERSIST_W-1:0] CNT_MAX = {GQ_PERSIST_W{1'b1}};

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
  wire score_high;
  wire score_low;
  wire policy_drop;
  wire [GQ_PERSIST_W-1:0] persist_min;

  assign score_high = $signed(dec_score) >= $signed(cfg_trip_hi);
  assign score_low = $signed(dec_score) < $signed(cfg_trip_lo);
  assign policy_drop = !armed && cfg_policy;
  assign persist_min = (cfg_persist == {GQ_PERSIST_W{1'b0}}) ? {{(GQ_PERSIST_W - 1) {1'b0}}, 1'b1} :
      cfg_persist;

  // PER CAVITY
  genvar c;
  generate
    for (c = 0; c < N_CAV; c = c + 1) begin : g_cav
      wire [GQ_PERSIST_W-1:0] cnt_q;
      wire trip_q;
      wire decision;
      wire alarm;
      wire net_set;
      wire [GQ_TRIP_CAUSE_W-1:0] set_cause;
      wire trip_set;
      wire clear_ok;
      reg [GQ_PERSIST_W-1:0] cnt_d;
      reg trip_d;
      reg [GQ_TRIP_CAUSE_W-1:0] cause_d;
      (* keep *) reg [GQ_PERSIST_W-1:0] cnt_r;
      (* keep *) reg trip_r;
      (* keep *) reg [GQ_TRIP_CAUSE_W-1:0] cause_r;

      assign cnt_q    = vt_cnt[c*GQ_PERSIST_W+:GQ_PERSIST_W];
      assign trip_q   = vt_trip[c];
      assign decision = dec_vld && dec_cav == c && cfg_cav_en[c];

      // persistence
      always @(*) begin
        cnt_d = cnt_q;
        if (!armed) cnt_d = {GQ_PERSIST_W{1'b0}};
        else if (decision && score_high) cnt_d = (cnt_q == CNT_MAX) ? CNT_MAX : cnt_q + 1'b1;
        else if (decision && score_low) cnt_d = {GQ_PERSIST_W{1'b0}};
      end

      assign alarm = armed && cnt_d >= persist_min;
      assign net_set = decision && alarm;

      // trip latch and cause
      assign set_cause[GQ_TRIP_NET] = net_set;
      assign set_cause[GQ_TRIP_BACKSTOP] = bs_hit[c];
      assign set_cause[GQ_TRIP_POLICY] = policy_drop;
      assign trip_set = cfg_cav_en[c] && (|set_cause);
      assign clear_ok = clear_vld && clear_mask[c] && !alarm && !bs_level[c] && !policy_drop;

      always @(*) begin
        trip_d  = trip_q;
        cause_d = vt_cause[c*GQ_TRIP_CAUSE_W+:GQ_TRIP_CAUSE_W];
        if (trip_set && !trip_q) begin
          trip_d  = 1'b1;
          cause_d = set_cause;
        end else if (!trip_set && clear_ok) begin
          trip_d  = 1'b0;
          cause_d = {GQ_TRIP_CAUSE_W{1'b0}};
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cnt_r   <= {GQ_PERSIST_W{1'b0}};
          trip_r  <= 1'b1;
          cause_r <= {GQ_TRIP_CAUSE_W{1'b0}};
        end else begin
          cnt_r   <= cnt_d;
          trip_r  <= trip_d;
          cause_r <= cause_d;
        end
      end

      assign dc_cnt[c*GQ_PERSIST_W+:GQ_PERSIST_W] = cnt_r;
      assign dc_trip[c] = trip_r;
      assign dc_cause[c*GQ_TRIP_CAUSE_W+:GQ_TRIP_CAUSE_W] = cause_r;
    end
  endgenerate

endmodule
