module tb_gq_ram_sp;

  localparam int LANES = 7;
  localparam int WATCHDOG_CYCLES = 100000;

  logic             clk;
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

  // SHAPES
  // In the macro view these cover one and several macro rows, padded
  // columns, an address narrower than the macro, and a flop array.
  tb_gq_ram_sp_lane #(
      .DEPTH(512),
      .WIDTH(266),
      .SEED (11)
  ) u_512x266 (
      .clk (clk),
      .done(done[0])
  );

  tb_gq_ram_sp_lane #(
      .DEPTH(1024),
      .WIDTH(137),
      .SEED (12)
  ) u_1024x137 (
      .clk (clk),
      .done(done[1])
  );

  tb_gq_ram_sp_lane #(
      .DEPTH(48),
      .WIDTH(100),
      .SEED (13)
  ) u_48x100 (
      .clk (clk),
      .done(done[2])
  );

  tb_gq_ram_sp_lane #(
      .DEPTH(32),
      .WIDTH(137),
      .SEED (14)
  ) u_32x137 (
      .clk (clk),
      .done(done[3])
  );

  tb_gq_ram_sp_lane #(
      .DEPTH(16),
      .WIDTH(266),
      .SEED (15)
  ) u_16x266 (
      .clk (clk),
      .done(done[4])
  );

  tb_gq_ram_sp_lane #(
      .DEPTH(256),
      .WIDTH(256),
      .SEED (16)
  ) u_256x256 (
      .clk (clk),
      .done(done[5])
  );

  tb_gq_ram_sp_lane #(
      .DEPTH(16),
      .WIDTH(72),
      .SEED (17)
  ) u_16x72 (
      .clk (clk),
      .done(done[6])
  );

  // SEQUENCE
  initial begin
    wait (&done);
`ifdef SYNTHESIS
    $display("PASS ram_macro");
`else
    $display("PASS ram");
`endif
    $finish;
  end

endmodule
