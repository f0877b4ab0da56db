module gq_hist_chk #(
    parameter int DEPTH  = 32,
    parameter int SLOT_W = 2,
    parameter int K      = 256,
    parameter int ADDR_W = 5
) (
    input logic              clk,
    input logic              rst_n,
    input logic              init_busy,
    input logic              op_rd,
    input logic              op_wr,
    input logic [ADDR_W-1:0] op_addr,
    input logic              ram_en,
    input logic              ram_we,
    input logic [ADDR_W-1:0] ram_addr,
    input logic [     K-1:0] ram_wdata,
    input logic              wb_go,
    input logic              sc_go,
    input logic              sched_s2,
    input logic              dec_vld,
    input logic              dec_uncorr,
    input logic [     K-1:0] dec_data
);

  // SCHEDULE ORDER
  // A window reads slot (t-d) mod 2d, then slot t mod 2d, then overwrites
  // the second one, so every write follows its two reads directly.
  localparam logic [ADDR_W-1:0] SLOT_MSB = ADDR_W'(1) << (SLOT_W - 1);

  a_no_op_during_init :
  assert property (@(posedge clk) disable iff (!rst_n) init_busy |-> !op_rd && !op_wr);

  a_ops_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(op_rd && op_wr));

  a_write_after_own_read :
  assert property (@(posedge clk) disable iff (!rst_n) op_wr |-> $past(
      op_rd
  ) && $past(
      op_addr
  ) == op_addr);

  a_write_after_dilated_read :
  assert property (@(posedge clk) disable iff (!rst_n) op_wr |-> $past(
      op_rd, 2
  ) && $past(
      op_addr, 2
  ) == (op_addr ^ SLOT_MSB));

  a_scrub_in_free_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) (wb_go || sc_go) |-> !op_rd && !op_wr &&
                   !init_busy && !(wb_go && sc_go));

  // SHADOW OF THE STORED DATA
  // Init and ring writes set the shadow. A scrub write-back must carry the
  // data the ring last wrote, and every ring read must return it.
  logic [K-1:0] shadow    [DEPTH];
  logic [K-1:0] expect_s1;
  logic [K-1:0] expect_s2;

  always_ff @(posedge clk) begin
    if (rst_n && ram_en && ram_we) begin
      if (wb_go) begin
        a_writeback_data :
        assert (ram_wdata == shadow[ram_addr])
        else $error("scrub write-back of word %0d does not match the ring data", ram_addr);
      end
      shadow[ram_addr] <= ram_wdata;
    end
    expect_s1 <= shadow[ram_addr];
    expect_s2 <= expect_s1;
  end

  always_ff @(posedge clk) begin
    if (rst_n && dec_vld && sched_s2 && !dec_uncorr) begin
      a_read_data :
      assert (dec_data == expect_s2)
      else $error("ring read returned data other than the last write");
    end
  end

  c_writeback :
  cover property (@(posedge clk) disable iff (!rst_n) wb_go);

endmodule

bind gq_hist_ring gq_hist_chk #(
    .DEPTH (DEPTH),
    .SLOT_W(SLOT_W),
    .K     (K),
    .ADDR_W(ADDR_W)
) u_hist_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .init_busy (hs_init_q),
    .op_rd     (op_rd),
    .op_wr     (op_wr),
    .op_addr   (op_addr),
    .ram_en    (hs_ram_en),
    .ram_we    (hs_ram_we),
    .ram_addr  (hs_ram_addr),
    .ram_wdata (hs_ram_wdata[K-1:0]),
    .wb_go     (hs_wb_go),
    .sc_go     (hs_sc_go),
    .sched_s2  (hs_sched_s2),
    .dec_vld   (hs_dec_vld),
    .dec_uncorr(hs_dec_uncorr),
    .dec_data  (hs_dec_data)
);
