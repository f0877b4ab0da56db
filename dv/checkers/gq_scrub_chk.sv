module gq_scrub_chk #(
    parameter int K      = 256,
    parameter int DEPTH  = 32,
    parameter int ADDR_W = 5,
    parameter int CODE_W = 266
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
    input logic              wb_load
);

  // PORT USE
  a_free_cycle_only :
  assert property (@(posedge clk) disable iff (!rst_n) (sc_rd || sc_wr) |-> port_free && !op_wr);

  a_one_request :
  assert property (@(posedge clk) disable iff (!rst_n) !(sc_rd && sc_wr));

  a_address_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) (sc_rd || sc_wr) |-> int'(sc_addr) < DEPTH);

  // WRITE-BACK BUFFER
  a_single_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) wb_load |-> !wb_held);

  a_held_takes_free_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) wb_held && port_free |-> sc_wr);

  a_cancel_on_write :
  assert property (
      @(posedge clk) disable iff (!rst_n) wb_held && op_wr && op_addr == wb_addr |=> !wb_held);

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
    .CODE_W(CODE_W)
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
    .wb_load  (sc_wb_load)
);
