// Per-cavity refill counts of the history.
module gq_refill (
    clk,
    rst_n,
    eval_end,
    eval_valid,
    cfg_cav_en,
    cfg_touch,
    bank_change,
    uncorr_cav,
    rf_cnt,
    rf_full
);

  parameter N_CAV = 8;
  parameter N_CH = 32;
  parameter N_LAYERS = 6;

  /* verilator lint_off UNUSEDPARAM */  // shared constants, most are not used here
  `include "gq_defs.vh"
  `include "gq_derived.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [REFILL_W-1:0] RF_FULL = RF_TICKS;

  input wire clk;
  input wire rst_n;
  input wire eval_end;
  input wire [N_CAV-1:0] eval_valid;
  input wire [N_CAV-1:0] cfg_cav_en;
  input wire [N_CAV-1:0] cfg_touch;
  input wire bank_change;
  input wire [N_CAV-1:0] uncorr_cav;
  output wire [N_CAV*REFILL_W-1:0] rf_cnt;
  output wire [N_CAV-1:0] rf_full;

  // ENABLE EDGE
  wire [N_CAV-1:0] rf_en_q;

  gq_tmr_reg #(
      .W  (N_CAV),
      .RST({N_CAV{1'b0}})
  ) u_enable (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (1'b1),
      .d    (cfg_cav_en),
      .q    (rf_en_q)
  );

  // COUNTS
  // The counts are voted, because any one of them can complete the refill check
  // of a swap. A restart wins over an increase in the same cycle.
  genvar cav;
  generate
    for (cav = 0; cav < N_CAV; cav = cav + 1) begin : g_cav
      wire [REFILL_W-1:0] rf_cnt_q;
      reg  [REFILL_W-1:0] rf_cnt_d;
      wire                restart;

      assign restart = cfg_touch[cav] || (cfg_cav_en[cav] && !rf_en_q[cav]) || bank_change ||
          uncorr_cav[cav];

      always @(*) begin
        rf_cnt_d = rf_cnt_q;
        if (restart) rf_cnt_d = {REFILL_W{1'b0}};
        else if (eval_end && !eval_valid[cav]) rf_cnt_d = {REFILL_W{1'b0}};
        else if (eval_end && rf_cnt_q != RF_FULL) rf_cnt_d = rf_cnt_q + 1'b1;
      end

      gq_tmr_reg #(
          .W  (REFILL_W),
          .RST({REFILL_W{1'b0}})
      ) u_count (
          .clk  (clk),
          .rst_n(rst_n),
          .we   (1'b1),
          .d    (rf_cnt_d),
          .q    (rf_cnt_q)
      );

      assign rf_cnt[cav*REFILL_W+:REFILL_W] = rf_cnt_q;
      assign rf_full[cav] = rf_cnt_q == RF_FULL;
    end
  endgenerate

endmodule
