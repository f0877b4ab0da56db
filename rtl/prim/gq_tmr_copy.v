// One copy of a triplicated register.
module gq_tmr_copy #(
    parameter         W   = 32,
    parameter [W-1:0] RST = {W{1'b0}}
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         we,
    input  wire [W-1:0] d,
    input  wire [W-1:0] vote,
    output wire [W-1:0] q
);

  (* keep *) reg [W-1:0] state_q;

  // Every cycle the copy reloads the vote, so an upset lasts one cycle.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) state_q <= RST;
    else if (we) state_q <= d;
    else state_q <= vote;
  end

  assign q = state_q;

`ifndef SYNTHESIS
  // TESTBENCH ACCESS
  /* verilator lint_off UNUSEDSIGNAL */  // integer argument is wider than the index
  task tb_upset(input integer bitpos);
    begin
      state_q[bitpos] = ~state_q[bitpos];
    end
  endtask
  /* verilator lint_on UNUSEDSIGNAL */
`endif

endmodule
