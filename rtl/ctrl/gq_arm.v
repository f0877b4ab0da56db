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
    arm_swap_done,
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
  output wire [STATUS_W-1:0] arm_status;
  output wire [CRC_W-1:0] arm_crc_result;
  output reg arm_swap_done;
  output wire arm_swap_take;  // the swap takes effect at the end of this cycle
  output wire arm_disarm;

  // VOTED STATE
  wire armed_q;
  wire active_bank_q;
  wire [SC_W-1:0] ctl_q;
  reg armed_d;
  reg active_bank_d;
  reg [SC_W-1:0] ctl_d;

  wire pending_q;
  wire target_q;
  wire walking_q;
  wire ready_q;

  assign pending_q = ctl_q[SC_PENDING];
  assign target_q  = ctl_q[SC_TARGET];
  assign walking_q = ctl_q[SC_WALKING];
  assign ready_q   = ctl_q[SC_READY];

  gq_tmr_reg #(
      .W  (1),
      .RST(1'b0)
  ) u_armed (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (1'b1),
      .d    (armed_d),
      .q    (armed_q)
  );

  gq_tmr_reg #(
      .W  (1),
      .RST(1'b0)
  ) u_active_bank (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (1'b1),
      .d    (active_bank_d),
      .q    (active_bank_q)
  );

  gq_tmr_reg #(
      .W  (SC_W),
      .RST({SC_W{1'b0}})
  ) u_control (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (1'b1),
      .d    (ctl_d),
      .q    (ctl_q)
  );

  // Bank change and walk start come from voted state, so one upset can neither
  // drop nor raise them.
  wire prev_bank_q;
  wire restart;

  gq_tmr_reg #(
      .W  (1),
      .RST(1'b0)
  ) u_prev_bank (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (1'b1),
      .d    (active_bank_q),
      .q    (prev_bank_q)
  );

  gq_tmr_reg #(
      .W  (1),
      .RST(1'b0)
  ) u_wk_start (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (1'b1),
      .d    (restart),
      .q    (arm_wk_start)
  );

  assign arm_bank_change = active_bank_q != prev_bank_q;

  // SWAP CHECKS
  wire target_busy;
  wire swap_take;
  wire digest_match;
  wire refill_done;
  wire any_enabled;
  wire no_cause;
  wire same_bank;
  wire arm_result;
  wire disarm_event;

  // A bank port write to the target holds the swap until it has completed and
  // restarted the walk, so the digest never misses a write.
  assign target_busy = bank_wr_busy && bank_wr_bank == target_q;
  assign swap_take = pending_q && ready_q && boundary && !target_busy;
  assign arm_swap_take = swap_take;
  assign digest_match = arm_crc_result == digest;
  assign refill_done = &(refill_full | ~cfg_cav_en);
  assign any_enabled = |cfg_cav_en;
  assign no_cause = arm_cause == {GQ_CAUSE_W{1'b0}};
  assign same_bank = target_q == active_bank_q;
  assign arm_result = digest_match && same_bank && any_enabled && refill_done && no_cause;
  assign disarm_event = prot_wr || ev_uncorr || ev_deadline || ev_stream;

  // WALK RESTART
  // Drop a done in the cycle of arm_wk_start, because it still belongs to the
  // abandoned walk.
  wire target_wr;
  wire done_take;
  wire new_target;

  assign target_wr = bank_wr && bank_wr_bank == target_q;
  assign restart = swap_req || (pending_q && !swap_take && (prot_wr || target_wr));
  assign done_take = wk_done && walking_q && !restart && !arm_wk_start;
  assign new_target = swap_req ? swap_bank : target_q;

  // NEXT STATE
  always @(*) begin
    ctl_d = ctl_q;
    armed_d = armed_q && !disarm_event;
    active_bank_d = active_bank_q;

    if (swap_take) begin
      ctl_d[SC_PENDING] = 1'b0;
      ctl_d[SC_WALKING] = 1'b0;
      ctl_d[SC_READY] = 1'b0;
      armed_d = arm_result && !disarm_event;
      active_bank_d = target_q;
    end else if (done_take) begin
      ctl_d[SC_WALKING] = 1'b0;
      ctl_d[SC_READY]   = 1'b1;
    end

    if (restart) begin
      ctl_d[SC_PENDING] = 1'b1;
      ctl_d[SC_TARGET]  = new_target;
      ctl_d[SC_WALKING] = 1'b1;
      ctl_d[SC_READY]   = 1'b0;
    end
  end

  // CAUSES
  reg [GQ_CAUSE_W-1:0] cause_set;

  always @(*) begin
    cause_set = {GQ_CAUSE_W{1'b0}};
    cause_set[GQ_CAUSE_PROT] = prot_wr;
    cause_set[GQ_CAUSE_ECC] = ev_uncorr;
    cause_set[GQ_CAUSE_DEADLINE] = ev_deadline;
    cause_set[GQ_CAUSE_STREAM] = ev_stream;
    cause_set[GQ_CAUSE_SWAP] = swap_take && !digest_match;
  end

  // VOTED CAUSES, DIGEST AND OUTCOME
  // These are voted like the armed flag, because one flip could let a swap arm.
  localparam [GQ_CAUSE_W-1:0] CAUSE_RST = {{(GQ_CAUSE_W - 1) {1'b0}}, 1'b1} << GQ_CAUSE_RESET;

  wire [GQ_CAUSE_W-1:0] cause_d;
  reg  [      OC_W-1:0] outcome_d;
  wire [      OC_W-1:0] outcome_q;

  assign cause_d = (arm_cause & ~cause_clr) | cause_set;

  always @(*) begin
    outcome_d            = {OC_W{1'b0}};
    outcome_d[OC_DIGEST] = digest_match;
    outcome_d[OC_REFILL] = refill_done;
    outcome_d[OC_CAUSE]  = no_cause;
    outcome_d[OC_SAME]   = same_bank;
    outcome_d[OC_ARMED]  = arm_result && !disarm_event;
  end

  gq_tmr_reg #(
      .W  (GQ_CAUSE_W),
      .RST(CAUSE_RST)
  ) u_cause (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (1'b1),
      .d    (cause_d),
      .q    (arm_cause)
  );

  gq_tmr_reg #(
      .W  (CRC_W),
      .RST({CRC_W{1'b0}})
  ) u_crc_result (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (done_take),
      .d    (wk_crc),
      .q    (arm_crc_result)
  );

  gq_tmr_reg #(
      .W  (OC_W),
      .RST({OC_W{1'b0}})
  ) u_outcome (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (swap_take),
      .d    (outcome_d),
      .q    (outcome_q)
  );

  // STATUS AND PULSES
  reg [SWAPS_W-1:0] swaps_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      swaps_q       <= {SWAPS_W{1'b0}};
      arm_swap_done <= 1'b0;
    end else begin
      if (swap_take) swaps_q <= swaps_q + 1'b1;
      arm_swap_done <= swap_take;
    end
  end

  // The falling flag raises IRQ_STATUS.DISARM at its own edge, so the pulse
  // is taken from the voted flag and its next value rather than registered.
  assign arm_disarm = armed_q && !armed_d;

  // ARM_STATUS
  reg [STATUS_W-1:0] status;

  always @(*) begin
    status = {STATUS_W{1'b0}};
    status[GQ_ARM_ARMED] = armed_q;
    status[GQ_ARM_BANK] = active_bank_q;
    status[GQ_ARM_PENDING] = pending_q;
    status[GQ_ARM_WALKING] = walking_q;
    status[GQ_ARM_READY] = ready_q;
    status[GQ_ARM_TARGET] = pending_q && target_q;
    status[GQ_ARM_LAST_ARMED:GQ_ARM_LAST_DIGEST] = outcome_q;
    status[GQ_ARM_SWAPS_LSB+:SWAPS_W] = swaps_q;
  end

  // The walk samples its bank at arm_wk_start, when the voted target already
  // holds the new value.
  assign arm_wk_bank     = target_q;
  assign arm_status      = status;
  assign arm_armed       = armed_q;
  assign arm_active_bank = active_bank_q;

endmodule
