// Digest walk over one bank image and the protected registers.
module gq_crc_walk #(
    parameter N_CAV    = 8,
    parameter N_CH     = 32,
    parameter N_LAYERS = 6
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         wk_start,
    input  wire         wk_bank,
    output wire         ws_wk_done,
    output wire [ 31:0] ws_wk_crc,
    output wire [  8:0] ws_wk_reg_idx,
    input  wire [ 31:0] wk_reg_data,
    output wire         ws_wk_rd_req,
    output wire         ws_wk_rd_bank,
    output wire [  8:0] ws_wk_rd_row,
    input  wire         rd_gnt,
    input  wire [511:0] rd_data
);

  /* verilator lint_off UNUSEDPARAM */  // shared constants, each unit uses a few
  `include "gq_defs.vh"
  `include "gq_derived.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam CRC_W = 32;
  localparam [CRC_W-1:0] CRC_INIT = 32'hFFFF_FFFF;
  localparam REG_COUNT = CRC_NREG;
  localparam [GQ_ROW_ADDR_W-1:0] LAST_ROW = HEAD_ROW[GQ_ROW_ADDR_W-1:0];
  localparam [CRC_REG_W-1:0] LAST_REG = REG_COUNT[CRC_REG_W-1:0] - 1'b1;

  // STATES
  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_ROWS = 2'd1;
  localparam [1:0] ST_REGS = 2'd2;
  localparam [1:0] ST_DONE = 2'd3;

  wire [              1:0] ws_state;
  wire                     ws_bank_q;
  reg  [GQ_ROW_ADDR_W-1:0] ws_row_q;
  reg                      ws_rows_issued_q;
  reg  [    CRC_REG_W-1:0] ws_reg_q;
  reg                      ws_regs_issued_q;
  reg  [        CRC_W-1:0] ws_crc_q;
  wire                     ws_done_q;
  reg  [        CRC_W-1:0] ws_result_q;

  // ROW READS
  // A restart clears the read pipe to drop rows still in flight for the old walk.
  reg                      ws_rd_s1;
  reg                      ws_rd_s2;
  reg                      ws_row_vld_s3;
  reg  [     GQ_ROW_W-1:0] ws_row_s3;
  wire                     ws_rd_gnt;

  assign ws_wk_rd_req  = ws_state == ST_ROWS && !ws_rows_issued_q;
  assign ws_wk_rd_bank = ws_bank_q;
  assign ws_wk_rd_row  = ws_row_q;
  assign ws_rd_gnt     = ws_wk_rd_req && rd_gnt;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ws_rd_s1      <= 1'b0;
      ws_rd_s2      <= 1'b0;
      ws_row_vld_s3 <= 1'b0;
    end else begin
      ws_rd_s1      <= ws_rd_gnt && !wk_start;
      ws_rd_s2      <= ws_rd_s1 && !wk_start;
      ws_row_vld_s3 <= ws_rd_s2 && !wk_start;
    end
  end

  always @(posedge clk) begin
    if (ws_rd_s2) ws_row_s3 <= rd_data;
  end

  // REGISTER FETCH
  reg              ws_reg_rd_s1;
  reg              ws_reg_vld_s2;
  reg  [CRC_W-1:0] ws_reg_s2;
  wire             ws_reg_rd;

  assign ws_reg_rd     = ws_state == ST_REGS && !ws_regs_issued_q;
  assign ws_wk_reg_idx = ws_reg_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ws_reg_rd_s1  <= 1'b0;
      ws_reg_vld_s2 <= 1'b0;
    end else begin
      ws_reg_rd_s1  <= ws_reg_rd && !wk_start;
      ws_reg_vld_s2 <= ws_reg_rd_s1 && !wk_start;
    end
  end

  always @(posedge clk) begin
    if (ws_reg_rd_s1) ws_reg_s2 <= wk_reg_data;
  end

  // CRC UPDATE
  wire [CRC_W-1:0] ws_crc_row;
  wire [CRC_W-1:0] ws_crc_reg;

  gq_crc32 #(
      .W(GQ_ROW_W)
  ) u_crc_row (
      .crc_in (ws_crc_q),
      .data   (ws_row_s3),
      .crc_out(ws_crc_row)
  );

  gq_crc32 #(
      .W(CRC_W)
  ) u_crc_reg (
      .crc_in (ws_crc_q),
      .data   (ws_reg_s2),
      .crc_out(ws_crc_reg)
  );

  // SEQUENCE
  wire ws_rows_drained;
  wire ws_regs_drained;

  assign ws_rows_drained = ws_rows_issued_q && !ws_rd_s1 && !ws_rd_s2 && !ws_row_vld_s3;
  assign ws_regs_drained = ws_regs_issued_q && !ws_reg_rd_s1 && !ws_reg_vld_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ws_row_q         <= {GQ_ROW_ADDR_W{1'b0}};
      ws_rows_issued_q <= 1'b0;
      ws_reg_q         <= {CRC_REG_W{1'b0}};
      ws_regs_issued_q <= 1'b0;
      ws_crc_q         <= CRC_INIT;
      ws_result_q      <= {CRC_W{1'b0}};
    end else if (wk_start) begin
      ws_row_q         <= {GQ_ROW_ADDR_W{1'b0}};
      ws_rows_issued_q <= 1'b0;
      ws_reg_q         <= {CRC_REG_W{1'b0}};
      ws_regs_issued_q <= 1'b0;
      ws_crc_q         <= CRC_INIT;
    end else begin

      if (ws_rd_gnt) begin
        ws_row_q <= ws_row_q + 1'b1;
        if (ws_row_q == LAST_ROW) ws_rows_issued_q <= 1'b1;
      end

      if (ws_reg_rd) begin
        ws_reg_q <= ws_reg_q + 1'b1;
        if (ws_reg_q == LAST_REG) ws_regs_issued_q <= 1'b1;
      end

      if (ws_row_vld_s3) ws_crc_q <= ws_crc_row;
      else if (ws_reg_vld_s2) ws_crc_q <= ws_crc_reg;

      if (ws_state == ST_DONE) ws_result_q <= ~ws_crc_q;
    end
  end

  // VOTED STATE
  // The state is voted, because one flip into idle would stop a walk for good
  // and leave the swap pending.
  reg [1:0] ws_state_d;

  always @* begin
    ws_state_d = ST_IDLE;
    if (wk_start) ws_state_d = ST_ROWS;
    else if (ws_state == ST_ROWS) ws_state_d = ws_rows_drained ? ST_REGS : ST_ROWS;
    else if (ws_state == ST_REGS) ws_state_d = ws_regs_drained ? ST_DONE : ST_REGS;
  end

  gq_tmr_reg #(
      .W  (2),
      .RST(ST_IDLE)
  ) u_state (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (1'b1),
      .d    (ws_state_d),
      .q    (ws_state)
  );

  // VOTED BANK AND DONE
  // Both are voted, because a stray done would hand the arm monitor an old
  // result and a stray bank bit would walk the other bank.
  wire ws_done_d;

  assign ws_done_d = !wk_start && ws_state == ST_DONE;

  gq_tmr_reg #(
      .W  (1),
      .RST(1'b0)
  ) u_done (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (1'b1),
      .d    (ws_done_d),
      .q    (ws_done_q)
  );

  gq_tmr_reg #(
      .W  (1),
      .RST(1'b0)
  ) u_bank (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (wk_start),
      .d    (wk_bank),
      .q    (ws_bank_q)
  );

  assign ws_wk_done = ws_done_q;
  assign ws_wk_crc  = ws_result_q;

endmodule
