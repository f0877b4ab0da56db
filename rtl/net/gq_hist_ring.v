// One history ring memory with its init pass and scrubber.
module gq_hist_ring (
    clk,
    rst_n,
    op_rd,
    op_wr,
    op_addr,
    op_code,
    hs_rd_data,
    hs_corr,
    hs_uncorr,
    hs_uncorr_cav,
    hs_init_done
);

  parameter N_CAV = 8;
  parameter N_CH = 32;
  parameter N_LAYERS = 6;
  parameter DEPTH = 32;  // words behind this port
  parameter SLOT_W = 2;  // slot bits of one cavity ring
  parameter CAV_BASE = 0;  // cavity held in word 0

  /* verilator lint_off UNUSEDPARAM */  // shared constants, most are not used here
  `include "gq_defs.vh"
  `include "gq_derived.vh"
  `include "gq_secded.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam K = ACT_VEC_W;
  localparam CODE_W = K + gq_secded_r(K);
  localparam ADDR_W = $clog2(DEPTH);
  localparam DEPTH_END = DEPTH - 1;
  localparam [ADDR_W-1:0] LAST_ADDR = DEPTH_END[ADDR_W-1:0];
  localparam OWNER_W = ADDR_W > SLOT_W ? ADDR_W - SLOT_W : 1;

  input wire clk;
  input wire rst_n;
  input wire op_rd;
  input wire op_wr;
  input wire [ADDR_W-1:0] op_addr;
  input wire [CODE_W-1:0] op_code;
  output wire [K-1:0] hs_rd_data;
  output wire hs_corr;
  output wire hs_uncorr;
  output wire [N_CAV-1:0] hs_uncorr_cav;
  output wire hs_init_done;

  // INIT PASS
  // The flag is voted, because one upset of it would run the pass again and
  // clear the memory with valid check bits.
  wire              hs_init;
  wire              hs_init_end;
  reg  [ADDR_W-1:0] hs_init_addr_q;

  assign hs_init_end = hs_init && hs_init_addr_q == LAST_ADDR;

  gq_tmr_reg #(
      .W  (1),
      .RST(1'b1)
  ) u_init (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (hs_init_end),
      .d    (1'b0),
      .q    (hs_init)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) hs_init_addr_q <= {ADDR_W{1'b0}};
    else if (hs_init) hs_init_addr_q <= hs_init_addr_q + 1'b1;
  end

  assign hs_init_done = !hs_init;

  // SCRUBBER
  wire              hs_free;
  wire              hs_wb_go;
  wire              hs_sc_go;
  wire              hs_sc_live;
  wire [ADDR_W-1:0] hs_sc_addr;
  wire [CODE_W-1:0] hs_wb_code;
  wire              hs_dec_corr;
  wire [     K-1:0] hs_dec_data;

  assign hs_free = !hs_init && !op_rd && !op_wr;

  gq_scrub #(
      .K     (K),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W),
      .PIPE  (1)
  ) u_scrub (
      .clk      (clk),
      .rst_n    (rst_n),
      .port_free(hs_free),
      .op_wr    (op_wr),
      .op_addr  (op_addr),
      .dec_corr (hs_dec_corr),
      .dec_data (hs_dec_data),
      .sc_rd    (hs_sc_go),
      .sc_wr    (hs_wb_go),
      .sc_addr  (hs_sc_addr),
      .sc_code  (hs_wb_code),
      .sc_live  (hs_sc_live)
  );

  // RAM PORT
  wire              hs_ram_en;
  wire              hs_ram_we;
  wire [ADDR_W-1:0] hs_ram_addr;
  wire [CODE_W-1:0] hs_ram_wdata;
  wire [CODE_W-1:0] hs_ram_rdata;

  assign hs_ram_en = hs_init || op_rd || op_wr || hs_wb_go || hs_sc_go;
  assign hs_ram_we = hs_init || op_wr || hs_wb_go;
  assign hs_ram_addr = hs_init ? hs_init_addr_q : (op_rd || op_wr) ? op_addr : hs_sc_addr;
  assign hs_ram_wdata = hs_init ? {CODE_W{1'b0}} : op_wr ? op_code : hs_wb_code;

  gq_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(CODE_W)
  ) u_ram (
      .clk  (clk),
      .en   (hs_ram_en),
      .we   (hs_ram_we),
      .addr (hs_ram_addr),
      .wdata(hs_ram_wdata),
      .rdata(hs_ram_rdata)
  );

  // READ PIPE
  wire [OWNER_W-1:0] hs_owner;
  reg                hs_rd_s1;
  reg                hs_sched_s1;
  reg  [OWNER_W-1:0] hs_owner_s1;
  reg                hs_sched_s2;
  reg  [OWNER_W-1:0] hs_owner_s2;

  generate
    if (ADDR_W > SLOT_W) begin : g_owner
      assign hs_owner = hs_ram_addr[ADDR_W-1:SLOT_W];
    end else begin : g_one_cav
      assign hs_owner = {OWNER_W{1'b0}};
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hs_rd_s1    <= 1'b0;
      hs_sched_s1 <= 1'b0;
      hs_owner_s1 <= {OWNER_W{1'b0}};
      hs_sched_s2 <= 1'b0;
      hs_owner_s2 <= {OWNER_W{1'b0}};
    end else begin
      hs_rd_s1    <= op_rd || hs_sc_go;
      hs_sched_s1 <= op_rd;
      hs_owner_s1 <= hs_owner;
      hs_sched_s2 <= hs_sched_s1;
      hs_owner_s2 <= hs_owner_s1;
    end
  end

  // DECODE
  wire hs_dec_vld;
  wire hs_dec_uncorr;
  wire hs_live_s2;

  gq_secded_dec #(
      .K   (K),
      .PIPE(1)
  ) u_dec (
      .clk    (clk),
      .rst_n  (rst_n),
      .in_vld (hs_rd_s1),
      .code   (hs_ram_rdata),
      .out_vld(hs_dec_vld),
      .data   (hs_dec_data),
      .corr   (hs_dec_corr),
      .uncorr (hs_dec_uncorr)
  );

  assign hs_live_s2 = hs_dec_vld && (hs_sched_s2 || hs_sc_live);
  assign hs_rd_data = hs_dec_data & {K{hs_dec_vld && hs_sched_s2}};
  assign hs_corr    = hs_live_s2 && hs_dec_corr;
  assign hs_uncorr  = hs_live_s2 && hs_dec_uncorr;

  // OWNER OF A FAILED WORD
  genvar cav;
  generate
    for (cav = 0; cav < N_CAV; cav = cav + 1) begin : g_uncorr_cav
      if (cav >= CAV_BASE && cav - CAV_BASE < (DEPTH >> SLOT_W)) begin : g_held
        localparam LOCAL_CAV = cav - CAV_BASE;
        localparam [OWNER_W-1:0] LOCAL = LOCAL_CAV[OWNER_W-1:0];
        assign hs_uncorr_cav[cav] = hs_uncorr && hs_owner_s2 == LOCAL;
      end else begin : g_other
        assign hs_uncorr_cav[cav] = 1'b0;
      end
    end
  endgenerate

endmodule
