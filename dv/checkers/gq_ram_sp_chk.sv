module gq_ram_sp_chk #(
    parameter int DEPTH = 256
) (
    input logic                     clk,
    input logic                     en,
    input logic [$clog2(DEPTH)-1:0] addr
);

  // RESET STATE
  // A reset that starts low from random initial state gives the simulator no falling edge,
  // so the port takes its reset value only at the first clock edge. Rings whose depth is not
  // a power of two then show a random address there, so the check starts at the second edge.
  bit settled;

  initial begin
    settled = 1'b0;
    repeat (2) @(posedge clk);
    settled = 1'b1;
  end

  // ADDRESS RANGE
  a_addr_in_range :
  assert property (@(posedge clk) settled && en |-> int'(addr) < DEPTH);

endmodule

bind gq_ram_sp gq_ram_sp_chk #(
    .DEPTH(DEPTH)
) u_ram_sp_chk (
    .clk (clk),
    .en  (en),
    .addr(addr)
);
