module tb_gq_ram_sp_lane #(
    parameter int DEPTH = 256,
    parameter int WIDTH = 32,
    parameter int OPS   = 4000,
    parameter int SEED  = 1
) (
    input  logic clk,
    output logic done
);

  localparam int ADDR_BITS = $clog2(DEPTH);

  logic                 en;
  logic                 we;
  logic [ADDR_BITS-1:0] addr;
  logic [    WIDTH-1:0] wdata;
  logic [    WIDTH-1:0] rdata;

  gq_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) dut (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  // REFERENCE MODEL
  logic [WIDTH-1:0] model        [DEPTH];
  bit               known        [DEPTH];
  bit               pending;
  logic [WIDTH-1:0] pending_data;
  int               pending_addr;
  int               reads;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] value;
    for (int i = 0; i < WIDTH; i++) value[i] = 1'($urandom());
    return value;
  endfunction

  // One cycle: drives the next access, then checks the read issued last
  // cycle, so that read data must not follow the new address
  task automatic cycle(bit access, bit write, int address, logic [WIDTH-1:0] data);
    bit               check = pending;
    logic [WIDTH-1:0] check_data = pending_data;
    int               check_addr = pending_addr;

    @(negedge clk);
    en      = access;
    we      = write;
    addr    = ADDR_BITS'(address);
    wdata   = data;
    pending = access && !write && known[address];
    if (pending) begin
      pending_data = model[address];
      pending_addr = address;
    end
    if (access && write) begin
      model[address] = data;
      known[address] = 1'b1;
    end

    #1;
    if (check) begin
      if (rdata !== check_data)
        $fatal(
            1,
            "%0dx%0d read of %0d: got %h, expected %h",
            DEPTH,
            WIDTH,
            check_addr,
            rdata,
            check_data
        );
      reads++;
    end
  endtask

  task automatic idle();
    cycle(1'b0, $urandom_range(1, 0) == 1, $urandom_range(DEPTH - 1, 0), random_word());
  endtask

  initial begin
    int address;

    void'($urandom(SEED));
    done    = 1'b0;
    en      = 1'b0;
    we      = 1'b0;
    addr    = '0;
    wdata   = '0;
    pending = 1'b0;
    reads   = 0;
    foreach (known[i]) known[i] = 1'b0;
    repeat (2) @(negedge clk);

    // Fill and read back in order
    for (int i = 0; i < DEPTH; i++) begin
      cycle(1'b1, 1'b1, i, random_word());
      if ($urandom_range(3, 0) == 0) idle();
    end
    for (int i = 0; i < DEPTH; i++) cycle(1'b1, 1'b0, i, random_word());

    // Random reads, writes and idle cycles
    for (int i = 0; i < OPS; i++) begin
      case ($urandom_range(
          3, 0
      ))
        0: idle();
        1: cycle(1'b1, 1'b1, $urandom_range(DEPTH - 1, 0), random_word());
        default: cycle(1'b1, 1'b0, $urandom_range(DEPTH - 1, 0), random_word());
      endcase
    end

    // Write strobe without enable leaves the word alone
    address = $urandom_range(DEPTH - 1, 0);
    cycle(1'b0, 1'b1, address, ~model[address]);
    cycle(1'b1, 1'b0, address, random_word());

`ifndef SYNTHESIS
    // Flipped bits read back flipped, and a write repairs them
    for (int i = 0; i < 64; i++) begin
      automatic int bitpos = $urandom_range(WIDTH - 1, 0);
      address = $urandom_range(DEPTH - 1, 0);
      cycle(1'b0, 1'b0, 0, '0);
      dut.tb_flip(address, bitpos);
      model[address][bitpos] = ~model[address][bitpos];
      cycle(1'b1, 1'b0, address, random_word());
      if ($urandom_range(1, 0) == 1) cycle(1'b1, 1'b1, address, random_word());
      cycle(1'b1, 1'b0, address, random_word());
    end

    // The model scrambles read data after an idle cycle
    cycle(1'b1, 1'b0, address, random_word());
    cycle(1'b0, 1'b0, 0, '0);
    @(negedge clk);
    if (rdata === model[address]) $fatal(1, "%0dx%0d: read data held after idle", DEPTH, WIDTH);
`endif

    cycle(1'b0, 1'b0, 0, '0);
    cycle(1'b0, 1'b0, 0, '0);
    if (reads < DEPTH) $fatal(1, "%0dx%0d: only %0d reads checked", DEPTH, WIDTH, reads);
    done = 1'b1;
  end

endmodule
