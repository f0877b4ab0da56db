module gq_wstore_chk #(
    parameter int N_CAV    = 8,
    parameter int N_CH     = 32,
    parameter int N_LAYERS = 6
) (
    input logic         clk,
    input logic         rst_n,
    input logic         bank_req,
    input logic         bank_we,
    input logic         bank_sel,
    input logic [  8:0] bank_row,
    input logic         bank_half,
    input logic [255:0] bank_wdata,
    input logic         ws_bank_ack,
    input logic         ws_bank_err,
    input logic         ld_start,
    input logic [  3:0] ld_layer,
    input logic         ws_ld_busy,
    input logic         ws_row_vld,
    input logic [  3:0] ws_row_layer,
    input logic [  6:0] ws_row_idx,
    input logic         wk_start,
    input logic         ws_wk_done,
    input logic         ws_init_done
);

  /* verilator lint_off UNUSEDPARAM */  // shared constants, the checker uses a few
  `include "gq_defs.vh"
  `include "gq_derived.vh"
  `include "gq_net.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int ACK_LIMIT = 40;
  localparam int WALK_LIMIT = 2 * GQ_TICK_CYCLES;
  localparam int DELAY = GQ_LD_LATENCY - 1;

  // HOST HANDSHAKE
  logic       host_pend;
  logic [5:0] host_age;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_pend <= 1'b0;
      host_age  <= '0;
    end else begin
      if (bank_req) host_pend <= 1'b1;
      else if (ws_bank_ack) host_pend <= 1'b0;
      if (!host_pend || !ws_init_done) host_age <= '0;
      else if (host_age != '1) host_age <= host_age + 1'b1;
    end
  end

  a_one_request :
  assert property (@(posedge clk) disable iff (!rst_n) bank_req |-> !host_pend);

  a_ack_needs_request :
  assert property (@(posedge clk) disable iff (!rst_n) ws_bank_ack |-> host_pend);

  a_err_with_ack :
  assert property (@(posedge clk) disable iff (!rst_n) ws_bank_err |-> ws_bank_ack);

  a_fields_stable :
  assert property (@(posedge clk) disable iff (!rst_n) host_pend |-> $stable(
      {bank_we, bank_sel, bank_row, bank_half, bank_wdata}
  ));

  a_ack_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) int'(host_age) <= ACK_LIMIT);

  a_no_ack_before_init :
  assert property (@(posedge clk) disable iff (!rst_n) !ws_init_done |-> !ws_bank_ack);

  // LOAD MODEL
  function automatic int block_rows(input logic [3:0] layer);
    if (layer == 0) return LROWS_L0;
    if (int'(layer) >= N_LAYERS) return 1;
    return LROWS_LN;
  endfunction

  logic       ld_active;
  logic [6:0] ld_idx;
  logic [6:0] ld_last;
  logic [3:0] ld_layer_q;
  logic       exp_vld    [DELAY];
  logic [6:0] exp_idx    [DELAY];
  logic [3:0] exp_layer  [DELAY];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ld_active  <= 1'b0;
      ld_idx     <= '0;
      ld_last    <= '0;
      ld_layer_q <= '0;
      for (int stage = 0; stage < DELAY; stage++) exp_vld[stage] <= 1'b0;
    end else begin
      if (ld_start) begin
        ld_active  <= 1'b1;
        ld_idx     <= '0;
        ld_last    <= 7'(unsigned'(block_rows(ld_layer) - 1));
        ld_layer_q <= ld_layer;
      end else if (ld_active) begin
        ld_idx <= ld_idx + 1'b1;
        if (ld_idx == ld_last) ld_active <= 1'b0;
      end
      exp_vld[0]   <= ld_active;
      exp_idx[0]   <= ld_idx;
      exp_layer[0] <= ld_layer_q;
      for (int stage = 1; stage < DELAY; stage++) begin
        exp_vld[stage]   <= exp_vld[stage-1];
        exp_idx[stage]   <= exp_idx[stage-1];
        exp_layer[stage] <= exp_layer[stage-1];
      end
    end
  end

  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) ld_start |-> !ws_ld_busy && ws_init_done);

  a_row_when_expected :
  assert property (@(posedge clk) disable iff (!rst_n) ws_row_vld == exp_vld[DELAY-1]);

  a_row_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) ws_row_vld |->
                   ws_row_idx == exp_idx[DELAY-1] && ws_row_layer == exp_layer[DELAY-1]);

  // WALK
  logic        walk_pend;
  logic [11:0] walk_age;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_pend <= 1'b0;
      walk_age  <= '0;
    end else begin
      if (wk_start) walk_pend <= 1'b1;
      else if (ws_wk_done) walk_pend <= 1'b0;
      if (wk_start || !walk_pend || !ws_init_done) walk_age <= '0;
      else if (walk_age != '1) walk_age <= walk_age + 1'b1;
    end
  end

  a_done_needs_start :
  assert property (@(posedge clk) disable iff (!rst_n) ws_wk_done |-> walk_pend);

  a_walk_finishes :
  assert property (@(posedge clk) disable iff (!rst_n) int'(walk_age) < WALK_LIMIT);

  // INIT
  a_init_stays_done :
  assert property (@(posedge clk) disable iff (!rst_n) ws_init_done |=> ws_init_done);

endmodule

bind gq_wstore gq_wstore_chk #(
    .N_CAV   (N_CAV),
    .N_CH    (N_CH),
    .N_LAYERS(N_LAYERS)
) u_wstore_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .bank_req    (bank_req),
    .bank_we     (bank_we),
    .bank_sel    (bank_sel),
    .bank_row    (bank_row),
    .bank_half   (bank_half),
    .bank_wdata  (bank_wdata),
    .ws_bank_ack (ws_bank_ack),
    .ws_bank_err (ws_bank_err),
    .ld_start    (ld_start),
    .ld_layer    (ld_layer),
    .ws_ld_busy  (ws_ld_busy),
    .ws_row_vld  (ws_row_vld),
    .ws_row_layer(ws_row_layer),
    .ws_row_idx  (ws_row_idx),
    .wk_start    (wk_start),
    .ws_wk_done  (ws_wk_done),
    .ws_init_done(ws_init_done)
);

/* verilator lint_off DECLFILENAME */  // the bank checker shares the file of the store checker
module gq_wstore_bank_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       init_busy,
    input logic       ld_req,
    input logic [8:0] ld_row,
    input logic       wk_req,
    input logic [8:0] wk_row,
    input logic       wk_gnt,
    input logic       sc_rd_gnt,
    input logic [8:0] sc_ptr,
    input logic       wb_pend,
    input logic [8:0] wb_row,
    input logic [1:0] wb_mask,
    input logic [1:0] wb_dirty,
    input logic       wb_par,
    input logic       hs_req,
    input logic       sc_gnt,
    input logic [1:0] ram_en,
    input logic       ram_we,
    input logic [8:0] ram_addr
);

  // LOADS
  a_load_never_held :
  assert property (@(posedge clk) disable iff (!rst_n) (ld_req && !init_busy) |-> ram_en == 2'b11 &&
                   !ram_we && ram_addr == ld_row);

  // WALK READS
  // A walk read has no slot of its own. It is the scrub read of the same row.
  a_walk_needs_request :
  assert property (@(posedge clk) disable iff (!rst_n) wk_gnt |-> wk_req);

  a_walk_in_scrub_read :
  assert property (@(posedge clk) disable iff (!rst_n) wk_gnt |-> sc_rd_gnt && sc_ptr == wk_row);

  a_walk_not_in_writeback :
  assert property (@(posedge clk) disable iff (!rst_n) wk_gnt |-> !wb_pend && !ram_we);

  a_walk_reads_its_row :
  assert property (
      @(posedge clk) disable iff (!rst_n) wk_gnt |-> ram_en == 2'b11 && ram_addr == wk_row);

  // WRITE-BACK GUARD
  // One upset in the hold group breaks its parity, and the scrubber must not
  // write with it. The mask goes with the flag, so a stray flag finds nothing.
  logic wb_group_ok;

  assign wb_group_ok = wb_par == ^{wb_pend, wb_row, wb_mask, wb_dirty};

  a_writeback_needs_parity :
  assert property (@(posedge clk) disable iff (!rst_n) sc_gnt && ram_we |-> wb_group_ok);

  a_mask_clear_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !wb_pend |-> wb_mask == 2'b00);

  // A sound write-back with a half left to write takes the first cycle that
  // no load, host command or init pass claims.
  a_writeback_takes_free_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) wb_pend && wb_group_ok &&
                   |(wb_mask & ~wb_dirty) && !init_busy && !ld_req && !hs_req |->
                   ram_we && ram_addr == wb_row && ram_en == (wb_mask & ~wb_dirty));

  a_writeback_held_until_written :
  assert property (@(posedge clk) disable iff (!rst_n) wb_pend && wb_group_ok &&
                   |(wb_mask & ~wb_dirty) && !sc_gnt |=> wb_pend);

  c_walk_read :
  cover property (@(posedge clk) disable iff (!rst_n) wk_gnt);

  c_walk_at_writeback :
  cover property (@(posedge clk) disable iff (!rst_n) wk_req && wb_pend && sc_ptr == wk_row);

  c_walk_behind_load :
  cover property (@(posedge clk) disable iff (!rst_n) wk_req && ld_req && sc_ptr == wk_row);

endmodule

bind gq_wstore_bank gq_wstore_bank_chk u_wstore_bank_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .init_busy(ws_init),
    .ld_req   (ld_req),
    .ld_row   (ld_row),
    .wk_req   (wk_req),
    .wk_row   (wk_row),
    .wk_gnt   (ws_wk_gnt),
    .sc_rd_gnt(ws_sc_rd_gnt),
    .sc_ptr   (ws_sc_ptr_q),
    .wb_pend  (ws_sc_wb_q),
    .wb_row   (ws_sc_wb_row_q),
    .wb_mask  (ws_sc_wb_mask_q),
    .wb_dirty (ws_sc_wb_dirty_q),
    .wb_par   (ws_sc_wb_par_q),
    .hs_req   (hs_req),
    .sc_gnt   (ws_sc_gnt),
    .ram_en   (ws_en),
    .ram_we   (ws_we),
    .ram_addr (ws_addr)
);
