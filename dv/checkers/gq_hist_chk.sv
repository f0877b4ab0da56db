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
  // data the ring last wrote, and every ring read must return it. Write-backs
  // leave the shadow alone, so a flipped bit that an upset test writes back
  // is not taken as ring data.
  logic [K-1:0] shadow    [DEPTH];
  logic [K-1:0] expect_s1;
  logic [K-1:0] expect_s2;

  always_ff @(posedge clk) begin
    if (rst_n && ram_en && ram_we) begin
      if (wb_go) begin
        a_writeback_data :
        assert (ram_wdata == shadow[ram_addr])
        else $error("scrub write-back of word %0d does not match the ring data", ram_addr);
      end else begin
        shadow[ram_addr] <= ram_wdata;
      end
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
    .init_busy (hs_init),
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

/* verilator lint_off DECLFILENAME */  // the feed checker shares the file of the ring checker
module gq_feed_chk #(
    parameter int N_CAV      = 8,
    parameter int N_CH       = 32,
    parameter int N_LAYERS   = 6,
    parameter int LAYER_BITS = 4,
    parameter int CAV_BITS   = 3
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  sq_win,
    input logic [LAYER_BITS-1:0] sq_win_layer,
    input logic [  CAV_BITS-1:0] sq_win_cav,
    input logic                  ev1_l0,
    input logic [  CAV_BITS-1:0] ev1_cav
);

  /* verilator lint_off UNUSEDPARAM */  // shared constants, most are not used here
  `include "gq_defs.vh"
  `include "gq_derived.vh"
  /* verilator lint_on UNUSEDPARAM */

  // UPSET HOOKS
  // The window events and the pass control of the feed are voted, so a hook
  // flips one copy (0 to 2) of a named group and the vote repairs it at the
  // next edge. Group 0 is the window events, group 1 the feed control.
  task automatic tb_upset(int group, int copy, int bitpos);
    if (group == 0) begin
      case (copy)
        0: gq_hist.u_events.u_copy_a.tb_upset(bitpos);
        1: gq_hist.u_events.u_copy_b.tb_upset(bitpos);
        default: gq_hist.u_events.u_copy_c.tb_upset(bitpos);
      endcase
    end else begin
      case (copy)
        0: gq_hist.u_feed.u_copy_a.tb_upset(bitpos);
        1: gq_hist.u_feed.u_copy_b.tb_upset(bitpos);
        default: gq_hist.u_feed.u_copy_c.tb_upset(bitpos);
      endcase
    end
  endtask

  // RING WRITES FOLLOW THE SCHEDULE
  // Layer 0 writes its ring one cycle after the window and every other layer
  // two cycles after, in both cases at the window's cavity.
  a_ring0_write_scheduled :
  assert property (@(posedge clk) disable iff (!rst_n) ev1_l0 == $past(
      sq_win && sq_win_layer == '0
  ));

  a_ring0_write_cavity :
  assert property (@(posedge clk) disable iff (!rst_n) ev1_l0 |-> ev1_cav == $past(sq_win_cav));

  for (genvar l = 1; l < N_LAYERS; l++) begin : g_ring_write
    localparam logic [GQ_LAYER_W-1:0] LAYER = GQ_LAYER_W'(l);

    a_write_scheduled :
    assert property (@(posedge clk) disable iff (!rst_n) gq_hist.g_layer[l].g_ring.ev2 == $past(
        sq_win && sq_win_layer == LAYER, 2
    ));

    a_write_cavity :
    assert property (@(posedge clk) disable iff (!rst_n)
                     gq_hist.g_layer[l].g_ring.ev2 |-> gq_hist.g_layer[l].g_ring.op_cav == $past(
        sq_win_cav, 2
    ) && gq_hist.g_layer[l].g_ring.op_slot == gq_hist.g_layer[l].g_ring.slot_b);
  end

endmodule

bind gq_hist gq_feed_chk #(
    .N_CAV     (N_CAV),
    .N_CH      (N_CH),
    .N_LAYERS  (N_LAYERS),
    .LAYER_BITS(GQ_LAYER_W),
    .CAV_BITS  (CAV_W)
) u_feed_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .sq_win      (sq_win),
    .sq_win_layer(sq_win_layer),
    .sq_win_cav  (sq_win_cav),
    .ev1_l0      (hs_ev1_l0),
    .ev1_cav     (hs_ev1_cav_q)
);
