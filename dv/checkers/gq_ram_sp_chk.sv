module gq_ram_sp_chk #(
    parameter int DEPTH = 256
) (
    input logic                     clk,
    input logic                     en,
    input logic [$clog2(DEPTH)-1:0] addr
);

  // ADDRESS RANGE
  a_addr_in_range :
  assert property (@(posedge clk) en |-> int'(addr) < DEPTH);

endmodule

bind gq_ram_sp gq_ram_sp_chk #(
    .DEPTH(DEPTH)
) u_ram_sp_chk (
    .clk (clk),
    .en  (en),
    .addr(addr)
);
