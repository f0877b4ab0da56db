module gq_apb_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         psel,
    input logic         penable,
    input logic         pwrite,
    input logic [ 11:0] paddr,
    input logic [ 31:0] pwdata,
    input logic [  3:0] pstrb,
    input logic [ 31:0] prdata,
    input logic         pready,
    input logic         pslverr,
    input logic         rg_bank_req,
    input logic         rg_bank_we,
    input logic         rg_bank_sel,
    input logic [  8:0] rg_bank_row,
    input logic         rg_bank_half,
    input logic [255:0] rg_bank_wdata,
    input logic         bank_ack
);

  // RESET
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> !pready && !pslverr && prdata == '0);

  // SLAVE RESPONSE
  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> psel && penable);

  a_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready);

  // MASTER PROTOCOL
  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> psel && penable);

  a_setup_stable :
  assert property (@(posedge clk) disable iff (!rst_n) psel && !penable |=> $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ));

  a_wait_stable :
  assert property (
      @(posedge clk) disable iff (!rst_n) psel && penable && !pready |=> psel && penable && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ));

  a_enable_only_selected :
  assert property (@(posedge clk) disable iff (!rst_n) penable |-> psel);

  // BANK HANDSHAKE
  // One answer per request, no new request while one is open, and the
  // request fields held from the request to its answer.
  logic bank_open;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) bank_open <= 1'b0;
    else if (bank_ack) bank_open <= 1'b0;
    else if (rg_bank_req) bank_open <= 1'b1;
  end

  a_req_one_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) rg_bank_req |-> !bank_open);

  a_req_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) rg_bank_req |=> !rg_bank_req);

  a_ack_has_request :
  assert property (@(posedge clk) disable iff (!rst_n) bank_ack |-> bank_open);

  a_fields_held :
  assert property (
      @(posedge clk) disable iff (!rst_n) rg_bank_req || (bank_open && !bank_ack) |=> $stable(
      rg_bank_we
  ) && $stable(
      rg_bank_sel
  ) && $stable(
      rg_bank_row
  ) && $stable(
      rg_bank_half
  ) && $stable(
      rg_bank_wdata
  ));

  a_wait_for_answer :
  assert property (
      @(posedge clk) disable iff (!rst_n) (rg_bank_req || bank_open) && !bank_ack |-> !pready);

  c_bank_wait :
  cover property (@(posedge clk) disable iff (!rst_n) bank_open && psel && penable && !pready);

endmodule

bind gq_regs gq_apb_chk u_apb_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .psel         (psel),
    .penable      (penable),
    .pwrite       (pwrite),
    .paddr        (paddr),
    .pwdata       (pwdata),
    .pstrb        (pstrb),
    .prdata       (prdata),
    .pready       (pready),
    .pslverr      (pslverr),
    .rg_bank_req  (rg_bank_req),
    .rg_bank_we   (rg_bank_we),
    .rg_bank_sel  (rg_bank_sel),
    .rg_bank_row  (rg_bank_row),
    .rg_bank_half (rg_bank_half),
    .rg_bank_wdata(rg_bank_wdata),
    .bank_ack     (bank_ack)
);
