// Bank port command handshake and status.
module gq_regs_bank (
    clk,
    rst_n,
    rg_cmd_vld,
    rg_cmd_we,
    rg_cmd_bad,
    rg_bank_sel,
    bank_ack,
    bank_err,
    rg_bank_req,
    rg_bank_we,
    rg_bank_done,
    rg_bank_refused,
    rg_bank_load,
    rg_bank_wr,
    rg_bank_wr_bank,
    rg_bank_wr_busy,
    rg_bank_prot,
    rg_bank_status
);

  input wire clk;
  input wire rst_n;
  input wire rg_cmd_vld;  // access phase of an accepted command
  input wire rg_cmd_we;
  input wire rg_cmd_bad;  // completing command with both or neither bit
  input wire rg_bank_sel;
  input wire bank_ack;
  input wire bank_err;
  output wire rg_bank_req;
  output wire rg_bank_we;
  output wire rg_bank_done;
  output wire rg_bank_refused;
  output wire rg_bank_load;
  output wire rg_bank_wr;
  output wire rg_bank_wr_bank;
  output wire rg_bank_wr_busy;  // a write command is in its access phase
  output wire rg_bank_prot;
  output reg rg_bank_status;

  // REQUEST
  // One request per command. The fields stay put until the answer, because
  // only the bus can change them and the bus is held for the whole command.
  // The flag is voted, because one upset of it would hold the bus for good or
  // repeat the command after the host has moved on.
  wire rg_issued;
  reg  rg_issued_d;

  assign rg_bank_req  = rg_cmd_vld && !rg_issued;
  assign rg_bank_done = rg_issued && bank_ack;
  assign rg_bank_we   = rg_cmd_we;

  always @(*) begin
    rg_issued_d = rg_issued;
    if (rg_bank_done) rg_issued_d = 1'b0;
    else if (rg_bank_req) rg_issued_d = 1'b1;
  end

  gq_tmr_reg #(
      .W  (1),
      .RST(1'b0)
  ) u_issued (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (1'b1),
      .d    (rg_issued_d),
      .q    (rg_issued)
  );

  // ANSWER
  assign rg_bank_refused = rg_bank_done && bank_err;
  assign rg_bank_load    = rg_bank_done && !bank_err && !rg_bank_we;
  assign rg_bank_wr      = rg_bank_done && !bank_err && rg_bank_we;
  assign rg_bank_wr_bank = rg_bank_sel;
  assign rg_bank_wr_busy = rg_cmd_vld && rg_cmd_we;
  assign rg_bank_prot    = rg_bank_refused && rg_bank_we;

  // STATUS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rg_bank_status <= 1'b0;
    else if (rg_bank_done) rg_bank_status <= bank_err;
    else if (rg_cmd_bad) rg_bank_status <= 1'b1;
  end

endmodule
