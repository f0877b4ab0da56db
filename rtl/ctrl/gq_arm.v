// Arm monitor with swap control, walk requests and disarm causes.
module gq_arm (
    clk,
    rst_n,
    swap_req,
    swap_bank,
    prot_wr,
    bank_wr,
    bank_wr_bank,
    bank_wr_busy,
    digest,
    cause_clr,
    cfg_cav_en,
    refill_full,
    boundary,
    wk_done,
    wk_crc,
    ev_uncorr,
    ev_deadline,
    ev_stream,
    arm_armed,
    arm_active_bank,
    arm_bank_change,
    arm_wk_start,
    arm_wk_bank,
    arm_cause,
    arm_status,
    arm_crc_result,
    arm_swap_take,
    arm_disarm
);

  parameter N_CAV = 8;

  /* verilator lint_off UNUSEDPARAM */  // shared constants, most are not used here
  `include "gq_defs.vh"
  `include "gq_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam CRC_W = 32;
  localparam SWAPS_W = 8;
  localparam STATUS_W = 32;

  // swap control vector, held triplicated
  localparam SC_PENDING = 0;
  localparam SC_TARGET = 1;
  localparam SC_WALKING = 2;
  localparam SC_READY = 3;
  localparam SC_W = 4;

  // outcome of the latest swap, ARM_STATUS bits 12:8
  localparam OC_DIGEST = GQ_ARM_LAST_DIGEST - GQ_ARM_LAST_DIGEST;
  localparam OC_REFILL = GQ_ARM_LAST_REFILL - GQ_ARM_LAST_DIGEST;
  localparam OC_CAUSE = GQ_ARM_LAST_CAUSE - GQ_ARM_LAST_DIGEST;
  localparam OC_SAME = GQ_ARM_LAST_SAME - GQ_ARM_LAST_DIGEST;
  localparam OC_ARMED = GQ_ARM_LAST_ARMED - GQ_ARM_LAST_DIGEST;
  localparam OC_W = GQ_ARM_LAST_ARMED - GQ_ARM_LAST_DIGEST + 1;

  input wire clk;
  input wire rst_n;
  input wire swap_req;
  input wire swap_bank;
  input wire prot_wr;
  input wire bank_wr;
  input wire bank_wr_bank;
  input wire bank_wr_busy;
  input wire [CRC_W-1:0] digest;
  input wire [GQ_CAUSE_W-1:0] cause_clr;
  input wire [N_CAV-1:0] cfg_cav_en;
  input wire [N_CAV-1:0] refill_full;
  input wire boundary;
  input wire wk_done;
  input wire [CRC_W-1:0] wk_crc;
  input wire ev_uncorr;
  input wire ev_deadline;
  input wire ev_stream;
  output wire arm_armed;
  output wire arm_active_bank;
  output wire arm_bank_change;
  output wire arm_wk_start;
  output wire arm_wk_bank;
  output wire [GQ_CAUSE_W-1:0] arm_cause;
  output reg [STATUS_W-1:0] arm_status;
  output wire [CRC_W-1:0] arm_crc_result;
  output wire arm_swap_take;  // the swap takes effect at the end of this cycle
  output wire arm_disarm;

  // VOTED STATE
  wire arm_armed_q;
  wire arm_active_bank_q;
  wire [SC_W-1:0] arm_control_q;
  reg arm_armed_d;
  reg arm_active_bank_d;
  reg [SC_W-1:0] arm_control_d;

  wire arm_pending_q;
  wire arm_target_q;
  wire arm_walking_q;
  wire arm_ready_q;

  assign arm_pending_q = arm_control_q[SC_PENDING];
  assign arm_target_q  = arm_control_q[SC_TARGET];
  assign arm_walking_q = arm_control_q[SC_WALKING];
  assign arm_ready_q   = arm_control_q[SC_READY];

  gq_tmr_reg #(
      .W  (1),
      .RST(1'b0)
  ) u_armed (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (1'b1),
      .d    (arm_armed_d),
      .q    (arm_armed_q)
  );

  gq_tmr_reg #(
      .W  (1),
      .RST(1'b0)
  ) u_active_bank (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (1'b1),
      .d    (arm_active_bank_d),
      .q    (arm_active_bank_q)
  );

  gq_tmr_reg #(
      .W  (SC_W),
      .RST({SC_W{1'b0}})
  ) u_control (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (1'b1),
      .d    (arm_control_d),
      .q    (arm_control_q)
  );

  // Bank change and walk start come from voted state, so one upset can neither
  // drop nor raise them.
  wire arm_previous_bank_q;
  wire arm_restart;

  gq_tmr_reg #(
      .W  (1),
      .RST(1'b0)
  ) u_prev_bank (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (1'b1),
      .d    (arm_active_bank_q),
      .q    (arm_previous_bank_q)
  );

  gq_tmr_reg #(
      .W  (1),
      .RST(1'b0)
  ) u_wk_start (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (1'b1),
      .d    (arm_restart),
      .q    (arm_wk_start)
  );

  assign arm_bank_change = arm_active_bank_q != arm_previous_bank_q;

  // SWAP CHECKS
  wire arm_target_busy;
  wire arm_digest_match;
  wire arm_refill_done;
  wire arm_any_enabled;
  wire arm_no_cause;
  wire arm_same_bank;
  wire arm_checks_pass;
  wire arm_disarm_event;

  // A bank port write to the target holds the swap until it has completed and
  // restarted the walk, so the digest never misses a write.
  assign arm_target_busy = bank_wr_busy && bank_wr_bank == arm_target_q;
  assign arm_swap_take = arm_pending_q && arm_ready_q && boundary && !arm_target_busy;
  assign arm_digest_match = arm_crc_result == digest;
  assign arm_refill_done = &(refill_full | ~cfg_cav_en);
  assign arm_any_enabled = |cfg_cav_en;
  assign arm_no_cause = arm_cause == {GQ_CAUSE_W{1'b0}};
  assign arm_same_bank = arm_target_q == arm_active_bank_q;
  assign arm_checks_pass = arm_digest_match && arm_same_bank && arm_any_enabled &&
      arm_refill_done && arm_no_cause;
  assign arm_disarm_event = prot_wr || ev_uncorr || ev_deadline || ev_stream;

  // WALK RESTART
  // Drop a done in the cycle of arm_wk_start, because it still belongs to the
  // abandoned walk.
  wire arm_target_write;
  wire arm_done_take;
  wire arm_new_target;

  assign arm_target_write = bank_wr && bank_wr_bank == arm_target_q;
  assign
      arm_restart = swap_req || (arm_pending_q && !arm_swap_take && (prot_wr || arm_target_write));
  assign arm_done_take = wk_done && arm_walking_q && !arm_restart && !arm_wk_start;
  assign arm_new_target = swap_req ? swap_bank : arm_target_q;

  // NEXT STATE
  always @(*) begin
    arm_control_d = arm_control_q;
    arm_armed_d = arm_armed_q && !arm_disarm_event;
    arm_active_bank_d = arm_active_bank_q;

    if (arm_swap_take) begin
      arm_control_d[SC_PENDING] = 1'b0;
      arm_control_d[SC_WALKING] = 1'b0;
      arm_control_d[SC_READY] = 1'b0;
      arm_armed_d = arm_checks_pass && !arm_disarm_event;
      arm_active_bank_d = arm_target_q;
    end else if (arm_done_take) begin
      arm_control_d[SC_WALKING] = 1'b0;
      arm_control_d[SC_READY]   = 1'b1;
    end

    if (arm_restart) begin
      arm_control_d[SC_PENDING] = 1'b1;
      arm_control_d[SC_TARGET]  = arm_new_target;
      arm_control_d[SC_WALKING] = 1'b1;
      arm_control_d[SC_READY]   = 1'b0;
    end
  end

  // CAUSES
  reg [GQ_CAUSE_W-1:0] arm_cause_set;

  always @(*) begin
    arm_cause_set = {GQ_CAUSE_W{1'b0}};
    arm_cause_set[GQ_CAUSE_PROT] = prot_wr;
    arm_cause_set[GQ_CAUSE_ECC] = ev_uncorr;
    arm_cause_set[GQ_CAUSE_DEADLINE] = ev_deadline;
    arm_cause_set[GQ_CAUSE_STREAM] = ev_stream;
    arm_cause_set[GQ_CAUSE_SWAP] = arm_swap_take && !arm_digest_match;
  end

  // VOTED CAUSES, DIGEST AND OUTCOME
  // These are voted like the armed flag, because one flip could let a swap arm.
  localparam [GQ_CAUSE_W-1:0] CAUSE_RST = {{(GQ_CAUSE_W - 1) {1'b0}}, 1'b1} << GQ_CAUSE_RESET;

  wire [GQ_CAUSE_W-1:0] arm_cause_d;
  reg  [      OC_W-1:0] arm_outcome_d;
  wire [      OC_W-1:0] arm_outcome_q;

  assign arm_cause_d = (arm_cause & ~cause_clr) | arm_cause_set;

  always @(*) begin
    arm_outcome_d            = {OC_W{1'b0}};
    arm_outcome_d[OC_DIGEST] = arm_digest_match;
    arm_outcome_d[OC_REFILL] = arm_refill_done;
    arm_outcome_d[OC_CAUSE]  = arm_no_cause;
    arm_outcome_d[OC_SAME]   = arm_same_bank;
    arm_outcome_d[OC_ARMED]  = arm_checks_pass && !arm_disarm_event;
  end

  gq_tmr_reg #(
      .W  (GQ_CAUSE_W),
      .RST(CAUSE_RST)
  ) u_cause (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (1'b1),
      .d    (arm_cause_d),
      .q    (arm_cause)
  );

  gq_tmr_reg #(
      .W  (CRC_W),
      .RST({CRC_W{1'b0}})
  ) u_crc_result (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (arm_done_take),
      .d    (wk_crc),
      .q    (arm_crc_result)
  );

  gq_tmr_reg #(
      .W  (OC_W),
      .RST({OC_W{1'b0}})
  ) u_outcome (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (arm_swap_take),
      .d    (arm_outcome_d),
      .q    (arm_outcome_q)
  );

  // STATUS AND PULSES
  reg [SWAPS_W-1:0] arm_swaps_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) arm_swaps_q <= {SWAPS_W{1'b0}};
    else if (arm_swap_take) arm_swaps_q <= arm_swaps_q + 1'b1;
  end

  // The falling flag raises IRQ_STATUS.DISARM at its own edge, so the pulse
  // is taken from the voted flag and its next value rather than registered.
  assign arm_disarm = arm_armed_q && !arm_armed_d;

  // ARM_STATUS
  always @(*) begin
    arm_status = {STATUS_W{1'b0}};
    arm_status[GQ_ARM_ARMED] = arm_armed_q;
    arm_status[GQ_ARM_BANK] = arm_active_bank_q;
    arm_status[GQ_ARM_PENDING] = arm_pending_q;
    arm_status[GQ_ARM_WALKING] = arm_walking_q;
    arm_status[GQ_ARM_READY] = arm_ready_q;
    arm_status[GQ_ARM_TARGET] = arm_pending_q && arm_target_q;
    arm_status[GQ_ARM_LAST_ARMED:GQ_ARM_LAST_DIGEST] = arm_outcome_q;
    arm_status[GQ_ARM_SWAPS_LSB+:SWAPS_W] = arm_swaps_q;
  end

  // The walk samples its bank at arm_wk_start, when the voted target already
  // holds the new value.
  assign arm_wk_bank     = arm_target_q;
  assign arm_armed       = arm_armed_q;
  assign arm_active_bank = arm_active_bank_q;

endmodule
