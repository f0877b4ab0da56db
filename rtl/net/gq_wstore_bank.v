// Weight bank with its port arbiter, init pass and scrubber.
module gq_wstore_bank #(
    parameter N_CAV    = 8,
    parameter N_CH     = 32,
    parameter N_LAYERS = 6
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         ld_req,
    input  wire [  8:0] ld_row,
    input  wire         hs_req,
    input  wire         hs_we,
    input  wire         hs_half,
    input  wire [  8:0] hs_row,
    input  wire [255:0] hs_wdata,
    input  wire         wk_req,
    input  wire [  8:0] wk_row,
    output wire         ws_hs_gnt,
    output wire         ws_wk_gnt,
    output wire [511:0] ws_rd_data,
    output wire         ws_corr,
    output wire         ws_uncorr,
    output wire         ws_init_done
);

  /* verilator lint_off UNUSEDPARAM */  // shared constants, each unit uses a few
  `include "gq_defs.vh"
  `include "gq_derived.vh"
  `include "gq_secded.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam CHECK_W = gq_secded_r(GQ_WORD_W);
  localparam CODE_W = GQ_WORD_W + CHECK_W;
  localparam [GQ_ROW_ADDR_W-1:0] LAST_ROW = {GQ_ROW_ADDR_W{1'b1}};

  // INIT PASS
  // The flag is voted, because one flip that raised it would zero the bank
  // with valid check bits. The row counter acts only in the pass after reset.
  wire                     ws_init;
  wire                     ws_init_d;
  reg  [GQ_ROW_ADDR_W-1:0] ws_init_row_q;

  assign ws_init_d = ws_init && ws_init_row_q != LAST_ROW;

  gq_tmr_reg #(
      .W  (1),
      .RST(1'b1)
  ) u_init (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (1'b1),
      .d    (ws_init_d),
      .q    (ws_init)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ws_init_row_q <= {GQ_ROW_ADDR_W{1'b0}};
    else if (ws_init) ws_init_row_q <= ws_init_row_q + 1'b1;
  end

  assign ws_init_done = !ws_init;

  // SCRUB STATE
  // Every group of single flops that can start a write-back has a guard flop
  // with the group's even parity, loaded from the same next-state values. A
  // group whose parity fails is taken as empty, so one upset in it can drop a
  // write-back but never cause one.
  reg                      ws_sc_wb_q;  // write-back pending
  reg  [GQ_ROW_ADDR_W-1:0] ws_sc_wb_row_q;
  reg  [              1:0] ws_sc_wb_mask_q;
  reg  [              1:0] ws_sc_wb_dirty_q;
  reg                      ws_sc_wb_par_q;
  reg  [     2*CODE_W-1:0] ws_sc_wb_code_q;
  reg  [GQ_ROW_ADDR_W-1:0] ws_sc_ptr_q;
  wire                     ws_sc_wb_ok;
  wire [              1:0] ws_sc_wb_en;
  wire                     ws_sc_req;

  assign ws_sc_wb_ok = ws_sc_wb_par_q ==
      ^{ws_sc_wb_q, ws_sc_wb_row_q, ws_sc_wb_mask_q, ws_sc_wb_dirty_q};
  assign ws_sc_wb_en = ws_sc_wb_ok ? ws_sc_wb_mask_q & ~ws_sc_wb_dirty_q : 2'b00;
  assign ws_sc_req = !ws_sc_wb_q || |ws_sc_wb_en;

  // HOST REQUEST COPY
  // The copies are current at the grant, because the register file holds the
  // fields for the whole command and asks a cycle before a grant is possible.
  // A copy whose parity fails is not written. The bank port reaches only the
  // inactive bank, whose image the walk checks before a swap.
  reg                      ws_hs_we_q;
  reg                      ws_hs_half_q;
  reg  [GQ_ROW_ADDR_W-1:0] ws_hs_row_q;
  reg                      ws_hs_par_q;
  reg  [    GQ_WORD_W-1:0] ws_hs_wdata_q;
  wire                     ws_hs_ok;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ws_hs_we_q   <= 1'b0;
      ws_hs_half_q <= 1'b0;
      ws_hs_row_q  <= {GQ_ROW_ADDR_W{1'b0}};
      ws_hs_par_q  <= 1'b0;
    end else begin
      ws_hs_we_q   <= hs_we;
      ws_hs_half_q <= hs_half;
      ws_hs_row_q  <= hs_row;
      ws_hs_par_q  <= ^{hs_we, hs_half, hs_row};
    end
  end

  always @(posedge clk) begin
    ws_hs_wdata_q <= hs_wdata;
  end

  assign ws_hs_ok = ws_hs_par_q == ^{ws_hs_we_q, ws_hs_half_q, ws_hs_row_q};

  // PORT ARBITER
  // Loads are never held off. The host is refused on the active bank before it
  // gets here. The digest walk takes no slot of its own: it reads a row only
  // in the scrub read of that row, which checks the word for both. A walk
  // therefore waits for the scrub pointer to reach its first row and then
  // keeps the scrubber's pace, and a scrub pass waits only for the loads or
  // host commands of its time.
  wire ws_free;
  wire ws_ld_gnt;
  wire ws_sc_gnt;
  wire ws_hs_wr;
  wire ws_sc_wr;

  assign ws_free   = !ws_init;
  assign ws_ld_gnt = ws_free && ld_req;
  assign ws_hs_gnt = ws_free && !ld_req && hs_req;
  assign ws_sc_gnt = ws_free && !ld_req && !hs_req && ws_sc_req;
  assign ws_hs_wr  = ws_hs_gnt && ws_hs_we_q && ws_hs_ok;
  assign ws_sc_wr  = ws_sc_gnt && ws_sc_wb_q;
  assign ws_wk_gnt = ws_sc_gnt && !ws_sc_wb_q && wk_req && wk_row == ws_sc_ptr_q;

  // RAM CONTROL
  reg [GQ_ROW_ADDR_W-1:0] ws_addr;
  reg [              1:0] ws_en;
  reg                     ws_we;
  reg [     GQ_ROW_W-1:0] ws_wdata;

  always @* begin
    ws_addr  = ws_sc_wb_q ? ws_sc_wb_row_q : ws_sc_ptr_q;
    ws_en    = 2'b00;
    ws_we    = 1'b0;
    ws_wdata = {ws_hs_wdata_q, ws_hs_wdata_q};
    if (ws_init) begin
      ws_addr  = ws_init_row_q;
      ws_en    = 2'b11;
      ws_we    = 1'b1;
      ws_wdata = {GQ_ROW_W{1'b0}};
    end else if (ws_ld_gnt) begin
      ws_addr = ld_row;
      ws_en   = 2'b11;
    end else if (ws_hs_gnt) begin
      ws_addr = ws_hs_row_q;
      ws_en   = ws_hs_wr ? {ws_hs_half_q, !ws_hs_half_q} : 2'b11;
      ws_we   = ws_hs_wr;
    end else if (ws_sc_gnt) begin
      ws_en = ws_sc_wb_q ? ws_sc_wb_en : 2'b11;
      ws_we = ws_sc_wb_q;
    end
  end

  // MEMORIES
  // A write-back writes the code words that the buffer took from an encoder
  // of its own at the correction, so a flip in the waiting data reaches the
  // RAM as a correctable error.
  wire [CODE_W-1:0] ws_code                                   [0:1];
  wire [CODE_W-1:0] ws_wb_code                                [0:1];
  wire [CODE_W-1:0] ws_ram_wdata                              [0:1];
  wire [CODE_W-1:0] ws_rd_code                                [0:1];
  wire [       1:0] ws_dec_corr;
  wire [       1:0] ws_dec_uncorr;
  wire [       1:0] ws_dec_vld;
  reg               ws_rd_s1;  // read data on the RAM outputs

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ws_rd_s1 <= 1'b0;
    else ws_rd_s1 <= |ws_en && !ws_we;
  end

  genvar half;
  generate
    for (half = 0; half < 2; half = half + 1) begin : g_half
      gq_secded_enc #(
          .K(GQ_WORD_W)
      ) u_enc (
          .data(ws_wdata[half*GQ_WORD_W+:GQ_WORD_W]),
          .code(ws_code[half])
      );

      assign ws_ram_wdata[half] = ws_sc_wr ? ws_sc_wb_code_q[half*CODE_W+:CODE_W] : ws_code[half];

      gq_ram_sp #(
          .DEPTH(GQ_BANK_ROWS),
          .WIDTH(CODE_W)
      ) u_ram (
          .clk  (clk),
          .en   (ws_en[half]),
          .we   (ws_we),
          .addr (ws_addr),
          .wdata(ws_ram_wdata[half]),
          .rdata(ws_rd_code[half])
      );

      gq_secded_dec #(
          .K   (GQ_WORD_W),
          .PIPE(1)
      ) u_dec (
          .clk    (clk),
          .rst_n  (rst_n),
          .in_vld (ws_rd_s1),
          .code   (ws_rd_code[half]),
          .out_vld(ws_dec_vld[half]),
          .data   (ws_rd_data[half*GQ_WORD_W+:GQ_WORD_W]),
          .corr   (ws_dec_corr[half]),
          .uncorr (ws_dec_uncorr[half])
      );

      gq_secded_enc #(
          .K(GQ_WORD_W)
      ) u_wb_enc (
          .data(ws_rd_data[half*GQ_WORD_W+:GQ_WORD_W]),
          .code(ws_wb_code[half])
      );
    end
  endgenerate

  assign ws_corr   = |ws_dec_corr;
  assign ws_uncorr = |ws_dec_uncorr;

  // SCRUB READ PIPE
  reg                      ws_sc_s1;
  reg                      ws_sc_s2;
  reg  [GQ_ROW_ADDR_W-1:0] ws_sc_row_s1;
  reg  [GQ_ROW_ADDR_W-1:0] ws_sc_row_s2;
  reg                      ws_sc_par_s1;
  reg                      ws_sc_par_s2;
  reg                      ws_hw_s1;  // host write in the previous cycle
  reg  [GQ_ROW_ADDR_W-1:0] ws_hw_row_s1;
  reg  [              1:0] ws_hw_mask_s1;
  reg                      ws_hw_par_s1;

  wire                     ws_sc_rd_gnt;
  wire                     ws_sc_ok_s1;
  wire                     ws_sc_ok_s2;
  wire                     ws_hw_ok_s1;
  wire                     ws_sc_s1_d;
  wire                     ws_sc_s2_d;
  wire                     ws_sc_fix;
  wire [              1:0] ws_hw_mask;
  wire [              1:0] ws_hw_hit_now;
  wire [              1:0] ws_hw_hit_last;

  assign ws_sc_rd_gnt = ws_sc_gnt && !ws_sc_wb_q;
  assign ws_sc_ok_s1 = ws_sc_par_s1 == ^{ws_sc_s1, ws_sc_row_s1};
  assign ws_sc_ok_s2 = ws_sc_par_s2 == ^{ws_sc_s2, ws_sc_row_s2};
  assign ws_hw_ok_s1 = ws_hw_par_s1 == ^{ws_hw_s1, ws_hw_row_s1, ws_hw_mask_s1};
  assign ws_sc_fix = ws_sc_s2 && ws_sc_ok_s2 && |ws_dec_corr;
  assign ws_sc_s1_d = ws_sc_rd_gnt && !ws_sc_fix;
  assign ws_sc_s2_d = ws_sc_s1 && ws_sc_ok_s1 && !ws_sc_fix;
  assign ws_hw_mask = {ws_hs_half_q, !ws_hs_half_q};
  assign ws_hw_hit_now = (ws_hs_wr && ws_hs_row_q == ws_sc_row_s2) ? ws_hw_mask : 2'b00;

  // A tracking stage whose parity fails counts as a hit on both halves, which
  // cancels the write-back.
  assign ws_hw_hit_last = {2{!ws_hw_ok_s1}} |
      ((ws_hw_s1 && ws_hw_row_s1 == ws_sc_row_s2) ? ws_hw_mask_s1 : 2'b00);

  // A corrected row drops the reads in flight and rewinds the pointer to the
  // row after it, so the single write-back buffer never overflows.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ws_sc_s1      <= 1'b0;
      ws_sc_s2      <= 1'b0;
      ws_sc_row_s1  <= {GQ_ROW_ADDR_W{1'b0}};
      ws_sc_row_s2  <= {GQ_ROW_ADDR_W{1'b0}};
      ws_sc_par_s1  <= 1'b0;
      ws_sc_par_s2  <= 1'b0;
      ws_sc_ptr_q   <= {GQ_ROW_ADDR_W{1'b0}};
      ws_hw_s1      <= 1'b0;
      ws_hw_row_s1  <= {GQ_ROW_ADDR_W{1'b0}};
      ws_hw_mask_s1 <= 2'b00;
      ws_hw_par_s1  <= 1'b0;
    end else begin
      ws_sc_s1      <= ws_sc_s1_d;
      ws_sc_s2      <= ws_sc_s2_d;
      ws_sc_row_s1  <= ws_sc_ptr_q;
      ws_sc_row_s2  <= ws_sc_row_s1;
      ws_sc_par_s1  <= ^{ws_sc_s1_d, ws_sc_ptr_q};
      ws_sc_par_s2  <= ^{ws_sc_s2_d, ws_sc_row_s1};
      ws_hw_s1      <= ws_hs_wr;
      ws_hw_row_s1  <= ws_hs_row_q;
      ws_hw_mask_s1 <= ws_hw_mask;
      ws_hw_par_s1  <= ^{ws_hs_wr, ws_hs_row_q, ws_hw_mask};
      if (ws_sc_fix) ws_sc_ptr_q <= ws_sc_row_s2 + 1'b1;
      else if (ws_sc_rd_gnt) ws_sc_ptr_q <= ws_sc_ptr_q + 1'b1;
    end
  end

  // WRITE-BACK BUFFER
  // A hold group whose parity fails is cleared, which drops the write-back and
  // leaves the correctable error in the RAM for the next pass. The mask is
  // cleared with the flag, so that a flag raised later finds no half to write.
  reg                     ws_sc_wb_d;
  reg [GQ_ROW_ADDR_W-1:0] ws_sc_wb_row_d;
  reg [              1:0] ws_sc_wb_mask_d;
  reg [              1:0] ws_sc_wb_dirty_d;

  always @* begin
    ws_sc_wb_d       = ws_sc_wb_q;
    ws_sc_wb_row_d   = ws_sc_wb_row_q;
    ws_sc_wb_mask_d  = ws_sc_wb_mask_q;
    ws_sc_wb_dirty_d = ws_sc_wb_dirty_q;
    if (ws_sc_fix) begin
      ws_sc_wb_d       = 1'b1;
      ws_sc_wb_row_d   = ws_sc_row_s2;
      ws_sc_wb_mask_d  = ws_dec_corr;
      ws_sc_wb_dirty_d = ws_hw_hit_now | ws_hw_hit_last;
    end else if (!ws_sc_wb_ok) begin
      ws_sc_wb_d       = 1'b0;
      ws_sc_wb_row_d   = {GQ_ROW_ADDR_W{1'b0}};
      ws_sc_wb_mask_d  = 2'b00;
      ws_sc_wb_dirty_d = 2'b00;
    end else if (ws_sc_wb_q) begin
      if (ws_sc_wr || ws_sc_wb_en == 2'b00) begin
        ws_sc_wb_d      = 1'b0;
        ws_sc_wb_mask_d = 2'b00;
      end
      if (ws_hs_wr && ws_hs_row_q == ws_sc_wb_row_q)
        ws_sc_wb_dirty_d = ws_sc_wb_dirty_q | ws_hw_mask;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ws_sc_wb_q       <= 1'b0;
      ws_sc_wb_row_q   <= {GQ_ROW_ADDR_W{1'b0}};
      ws_sc_wb_mask_q  <= 2'b00;
      ws_sc_wb_dirty_q <= 2'b00;
      ws_sc_wb_par_q   <= 1'b0;
    end else begin
      ws_sc_wb_q       <= ws_sc_wb_d;
      ws_sc_wb_row_q   <= ws_sc_wb_row_d;
      ws_sc_wb_mask_q  <= ws_sc_wb_mask_d;
      ws_sc_wb_dirty_q <= ws_sc_wb_dirty_d;
      ws_sc_wb_par_q   <= ^{ws_sc_wb_d, ws_sc_wb_row_d, ws_sc_wb_mask_d, ws_sc_wb_dirty_d};
    end
  end

  always @(posedge clk) begin
    if (ws_sc_fix) ws_sc_wb_code_q <= {ws_wb_code[1], ws_wb_code[0]};
  end

  /* verilator lint_off UNUSEDSIGNAL */  // valid is implied by the grant pipes
  wire ws_unused_vld = &ws_dec_vld;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
