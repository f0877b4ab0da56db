module gq_tmr_chk #(
    parameter int W = 32
) (
    input logic         clk,
    input logic         rst_n,
    input logic         we,
    input logic [W-1:0] copy_a,
    input logic [W-1:0] copy_b,
    input logic [W-1:0] copy_c,
    input logic [W-1:0] q
);

  logic agree;

  assign agree = copy_a == copy_b && copy_b == copy_c;

  // VOTE
  a_vote_majority :
  assert property (@(posedge clk) disable iff (!rst_n) q ==
                   ((copy_a & copy_b) | (copy_a & copy_c) | (copy_b & copy_c)));

  a_one_copy_masked :
  assert property (@(posedge clk) disable iff (!rst_n) copy_a == copy_b |-> q == copy_a);

  // REPAIR
  // Copies that disagree all reload the vote, or the write data, at the next
  // edge, so one upset lives for one cycle.
  a_repair_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) !agree |=> agree);

  c_repair :
  cover property (@(posedge clk) disable iff (!rst_n) !agree && !we);

endmodule

bind gq_tmr_reg gq_tmr_chk #(
    .W(W)
) u_tmr_chk (
    .clk   (clk),
    .rst_n (rst_n),
    .we    (we),
    .copy_a(copy_a),
    .copy_b(copy_b),
    .copy_c(copy_c),
    .q     (q)
);
