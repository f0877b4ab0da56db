// Weight store of two SECDED banks with layer loads and the digest walk.
module gq_wstore #(
    parameter N_CAV    = 8,
    parameter N_CH     = 32,
    parameter N_LAYERS = 6
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         active_bank,
    input  wire         bank_req,
    input  wire         bank_we,
    input  wire         bank_sel,
    input  wire [  8:0] bank_row,
    input  wire         bank_half,
    input  wire [255:0] bank_wdata,
    output wire         ws_bank_ack,
    output wire         ws_bank_err,
    output wire [255:0] ws_bank_rdata,
    input  wire         ld_start,
    input  wire [  3:0] ld_layer,
    output wire         ws_ld_busy,
    output wire         ws_row_vld,
    output wire [  3:0] ws_row_layer,
    output wire [  6:0] ws_row_idx,
    output wire [511:0] ws_row_data,
    input  wire         wk_start,
    input  wire         wk_bank,
    output wire         ws_wk_done,
    output wire [ 31:0] ws_wk_crc,
    output wire [  8:0] ws_wk_reg_idx,
    input  wire [ 31:0] wk_reg_data,
    output wire         ws_corr,
    output wire         ws_uncorr,
    output wire         ws_init_done
);

  /* verilator lint_off UNUSEDPARAM */  // shared constants, each unit uses a few
  `include "gq_defs.vh"
  `include "gq_derived.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam IDX_W = 7;

  // LAYER BLOCK TABLE
  localparam [GQ_LAYER_W-1:0] HEAD_LAYER = N_LAYERS[GQ_LAYER_W-1:0];
  localparam [GQ_ROW_ADDR_W-1:0] HEAD_BASE = HEAD_ROW[GQ_ROW_ADDR_W-1:0];
  localparam [GQ_ROW_ADDR_W-1:0] BASE_L1 = LROWS_L0[GQ_ROW_ADDR_W-1:0];
  localparam [GQ_ROW_ADDR_W-1:0] STRIDE = LROWS_LN[GQ_ROW_ADDR_W-1:0];
  localparam [IDX_W-1:0] LAST_L0 = LROWS_L0[IDX_W-1:0] - 1'b1;
  localparam [IDX_W-1:0] LAST_LN = LROWS_LN[IDX_W-1:0] - 1'b1;

  // The base is a constant table of the 4-bit layer number.
  function [GQ_ROW_ADDR_W-1:0] block_base(input [GQ_LAYER_W-1:0] layer);
    integer index;
    begin
      block_base = BASE_L1;
      for (index = 2; index < N_LAYERS; index = index + 1) begin
        if (layer >= index[GQ_LAYER_W-1:0]) block_base = block_base + STRIDE;
      end
      if (layer == 0) block_base = {GQ_ROW_ADDR_W{1'b0}};
      if (layer >= HEAD_LAYER) block_base = HEAD_BASE;
    end
  endfunction

  function [IDX_W-1:0] block_last(input [GQ_LAYER_W-1:0] layer);
    begin
      if (layer == 0) block_last = LAST_L0;
      else if (layer >= HEAD_LAYER) block_last = {IDX_W{1'b0}};
      else block_last = LAST_LN;
    end
  endfunction

  // LOAD SEQUENCER
  reg                     ws_ld_q;
  reg                     ws_ld_bank_q;
  reg [GQ_ROW_ADDR_W-1:0] ws_ld_row_q;
  reg [        IDX_W-1:0] ws_ld_idx_q;
  reg [        IDX_W-1:0] ws_ld_last_q;
  reg [   GQ_LAYER_W-1:0] ws_ld_layer_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ws_ld_q       <= 1'b0;
      ws_ld_bank_q  <= 1'b0;
      ws_ld_row_q   <= {GQ_ROW_ADDR_W{1'b0}};
      ws_ld_idx_q   <= {IDX_W{1'b0}};
      ws_ld_last_q  <= {IDX_W{1'b0}};
      ws_ld_layer_q <= {GQ_LAYER_W{1'b0}};
    end else if (ld_start) begin
      ws_ld_q       <= 1'b1;
      ws_ld_bank_q  <= active_bank;
      ws_ld_row_q   <= block_base(ld_layer);
      ws_ld_idx_q   <= {IDX_W{1'b0}};
      ws_ld_last_q  <= block_last(ld_layer);
      ws_ld_layer_q <= ld_layer;
    end else if (ws_ld_q) begin
      ws_ld_row_q <= ws_ld_row_q + 1'b1;
      ws_ld_idx_q <= ws_ld_idx_q + 1'b1;
      if (ws_ld_idx_q == ws_ld_last_q) ws_ld_q <= 1'b0;
    end
  end

  assign ws_ld_busy = ws_ld_q;

  // LOAD RESULT PIPE
  reg                  ws_ld_s1;
  reg                  ws_ld_s2;
  reg                  ws_ld_bank_s1;
  reg                  ws_ld_bank_s2;
  reg [     IDX_W-1:0] ws_ld_idx_s1;
  reg [     IDX_W-1:0] ws_ld_idx_s2;
  reg [GQ_LAYER_W-1:0] ws_ld_layer_s1;
  reg [GQ_LAYER_W-1:0] ws_ld_layer_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ws_ld_s1       <= 1'b0;
      ws_ld_s2       <= 1'b0;
      ws_ld_bank_s1  <= 1'b0;
      ws_ld_bank_s2  <= 1'b0;
      ws_ld_idx_s1   <= {IDX_W{1'b0}};
      ws_ld_idx_s2   <= {IDX_W{1'b0}};
      ws_ld_layer_s1 <= {GQ_LAYER_W{1'b0}};
      ws_ld_layer_s2 <= {GQ_LAYER_W{1'b0}};
    end else begin
      ws_ld_s1       <= ws_ld_q;
      ws_ld_s2       <= ws_ld_s1;
      ws_ld_bank_s1  <= ws_ld_bank_q;
      ws_ld_bank_s2  <= ws_ld_bank_s1;
      ws_ld_idx_s1   <= ws_ld_idx_q;
      ws_ld_idx_s2   <= ws_ld_idx_s1;
      ws_ld_layer_s1 <= ws_ld_layer_q;
      ws_ld_layer_s2 <= ws_ld_layer_s1;
    end
  end

  // HOST COMMAND
  // The request and answer flags are voted. One upset of the request flag
  // would start a bank command that the register file never asked for, or
  // lose one that it waits for, and one upset of an answer flag would hold
  // the APB port for good or make a write look like a read or a refusal.
  wire                 ws_hs_pend;
  wire                 ws_hs_ack;
  wire                 ws_hs_err;
  wire                 ws_hs_rd_s1;
  wire                 ws_hs_rd_s2;
  reg                  ws_hs_pend_d;
  wire [          3:0] ws_hs_answer_d;
  reg  [GQ_WORD_W-1:0] ws_hs_rdata_q;

  wire                 ws_hs_refuse;
  wire                 ws_hs_req;
  wire                 ws_hs_gnt;

  assign ws_hs_refuse = ws_hs_pend && ws_init_done && bank_sel == active_bank;
  assign ws_hs_req    = ws_hs_pend && ws_init_done && bank_sel != active_bank;

  always @(*) begin
    ws_hs_pend_d = ws_hs_pend;
    if (bank_req) ws_hs_pend_d = 1'b1;
    else if (ws_hs_refuse || ws_hs_gnt) ws_hs_pend_d = 1'b0;
  end

  gq_tmr_reg #(
      .W  (1),
      .RST(1'b0)
  ) u_hs_pend (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (1'b1),
      .d    (ws_hs_pend_d),
      .q    (ws_hs_pend)
  );

  assign ws_hs_answer_d = {
    ws_hs_refuse || (ws_hs_gnt && bank_we) || ws_hs_rd_s2,
    ws_hs_refuse,
    ws_hs_gnt && !bank_we,
    ws_hs_rd_s1
  };

  gq_tmr_reg #(
      .W  (4),
      .RST(4'd0)
  ) u_hs_answer (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (1'b1),
      .d    (ws_hs_answer_d),
      .q    ({ws_hs_ack, ws_hs_err, ws_hs_rd_s1, ws_hs_rd_s2})
  );

  assign ws_bank_ack   = ws_hs_ack;
  assign ws_bank_err   = ws_hs_err;
  assign ws_bank_rdata = ws_hs_rdata_q;

  // DIGEST WALK
  wire                     ws_wk_rd_req;
  wire                     ws_wk_rd_bank;
  wire [GQ_ROW_ADDR_W-1:0] ws_wk_rd_row;
  wire                     ws_wk_gnt;
  wire [     GQ_ROW_W-1:0] ws_wk_rd_data;

  gq_crc_walk #(
      .N_CAV   (N_CAV),
      .N_CH    (N_CH),
      .N_LAYERS(N_LAYERS)
  ) u_walk (
      .clk          (clk),
      .rst_n        (rst_n),
      .wk_start     (wk_start),
      .wk_bank      (wk_bank),
      .ws_wk_done   (ws_wk_done),
      .ws_wk_crc    (ws_wk_crc),
      .ws_wk_reg_idx(ws_wk_reg_idx),
      .wk_reg_data  (wk_reg_data),
      .ws_wk_rd_req (ws_wk_rd_req),
      .ws_wk_rd_bank(ws_wk_rd_bank),
      .ws_wk_rd_row (ws_wk_rd_row),
      .rd_gnt       (ws_wk_gnt),
      .rd_data      (ws_wk_rd_data)
  );

  // BANKS
  wire [GQ_ROW_W-1:0] ws_bk_data      [0:1];
  wire [         1:0] ws_bk_hs_gnt;
  wire [         1:0] ws_bk_wk_gnt;
  wire [         1:0] ws_bk_corr;
  wire [         1:0] ws_bk_uncorr;
  wire [         1:0] ws_bk_init_done;

  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      gq_wstore_bank #(
          .N_CAV   (N_CAV),
          .N_CH    (N_CH),
          .N_LAYERS(N_LAYERS)
      ) u_bank (
          .clk         (clk),
          .rst_n       (rst_n),
          .ld_req      (ws_ld_q && ws_ld_bank_q == bank),
          .ld_row      (ws_ld_row_q),
          .hs_req      (ws_hs_req && bank_sel == bank),
          .hs_we       (bank_we),
          .hs_half     (bank_half),
          .hs_row      (bank_row),
          .hs_wdata    (bank_wdata),
          .wk_req      (ws_wk_rd_req && ws_wk_rd_bank == bank),
          .wk_row      (ws_wk_rd_row),
          .ws_hs_gnt   (ws_bk_hs_gnt[bank]),
          .ws_wk_gnt   (ws_bk_wk_gnt[bank]),
          .ws_rd_data  (ws_bk_data[bank]),
          .ws_corr     (ws_bk_corr[bank]),
          .ws_uncorr   (ws_bk_uncorr[bank]),
          .ws_init_done(ws_bk_init_done[bank])
      );
    end
  endgenerate

  assign ws_hs_gnt     = |ws_bk_hs_gnt;
  assign ws_wk_gnt     = |ws_bk_wk_gnt;
  assign ws_wk_rd_data = ws_bk_data[ws_wk_rd_bank];
  assign ws_init_done  = &ws_bk_init_done;
  assign ws_corr       = |ws_bk_corr;
  assign ws_uncorr     = |ws_bk_uncorr;

  // HOST READ DATA
  // Bank and half come straight from the request, which holds until the
  // acknowledge. The data holds until the next host read, because the register
  // file loads it a cycle after the acknowledge.
  always @(posedge clk) begin
    if (ws_hs_rd_s2)
      ws_hs_rdata_q <= bank_half ? ws_bk_data[bank_sel][GQ_ROW_W-1:GQ_WORD_W] :
          ws_bk_data[bank_sel][GQ_WORD_W-1:0];
  end

  // LOAD OUTPUT
  assign ws_row_vld   = ws_ld_s2;
  assign ws_row_layer = ws_ld_layer_s2;
  assign ws_row_idx   = ws_ld_idx_s2;
  assign ws_row_data  = ws_bk_data[ws_ld_bank_s2];

endmodule
