module tb_gq_reset_sync;

  localparam int WATCHDOG_CYCLES = 2000;
  localparam int STAGES = 3;

  logic clk;
  logic clk_run;
  /* verilator lint_off SYNCASYNCNET */  // the checker samples the reset input
  logic rst_n;
  /* verilator lint_on SYNCASYNCNET */
  logic rst_sync_n;
  logic rst_port_n;

  gq_reset_sync dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n),
      .rst_port_n(rst_port_n)
  );

  // CLOCK AND WATCHDOG
  int cycles;
  int watchdog;

  initial clk = 1'b0;
  always #5 if (clk_run) clk = ~clk;

  // The watchdog counts time, not edges, because the clock is stopped on purpose
  initial begin
    watchdog = 0;
    forever begin
      #10;
      watchdog++;
      if (watchdog >= WATCHDOG_CYCLES) $fatal(1, "watchdog expired after %0d periods", watchdog);
    end
  end

  initial cycles = 0;
  always @(posedge clk) cycles <= cycles + 1;

  // HELPERS
  // Releases the reset at the given offset after a rising edge and counts
  // rising edges until the output releases.
  task automatic release_and_count(int offset);
    int start;
    @(posedge clk);
    repeat (offset) #1;
    rst_n = 1'b1;
    start = cycles;
    for (int i = 0; i < STAGES + 3 && !rst_sync_n; i++) begin
      @(posedge clk);
      #1;
      if (rst_n !== 1'b1) break;
    end
    if (!rst_sync_n) $fatal(1, "no release within %0d edges", STAGES + 3);
    if (cycles - start != STAGES)
      $fatal(
          1, "release took %0d edges at offset %0d, expected %0d", cycles - start, offset, STAGES
      );
  endtask

  task automatic assert_between_edges(int offset);
    @(posedge clk);
    repeat (offset) #1;
    rst_n = 1'b0;
    #1;
    if (rst_sync_n !== 1'b0) $fatal(1, "output not asserted at once at offset %0d", offset);
    if (rst_port_n !== 1'b0) $fatal(1, "port copy not asserted at once at offset %0d", offset);
  endtask

  initial begin
    clk_run = 1'b1;
    rst_n   = 1'b0;
    repeat (2) @(posedge clk);
    #1;
    if (rst_sync_n !== 1'b0) $fatal(1, "output released during reset");

    // Release at several phases of the clock
    for (int offset = 1; offset <= 9; offset += 2) begin
      release_and_count(offset);
      repeat (2) @(posedge clk);
      assert_between_edges(offset);
      repeat (2) @(posedge clk);
      #1;
      if (rst_sync_n !== 1'b0) $fatal(1, "output released while reset held");
    end

    // Assertion with the clock stopped
    release_and_count(3);
    clk_run = 1'b0;
    #20;
    rst_n = 1'b0;
    #1;
    if (rst_sync_n !== 1'b0) $fatal(1, "output not asserted with the clock stopped");
    #20;
    rst_n = 1'b1;
    #20;
    if (rst_sync_n !== 1'b0) $fatal(1, "output released without a clock");
    clk_run = 1'b1;
    repeat (STAGES - 1) @(posedge clk);
    #1;
    if (rst_sync_n !== 1'b0) $fatal(1, "output released early after the clock restarted");
    @(posedge clk);
    #1;
    if (rst_sync_n !== 1'b1) $fatal(1, "output not released after the clock restarted");

    // A short pulse between edges still resets, and a pulse during the
    // release restarts the count
    @(posedge clk);
    #3;
    rst_n = 1'b0;
    #2;
    rst_n = 1'b1;
    if (rst_sync_n !== 1'b0) $fatal(1, "short pulse not seen");
    @(posedge clk);
    @(posedge clk);
    #3;
    rst_n = 1'b0;
    #1;
    rst_n = 1'b1;
    begin
      automatic int start = cycles;
      while (!rst_sync_n) @(posedge clk);
      if (cycles - start != STAGES) $fatal(1, "restart took %0d edges", cycles - start);
    end

    $display("PASS reset_sync");
    $finish;
  end

endmodule
