module tb_gq_crc32;

  import "DPI-C" function int unsigned tb_crc32_byte(
    input int unsigned  crc,
    input byte unsigned value
  );

  localparam int WATCHDOG_CYCLES = 10000;
  localparam int RANDOM_WORDS = 2000;
  localparam logic [31:0] CHECK_VALUE = 32'hCBF4_3926;

  logic         clk;
  logic [ 31:0] crc8_in;
  logic [  7:0] data8;
  logic [ 31:0] crc8_out;
  logic [ 31:0] crc32_in;
  logic [ 31:0] data32;
  logic [ 31:0] crc32_out;
  logic [ 31:0] crc256_in;
  logic [255:0] data256;
  logic [ 31:0] crc256_out;

  // DUTS
  gq_crc32 #(
      .W(8)
  ) dut8 (
      .crc_in (crc8_in),
      .data   (data8),
      .crc_out(crc8_out)
  );

  gq_crc32 #(
      .W(32)
  ) dut32 (
      .crc_in (crc32_in),
      .data   (data32),
      .crc_out(crc32_out)
  );

  gq_crc32 #(
      .W(256)
  ) dut256 (
      .crc_in (crc256_in),
      .data   (data256),
      .crc_out(crc256_out)
  );

  // CLOCK AND WATCHDOG
  int cycles;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  initial cycles = 0;
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles >= WATCHDOG_CYCLES) $fatal(1, "watchdog expired after %0d cycles", cycles);
  end

  // REFERENCE
  function automatic logic [31:0] reference(logic [31:0] crc, logic [255:0] data, int bytes);
    for (int i = 0; i < bytes; i++) crc = tb_crc32_byte(crc, data[8*i+:8]);
    return crc;
  endfunction

  function automatic logic [255:0] random_bits();
    logic [255:0] value;
    for (int i = 0; i < 256; i += 32) value[i+:32] = $urandom();
    return value;
  endfunction

  initial begin
    logic [31:0] crc;
    logic [71:0] message;

    void'($urandom(32'hc0c0_0032));
    crc8_in   = '0;
    data8     = '0;
    crc32_in  = '0;
    data32    = '0;
    crc256_in = '0;
    data256   = '0;
    message   = "987654321";  // byte 0 is '1'

    // Check value, one byte at a time
    crc       = 32'hFFFF_FFFF;
    for (int i = 0; i < 9; i++) begin
      @(negedge clk);
      crc8_in = crc;
      data8   = message[8*i+:8];
      #1;
      crc = crc8_out;
    end
    if ((crc ^ 32'hFFFF_FFFF) !== CHECK_VALUE)
      $fatal(1, "check value by bytes is %h", crc ^ 32'hFFFF_FFFF);

    // Check value, two words and a byte
    crc = 32'hFFFF_FFFF;
    for (int i = 0; i < 2; i++) begin
      @(negedge clk);
      crc32_in = crc;
      data32   = message[32*i+:32];
      #1;
      crc = crc32_out;
    end
    @(negedge clk);
    crc8_in = crc;
    data8   = message[71:64];
    #1;
    if ((crc8_out ^ 32'hFFFF_FFFF) !== CHECK_VALUE)
      $fatal(1, "check value by words is %h", crc8_out ^ 32'hFFFF_FFFF);

    // The C reference agrees on the check value
    if ((reference(32'hFFFF_FFFF, 256'(message), 9) ^ 32'hFFFF_FFFF) !== CHECK_VALUE)
      $fatal(1, "C reference misses the check value");

    // Random words against the C reference
    for (int i = 0; i < RANDOM_WORDS; i++) begin
      automatic logic [255:0] value = random_bits();
      automatic logic [ 31:0] start = $urandom();
      @(negedge clk);
      crc8_in   = start;
      data8     = value[7:0];
      crc32_in  = start;
      data32    = value[31:0];
      crc256_in = start;
      data256   = value;
      #1;
      if (crc8_out !== reference(start, value, 1)) $fatal(1, "W=8 mismatch on %h", value[7:0]);
      if (crc32_out !== reference(start, value, 4)) $fatal(1, "W=32 mismatch on %h", value[31:0]);
      if (crc256_out !== reference(start, value, 32)) $fatal(1, "W=256 mismatch on %h", value);
    end

    $display("PASS crc32");
    $finish;
  end

endmodule
