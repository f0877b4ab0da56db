module gq_hist_ring0_chk #(
    parameter int N_CAV  = 8,
    parameter int K      = 64,
    parameter int ADDR_W = 3
) (
    input logic                clk,
    input logic                rst_n,
    input logic                init_busy,
    input logic                op_rd,
    input logic [  ADDR_W-1:0] op_rd_cav,
    input logic                op_wr,
    input logic [  ADDR_W-1:0] op_wr_cav,
    input logic [         1:0] ram_en,
    input logic [         1:0] ram_we,
    input logic [2*ADDR_W-1:0] ram_addr,
    input logic [     2*K-1:0] ram_wdata,
    input logic [         1:0] wb_go,
    input logic [         1:0] sc_go,
    input logic [         1:0] sched_s1,
    input logic [         1:0] uncorr,
    input logic [     2*K-1:0] rd_data,
    input logic [ 2*N_CAV-1:0] uncorr_cav
);

  localparam int DEPTH = 1 << ADDR_W;

  // SCHEDULE ORDER
  // A window reads both slots of its cavity, then writes one of them in the
  // next cycle.
  a_no_op_during_init :
  assert property (@(posedge clk) disable iff (!rst_n) init_busy |-> !op_rd && !op_wr);

  a_ops_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(op_rd && op_wr));

  a_write_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) op_wr |-> $past(
      op_rd
  ) && $past(
      op_rd_cav
  ) == op_wr_cav);

  for (genvar slot = 0; slot < 2; slot++) begin : g_slot
    wire [ADDR_W-1:0] addr = ram_addr[slot*ADDR_W+:ADDR_W];
    wire [K-1:0] wdata = ram_wdata[slot*K+:K];

    a_scrub_in_free_cycle :
    assert property (@(posedge clk) disable iff (!rst_n) (wb_go[slot] || sc_go[slot]) |-> !op_rd &&
                     !init_busy && !(wb_go[slot] && sc_go[slot]));

    // Shadow of the data written by init and the ring. A write-back must
    // carry it, and a scheduled read that is not flagged must return it, so a
    // word with one flipped bit reads back corrected. Write-backs leave the
    // shadow alone.
    logic [K-1:0] shadow   [DEPTH];
    logic [K-1:0] expect_s1;

    always_ff @(posedge clk) begin
      if (rst_n && ram_en[slot] && ram_we[slot]) begin
        if (wb_go[slot]) begin
          a_writeback_data :
          assert (wdata == shadow[addr])
          else $error("layer-0 slot %0d write-back of word %0d carries stale data", slot, addr);
        end else begin
          shadow[addr] <= wdata;
        end
      end
      expect_s1 <= shadow[addr];
    end

    always_ff @(posedge clk) begin
      if (rst_n && sched_s1[slot] && !uncorr[slot]) begin
        a_read_data :
        assert (rd_data[slot*K+:K] == expect_s1)
        else $error("layer-0 slot %0d read returned data other than the last write", slot);
      end
    end

    // A flagged scheduled read restarts exactly the cavity it was read for.
    a_uncorr_owner :
    assert property (@(posedge clk) disable iff (!rst_n) sched_s1[slot] |->
                     uncorr_cav[slot*N_CAV+:N_CAV] == (uncorr[slot] ? N_CAV'(1) << $past(
        op_rd_cav
    ) : '0));

    c_writeback :
    cover property (@(posedge clk) disable iff (!rst_n) wb_go[slot]);
  end

endmodule

bind gq_hist_ring0 gq_hist_ring0_chk #(
    .N_CAV (N_CAV),
    .K     (K),
    .ADDR_W(ADDR_W)
) u_hist_ring0_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .init_busy (hs_init),
    .op_rd     (op_rd),
    .op_rd_cav (op_rd_cav),
    .op_wr     (op_wr),
    .op_wr_cav (op_wr_cav),
    .ram_en    ({g_slot[1].ram_en, g_slot[0].ram_en}),
    .ram_we    ({g_slot[1].ram_we, g_slot[0].ram_we}),
    .ram_addr  ({g_slot[1].ram_addr, g_slot[0].ram_addr}),
    .ram_wdata ({g_slot[1].ram_wdata[K-1:0], g_slot[0].ram_wdata[K-1:0]}),
    .wb_go     ({g_slot[1].wb_go, g_slot[0].wb_go}),
    .sc_go     ({g_slot[1].sc_go, g_slot[0].sc_go}),
    .sched_s1  ({g_slot[1].sched_s1, g_slot[0].sched_s1}),
    .uncorr    (hs_uncorr),
    .rd_data   (hs_rd_data),
    .uncorr_cav(hs_uncorr_cav)
);
