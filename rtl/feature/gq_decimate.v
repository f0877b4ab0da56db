// Per-cavity window accumulators for the eight raw features.
module gq_decimate (
    clk,
    rst_n,
    sc_vld,
    sc_cav,
    sc_inwin,
    sc_first,
    sc_last,
    sc_slot,
    sc_a,
    sc_phi,
    sc_pf,
    sc_pr,
    sc_pd,
    sc_d,
    dc_vld,
    dc_cav,
    dc_slot,
    dc_raw
);

  parameter N_CAV = 8;

  /* verilator lint_off UNUSEDPARAM */  // shared constants, most are not used here
  `include "gq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  `include "gq_cav.vh"
  localparam E_W = GQ_PWR_W - 1;
  localparam SUM_A_W = GQ_AMP_W + GQ_WIN_LOG2;
  localparam SUM_PHI_W = GQ_ANGLE_W + GQ_WIN_LOG2;
  localparam SUM_P_W = E_W + GQ_WIN_LOG2;
  localparam SUM_PD_W = GQ_PWR_W + GQ_WIN_LOG2;
  localparam SUM_D_W = GQ_D_W + GQ_WIN_LOG2;

  input wire clk;
  input wire rst_n;
  input wire sc_vld;
  input wire [CAV_W-1:0] sc_cav;
  input wire sc_inwin;
  input wire sc_first;
  input wire sc_last;
  input wire sc_slot;
  input wire [GQ_AMP_W-1:0] sc_a;
  input wire [GQ_ANGLE_W-1:0] sc_phi;
  /* verilator lint_off UNUSEDSIGNAL */  // powers are 31 bits in a 32-bit field
  input wire [GQ_PWR_W-1:0] sc_pf;
  input wire [GQ_PWR_W-1:0] sc_pr;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [GQ_PWR_W-1:0] sc_pd;
  input wire [GQ_D_W-1:0] sc_d;
  output reg dc_vld;
  output reg [CAV_W-1:0] dc_cav;
  output reg dc_slot;
  output reg [GQ_N_FEAT*GQ_RAW_W-1:0] dc_raw;

  // PHASE DIFFERENCE FROM SAMPLE 0
  reg [GQ_ANGLE_W-1:0] fe_phi0_q[0:N_CAV-1];
  reg fe_take_d1;
  reg fe_first_d1;
  reg fe_last_d1;
  reg fe_slot_d1;
  reg [CAV_W-1:0] fe_cav_d1;
  reg [GQ_AMP_W-1:0] fe_a_d1;
  reg [GQ_ANGLE_W-1:0] fe_phi_d1;
  reg [GQ_ANGLE_W-1:0] fe_diff_d1;
  reg [E_W-1:0] fe_pf_d1;
  reg [E_W-1:0] fe_pr_d1;
  reg [GQ_PWR_W-1:0] fe_pd_d1;
  reg [GQ_D_W-1:0] fe_d_d1;
  wire take;

  assign take = sc_vld && sc_inwin;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) fe_take_d1 <= 1'b0;
    else fe_take_d1 <= take;
  end

  always @(posedge clk) begin
    if (take && sc_first) fe_phi0_q[sc_cav] <= sc_phi;
    fe_diff_d1  <= sc_first ? {GQ_ANGLE_W{1'b0}} : sc_phi - fe_phi0_q[sc_cav];
    fe_first_d1 <= sc_first;
    fe_last_d1  <= sc_last;
    fe_slot_d1  <= sc_slot;
    fe_cav_d1   <= sc_cav;
    fe_a_d1     <= sc_a;
    fe_phi_d1   <= sc_phi;
    fe_pf_d1    <= sc_pf[E_W-1:0];
    fe_pr_d1    <= sc_pr[E_W-1:0];
    fe_pd_d1    <= sc_pd;
    fe_d_d1     <= sc_d;
  end

  // ACCUMULATION
  reg [SUM_A_W-1:0] fe_sum_a_q[0:N_CAV-1];
  reg [SUM_PHI_W-1:0] fe_sum_phi_q[0:N_CAV-1];
  reg [SUM_P_W-1:0] fe_sum_pf_q[0:N_CAV-1];
  reg [SUM_P_W-1:0] fe_sum_pr_q[0:N_CAV-1];
  reg [SUM_PD_W-1:0] fe_sum_pd_q[0:N_CAV-1];
  reg [SUM_D_W-1:0] fe_sum_d_q[0:N_CAV-1];
  reg [GQ_PWR_W-1:0] fe_peak_q[0:N_CAV-1];
  wire [SUM_A_W-1:0] sum_a_next;
  wire [SUM_PHI_W-1:0] sum_phi_next;
  wire [SUM_P_W-1:0] sum_pf_next;
  wire [SUM_P_W-1:0] sum_pr_next;
  wire [SUM_PD_W-1:0] sum_pd_next;
  wire [SUM_D_W-1:0] sum_d_next;
  wire [GQ_PWR_W-1:0] peak_next;
  wire [SUM_A_W-1:0] a_ext;
  wire [SUM_PHI_W-1:0] diff_ext;
  wire [SUM_P_W-1:0] pf_ext;
  wire [SUM_P_W-1:0] pr_ext;
  wire [SUM_PD_W-1:0] pd_ext;
  wire [SUM_D_W-1:0] d_ext;
  wire pd_above;

  assign a_ext = {{GQ_WIN_LOG2{1'b0}}, fe_a_d1};
  assign diff_ext = {{GQ_WIN_LOG2{fe_diff_d1[GQ_ANGLE_W-1]}}, fe_diff_d1};
  assign pf_ext = {{GQ_WIN_LOG2{1'b0}}, fe_pf_d1};
  assign pr_ext = {{GQ_WIN_LOG2{1'b0}}, fe_pr_d1};
  assign pd_ext = {{GQ_WIN_LOG2{fe_pd_d1[GQ_PWR_W-1]}}, fe_pd_d1};
  assign d_ext = {{GQ_WIN_LOG2{fe_d_d1[GQ_D_W-1]}}, fe_d_d1};
  assign pd_above = $signed(fe_pd_d1) > $signed(fe_peak_q[fe_cav_d1]);

  assign sum_a_next = fe_first_d1 ? a_ext : fe_sum_a_q[fe_cav_d1] + a_ext;
  assign sum_phi_next = fe_first_d1 ? diff_ext : fe_sum_phi_q[fe_cav_d1] + diff_ext;
  assign sum_pf_next = fe_first_d1 ? pf_ext : fe_sum_pf_q[fe_cav_d1] + pf_ext;
  assign sum_pr_next = fe_first_d1 ? pr_ext : fe_sum_pr_q[fe_cav_d1] + pr_ext;
  assign sum_pd_next = fe_first_d1 ? pd_ext : fe_sum_pd_q[fe_cav_d1] + pd_ext;
  assign sum_d_next = fe_first_d1 ? d_ext : fe_sum_d_q[fe_cav_d1] + d_ext;
  assign peak_next = (fe_first_d1 || pd_above) ? fe_pd_d1 : fe_peak_q[fe_cav_d1];

  always @(posedge clk) begin
    if (fe_take_d1) begin
      fe_sum_a_q[fe_cav_d1]   <= sum_a_next;
      fe_sum_phi_q[fe_cav_d1] <= sum_phi_next;
      fe_sum_pf_q[fe_cav_d1]  <= sum_pf_next;
      fe_sum_pr_q[fe_cav_d1]  <= sum_pr_next;
      fe_sum_pd_q[fe_cav_d1]  <= sum_pd_next;
      fe_sum_d_q[fe_cav_d1]   <= sum_d_next;
      fe_peak_q[fe_cav_d1]    <= peak_next;
    end
  end

  // WINDOW TOTALS
  reg fe_fin_d2;
  reg [CAV_W-1:0] fe_cav_d2;
  reg fe_slot_d2;
  reg [GQ_AMP_W-1:0] fe_mean_a_d2;
  reg [GQ_ANGLE_W-1:0] fe_mean_diff_d2;
  reg [E_W-1:0] fe_mean_pf_d2;
  reg [E_W-1:0] fe_mean_pr_d2;
  reg [GQ_PWR_W-1:0] fe_mean_pd_d2;
  reg [GQ_D_W-1:0] fe_mean_d_d2;
  reg [GQ_PWR_W-1:0] fe_peak_d2;
  reg [GQ_ANGLE_W-1:0] fe_phi0_d2;
  reg [GQ_ANGLE_W-1:0] fe_phi7_d2;
  wire fin;

  assign fin = fe_take_d1 && fe_last_d1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) fe_fin_d2 <= 1'b0;
    else fe_fin_d2 <= fin;
  end

  always @(posedge clk) begin
    if (fin) begin
      fe_cav_d2       <= fe_cav_d1;
      fe_slot_d2      <= fe_slot_d1;
      fe_mean_a_d2    <= sum_a_next[SUM_A_W-1:GQ_WIN_LOG2];
      fe_mean_diff_d2 <= sum_phi_next[SUM_PHI_W-1:GQ_WIN_LOG2];
      fe_mean_pf_d2   <= sum_pf_next[SUM_P_W-1:GQ_WIN_LOG2];
      fe_mean_pr_d2   <= sum_pr_next[SUM_P_W-1:GQ_WIN_LOG2];
      fe_mean_pd_d2   <= sum_pd_next[SUM_PD_W-1:GQ_WIN_LOG2];
      fe_mean_d_d2    <= sum_d_next[SUM_D_W-1:GQ_WIN_LOG2];
      fe_peak_d2      <= peak_next;
      fe_phi0_d2      <= fe_phi0_q[fe_cav_d1];
      fe_phi7_d2      <= fe_phi_d1;
    end
  end

  // RAW FEATURES
  wire [GQ_ANGLE_W-1:0] phi_mean;
  wire [GQ_ANGLE_W-1:0] phi_change;

  assign phi_mean   = fe_phi0_d2 + fe_mean_diff_d2;
  assign phi_change = fe_phi7_d2 - fe_phi0_d2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) dc_vld <= 1'b0;
    else dc_vld <= fe_fin_d2;
  end

  // The outputs hold until the next window, so the mapper can read them over two cycles.
  always @(posedge clk) begin
    if (fe_fin_d2) begin
      dc_cav <= fe_cav_d2;
      dc_slot <= fe_slot_d2;
      dc_raw[GQ_F_AMEAN*GQ_RAW_W+:GQ_RAW_W] <= {{(GQ_RAW_W - GQ_AMP_W) {1'b0}}, fe_mean_a_d2};
      dc_raw[GQ_F_PHIMEAN*GQ_RAW_W+:GQ_RAW_W] <= {
        {(GQ_RAW_W - GQ_ANGLE_W) {phi_mean[GQ_ANGLE_W-1]}}, phi_mean
      };
      dc_raw[GQ_F_PFMEAN*GQ_RAW_W+:GQ_RAW_W] <= {1'b0, fe_mean_pf_d2};
      dc_raw[GQ_F_PRMEAN*GQ_RAW_W+:GQ_RAW_W] <= {1'b0, fe_mean_pr_d2};
      dc_raw[GQ_F_PDMEAN*GQ_RAW_W+:GQ_RAW_W] <= fe_mean_pd_d2;
      dc_raw[GQ_F_DMEAN*GQ_RAW_W+:GQ_RAW_W] <= {
        {(GQ_RAW_W - GQ_D_W) {fe_mean_d_d2[GQ_D_W-1]}}, fe_mean_d_d2
      };
      dc_raw[GQ_F_PHIDELTA*GQ_RAW_W+:GQ_RAW_W] <= {
        {(GQ_RAW_W - GQ_ANGLE_W) {phi_change[GQ_ANGLE_W-1]}}, phi_change
      };
      dc_raw[GQ_F_PDPEAK*GQ_RAW_W+:GQ_RAW_W] <= fe_peak_d2;
    end
  end

endmodule
