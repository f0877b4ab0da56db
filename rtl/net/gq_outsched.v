// Output schedule of the network engine and the pass tag check against it.
module gq_outsched (
    clk,
    rst_n,
    sq_win,
    sq_win_layer,
    sq_win_cav,
    sq_end,
    sq_dec_vld,
    sq_dec_cav,
    rq_vld,
    rq_tag,
    rq_grp,
    rq_last,
    hd_vld,
    hd_cav,
    os_vld,
    os_tag,
    os_grp,
    os_last,
    os_fail,
    os_err,
    os_restart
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

  // window to first output group
  localparam OUT_L0 = GQ_HS_MAC_DELAY + SLICES_L0 - 1 + GQ_MC_LATENCY + GQ_RQ_LATENCY;
  localparam OUT_LN = GQ_HS_MAC_DELAY + SLICES_LN - 1 + GQ_MC_LATENCY + GQ_RQ_LATENCY;
  localparam CNT_W = $clog2(OUT_LN);
  localparam STEP_W = $clog2(WINDOW_PERIOD_LN + 1);
  localparam OS_W = 2 + CNT_W + 2 * GQ_LAYER_W + STEP_W + CAV_W;

  localparam WAIT_L0 = OUT_L0 - 2;
  localparam WAIT_LN = OUT_LN - 2;
  localparam PERIOD_L0_END = WINDOW_PERIOD_L0 - 1;
  localparam PERIOD_LN_END = WINDOW_PERIOD_LN - 1;
  localparam GRP_END = RQ_GROUPS - 1;
  localparam CAV_END = N_CAV - 1;

  localparam [CNT_W-1:0] C_WAIT_L0 = WAIT_L0[CNT_W-1:0];
  localparam [CNT_W-1:0] C_WAIT_LN = WAIT_LN[CNT_W-1:0];
  localparam [STEP_W-1:0] C_PERIOD_L0_END = PERIOD_L0_END[STEP_W-1:0];
  localparam [STEP_W-1:0] C_PERIOD_LN_END = PERIOD_LN_END[STEP_W-1:0];
  localparam [STEP_W-1:0] C_GRP_END = GRP_END[STEP_W-1:0];
  localparam [CAV_W-1:0] C_CAV_END = CAV_END[CAV_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire sq_win;
  input wire [GQ_LAYER_W-1:0] sq_win_layer;
  input wire [CAV_W-1:0] sq_win_cav;
  input wire sq_end;
  input wire sq_dec_vld;
  input wire [CAV_W-1:0] sq_dec_cav;
  input wire rq_vld;
  input wire [TAG_W-1:0] rq_tag;
  input wire [GRP_W-1:0] rq_grp;
  input wire rq_last;
  input wire hd_vld;
  input wire [CAV_W-1:0] hd_cav;
  output wire os_vld;
  output wire [TAG_W-1:0] os_tag;
  output wire [GRP_W-1:0] os_grp;
  output wire os_last;
  output reg os_fail;
  output reg os_err;
  output wire [N_CAV-1:0] os_restart;

  // VOTED OUTPUT SCHEDULE
  // One countdown and one run are enough, because a layer's outputs end before
  // the next layer's countdown expires.
  wire                  os_wait_q;
  wire [     CNT_W-1:0] os_cnt_q;
  wire [GQ_LAYER_W-1:0] os_wait_layer_q;
  wire                  os_run_q;
  wire [GQ_LAYER_W-1:0] os_layer_q;
  wire [    STEP_W-1:0] os_step_q;
  wire [     CAV_W-1:0] os_cav_q;
  reg                   os_wait_d;
  reg  [     CNT_W-1:0] os_cnt_d;
  reg  [GQ_LAYER_W-1:0] os_wait_layer_d;
  reg                   os_run_d;
  reg  [GQ_LAYER_W-1:0] os_layer_d;
  reg  [    STEP_W-1:0] os_step_d;
  reg  [     CAV_W-1:0] os_cav_d;
  wire                  os_step_end;

  assign os_step_end = os_step_q ==
      (os_layer_q == {GQ_LAYER_W{1'b0}} ? C_PERIOD_L0_END : C_PERIOD_LN_END);

  always @(*) begin
    os_wait_d       = os_wait_q;
    os_cnt_d        = os_cnt_q;
    os_wait_layer_d = os_wait_layer_q;
    os_run_d        = os_run_q;
    os_layer_d      = os_layer_q;
    os_step_d       = os_step_q;
    os_cav_d        = os_cav_q;

    // countdown
    if (sq_win && sq_win_cav == {CAV_W{1'b0}}) begin
      os_wait_d       = 1'b1;
      os_cnt_d        = sq_win_layer == {GQ_LAYER_W{1'b0}} ? C_WAIT_L0 : C_WAIT_LN;
      os_wait_layer_d = sq_win_layer;
    end else if (os_wait_q) begin
      os_wait_d = os_cnt_q != {CNT_W{1'b0}};
      os_cnt_d  = os_cnt_q - 1'b1;
    end

    // run
    if (os_wait_q && os_cnt_q == {CNT_W{1'b0}}) begin
      os_run_d   = 1'b1;
      os_layer_d = os_wait_layer_q;
      os_step_d  = {STEP_W{1'b0}};
      os_cav_d   = {CAV_W{1'b0}};
    end else if (os_run_q) begin
      if (os_step_end) begin
        os_step_d = {STEP_W{1'b0}};
        os_cav_d  = os_cav_q + 1'b1;
        if (os_cav_q == C_CAV_END) os_run_d = 1'b0;
      end else begin
        os_step_d = os_step_q + 1'b1;
      end
    end
  end

  gq_tmr_reg #(
      .W  (OS_W),
      .RST({OS_W{1'b0}})
  ) u_sched (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (1'b1),
      .d    ({os_wait_d, os_cnt_d, os_wait_layer_d, os_run_d, os_layer_d, os_step_d, os_cav_d}),
      .q    ({os_wait_q, os_cnt_q, os_wait_layer_q, os_run_q, os_layer_q, os_step_q, os_cav_q})
  );

  // EXPECTED OUTPUT GROUP
  assign os_vld  = os_run_q && os_step_q <= C_GRP_END;
  assign os_tag  = {os_layer_q, os_cav_q};
  assign os_grp  = os_step_q[GRP_W-1:0];
  assign os_last = os_step_q == C_GRP_END;

  // TAG CHECK
  // Tags are compared only while valid, because a flip of an idle tag is
  // harmless.
  wire             os_rq_bad;
  wire             os_hd_bad;
  wire             os_bad;
  wire [N_CAV-1:0] os_named;

  assign os_rq_bad = rq_vld != os_vld ||
      (os_vld && {rq_tag, rq_grp, rq_last} != {os_tag, os_grp, os_last});
  assign os_hd_bad = hd_vld != sq_dec_vld || (sq_dec_vld && hd_cav != sq_dec_cav);
  assign os_bad = os_rq_bad || os_hd_bad;
  assign os_named = ({N_CAV{os_rq_bad && os_vld}} & ({{(N_CAV - 1) {1'b0}}, 1'b1} << os_cav_q)) |
      ({N_CAV{os_hd_bad && sq_dec_vld}} & ({{(N_CAV - 1) {1'b0}}, 1'b1} << sq_dec_cav));

  // ERROR EVENTS
  // Every failing cycle disarms, but the counter takes only the first failure
  // after reset or after an evaluation ends. A failing run across that end
  // counts once.
  reg             os_bad_q;
  reg             os_seen_q;
  reg [N_CAV-1:0] os_named_q;
  reg [N_CAV-1:0] os_mark_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      os_bad_q   <= 1'b0;
      os_seen_q  <= 1'b0;
      os_fail    <= 1'b0;
      os_err     <= 1'b0;
      os_named_q <= {N_CAV{1'b0}};
      os_mark_q  <= {N_CAV{1'b0}};
    end else begin
      os_bad_q   <= os_bad;
      os_seen_q  <= (os_bad || os_seen_q) && !sq_end;
      os_fail    <= os_bad;
      os_err     <= os_bad && !os_bad_q && !os_seen_q;
      os_named_q <= os_named;
      os_mark_q  <= sq_end ? {N_CAV{1'b0}} : os_mark_q | os_named_q;
    end
  end

  // A named cavity restarts its refill at once and again when the evaluation
  // ends, so that the evaluation's own increase cannot follow the restart.
  assign os_restart = os_named_q | ({N_CAV{sq_end}} & os_mark_q);

endmodule
