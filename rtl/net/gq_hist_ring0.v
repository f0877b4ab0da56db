// Layer-0 history ring in two SECDED slot memories with scrubbing.
module gq_hist_ring0 (
    clk,
    rst_n,
    op_rd,
    op_rd_cav,
    op_wr,
    op_wr_cav,
    op_wr_slot,
    op_data,
    hs_rd_data,
    hs_corr,
    hs_uncorr,
    hs_uncorr_cav,
    hs_init_done
);

  parameter N_CAV = 8;
  parameter N_CH = 32;
  parameter N_LAYERS = 6;

  /* verilator lint_off UNUSEDPARAM */  // shared constants, most are not used here
  `include "gq_defs.vh"
  `include "gq_derived.vh"
  `include "gq_secded.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam K = GQ_FEAT_W;
  localparam CODE_W = K + gq_secded_r(K);
  localparam ADDR_W = CAV_W;
  localparam DEPTH = 1 << ADDR_W;
  localparam [ADDR_W-1:0] LAST_ADDR = {ADDR_W{1'b1}};

  input wire clk;
  input wire rst_n;
  input wire op_rd;
  input wire [CAV_W-1:0] op_rd_cav;
  input wire op_wr;
  input wire [CAV_W-1:0] op_wr_cav;
  input wire op_wr_slot;
  input wire [K-1:0] op_data;
  output wire [2*K-1:0] hs_rd_data;
  output wire [1:0] hs_corr;
  output wire [1:0] hs_uncorr;
  output wire [2*N_CAV-1:0] hs_uncorr_cav;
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

  // WRITE CODE
  wire [CODE_W-1:0] hs_wr_code;

  gq_secded_enc #(
      .K(K)
  ) u_wr_enc (
      .data(op_data),
      .code(hs_wr_code)
  );

  // SLOT MEMORIES
  // Each slot sees at most a read and a write per window, so windows two
  // cycles apart never collide. The decoder is unregistered to keep the taps
  // on the cycle after the read.
  genvar slot;
  generate
    for (slot = 0; slot < 2; slot = slot + 1) begin : g_slot
      localparam [0:0] SLOT = slot;

      wire              wr;
      wire              free;
      wire              wb_go;
      wire              sc_go;
      wire              scrub_s1;
      wire [ADDR_W-1:0] sc_addr;
      wire [CODE_W-1:0] wb_code;
      wire [     K-1:0] dec_data;
      wire              dec_corr;

      assign wr   = op_wr && op_wr_slot == SLOT;
      assign free = !hs_init && !op_rd && !wr;

      // scrubber
      // A ring write that races a correction cancels the write-back, because
      // the new ring data win.
      gq_scrub #(
          .K     (K),
          .DEPTH (DEPTH),
          .ADDR_W(ADDR_W),
          .PIPE  (0)
      ) u_scrub (
          .clk      (clk),
          .rst_n    (rst_n),
          .port_free(free),
          .op_wr    (wr),
          .op_addr  (op_wr_cav),
          .dec_corr (dec_corr),
          .dec_data (dec_data),
          .sc_rd    (sc_go),
          .sc_wr    (wb_go),
          .sc_addr  (sc_addr),
          .sc_code  (wb_code),
          .sc_live  (scrub_s1)
      );

      // ram port
      wire              ram_en;
      wire              ram_we;
      wire [ADDR_W-1:0] ram_addr;
      wire [CODE_W-1:0] ram_wdata;
      wire [CODE_W-1:0] ram_rdata;

      assign ram_en = hs_init || op_rd || wr || wb_go || sc_go;
      assign ram_we = hs_init || wr || wb_go;
      assign ram_addr = hs_init ? hs_init_addr_q : op_rd ? op_rd_cav : wr ? op_wr_cav : sc_addr;
      assign ram_wdata = hs_init ? {CODE_W{1'b0}} : wr ? hs_wr_code : wb_code;

      gq_ram_sp #(
          .DEPTH(DEPTH),
          .WIDTH(CODE_W)
      ) u_ram (
          .clk  (clk),
          .en   (ram_en),
          .we   (ram_we),
          .addr (ram_addr),
          .wdata(ram_wdata),
          .rdata(ram_rdata)
      );

      // read stage
      reg              sched_s1;
      reg [ADDR_W-1:0] addr_s1;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          sched_s1 <= 1'b0;
          addr_s1  <= {ADDR_W{1'b0}};
        end else begin
          sched_s1 <= op_rd;
          addr_s1  <= ram_addr;
        end
      end

      // decode
      wire dec_vld;
      wire dec_uncorr;

      gq_secded_dec #(
          .K   (K),
          .PIPE(0)
      ) u_dec (
          .clk    (clk),
          .rst_n  (rst_n),
          .in_vld (sched_s1 || scrub_s1),
          .code   (ram_rdata),
          .out_vld(dec_vld),
          .data   (dec_data),
          .corr   (dec_corr),
          .uncorr (dec_uncorr)
      );

      assign hs_rd_data[slot*K+:K] = dec_data & {K{sched_s1}};
      assign hs_corr[slot]         = dec_vld && dec_corr;
      assign hs_uncorr[slot]       = dec_vld && dec_uncorr;

      genvar cav;
      for (cav = 0; cav < N_CAV; cav = cav + 1) begin : g_owner
        localparam [ADDR_W-1:0] CAV = cav;
        assign hs_uncorr_cav[slot*N_CAV+cav] = dec_vld && dec_uncorr && addr_s1 == CAV;
      end
    end
  endgenerate

endmodule
