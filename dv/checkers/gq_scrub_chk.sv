module gq_scrub_chk #(
    parameter int K      = 256,
    parameter int DEPTH  = 32,
    parameter int ADDR_W = 5,
    parameter int CODE_W = 266,
    parameter int PIPE   = 1
) (
    input logic              clk,
    input logic              rst_n,
    input logic              port_free,
    input logic              op_wr,
    input logic [ADDR_W-1:0] op_addr,
    input logic              sc_rd,
    input logic              sc_wr,
    input logic [ADDR_W-1:0] sc_addr,
    input logic [CODE_W-1:0] sc_code,
    input logic              wb_held,
    input logic [ADDR_W-1:0] wb_addr,
    input logic              wb_par,
    input logic              wb_load,
    /* verilator lint_off UNUSEDSIGNAL */  // without a decoder register stage 1 is the decode stage
    input logic              rd_s1,
    input logic [ADDR_W-1:0] addr_s1,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic              par_s1,
    input logic              rd_dec,
    input logic [ADDR_W-1:0] addr_dec,
    input logic              dirty_dec,
    input logic [     K-1:0] dec_data
);

  // GUARD PARITY
  // A group whose parity fails holds nothing, so it must neither write nor
  // load. The other buffer checks apply to a hold of even parity.
  logic hold_ok;
  logic par_dec;
  logic dec_ok;

  assign hold_ok = ^{wb_held, wb_addr, wb_par} == 1'b0;
  assign dec_ok  = ^{rd_dec, dirty_dec, addr_dec, par_dec} == 1'b0;

  a_write_even_hold :
  assert property (@(posedge clk) disable iff (!rst_n) sc_wr |-> hold_ok);

  a_bad_stage_no_load :
  assert property (@(posedge clk) disable iff (!rst_n) !dec_ok |-> !wb_load);

  if (PIPE != 0) begin : g_pipe_chk
    assign par_dec = gq_scrub.g_pipe.sc_par_s2;

    a_bad_stage_not_passed :
    assert property (@(posedge clk) disable iff (!rst_n) ^{
      rd_s1, addr_s1, par_s1
    } != 1'b0 |=> !rd_dec);
  end else begin : g_comb_chk
    assign par_dec = par_s1;
  end

  // PORT USE
  a_free_cycle_only :
  assert property (@(posedge clk) disable iff (!rst_n) (sc_rd || sc_wr) |-> port_free && !op_wr);

  a_one_request :
  assert property (@(posedge clk) disable iff (!rst_n) !(sc_rd && sc_wr));

  a_address_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) (sc_rd || sc_wr) |-> int'(sc_addr) < DEPTH);

  // WRITE-BACK BUFFER
  a_single_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) wb_load |-> !(wb_held && hold_ok));

  a_held_takes_free_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) wb_held && hold_ok && port_free |-> sc_wr);

  a_cancel_on_write :
  assert property (@(posedge clk) disable iff (!rst_n) wb_held && hold_ok && op_wr &&
                   op_addr == wb_addr |=> !wb_held);

  // LOADED WORD
  // A write-back must write the code word and address taken at the load of
  // its correction, and no write-back may come without a load.
  logic [CODE_W-1:0] dec_code;
  logic [CODE_W-1:0] loaded_code;
  logic [ADDR_W-1:0] loaded_addr;
  logic              loaded;

  gq_secded_enc #(
      .K(K)
  ) u_load_code (
      .data(dec_data),
      .code(dec_code)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded <= 1'b0;
    end else if (wb_load) begin
      loaded      <= 1'b1;
      loaded_code <= dec_code;
      loaded_addr <= addr_dec;
    end else if (sc_wr) begin
      loaded <= 1'b0;
    end
  end

  a_wb_code_loaded :
  assert property (@(posedge clk) disable iff (!rst_n) sc_wr |-> loaded && sc_code == loaded_code);

  a_wb_addr_loaded :
  assert property (@(posedge clk) disable iff (!rst_n) sc_wr |-> loaded && sc_addr == loaded_addr);

  // STALE WORDS
  // A write-back must come from a scrub read made after the last functional
  // write of its word. After a load no scrub read issues until the word is
  // written or cancelled, so the latest read of the address is the one.
  longint cycle;
  longint last_read [DEPTH];
  longint last_write[DEPTH];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle <= 0;
      for (int a = 0; a < DEPTH; a++) begin
        last_read[a]  <= -1;
        last_write[a] <= -1;
      end
    end else begin
      cycle <= cycle + 1;
      if (sc_rd) last_read[sc_addr] <= cycle;
      if (op_wr) last_write[op_addr] <= cycle;
      if (sc_wr) begin
        a_no_stale_word :
        assert (last_read[sc_addr] > last_write[sc_addr])
        else
          $error(
              "stale write-back of word %0d, read at %0d, written at %0d",
              sc_addr,
              last_read[sc_addr],
              last_write[sc_addr]
          );
      end
    end
  end

  // The written code must be a clean codeword of its own data.
  logic [CODE_W-1:0] recoded;

  gq_secded_enc #(
      .K(K)
  ) u_recode (
      .data(sc_code[K-1:0]),
      .code(recoded)
  );

  a_code_clean :
  assert property (@(posedge clk) disable iff (!rst_n) sc_wr |-> recoded == sc_code);

  c_writeback :
  cover property (@(posedge clk) disable iff (!rst_n) sc_wr);

  c_cancel :
  cover property (@(posedge clk) disable iff (!rst_n) wb_held && op_wr && op_addr == wb_addr);

endmodule

bind gq_scrub gq_scrub_chk #(
    .K     (K),
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W),
    .CODE_W(CODE_W),
    .PIPE  (PIPE)
) u_scrub_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .port_free(port_free),
    .op_wr    (op_wr),
    .op_addr  (op_addr),
    .sc_rd    (sc_rd),
    .sc_wr    (sc_wr),
    .sc_addr  (sc_addr),
    .sc_code  (sc_code),
    .wb_held  (sc_wb_q),
    .wb_addr  (sc_wb_addr_q),
    .wb_par   (sc_wb_par_q),
    .wb_load  (sc_wb_load),
    .rd_s1    (sc_rd_s1),
    .addr_s1  (sc_addr_s1),
    .par_s1   (sc_par_s1),
    .rd_dec   (sc_rd_dec),
    .addr_dec (sc_addr_dec),
    .dirty_dec(sc_dirty_dec),
    .dec_data (dec_data)
);
