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
  wire [TH_W-1:0] pd_view[0:N_CAV-1];
  wire [TH_W-1:0] d_view [0:N_CAV-1];
  wire [TH_W-1:0] pr_view[0:N_CAV-1];

  generate
    for (c = 0; c < N_CAV; c = c + 1) begin : g_view
      assign pd_view[c] = cfg_bs_pd[c*TH_W+:TH_W];
      assign d_view[c]  = cfg_bs_d[c*TH_W+:TH_W];
      assign pr_view[c] = cfg_bs_pr[c*TH_W+:TH_W];
    end
  endgenerate

  // COMPARE
  wire [TH_W-1:0] d_ext;
  wire pd_over;
  wire d_over;
  wire pr_over;
  reg bs_vld_b1;
  reg bs_over_b1;
  reg [CAV_W-1:0] bs_cav_b1;

  assign d_ext   = {{(TH_W - GQ_D_W) {smp_d[GQ_D_W-1]}}, smp_d};
  assign pd_over = $signed(smp_pd) > $signed(pd_view[smp_cav]);
  assign d_over  = $signed(d_ext) > $signed(d_view[smp_cav]);
  assign pr_over = smp_pr > pr_view[smp_cav];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bs_vld_b1  <= 1'b0;
      bs_over_b1 <= 1'b0;
      bs_cav_b1  <= {CAV_W{1'b0}};
    end else begin
      bs_vld_b1  <= smp_vld;
      bs_over_b1 <= pd_over || d_over || pr_over;
      bs_cav_b1  <= smp_cav;
    end
  end

  // HIT AND LEVEL
  generate
    for (c = 0; c < N_CAV; c = c + 1) begin : g_cav
      wire mine;

      assign mine = bs_vld_b1 && bs_cav_b1 == c;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          bs_hit[c]   <= 1'b0;
          bs_level[c] <= 1'b0;
        end else begin
          bs_hit[c] <= cfg_cav_en[c] && mine && bs_over_b1;
          if (!cfg_cav_en[c]) bs_level[c] <= 1'b0;
          else if (mine) bs_level[c] <= bs_over_b1;
        end
      end
    end
  endgenerate

endmodule
