module tb_gq_secded;

  localparam int LANES = 6;
  localparam int WATCHDOG_CYCLES = 200000;

  logic             clk;
  /* verilator lint_off SYNCASYNCNET */  // checkers sample the reset in disable iff
  logic             rst_n;
  /* verilator lint_on SYNCASYNCNET */
  logic [LANES-1:0] done;

  // CLOCK AND WATCHDOG
  int               cycles;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  initial cycles = 0;
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles >= WATCHDOG_CYCLES) $fatal(1, "watchdog expired after %0d cycles", cycles);
  end

  // LANES
  // Lanes 0 to 5 cover K = 64, 128 and 256, each with PIPE = 0 and 1.
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    tb_gq_secded_lane #(
        .K   (64 << (lane / 2)),
        .PIPE(lane % 2),
        .SEED(32'h5ec0_0000 + lane)
    ) u_lane (
        .clk  (clk),
        .rst_n(rst_n),
        .done (done[lane])
    );
  end

  // SEQUENCE
  initial begin
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    wait (&done);
    $display("PASS secded");
    $finish;
  end

endmodule
