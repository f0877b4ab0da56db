// Classical backstop comparing every sample against per-cavity thresholds.
module gq_backstop (
    clk,
    rst_n,
    smp_vld,
    smp_cav,
    smp_pd,
    smp_d,
    smp_pr,
    cfg_cav_en,
    cfg_bs_pd,
    cfg_bs_d,
    cfg_bs_pr,
    bs_hit,
    bs_level
);

  parameter N_CAV = 8;

  /* verilator lint_off UNUSEDPARAM */  // shared constants, most are not used here
  `include "gq_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  `include "gq_cav.vh"
  localparam TH_W = 32;

  input wire clk;
  input wire rst_n;
  input wire smp_vld;
  input wire [CAV_W-1:0] smp_cav;
  input wire [GQ_PWR_W-1:0] smp_pd;
  input wire [GQ_D_W-1:0] smp_d;
  input wire [GQ_PWR_W-1:0] smp_pr;
  input wire [N_CAV-1:0] cfg_cav_en;
  input wire [N_CAV*TH_W-1:0] cfg_bs_pd;
  input wire [N_CAV*TH_W-1:0] cfg_bs_d;
  input wire [N_CAV*TH_W-1:0] cfg_bs_pr;
  output reg [N_CAV-1:0] bs_hit;
  output reg [N_CAV-1:0] bs_level;

  genvar c;

  // THRESHOLD VIEWS
  wire [TH_W-1:0] bs_pd_view[0:N_CAV-1];
  wire [TH_W-1:0] bs_d_view [0:N_CAV-1];
  wire [TH_W-1:0] bs_pr_view[0:N_CAV-1];

  generate
    for (c = 0; c < N_CAV; c = c + 1) begin : g_view
      assign bs_pd_view[c] = cfg_bs_pd[c*TH_W+:TH_W];
      assign bs_d_view[c]  = cfg_bs_d[c*TH_W+:TH_W];
      assign bs_pr_view[c] = cfg_bs_pr[c*TH_W+:TH_W];
    end
  endgenerate

  // COMPARE
  wire [TH_W-1:0] bs_d_extended;
  wire bs_pd_over;
  wire bs_d_over;
  wire bs_pr_over;
  reg bs_vld_s1;
  reg bs_over_s1;
  reg [CAV_W-1:0] bs_cav_s1;

  assign bs_d_extended = {{(TH_W - GQ_D_W) {smp_d[GQ_D_W-1]}}, smp_d};
  assign bs_pd_over    = $signed(smp_pd) > $signed(bs_pd_view[smp_cav]);
  assign bs_d_over     = $signed(bs_d_extended) > $signed(bs_d_view[smp_cav]);
  assign bs_pr_over    = smp_pr > bs_pr_view[smp_cav];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bs_vld_s1  <= 1'b0;
      bs_over_s1 <= 1'b0;
      bs_cav_s1  <= {CAV_W{1'b0}};
    end else begin
      bs_vld_s1  <= smp_vld;
      bs_over_s1 <= bs_pd_over || bs_d_over || bs_pr_over;
      bs_cav_s1  <= smp_cav;
    end
  end

  // HIT AND LEVEL
  generate
    for (c = 0; c < N_CAV; c = c + 1) begin : g_cav
      wire bs_cav_match;

      assign bs_cav_match = bs_vld_s1 && bs_cav_s1 == c;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          bs_hit[c]   <= 1'b0;
          bs_level[c] <= 1'b0;
        end else begin
          bs_hit[c] <= cfg_cav_en[c] && bs_cav_match && bs_over_s1;
          if (!cfg_cav_en[c]) bs_level[c] <= 1'b0;
          else if (bs_cav_match) bs_level[c] <= bs_over_s1;
        end
      end
    end
  endgenerate

endmodule
