module tb_gq_tmr;

  localparam int W = 16;
  localparam logic [W-1:0] RST = 16'hA5C3;
  localparam int WATCHDOG_CYCLES = 20000;

  logic         clk;
  logic         rst_n;
  logic         we;
  logic [W-1:0] d;
  logic [W-1:0] q;
  logic         bit_we;
  logic         bit_d;
  logic         bit_q;
  logic [  7:0] vote_a;
  logic [  7:0] vote_b;
  logic [  7:0] vote_c;
  logic [  7:0] vote_y;

  // DUTS
  gq_tmr_reg #(
      .W  (W),
      .RST(RST)
  ) dut (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (we),
      .d    (d),
      .q    (q)
  );

  gq_tmr_reg #(
      .W  (1),
      .RST(1'b1)
  ) dut_bit (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (bit_we),
      .d    (bit_d),
      .q    (bit_q)
  );

  gq_vote3 #(
      .W(8)
  ) dut_vote (
      .a(vote_a),
      .b(vote_b),
      .c(vote_c),
      .y(vote_y)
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

  // HELPERS
  logic [W-1:0] expected;

  function automatic logic [W-1:0] copy_value(int copy);
    case (copy)
      0: return dut.u_copy_a.state_q;
      1: return dut.u_copy_b.state_q;
      default: return dut.u_copy_c.state_q;
    endcase
  endfunction

  task automatic upset(int copy, int bitpos);
    case (copy)
      0: dut.u_copy_a.tb_upset(bitpos);
      1: dut.u_copy_b.tb_upset(bitpos);
      default: dut.u_copy_c.tb_upset(bitpos);
    endcase
  endtask

  task automatic check_copies(string where);
    for (int copy = 0; copy < 3; copy++) begin
      if (copy_value(copy) !== expected)
        $fatal(1, "%s: copy %0d is %h, expected %h", where, copy, copy_value(copy), expected);
    end
    if (q !== expected) $fatal(1, "%s: q is %h, expected %h", where, q, expected);
  endtask

  task automatic write(logic [W-1:0] value);
    @(negedge clk);
    we = 1'b1;
    d  = value;
    @(negedge clk);
    we = 1'b0;
    d = W'($urandom());
    expected = value;
    check_copies("write");
  endtask

  function automatic logic [7:0] majority(logic [7:0] a, logic [7:0] b, logic [7:0] c);
    logic [7:0] y;
    for (int i = 0; i < 8; i++) y[i] = (int'(a[i]) + int'(b[i]) + int'(c[i])) >= 2;
    return y;
  endfunction

  // STIMULUS
  initial begin
    void'($urandom(32'h5eed_0001));
    rst_n  = 1'b0;
    we     = 1'b0;
    d      = '0;
    bit_we = 1'b0;
    bit_d  = 1'b0;
    vote_a = '0;
    vote_b = '0;
    vote_c = '0;

    // Voter, exhaustive per bit and random across the word
    for (int pattern = 0; pattern < 8; pattern++) begin
      vote_a = {8{pattern[0]}};
      vote_b = {8{pattern[1]}};
      vote_c = {8{pattern[2]}};
      #1;
      if (vote_y !== {8{pattern[0] + pattern[1] + pattern[2] >= 2}})
        $fatal(1, "vote3 pattern %0d gives %h", pattern, vote_y);
    end
    for (int i = 0; i < 1000; i++) begin
      vote_a = 8'($urandom());
      vote_b = 8'($urandom());
      vote_c = 8'($urandom());
      #1;
      if (vote_y !== majority(vote_a, vote_b, vote_c))
        $fatal(1, "vote3 %h %h %h gives %h", vote_a, vote_b, vote_c, vote_y);
    end

    // Reset value, with the clock running and the copies starting random
    repeat (3) @(negedge clk);
    expected = RST;
    check_copies("in reset");
    if (bit_q !== 1'b1) $fatal(1, "W=1 register does not reset to 1");
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    check_copies("after reset");

    // Write and hold
    for (int i = 0; i < 200; i++) begin
      write(W'($urandom()));
      repeat ($urandom_range(
          0, 3
      )) begin
        @(negedge clk);
        check_copies("hold");
      end
    end

    // One copy upset, every copy and every bit
    for (int copy = 0; copy < 3; copy++) begin
      for (int bitpos = 0; bitpos < W; bitpos++) begin
        write(W'($urandom()));
        upset(copy, bitpos);
        #1;
        if (copy_value(copy) !== (expected ^ (W'(1) << bitpos)))
          $fatal(1, "tb_upset did not flip copy %0d bit %0d", copy, bitpos);
        if (q !== expected) $fatal(1, "q changed on one upset copy %0d bit %0d", copy, bitpos);
        @(posedge clk);
        #1;
        check_copies("repair one cycle after upset");
      end
    end

    // Upset in the cycle of a write: the write wins
    write(16'h1234);
    @(negedge clk);
    we = 1'b1;
    d  = 16'h4321;
    dut.u_copy_b.tb_upset(0);
    #1;
    if (q !== 16'h1234) $fatal(1, "q changed on upset before write");
    @(negedge clk);
    we = 1'b0;
    expected = 16'h4321;
    check_copies("write over upset copy");

    // Two copies upset in different bits: every bit still has a majority
    write(16'h0F0F);
    dut.u_copy_a.tb_upset(3);
    dut.u_copy_c.tb_upset(9);
    #1;
    if (q !== expected) $fatal(1, "q changed on upsets in different bits");
    @(posedge clk);
    #1;
    check_copies("repair of upsets in different bits");

    // Two copies upset in the same bit: the vote follows them. This is the
    // documented limit of the register, and the wrong value then persists
    // because all three copies reload it.
    write(16'h00FF);
    dut.u_copy_a.tb_upset(4);
    dut.u_copy_b.tb_upset(4);
    #1;
    if (q !== 16'h00EF) $fatal(1, "double upset in one bit: q is %h, expected 00ef", q);
    @(posedge clk);
    #1;
    expected = 16'h00EF;
    check_copies("double upset becomes the stored value");

    // W=1 register
    @(negedge clk);
    bit_we = 1'b1;
    bit_d  = 1'b0;
    @(negedge clk);
    bit_we = 1'b0;
    if (bit_q !== 1'b0) $fatal(1, "W=1 register did not load 0");
    dut_bit.u_copy_c.tb_upset(0);
    #1;
    if (bit_q !== 1'b0) $fatal(1, "W=1 register changed on one upset");
    @(posedge clk);
    #1;
    if (dut_bit.u_copy_c.state_q !== 1'b0) $fatal(1, "W=1 copy not repaired");

    // Reset in mid-operation
    write(16'hBEEF);
    @(negedge clk);
    rst_n = 1'b0;
    #1;
    expected = RST;
    check_copies("asynchronous reset");
    @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    check_copies("after second reset");

    $display("PASS tmr");
    $finish;
  end

endmodule
