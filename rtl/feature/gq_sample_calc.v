// Per-sample amplitude, phase, powers and dissipated-power residual.
module gq_sample_calc (
    clk,
    rst_n,
    smp_vld,
    smp_cav,
    smp_data,
    smp_disc,
    smp_inwin,
    smp_first,
    smp_last,
    smp_slot,
    cfg_cal_kf,
    cfg_cal_kr,
    cfg_cal_ku,
    cfg_phi_ref,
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
    sc_d
);

  parameter N_CAV = 8;

  /* verilator lint_off UNUSEDPARAM */  // shared constants, most are not used here
  `include "gq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  `include "gq_cav.vh"
  localparam SQ_W = 2 * GQ_IQ_W;
  localparam E_W = GQ_PWR_W - 1;  // powers are clamped to 2^31 - 1
  localparam HALF_W = GQ_CAL_W / 2;
  localparam MID_W = 2 * HALF_W + 5;  // products, partial sums and the upper part
  localparam LOW_SHIFT = GQ_PD_SHIFT - HALF_W;  // shift still due after the split
  localparam UP_KEEP = GQ_PWR_W - HALF_W + LOW_SHIFT;  // upper bits that reach Pd
  localparam CORDIC_LAT = GQ_CORDIC_ITER + 4;
  localparam POWER_END = 8;  // stage that holds Pd
  localparam LAST = CORDIC_LAT + 2;  // output stage
  localparam TAG_W = 6 + CAV_W;

  // TAG FIELDS
  localparam T_VLD = 0;
  localparam T_DISC = 1;
  localparam T_INWIN = 2;
  localparam T_FIRST = 3;
  localparam T_LAST = 4;
  localparam T_SLOT = 5;
  localparam T_CAV = 6;

  input wire clk;
  input wire rst_n;
  input wire smp_vld;
  input wire [CAV_W-1:0] smp_cav;
  input wire [GQ_SMP_W-1:0] smp_data;
  input wire smp_disc;
  input wire smp_inwin;
  input wire smp_first;
  input wire smp_last;
  input wire smp_slot;
  input wire [N_CAV*GQ_CAL_W-1:0] cfg_cal_kf;
  input wire [N_CAV*GQ_CAL_W-1:0] cfg_cal_kr;
  input wire [N_CAV*GQ_CAL_W-1:0] cfg_cal_ku;
  input wire [N_CAV*GQ_ANGLE_W-1:0] cfg_phi_ref;
  output wire sc_vld;
  output wire [CAV_W-1:0] sc_cav;
  output wire sc_inwin;
  output wire sc_first;
  output wire sc_last;
  output wire sc_slot;
  output reg [GQ_AMP_W-1:0] sc_a;
  output reg [GQ_ANGLE_W-1:0] sc_phi;
  output wire [GQ_PWR_W-1:0] sc_pf;
  output wire [GQ_PWR_W-1:0] sc_pr;
  output wire [GQ_PWR_W-1:0] sc_pd;
  output reg [GQ_D_W-1:0] sc_d;

  genvar c;
  genvar s;

  // CALIBRATION VIEWS
  wire [  GQ_CAL_W-1:0] kf_view [0:N_CAV-1];
  wire [  GQ_CAL_W-1:0] kr_view [0:N_CAV-1];
  wire [  GQ_CAL_W-1:0] ku_view [0:N_CAV-1];
  wire [GQ_ANGLE_W-1:0] ref_view[0:N_CAV-1];

  generate
    for (c = 0; c < N_CAV; c = c + 1) begin : g_view
      assign kf_view[c]  = cfg_cal_kf[c*GQ_CAL_W+:GQ_CAL_W];
      assign kr_view[c]  = cfg_cal_kr[c*GQ_CAL_W+:GQ_CAL_W];
      assign ku_view[c]  = cfg_cal_ku[c*GQ_CAL_W+:GQ_CAL_W];
      assign ref_view[c] = cfg_phi_ref[c*GQ_ANGLE_W+:GQ_ANGLE_W];
    end
  endgenerate

  // TAG PIPELINE
  wire [TAG_W-1:0] tag_in;
  reg  [TAG_W-1:0] fe_tag_q[1:LAST];

  assign tag_in = {smp_cav, smp_slot, smp_last, smp_first, smp_inwin, smp_disc, smp_vld};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fe_tag_q[1] <= {TAG_W{1'b0}};
    end else begin
      fe_tag_q[1] <= tag_in;
    end
  end

  generate
    for (s = 2; s <= LAST; s = s + 1) begin : g_tag
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) fe_tag_q[s] <= {TAG_W{1'b0}};
        else fe_tag_q[s] <= fe_tag_q[s-1];
      end
    end
  endgenerate

  // SHARED CORDIC
  // The forward signal follows the probe a cycle later. They never meet,
  // because samples are at least two cycles apart.
  reg [2*GQ_IQ_W-1:0] fe_fwd_s1;
  wire cr_in_vld;
  wire [GQ_IQ_W-1:0] cr_in_i;
  wire [GQ_IQ_W-1:0] cr_in_q;
  /* verilator lint_off UNUSEDSIGNAL */  // read by the bound checker only
  wire cr_vld;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [GQ_AMP_W-1:0] cr_amp;
  wire [GQ_ANGLE_W-1:0] cr_ang;

  always @(posedge clk) begin
    fe_fwd_s1 <= smp_data[GQ_SMP_FQ_LSB+:2*GQ_IQ_W];
  end

  assign cr_in_vld = smp_vld || fe_tag_q[1][T_VLD];
  assign cr_in_i = fe_tag_q[1][T_VLD] ? fe_fwd_s1[GQ_SMP_FI_LSB-GQ_SMP_FQ_LSB+:GQ_IQ_W] :
      smp_data[GQ_SMP_PI_LSB+:GQ_IQ_W];
  assign cr_in_q = fe_tag_q[1][T_VLD] ? fe_fwd_s1[0+:GQ_IQ_W] : smp_data[GQ_SMP_PQ_LSB+:GQ_IQ_W];

  gq_cordic u_cordic (
      .clk   (clk),
      .rst_n (rst_n),
      .in_vld(cr_in_vld),
      .in_i  (cr_in_i),
      .in_q  (cr_in_q),
      .cr_vld(cr_vld),
      .cr_amp(cr_amp),
      .cr_ang(cr_ang)
  );

  // PROBE RESULT
  reg [  GQ_AMP_W-1:0] fe_a_s21;
  reg [GQ_ANGLE_W-1:0] fe_probe_ang_s21;

  always @(posedge clk) begin
    fe_a_s21 <= cr_amp;
    fe_probe_ang_s21 <= cr_ang;
  end

  // PHASE AND DECAY
  reg [GQ_AMP_W-1:0] fe_prev_a_q[0:N_CAV-1];
  wire [CAV_W-1:0] cav_s21;
  wire [GQ_D_W-1:0] decay_s21;

  assign cav_s21   = fe_tag_q[CORDIC_LAT+1][T_CAV+:CAV_W];
  assign decay_s21 = {1'b0, fe_prev_a_q[cav_s21]} - {1'b0, fe_a_s21};

  always @(posedge clk) begin
    sc_a   <= fe_a_s21;
    sc_phi <= fe_probe_ang_s21 - cr_ang - ref_view[cav_s21];
    sc_d   <= fe_tag_q[CORDIC_LAT+1][T_DISC] ? {GQ_D_W{1'b0}} : decay_s21;
    if (fe_tag_q[CORDIC_LAT+1][T_VLD]) fe_prev_a_q[cav_s21] <= fe_a_s21;
  end

  // SQUARES
  reg [SQ_W-1:0] fe_sq_s1[0:5];

  generate
    for (s = 0; s < 6; s = s + 1) begin : g_square
      wire signed [GQ_IQ_W-1:0] value;
      wire signed [SQ_W-1:0] square;

      assign value  = $signed(smp_data[s*GQ_IQ_W+:GQ_IQ_W]);
      assign square = value * value;

      always @(posedge clk) fe_sq_s1[s] <= $unsigned(square);
    end
  endgenerate

  // POWERS
  // Indices follow the sample layout: 0 rQ, 1 rI, 2 fQ, 3 fI, 4 pQ, 5 pI.
  localparam [E_W-1:0] POWER_MAX = {E_W{1'b1}};

  function [E_W-1:0] power_sum(input [SQ_W-1:0] first_sq, input [SQ_W-1:0] second_sq);
    reg [SQ_W-1:0] sum;
    begin
      sum = first_sq + second_sq;
      power_sum = sum[SQ_W-1] ? POWER_MAX : sum[E_W-1:0];
    end
  endfunction

  reg [E_W-1:0] fe_e_s2;
  reg [E_W-1:0] fe_pf_s2;
  reg [E_W-1:0] fe_pr_s2;

  always @(posedge clk) begin
    fe_e_s2  <= power_sum(fe_sq_s1[5], fe_sq_s1[4]);
    fe_pf_s2 <= power_sum(fe_sq_s1[3], fe_sq_s1[2]);
    fe_pr_s2 <= power_sum(fe_sq_s1[1], fe_sq_s1[0]);
  end

  // ENERGY CHANGE
  reg [E_W-1:0] fe_prev_e_q[0:N_CAV-1];
  reg [GQ_PWR_W-1:0] fe_de_s3;
  reg [E_W-1:0] fe_pf_s3;
  reg [E_W-1:0] fe_pr_s3;
  wire [CAV_W-1:0] cav_s2;

  assign cav_s2 = fe_tag_q[2][T_CAV+:CAV_W];

  always @(posedge clk) begin
    if (fe_tag_q[2][T_DISC]) fe_de_s3 <= {GQ_PWR_W{1'b0}};
    else fe_de_s3 <= {1'b0, fe_e_s2} - {1'b0, fe_prev_e_q[cav_s2]};
    if (fe_tag_q[2][T_VLD]) fe_prev_e_q[cav_s2] <= fe_e_s2;
    fe_pf_s3 <= fe_pf_s2;
    fe_pr_s3 <= fe_pr_s2;
  end

  // PARTIAL PRODUCTS
  // Each 32 x 32 product is split into four 16 x 16 products, and only the high
  // half of dE is signed.
  wire [CAV_W-1:0] cav_s3;
  wire [GQ_CAL_W-1:0] kf_s3;
  wire [GQ_CAL_W-1:0] kr_s3;
  wire [GQ_CAL_W-1:0] ku_s3;
  wire signed [HALF_W:0] kf_hi_s3;
  wire signed [HALF_W:0] kf_lo_s3;
  wire signed [HALF_W:0] kr_hi_s3;
  wire signed [HALF_W:0] kr_lo_s3;
  wire signed [HALF_W:0] ku_hi_s3;
  wire signed [HALF_W:0] ku_lo_s3;
  wire signed [HALF_W:0] pf_hi_s3;
  wire signed [HALF_W:0] pf_lo_s3;
  wire signed [HALF_W:0] pr_hi_s3;
  wire signed [HALF_W:0] pr_lo_s3;
  wire signed [HALF_W:0] de_hi_s3;
  wire signed [HALF_W:0] de_lo_s3;
  reg signed [MID_W-1:0] fe_kf_hh_s4;
  reg signed [MID_W-1:0] fe_kf_hl_s4;
  reg signed [MID_W-1:0] fe_kf_lh_s4;
  reg signed [MID_W-1:0] fe_kf_ll_s4;
  reg signed [MID_W-1:0] fe_kr_hh_s4;
  reg signed [MID_W-1:0] fe_kr_hl_s4;
  reg signed [MID_W-1:0] fe_kr_lh_s4;
  reg signed [MID_W-1:0] fe_kr_ll_s4;
  reg signed [MID_W-1:0] fe_ku_hh_s4;
  reg signed [MID_W-1:0] fe_ku_hl_s4;
  reg signed [MID_W-1:0] fe_ku_lh_s4;
  reg signed [MID_W-1:0] fe_ku_ll_s4;

  assign cav_s3   = fe_tag_q[3][T_CAV+:CAV_W];
  assign kf_s3    = kf_view[cav_s3];
  assign kr_s3    = kr_view[cav_s3];
  assign ku_s3    = ku_view[cav_s3];
  assign kf_hi_s3 = $signed({1'b0, kf_s3[GQ_CAL_W-1:HALF_W]});
  assign kf_lo_s3 = $signed({1'b0, kf_s3[HALF_W-1:0]});
  assign kr_hi_s3 = $signed({1'b0, kr_s3[GQ_CAL_W-1:HALF_W]});
  assign kr_lo_s3 = $signed({1'b0, kr_s3[HALF_W-1:0]});
  assign ku_hi_s3 = $signed({1'b0, ku_s3[GQ_CAL_W-1:HALF_W]});
  assign ku_lo_s3 = $signed({1'b0, ku_s3[HALF_W-1:0]});
  assign pf_hi_s3 = $signed({2'b00, fe_pf_s3[E_W-1:HALF_W]});
  assign pf_lo_s3 = $signed({1'b0, fe_pf_s3[HALF_W-1:0]});
  assign pr_hi_s3 = $signed({2'b00, fe_pr_s3[E_W-1:HALF_W]});
  assign pr_lo_s3 = $signed({1'b0, fe_pr_s3[HALF_W-1:0]});
  assign de_hi_s3 = $signed({fe_de_s3[GQ_PWR_W-1], fe_de_s3[GQ_PWR_W-1:HALF_W]});
  assign de_lo_s3 = $signed({1'b0, fe_de_s3[HALF_W-1:0]});

  always @(posedge clk) begin
    fe_kf_hh_s4 <= kf_hi_s3 * pf_hi_s3;
    fe_kf_hl_s4 <= kf_hi_s3 * pf_lo_s3;
    fe_kf_lh_s4 <= kf_lo_s3 * pf_hi_s3;
    fe_kf_ll_s4 <= kf_lo_s3 * pf_lo_s3;
    fe_kr_hh_s4 <= kr_hi_s3 * pr_hi_s3;
    fe_kr_hl_s4 <= kr_hi_s3 * pr_lo_s3;
    fe_kr_lh_s4 <= kr_lo_s3 * pr_hi_s3;
    fe_kr_ll_s4 <= kr_lo_s3 * pr_lo_s3;
    fe_ku_hh_s4 <= ku_hi_s3 * de_hi_s3;
    fe_ku_hl_s4 <= ku_hi_s3 * de_lo_s3;
    fe_ku_lh_s4 <= ku_lo_s3 * de_hi_s3;
    fe_ku_ll_s4 <= ku_lo_s3 * de_lo_s3;
  end

  // PARTIAL SUMS BY WEIGHT
  reg signed [MID_W-1:0] fe_hh_s5;
  reg signed [MID_W-1:0] fe_mid_fr_s5;
  reg signed [MID_W-1:0] fe_mid_u_s5;
  reg signed [MID_W-1:0] fe_ll_s5;

  always @(posedge clk) begin
    fe_hh_s5 <= fe_kf_hh_s4 - fe_kr_hh_s4 - fe_ku_hh_s4;
    fe_mid_fr_s5 <= fe_kf_hl_s4 + fe_kf_lh_s4 - fe_kr_hl_s4 - fe_kr_lh_s4;
    fe_mid_u_s5 <= fe_ku_hl_s4 + fe_ku_lh_s4;
    fe_ll_s5 <= fe_kf_ll_s4 - fe_kr_ll_s4 - fe_ku_ll_s4;
  end

  // MIDDLE WEIGHT WITH THE LOW CARRY
  reg signed [MID_W-1:0] fe_hh_s6;
  reg signed [MID_W-1:0] fe_mid_s6;

  always @(posedge clk) begin
    fe_hh_s6  <= fe_hh_s5;
    fe_mid_s6 <= fe_mid_fr_s5 - fe_mid_u_s5 + (fe_ll_s5 >>> HALF_W);
  end

  // UPPER PART OF THE BALANCE
  // The balance shifted by 16 is {hh + (mid >>> 16), mid[15:0]}, so only the
  // upper part needs a long carry chain.
  reg signed [MID_W-1:0] fe_up_s7;
  reg [HALF_W-LOW_SHIFT-1:0] fe_frac_s7;

  always @(posedge clk) begin
    fe_up_s7   <= fe_hh_s6 + (fe_mid_s6 >>> HALF_W);
    fe_frac_s7 <= fe_mid_s6[HALF_W-1:LOW_SHIFT];
  end

  // SATURATION
  reg [GQ_PWR_W-1:0] fe_pd_q[POWER_END:LAST];
  reg [E_W-1:0] fe_pf_q[4:LAST];
  reg [E_W-1:0] fe_pr_q[4:LAST];
  wire pd_in_range;
  wire [GQ_PWR_W-1:0] pd_exact;

  assign pd_in_range = &fe_up_s7[MID_W-1:UP_KEEP-1] || ~|fe_up_s7[MID_W-1:UP_KEEP-1];
  assign pd_exact = {fe_up_s7[UP_KEEP-1:0], fe_frac_s7};

  always @(posedge clk) begin
    if (pd_in_range) fe_pd_q[POWER_END] <= pd_exact;
    else fe_pd_q[POWER_END] <= {fe_up_s7[MID_W-1], {(GQ_PWR_W - 1) {!fe_up_s7[MID_W-1]}}};
    fe_pf_q[4] <= fe_pf_s3;
    fe_pr_q[4] <= fe_pr_s3;
  end

  // ALIGNMENT WITH THE CORDIC RESULTS
  generate
    for (s = 5; s <= LAST; s = s + 1) begin : g_power_delay
      always @(posedge clk) begin
        fe_pf_q[s] <= fe_pf_q[s-1];
        fe_pr_q[s] <= fe_pr_q[s-1];
      end
    end
    for (s = POWER_END + 1; s <= LAST; s = s + 1) begin : g_pd_delay
      always @(posedge clk) fe_pd_q[s] <= fe_pd_q[s-1];
    end
  endgenerate

  // OUTPUTS
  assign sc_vld   = fe_tag_q[LAST][T_VLD];
  assign sc_cav   = fe_tag_q[LAST][T_CAV+:CAV_W];
  assign sc_inwin = fe_tag_q[LAST][T_INWIN];
  assign sc_first = fe_tag_q[LAST][T_FIRST];
  assign sc_last  = fe_tag_q[LAST][T_LAST];
  assign sc_slot  = fe_tag_q[LAST][T_SLOT];
  assign sc_pf    = {1'b0, fe_pf_q[LAST]};
  assign sc_pr    = {1'b0, fe_pr_q[LAST]};
  assign sc_pd    = fe_pd_q[LAST];

endmodule
