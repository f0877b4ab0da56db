module gq_reset_sync_chk (
    input logic clk,
    input logic rst_n,
    input logic rst_sync_n,
    input logic rst_port_n
);

  // WARM-UP
  // The flops start from an arbitrary state when the reset input is low from
  // time zero without an edge, so checking starts after four clock edges.
  int         samples_q;
  logic       armed;
  logic [2:0] history_q;  // reset input at the last three edges

  initial samples_q = 0;
  always @(posedge clk) if (samples_q < 4) samples_q <= samples_q + 1;
  assign armed = samples_q >= 4;

  always @(posedge clk) history_q <= {history_q[1:0], rst_n};

  // ASSERTION AND RELEASE
  // A pulse between two edges clears the flops without being sampled, so
  // only the earliest possible release is checked here.
  a_asserted_with_input :
  assert property (@(posedge clk) disable iff (!armed) !rst_n |-> !rst_sync_n);

  a_release_after_three_edges :
  assert property (@(posedge clk) disable iff (!armed) $rose(rst_sync_n) |-> rst_n && &history_q);

  // PORT COPY
  a_port_copy_equal :
  assert property (@(posedge clk) disable iff (!armed) rst_port_n == rst_sync_n);

endmodule

bind gq_reset_sync gq_reset_sync_chk u_reset_sync_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .rst_sync_n(rst_sync_n),
    .rst_port_n(rst_port_n)
);
