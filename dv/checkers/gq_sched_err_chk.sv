module gq_sched_err_chk (
    input logic clk,
    input logic rst_n,
    input logic sq_end,
    input logic os_fail,
    input logic os_err
);

  // FAILURES SINCE THE LAST END
  // os_fail shows each failing cycle one cycle late, so the end strobe is
  // delayed by one to line up with it. A failure in the end cycle itself
  // belongs to the evaluation that ends there.
  logic end_q;
  logic fail_q;
  logic failed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      end_q    <= 1'b0;
      fail_q   <= 1'b0;
      failed_q <= 1'b0;
    end else begin
      end_q    <= sq_end;
      fail_q   <= os_fail;
      failed_q <= (os_fail || failed_q) && !end_q;
    end
  end

  // COUNT EVENT
  // SCHED_ERR counts a failing cycle that follows a passing one when no
  // cycle has failed since the last end, so a run of failing cycles that
  // spans an end counts at most once.
  a_sched_err_count :
  assert property (@(posedge clk) disable iff (!rst_n) os_err == (os_fail && !fail_q && !failed_q))
  else
    $error(
        "schedule error count %0b, failing %0b after %0b, failed since the end %0b",
        os_err,
        os_fail,
        fail_q,
        failed_q
    );

endmodule

bind gq_outsched gq_sched_err_chk u_sched_err_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .sq_end (sq_end),
    .os_fail(os_fail),
    .os_err (os_err)
);
