// One post-mortem record-word memory with its init pass and scrubber.
module gq_pm_mem (
    clk,
    rst_n,
    op_rd,
    op_wr,
    op_addr,
    op_code,
    pm_mem_rd_vld,
    pm_mem_rd_data,
    pm_mem_rd_uncorr,
    pm_mem_corr,
    pm_mem_uncorr,
    pm_mem_init_done
);

  /* verilator lint_off UNUSEDPARAM */  // shared constants, most are not used here
  `include "gq_defs.vh"
  `include "gq_secded.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam K = GQ_WORD_W;
  localparam CODE_W = K + gq_secded_r(K);
  localparam ADDR_W = GQ_PM_ADDR_W;
  localparam DEPTH_END = GQ_PM_DEPTH - 1;
  localparam [ADDR_W-1:0] LAST_ADDR = DEPTH_END[ADDR_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire op_rd;
  input wire op_wr;
  input wire [ADDR_W-1:0] op_addr;
  input wire [CODE_W-1:0] op_code;
  output wire pm_mem_rd_vld;
  output wire [K-1:0] pm_mem_rd_data;
  output wire pm_mem_rd_uncorr;
  output wire pm_mem_corr;
  output wire pm_mem_uncorr;
  output wire pm_mem_init_done;

  // INIT PASS
  // A record write pauses the pass. The pass never clears a record, because
  // records come far apart and it stays ahead of the record pointer.
  // The flag is voted, because one upset of it would run the pass again and
  // clear the memory with valid check bits.
  wire              pm_init;
  wire              pm_init_end;
  reg  [ADDR_W-1:0] pm_init_addr_q;

  assign pm_init_end = pm_init && !op_wr && pm_init_addr_q == LAST_ADDR;

  gq_tmr_reg #(
      .W  (1),
      .RST(1'b1)
  ) u_init (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (pm_init_end),
      .d    (1'b0),
      .q    (pm_init)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) pm_init_addr_q <= {ADDR_W{1'b0}};
    else if (pm_init && !op_wr) pm_init_addr_q <= pm_init_addr_q + 1'b1;
  end

  assign pm_mem_init_done = !pm_init;

  // SCRUBBER
  wire              pm_free;
  wire              pm_init_go;
  wire              pm_wb_go;
  wire              pm_sc_go;
  wire              pm_sc_live;
  wire [ADDR_W-1:0] pm_sc_addr;
  wire [CODE_W-1:0] pm_wb_code;
  wire              pm_dec_corr;
  wire [     K-1:0] pm_dec_data;

  assign pm_init_go = pm_init && !op_wr;
  assign pm_free    = !pm_init && !op_rd && !op_wr;

  gq_scrub #(
      .K     (K),
      .DEPTH (GQ_PM_DEPTH),
      .ADDR_W(ADDR_W),
      .PIPE  (1)
  ) u_scrub (
      .clk      (clk),
      .rst_n    (rst_n),
      .port_free(pm_free),
      .op_wr    (op_wr),
      .op_addr  (op_addr),
      .dec_corr (pm_dec_corr),
      .dec_data (pm_dec_data),
      .sc_rd    (pm_sc_go),
      .sc_wr    (pm_wb_go),
      .sc_addr  (pm_sc_addr),
      .sc_code  (pm_wb_code),
      .sc_live  (pm_sc_live)
  );

  // RAM PORT
  wire              pm_ram_en;
  wire              pm_ram_we;
  wire [ADDR_W-1:0] pm_ram_addr;
  wire [CODE_W-1:0] pm_ram_wdata;
  wire [CODE_W-1:0] pm_ram_rdata;

  assign pm_ram_en = pm_init_go || op_rd || op_wr || pm_wb_go || pm_sc_go;
  assign pm_ram_we = pm_init_go || op_wr || pm_wb_go;
  assign pm_ram_addr = (op_rd || op_wr) ? op_addr : pm_init_go ? pm_init_addr_q : pm_sc_addr;
  assign pm_ram_wdata = op_wr ? op_code : pm_init_go ? {CODE_W{1'b0}} : pm_wb_code;

  gq_ram_sp #(
      .DEPTH(GQ_PM_DEPTH),
      .WIDTH(CODE_W)
  ) u_ram (
      .clk  (clk),
      .en   (pm_ram_en),
      .we   (pm_ram_we),
      .addr (pm_ram_addr),
      .wdata(pm_ram_wdata),
      .rdata(pm_ram_rdata)
  );

  // READ PIPE
  reg pm_rd_s1;
  reg pm_op_s1;
  reg pm_op_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pm_rd_s1 <= 1'b0;
      pm_op_s1 <= 1'b0;
      pm_op_s2 <= 1'b0;
    end else begin
      pm_rd_s1 <= op_rd || pm_sc_go;
      pm_op_s1 <= op_rd;
      pm_op_s2 <= pm_op_s1;
    end
  end

  // DECODE
  wire pm_dec_vld;
  wire pm_dec_uncorr;
  wire pm_live_s2;

  gq_secded_dec #(
      .K   (K),
      .PIPE(1)
  ) u_dec (
      .clk    (clk),
      .rst_n  (rst_n),
      .in_vld (pm_rd_s1),
      .code   (pm_ram_rdata),
      .out_vld(pm_dec_vld),
      .data   (pm_dec_data),
      .corr   (pm_dec_corr),
      .uncorr (pm_dec_uncorr)
  );

  assign pm_live_s2       = pm_dec_vld && (pm_op_s2 || pm_sc_live);
  assign pm_mem_rd_vld    = pm_dec_vld && pm_op_s2;
  assign pm_mem_rd_data   = pm_dec_data & {K{pm_mem_rd_vld}};
  assign pm_mem_rd_uncorr = pm_mem_rd_vld && pm_dec_uncorr;
  assign pm_mem_corr      = pm_live_s2 && pm_dec_corr;
  assign pm_mem_uncorr    = pm_live_s2 && pm_dec_uncorr;

endmodule
