module gq_secded_dec_chk #(
    parameter int K    = 256,
    parameter int PIPE = 1
) (
    input logic         clk,
    input logic         rst_n,
    input logic         in_vld,
    input logic [K-1:0] code_data,
    input logic         out_vld,
    input logic [K-1:0] data,
    input logic         corr,
    input logic         uncorr
);

  // FLAGS
  a_flags_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(corr && uncorr));

  a_flags_need_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (corr || uncorr) |-> out_vld);

  // VALID TIMING AND DATA
  logic [K-1:0] expected_data;
  int           changed_bits;

  assign changed_bits = $countones(data ^ expected_data);

  generate
    if (PIPE != 0) begin : g_pipe
      logic [K-1:0] code_data_q;

      always_ff @(posedge clk) code_data_q <= code_data;
      assign expected_data = code_data_q;

      a_valid_follows :
      assert property (@(posedge clk) disable iff (!rst_n) in_vld |=> out_vld);

      a_no_valid_without_input :
      assert property (@(posedge clk) disable iff (!rst_n) !in_vld |=> !out_vld);
    end else begin : g_comb
      assign expected_data = code_data;

      a_valid_follows :
      assert property (@(posedge clk) disable iff (!rst_n) out_vld == in_vld);
    end
  endgenerate

  a_clean_passes :
  assert property (@(posedge clk) disable iff (!rst_n) out_vld && !corr |-> data == expected_data);

  a_single_bit_change :
  assert property (@(posedge clk) disable iff (!rst_n) out_vld && corr |-> changed_bits <= 1);

endmodule

bind gq_secded_dec gq_secded_dec_chk #(
    .K   (K),
    .PIPE(PIPE)
) u_secded_dec_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_vld   (in_vld),
    .code_data(code[K-1:0]),
    .out_vld  (out_vld),
    .data     (data),
    .corr     (corr),
    .uncorr   (uncorr)
);
